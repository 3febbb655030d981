Known issues
============

This list holds every feature not yet built, every target missed, every failing test or proof and every weakness found
by a probe or by reasoning. Each line gives the reason. Release 1.0 has every feature of the requirements and no known
data corruption or hang. The targets it misses are listed with their best figures. The hard decoder, the
repository's second block, is listed in its own section at the end.

Features not built
------------------

None.

Targets and sign-off
--------------------

.. list-table::
   :header-rows: 1
   :widths: 30 20 50

   * - target
     - best figure
     - state
   * - Timing at 450 MHz with ideal wires (``make synth``)
     - worst endpoint -83 ps in the final run (best -8 ps), layout estimate met by 37 ps
     - Missed. In the final run three endpoints of the flow sequencer fail, all in the event selection or just behind
       it: the registered generation check of a queue head, reached from the job FIFO's read pointer through the source
       arbiter and the queue's next head (-83 ps), the next generation of engine stage 4 (-48 ps) and a queue's behind
       pointer (-36 ps). The selection had three attempts, which took its old worst path from -155 ps to a positive
       slack and moved the worst endpoint to these. The read issuer and the allocator paths of earlier runs now meet.
       ``doc/timing.rst`` gives the runs and the next steps. Figures move by up to about 150 ps between runs of nearly
       identical RTL.
   * - Fast-corner hold margin
     - 2.79 ps in ``erf_thr_cal``, 4.6 ps in ``erf_raid``, 7.36 ps in ``erf_ldpc_dec`` (``make pnr``)
     - Met, but thin.
   * - Sign-off after the release
     - not rerun
     - The sequencer's phase check of a budget cut, the output buffer's refusal of a second slot and the refill of
       rebuild landing buffers changed the flow sequencer and the output buffer after the release figures were taken.
       ``make synth``, ``make pnr`` and ``make targets`` were not run on them. A synthesis of the flow sequencer alone
       at 32 contexts still met the clock, with the engine's worst endpoint at 43 ps against 122 ps before the refill.
   * - Top-level layout and IR drop
     - not measured
     - No static IR-drop analysis was run on any unit. The top's own glue and the wires between units are not laid out,
       and unit ports are timed against a budget of 30 % of the clock (``make pnr``).

Failing checks
--------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - check
     - reason
   * - Progress proof of the event selection (``make formal-flow_select``)
     - Undecided: PDR stopped at its 15-minute limit, and BMC stalled at depth 100. It stays out of ``make formal``
       (``FORMAL_OPEN``). Progress is checked in simulation by ``erf_flow_progress_checker`` and by the sequencer
       checker's completion bound in every top-level test.

Test and model weaknesses
-------------------------


.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - item
     - reason
   * - Read counts of a step that ends early
     - The model issues a step's reads under the channel cap and stops at the first abnormal response, as the engine
       does. Its count is exact with a cap of 1 or a cap of at least the step's reads. In between it needs responses in
       issue order, which the sequencer model does not give, so the cases avoid that range. A rebuild's other landing
       buffer may read its next member while a failed member is read again, so the model cannot give the member read
       count of a rebuild that meets a member failing twice. The model leaves that count out when the member comes after
       the first two, and the hand-written cases place such a member last in the walk. A member that fails its decode
       twice can even let the other buffer read a member that the model never reads, because the other buffer may walk
       on while the member waits for its first decode. No case has one.
   * - Random top-level test
     - Packet faults are placed on one-read steps only, random cases use no retry state and no read disturb, the
       test does not check ``ERR_CAUSE`` or the statistics, and the completion bound is checked only when the
       completion and write-data readies are both drawn at 100 %. Jobs that were aborted, given a short deadline or a
       DRAM error page may end stopped or with the DRAM error in place of the model's outcome.
   * - Decode backlog cover point
     - The cover point of a decode result held back while the result queue is full (``erf_flow_select_checker``) is
       excluded from coverage. By reading the RTL it cannot be reached, because the single decoder finishes at most one
       result per about 700 cycles and the queue's head leaves within a few dozen. This is an argument, not a proof.
   * - Decoder pass-1 saturation
     - Saturation of a posterior at the pass-1 limit changes a result only in the unit cases ``pass1_limit`` and
       ``pass1_fine_limit``, which use a test table whose block column 0 has weight 16 and a constructed channel. Hand
       mutants that raise the pass-1 limit to 255 with the fine bit clear, or to 256 or 511 with it set, fail these
       cases at CIRC 64, 128 and 256 and pass every other case. On the shipped code a posterior reaches the limit only
       after an earlier loss to saturation, by the arithmetic of the widths. This is an argument, not a proof. Each
       case's channel is the first draw from a fixed seed that converges and changes its result under every raised
       limit. The search takes minutes, so it runs only on demand (``erf_ldpc_vectors.py --find-trap-draws``), and
       the generator checks on every run that the committed draw still qualifies.
   * - Bounded and conditional proofs
     - The RAID ownership proof is bounded at depth 14 and the sequencer's exactly-once proof at depth 18. That proof
       leaves budget cuts free but still makes an assumption about the other units' answers (next row). The eqy proof
       of M025 holds at CIRC 64 with the defect RAMs as black boxes, whose read data is free but the same in both
       designs. One mutant row is waived (M015).
   * - Weaknesses found by the proofs
     - Not reachable with the documented handshakes, so not fixed. The sequencer's proof leaves budget cuts free but
       still assumes that the other units answer with the current generation only between a job's job event and its
       end. With its check that a job ends once, the proof found that an answer arriving between acceptance and the
       job event acts on the record the context held before, left by the previous job or by the RAM after reset.
       Nothing is asked of a job before its job event, so no unit answers then. The output buffer refuses a second
       slot to the decoder on its own, but its proof still assumes that the decoder writes columns only to its own
       slot, in order, and cancels only a slot it has not handed over.
   * - Rebuild time with random latency
     - The specification's rebuild-time figure is checked at a fixed sequencer latency of 770 cycles, one job at a
       time, where the time is deterministic (``top_dr9_raid_width4_time``, ``top_dr9_raid_width31_time``). With the
       latency drawn from 40 to 1,500 cycles a member read can outlast the decode it overlaps, and the rebuild times
       that ``top_raid_full_load`` and the other rebuild tests print are not bounded.
   * - RAID wait queue, push and pop together
     - A push and a pop of the RAID wait queue in the same cycle never happen in simulation. Only ``make
       formal-rebuild_queue`` at 4 contexts covers that case, and the checker's comparison of the places with a
       reference queue runs in simulation only.
   * - Equivalence of the engine split
     - The split decision stage was proved equal to the old single block, but a sequential proof of the whole engine
       did not finish. Every top-level test passed on it unchanged.
   * - Unloaded internal bits
     - No unit output is without a load at the top. Inside units a few bits are still unread, one grant bit of the
       flow sequencer's keep arbiter and three bits of its stage-3 payload, and synthesis removes them.
   * - Statistics saturation
     - A counter needs 2^32 events to saturate, which simulation cannot reach. The saturating add is checked by the bound
       checker on forced values only.
   * - Register header check
     - ``top_register_map`` checks only the header macros that its C file lists by name, so a macro added to the
       header is unchecked until it is listed there too. The job and completion macros, the step-word fields other
       than opcode, failure target, iteration limit and sweep step, and the outcome, reason, trace, LLR-table and
       opcode numbers are checked at single points by static assertions in a C file, or not at all. The bus walk
       reads ``STATUS`` only while the block is idle, checks the reset of ``CYCLE`` within 16 cycles, and writes
       only the first and last word of each table window.

Hard decoder
------------

The hard decoder's specification, model, RTL and tests are in place, every one of its tests passes, and its targets
are met. Its closure is partly done, so the items below are open.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - item
     - state
   * - Targets
     - Measured by ``make hd-targets`` at ``CIRC`` 256 and all met (see *Hard decoder results*): 100.00 % of
       cycles take an input beat at 1e-3 and without errors, 1,000 of 1,000 codewords decode at 2e-3, and no frame
       that found the core and the output free took more than 24 + 36 I cycles. The frame error rate passes 0.2 at
       5e-3, where belief propagation on the same hard decisions still decodes every codeword. Latency is not measured
       for frames that wait behind another frame.
   * - Coverage
     - ``make coverage`` reports ``rtl/hd`` as the unit ``hd`` from the block tests at ``CIRC`` 64, all in one
       Verilator build. The unit tests and the sizes 128 and 256 stay out of it. The last full run of the target
       passed with 606 of 606 lines and 184 of 186 branches of ``rtl/hd`` after the exclusions (632 of 642 and 187 of
       192 before them), and hit 34 of the block's 35 cover points. The exclusions, each with its reason in
       ``dv/coverage_exclusions.txt``, are the constant functions of the count tree, the column table's zero read
       past the table on the core and APB ports, which neither port can address, and the core checker's start in the
       cycle after a done, which the frame buffers never allow. Two branch arms stay missed although a legal input
       reaches them. ``BEATS`` saturates at 0xFFFF only in a packet of 65,535 beats, and a statistics counter
       saturates only after 2^32 events, both far longer than a test.
   * - Proofs
     - ``make formal-hd_frames`` proves the frame buffers' ring of roles at CIRC 64 without a depth bound, with the
       arrays left out and the syndrome weight free: each role holds one frame and each buffer one role, the roles
       keep ring order, and every frame handed over is drained exactly once, in handover order and from its own
       buffer. Exactly one in-order output packet per input packet at the block's ports, and no change after the
       zero-syndrome commit, are still checked by concurrent assertions in simulation only. The core has about 250,000
       cells at CIRC 64, too many for a direct proof.
   * - Synthesis and layout
     - At CIRC 256 the block is synthesized by ``make synth-hd``, which ``make synth`` runs too. One run gave 456,193
       cells, 92,915 um\ :sup:`2` and 128 register-file macros, and met the 450 MHz clock by 147 ps in the layout
       estimate and by 92 ps with ideal clocks, with no path changed (Timing, section Hard decoder). It is not in
       ``make pnr`` and was not laid out. At CIRC 64, the layout size, each frame buffer bank of 2,304 bits stays in
       flops below the RAM wrapper's 4,096-bit limit, and unit synthesis runs during design gave 307,770 cells for
       the frame buffers and 254,422 for the core, far more than a unit at the layout size should be. A trial
       outside the repository that gave each bank a depth of 32 words at CIRC 64, so that the wrapper maps it to
       macro tiles, brought the frame buffers to 51,257 cells. It is not applied, because its address padding needs a
       form that stays legal Verilog-2005 at CIRC 256 and the tests were not run on it. The core needs a plan of its
       own before it is laid out.
   * - Mutant rows
     - Rows M037 to M052 were drawn for the block's units. M052 is proved equivalent. M038, M041, M043 and M048,
       faults in reset values, survive their tests and have no finished proof. M041 and M048 need a proof from reset
       of the frame buffers, and M038 and M043 one of the frame buffers with the core. Until they are settled the
       block's unit is left out of ``MUTANT_UNITS``, so ``make mutants`` in CI does not run its rows, although eleven
       of them were killed in the run that drew them.
   * - Register header
     - ``sw/erf_hd_regs.h`` is checked by ``hd_top_register_map_c64`` and ``hd_top_register_map_c256``, which see
       only the macros that ``dv/tb_hd/erf_hd_regs_header.c`` lists, so a macro added to the header is unchecked
       until it is listed there too. The bus walk reads ``STATUS`` only with the block empty, so the count of frames
       inside is seen at 0 alone, and it sends one short all-zero packet, so on the bus the record fields other than
       ``TAG``, ``OUTCOME`` and ``BEATS`` are seen at 0 only. Their positions are checked in the header against the
       specification. The other block tests still take their addresses from the specification.
   * - Core tests
     - At every CIRC the core vectors hold a case for each edge of the no-progress rule, and the generator refuses a
       case that the faulty rule would reproduce. ``window_edge_g`` at group g = G - D separates a window of G + D - 1
       steps from G + D, ``hold_to_cap`` a check that also weighs the schedule entry at the cap, and
       ``quiet_at_cap_1`` a stop at ``i + 1 <= cap`` from ``i + 1 < cap``. Each fault, applied by hand to a copy of the
       core control, passed the core tests with the earlier vectors and now fails ``hd_core_c64``, ``hd_core_c128``
       and ``hd_core_c256`` on its own case alone. Nothing is open here.
   * - Input ready
     - That ``s_cw_tready`` never depends on ``s_cw_tvalid`` holds by the input unit's construction, and no assertion
       or proof checks it. A flagged beat that ends an open packet is accepted and may wait inside the input with
       ``s_cw_tready`` low until the open packet is handed over.
   * - Counters
     - Saturation of the statistics counters is checked only with forced values in the register unit test, and
       ``BEATS`` saturating at 0xFFFF is not tested.
