LDPC decoder
============

The decoder (``erf_ldpc_dec``) runs layered offset min-sum over the code table that firmware loads, one circulant of Z rows
per cycle. An iteration visits the 16 layers in order. In pass 1 of a layer the decoder reads each of the layer's 36 block
columns from the APP memory, rotates it into row order, subtracts the old check message and keeps the smallest and
second-smallest magnitude, the index of the smallest and the sign product of every row. In pass 2 it forms the new messages,
adds them to the kept Q values, rotates them back and writes the APP memory. Pass 2 of a layer runs while pass 1 of the next
layer reads, so both ports of the APP memory are busy every cycle and an iteration takes 576 cycles when nothing stalls.
The arithmetic is the one of the Decoding section of the specification, bit for bit.

Posteriors and Q values are 9 bits wide, and check messages stay at 6 bits. The ``DEC_OFFSET`` fields reach the decoder
as the 4-bit ``dec_mode`` (``{fine, scale, b}``) and are taken into the command register when a decode starts. With
*fine* set, initialization writes each channel LLR shifted left by one and the saturation limit of pass 1 and pass 2 is
255, otherwise it is 127. Both passes take the limit from one definition in ``erf_defs.vh`` (``ERF_APP_LIMIT``). With
*scale* set, the stage that applies the offset first replaces each row minimum ``m`` by ``(m + 2 m) >> 2``. The target
runs use offset 0 with both bits set. On the stressed set this arithmetic decodes 293 of 300 pages from the bound's own
7-read input, where the plain 8-bit arithmetic decodes 272 (``python3 -m erf_model oracle``, see the calibration rules).
Without the scale, a 7-bit check message or a 9-bit APP gains no page, and offset 0 or 2 loses pages. The misses of
plain offset min-sum are pages near the decoding threshold, which the floating-point decoder still corrects from the
same rounded table, so the loss is the min-sum approximation and not the 5-bit input.

A decode goes through these phases:

.. list-table::
   :header-rows: 1

   * - phase
     - cycles
     - what happens
   * - initialization
     - 144
     - one column per cycle: bins from the soft buffer, channel LLRs from the LLR mapper, written to the APP memory
   * - iterations
     - 576 each, plus stalls
     - pass 1 and pass 2 overlapped. The first iteration also counts the first syndrome weight
   * - drain
     - about 45
     - the last iteration is judged and the pipeline empties
   * - final pass
     - 144
     - one column per cycle: decisions to the LLR mapper's tally and, after convergence, to an output slot
   * - CRC and result
     - a few
     - the output buffer reports the CRC, and the result goes out on ``dd_*``

Structure
---------

.. code-block:: text

             cfg bus                            soft buffer          LLR mapper
                |                                 ^      |             ^     |
     +----------v---------+   +---------------+   |  sb_rd_bins    map_*    map_llr
     | erf_ldpc_code_table|-->| erf_ldpc_fetch|   |      v             |     v
     |  pass-1 RAM        |   |  4 entries    | +-+------------------------------+
     |  pass-2 RAM        |   +-------+-------+ |  erf_ldpc_channel             |
     +--------------------+           | head    |  (reads, mapper, init writes) |
                                      v         +-----+-------------+-----------+
     +--------------------+   +---------------+       | bins        | init write
     | erf_ldpc_scoreboard|<->| erf_ldpc_ctrl |       v             |
     |  144 pending bits  |   |  issue, pass-2|  +----------+       |
     +--------------------+   |  sequencer,   |  | ldpc_synd|       |
                              |  judgement    |  +----------+       |
                              +---+-------+---+                     |
                         issue    |       | pass-2 slots            |
                                  v       v                         v
      +---------+  APP word  +----------------+  Q, signs   +----------------+  APP word   +---------+
      |  APP    |----------->| erf_ldpc_pass1 |------------>| erf_ldpc_pass2 |------------>|  APP    |
      | read    |            |  rotate, Q,    |  check      |  R_new, sum,   |             | write   |
      | port    |            |  row minima    |  state      |  rotate back   |             | port    |
      +---------+            +-------+--------+             +----------------+             +---------+
                                     |  old/new check state, edge signs
                              +------v-------+        +---------------+
                              | erf_ldpc_    |        | erf_ldpc_final|--> tally_*, ob_*
                              | chk_mem      |        +---------------+
                              +--------------+

.. list-table::
   :header-rows: 1

   * - module
     - job
   * - ``erf_ldpc_dec``
     - top, memories and wiring
   * - ``erf_ldpc_code_table``
     - both code-table windows, write checks, firmware reads, prefetch port
   * - ``erf_ldpc_fetch``
     - walks the table in pass-1 order and keeps up to four entries ahead of the issue point
   * - ``erf_ldpc_scoreboard``
     - one pending bit per block column
   * - ``erf_ldpc_ctrl``
     - command, phases, pass-1 issue, pass-2 slot sequencer, iteration judgement, abort, result, statistics
   * - ``erf_ldpc_pass1``
     - rotation into row order, old message, Q, running row minima, layer check state
   * - ``erf_ldpc_pass2``
     - new message, APP sum and sign check, rotation back
   * - ``erf_ldpc_shifter``
     - cyclic lane rotation in two register stages, used with 9-bit and 1-bit lanes
   * - ``erf_ldpc_channel``
     - soft-buffer reads, LLR mapper requests, initialization writes
   * - ``erf_ldpc_synd``
     - first syndrome weight from the channel hard decisions
   * - ``erf_ldpc_final``
     - final-pass decisions, tally and output columns, correction counts
   * - ``erf_ldpc_popcount``
     - pipelined population count
   * - ``erf_ldpc_app_mem``, ``erf_ldpc_chk_mem``
     - memory wrappers and their write multiplexers

Memories
--------

All memories sit behind the common RAM wrappers and read one cycle after the request.

.. list-table::
   :header-rows: 1

   * - memory
     - words x bits
     - at Z = 64
     - at Z = 256
     - use
   * - APP
     - 144 x 9Z
     - 144 x 576
     - 144 x 2304
     - one read (pass 1, final pass) and one write (initialization, pass 2) per cycle
   * - Q store
     - 72 x (10Z + 8 + log2 Z)
     - 72 x 654
     - 72 x 2576
     - Q, the sign of the APP value read, block column and shift of each circulant of the two layers in flight
   * - check state
     - 16 x 17Z
     - 16 x 1088
     - 16 x 4352
     - per row of a layer: both magnitudes after the offset (5 bits each), index of the smallest (6), sign product (1)
   * - edge signs
     - 576 x Z
     - 576 x 64
     - 576 x 256
     - sign of Q per edge, the sign of the next iteration's old message
   * - code table, pass 1
     - 576 x 17
     -
     -
     - block column, shift, last-in-layer mark
   * - code table, pass 2
     - 576 x 6
     -
     -
     - pass-1 position written in each pass-2 slot

At Z = 256 the APP memory takes 72 tiles of 128 x 64 in nine slices of 256 bits, and the Q store takes 41 tiles. The
check state and the edge signs do not depend on the APP width, because the scale acts before the 5-bit clamp. A word of 9Z
bits is a multiple of 256 only at Z = 256, so at the smaller sizes the slices are cut at whole 64-bit tile columns, four
columns to a slice and the rest in a last, narrower slice (at Z = 64, slices of 256, 256 and 64 bits in 18 tiles). Each
slice has its own copy of the read address register.

The check state of a layer is read once, at the first circulant of the layer, and stays on the RAM output for all 36
circulants. The old message of row ``r`` at position ``p`` is then the stored second magnitude when ``p`` is the stored
index and the first magnitude otherwise, with the sign product XOR the stored edge sign. In the first iteration of a decode
the old message is forced to zero, so neither memory is ever cleared.

Pipeline
--------

Pass 1 takes a circulant at issue (cycle ``t``) and needs no stall after it:

.. list-table::
   :header-rows: 1

   * - cycle
     - pass 1
   * - t
     - issue: APP read of the column, edge-sign read, scoreboard bit set
   * - t + 1
     - APP word out of the RAM, rotation first half. The first circulant of a layer reads the layer's check state
   * - t + 2
     - rotation second half. Old message from the check state and the edge sign
   * - t + 3
     - ``Q = sat(APP - R_old)``, its magnitude and sign
   * - t + 4
     - row minima, index and sign product updated. Q and the new edge sign written
   * - t + 5
     - after the last circulant: scale, offset and clamp, new check state to pass 2
   * - t + 6
     - new check state written to the check memory

When the last circulant of layer L reaches ``t + 3``, the pass-2 sequencer starts the layer's 36 slots, one per cycle. With
``t_L`` the issue cycle of that last circulant, slot ``s`` runs:

.. list-table::
   :header-rows: 1

   * - cycle
     - pass 2, slot ``s``
   * - t_L + 4 + s
     - pass-1 position of the slot from the order registers
   * - t_L + 5 + s
     - Q read
   * - t_L + 6 + s
     - new message from the layer's check state
   * - t_L + 7 + s
     - ``APP = sat(Q + R_new)`` and the sign check
   * - t_L + 8 + s, t_L + 9 + s
     - rotation back
   * - t_L + 10 + s
     - APP write, scoreboard bit cleared

The check state of layer L is valid from ``t_L + 6`` and is needed until ``t_L + 41``. The next layer's state arrives no
earlier than ``t_L + 42``, because a layer takes at least 36 issue cycles, so one register holds it. For the same reason
the Q entries of layer L + 2, which share the half of the Q store with layer L, are written no earlier than ``t_L + 41``,
after pass 2 of layer L has read the last of them at ``t_L + 40``. The pass-2 order is taken into two banks of 36 registers
as each pass-1 entry issues. This keeps the order read off the code-table RAM, whose one port the prefetch and firmware reads
share.

Hazards and stalls
------------------

A block column is marked pending when pass 1 reads it and cleared when pass 2 writes it back. Pass 1 does not issue a
column that is still pending. The bit is cleared in the cycle of the write and seen as clear one cycle later, so a read and
a write of one column never meet in a cycle. Initialization marks the columns it writes in the same way, so the first
iteration can start while the last initialization writes are still in flight.

Slot ``s`` of layer L can be read again from ``t_L + 11 + s``. Layer L + 1 reads position ``j`` at ``t_L + 1 + j`` and layer
L + 2 at ``t_L + 37 + j`` when nothing stalls. The reference model counts the same stalls with pipeline depth 9 (write at
``last_read + 1 + 9 + s``). The shipped table has no column in two adjacent layers, writes first what layer L + 2 reads and
reads those columns last, so it runs without a stall. Any other valid table decodes to the same result and only takes
longer. For example, the shipped code with pass 1 shuffled per layer and pass 2 in pass-1 order stalls 9 to 28 cycles per
iteration in the unit test's tables, exactly the count the model gives for each of them.

The stall count and the number of iterations are exported as free-running 32-bit counters (``stat_stalls``,
``stat_iters``) for the statistics registers.

Iterations and stopping
-----------------------

Pass 1 keeps issuing into the next iteration while the current one is judged. An iteration holds when no row read in pass 1
had an odd number of negative APP values and no pass-2 write changed a sign. Both are collected per layer, and the
judgement is made after the last slot of layer 15, about 43 cycles after that layer's last issue. The first speculative
write of the next iteration comes at least 46 cycles after that issue. When the decode stops, ``iter_stop`` drops to the
stopping iteration, every pass-2 slot of a later iteration loses its write, and the pipeline drains. The speculative pass 1
has then written only the Q store, edge signs and one layer's check state, none of which the next decode reads before
writing it.

The decode stops at the first iteration that holds, at the iteration limit, or after iteration 1 of a first decode
(``dc_first``) when the first syndrome weight exceeds ``synd_limit``. The early escalation wins even if iteration 1 holds.
It reports one iteration, not converged, no corrections, and skips the final pass. A member decode (``dc_member``) and a
rebuilt decode (``dc_src_acc``) never stop on the weight, even with ``dc_first`` set, because the specification lets
neither escalate. Their weight is still measured and reported, as it is for every decode.

First syndrome weight
---------------------

During the first iteration every pass-1 issue also reads its column's bins from the soft buffer, whose port is otherwise
idle. The hard decision of a cell is ``bin >= (reads + 1) / 2``. The decisions are rotated like the posteriors (a 1-bit
rotator), XORed into a per-row parity, and the odd rows of each layer are counted at the layer's end. The weight is
complete about 10 cycles after the last issue of iteration 1.

Final pass, output and CRC
--------------------------

After the drain the decoder reads one column per cycle from the APP memory and the soft buffer. The decisions (negative APP
is 1) go to the tally with the column's bins. ``c01`` and ``c10`` count the cells where the decision differs from the
channel hard decision. After convergence with ``dc_output`` set, the decoder first requests an output slot (``ob_req``
stays high until ``ob_gnt``) and writes the 128 information columns to it during the final pass. It then waits for
``ob_crc_valid``, which may come before the final pass ends. ``dd_crc_ok`` is the reported CRC result. On a bad CRC the
output buffer frees the slot itself.

Stripe members and rebuilt pages
--------------------------------

A member decode (``dc_member``) checks the member like any other decode. The parity member (``dc_parity``) comes without
``dc_output`` and is judged on convergence alone, and every other member takes an output slot only for its CRC. When the
member counts, the decoder runs a second pass of 144 cycles (state ``S_FOLD``) over the same APP memory, and the
decisions leave on the fold port to accumulator ``dc_acc`` with the member's index. The slot is then cancelled, because
nothing is written to DRAM, and the result reports ``dd_folded`` with ``dd_crc_ok`` low, so a stale member result never
looks like one that holds a slot. A member that does not count goes straight to the release state and reports no fold.

A rebuilt decode (``dc_src_acc``) sends its column reads to the RAID unit instead of the soft assembler. The RAID unit
answers with one bit per cell two cycles later, like the soft assembler, and the decoder turns each bit into a bin of
one read. The rebuilt page has no soft buffer, so its final pass leaves the tallies alone and ``dec_buf_active`` stays
low. All of this sits behind the parameter ``RAID``, which ``erf_top`` sets. The unit tests leave it at 0, where the
member and rebuild command fields are ignored, except ``ldpc_dec_raid``, which sets it to run a member decode and a
rebuilt decode.

Abort
-----

The decoder compares the generation of the running context with the one of its command every cycle. A change stops the
issue, drops every pending write-back and the tally and output columns, lets the pipeline empty and cancels a held output
slot (``ob_cancel``). The decoder is idle again within about 50 cycles (the unit test measures 8 to 9 cycles mid-layer and
in the final pass) and gives no result. A request for a slot is withdrawn in that case. A command whose generation is
already old is taken and dropped.

Code table
----------

Writes to either window are refused with ``cfg_error`` while ``ctrl_enable`` is set or the decoder is busy, and for a block
column above 143, a shift of ``CIRC`` or more, a last-in-layer mark that does not match ``index mod 36 = 35``, a pass-2
position above 35, a reserved bit, or an index of 576 or more. A refused write changes nothing. Reads are answered at any
time. A read during a decode takes the RAM port from the prefetch for one cycle, and the four-entry queue hides it. Every
request is answered two cycles after ``cfg_valid``.

Cycle budget
------------

.. list-table::
   :header-rows: 1

   * - item
     - cycles
   * - initialization, one column per cycle
     - 144, plus 7 until the last write
   * - one iteration on the shipped table
     - 576
   * - judgement and drain after the last iteration
     - about 50
   * - final pass
     - 144, plus about 8
   * - ten iterations from the command
     - about 5,911 until the last issue of iteration 10

The unit test measures the cycles from the first issue of one iteration to the first issue of the next, for every full
iteration of every case. On the shipped table it is exactly 576 at Z = 64, 128 and 256, with no stall cycle. Decodes that
converge in three iterations take 2,076 cycles from command to result (hard input at Z = 64 and 256). The figures come from
``make test-ldpc_dec`` and the other ``ldpc_dec`` tests, whose logs (``build/test/ldpc_dec*/seed*.log``) print one line per
case with iterations, cycles per iteration and stall cycles.

The scale sits in the stage that applies the offset (one 10-bit add before the subtract), and synthesis leaves that stage
with more than 700 ps of slack, so the pipeline keeps the depth given above. Had the stage been split, pass 2 would start
one cycle later. The shipped table would still run without a stall at pipeline depth 10 and 11 (``python3 -m erf_model
code`` prints the stalls per depth), but the last Q-store read of pass 2 could then meet the write of layer L + 2 to the
same word whenever pass-2 slot 35 names position 0, which would need a third Q-store region.

Timing
------

No stage holds more than a short adder, an 8-bit compare or half a rotation. The rotation of a 2,304-bit word is split
over two register stages, the old message is rebuilt in its own stage, and a stall is registered before the statistics
counter counts it. Synthesis of the decoder alone with the ASAP7 register-file tiles, at the slow corner and 2.22 ns,
gives these figures before placement (``make synth-unit UNIT=erf_ldpc_dec PARAMS="CIRC=256 CONTEXTS=32"``, and the same
with ``CIRC=64 CONTEXTS=4``):

.. list-table::
   :header-rows: 1

   * - build
     - cells
     - registers
     - slack, ideal wires
     - slack, layout estimate
   * - Z = 64, 4 contexts
     - 71,898
     - 16,628
     - +115 ps
     - +112 ps
   * - Z = 256, 32 contexts
     - 236,627
     - 51,469
     - +33 ps
     - +113 ps

The APP memory takes 18 tiles at Z = 64 and 72 at Z = 256, and the Q store 11 and 41. At Z = 256 the worst path in
both timings runs from the prefetch queue's read pointer into the pass-2 order registers of the control. The worst
endpoint of pass 1, where the scale sits, has 760 ps of slack at Z = 256. The APP read address copies, one per slice,
have 352 ps.

Verification
------------

The unit testbench (``dv/unit/ldpc``) plays the soft buffer, the LLR mapper and the output buffer. Before it starts it
runs ``erf_ldpc_vectors.py``, which takes the shipped code, the encoder and the bit-exact decoder from the reference
model and writes the code tables, per-cell classes and LLRs, the model's decisions and the expected results into
``build/ldpc``. The testbench checks every result field, every tally and output column against the model's decisions,
and the cycles per iteration against 576 plus the model's stall count for the table. The generator stops with an error
when a case misses what it is there for, such as posteriors that never reach 255 in ``fine_saturation``. For the two
pass-1 limit cases it decodes the case again with the limit of Q raised (to 255 with *fine* clear, and with *fine* set
to 256 and 511 with Q kept in 9 bits and to 511 in a wider Q) and stops if a result is the same. Their channels are
drawn from a fixed seed and a draw number, and each case uses the first draw, counting from 0, that passes this check
at its ``CIRC``. ``erf_ldpc_vectors.py --circ Z --find-trap-draws`` repeats that search and fails if it finds other
draws than the committed ones. It took 15 seconds at ``CIRC`` 64, 5 to 8 minutes at 128 and 3 to 6 minutes at 256 on a
shared machine, so it is not part of the test. Bound checkers
(``dv/sva/erf_ldpc_*_checker.sv``) check the scoreboard, the memory ports and the handshakes, and that the mode changes
only when a command is taken and every posterior written stays in the range of that mode.

.. list-table::
   :header-rows: 1

   * - case
     - what it covers
   * - hard_clean, hard_noisy
     - hard input, convergence, output slot and CRC
   * - soft, soft_offset2
     - soft input (7 reads, or 3 with ``SOFT_BITS`` = 2), offsets 1 and 2
   * - iteration_cap
     - iteration limit 4 without convergence
   * - early_escalation, weight_at_limit
     - first syndrome weight one above and equal to ``synd_limit``
   * - early_over_holds
     - erased cells that read 1: iteration 1 holds, but the weight escalates first
   * - erasures
     - defect cells with LLR 0
   * - neighbor
     - neighbor-conditioned table, neighbor bits to the mapper
   * - bad_crc, no_output
     - converged with a bad CRC, converged without an output slot
   * - abort_mid_layer, after_abort
     - abort in the middle of a layer, then a new decode
   * - stale_command
     - a command of an old generation is dropped
   * - abort_final_pass
     - abort while writing the output slot, slot cancelled
   * - reset_mid_decode, after_reset
     - reset in the middle of a decode, outputs low in reset, a table read in the first cycle after it, then a decode
   * - hazard_table, hazard_soft
     - a table with read-after-write hazards: same results, stalls as the model predicts
   * - scaled_fine
     - soft input with ``DEC_OFFSET`` 0x30 (scale and fine, ``b`` = 0)
   * - scaled_small_minima
     - ``DEC_OFFSET`` 0x10 with channel LLRs of magnitude 1 to 3, so that rows have minima of 1, 2 and 3. It runs to the
       iteration limit, because the scaled minimum of 1 is 0
   * - fine_erasures
     - ``DEC_OFFSET`` 0x21 with defect cells
   * - fine_saturation
     - ``DEC_OFFSET`` 0x31 on a table where block column 0 has weight 8, so posteriors reach 255
   * - pass1_saturation
     - ``DEC_OFFSET`` 0x01 on the same table, where ``Q = APP - R_old`` passes 127 in pass 1 a few times
   * - pass1_limit
     - ``DEC_OFFSET`` 0x01 on a table where block column 0 has weight 16. Wrong strong cells in that column are held
       at the limit by wrong partners, whose own rows hold erased and weak cells, so the messages into the column turn
       one by one over many iterations. Q passes 127 while the old message opposes the posterior, and with a pass-1
       limit of 255 the decode takes a different number of iterations or ends with other decisions
   * - pass1_fine_limit
     - the same table and kind of channel with ``DEC_OFFSET`` 0x21, where Q passes 255. A pass-1 limit above 255
       changes the iteration count or the decisions
   * - member_first
     - with ``RAID`` = 1 only (``ldpc_dec_raid``): a member decode with ``dc_first`` set and a weight above
       ``synd_limit`` runs to its iteration limit without escalating
   * - rebuilt_first
     - with ``RAID`` = 1 only: a rebuilt decode (``dc_src_acc``) of hard input with ``dc_first`` set and a weight above
       ``synd_limit`` converges without escalating and writes its output slot. The testbench answers the column reads
       as the RAID unit, and checks that no soft buffer is read or marked active and that the tallies are left alone
