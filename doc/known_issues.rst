Known issues
============

This list holds every feature not yet built, every target missed, every failing test or proof and every weakness found
by a probe or by reasoning. Each line gives the reason. Release 1.0 has every feature of the requirements and no known
data corruption or hang. The targets it misses are listed with their best figures.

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
   * - Output buffer free during a rebuild that meets a dead member (``make test-top_random_dead_members_s2``)
     - Fails. Simulator seed 2 of the dead-member random case draws ready 84 % on the completion queue, 54 % on
       descriptors, 75 % and 90 % on write address and data, gaps of 43 % and 19 % and a latency of 35 to 546 cycles.
       Right after job 0x404d completes as uncorrectable, *RAID member* (its rebuild met the dead member and failed it
       twice, after 7 reads in all), the checker ``erf_bus_obuf_checker`` reports a free of output slot 1
       that is not full. Every record and page of the run still matched the model. The test is in ``KNOWN_FAILING``.
   * - Statistics of ``top_random_carried_6`` in the coverage build
     - Fails in Verilator (``make coverage``), passes in the project's simulator. Verilator's timing draw for seed 6
       (ready 91 % on completions, 47 % on descriptors, 51 % and 97 % on write address and data, latency 116 to 960)
       ends with ``STAT_RESP_GOOD`` at 45 where the testbench counted 46 good responses. Whether the testbench misses a
       response that the engine may drop as stale or the engine drops one it must count is not yet known. The test is
       in ``KNOWN_FAILING``, so neither ``make test`` nor ``make coverage`` counts it.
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
       issue order, which the sequencer model does not give, so the directed cases avoid that range. A stripe member
       pair is exempt from the stop, so a pair's second read still goes out after the first fails, and the model cannot
       give the member read count of a rebuild that meets a member failing twice. Cases with ``loose_stops`` (the
       carried random cases) get a lower bound instead: the reads after the stop are listed as optional and the
       record's read count is not compared, only that every required read was issued and no other.
   * - Random top-level test
     - Faults midway through soft reads, sweeps and member pairs, retry state and read disturb are only in the two
       carried cases. There the read count of a job with such a fault is a lower bound, at most one fault per job
       can be placed, and dies with read disturb get none. A job that shares retry state or a disturbed block with an
       earlier job that was lost, stopped or refused its page is checked off the model's path, for its outcome class,
       budget and page CRC only (4 to 15 of 48 jobs in the runs of this release). In the statistics, the response
       counters of jobs with a loose read count or past their deadline are ranges, and so are the decoder counters of
       stopped jobs and of jobs off the path. The four-cycle margin by which a commit point may follow a stop is
       checked, like the completion bound under random readiness, in the random tests only.
   * - Decode backlog cover point
     - The cover point of a decode result held back while the result queue is full (``erf_flow_select_checker``) is
       excluded from coverage. By reading the RTL it cannot be reached, because the single decoder finishes at most one
       result per about 700 cycles and the queue's head leaves within a few dozen. This is an argument, not a proof.
   * - Decoder pass-1 saturation
     - Saturation of a posterior at the pass-1 limit changes a result only in the unit cases ``pass1_limit`` and
       ``pass1_fine_limit``, which use a test table whose block column 0 has weight 16 and a constructed channel. Hand
       mutants that raise the pass-1 limit to 255 with the fine bit clear, or to 256 or 511 with it set, fail these
       cases at CIRC 64, 128 and 256 and pass every other case. On the shipped code a posterior reaches the limit only
       after an earlier loss to saturation, by the arithmetic of the widths. This is an argument, not a proof. The
       random draws of the two cases come from a search that is not in the repository, and the generator checks on
       every run that each draw still converges and still changes its result under a raised limit.
   * - Bounded and conditional proofs
     - The RAID ownership proof is bounded at depth 14 and the sequencer's exactly-once proof at depth 18. The proof
       of M025 holds at CIRC 64 with the defect RAMs' read data left free. One mutant row is waived (M015).
   * - Weaknesses found by the proofs
     - Not reachable with the documented handshakes, so not fixed. The sequencer's budget-cut event ends a job without
       checking its phase, so exactly-once depends on the issuer never cutting a group that carries the generation an
       ended job leaves behind. The output buffer's grant relies on the decoder asking only while it holds no slot.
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
     - ``make lint`` compares ``sw/erf_regs.h`` with the register decode and the interface document, but not the
       reset values of ``STATUS`` and ``CYCLE``, which come from other units, and only the field packing of
       ``CONFIG``, whose reset is the build parameters. Word-address macros and the job, completion and step-word
       macros are checked at single points by static asserts in a C file, and the offsets inside the statistics and
       stripe windows are compared with the document only.
