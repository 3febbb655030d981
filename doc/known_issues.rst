Known issues
============

This list holds every feature not yet built, every target missed, every failing test or proof and every weakness found
by a probe or by reasoning. Each line gives the reason. A release needs all features and no known data corruption or
hang, so the block is not ready for release while the first section has entries.

Features not built
------------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - item
     - reason and state
   * - Per-bin cell counts of the soft assembler
     - The soft assembler counts the cells of each bin when a buffer's step completes, and a bound assertion checks that
       the counts add up to the buffer's cells. No unit reads the counts, so synthesis removes the logic. A register
       window that exposed them was rejected in review (DA-7), because firmware cannot tie a buffer's counts to a job.
       Re-centering a soft read from the counts was modelled first and would gain at most 1 page of the stressed set at
       CIRC 256 and 3 at CIRC 64 (``python3 -m erf_model centering``), so it was not built either. The requirements
       name the counts, so the outputs stay until a consumer is chosen.

Targets and sign-off
--------------------

.. list-table::
   :header-rows: 1
   :widths: 30 20 50

   * - target
     - best figure
     - state
   * - Layout of every unit at CIRC 64 (``make pnr``)
     - 11 of 13 units signed off; the decoder leaves 2,603 router violations, the flow sequencer 919
     - Missed after two attempts on each unit. In both the violations sit almost all on M4 in the narrow channels
       between macros whose pins lie along one long side. The decoder wrote no routed netlist, so it has no
       equivalence proof. The flow sequencer's routed netlist was proved equal to its RTL, but extraction refused it
       over 6 shorts, so it has no sign-off timing. Both met the clock after global route (setup +122 ps and +85 ps).
       These runs were made on the RTL before the decoder's 9-bit arithmetic, the flow splits and this release's timing
       fixes, and have not been repeated since. The top's own glue and the wires between units are not laid out, and
       unit ports are timed against a budget of 30 % of the clock. No static IR-drop analysis was run.
   * - Fast-corner hold margin
     - 2.65 ps in ``erf_thr_cal``, 3.59 ps in ``erf_cpl``, 3.89 ps in ``erf_raid`` (``make pnr``)
     - Met, but thin.
   * - Timing at 450 MHz with ideal wires (``make synth``)
     - worst endpoint -162 ps, layout estimate met by 3 ps
     - Missed. Two paths fail in the last full run: the read issuer's arbiter mask from the intake's packet context
       through the stop on an abnormal response (-162 ps), which came with that stop and has not been worked on yet,
       and the flow sequencer's event-queue head through the source arbiter into another queue's FIFO count (-155 ps,
       best -7 ps), which had two attempts. The allocator's request-order path, also tried twice, showed -137 ps and
       -212 ps in earlier runs. ``doc/timing.rst`` gives the run and the fixes tried. The figures move by up to about
       150 ps between runs of nearly identical RTL.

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
       issue order, which the sequencer model does not give, so the cases avoid that range. A stripe member pair is
       exempt from the stop, so a pair's second read still goes out after the first fails, and the model cannot give
       the member read count of a rebuild that meets a member failing twice.
   * - Random top-level test
     - Packet faults are placed on one-read steps only, random cases use no retry state and no read disturb, the
       test does not check ``ERR_CAUSE`` or the statistics, and the completion bound is checked only when the
       completion and write-data readies are both drawn at 100 %. Jobs that were aborted, given a short deadline or a
       DRAM error page may end stopped or with the DRAM error in place of the model's outcome.
   * - Decode backlog cover point
     - The cover point of a decode result held back while the result queue is full (``erf_flow_select_checker``) is
       excluded from coverage. By reading the RTL it cannot be reached, because the single decoder finishes at most one
       result per about 700 cycles and the queue's head leaves within a few dozen. This is an argument, not a proof.
   * - Decoder saturation at the limit of 127
     - Pass-1 saturation at 127 fires in one unit case only (``pass1_saturation``), and a hand mutant that raises the
       pass-1 limit to 255 with fine clear survives every unit test. Pass-1 saturation at 255 with fine set was never
       reached. A rebuilt decode with ``dc_first`` set is not unit-tested.
   * - Bounded and conditional proofs
     - The RAID ownership proof is bounded at depth 14 and the sequencer's exactly-once proof at depth 18. The proof
       of M025 holds at CIRC 64 with the defect RAMs' read data left free. Both mutant waivers are used (M015, M029).
   * - Weaknesses found by the proofs
     - Not reachable with the documented handshakes, so not fixed. In ``erf_raid`` the register that says whether the
       current member is being taken is shared by both accumulators. The sequencer's budget-cut event ends a job without
       checking its phase, so exactly-once depends on the issuer never cutting a group that carries the generation an
       ended job leaves behind. The output buffer's grant relies on the decoder asking only while it holds no slot.
   * - RAID wait queue order
     - The wait queue keeps each context's place in a register beside the FIFO that holds the order. The proofs check
       the queue at its ports (room for every request, one entry per context), but no assertion checks that the places
       agree with the FIFO's order.
   * - Equivalence of the engine split
     - The split decision stage was proved equal to the old single block, but a sequential proof of the whole engine
       did not finish. Every top-level test passed on it unchanged.
   * - Unloaded internal signals
     - ``rg_ready`` from the read issuer and ``llr_req_neighbor`` to the calibration unit have no load, and bits 95:64
       of the flow's completion record always carry zero because the completion queue writes the accept time there.
       Synthesis removes all three. Removing them from the ports needs a change to the flow sequencer.
   * - Statistics saturation
     - A counter needs 2^32 events to saturate, which simulation cannot reach. The saturating add is checked by the bound
       checker on forced values only.
