Building and checking
=====================

Everything runs from the repository root through ``make``. Results, logs and scratch files go to ``build/``, which git
ignores. The tool commands behind each target are in ``tools/flow.mk``, and ``tools/README.rst`` lists the tool
versions and which tool runs each step.

Continuous integration runs ``.ci/run``. It installs what is missing, then runs ``make mutants lint elab test coverage
formal`` with one job per core. The whole run is meant to take about half an hour on 8 cores, and with both blocks it
now takes longer. One run of ``.ci/run`` on a fresh clone with an empty ``HOME``, with the mutants last, took 43
minutes on 8 cores and passed. The mutants then started only after 19 minutes and ran alone with four workers for
the last eight, so they now start first, and the next run on a fresh clone took 39 minutes 15 seconds and passed. Most
of the rest is the compilation of the coverage builds, eight of them for Suhl-ERF's top-level testbench at its
parameter sets, and each mutant's copy generates every top-level case again. No run was moved out of CI.

Targets
-------

.. list-table::
   :header-rows: 1

   * - target
     - what it checks
   * - ``make lint``
     - Verilator and slang lint of ``erf_top`` in every shipped build (see below), of the hard decoder ``erf_hd_top``
       at CIRC 64, 128 and 256 and in its macro build at CIRC 64, and the compile check of the register header. Any
       message fails the build.
   * - ``make lint-hd``, ``make elab-hd``
     - the lint and elaboration builds of the hard decoder alone
   * - ``make lint-regs-header``
     - the compile checks of both register headers alone (see below)
   * - ``make lint-common``
     - the same lint of the common blocks under ``erf_common_top``, with flops and with ASAP7 macros
   * - ``make elab``
     - synthesis reads the whole design and refuses latches, combinational loops, undriven nets and nets with
       several drivers, in the default, all-low, twelve-context and macro builds, and the hard decoder at its three
       sizes and in its macro build
   * - ``make elab-common``
     - the same check of the common blocks
   * - ``make test``
     - every unit and top-level test in ``dv/tests.mk`` on all its seeds, the hard decoder's unit and block tests of
       ``dv/tests_hd.mk`` among them, and the reference model's self-test
   * - ``make test-unit``
     - the unit tests only
   * - ``make test-model``
     - the reference model's self-test only
   * - ``make test-NAME``
     - one test on all its seeds, for example ``make test-fifo``
   * - ``make sim-NAME-SEED``
     - one run, for example ``make sim-ram_sp_asap7-2``, which prints its result line but leaves the verdict to the
       targets above
   * - ``make coverage``
     - runs every top-level test, the decoder tests and the hard decoder's block tests at ``CIRC`` 64 with line,
       branch and cover-point coverage, and checks each unit against 90% (see below)
   * - ``make formal``
     - proves the properties in ``dv/formal`` (see below)
   * - ``make hd-targets``
     - the hard decoder's targets at ``CIRC`` 256 (line rate, correction, frame error rate beside belief propagation,
       latency), outside CI (see ``dv/tb_hd/README.rst``)
   * - ``make mutants``
     - runs the mutants of the units in ``MUTANT_UNITS`` (every unit) against their tests, ``MUTANT_JOBS`` at a time
       (see ``dv/mutants/mutants.rst``)
   * - ``make synth``
     - synthesizes the full-size ``erf_top`` for ASAP7 at the slow corner and summarizes area, RAM macros and the
       worst paths per unit, then does the same for the hard decoder
   * - ``make synth-unit UNIT=module``
     - the same for one module, with ``PARAMS="NAME=VALUE ..."`` and, for a module that ``rtl/erf.f`` does not
       list yet, ``LIST="file lists"``
   * - ``make synth-hd``
     - the hard decoder's part of ``make synth`` alone, ``erf_hd_top`` at ``CIRC`` 256
   * - ``make timing-doc``
     - rewrites the results of ``erf_top`` in ``doc/timing.rst`` from the reports of the last ``make synth``
   * - ``make pnr``
     - synthesizes, lays out, checks and proves every unit at ``CIRC`` 64, and runs the synthesized top at gate level
       (see the layout document), then does the same for the hard decoder with ``make pnr-hd``. It runs outside CI.
       Suhl-ERF's part took about an hour on four threads.
   * - ``make pnr-UNIT``
     - the same for one unit module, for example ``make pnr-erf_regs``
   * - ``make pnr-hd``
     - the hard decoder's part of ``make pnr``: lays out, checks and proves each of its 11 units at ``CIRC`` 64 and
       runs ``make pnr-hd-gate`` (see the timing document, section Hard decoder)
   * - ``make pnr-hd-gate``
     - synthesizes the hard decoder at ``CIRC`` 64 with the macros and runs its netlist from an unknown state through
       reset and through one block test, outside CI (see the layout document)
   * - ``make clean``
     - removes ``build/``

Use ``make -j2 test`` or more jobs to run tests in parallel. ``dv/tests.mk`` lists 92 tests (16 unit and 76
top-level), which make 143 runs with their seeds. Every run writes ``build/test/NAME/seedN.log`` and a one-line
``seedN.result``, and ``make test`` ends with ``test: 144 passed, 0 failed``, the model's self-test being the 144th.
Lint and elaboration logs are in ``build/lint`` and ``build/elab``.

Builds
------

The four parameters of ``erf_top`` are checked at both ends of their tested range. ``make lint`` runs all 16 corners,
the default build, the twelve-context build and the macro build. ``make elab`` runs the default, the all-low corner,
the twelve-context build and the macro build.

The twelve-context build (``c64-x12-s3-r4``) is there because every other build has a power of two contexts, where a
context index can never point past the last context. At 12 it can, so any part-select or array read indexed by a
context must stay inside the vector for every index value. ``top_many_jobs_x12`` runs the many-jobs case in this build.

.. list-table::
   :header-rows: 1

   * - build
     - CIRC
     - CONTEXTS
     - SOFT_BITS
     - STRIPE_MAX
     - memories
   * - default
     - 256
     - 32
     - 3
     - 31
     - flops
   * - ``cC-xX-sS-rR`` corners
     - 64, 256
     - 4, 32
     - 2, 3
     - 4, 31
     - flops
   * - ``c64-x12-s3-r4``
     - 64
     - 12
     - 3
     - 4
     - flops
   * - ``asap7``
     - 64
     - 32
     - 3
     - 31
     - ASAP7 macros

Tests
-----

A test passes only if the simulator exits with 0 and the testbench prints a line that begins with ``TEST PASSED``. A
missing line is a failure, and so is a line that begins with ``TEST FAILED``. Every run starts the test's design module
from a random two-state state, seeded by the run's seed, and runs with assertions on. Each test is a name with a few
variables in ``dv/tests.mk``:

.. code-block:: make

   UNIT_TESTS += fifo
   fifo_FILES := dv/unit/common/erf_fifo_tb.f
   fifo_TOP := erf_fifo_tb
   fifo_DUT := erf_fifo
   fifo_SEEDS := 1 2 3

Top-level tests go to ``TOP_TESTS`` in the same way, and ``make test`` fails while that list is empty. Optional
variables are ``NAME_DEFINES`` (macros), ``NAME_PARAMS`` (parameters of the testbench top), ``NAME_PLUSARGS`` (without
the ``+``), ``NAME_CSRC`` (C files that the testbench calls through DPI-C, compiled by both simulators) and
``NAME_TIMEOUT`` (seconds, 600 by default).

Register header
---------------

``sw/erf_regs.h`` is the block as firmware sees it, and it is checked in two ways. ``make lint`` compiles
``dv/check_regs_header.c`` and ``dv/tb/erf_regs_header.c`` with ``cc -std=c99 -Wall -Wextra -Werror``. The first
includes the header and holds static assertions, worked out by hand from the specification, on one word address in
every table window, a few register and counter offsets, two job beats and a few completion and step-word fields. A
macro that compiles but computes a wrong value fails there.

The values themselves are checked by the top-level test ``top_register_map``, which reads them from the header through
DPI-C, compares them with the specification typed into the test and walks every register, counter and table window
over APB at the header's addresses. The section Register map of the top-level testbench document describes it, with
the faults that were put into copies of the header to show that it fails on them.

The hard decoder's header ``sw/erf_hd_regs.h`` is checked in the same two ways: ``make lint`` compiles
``dv/check_hd_regs_header.c`` and ``dv/tb_hd/erf_hd_regs_header.c``, and the block tests ``hd_top_register_map_c64``
and ``hd_top_register_map_c256`` read it through DPI-C (section Register map of ``dv/tb_hd/README.rst``).

File lists
----------

Paths in every ``.f`` list are relative to the repository root. ``rtl/erf.f`` lists the RTL under ``erf_top``, one
section per unit, and takes the common blocks from ``rtl/common/erf_common.f``. ``rtl/erf_asap7.f`` is added to it for
simulation of the macro build. It defines ``ERF_ASAP7_MACROS`` and names the macro models in ``rtl/asap7`` as library
files. Synthesis reads the macros' Liberty and LEF views instead of these models. The checkers of the common blocks are
listed in ``dv/sva/common.f``. Each checker file ends with its ``bind``, so listing it checks every instance. The two
RAM checkers hold their checks off for the first cycles with the counter in ``dv/sva/erf_warmup.sv``, which a list must
name before either of them.

Memories
--------

With ``ERF_ASAP7_MACROS`` defined, ``erf_ram_sp`` and ``erf_ram_1r1w`` build every array over 4,096 bits from tiles of
one ASAP7 macro shape. Smaller arrays stay in flops. The shape is the one whose tiles cost the least placed area,
counting each tile's outline with a 2 um halo on every side plus 50 um\ :sup:`2`. These are the shapes it picks for the
arrays of the design at full size (``CIRC`` 256) and in the macro build (``CIRC`` 64), both with 32 contexts and 3
soft bits. Arrays with one read and one write port are marked 1R1W. At full size they add up to 309 macros.

.. list-table::
   :header-rows: 1

   * - array
     - words x bits, CIRC 256 and 64
     - macro
     - tiles (rows x columns), CIRC 256 and 64
   * - soft buffer (4)
     - 144 x 768, 36 x 768
     - ``fakeram7_256x256``, ``fakeram7_64x256``
     - 1 x 3, 1 x 3
   * - defect slot (2)
     - 144 x 256, 144 x 64
     - ``fakeram7_256x256``, ``fakeram_256x64``
     - 1 x 1, 1 x 1
   * - APP slice, 1R1W (9 at CIRC 256, 3 at 64)
     - 144 x 256, and 144 x 64 for the last slice at 64
     - ``fakeregfile_128x64``
     - 2 x 4, and 2 x 1
   * - Q store, 1R1W
     - 72 x 2576, 72 x 654
     - ``fakeregfile_128x64``
     - 1 x 41, 1 x 11
   * - check state, 1R1W
     - 16 x 4352, 16 x 1088
     - ``fakeregfile_32x46``
     - 1 x 95, 1 x 24
   * - edge signs, 1R1W
     - 576 x 256, 576 x 64
     - ``fakeregfile_128x64``
     - 5 x 4, 5 x 1
   * - code table, pass 1
     - 576 x 17
     - ``fakeram_64x20``
     - 9 x 1
   * - output buffer slot (2)
     - 128 x 256, 64 x 128
     - ``fakeram7_128x64``
     - 1 x 4, 1 x 2
   * - RAID accumulator (2)
     - 72 x 512, 72 x 128
     - ``fakeram7_128x64``
     - 1 x 8, 1 x 2
   * - completion queue, sweep counts
     - 32 x 256
     - ``fakeram_32x46``
     - 1 x 6
   * - flow context records, 1R1W
     - 32 x 621
     - ``fakeregfile_32x46``
     - 1 x 14
   * - retry state, 1R1W
     - 1024 x 32
     - ``fakeregfile_128x64``
     - 8 x 1

The macros give no defined read data after a write or an idle cycle, so both wrappers keep the last word read in a
hold register. The macro models in ``rtl/asap7`` drive X in those cycles, and the unit tests run both wrappers with
the macros against the same reference as the flop build.

Synthesis
---------

Synthesis reads the RTL with ``ERF_ASAP7_MACROS`` defined, so every array over 4,096 bits becomes macro tiles, and
takes the macros as black boxes with the timing of their Liberty files. ``syn/config.mk`` names the slow-corner RVT
libraries, the macros and the cells we do not use, in the variables of OpenROAD-flow-scripts, and ``syn/erf.sdc``
holds the constraints.

.. list-table::
   :header-rows: 1

   * - constraint
     - value
   * - clock ``clk``
     - 2,222 ps (450 MHz), setup uncertainty 50 ps, hold uncertainty 20 ps
   * - input delay, every input but ``clk``
     - 667 ps maximum, 67 ps minimum
   * - output delay, every output
     - 667 ps maximum, 0 minimum
   * - ``rst``, ``rst_por``
     - false path from the port until the reset trees are built

Both resets are synchronous and reach most registers over one net each, which stays unbuffered until placement.
Before placement we time data pins only, so synthesis cuts the paths from the two reset ports. Layout takes the cut
back once the reset trees exist, as the layout document describes.

The unit modules, which the top instantiates directly, keep their hierarchy, so area and paths can be told per unit.
A run writes its reports to ``build/synth/<module>`` (``make synth-unit`` adds the parameters to the name).

.. list-table::
   :header-rows: 1

   * - file
     - contents
   * - ``summary.txt``
     - cells, area, RAM macros and worst endpoint slack per unit, and the totals
   * - ``summary.json``
     - the same figures, which ``make timing-doc`` reads
   * - ``cells.txt``
     - count and area of every cell kind, per module
   * - ``paths.txt``
     - the three worst endpoints inside each unit
   * - ``results.txt``, ``estimate.txt``, ``worst_path.txt``
     - totals, the paths behind the layout estimate, and the worst path in full
   * - ``memories.txt``
     - arrays that stay in flops
   * - ``netlist.v``, ``synth.log``
     - the netlist and the log

The run fails if a report is missing, empty or holds a line that the summary does not read, if cells or area disagree
between reports, or if the layout estimate misses the clock. The slack per unit comes from a timing with ideal clocks
and wires by fan-out, before any repair. High-fanout nets count there unbuffered, so it is a pessimistic guide, and
the verdict on the clock is the layout estimate.

Coverage
--------

Coverage is measured in Verilator, because the simulator counts none. Each testbench is built once per parameter set
with line, branch and user coverage and with assertions on, and every top-level test and every decoder test runs on
its seeds from a random start state. Of the hard decoder's tests, the block tests at ``CIRC`` 64 run, all in one
build. Its procedural code is the same at every size, and each build at 128 or 256 would cost minutes. The runs write ``build/coverage/runs/NAME-SEED.dat``, which are merged into
``build/coverage/merged.dat``, and the report in ``build/coverage/report.txt`` gives lines and branches of each unit
under ``rtl/``. A branch arm counts as taken if any instance took it.

A unit without procedural code (``rtl/top`` only connects the others) has nothing to count and is reported as such.
The target fails if a unit is under 90% of its lines or of its branches, if a run fails, if a cover point of the
testbench or the checkers is never hit, or if an exclusion matches nothing. Exclusions are listed in
``dv/coverage_exclusions.txt``, one file and line range per row with its reason. Most rows leave out constant
functions that run while the design elaborates. A row on a checker line leaves out a cover point that no input can
reach, and the report still lists that point with its reason. There are two such rows, the decode result held back
by a full result queue in the flow sequencer's selection checker and the hard decoder core's start in the cycle after a
done, which the frame buffers never allow. Their reasons are given there.

The last full run of ``make coverage``, 172 runs within ``.ci/run``, gave these figures. Every unit passed, and 47 of
the 49 cover points were hit, the other two being the excluded ones above. The hard decoder's part can also
run alone, and then fails only because the exclusions of the other units match nothing::

    make -j2 coverage COV_UNITS=hd 'COVERAGE_TESTS=$(HD_COVERAGE_TESTS)'

.. list-table::
   :header-rows: 1

   * - unit
     - lines
     - branches
   * - flow sequencer (``rtl/flow``)
     - 1,439 of 1,478 (97.4%)
     - 433 of 464 (93.3%)
   * - read issuer and intake (``rtl/io``)
     - 442 of 448 (98.7%)
     - 135 of 138 (97.8%)
   * - soft assembler and LLR mapper (``rtl/soft``)
     - 224 of 224 (100%)
     - 107 of 110 (97.3%)
   * - threshold calibration (``rtl/cal``)
     - 337 of 341 (98.8%)
     - 104 of 106 (98.1%)
   * - LDPC decoder (``rtl/ldpc``)
     - 544 of 548 (99.3%)
     - 201 of 204 (98.5%)
   * - RAID unit (``rtl/raid``)
     - 247 of 247 (100%)
     - 86 of 86 (100%)
   * - register and bus port (``rtl/bus``)
     - 633 of 641 (98.8%)
     - 190 of 196 (96.9%)
   * - common blocks (``rtl/common``)
     - 104 of 105 (99.0%)
     - 40 of 42 (95.2%)
   * - hard decoder (``rtl/hd``)
     - 606 of 606 (100%)
     - 184 of 186 (98.9%)

The flow sequencer's branches are closest to the limit. Each parameter set of the tests is a build of its own, and the
Verilator builds take most of the time, while the runs took about a tenth of it. Dropping every seed but the first would
lose one line block of the intake and save little, so the target keeps all seeds. A run with ``make -j3 coverage`` on a
busy machine used 2,970 CPU seconds in 66 minutes, so we expect about 7 minutes with ``-j8`` on an idle one. That figure
is an estimate and was not measured. The hard decoder adds one build, which took 400 CPU seconds on a busy machine, and
45 runs of 35 CPU seconds in all, the longest 2.6 seconds. We expect that to add about a minute to ``.ci/run`` on 8
cores, which was not measured either. The full run above took 72 minutes and 7,520 CPU seconds with ``-j2`` on a machine
that other jobs kept busy.

Formal proofs
-------------

``make formal`` runs SymbiYosys on each proof of ``FORMAL_PROOFS`` in ``tools/flow.mk``, one ``.sby`` file in
``dv/formal`` each. A wrapper there instantiates one module at a small size, starts it in reset and states its
properties as immediate assertions, because the formal front end reads no concurrent ones. The same properties are
written as concurrent assertions in the bound checkers of ``dv/sva``, which the simulator runs. A proof passes only if
every task ends in PASS, so a time-out or an undecided induction fails.

.. list-table::
   :header-rows: 1

   * - proof
     - size
     - property
     - engine
   * - ``erf_fifo``
     - 3 bits wide, depths 3 and 4
     - the FIFO matches a reference queue, so nothing is lost, duplicated or reordered, and count and ready agree
     - PDR, unbounded
   * - ``erf_flow_queue``
     - 3 bits wide, depths 2 and 3 with part of the head word in the ring, depth 4 with all of it in the head register
     - the queue matches ``erf_fifo`` of the same depth in count, ready, valid and head word
     - PDR, unbounded
   * - ``erf_rr_arb``
     - 4 and 10 requesters
     - one-hot grant to a requester, and a held request is accepted before N other accepts
     - PDR, unbounded
   * - ``erf_flow_alloc``
     - 4 contexts
     - a buffer is granted only while free, quiet and idle, two buffers of a grant differ, ownership follows grants
       and releases, and neither queue overflows
     - PDR, unbounded
   * - ``erf_read_issue``
     - 2 contexts
     - no tag is allocated while busy or quarantined, no tag is both, and with the caps held a channel's count
       equals its open reads and never exceeds its cap (one channel, chosen freely, stands for all)
     - k-induction, depth 10
   * - ``erf_obuf``
     - CIRC 64
     - a slot is granted only while free and never to a decoder that still holds one, a CRC verdict comes only for the
       decoder's own slot after its last column, no column write lands in a full slot, and the slot states follow
       grants, verdicts, handovers, frees and cancels
     - PDR, unbounded
   * - ``erf_raid``
     - 4 contexts, STRIPE_MAX 4
     - an accumulator is granted only once its owner has released it or moved on, folds reach it only from its owner,
       one rebuild never holds both, the first member after a grant loads it and later ones add, and no member is
       folded twice
     - BMC, depth 14 from reset
   * - ``erf_flow_seq``
     - 4 contexts
     - a job is never accepted into a context that still owes a completion, a completion record is queued only for a
       context that owes one and always finds room, a context is not freed while it owes one, a job ends once, and a
       budget cut reaches the decision stage only for a running job whose step has reads out, all through ``rst``
     - BMC, depth 18 from reset
   * - ``erf_hd_frames``
     - CIRC 64, arrays left out, syndrome weight free
     - each role holds one frame and each buffer one role, each busy role holds the buffer of its own frame, so the
       roles keep ring order, every frame handed over is drained exactly once, in handover order and from the buffer
       it was filled in, the fill, core and output ports reach the buffer of the frame in their role, and the core
       starts only on the frame entering decode
     - PDR, unbounded
   * - ``erf_hd_order``
     - the whole hard decoder at CIRC 64, arrays, tables, registers and datapaths left out
     - every output packet carries the tag of the input packet of the same number since reset, so between resets no
       packet is lost, duplicated, invented or reordered, and each unit on the way holds one packet at most
     - k-induction, depth 10
   * - ``erf_hd_commit``
     - ``erf_hd_core`` at CIRC 64, datapath left out
     - once the control has seen the commit that left the syndrome zero, neither the commit strobe nor the decision
       write fires and the syndrome stays zero until the next frame is loaded, and the frame reports the zero stop
       with weight 0
     - PDR, unbounded
   * - ``erf_hd_freeze``
     - the whole hard decoder at CIRC 64, cut as for ``erf_hd_order`` and with the output unit and the core's syndrome
       register left out too
     - from the zero stop of a frame until the drain role releases its buffer, neither the core nor the input writes
       that buffer
     - PDR, unbounded

The issuer's proof assumes what the intake guarantees: a busy tag is released with the channel of its table entry,
a quarantined tag with busy low, and never more reads of a channel than were issued on it. That the channel count
also equals the number of busy tags on the channel is checked in simulation only, by the bound checker, because the
sum over 64 tags left the solvers undecided.

The output buffer is proved alone. The decoder's requests are free, so it may ask for a slot while it still holds one,
and so is the decode-result handshake, which hands a full slot over when the model's decoder holds one. The decoder
writes the columns of its slot in order and cancels only a slot it has not yet handed over with its result. The DRAM
writer reads and frees only slots that were handed over. The CRC result is left free, so every verdict is covered.

The RAID unit is checked alone, with the stripe map's answers left free. The flow side steps each generation by at most
one per cycle, sends every command with the context's current generation, and asks for one rebuild per generation,
never while it holds an accumulator. The decoder folds members one at a time, each odd column in the cycle after its
even partner. It starts a member only for a context that was told it owns the accumulator, though that owner may have
released it or moved on since. The unit looks only at the first and last column and at the pairing, so the model lets
a member skip column pairs or stop early, which keeps a member a few cycles long. The check is bounded because PDR did
not finish in 7 minutes and induction at depth 12 was undecided. A reach task shows that within 14 cycles a second
member can follow a loaded one (step 10) and a loaded accumulator can be granted again (step 11).

The flow sequencer is checked whole, with every unit around it free. Table words are free, so every program, offset
set and retry state is covered, and a deadline may pass in any cycle. The configuration port stays idle, and the
completion unit takes a record at least once every four cycles. Budget cuts are free in context, generation and
timing, because the sequencer checks them itself. Every other answer names a context that holds a job, and an answer
with the context's current generation comes only between the job event and the end of the job, because nothing is
asked of a job before its job event and nothing is asked with the generation that an ended job leaves behind. The
check is bounded: 18 cycles after reset are enough for jobs to be accepted, killed or ended as bad and completed, and
for a reset to fall between two jobs. Exactly-once completion over whole tests is checked in simulation by the
sequencer's bound checker.

Both proofs were also run on copies of the repository with one fault planted each. With the budget-cut check of
stage 2 removed, ``make formal-flow_seq`` failed at step 5 on the budget-cut assertion. With that assertion also taken
out of the copy's wrapper, it failed at step 11, when a cut for a context without a job queued a completion that no
job was owed. With the output buffer's grant test put back to the fill and check states alone, ``make formal-obuf``
failed with a trace of 135 steps, on the second grant to a decoder whose full slot still waited for its result.

The concurrent twins of the new assertions were tried the same way in the simulator, with stimulus that stayed in the
scratch copies. A copy of the top-level testbench forced stray budget cuts, each with the current generation of a
context whose job had not yet had its job event or had already ended. With the check in place, ``top_hard_offset_set``
(two cuts on each seed) and ``top_many_jobs`` (six cuts) passed. With the check removed, ``top_hard_offset_set``
failed on both seeds. The engine checker's budget-cut assertion and the sequencer checker's assertion that a job ends
once both fired, and the testbench saw a job completed twice. A small testbench of the output buffer alone asked for a
second slot while the first slot's result was pending. The buffer refused it and granted the slot after the handover,
and with the old grant test the checker's second-grant assertion fired.

The hard decoder's frame buffers are checked for their ring of roles alone. The store of arrays is a black box,
because the roles steer it by buffer index and never read it, and the syndrome weight is cut free, so a waiting frame
may skip the core or enter it in any cycle. The wrapper numbers the frames from reset: frame n fills buffer n mod 4,
and counts of starts, handovers, moves to decode, drains and releases tell which frame each role should hold. The
input starts a packet only on ``fill_free`` and over an open frame only when it hands that frame over in the same
cycle, and holds a handover offer unchanged until it is taken. The core reads, writes and finishes only between its
start and its done, and the output reads and releases only the frame it took. ``core_idle``, ``drain_ready``,
``out_leave``, the records and the core results are free. Each record is drained with the tag it was handed over
with, which the wrapper keeps per frame.

Each assertion of that proof was shown to fail on at least one fault, each planted alone in a copy of
``erf_hd_frames`` and run with ``abc --keep-going pdr``, which reports every assertion that fails. All eleven copies
failed. Nine of them, all but the record and drain-buffer faults, were also run in ``hd_frames_c64`` with seed 1 and
failed there, and between them they fired every concurrent assertion that the bound checker gained with this proof.
In the copy whose drain ignores a busy drain role, the drain handshake assertion stopped the test first.

.. list-table::
   :header-rows: 1

   * - fault
     - assertions that failed
   * - ``hand_ready`` without the free wait role
     - wait count, buffers of wait, decode and drain, five of the six buffer pairs, core and output ports, drained tag
       and buffer
   * - ``next_buffer_reg`` stepping by 2
     - next buffer, buffers of all four roles, three buffer pairs, both fill ports, core and output ports, drained
       buffer
   * - ``drain_valid`` without the free drain role
     - drain count, drain buffer, output port
   * - waiting record taken on ``hand_valid`` instead of the handover
     - drained tag
   * - drain role taking the wait buffer
     - drain buffer, the wait and drain and the decode and drain buffer pairs, output port
   * - core started for a frame that skips it
     - core port, core start
   * - start write steered to the fill buffer
     - start port
   * - wait moving on into a busy decode role
     - decode count, buffers of decode and drain, three buffer pairs, core and output ports, core start, drained tag
       and buffer
   * - start over an open frame dropping the fill role
     - fill count, buffers of all four roles, three buffer pairs, open-frame fill port, core and output ports, drained
       buffer
   * - wait role taking the next buffer
     - buffers of wait, decode and drain, the fill and wait buffer pair and two more, core and output ports, drained
       buffer
   * - drain role never released
     - drain count, drain buffer

The hard decoder's order proof takes the whole block and cuts out what the tags never pass through. The registers, the
column table, the frame buffer arrays, the popcounts, the core's select, flip, merge, syndrome and count stages and the
output's difference counts are black boxes whose outputs take any value in any cycle. The arrival classes, the arrival
weight and the CRC verdict are cut free as well. So settings may change at any time, a frame may skip the core or enter
it, and the core may stop after any step. No assumption constrains a cut output, and the ports are free once the first
reset is over, including later resets. The wrapper numbers packets at the ports from reset: an accepted beat with the
first-beat flag starts one, and an output beat with ``TLAST`` ends one. It keeps the tag of each open packet by number
and asserts that every output packet carries the tag of the input packet of its number and never leaves with no packet
open. To make this inductive it also asserts where each open packet is held (the input's stage A, receive and closing
slots, the wait and decode roles, the output's read, and its read pipeline, delay line and FIFO), that each of these
holds one packet at most with the tag of its number, and how the output's credit count, CRC stages and last beats line
up with its FIFO. Every one of these is proved with the property, and so is a bound of six open packets, because the
input's closing and receive places are held together only while the wait role is free. Induction passes at depth 10. A
reach task of 48 steps covers the input's three places held at once (step 5), a closing packet behind full wait, decode
and output roles (step 12), and a packet leaving (step 44). ``erf_hd_order_checker`` asserts the same property in every
block test, for every packet rather than by induction, and also that no more than six packets are open, with a cover
point that ``hd_top_open_max`` reaches.

The zero-commit proof takes ``erf_hd_core`` with its select, flip and merge stages and its weight count as black
boxes, so the flips, merged rows, new decisions, no-progress flag and final count are free. The control and the
syndrome register with its zero test are kept, and the start, cap, schedule, table entries and read data are free
inputs. One syndrome bit, chosen freely, stands for all. A reach task covers a zero stop with its done (step 9) and
the next load (step 10). ``erf_hd_commit_checker`` asserts the same in every core and block test, on the whole
syndrome.

The decisions of a frame live in its buffer, which the core writes through ``core_wr_en`` and the input through the
fill port. ``erf_hd_freeze`` follows the buffer from the zero stop of its frame, as the core's control sees it, until
the drain role releases it, and asserts that neither port writes it in between. It takes the whole block cut as for
the order proof, with the output unit cut as well, so the drain handshake and the release come at any time, and with
the syndrome register cut, so the control may see a zero stop after any step. The ports are free after reset. A reach
task covers such a release (step 44). ``erf_hd_freeze_checker`` asserts the same in every block test.

The three proofs were run on copies of the repository with one fault planted each. Every copy failed its proof but one
of ``erf_hd_freeze``, noted below. Three of the four order faults failed only in the induction step, because no packet
leaves within the 10 cycles of the base case. These runs report the failed assertions and then end as errors, because
the solver closes while the induction trace is read out. Two of those faults were shown to be real in block tests. The
third is probably unreachable, so it shows only that the supporting assertions notice it. The zero-commit and freeze
proofs map their memories to flops before the solver runs, because PDR's trace cannot be converted while a memory's
initial words have no names.

.. list-table::
   :header-rows: 1

   * - fault
     - proof result
     - block test
   * - ``hand_ready`` without the free wait role
     - ``erf_hd_order`` fails at step 7 from reset, on the count of frames in the wait role
     - not run
   * - the output's status record taken at the drain handshake instead of the last read
     - ``erf_hd_order`` fails in induction, on the tag of the record between the last read and the verdict
     - ``hd_top_outcomes_streaming`` fails on the order checker's tag assertion
   * - output credits one more than the FIFO depth
     - ``erf_hd_order`` fails in induction, on the credit bound
     - ``hd_top_random_backpressure`` fails on the output checker's full-FIFO push and the ``TLAST`` position
   * - the closing slot overwritten by an ended packet while it waits
     - ``erf_hd_order`` fails in induction, on the closing slot's count and tag
     - survives ``hd_top_random``, ``hd_top_length``, ``hd_top_outcomes_streaming`` and ``hd_top_hd4_busy``, and is
       probably unreachable, because the slot is only filled when the wait role is free
   * - commit strobe without the stop squash
     - ``erf_hd_commit`` fails at step 8 from reset, on the commit after the zero stop
     - not run
   * - control staying in the run state after a zero stop
     - ``erf_hd_commit`` fails at step 15, on the commit after the zero stop
     - not run
   * - zero syndrome left out of the stop events
     - ``erf_hd_commit`` fails at step 9, on the syndrome after the zero stop and on the reported stop rule
     - ``hd_core_c64`` fails on all three seeds, on the commit checker and the core checker
   * - control staying in the run state after a zero stop
     - ``erf_hd_freeze`` fails at step 76, on the core write
     - not run
   * - drain role held for one cycle only
     - ``erf_hd_freeze`` fails at step 71, on the input write
     - ``hd_top_outcomes_streaming`` fails on the freeze checker's input write and on the frame buffer checker
   * - ``fill_free`` always high
     - ``erf_hd_freeze`` passes, so the input's own start rule seems to keep a new packet out of a busy ring, which
       was not looked into further
     - not run

The completion bound has a proof of its own, ``make formal-flow_select``, which is not part of ``make formal`` because
PDR had not finished after 15 minutes (see the known issues). It checks the event selection with the context state of
``erf_flow_contexts``, and replaces the step engine by its pipeline: an event picked in one cycle acts on its context
four cycles later and unlocks it. A kill ends the job, a job event starts it or ends it as a bad job, and a completion
event queues the record. The other event queues are tied off, because they can only lock a context the way a job event
does. Jobs are accepted into free contexts and wait in order for their job events, kills are recorded as the watch unit
records them, and the completion queue never refuses a record for more than three cycles in a row. The property is
that a job whose kill is recorded has its record queued within ``24 * CONTEXTS`` cycles. The specification allows
``256 + 24 * CONTEXTS`` cycles up to the first beat of the record, and this leaves 256 of them for the completion queue
and port. The same bound, counted over cycles in which the completion queue has room, is a concurrent assertion in
``erf_flow_progress_checker``, and the sequencer's own checker holds the full bound. Both run in every top-level test.

``make formal-rebuild_queue`` checks that a rebuild request always finds room in the RAID unit's wait queue. It holds
because the queue keeps one entry per context and a repeat request rewrites that entry. The wrapper also asserts that
the waiting contexts hold distinct places below the queue's count and that the head holds place 0, which makes the
room check inductive. PDR proves it without a depth bound, because the base case of k-induction to depth 24 had not
finished after ten minutes.

The decision stage of the flow engine has an equivalence proof of its own, ``dv/formal/erf_flow_decide_equiv.sh``,
which takes the reference version from git at a named commit and proves the current stage equal to it on a miter. It
stays outside ``make formal`` because it needs the repository's history.

``make -j3 formal`` runs thirteen proofs. Before ``flow_queue`` joined, the eight others took 116 seconds on a shared
machine. The times below come from single runs of four of the proofs on a shared machine under heavy load, with the time
the solvers used beside the wall time. The rows of ``erf_obuf`` and ``erf_flow_seq`` come from later single runs, made
after the second-grant and budget-cut checks were added, in which the solver time was not read. All ten proofs took
2 minutes 2 seconds in one run of ``make -j2 formal`` on a shared machine, and the row of ``erf_hd_frames`` comes from
that run. The rows of the hard decoder's order, zero-commit and freeze proofs come from single runs on a shared
machine after they joined.

.. list-table::
   :header-rows: 1

   * - proof
     - wall time
     - solver time
   * - ``erf_obuf``
     - 1 s
     - not read
   * - ``erf_raid``
     - 15 s, and 7 s for its reach task
     - 16 s and 5 s
   * - ``erf_flow_seq``
     - 57 s
     - not read
   * - ``erf_rebuild_queue``
     - 6 s
     - not read
   * - ``erf_hd_frames``
     - 14 s
     - 11 s
   * - ``erf_hd_order``
     - 43 s, and 2 min 40 s for its reach task
     - 41 s and 2 min 29 s
   * - ``erf_hd_commit``
     - 6 s, and 4 s for its reach task
     - not read
   * - ``erf_hd_freeze``
     - 40 s, and 44 s for its reach task
     - not read
