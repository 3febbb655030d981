RAID unit
=========

The RAID unit (``erf_raid``) rebuilds a page from the other members of its stripe. It holds the stripe map, walks a
rebuild's members in table order and owns two accumulators of N cells each. The flow sequencer reads and decodes the
members, and the decoder folds every member that decoded well into the accumulator, then decodes the accumulator as the
rebuilt page. Since a raw XOR of 30 noisy members carries about 30 times their error rate, only corrected codewords are
ever folded in.

.. list-table::
   :header-rows: 1

   * - module
     - job
   * - ``erf_raid``
     - group lookup, survivor count, accumulator queue and ownership, member walk, member bitmap, events to the flow
   * - ``erf_raid_map``
     - group table in flops, member table as one 32-word RAM per member position, configuration window
   * - ``erf_raid_acc``
     - one accumulator, a single-port RAM of 72 words of two block columns, with its fold and read ports

A rebuild, step by step
-----------------------

1. The RAID step starts. The flow releases the job's buffers and sends a rebuild request with the job's channel, die,
   plane, page type and the budget left.
2. The unit reads the die's group word, then the group's whole member row, one entry from each member RAM in one cycle.
   It compares every entry with the job's die in parallel, so the survivors are the valid entries that do not match,
   and counts them with an adder tree. The answer is a refusal (map unloaded, die not in its group, or budget) or a
   place in the wait queue.
3. The wait queue grants accumulators in request order. It holds one entry per context, so a context that asks again
   while an older request of its own still waits takes over that entry and its place. A head whose context has moved
   on is dropped. The grant goes to the flow as a *ready* event with the accumulator number.
4. The flow asks the allocator for two landing buffers, which the rebuild keeps until its last member is folded in.
5. Each landing slot is filled by one RAID unit answer at a time. A slot whose member failed once asks for the same
   member again, and otherwise the slot asks for the next member of the walk, the lowest survivor not yet handed out.
   The answer carries the member's channel, die and parity mark, and the engine reads that die's retry state while the
   answer passes stage 1, so the member reads at its own offsets.
6. The first two members go out as one pair group. The read issuer issues the first read and then moves the second
   member's die, offsets and buffer into place for the second.
7. A member that arrives is hard-decoded with table 0. The context keeps one decode at a time in the decoder queue, so a
   member that lands while the other slot's member decodes waits for that result.
8. The decoder checks the member (syndrome and CRC, syndrome only for parity) and, when it counts, runs a second pass of
   144 cycles that sends every decided column to the accumulator. The member's output slot only carried the CRC check
   and is handed back after the fold. The decode result reports whether the member was folded.
9. A slot asks for its next member as soon as its own member has been folded in or has failed, and that read goes out
   alone while the other slot's member decodes. The slot waits while the other slot has a read out, because the read
   issuer holds one read group per context and the budget check must see every earlier read counted. A failed member
   is asked for before a new one, and no new member is walked while the other slot's member is on its second try, so a
   rebuild that loses a member reads nothing more. When both slots are free at the same time, the first answer waits
   for the second and the two reads go out as a pair again.
10. When the walk is empty and no slot holds a failed member, the landing buffers go back and the decoder reads the
    accumulator as a hard page with table 4. A good result is written to DRAM and the job completes as rebuilt.

For example, a group of five dies with the job's die at position 2 and parity at position 4 has survivors 0, 1, 3 and
4. Members 0 and 1 are read as a pair. When member 0 is folded in, its slot reads member 3 while member 1 decodes, and
when member 1 is folded in, its slot reads member 4 while member 3 decodes. If member 1 fails its decode instead, its
slot reads member 1 again once the read of member 3 is in, and member 4 goes to whichever slot is free next.

Rebuild time
------------

One decoder serves every member, so a rebuild that runs alone is bound by the decoder. A member that converges in its
first iteration holds the decoder for about 1,070 cycles at CIRC 64 (initialization, one iteration, judgement, final
pass and the 144-cycle fold, from the decoder's cycle budget). A member read at the sequencer model's mean latency of
770 cycles takes 842 cycles with its 72 beats, which is shorter, so once the first pair is in, each slot's next read
finishes while the other slot's member decodes and the decoder does not wait. Before the change a round read two
members, decoded both and only then asked for the next two, so the decoder sat idle for one member read in every round.

The specification's figure allows 1,100 cycles per survivor and three member-read times for the first read, the rebuilt
decode and the DRAM write. The tests ``top_dr9_raid_width4_time`` and ``top_dr9_raid_width31_time`` check it with one
job at a time, a fixed latency of 770 cycles and every ready held high, and print each rebuild's time.

.. list-table::
   :header-rows: 1

   * - survivors
     - figure (cycles)
     - measured (cycles)
     - before the change (cycles)
     - measured by
   * - 4
     - 6,926
     - 6,202 to 6,229
     - 7,082 to 7,087
     - ``make test-top_dr9_raid_width4_time``
   * - 31
     - 36,626
     - 35,419 and 35,423
     - 48,564 and 48,595
     - ``make test-top_dr9_raid_width31_time``

The figures before the change come from the same targets run on the previous RTL.

With the latency drawn from 40 to 1,500 cycles, as in the other rebuild tests, a read can outlast the decode it overlaps
and the decoder then waits for it. ``make test-top_raid_full_load`` prints the time of a width-31 rebuild from
acceptance to record. Running alone it took 38,109 cycles, 42.9 times its mean member read of 887 cycles, against
44,568 cycles (50.1 times) before the change. Under full load it took 84,169 cycles against 92,309. These runs are
printed, not bounded.

Accumulators
------------

A word holds two block columns, like a soft-buffer word. A fold reads the word when its even column arrives and writes
both columns back, XORed with the word, when the odd column follows in the next cycle, so the single port alternates
read and write at one column per cycle. The first fold of a rebuild loads instead of adding, which saves clearing the
RAM. An accumulator that no fold has loaded reads as all zero. The rebuilt decode reads one column per request with the
same two-cycle latency as the soft assembler's decoder port, and the decoder turns each bit into a bin of one read.

An accumulator is released when the flow sends a release after the rebuilt decode, or as soon as the owner's generation
differs from the one it was granted under. A deadline, an abort or any other early exit therefore frees it through the
generation path, like every other command of the context. A fold is taken only from the owner's current generation.

Member bitmap
-------------

Each accumulator has three 32-bit maps: survivors, members handed out by the walk, and members folded in. A fold of a
member whose bit is already set is refused. The flow never asks for one, and an assertion checks that. Whether a member
is taken, and whether it loads or adds, is decided at its first column and held for the rest of the member in a
register of each accumulator.

Wait queue
----------

The wait queue holds no list of context numbers. Each context has a queued bit, its place in the queue (0 at the head)
and the request it waits with (generation, group, survivors, plane and page type), and a one-hot register marks the
head. A count register holds the number of waiting requests.

.. list-table::
   :header-rows: 1

   * - event
     - effect on the places
   * - request from a context not queued
     - takes the place equal to the count, or the count less one if the head leaves in the same cycle
   * - request from a queued context
     - rewrites its fields and keeps its place
   * - head leaves (granted, or dropped because its generation moved on)
     - every other place drops by one, and the context at place 1 becomes the head

For example, with contexts 5, 2 and 7 waiting at places 0, 1 and 2, a grant to context 5 in the cycle a request of
context 3 arrives leaves 2, 7 and 3 at places 0, 1 and 2, with context 2 at the head. The head's context number is
encoded from the one-hot register and its fields are picked by an AND-OR over it, so the grant and the pop start from
flops.

The bound checker asserts that the places of the waiting contexts are distinct and below the count, that the count
equals the number of queued contexts, that the head is the waiting context at place 0, that a new request joins at the
tail, and that the places agree with a reference queue kept in request order. ``make formal-rebuild_queue`` proves the
same properties except the reference queue, and that a request always finds room, at four contexts without a bound.

Flow sequencer side
-------------------

The context record carries the accumulator number, the slot being filled, whether the walk is empty, whether the
rebuilt decode is running, and per slot the member index, channel, die, parity mark, offsets, a failed-once bit and a
state (empty, pending, reading, read in, decoding, done, failed, lost). The phases are *waiting for the RAID unit*,
*walking* (a member answer is due, while the other slot may still read or decode) and *round* (reads and decodes out).
Read and decode results reach the rebuild piece in both of the last two phases, and only one answer is due at a time.

A member read that ends short, long or in fail status or is classified as erased or all-zero, and a member decode that
does not converge or has a bad CRC, fail the member. A member that fails a second time is lost, and so is a member
whose read no longer fits in the budget. Every slot fill checks the budget, counting the other slot's read when that
read waits to go out in the same pair. A lost member ends the job as uncorrectable, *RAID member*, as soon as the other
slot has no member decode running. Waiting for that decode keeps the record's decode count and last-decode fields
independent of how the reads raced. The step writes one trace entry: the result of the rebuilt decode, *budget* for a
budget refusal, or result 12 otherwise.

A dead-die escalation jumps to the first RAID step of the program. The flow tables keep one mark per program step, set
when a step's low half is written with opcode 6, so the first RAID step is a priority encoder over 16 flops and no
program word is searched. The marks survive the block reset, as the program RAM does, and ``rst_por`` clears them.

Interpretations
---------------

The specification leaves a few points open, and the RTL settles them as follows:

* With ``TABLE_VALID`` bit 6 clear, the step ends the job as uncorrectable, *RAID member*, before the die is looked up,
  and writes trace result 12. A die outside its group ends the job as a bad job without a trace entry.
* Member decodes update the iteration and correction fields and the decode count of the record, and the first decode of
  the job, member or not, sets the first syndrome weight. No member or rebuilt decode escalates on the weight.
* A failed rebuilt decode takes the failure target without a bias request.

Timing
------

The request path is four stages: group lookup, member row read, row compare with survivor count, and answer. The
command is registered together with the group it looked up and the result of its owner check, so the 128-way group mux
and the member-RAM address and enable are in different stages. The walk's priority encoder works from that register. A
release is taken in the cycle it arrives, so a freed accumulator can be granted in the next cycle.

A free accumulator loads the head of the wait queue into its owner, group and bitmap registers in every cycle, so a
grant only has to set the owned bit. Nothing reads those registers while the accumulator is free. An empty queue
presents context 0 with every field zero.

The fold's XOR stands between the accumulator's RAM output and its write data, one gate level deep.

The refill decision sits in the flow sequencer's decision stage. In a synthesis of ``erf_flow_seq`` alone at
``CONTEXTS`` = 32 (``make synth-unit UNIT=erf_flow_seq PARAMS=CONTEXTS=32``), the engine's worst endpoint is now a bit
of the slot state, reached from the budget compare of a member answer through the refill decision, with 43 ps to spare
at ideal wires. Before the change the engine's worst endpoint was the generation update, with 122 ps. Two steps keep
the refill decision short. The read group fields are set whether or not the group goes out, and a member answer that
no longer fits the budget ends the job itself when no member decode is out. The engine grew from 25,698 to 27,265
cells.
