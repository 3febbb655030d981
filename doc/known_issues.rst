Known issues
============

This list holds every feature not yet built, every target missed, every failing test and every weakness found by a probe
or by reasoning. Each line gives the reason. A release needs all features and no known data corruption or hang, so the
block is not ready for release while the first section has entries.

Features not built
------------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - item
     - reason and state
   * - Place and route (``make pnr``) and the sign-off runs that depend on it
     - Not built. No routed netlist exists, so equivalence of a routed netlist, the gate-level test from an unknown
       state and the fast-corner hold check have not been run.
   * - Coverage and part of the mutant runs in CI
     - CI runs ``make lint elab test formal mutants``, with the mutants of the bus, common, read issuer and intake, and
       decoder units (18 killed, 5 settled by proof or waiver). ``make coverage`` (about 7 minutes on 8 cores) reached 90 % of lines and
       branches in every unit it counted, but the RAID unit was added to its report after that run and has not been
       measured. It fails on one cover point of the flow sequencer's selection checker (a decode result
       held back while the result queue is full), which no test reaches yet. ``make mutants MUTANT_UNITS="flow soft"`` fails on two survivors,
       M006 (a read-data default in ``erf_flow_tables``) and M025 (a read-word default in ``erf_llr_map``). Both look
       equivalent at the ports, because the register block zeroes read data on writes and errors, but neither is
       proved: eqy starts both copies from any state rather than from reset, so it cannot use the fact that makes them
       equal, and the whole-module proof of ``erf_llr_map`` did not finish. The two waivers are already used. Until
       these close, coverage and the mutants of the flow sequencer and the soft assembler stay out of CI.

Targets
-------

.. list-table::
   :header-rows: 1
   :widths: 30 20 50

   * - target
     - best figure
     - state
   * - 97 % of the stressed set recovered by the adaptive program
     - 290 of 300 (96.7 %) at CIRC 64 (``make targets``); 94.3 % at CIRC 256 in the bit-exact reference model
     - Missed. The ten misses end uncorrectable, program exhausted, on three dies (tags 15 and 44 on channel 14,
       die 7; 52, 66, 81, 111, 142 and 299 on channel 5, die 2; 102 and 220 on channel 11, die 6). The engine and the
       model agree on every page, so the miss lies in the program and its tables, not in the RTL. In the model, a
       decode from 7 reads at each page's best offsets with an oracle LLR table reaches 296 of 300 at CIRC 64 and only
       289 at CIRC 256. The remaining gap at CIRC 64 is the valley fit's threshold estimate, which lands a median of 3
       offset steps from the best offset. Two rounds of firmware tuning did not close it.
   * - Timing at 450 MHz before placement
     - layout estimate met by 16 ps; worst endpoint -125 ps with ideal wires before repair (``make synth``)
     - Two endpoints still miss with ideal wires: the job deadline field into a context's deadline register
       (``erf_flow_intake``, -125 ps, best seen +252 ps, where synthesis built the split add as one ripple chain in the
       latest run) and the read issuer's free-tag register (-88 ps). Two attempts were made on each unit's paths. The
       RAID unit meets with only +39 ps.

Test and model weaknesses
-------------------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - item
     - reason
   * - Read counts of a step that ends early
     - The reference model issues every read of a step before it looks at a response, while the engine stops issuing at
       the first abnormal response. The model's read count is exact only when the channel cap is at least the step's
       read count and the fault is on the last read. The cases are written that way, so a sweep rerun over several
       thresholds is not compared.
   * - Two running jobs with the same tag
     - The scoreboard keys jobs by tag, so abort of several running jobs with one tag is not tested at the ports.
   * - A rebuild under full load
     - A width-31 rebuild while every context is busy (the second-review case on landing buffers) is not run. The rule
       that a rebuild keeps its landing buffers is checked by a bound assertion in every rebuild test.
   * - Statistics saturation
     - A counter needs 2^32 events to saturate, which simulation cannot reach. The saturating add is checked by the bound
       checker on forced values only.
   * - Job agent timing
     - The job agent sends beat 0 twice if a test starts a job on a falling clock edge. Every test starts jobs on a
       rising edge.
   * - Module size
     - ``erf_flow_decide.v`` (about 1,300 lines) and ``erf_flow_engine.v`` (about 1,100 lines) are past the house
       limit of about 600 lines of logic and should be split.
   * - Per-bin cell counts
     - The soft assembler counts cells per bin, but no unit reads the counts in this release.
