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
     - worst endpoint -27 ps, total negative slack -112 ps (best -8 ps), layout estimate met by 7 ps
       (``make synth-full``)
     - Missed. The decision stage of the flow sequencer's engine now starts from flags that stage 2 decodes, which took
       the generation path of the run after the release from -231 ps (total -1,225 ps) off the three worst endpoints
       of the sequencer. The three worst are now in the event selection, from the head register of the decode-result
       queue through the source arbiter and the pop into two bits of the allocator's grant queue head (-27 ps) and a
       context lock (-23 ps). In the run before the last changes, which count responses in the event selection and
       extend the soft assembler's quiet check to its input stage, they were a queue's behind pointer (-73 ps) and count (-4 ps). Before,
       the event selection had three attempts, which took its old worst path from -155 ps to a positive slack, and a
       head register for the job's context, tried once more, made the selection worse. Every other unit meets. The
       timing document, section Paths that still miss, gives the paths and the next steps. Figures move by up to about
       150 ps between runs of nearly identical RTL.
   * - Fast-corner hold margin
     - 2.79 ps in ``erf_thr_cal``, 4.6 ps in ``erf_raid``, 6.16 ps in ``erf_stats`` (``make pnr``)
     - Met, but thin.
   * - Sign-off of the current RTL
     - ``make synth`` and then ``make pnr`` passed on a clean checkout
     - Every unit of both blocks was laid out, signed off at both corners with no slew or capacitance violation, and
       proved equal to its RTL, and both netlists passed their gate-level tests, in one run (Layout, section Results).
       ``make targets`` gave the release figures again on the RTL before the sequencer's last change to the decision
       stage, and was not run after it or after the later changes to the counting of stale responses, the soft
       assembler's quiet buffers, ``QUARANTINE`` and the place of the error-cause OR.
   * - Top-level layout and IR drop
     - not measured
     - No static IR-drop analysis was run on any unit. ``erf_top`` and ``erf_hd_top`` hold only wiring, so all their
       logic is laid out in the units, but the wires between units are not. Unit ports are timed against a budget of
       30 % of the clock on the far side (``make pnr``), and the two budgets of a path between units add up to more
       than a clock, so such a path is timed whole only by synthesis (``make synth``, ``pnr-synth-top``), whose layout
       estimate meets the clock.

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
   * - Layout sign-off check
     - ``syn/pnr_report.py`` checks the clock period of the routed design and that every port has both delays, but
       not the values of the clock uncertainty or of the port delays, so a smaller figure in ``syn/erf.sdc`` would go
       unnoticed. Its list of timing exceptions names the path exceptions only, not ``set_case_analysis`` or
       ``set_clock_groups``. Neither is used today. The unit check that ``make pnr`` runs compares the units with the
       unit modules of each synthesized top, so the modules of a wiring module (``erf_hd_core``) are taken from
       ``PNR_HD_UNITS`` unchecked.
   * - Read counts of a step that ends early
     - The model issues a step's reads under the channel cap and stops at the first abnormal response, as the engine
       does. Its count is exact with a cap of 1 or a cap of at least the step's reads. In between it needs responses in
       issue order, which the sequencer model does not give, so the directed cases avoid that range. Cases with
       ``loose_stops`` (the carried random cases) get a lower bound instead. The reads after the stop are listed as
       optional, and the record's read count is not compared, only that every required read was issued, no other, and
       as many as the descriptors seen. A rebuild is modelled apart from this. The model walks every order of member
       reads and decodes that the rebuild rules of the specification allow and lists a member read as required only
       where every order issues it. So the member reads of a rebuild that loses a member are a range, and its read
       count, decode count and last-decode fields are compared only where every order gives the same value.
   * - Random top-level test
     - Faults midway through soft reads of 3, 5 and 7 reads, sweeps and rebuild member reads, and retry state and read
       disturb, are in the two carried cases only. A job there gets at most one such fault, dies with read disturb get
       none, and a rebuild's fault falls before its first read whose place in the issue order may vary. The read count
       of a job with such a fault is a lower bound. A job that shares retry state or a disturbed block with an earlier
       job that was lost, stopped or refused its page is checked off the model's path, for its outcome class, budget
       and page CRC only (5 or 6 of 48 jobs in the last runs of the two tests). ``ERR_CAUSE`` and every statistics
       counter are compared at the end of each random case. Ranges stand in for exact counts only for responses of jobs
       with a loose read count and of member reads that the model finds may be out when a rebuild ends. The decoder counters are ranges for stopped jobs, jobs off the path and
       rebuilds whose decodes race. The completion bound, grown by the cycles in which a ready held the engine back,
       and the outcome a stopped job may have in its phase, with the four-cycle margin of a commit point, are checked
       under random readiness in the random tests only.
   * - Stale responses in the scoreboard
     - The scoreboard counts a response as stale exactly when its step was ended by an earlier short, long or
       fail-status response and its read's address beat came up to five cycles after that response's last beat, plus
       the cycles in which a descriptor beat waited, or when it ends less than seven cycles before its job's stop or
       later. An abort is known only once it happens, so that rule is applied to an aborted job's responses when its
       record arrives. A response that ends seven or more cycles before the stop may have waited in the engine's
       queue until the stop, which the specification allows without a bound. The scoreboard counts it either way if
       it ends within 1,024 cycles of that point (``READ_DONE_WAIT``, a bound of the testbench, not of the
       specification) and by its class before that. A rerun's read queued within a few cycles of the abnormal response
       while other descriptor beats wait would be counted as stale. No run has met that case. The testbench does not
       classify erased or all-zero pages, so where one ends a multi-read step of a job whose read count is not loose,
       the step's later responses would be counted live. No test reaches this.
   * - Causes expected after a case
     - The end-of-case check of every ``case`` test expects an ``ERR_CAUSE`` bit for each kind of abnormal response
       that the sequencer model sent, stale ones included, where a correct engine raises no cause for a stale response.
       A case whose only short, long or fail-status response is stale would fail there. No case does so today, and the
       check was not changed to use the scoreboard's causes.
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
       designs. Two mutant rows are waived (M015, M043). The proofs of the hard decoder's rows M038, M041 and M048
       hold from reset at CIRC 64 with black boxes, whose inputs are compared and whose outputs are shared, so they
       assume that equal inputs give equal outputs. eqy's SAT strategy passed a partition of M041 that fails from a
       chosen state, and the earlier SAT proofs (M014, M016, M018, M024, M025, M026, M052) were not run again with
       PDR.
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

The hard decoder is at its release 1.0. Its tests pass and its targets are met. The rows below give, for each part
of its sign-off, what was run, the misses with their best figures, and the weaknesses that remain.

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
       Verilator build. The unit tests and the sizes 128 and 256 stay out of it. The last full run of the target, within
       ``.ci/run``, passed with 606 of 606 lines and 184 of 186 branches of ``rtl/hd`` after the exclusions (632 of 642
       and 187 of 192 before them), and hit 37 of the block's 38 cover points. The exclusions, each with its reason in
       ``dv/coverage_exclusions.txt``, are the constant functions of the count tree, the column table's zero read
       past the table on the core and APB ports, which neither port can address, and the core checker's start in the
       cycle after a done, which the frame buffers never allow. Two branch arms stay missed although a legal input
       reaches them. ``BEATS`` saturates at 0xFFFF only in a packet of 65,535 beats, and a statistics counter
       saturates only after 2^32 events, both far longer than a test.
   * - Proofs
     - Four proofs in ``make formal`` cover the block at CIRC 64 (see *Formal proofs*). ``make formal-hd_frames`` proves
       the frame buffers' ring of roles without a depth bound, with the arrays left out and the syndrome weight free.
       ``make formal-hd_order`` proves by k-induction at depth 10 that every output packet carries the tag of the input
       packet of its number since reset, so no packet is lost, duplicated, invented or reordered between resets. It
       takes the whole block with the registers, tables, arrays and datapaths cut free and with no assumption on them.
       ``make formal-hd_commit`` proves without a depth bound that after the zero-syndrome commit neither the commit
       strobe nor the decision write fires and the syndrome stays zero until the next frame is loaded, on the core with
       its datapath free. ``make formal-hd_freeze`` proves without a depth bound, on the block with the output unit and
       the syndrome register also cut, that no core or input write reaches a frame's buffer from its zero stop until the
       drain role releases it. That every packet leaves at all is a progress property, which no proof covers. The block
       tests check it at the end of each phase. The order proof follows the tags alone, so no proof checks the
       beats or the other record fields, which the block tests compare with the model. ``hd_order`` with
       its reach task takes under three minutes, the longest of the four.
   * - Synthesis and layout
     - At CIRC 256 the block is synthesized by ``make synth-hd``, which ``make synth`` runs too. The last run gave
       462,503 cells, 93,593 um\ :sup:`2` and 128 register-file macros, and met the 450 MHz clock by 218 ps in the
       layout estimate and by 270 ps with ideal clocks, with no path changed (Timing, section Hard decoder). At CIRC
       64, the layout size, a frame buffer bank holds 2,304 bits, below the RAM wrapper's 4,096-bit limit, and in
       flops the frame buffers came to 307,770 cells. The macro build now gives such a bank 32 words, so that it maps
       to register-file tiles (Hard decoder units, section Frame buffers).
       ``make synth-unit UNIT=erf_hd_frames PARAMS="CIRC=64" LIST=rtl/hd/erf_hd.f`` then gives 52,267 cells, 192
       fakeregfile_32x46 tiles and a worst slack of 240 ps with ideal clocks. CIRC 128 and 256 keep their banks. Only
       ``hd_frames_c64_asap7`` and ``hd_top_random_asap7`` simulate the deeper banks, and every other frame buffer and
       block test runs the flop build.
   * - Layout
     - ``make pnr-hd``, which ``make pnr`` runs, lays the block out at CIRC 64 in eleven units, the core module by
       module (Timing, section Hard decoder). All eleven sign off at both corners. The flip module needed the larger
       hold repair after clock tree synthesis (``syn/hold_buffers.tcl``), and the frame buffers a bound on clock skew
       and a slew repair after the hold repair on global routes. The core control's fast-corner hold slack of
       0.61 ps is the thinnest of the units.
   * - Layout of the frame buffers
     - The frame buffers hold 163,060 cells after layout where their synthesis gave 52,267, and 68,834 of them are
       hold buffers, because the ports carry the block's minimum input delay of 67 ps while the unit's own clock tree
       is about 450 ps deep. Inside the block the same ports are driven from registers on one clock tree,
       so this figure says little about the block laid out whole, which was not tried.
   * - Gate level
     - ``make pnr-hd-gate`` synthesizes the block at CIRC 64 with the macros (391,183 cells, 192 tiles) and runs the
       netlist from an unknown state through reset and through the block test ``hd_outcomes`` on seed 1. Both passed
       (Layout, section Gate level). Only that one case runs at gate level, and the netlist is not laid out or proved
       equal to the RTL. That synthesis met the clock by 146 ps with ideal clocks and by 179 ps in its layout
       estimate.
   * - Mutant rows
     - The hard decoder's rows M037 to M052 run in ``make mutants``. M043, a reset value in the frame buffers' read
       path, is waived without a proof, because a proof from reset needs the core's datapath and a RAM model that
       compares write data only under its enable. Its line is in the frame buffers' array part, so a change there may
       take it out of the table.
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
