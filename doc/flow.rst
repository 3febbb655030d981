Flow sequencer
==============

The flow sequencer (``erf_flow_seq``) turns each accepted job into one run of a step program in a recovery context, and
ends it with exactly one completion record. We keep one record per context in a small RAM and serve all contexts with
one step engine. Everything that can happen to a context arrives as an event: a new job, a buffer grant, a read result,
a budget cut, a decode result, a bias, fit or calibration result, a write result, a step start, a deadline or an
abort. The engine takes at
most one event per cycle, reads the context record, decides, writes the record back and posts the commands that follow
from the decision to the other units.

The unit also owns three configuration windows (programs, offset sets and retry state), the free-running cycle counter
and the per-context generations that every other unit compares its commands against.

The modules are:

.. list-table::
   :header-rows: 1

   * - module
     - job
   * - ``erf_flow_seq``
     - top of the unit, cycle counter, status
   * - ``erf_flow_intake``
     - job beats, bad-job checks, choice of a free context
   * - ``erf_flow_contexts``
     - per-context flags and generations in flops, freeing of contexts
   * - ``erf_flow_watch``
     - deadlines and job tags in flops, abort match, commit handshake
   * - ``erf_flow_select``
     - event queues, context locks, choice of the next event
   * - ``erf_flow_engine``
     - step engine, wiring its three stage modules together
   * - ``erf_flow_engine_fetch``
     - engine stages 1 and 2: context record RAM, table reads, step word check, read plan, budget-cut check
   * - ``erf_flow_decide_kind``
     - event kind for the decision stage: type flags, owning piece, phase tests and budget checks, decoded in stage 2
   * - ``erf_flow_decide``
     - engine stage 3, the decision: picks the record and commands of one of its four pieces
   * - ``erf_flow_decide_step``
     - decision piece for reading steps: job and step starts, buffer grants, read results, sweep fits
   * - ``erf_flow_decide_result``
     - decision piece for decode, calibration and bias results
   * - ``erf_flow_decide_rebuild``
     - decision piece for rebuild steps: RAID unit answers, member reads and member decodes
   * - ``erf_flow_decide_end``
     - decision piece for the job end: budget cuts, write results, deadlines and aborts, the completion record
   * - ``erf_flow_engine_act``
     - engine stage 4: posting the commands, writing the record back, decode, write and completion queues
   * - ``erf_flow_step_plan``
     - read plan of a starting step: extension of the held buffer and the step's read count
   * - ``erf_flow_alloc``
     - soft-buffer allocator
   * - ``erf_flow_queue``
     - event queue with its head fields in a register, used by the selection and the allocator
   * - ``erf_flow_tables``
     - program RAM, offset-set table, retry-state RAM and their configuration window, and the marks of RAID steps
   * - ``erf_flow_step_check``
     - step word check, used at program write and again at step start

The correction-count bias lives in ``erf_thr_cal`` and is described at the end of this page.

Context state
-------------

A context is either free or allocated. The intake allocates it when the job's last beat is accepted, and the contexts
block frees it once the job has ended, its completion record has left the engine, the read issuer reports no read of it
outstanding (``ctx_reads_idle``), and no decode or write command of it is left in a queue. Until then a late read
response or queued command of the old job can still arrive, so the context must not carry a new job yet.

Bits that parallel logic or other units need at once sit in flops:

.. list-table::
   :header-rows: 1

   * - state
     - per context
     - meaning
   * - generation
     - 8 bits
     - exported as ``ctx_gen``; incremented at every early exit and at the end of every job
   * - allocated, started, ended
     - 1 bit each
     - the job's life; *started* is set once the engine has taken the job event
   * - completion pending
     - 1 bit
     - the job has ended and its record still has to be built
   * - write pending, committed
     - 1 bit each
     - a write request is queued for the live job; the writer's commit was granted
   * - kill, kill is abort
     - 1 bit each
     - a deadline or abort hit the live job and waits for the engine
   * - decode queued, write queued
     - 1 bit each
     - an entry of the context sits in the decode or write queue
   * - lock
     - 1 bit
     - an event of the context is in the engine stages
   * - deadline, job tag
     - 32 and 16 bits
     - absolute deadline (acceptance cycle plus the job's deadline) and the tag that aborts match

Everything else is in the context record, one RAM word of 621 bits per context (``erf_flow_defs.vh``):

.. list-table::
   :header-rows: 1

   * - field
     - use
   * - job tag, program, page address, budget, defect slot, DRAM address, acceptance cycle
     - copied from the job
   * - phase
     - idle, waiting for a buffer, reading, decoding, biasing, fitting, calibrating, writing, waiting for a step start,
       done, and the rebuild's waiting for the RAID unit, walking and round
   * - step index and step word
     - the running step, read once from the program RAM when the step starts
   * - offsets
     - the context's four threshold offsets
   * - rerun, started, decoded
     - a packet error already reran this step; the read issuer counts reads for the job; a decode was queued
   * - held buffers
     - valid bits and indices of the primary buffer and the neighbor buffer the context holds
   * - held reads, center, delta
     - page reads folded in the primary buffer, and the center offsets and delta of their series
   * - first read, clear, full count
     - the running step's first read index, whether its setup clears the buffer, and its reads when rerun
   * - tally valid, tally neighbor, calibrated
     - the primary buffer was decoded (and in which class mode), and it has a calibrated table
   * - sweep mask, sweep left, fitted offsets, edge
     - thresholds of a sweep, those still to sense, the new offsets so far and whether a valley sat at an edge
   * - arrivals, expected
     - good responses in, and needed, for the step's reads (16 per threshold in a sweep)
   * - outcome, reason
     - set when the job ends
   * - completion fields
     - iterations, correction counts, first syndrome weight, steps started, last step started, decodes run, trace
       and its entry count
   * - accumulator, fill, empty, final, two member slots
     - the rebuild's accumulator and how far its member walk has got, and for each landing buffer the member it holds
       (index, channel, die, parity, offsets) and its state

Events and the engine
---------------------

Each event source has its own queue, sized so that it can never overflow:

.. list-table::
   :header-rows: 1

   * - source
     - queue
     - why it is large enough
   * - jobs
     - 2 entries in the intake
     - the intake stops taking beats while it is full
   * - buffer grants
     - 4 entries in the allocator
     - every grant holds at least one of the four buffers
   * - read done
     - 64 entries
     - one per read tag; stale heads are dropped in the cycle they reach the head
   * - budget cut, bias, fit and calibration results, step start
     - ``CONTEXTS`` entries each
     - a live context has at most one outstanding
   * - decode result
     - 2 entries, with ``dd_ready``
     - the decoder waits
   * - write done
     - 4 entries
     - one per output slot plus margin
   * - deadline, abort, completion
     - no queue
     - flag vectors served by round-robin arbiters

``erf_flow_select`` picks one event per cycle. A kill (deadline or abort) goes first, then a completion, then the queues
in round-robin order. A queue head whose context is locked waits, and a head whose generation differs from the
context's current one is dropped in the same cycle without entering the engine. A read-done event taken by the engine
is reported to the statistics as ``rsp_taken_valid`` with ``rsp_taken_status``, and one dropped as ``rsp_stale_valid``,
both from the selection register, and a taken short, long or fail event raises ``SHORT``, ``LONG`` or ``FAIL_STATUS``
on ``err_set``. So a response counts in its class only if the engine acted on it. The single exception is a stale decode
result that converged with a good CRC, because it holds an output slot. It passes through the engine without a lock and
without touching the record, and leaves as a write request with its old generation. The writer then asks to commit,
is refused, and frees the slot. This happens when a deadline or abort lands in the few cycles between the decoder's
last column and the engine taking the result.

Every queue (``erf_flow_queue``) keeps the context and generation of its head in a register, so the lock check
starts from flops. The decode queue also keeps the converged and CRC flags there, because they decide
whether a stale result holds a slot. An event that arrives while the queue is empty, or while its only entry is being
taken, goes straight to the head register and can be selected in the next cycle, as from a plain FIFO.

Every accepted event is also written to the queue's ring of slots, including one that goes straight to the head, so
the write and the write pointer never wait for the selection. The ring is written in every cycle in which the queue is
not full, because the slot under the write pointer is free then, so the push is not a write enable either. The rest of
the head event (read status, decode counts, offsets and the like) is read from the head's own slot in the ring, which
is why a full queue must not write. When the head is taken, the head register loads the fields of the entry behind it
from the ring, or those of the arriving event when there is none. The selection therefore reaches a queue only through
its pop, which enables the head register and the two read pointers and picks the next count between two values
prepared without it. A queue of N entries has N slots.

The generation check of a queue head is made one cycle ahead, so the source arbiter starts from registered results.
Each queue gives out the head fields it will load when its head is free (``m_next``). In every cycle the selection
compares the generation of the head that the queue will hold in the next cycle, either that next head or the present
one, against the context generations of this cycle, and registers the result. A generation changes only in stage 4,
for the context whose lock is cleared in that cycle, and only by one. We therefore also register whether the head's
generation equals the context's generation plus one, and whether the head belongs to the context being unlocked. In
the next cycle a change in the low bit of any context's generation tells which of the two results holds. For example,
a read-done event of generation 5 that reaches the head while its context leaves the engine with the generation
stepped from 5 to 6 is registered as current with respect to 5 and as stale with respect to 6, and is dropped because
the low bits show the step. The checker compares the registered result with the direct comparison in every cycle, and
asserts that a generation only steps by one for the context unlocked in the cycle before. A job carries no generation.
Grants come from the buffer allocator's own queue and are still compared in the same cycle.

The engine is four stages after the selection register:

.. list-table::
   :header-rows: 1

   * - stage
     - cycle
     - work
   * - select
     - t
     - choose the event, set the context's lock
   * - 1
     - t + 1
     - read the context record, the program RAM (job and step events) and the retry-state RAM (job events)
   * - 2
     - t + 2
     - RAM data arrives; mux the offset set and the context's read count, check the step word, plan the step's reads,
       decode the event's kind, register all of it
   * - 3
     - t + 3
     - decide: new record and commands
   * - 4
     - t + 4
     - write the record, post the commands, update the flags, step the generation, clear the lock

Because the lock is held from selection to stage 4, two events of one context are never in flight, and the record read
in stage 1 always sees the previous write. Events of different contexts enter every cycle. The widest combinational
steps are the 32-way read-count mux and the 128-way offset-set mux, both in stage 2. Each event queue holds its head in
a register, so the lock is set from a registered context and the selection never runs through a read of the ring. The
timing figures of the unit are in the timing document.

Stage 2 also decodes the event for the decision stage (``erf_flow_decide_kind``) and registers the result beside the
event as flags. The flags are a one-hot copy of the event type, the piece that owns the event, the record write, the
phase tests that the pieces make, the grant and decode-count tests, whether the other landing buffer of a rebuild
decodes, and the budget checks of a buffer grant, a packet rerun and the next stripe member. The stepped generation is
added in stage 2 too. Every flag is a function of the event, the record and the read count that stage 3 receives, so
the decision is the same as when stage 3 made these tests itself. They used to be the first steps of its longest paths,
and their nets fan out to hundreds of record and command bits. The budget check of a step start stays in stage 3,
because the step's read count is planned late in stage 2.

A budget cut with the current generation gets one more check, in stage 2. The issuer cuts a group only while the step
that posted it still waits for reads, so a cut must find the job past its job event, not yet ended, and in the reading
phase or a rebuild round. Stage 2 compares the phase of the record it has just read and the context's started and
ended flags (``ctx_running``), and turns a cut that fails the test into an event that changes nothing
(``ERF_EV_NONE``). That event still holds the context's lock until stage 4, and it writes no record. A stray cut, for
example one with the generation that an ended job leaves behind, therefore never ends a second job, and exactly-once
completion does not depend on the read issuer. The started flag matters after a reset, because a context that has had
no job event since then holds a record of whatever the RAM contained. We make the test in stage 2, where the record and
the flags come from registers, rather than in the selection, which is the unit's worst timing path, or in the decision
stage, whose long paths start at the event type.

The stages sit in modules of their own. ``erf_flow_engine_fetch`` holds stages 1 and 2 with the record RAM,
``erf_flow_decide`` is stage 3, and ``erf_flow_engine_act`` is stage 4 with the three command queues. The decision stage
is split by the kind of event. Its four pieces see every event in the same cycle, and ``erf_flow_decide`` takes the
changes of the piece that owns the event:

.. list-table::
   :header-rows: 1

   * - event
     - piece
   * - job, step start, fit result
     - ``erf_flow_decide_step``
   * - buffer grant
     - ``erf_flow_decide_rebuild`` for a RAID step, otherwise ``erf_flow_decide_step``
   * - read done
     - ``erf_flow_decide_rebuild`` while a rebuild walks or runs a round, otherwise ``erf_flow_decide_step``
   * - decode result
     - ``erf_flow_decide_rebuild`` while a rebuild walks or runs a round, otherwise ``erf_flow_decide_result``, which also takes every
       stale result
   * - calibration result, bias result
     - ``erf_flow_decide_result``
   * - RAID unit answer
     - ``erf_flow_decide_rebuild``
   * - budget cut, write done, deadline or abort, completion
     - ``erf_flow_decide_end``

``erf_flow_decide`` builds the default commands from the record once and hands them to every piece. It also records
a buffer grant, with the second budget check from stage 2, and the two pieces that take grants work on the granted
record. The
reading-step piece returns a whole record and command vector, because a job event fills every field. The other pieces
return only what they change: the decode-result piece six record fields and four commands, the rebuild piece the phase,
the decoded flag and the RAID fields of the record with a full command vector, and the job-end piece three commands.
Fields and commands that a piece does not return keep the granted record's value and the defaults.

The exits that the pieces share are not carried out in the pieces. A piece raises a request instead (end the job with an
outcome and reason, add a trace entry, take a step target, escalate, give buffers back, start a decode), and
``erf_flow_decide`` carries out the requests of the event's piece once, on the merged record, in this order: the decode
counts, giving buffers back, the decode start, the trace entries, the step target or escalation, and the job end. A
piece raises a request only where its later steps leave that exit's fields alone, so the fixed order gives the record
that running the exits in place would give. An event adds at most two trace entries (a packet rerun that the budget
then refuses), and the trace count saturates at 255. A decode result is counted straight from the event and the phase
(the context's own decode, or a stripe member while a rebuild walks or runs a round), which keeps that test off the
pieces.

The pieces include one file, ``erf_flow_decide_common.vh``, for the command registers, the request registers and the
small tasks that set them. ``erf_flow_decide_defs.vh`` gives the field order of the command and request vectors and
the bits of the event's kind once.
Commands that no piece changes (the iteration limit, the accumulator, the fit step and the write generation) come
straight from the record or the event in ``erf_flow_decide``.

A hard retry job passes through the engine as follows (the numbers are the events of one context):

1. Job event: the record is filled, the offsets are seeded from retry state (or zero while ``TABLE_VALID`` bit 5 is
   clear), ``job_start`` resets the issuer's read count, and step 0 starts at once. The step word is checked, the
   budget compared, the offset set loaded if the step is not adaptive, and one buffer is requested.
2. Grant event: the buffer is recorded, ``buf_setup`` clears it, and the read group goes to the issuer. The step counts
   as started here.
3. Read-done event: a good response completes the step's reads and queues the decode.
4. Decode event: a converged decode with a good CRC queues the write request. A failed decode sends a bias request.
5. Bias event: the new offsets are stored and the failure target is started by a step event, or the job ends as
   *program exhausted*.
6. Write-done event: the job ends as corrected, and the offsets are written back to retry state.
7. Completion event: the record is turned into the 256-bit completion request.

A step word that fails its check when the step starts ends the job as a bad job with the reason *bad step*. Soft steps
of more reads than ``SOFT_BITS`` holds are refused at program write. The RAID step and the dead-die jump to it are
described in *RAID unit*.

Soft reads, sweeps, neighbor reads and calibration
--------------------------------------------------

Every step that reads starts from a buffer grant, so its buffer is set up only once it is quiet and free of the decoder.
A context that holds buffers and keeps them for the next step asks the allocator for them again (a *kept* request),
and the grant comes as soon as they are quiet. A step that needs buffers it does not hold releases what it holds and asks
for all it needs at once. The table shows what each step holds and reads.

.. list-table::
   :header-rows: 1

   * - step
     - buffers
     - reads
     - then
   * - hard retry
     - keeps the primary buffer or asks for one; setup clears it
     - one page read at the offsets, which become the buffer's center
     - decode with table 0
   * - soft read
     - keeps the primary buffer or asks for one
     - indices 0 to ``reads - 1`` around the offsets into a cleared buffer, or, when it extends, indices ``h`` to
       ``reads - 1`` around the held center without a clear
     - decode with the step's table in plain or neighbor class mode
   * - threshold sweep
     - releases both
     - 16 level senses per swept threshold, one threshold at a time
     - ``fit_req`` after the 16th sense, the next threshold after ``fit_rsp``
   * - neighbor read
     - releases both and asks for two
     - one level sense of level 4 on wordline + 1 into the second buffer
     - next step
   * - LLR calibration
     - keeps them
     - none
     - ``llr_req``, then a decode with table 7 in the class mode of the decode that left the tally

The extension test runs in stage 2 (``erf_flow_step_plan``) on the record and the new step word: the step has
``extend`` set, the buffer holds ``h`` page reads with ``1 <= h < reads``, the delta matches unless ``h`` is 1, and
every offset is less than half a delta from the held center. For example, a hard retry at offsets 0 followed by soft
3, 5 and 7 steps with a delta of 8 and a bias of 1 per failed decode reads 1 + 2 + 2 + 2 times. With a bias of 2 and a
delta of 6, the soft 5 step finds the offsets 4 away, so it reads 5 times around the new offsets into a cleared buffer.
The budget check counts the reads the step issues, and a rerun reads the whole step again. It is checked once more when
the rerun's buffers are granted, because reads of the first try can still issue in the cycles before the generation
steps.

A sweep keeps the fitted offsets aside and writes them to the context's offsets only after the last threshold, so a
rerun senses around the old ones again. The calibration unit keeps one count word per context, so the next threshold is
sensed only after the fit of the previous one has answered. A valley at an edge on any threshold takes the failure
target.

The soft assembler reads neighbor bits through the decoder's neighbor buffer name. A primary buffer reads as all zero
there, a buffer set up for a neighbor read gives its bit 0, and on wordline 4095 the neighbor buffer is set up to read as
all ones without a read. So a plain decode names its own buffer as the neighbor buffer, the tally of a plain decode lands
in classes 0 to 7 only, and a neighbor-conditioned decode without a neighbor step since the job's last sweep or RAID step sees ``n = 0``.

The calibrated table stays with the primary buffer through later hard and soft steps until a sweep, a neighbor step or
the end of the job releases it. A table-7 decode of a buffer without one uses the static table of its read count, or
table 5 in neighbor mode. A hard or soft step that takes its failure target after a second packet error keeps its
buffers but marks them as holding no reads and no tally. A neighbor read that fails releases both buffers.

Generations and leaving a step early
------------------------------------

Every early exit steps the context's generation in stage 4, and every exit except a rerun and a failed hard or soft
step also hands its buffers back to the allocator. That one increment is enough to cancel everything the context had
started:

* the pending read group, whose remaining reads the issuer drops,
* issued reads, whose responses the intake drops as stale, and their read-done events still queued, which the selection
  drops (tags and channel credit are returned either way),
* a queued decode, which the decoder drops at its head, or a running one, which it aborts,
* a queued write request, whose commit the flow refuses, so the writer frees the output slot.

The exits are the end of a job (for any reason, including a deadline or abort), a rerun after a short or long packet,
and taking the failure target after a second packet error or a failed neighbor read. Commands posted in the same cycle carry the new
generation, so a rerun's buffer request and read group are live.

A rerun keeps its buffers and asks for them again, so the neighbor read and the calibrated table survive it. The
allocator is the one place that waits for ``buf_quiet`` and for the decoder to let go of a buffer, so a stale packet
still in the fold pipeline can never meet the rerun's cleared buffer.

Buffer allocator
----------------

The allocator keeps one request per context: whether one or two buffers are wanted, and the generation. Request order
is a queue of context numbers with one entry per context. At its head, a request is granted when enough buffers are
free, quiet and not read by a decode, and all of them are granted in one cycle. A context that releases its buffers
also withdraws its request, and a withdrawn entry is skipped when it reaches the head. A release and a grant to the same
context in one cycle resolve as the release. No context waits for a buffer while holding one, so grants never
deadlock.

The request order and the grant queue are event queues as above, with one entry per context and one per buffer. The
grant queue keeps only the context and generation in its head register, which the event selection checks, and reads
the buffer numbers from its ring. The grant decision and the event selection therefore reach both queues only through
the push and the pop, and never through a write enable of the ring.

The pop of the request order depends on the head's pending and two-buffer bits, and the push of a request whose own
entry is at the head depends on the pop. To keep a decode of the head context off that path, the allocator keeps a
one-hot copy of the head context in a register beside the queue's head register. It is loaded from the queue's next
head fields whenever the head register loads, so both bits are an AND-OR of flops. The push is worked out for a pop and
for no pop, and the pop only selects between the two. A checker asserts that the one-hot copy is the decode of the head
context whenever the order is not empty.

A kept request does not enter the order queue, because it takes nothing from anyone. It is granted, round robin among
the waiting contexts and after any grant from the queue head, once every buffer the context owns is quiet and not read
by a decode. That check is registered, which is safe because a kept buffer that is quiet in one cycle is still quiet
in the next. A waiting context starts no read or decode, and its kept request comes in the same cycle as the
generation step that makes its older reads stale, or later. From the cycle after that step the intake forwards none
of their beats, and a beat that it forwarded in the cycle of the step already holds ``buf_quiet`` low from the soft
assembler's input on. A sweep asks the same way with no buffers, which gives it a grant at once and lets its reads
start, like every other step's, from the grant.

Deadlines, aborts and the commit point
--------------------------------------

At acceptance the watch stores the job tag, and the intake adds the job's deadline to the cycle counter. Every cycle,
all live contexts compare their deadline with the counter and their tag with an incoming abort. The first hit sets the
context's kill bit, and a deadline and an abort in the same cycle count as an abort. The kill arbiter hands killed
contexts to the engine, which ends the job as timeout or aborted and adds the trace entry *step abandoned* when a step
was waiting for its buffer, reading or decoding.

The sum is registered in the intake and reaches the context's deadline register one cycle after acceptance, so the add
and the fan-out to all deadline registers fall in different cycles. In that cycle the register still holds the
previous job's deadline, and the context takes its hit from a compare of the registered sum instead. A deadline of 1
therefore still hits in the cycle after acceptance, as the specification requires.

The writer asks ``commit_req`` before it raises ``m_axi_awvalid``. One cycle later the flow answers ``commit_ack`` with
``commit_ok`` high only when the generation is current, the job has a write pending, and no kill is recorded or hits in
that cycle. A granted commit marks the context committed, after which kills are no longer recorded for it, and the job
ends with its write result (corrected or DRAM error).

Completion bound
----------------

The specification allows ``t + 256 + 24 * CONTEXTS`` cycles from a deadline or abort at cycle ``t`` to the first beat
of the record, with ``m_cpl_tready`` high. In the flow the path is:

.. list-table::
   :header-rows: 1

   * - part
     - cycles
   * - kill bit set
     - 1
   * - wait for the context's lock to clear
     - at most 4
   * - kill arbitration, one kill per cycle for all contexts
     - at most ``CONTEXTS``
   * - kill event through the engine
     - 5
   * - completion events, admitted while the 4-entry record queue has room for one more than those in flight
     - one per 4 cycles once the queue is full, the rate at which records leave, so at most ``4 * CONTEXTS``
   * - completion unit, four beats per record
     - overlaps the completion events, 4 more for the last record

That is about ``14 + 5 * CONTEXTS`` cycles for the worst case of every context killed in one cycle, well inside the
bound. The flow never waits for the decoder's abort or for a write that was not committed. The room for completion
events is registered, which keeps the record count off the event selection, so the queue keeps one entry spare for an
event chosen in the cycle the count is taken.

Tables
------

.. list-table::
   :header-rows: 1

   * - window
     - storage
     - rules
   * - programs
     - two 128 x 32 RAMs, one per half
     - each half is checked when written; a refused write answers ``cfg_error`` and leaves the word unchanged
   * - offset sets
     - 128 x 32 flops
     - read by the engine in stage 2
   * - retry state
     - 1024 x 32 RAM
     - seeded in stage 1 of a job event, written back in stage 4 of a corrected job's write-done event

The engine has priority on every table port. A configuration access waits for a cycle in which the engine leaves that
RAM alone, so the two never meet on one word. A seed read and a write-back of the same retry entry in the same cycle
skip the RAM and take the write data. This is the order the specification leaves free, with the write-back first.

Correction-count bias
---------------------

``erf_thr_cal`` holds the bias table (window ``0x0B00``, 64 words in flops) and answers ``bias_req`` five cycles later,
in request order, one request per cycle. The stages are: count plus one, leading-one position of both counts, clamped
log-ratio bin, one table byte per threshold, and the saturating add. For example, 100 corrections from 0 to 1 against 3
from 1 to 0 give ``L(100) = 6`` and ``L(3) = 2``, so bin ``6 - 2 + 8 = 12``, and each offset moves by the table entry of
its page type, threshold and bin 12.

What was run
------------

A smoke testbench outside the repository drove the unit with stub neighbours in the simulator and in Verilator at
``CONTEXTS`` of 4, 8 and 32. It covered the bad-job cases in order, refused step words, hard retry with an offset set
and then adaptive offsets with the bias, retry-state seeding and write-back, exhausted programs, budget refusal at a
step and at a rerun, erased, fail status, all-zero and early escalation, reruns, DRAM error, timeout, abort, an abort
of all contexts in one cycle, a deadline swept across the decode end and the commit, 400 random jobs with
backpressure, and a reset in mid-traffic. The bound checkers in ``dv/sva`` were on throughout. The unit's own
testbench, written from the specification, is separate.

The soft, sweep, neighbor and calibration steps were run in the top-level testbench against the reference model's
output for cases written outside the repository, with the flow, allocator and soft-assembler checkers bound in: the
1-3-5-7 ladder in 7 reads, a re-centred ladder and a delta of the other sign, a ladder stopped by the budget, two-
and three-threshold sweeps with and without a valley at an edge, a neighbor step followed by a neighbor-conditioned soft
step and its calibration (with the LLR mapper taking neighbor bits for every table, see below), calibration without a decoded buffer, a calibrated table kept through a hard step and through a
failed soft step, packet errors in soft steps and sweeps, fail status in a soft-7 and in a neighbor read, and 20 such
jobs at once at ``CONTEXTS`` of 4, 8 and 32 and under backpressure. A rerun of a sweep of more than one threshold was
not compared, because the model issues every sense of a step before it looks at the responses.

The decision stage, split into the pieces described above, was proved equal to a single-block version of stage 3
for every input by a combinational equivalence check run outside the repository, and the 114 runs that ``make test``
held at that point passed unchanged. Synthesis of the unit (``make synth-unit UNIT=erf_flow_seq``) gave the engine
29,173 cells and 259 ps of slack at ideal clocks, against 27,510 cells and 350 ps for the single block. The slack is
lost on the decision path from stage 3 to stage 4, which starts at the event type, whose decode fans out to all four
pieces and to the piece select. The layout estimate of the unit meets the clock by 14 ps. Units whose RTL did not
change moved by up to 236 ps of ideal slack between the two runs (``u_alloc`` here, and ``u_raid`` by 160 ps in ``make
synth``), so figures of this size carry that much spread.

Each piece returns only its changes, and ``erf_flow_decide`` builds the defaults, the grant and the shared exits once.
``dv/formal/erf_flow_decide_equiv.sh`` proves the stage equal to the version whose pieces built whole records, with
SymbiYosys. It takes the earlier files from git at the commit it names, builds a miter of the two versions and proves it
with ``abc pdr``. The stage is combinational, so the proof covers every input. A changed bit in the completion record,
and a dropped second trace entry, each made the miter fail. ``make synth-unit UNIT=erf_flow_decide`` gave the results
below.

.. list-table::
   :header-rows: 1

   * - ``erf_flow_decide``
     - cells
     - area (um2)
     - worst slack at ideal clocks (ps)
     - layout estimate margin (ps)
   * - pieces returning whole records
     - 4,202
     - 453.6
     - 85.3
     - 22
   * - pieces returning their changes
     - 3,497
     - 378.6
     - 73.8
     - 7

Many endpoints of the unit lie within a few tens of picoseconds of the worst one. Intermediate versions of the change,
each proved equal in the same way, gave worst slacks from 60 to 81 ps, so the loss of slack is within the spread
noted above but is not shown to be noise.

With the budget-cut check of stage 2 and the output buffer's second-grant check in place, these top-level tests passed:
``top_many_jobs``, ``top_hard_offset_set``, ``top_z256_hard_offset_set``, the ``dr4``, ``dr8`` and ``dr12`` tests,
``top_abort_mid_packet``, ``top_abort_shared_tag``, ``top_dram_error_cap``, ``top_reset_write_guard``,
``top_backpressure``, ``top_cpl_stall``, ``top_registers`` and ``top_statistics``. The rest of ``make test`` was not run
for this change. Stray cuts forced by a scratch testbench are described in the formal section of the build document.
Synthesis of the unit alone at ``CONTEXTS`` = 32 (``make synth-unit UNIT=erf_flow_seq PARAMS="CONTEXTS=32"``) gave
119,239 cells and a worst slack of 100 ps at ideal clocks, against 118,846 cells and 11 ps for the RTL before the check,
and the layout estimate met the clock by 21 ps against 34 ps. The check is not among the three worst endpoints of the
engine, and both differences lie within the spread between runs noted above.
