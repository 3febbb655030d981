Suhl-ERF interface specification
================================

Suhl-ERF is the read-recovery engine of a 16-channel NVMe SSD controller. Firmware queues one job per page that the main read
path failed to decode. The engine runs the job's step program in one of ``CONTEXTS`` recovery contexts, re-reads the page
through the flash channel sequencer, decodes it with a layered offset min-sum LDPC decoder and writes corrected data to
buffer DRAM. Every accepted job ends in exactly one completion record. This document is what is seen at the ports and
registers. It is written so that the block can be verified from it alone.

Parameters and sizes
--------------------

.. list-table::
   :header-rows: 1

   * - parameter
     - default
     - range
     - meaning
   * - ``CIRC``
     - 256
     - 64, 128, 256
     - circulant size Z
   * - ``CONTEXTS``
     - 32
     - 4 to 32
     - recovery contexts
   * - ``SOFT_BITS``
     - 3
     - 2, 3
     - bits per cell in a soft buffer (3 holds 7 reads, 2 holds 3)
   * - ``STRIPE_MAX``
     - 31
     - 4 to 31
     - largest number of surviving members XORed in a rebuild

A codeword has 144 block columns of Z cells, so N = 144 Z cells (36,864 at Z = 256, 9,216 at Z = 64). Cell ``i`` sits in
block column ``i / Z`` at row ``i mod Z``. The first 128 Z cells are information bits. They form the data page of 16 Z
bytes (4 KiB at Z = 256, 1 KiB at Z = 64), whose last four bytes hold a CRC-32C. The remaining 16 Z cells are parity.

Bit and byte order is little-endian everywhere. Data byte ``k`` holds cells ``8k`` to ``8k + 7`` with cell ``8k`` in bit 0.
On a 128-bit stream, beat ``k`` of a page carries cells ``128k`` to ``128k + 127`` with cell ``128k`` in bit 0, so a page
read is N / 128 beats (288 at Z = 256, 72 at Z = 64) and a DRAM page write is 128 Z / 128 = Z beats.

The CRC-32C is the Castagnoli CRC (polynomial 0x1EDC6F41, reflected, initial value and final XOR 0xFFFFFFFF) over data
bytes 0 to 16 Z - 5. It is stored little-endian in the last four bytes. A page whose CRC field does not match is never
reported as corrected or rebuilt.

Fixed sizes are 16 channels, 8 dies per channel, 2 planes, 4 page types, 4 threshold offsets per read, 64 read tags, 4 soft
buffers, 8 step programs of 16 steps and 32 offset sets.

Ports
-----

The block has one clock, ``clk``, and two synchronous active-high resets. Every ``s_`` port is a slave and every ``m_`` port
a master. Stream ports follow AXI4-Stream and the DRAM port follows AXI4, write channels only.

.. list-table::
   :header-rows: 1

   * - signal
     - direction
     - width
     - description
   * - ``clk``
     - in
     - 1
     - clock, 450 MHz target
   * - ``rst``
     - in
     - 1
     - block reset
   * - ``rst_por``
     - in
     - 1
     - power-on reset, asserted together with ``rst`` at power-up only
   * - ``s_apb_psel``, ``s_apb_penable``, ``s_apb_pwrite``
     - in
     - 1 each
     - APB4 control
   * - ``s_apb_paddr``
     - in
     - 16
     - byte address, bits 1:0 ignored
   * - ``s_apb_pwdata``, ``s_apb_prdata``
     - in, out
     - 32 each
     - APB4 data
   * - ``s_apb_pstrb``
     - in
     - 4
     - must be all ones on writes, otherwise PSLVERR
   * - ``s_apb_pprot``
     - in
     - 3
     - ignored
   * - ``s_apb_pready``, ``s_apb_pslverr``
     - out
     - 1 each
     - APB4 response
   * - ``s_job_tvalid``, ``s_job_tready``, ``s_job_tlast``
     - in, out, in
     - 1 each
     - job queue
   * - ``s_job_tdata``
     - in
     - 64
     - job descriptor beats
   * - ``m_cpl_tvalid``, ``m_cpl_tready``, ``m_cpl_tlast``
     - out, in, out
     - 1 each
     - completion queue
   * - ``m_cpl_tdata``
     - out
     - 64
     - completion record beats
   * - ``m_rd_tvalid``, ``m_rd_tready``, ``m_rd_tlast``
     - out, in, out
     - 1 each
     - read descriptors to the channel sequencer
   * - ``m_rd_tdata``
     - out
     - 64
     - descriptor beats
   * - ``s_rdat_tvalid``, ``s_rdat_tready``, ``s_rdat_tlast``
     - in, out, in
     - 1 each
     - read data and status from the sequencer
   * - ``s_rdat_tdata``
     - in
     - 128
     - read data
   * - ``s_rdat_tuser``
     - in
     - 8
     - read tag and status
   * - ``m_axi_awvalid``, ``m_axi_awready``
     - out, in
     - 1 each
     - write address handshake
   * - ``m_axi_awaddr``
     - out
     - 48
     - page-aligned byte address
   * - ``m_axi_awid``, ``m_axi_awlen``, ``m_axi_awsize``, ``m_axi_awburst``
     - out
     - 4, 8, 3, 2
     - 0, Z - 1, 3'b100, INCR
   * - ``m_axi_awcache``, ``m_axi_awprot``
     - out
     - 4, 3
     - 4'b0011, 3'b000
   * - ``m_axi_wvalid``, ``m_axi_wready``, ``m_axi_wlast``
     - out, in, out
     - 1 each
     - write data handshake
   * - ``m_axi_wdata``, ``m_axi_wstrb``
     - out
     - 128, 16
     - write data and strobes
   * - ``m_axi_bvalid``, ``m_axi_bready``
     - in, out
     - 1 each
     - write response handshake
   * - ``m_axi_bid``, ``m_axi_bresp``
     - in
     - 4, 2
     - write response
   * - ``irq``
     - out
     - 1
     - level interrupt, ``|(ERR_CAUSE & ERR_MASK)``

Reset
-----

``rst`` clears every piece of control state. While it is asserted every ready and valid output is low, so no port accepts or
offers a transfer, and ``irq`` is low. The cycle after ``rst`` is released, ``s_rdat_tready`` is high and stays high, and
``s_job_tready``, ``s_apb_pready`` and ``m_cpl_tvalid`` behave as in normal operation. RAM contents (programs, tables, code
table, retry state) survive ``rst``, but ``TABLE_VALID`` and ``CTRL.ENABLE`` are cleared, so jobs complete as bad jobs with the
reason *unloaded* until firmware sets them again.

The sequencer and the DRAM fabric are not reset with the block. Two guards therefore survive ``rst`` and are cleared only by
``rst_por``:

* Tag quarantine. After ``rst`` without ``rst_por``, all 64 read tags are quarantined, because the sequencer can still answer
  reads issued before the reset. A quarantined tag is freed when a response with its tag ends (the response is dropped and
  ``ERR_CAUSE.STALE_TAG`` set), when ``QUARANTINE`` cycles have passed since ``rst`` was released, or when firmware writes
  ``QUAR_CLEAR``. After ``rst_por`` no tag is quarantined. ``QUARANTINE`` keeps its value through ``rst`` and returns to
  its reset value only with ``rst_por``. Firmware writes ``QUAR_CLEAR`` only once every read issued before the reset has
  been answered, because a late answer could otherwise land in a read of a new job that was given the same tag.
* Write-burst guard. If ``rst`` arrives while a DRAM burst is open or write responses are outstanding, the writer remembers
  the beats still owed and the responses still expected. After ``rst`` it sends the owed beats with ``WSTRB`` all zero and
  ``WLAST`` on the last, and consumes the expected responses, before it issues any new write address. ``STATUS.GUARD`` is
  high meanwhile. The guard's responses never reach a job.

A descriptor stream reset between the two beats of a descriptor leaves the address beat alone. Each beat carries its kind in
bit 63, so the sequencer discards an address beat that is not followed by an offsets beat with the same tag.

Job queue
---------

A job is three 64-bit beats, with ``TLAST`` on the third. ``s_job_tready`` is high while a context is free, and also while
the rest of a malformed job is being discarded. It never depends on ``s_job_tvalid``.

.. list-table:: Job descriptor
   :header-rows: 1

   * - beat
     - bits
     - field
     - rule
   * - 0
     - 15:0
     - job tag
     - any value, echoed in the completion and matched by abort
   * - 0
     - 18:16
     - program
     - 0 to 7
   * - 0
     - 23:20
     - channel
     -
   * - 0
     - 26:24
     - die
     -
   * - 0
     - 28
     - plane
     -
   * - 0
     - 31:30
     - page type
     - 0 lower, 1 middle, 2 upper, 3 top (QLC)
   * - 0
     - 47:32
     - block
     -
   * - 0
     - 59:48
     - wordline
     -
   * - 1
     - 31:0
     - deadline
     - cycles from acceptance, not 0
   * - 1
     - 37:32
     - read budget
     - 1 to 63 reads
   * - 1
     - 41:40
     - defect slot
     - 0 none, 1 slot 0, 2 slot 1, 3 is a field error
   * - 2
     - 47:0
     - DRAM address
     - aligned to the page size (16 Z bytes)
   * - all
     - others
     - reserved
     - must be zero

A job is accepted when its third beat is accepted. It is then a bad job, with no read issued, in the first matching case of
this list:

1. ``TLAST`` on beat 0 or 1 ends the job there, reason *TLAST*. ``TLAST`` missing on beat 2 gives the same reason, and the
   beats up to and including the next ``TLAST`` are discarded.
2. ``CTRL.ENABLE`` is clear, or one of ``TABLE_VALID`` bits 0 to 4 is clear, or a defect slot (field value 1 or 2) is named while bit 7 is clear:
   reason *unloaded*.
3. A reserved bit is set, the budget or deadline is 0, or the defect slot field is 3: reason *field*.
4. The DRAM address is not page-aligned: reason *align*.

The tag of a bad job is taken from beat 0. A bad job completes through the completion queue like any other job.

Read descriptors
----------------

Each read is two beats on ``m_rd``: an address beat, then an offsets beat with ``TLAST``. Bit 63 is 0 on the address beat and 1
on the offsets beat.

.. list-table:: Address beat
   :header-rows: 1

   * - bits
     - field
   * - 5:0
     - read tag
   * - 6
     - kind, 0 page read, 1 level sense
   * - 9:7
     - read level for a level sense (1 to 7), 0 for a page read
   * - 13:10
     - channel
   * - 16:14
     - die
   * - 17
     - plane
   * - 19:18
     - page type
   * - 35:20
     - block
   * - 47:36
     - wordline
   * - 62:48
     - zero

.. list-table:: Offsets beat
   :header-rows: 1

   * - bits
     - field
   * - 5:0
     - read tag, as in the address beat
   * - 39:8
     - four signed 8-bit threshold offsets, slot ``k`` in bits ``8k + 15 : 8k + 8``
   * - 62:40, 7:6
     - zero

A page read senses the page type's thresholds, threshold ``k`` moved by offset slot ``k``. The offsets beat always carries
all four offsets of the read, including slots that the page type does not use. Offsets computed from a center and a delta
saturate to -128 to 127. A level sense senses one read level moved by offset slot 0 and returns one bit per cell. It
carries the job's page type in its address beat. The thresholds of the lower, middle and upper pages are these read
levels:

.. list-table:: Read levels
   :header-rows: 1

   * - page type
     - threshold 0
     - threshold 1
     - threshold 2
   * - lower
     - 1
     - 5
     -
   * - middle
     - 2
     - 4
     - 6
   * - upper
     - 3
     - 7
     -

The engine issues at most one read every two cycles and at most ``CAP[c]`` reads outstanding on channel ``c``. A read is
outstanding from its address beat until the last beat of its response. Reads issued before the last ``rst`` do not count
against ``CAP``. A lowered ``CAP`` applies to reads issued after the write.

A read counts in the record and against the budget from the cycle the engine queues it for ``m_rd``. Its address beat
follows four cycles later while ``m_rd_tready`` is high, and later while it is low. A queued read is sent even when its
step or job has ended meanwhile, and its response is stale. With ``m_rd_tready`` held low, a completion record can
therefore count a read whose descriptor comes after the record.

Read data
---------

The sequencer answers every descriptor with exactly one response. Responses to different reads never interleave beat by
beat but return in any order. ``s_rdat_tuser`` bits 5:0 carry the tag and bits 7:6 the status (0 OK, 1 fail, 2 and 3
count as fail). The sequencer drives the tag on every beat of a response. The engine takes the tag and status from the
first beat and ignores them on later beats. The first beat the engine accepts after ``rst`` counts as the first beat of a
response, so the tail of a response cut by ``rst`` is handled as a response of its own tag (a quarantined one).

.. list-table:: Response classes
   :header-rows: 1

   * - response
     - class
   * - N / 128 beats, status OK, ``TLAST`` on the last only
     - good
   * - one beat, status fail, ``TLAST``
     - fail status
   * - ``TLAST`` before beat N / 128
     - short
   * - no ``TLAST`` on beat N / 128 (the beats up to ``TLAST`` are dropped)
     - long
   * - first beat status fail without ``TLAST``
     - long (sets ``ERR_CAUSE.LONG`` only)

A good page read of the job's own page is classified further. It is *erased* when it has fewer zero cells than
``ERASED_LIMIT`` and *all-zero* when it has fewer one cells than ``ZERO_LIMIT``. Stripe member reads are classified the same
way, and an erased or all-zero member fails. Level senses and neighbor reads are never classified.

A response whose tag is free or quarantined is dropped whole, counted in ``STAT_RESP_DROPPED``, and sets
``ERR_CAUSE.STALE_TAG``. Every other response returns its tag and channel credit when it ends, and the engine decides
once whether it is live. It is live if its context is still in the step that issued the read when the engine takes the
response's read-done event, seven or more cycles after the last beat and later while events queue. A live response
counts in its class and sets the cause of its class (``SHORT``, ``LONG`` or ``FAIL_STATUS``). Otherwise the response is
*stale*. It is dropped and counted in ``STAT_RESP_DROPPED``, sets no cause, and nothing else happens. A response whose
step was left before it ended may be dropped at once, and a step left in the middle of a packet receives none of that
packet's later beats. The first live abnormal response (short, long or fail status) of a step other than a rebuild ends
the step, so every later response of that step is stale.

Completion records
------------------

A completion record is four 64-bit beats with ``TLAST`` on the fourth. The completion queue holds up to ``CONTEXTS``
records. While ``m_cpl_tready`` is held low and jobs keep arriving, the engine accepts them until every context holds an
ended job whose record has no room. By then it has accepted 2 ``CONTEXTS`` + 4 or 2 ``CONTEXTS`` + 5 jobs (12 or 13 at
``CONTEXTS`` 4). Their records are the queue's ``CONTEXTS`` records, the record held on ``m_cpl``, three
or four records that wait in the engine ahead of the queue, and one record in every context.

.. list-table:: Completion record
   :header-rows: 1

   * - beat
     - bits
     - field
   * - 0
     - 15:0
     - job tag
   * - 0
     - 18:16
     - outcome
   * - 0
     - 23:20
     - reason
   * - 0
     - 29:24
     - reads issued for the job, stale reads included
   * - 0
     - 36:32
     - iterations of the last decode (0 if none)
   * - 0
     - 37
     - first syndrome weight valid
   * - 0
     - 47:40
     - steps started (saturates at 255)
   * - 0
     - 63:48
     - first syndrome weight of the job's first decode
   * - 1
     - 31:0
     - latency, cycles from acceptance to the first cycle the record's first beat is valid
   * - 1
     - 47:32
     - 0-to-1 corrections of the last decode
   * - 1
     - 63:48
     - 1-to-0 corrections of the last decode
   * - 2
     - 31:0
     - the context's four offsets at completion
   * - 2
     - 35:32
     - index of the last step started
   * - 2
     - 47:40
     - decodes run (saturates at 255)
   * - 2
     - 55:48
     - trace entries written (saturates at 255)
   * - 3
     - 63:0
     - step trace, eight entries of ``{step[3:0], result[3:0]}``, entry 0 in bits 7:0 the newest

All other bits are zero. Trace entries that were never filled are zero. The offsets of a bad job refused at acceptance
(*TLAST*, *unloaded*, *field* or *align*) are 0. A step is *started* when it has passed its budget check and been granted
its soft buffers (a sweep holds none), before its first read, and an LLR calibration step when it finds a decoded buffer.
A rerun after a packet error is a new start of the same step. A step refused for budget is not started, but it does write
a trace entry.

.. list-table:: Outcomes
   :header-rows: 1

   * - code
     - outcome
     - meaning
   * - 0
     - corrected
     - decoded with zero syndrome and a good CRC, written to DRAM
   * - 1
     - rebuilt
     - rebuilt from its stripe, decoded, written to DRAM
   * - 2
     - erased
     - the page reads as erased
   * - 3
     - uncorrectable
     - see the reason
   * - 4
     - bad job
     - see the reason
   * - 5
     - timeout
     - the deadline passed before the commit point
   * - 6
     - aborted
     - an abort named the job's tag before the commit point
   * - 7
     - DRAM error
     - the write response was SLVERR or DECERR

.. list-table:: Reasons
   :header-rows: 1

   * - code
     - reason
   * - 0
     - none
   * - 1
     - program exhausted
   * - 2
     - budget
   * - 3
     - dead die
   * - 4
     - RAID member
   * - 5
     - field
   * - 6
     - TLAST
   * - 7
     - align
   * - 8
     - unloaded
   * - 9
     - die not in its stripe group
   * - 10
     - bad step (a step word that is no longer valid when the step starts)

.. list-table:: Step results in the trace
   :header-rows: 1

   * - code
     - result
   * - 0
     - decode converged with a good CRC
   * - 1
     - decode reached its iteration limit
   * - 2
     - decode converged with a bad CRC
   * - 3
     - short or long packet, step rerun
   * - 4
     - second short or long packet, failure target taken
   * - 5
     - fail status
   * - 6
     - erased
   * - 7
     - all-zero
   * - 8
     - budget too small
   * - 9
     - sweep done
   * - 10
     - sweep valley at an edge
   * - 11
     - early escalation on the first syndrome weight
   * - 12
     - stripe member failed
   * - 13
     - step abandoned by deadline or abort
   * - 14
     - LLR calibration done
   * - 15
     - reads done, no decode in this step

Step programs
-------------

A program is up to 16 steps, each a 64-bit word. A job starts at step 0 of its program. Each step names a failure target,
the step taken when the step fails. A target of 16 ends the job as uncorrectable, *program exhausted*, and so does reaching a
step whose opcode is 0. The step after step 15 is the end, so going on from step 15 ends the job the same way.

.. list-table:: Step word
   :header-rows: 1

   * - bits
     - field
     - use
   * - 3:0
     - opcode
     - 0 end, 1 hard retry, 2 threshold sweep, 3 soft read, 4 LLR calibration, 5 neighbor read, 6 RAID
   * - 8:4
     - failure target
     - 0 to 15, or 16 for the end
   * - 13:9
     - iteration limit
     - 1 to 30, for every opcode that decodes
   * - 16:14
     - LLR table
     - 0 hard, 1 to 3 soft 3, 5 and 7, 4 RAID, 5 neighbor-conditioned, 7 calibrated. 6 is reserved and must not be used,
       although the step check does not refuse it.
   * - 17
     - adaptive
     - hard retry: 1 reads at the context's offsets, 0 loads offset set first
   * - 22:18
     - offset set
     - hard retry with adaptive clear
   * - 25:23
     - reads
     - soft read: 3, 5 or 7
   * - 26
     - extend
     - soft read: extend the reads already in the buffer
   * - 27
     - neighbor
     - soft read: decode with the neighbor-conditioned table
   * - 39:32
     - delta
     - soft read: offset step between reads
   * - 43:40
     - threshold mask
     - sweep: thresholds swept
   * - 51:44
     - sweep step
     - sweep: offset step between senses
   * - others
     - reserved
     - zero

A step word is checked when each half is written, each half on its own fields. The write answers PSLVERR and the word is left unchanged when the opcode
is above 6, the failure target above 16, the iteration limit outside 1 to 30 for an opcode that decodes, the read count of a
soft step is not 3, 5 or 7 or is above ``2^SOFT_BITS - 1``, or a reserved bit is set.

Hard retry. The step needs one read. If *adaptive* is clear, the context's four offsets are first loaded from offset set
``offset set`` for the job's page type. The page is read at the context's offsets and decoded with LLR table 0 and the step's
iteration limit.

Soft reads, sweeps, neighbor reads and LLR calibration. These steps are computed in integers, and their reads,
offsets, classes and calibrated tables are specified bit for bit in *Soft reads and calibration rules*, which is part
of this specification.

Adaptive offsets. When a job starts, its context's offsets are seeded from the retry-state entry of its channel, die, plane
and page type (all zero while ``TABLE_VALID`` bit 5 is clear). After every failed decode, each offset ``k`` moves by
``BIAS[page type][k][r]``, where ``r`` is the log-ratio bin of the decode's corrections. With ``L(x)`` the position of the
leading one of ``x + 1`` (``L(0) = 0``, ``L(1) = 1``, ``L(3) = 2``), ``r = clamp(L(c01) - L(c10), -8, 7) + 8``, where
``c01`` counts cells whose channel hard decision was 0 and decoded value is 1, and ``c10`` the reverse. The sum saturates to
-128 to 127. The table is signed per threshold and per bin, including the middle bin, so firmware can move all thresholds
of a page the same way (for retention) or opposite ways.

Each job's corrected completion writes the context's offsets back to the retry-state entry, unless ``TABLE_VALID`` bit 5 is
clear.

Budget. A step whose reads do not fit in what is left of the job's budget is not started, the trace records *budget*, and the
job completes as uncorrectable, *budget*. The issuer checks the budget again before every single read. Reads issued never
exceed the budget.

Packet errors. A short or long packet in a reading step reruns the step once, from a load, and only if the budget holds
the whole step again. Otherwise the trace records the rerun and then *budget*, and the job completes as uncorrectable,
*budget*. A second short or long packet in the same step takes the failure target. The first live short, long or
fail-status response of a step other than a rebuild stops the step's remaining reads as it ends. A read that the engine
queued no later than the cycle after that response's last beat is still sent, its address beat up to five cycles after
that last beat while ``m_rd_tready`` is high, and its response is stale. A fail status on a read of the job's own page, an
all-zero page, and a first syndrome weight above ``SYND_LIMIT`` at the end of the first iteration of the job's first
decode, are dead-die escalations. They jump to the first RAID step of the program, or without one complete as
uncorrectable, *dead die*. A stripe member's decode and the decode of a rebuilt page never escalate on the weight, even
when one of them is the job's first decode. An erased page completes as erased without a decode. A page that is both
erased and all-zero (possible only with very large limits) counts as erased. Early escalation on the weight wins even when
the first iteration holds: the decode then reports one iteration, no corrections, and no bias is applied.

Decodes. When a decode converges and its CRC is good, the page is written to DRAM and, after an OKAY or EXOKAY response, the
job completes as corrected. A decode that converges with a bad CRC, or reaches its limit, is a failed decode.

Deadline and abort. A job times out when ``deadline`` cycles have passed since it was accepted. An abort names a job tag
and hits every running job with that tag. The stop cycle ``t`` is the deadline cycle, the acceptance cycle plus
``deadline``, or the abort cycle, in which the abort's APB write completes. A stop in time before the commit point ends
the job as timeout or aborted. A waiting or running decode is dropped, and so is an unstarted DRAM write. The stop
reaches the read issuer within 10 + ``CONTEXTS`` cycles of ``t``. Reads of the job not queued by then are dropped, and a
read queued before then is still sent and counts in the record (Read descriptors). A response of the job counts in its
class only if its last beat came seven or more cycles before ``t``, and every later response of the job is stale (Read
data). The commit point is the first cycle ``m_axi_awvalid`` is asserted for the job's page. After it the job completes
with its decode outcome (corrected, rebuilt or DRAM error). An abort of a tag with no running job, or of a job already
past its commit point or completion, has no effect.

A job stopped at cycle ``t`` completes with an outcome that depends on the phase it was in at ``t``:

.. list-table:: Outcome of a stopped job
   :header-rows: 1

   * - phase at ``t``
     - outcome
   * - reading, waiting for or running a decode, or waiting for the writer, with the commit point later than ``t + 4``
       or never reached
     - timeout or aborted, with reason none, and the page is not written
   * - commit point at or before ``t + 4``
     - the decode outcome, which is corrected, rebuilt or DRAM error
   * - completion record already queued, with an outcome that writes no page
     - that record

The margin of four cycles lets a stop meet a write address that the engine has already decided on. A stop that
arrives earlier always wins.

The completion record of a job that times out or is aborted at cycle ``t`` has its first beat valid by ``t + 256 + 24 *
CONTEXTS``, and so does the record that was already queued at ``t``. If the job's write address was issued, the bound
grows by ``2 * (Z + 512)``, which assumes every write response within 512 cycles of its last data beat. The bound
depends on how long the consumers hold the engine back. It grows by one for every cycle from ``t`` to the record in
which ``m_cpl_tvalid``, ``m_axi_awvalid`` or ``m_axi_wvalid`` is high while its ready is low, whichever job the held
beat belongs to. With ``m_cpl_tready``, ``m_axi_awready`` and ``m_axi_wready`` held high the bound is the fixed figure.

Decoding
--------

The decoder is specified bit for bit, because iteration counts, syndrome weights and correction counts appear in the
completion record.

Code. The parity-check matrix has 16 layers of Z rows and 144 block columns. The code table lists 576 circulants, 36 per
layer, in pass-1 order. Entry ``(l, c, s)`` in layer ``l`` connects row ``r`` of the layer to cell ``c Z + ((r + s) mod Z)``.
Check row ``(l, r)`` is satisfied when the XOR of its connected cells is 0. A block column appears at most once per layer.

Channel values. Each cell's class is its bin (the number of reads that returned 1), or for the neighbor-conditioned table
``8 * neighbor + bin``. Its channel LLR is the 5-bit signed entry of the decode's LLR table for that class, or 0 when the
cell's bitline is set in the job's defect slot. A positive LLR favors 0. The cell's channel hard decision is 1 when its bin
is at least ``(reads + 1) / 2`` (integer division), whatever its defect bit.

Arithmetic. Posteriors (APP) are 9-bit signed. Check messages are 6-bit signed with magnitude up to 31. Three fields of
``DEC_OFFSET`` select the arithmetic of a decode: the offset ``b`` (bits 1:0), *scale* (bit 4) and *fine* (bit 5). With
fine clear, ``A = 127`` and the channel gain ``g`` is 1. With fine set, ``A = 255`` and ``g = 2``. ``sat`` saturates to
``-A`` to ``A``. The fields are sampled when a decode starts and hold for the whole decode. The reset value (``b = 1``,
scale and fine clear) gives the arithmetic of an 8-bit APP.

A decode may wait in the decoder's queue behind others, and the ports do not show when it starts. A decode posted before
a ``DEC_OFFSET`` write and started after it can therefore use either value. Firmware that must know which value a decode
uses writes ``DEC_OFFSET`` while ``STATUS.IDLE`` is set.

1. The APP of every cell starts at ``g`` times its channel LLR. The stored check messages of the first iteration are
   taken as zero.
2. Layers run 0 to 15 in every iteration. Pass 1 of layer ``l`` visits its 36 circulants in pass-1 order ``p = 0 .. 35``. For
   row ``r``, ``Q[p] = sat(APP[cell] - R_old[p])``.
3. For each row: ``m1`` and ``m2`` are the smallest and second-smallest ``|Q[p]|``, ``i`` is the first ``p`` where ``|Q[p]| =
   m1`` (the strictly smaller value wins, ties keep the earlier), ``S`` is the XOR of the signs of ``Q[p]`` (``Q < 0`` is
   1), and each edge keeps its own sign.
4. Pass 2 writes ``APP[cell] = sat(Q[p] + R_new[p])``, where ``R_new[p]`` has magnitude ``min(max(s - b, 0), 31)`` and
   negative sign when ``S`` XOR the sign of ``Q[p]`` is 1. Here ``m = m2`` when ``p = i`` and ``m1`` otherwise, and ``s =
   m`` with scale clear or ``s = floor(3 m / 4)``, that is ``(m + 2 m) >> 2``, with scale set. For example, with scale set
   and ``b = 0`` a minimum of 10 gives a magnitude of 7, and a minimum of 255 gives 31. The same magnitudes and signs are
   ``R_old`` in the next iteration. Pass 2 may write in another order than pass 1. The result is the same.
5. An iteration *holds* when every row, on the APP values read in its pass 1, has an even number of negative values, and no
   APP value written in pass 2 has a sign different from the value read in pass 1. A value of 0 counts as positive.
6. The decode stops after the first iteration that holds (converged, iterations = its number) or after the iteration limit
   (not converged, iterations = the limit).
7. The decision of a cell is 1 when its final APP is negative. The first syndrome weight is the number of rows that the
   channel hard decisions do not satisfy. ``c01`` and ``c10`` compare the channel hard decisions with the decisions.

A converged decode writes the information cells to an output slot and checks the CRC. The decoder takes about 576 cycles per
iteration when the table is ordered for it. Any valid table decodes to the same result, only slower.


Stripe rebuild
--------------

A RAID step rebuilds the job's page from the other members of its stripe group. Every die belongs to at most one group,
and a group lists up to ``STRIPE_MAX + 1`` member dies, the job's own die and one parity member among them. All members
share the job's plane, block, wordline and page type.

The stripe map has two parts. The group table has one word per die, at index ``channel * 8 + die``: bits 4:0 hold the
group and bit 8 says the die belongs to a group. The member table has ``STRIPE_MAX + 1`` words per group, at index ``group
* 32 + member``: bits 3:0 hold the channel, bits 6:4 the die, bit 8 marks a valid entry and bit 9 the parity member.
A write to a member index above ``STRIPE_MAX`` answers PSLVERR.

When the step starts it checks three things in order. With ``TABLE_VALID`` bit 6 clear the job completes as
uncorrectable, *RAID member*, with trace result 12, and the step does not count as started. The job's die must then have
a valid group entry and appear in its group's member table. Otherwise the job completes as a bad job, reason *die not in
its stripe group*, after the reads it has already issued, and with no trace entry for the step. The surviving members are
the valid entries other than the job's own die, taken in member-table order. A step whose budget left is smaller than the
number of surviving members is refused for budget like any other step. Every member read, re-reads included, is checked
against the budget again, and one that does not fit ends the job as uncorrectable, *RAID member*.

Each rebuild holds one of two accumulators, which it takes in request order. It then takes two landing buffers and
keeps them until its last member has been folded in. Members are read as page reads at the retry-state offsets of the
member's own die (zero while ``TABLE_VALID`` bit 5 is clear), one into each landing buffer. The first two are read
together. After that a landing buffer is read again as soon as its member has been folded in or has failed, unless the
other buffer's read is still out, in which case it waits for that read to end. A failed member is read again before
any new member, and no new member is read while another is on its second try. Two buffers that become free together
are read together again. Member reads are
classified as erased or all-zero with the same limits as the job's own page. A member read that ends in fail status, a
short or long packet, or an erased or all-zero page fails the member.

Each member is decoded with LLR table 0, one read, no defect slot and the step's iteration limit. Member decodes count in
the record's decode count and last-decode fields, and the job's first decode gives the first syndrome weight even when it
is a member's. They never escalate and never bias the offsets. Its final pass only checks the member.
A member counts when its decode converges and, except for the parity member, its CRC is good. Only then does a second pass
of 144 cycles XOR the corrected codeword into the accumulator. A member that fails is read once more if the budget allows.
A member that fails twice, or that cannot be read again within the budget, ends the job as uncorrectable, *RAID member*,
and the trace records result 12. The job ends once the decoder has returned the result of any member decode of the job
that is running, so that decode counts in the record. The job has read every member before the lost one in the walk and
may have read members after it, depending on the order in which reads and decodes finished, so its read count is not
fixed. A member bitmap keeps each member from counting twice.

When every surviving member is in, the accumulator is decoded as a hard input (each cell's bin is its accumulator bit,
with one read) with LLR table 4, no defect slot and the step's iteration limit. A converged decode with a good CRC is
written to DRAM and the job completes as rebuilt. A failed decode takes the step's failure target without biasing the
offsets, because the page was not read from the job's die. The step writes one trace entry, with the
result of the final decode or result 12.

The decoder is the only resource that every member needs, so a rebuild that runs alone is bound by its member decodes.
The rebuild time is counted from the address beat of the first member read to the first beat of the completion record.
With CIRC 64, members that converge in one iteration, a sequencer latency of 770 cycles from descriptor to first data
beat, no gaps in the read data and every ready held high, a rebuild of S survivors that runs alone takes at most
1,100 S + 2,526 cycles. The second term is three member-read times of 842 cycles (the latency and 72 beats). This gives
6,926 cycles at 4 survivors and 36,626 cycles at 31.

The stripe map is not cleared at power-up, so firmware writes every group and member word before it sets
``TABLE_VALID`` bit 6. A rebuild does not extend or reuse soft buffers of earlier steps. Dead-die escalation releases the job's buffers before
its RAID step asks for its own.

Registers
---------

Registers are 32 bits wide at the byte offsets below. Reserved bits read as zero and ignore writes. An access to an address
that no register or table occupies answers PSLVERR, and so does a write with ``PSTRB`` not all ones, a write to a read-only
register and a refused table write. Every access takes at least one wait state.

.. list-table::
   :header-rows: 1

   * - offset
     - name
     - access
     - reset
     - fields
   * - 0x000
     - ``ID``
     - RO
     - 0x45524610
     - 31:8 ``IDENTIFIER`` (0x455246, "ERF" in ASCII), 7:4 ``MAJOR`` version (1), 3:0 ``MINOR`` version (0)
   * - 0x004
     - ``CONFIG``
     - RO
     - parameters
     - 9:0 ``CIRC``, 15:10 ``CONTEXTS``, 17:16 ``SOFT_BITS``, 23:18 ``STRIPE_MAX``
   * - 0x008
     - ``CTRL``
     - RW
     - 0
     - 0 ``ENABLE``
   * - 0x00C
     - ``TABLE_VALID``
     - RW
     - 0
     - 0 code table, 1 programs, 2 offset sets, 3 LLR tables, 4 bias table, 5 retry state, 6 stripe map, 7 defect bitmaps
   * - 0x010
     - ``STATUS``
     - RO
     - 0x1
     - 0 ``IDLE`` (no job, decoder and writer idle), 1 ``QUARANTINE`` (a tag quarantined), 2 ``GUARD``, 15:8 number of
       busy contexts. ``IDLE`` is clear from the cycle after the first beat of a job is accepted, and while the rest of a
       malformed job is discarded.
   * - 0x014
     - ``ERR_CAUSE``
     - RW1C
     - 0
     - 0 ``STALE_TAG``, 1 ``SHORT``, 2 ``LONG``, 3 ``FAIL_STATUS``, 4 ``BAD_JOB``, 5 ``DRAM``. ``SHORT``, ``LONG`` and
       ``FAIL_STATUS`` are set by a live response of that class when the engine takes its read-done event (Read data).
   * - 0x018
     - ``ERR_MASK``
     - RW
     - 0
     - same bits as ``ERR_CAUSE``
   * - 0x01C
     - ``ABORT``
     - WO, reads 0
     - 0
     - 15:0 job tag to abort
   * - 0x020
     - ``QUARANTINE``
     - RW
     - 0x10000, by ``rst_por`` only
     - 23:0 quarantine time in cycles
   * - 0x024
     - ``QUAR_CLEAR``
     - WO, reads 0
     - 0
     - writing bit 0 as 1 frees every quarantined tag
   * - 0x028
     - ``ERASED_LIMIT``
     - RW
     - 0x200
     - 15:0
   * - 0x02C
     - ``ZERO_LIMIT``
     - RW
     - 0x200
     - 15:0
   * - 0x030
     - ``SYND_LIMIT``
     - RW
     - 0xFFFF
     - 15:0 first syndrome weight that escalates when exceeded
   * - 0x034
     - ``DEC_OFFSET``
     - RW
     - 0x1
     - 1:0 min-sum offset ``b``, 4 scale, 5 fine (Decoding). Sampled when a decode starts, so a decode posted before a
       write and started after it uses either value. Write it while ``STATUS.IDLE`` is set to know which applies.
   * - 0x038
     - ``FLAT_LIMIT``
     - RW
     - 0
     - 15:0 curvature limit of a flat valley
   * - 0x03C
     - ``CYCLE``
     - RO
     - 0
     - free-running cycle counter
   * - 0x040 + 4c
     - ``CAP[c]``
     - RW
     - 0x4
     - 5:0 outstanding recovery reads allowed on channel ``c`` (0 blocks the channel)

Table windows
-------------

Tables are written and read one 32-bit word at a time. A table may be written while jobs run, except the code table. The
rules for each are given with it.

.. list-table::
   :header-rows: 1

   * - base
     - table
     - word index
     - word contents
   * - 0x0400
     - programs
     - ``(program * 16 + step) * 2 + half``
     - half 0 is step bits 31:0, half 1 bits 63:32
   * - 0x0800
     - offset sets
     - ``set * 4 + page type``
     - four signed offsets, slot ``k`` in bits ``8k + 7 : 8k``
   * - 0x0A00
     - static LLR tables 0 to 5
     - ``table * 4 + class / 4``, 0 to 23
     - byte ``class mod 4`` holds the LLR in bits 4:0; reads return it sign-extended to 8 bits. Words 24 to 63 answer
       PSLVERR.
   * - 0x0B00
     - bias table
     - ``page type * 16 + threshold * 4 + bin / 4``
     - byte ``bin mod 4`` holds a signed 8-bit amount
   * - 0x1000
     - retry state
     - ``{channel, die, plane, page type}``
     - four signed offsets
   * - 0x2000
     - code table, pass 1
     - circulant 0 to 575
     - 7:0 block column, 15:8 shift, 16 last in layer
   * - 0x3000
     - code table, pass 2
     - ``layer * 36 + slot``
     - 5:0 pass-1 position written in this pass-2 slot
   * - 0x4000
     - stripe group table
     - ``channel * 8 + die``
     - 4:0 group, 8 valid
   * - 0x5000
     - stripe member table
     - ``group * 32 + member``
     - 3:0 channel, 6:4 die, 8 valid, 9 parity
   * - 0x8000 + 0x2000 s
     - defect slot ``s``
     - cells ``32 w`` to ``32 w + 31``
     - one bit per cell, cell ``32 w`` in bit 0

Write and read rules:

* Programs. A job reads each step word when the step starts. A write takes effect for steps started after it. A half-written
  step that fails its check when the step starts ends the job as a bad job, *bad step*.
* Offset sets, LLR tables and the bias table are read when used (at read issue, decode start and bias). A write takes effect
  for uses after it.
* Retry state. A job reads its entry when it starts and writes it on a corrected completion. Firmware writes and the engine's
  write-backs to one entry, and write-backs of two contexts to one entry, are in a free order and the last write stays.
* Code table. A write while ``CTRL.ENABLE`` is set or the decoder is busy answers PSLVERR and changes nothing. So does a block
  column above 143, a shift of ``CIRC`` or more, a last-in-layer bit on an entry whose index is not 35 mod 36 (or missing on
  one whose index is), a pass-2 position above 35 or a reserved bit. Any write clears ``TABLE_VALID`` bit 0. Each layer's 36
  pass-2 entries must be a permutation of 0 to 35. This is not checked.
* Defect bitmaps are read during a decode's initialization. A write during a decode that uses the slot gives that decode
  either value for the word written.

Abort and completion meet in a free order at the completion of the job, as the table *Outcome of a stopped job*
gives: an abort that arrives after the job's completion record was queued has no effect, and one that arrives more than
four cycles before the commit point makes the outcome aborted.

Statistics
----------

The statistics window at 0x100 to 0x1FF holds 32-bit counters of what the engine has done since the last reset or clear.
Every counter saturates at 0xFFFFFFFF and stays there until it is cleared. Counters are read-only. Writing ``STAT_CLEAR``
with bit 0 set clears all of them at once, and a write with bit 0 clear does nothing. Any other write in the window, and a
read of a word above 0x19C, answers PSLVERR. ``rst`` clears every counter.

.. list-table::
   :header-rows: 1

   * - offset
     - name
     - counts
   * - 0x100
     - ``STAT_CLEAR``
     - WO, reads 0
   * - 0x104
     - ``STAT_PAGE_READS``
     - address beats accepted on ``m_rd`` with kind 0 (page read)
   * - 0x108
     - ``STAT_LEVEL_SENSES``
     - address beats accepted on ``m_rd`` with kind 1 (level sense)
   * - 0x10C
     - ``STAT_RESP_GOOD``
     - live good responses, erased and all-zero pages included
   * - 0x110
     - ``STAT_RESP_SHORT``
     - live short responses
   * - 0x114
     - ``STAT_RESP_LONG``
     - live long responses
   * - 0x118
     - ``STAT_RESP_FAIL``
     - live fail-status responses
   * - 0x11C
     - ``STAT_RESP_DROPPED``
     - stale responses, and responses with a free or quarantined tag
   * - 0x120
     - ``STAT_DECODES``
     - decodes started
   * - 0x124
     - ``STAT_DECODE_RESULTS``
     - decodes that ran to a result, converged or not (an abandoned decode has none)
   * - 0x128
     - ``STAT_ITERATIONS``
     - decoder iterations, those of abandoned decodes included
   * - 0x12C
     - ``STAT_STALLS``
     - cycles in which the decoder held back a column read that would meet a pending write of the same column
   * - 0x130
     - ``STAT_EARLY``
     - decode results stopped at the end of the first iteration on the first syndrome weight
   * - 0x134
     - ``STAT_BUF_WAIT``
     - cycles in which at least one context waits for a soft-buffer grant
   * - 0x138
     - ``STAT_BUF_WAIT_SUM``
     - the number of waiting contexts, added up over all cycles
   * - 0x13C
     - ``STAT_ERRORS``
     - ``ERR_CAUSE`` set events, one per cause per cycle, whether the bit was already set or not
   * - 0x140 + 4o
     - ``STAT_JOBS[o]``
     - completion records of outcome ``o`` (0 to 7)
   * - 0x160 + 4b
     - ``STAT_LATENCY[b]``
     - completion records whose latency falls in bin ``b`` (0 to 15)

Every response on ``s_rdat`` adds one to exactly one of the five response counters. A response with a free or quarantined
tag is counted when it ends. Any other response is counted by the time the engine takes or drops its read-done event (Read
data). The sum of the five counters therefore trails the number of responses whose last beat was accepted by the responses
whose read-done event still waits. A completion record is counted, by outcome and by latency, when its beat 1 is accepted
on ``m_cpl``. Its latency bin is the position of the leading one of the latency field, so bin ``b`` holds latencies from
``2^b`` to ``2^(b+1) - 1``. Bin 0 also holds latency 0, and bin 15 holds every latency of ``2^15`` cycles or more. A
latency of 1,000 cycles, for example, falls in bin 9. Until a counter saturates, the 16 bins add up to the sum of the
eight ``STAT_JOBS`` counters.

A counter shows an event a few cycles after it is seen at the ports. Events in the cycle that the ``STAT_CLEAR`` write
completes, and later, are always counted. Events in the 16 cycles before may or may not be counted, and older ones are
gone. A read that follows the clearing write never returns a count from before the clear. A response that is counted
when the engine takes or drops its read-done event is an event of that cycle, in its response counter and, for the causes
``SHORT``, ``LONG`` and ``FAIL_STATUS``, in ``STAT_ERRORS``. A response that ended long before the clear can therefore
still be counted after it.
