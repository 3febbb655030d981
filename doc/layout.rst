Layout
======

Suhl-ERF is laid out unit by unit. At ``CIRC`` 64, the size the specification gives for place and route, ``erf_top``
synthesizes to 368,022 cells (``pnr-synth-top`` in ``make pnr``), far past the 40,000 cells up to which a block is laid
out whole. ``make pnr`` therefore takes each of the 13 unit modules that ``erf_top`` instantiates, synthesizes it on its
own with the parameters that ``erf_top`` gives it, and lays it out with the stock OpenROAD-flow-scripts for ASAP7. The
routed netlist of every unit is then proved equal to the unit's RTL. Finally the synthesized netlist of the whole
``erf_top`` at the same parameters runs two tests at gate level.

The hard decoder follows in the same way (``make pnr-hd``). Its eleven units, the core taken module by module, use the
same flow, settings and sign-off check, and their settings and results are in the timing document, section Hard
decoder.

Every unit is laid out from the same ``syn/config.mk`` and ``syn/erf.sdc``. The SDC applies to whatever ports the
design has, so each unit's own ports get the minimum and maximum input and output delays that the ports of the top
get. A unit port that meets another unit inside ``erf_top`` is therefore timed as if 30 percent of the clock were
spent on the other side, which is the budget the units are written to. The two sides of a path between units are
each held to their own budget, not to one clock together, so such a path is timed whole only in synthesis of the
whole design (``make synth`` at full size and ``pnr-synth-top`` at ``CIRC`` 64), where the layout estimate meets the
clock. No layout joins the units.

``erf_top`` holds only the wiring between its units, so every line of its logic is laid out in one of them. ``make
pnr`` checks that the units it lays out are exactly the unit modules of the synthesized top, and fails if one is
missing. The hard decoder's core, ``erf_hd_core``, is wiring too, and its six modules are laid out in its place.

``make pnr`` runs outside CI. It needs ``FLOW_HOME`` to lead to OpenROAD-flow-scripts and uses four threads. Its
top-level gate test takes its case from the reference model, which needs only Python 3 and NumPy for it. One unit
alone runs with ``make pnr-erf_regs`` (or any other unit module), and its steps one by one with ``pnr-synth-UNIT``,
``pnr-layout-UNIT``, ``pnr-report-UNIT`` and ``pnr-eq-UNIT``.

Steps
-----

.. list-table::
   :header-rows: 1

   * - step
     - target
     - output in ``build/pnr``
     - passes when
   * - synthesis of one unit
     - ``pnr-synth-UNIT``
     - ``UNIT/synth``
     - the synthesis report check passes, including the layout estimate at 2,222 ps
   * - layout
     - ``pnr-layout-UNIT``
     - ``UNIT/flow`` (results, reports, logs), ``UNIT/layout.log``
     - the flow ends with exit 0
   * - sign-off check
     - ``pnr-report-UNIT``
     - ``UNIT/report.txt``, ``UNIT/report.json``
     - ``syn/pnr_report.py`` finds every item of the next table
   * - equivalence
     - ``pnr-eq-UNIT``
     - ``UNIT/eq``
     - the proof of the routed netlist against the RTL ends with exit 0
   * - synthesis of the top
     - ``pnr-synth-top``
     - ``erf_top/synth``
     - as for a unit
   * - reset from an unknown state
     - ``pnr-gate-reset``
     - ``erf_top/gate/reset.log``
     - ``TEST PASSED``
   * - one top-level test
     - ``pnr-gate-test``
     - ``erf_top/gate/test.log``
     - ``TEST PASSED``
   * - synthesis of the hard decoder
     - ``pnr-hd-synth-top``
     - ``erf_hd_top/synth``
     - as for a unit
   * - its reset from an unknown state
     - ``pnr-hd-gate-reset``
     - ``erf_hd_top/gate/hd_reset.log``
     - ``TEST PASSED``
   * - one block test of the hard decoder
     - ``pnr-hd-gate-test``
     - ``erf_hd_top/gate/hd_test.log``
     - ``TEST PASSED``

``make pnr`` runs every unit even when one fails, and ends with a table of all units and a line that says whether
everything passed.

Settings
--------

``syn/config.mk`` holds the settings in the variables of OpenROAD-flow-scripts. The flow reads the unit's netlist
through ``SYNTH_NETLIST_FILES`` and does not synthesize again.

.. list-table::
   :header-rows: 1

   * - variable
     - value
     - why
   * - ``CORNERS``
     - ``WC BC``
     - setup and hold are signed off at the slow and the fast corner
   * - ``WC_LIB_FILES``, ``BC_LIB_FILES``
     - the RVT libraries of the corner and the macros' Liberty
     - the macros have one Liberty file for both corners
   * - ``ADDITIONAL_LEFS``, ``ADDITIONAL_LIBS``
     - the 18 fakeram and fakeregfile shapes that the RAM wrappers can pick
     -
   * - ``MACRO_PLACE_HALO``
     - ``2 2``, for the decoder and the flow sequencer ``7 2``
     - the halo that the RAM wrappers count when they choose a macro shape, widened across the pin edges of the two
       units with dense macros (see below)
   * - ``GDS_ALLOW_EMPTY``
     - ``fake.*``
     - the platform has no GDS for the macros
   * - ``CORE_UTILIZATION``, ``PLACE_DENSITY``
     - 40 (for the decoder 30), 0.60
     -
   * - ``TNS_END_PERCENT``
     - 100
     - the repairs work on every failing endpoint, not only the worst
   * - ``PRE_CTS_TCL``
     - ``syn/time_resets.tcl``
     - times the resets from clock tree synthesis on
   * - ``POST_FINAL_REPORT_TCL``
     - ``syn/signoff.tcl``
     - writes the figures that the sign-off check reads
   * - ``PWR_NETS_VOLTAGES``, ``GND_NETS_VOLTAGES``
     - empty
     - leaves out the static IR drop analysis, because no power target binds this block

Macro pin edges
~~~~~~~~~~~~~~~

The decoder (67 macros) and the flow sequencer (22) are packed with ``fakeregfile_128x64`` and
``fakeregfile_32x46`` macros. Each carries all of its signal pins on M4 along one long edge, one pin every 0.144 um
on ``fakeregfile_128x64``, and its own supply rectangles on M4 run out to 0.024 um past the end of the pin column.
Left to itself, the router can reach these pins with a via dropped from M5, and the M4 enclosure of that via then
comes too close to the supply rectangles. The power grid was in the way too, because the channels between macros
held rows whose rails dropped their via stacks to M5 beside the pins.

The two units therefore get settings of their own, which the other units keep at the defaults:

.. list-table::
   :header-rows: 1

   * - variable
     - value
     - effect
   * - ``MACRO_PLACE_HALO``
     - ``7 2``
     - the macro placer leaves channels of about 7 um beside the long edges and keeps the short edges, which carry no
       pins, close together
   * - ``MACRO_ROWS_HALO_X``, ``MACRO_ROWS_HALO_Y``
     - 4, 2 (um)
     - rows stop 4 um short of a long macro edge, so a channel under 8 um holds no row, and no cell, rail or via
       stack sits beside a pin edge
   * - ``PDN_TCL``
     - ``syn/macro_pdn.tcl``
     - the platform's grid (rails on M1 and M2, straps on M5 and M6), with the macro grid's halo equal to the row
       halo, so the rails of the core grid and their vias to M5 stop where the rows stop
   * - ``PRE_GLOBAL_ROUTE_TCL``
     - ``syn/macro_pin_edges.tcl``
     - finds the pin edge of every macro from its pins, blocks M5 over the pin column and the free margin inside it
       (0.03 um outside the edge to 0.1 um inside), and halves the global router's M4 capacity in a 2 um strip outside
       the edge. The router must then reach each pin on M4 from outside the macro, and the global router plans
       fewer wires through the tracks that the pins take.
   * - ``HOLD_SLACK_MARGIN``
     - 10 (ps)
     - the hold repairs leave 10 ps, because the routed decoder missed hold at the fast corner by up to 1.87 ps
       without it

Completion unit hold
~~~~~~~~~~~~~~~~~~~~

The completion unit writes each 256-bit record from its ports straight into its RAM, whose data inputs need 50 ps of
hold, so most record bits need two hold buffers. The repair after clock tree synthesis stops at a share of the
unit's cells, which in a unit of about 4,000 cells left 42 endpoints 45 ps short of hold. ``POST_CTS_TCL`` runs
``syn/hold_buffers.tcl`` for this unit, which repeats the hold repair with room for buffers up to 40 % of the cells
and places them. Of the hard decoder's units the frame buffers and the flip module take it too (Timing, section Hard
decoder).

Resets
~~~~~~

``rst`` and ``rst_por`` are synchronous and reach the data pins of most registers. Until placement each is one
unbuffered net, so the SDC cuts the paths from both ports and synthesis and placement time data pins only. The
repair after global placement buffers the two nets, and ``syn/time_resets.tcl`` then takes the cut back before clock
tree synthesis. From there on the resets are timed like any other input, and the routed design holds no timing
exception. The sign-off check fails if an exception is still in the final SDC.

Sign-off check
--------------

``syn/pnr_report.py`` reads the reports of one unit. A report that is missing, or a line that it does not understand,
fails the unit.

.. list-table::
   :header-rows: 1

   * - rule
     - read from
   * - the layout run ended with exit 0
     - ``layout.status``
   * - no negative setup or hold slack at the slow (WC) and the fast (BC) corner, and no failing endpoint
     - ``erf_setup_WC.rpt``, ``erf_hold_WC.rpt``, ``erf_setup_BC.rpt``, ``erf_hold_BC.rpt`` and their ``_failing``
       lists, written after extraction of the routed design
   * - every signal net with two or more pins carries wire
     - ``erf_nets.rpt``
   * - no DRC violation after detailed routing
     - the last violation count of ``5_2_route.log``, and an empty ``5_route_drc.rpt``
   * - no maximum slew or maximum capacitance violation
     - ``finish__timing__drv__max_slew`` and ``finish__timing__drv__max_cap`` in ``6_report.json``
   * - one clock, on ``clk``, with a period of 2,222 ps (450 MHz), a figure held in the check apart from the SDC
     - ``6_final.sdc``
   * - every input but ``clk`` has ``set_input_delay -min`` and ``-max``, and every output ``set_output_delay -min``
       and ``-max``
     - ``6_final.sdc`` against the pins of ``6_final.def``
   * - no timing exception is left
     - ``6_final.sdc``

Equivalence
-----------

Each routed netlist (``6_final.v``, without fill and tap cells) is proved against a reference written from the unit's
RTL with the same parameters. The macros are compared at their pins. The proof lets registers be merged, copied or
moved, as the repairs do, and treats an X of the RTL as a free value. Only a proof counts, and an undecided run, a
refused input or a run that outlasts its budget of one hour fails the unit.

Gate level
----------

The netlist of ``erf_top`` runs in the simulator with the platform's RVT cell models and the macro models of
``rtl/asap7``, without timing checks. ``dv/gate/netlist_wrapper.py`` renames the netlist's top and wraps it in an
``erf_top`` with the four parameters, so the top-level testbench and its port checker instantiate it unchanged. The
wrapper stops the run if a testbench asks for other parameters than the netlist was built with.

``dv/gate/erf_gate_reset_tb.sv`` starts the netlist with every register unknown and holds both resets for 10 cycles
with every input known. In the last reset cycle every control output must be known and every valid and ready output
and ``irq`` low. For 200 cycles after the resets are released, every control output must stay known and
``s_rdat_tready`` high. An APB read starts in the first cycle after reset and reads ``ID`` (0x45524610), then
``STATUS`` (0x1, idle with nothing quarantined after a power-on reset), both without ``PSLVERR``. The control outputs are ``s_apb_pready``, ``s_apb_pslverr``, ``s_job_tready``,
``m_cpl_tvalid``, ``m_rd_tvalid``, ``s_rdat_tready``, ``m_axi_awvalid``, ``m_axi_wvalid``, ``m_axi_bready`` and
``irq``. The same testbench with the resets never asserted reports unknown outputs and fails, so the check can catch
a register left out of reset.

The top-level test is ``hard_offset_set`` on seed 1 at ``CONTEXTS`` 32 and ``STRIPE_MAX`` 31: four jobs go from the
job queue through hard retries and decodes to completion and DRAM writes, checked by the scoreboard against the
reference model.

For the hard decoder, ``make pnr-hd-gate`` runs the same two checks on its netlist at ``CIRC`` 64 with the macros.
``make pnr-hd`` runs it after the decoder's own units, and ``make pnr`` runs ``make pnr-hd`` after Suhl-ERF.
``dv/gate/erf_hd_gate_reset_tb.sv`` holds ``rst`` for 10 cycles from an unknown state. The block leaves reset disabled,
so from the last reset cycle on ``s_cw_tready``, ``m_cw_tvalid`` and ``irq`` must be known and low for 200 cycles,
although a beat with the first-beat flag is offered all the while, and ``s_apb_pready`` and ``s_apb_pslverr`` must be
known. ``s_apb_pready`` must also be low in reset. Reads of ``ID``, ``BUILD``, ``CTRL`` and ``STATUS`` start in the
first cycle after reset and must return the reset values of the specification without ``PSLVERR``. With ``rst`` never
asserted the same testbench reports 205 errors and fails. The block test is the case ``hd_outcomes`` on seed 1 with 30 %
input gaps and the output ready 70 % of cycles: 13 packets that cover every outcome, checked beat by beat and record by
record against the reference model. The block testbench and its port checker (``dv/tb_hd/erf_hd_bench.f``) bind to the
wrapper as they do to the RTL.

Results
-------

Every row comes from one run of ``make synth`` and then ``make pnr`` on a clean checkout of the current RTL, on a
machine with eight cores and no other job, which laid out and proved both blocks and ran both gate-level netlists in
58 minutes. Cells are the placed standard cells with the tap cells and the buffers of the repairs, without fill.
Slacks are in ps, after extraction of the routed design. Layout and proof times are wall-clock seconds on four
threads. Every unit routes with no DRC violation and no open net, meets setup and hold at both corners, has no slew or
capacitance violation and no timing exception left, and its routed netlist is proved equal to its RTL. Together the
units hold 506,599 cells, 123 RAM macros and 102,685 um\ :sup:`2` of cell and macro area.

.. list-table::
   :header-rows: 1

   * - unit
     - cells
     - RAM macros
     - area (um\ :sup:`2`)
     - WC setup
     - WC hold
     - BC setup
     - BC hold
     - DRC
     - open nets
     - layout (s)
     - equivalence (s)
   * - ``erf_regs``
     - 2,280
     - 0
     - 255
     - 665
     - 21.8
     - 749
     - 18.71
     - 0
     - 0
     - 51
     - equal (1)
   * - ``erf_intake``
     - 3,966
     - 0
     - 480
     - 305
     - 28.3
     - 585
     - 15.61
     - 0
     - 0
     - 50
     - equal (2)
   * - ``erf_cpl``
     - 4,339
     - 6
     - 875
     - 378
     - 41.2
     - 634
     - 21.26
     - 0
     - 0
     - 47
     - equal (1)
   * - ``erf_axi_wr``
     - 4,066
     - 0
     - 495
     - 639
     - 19.9
     - 738
     - 11.32
     - 0
     - 0
     - 51
     - equal (1)
   * - ``erf_obuf``
     - 4,350
     - 4
     - 1,962
     - 557
     - 33.2
     - 698
     - 15.99
     - 0
     - 0
     - 57
     - equal (2)
   * - ``erf_stats``
     - 8,708
     - 0
     - 1,110
     - 412
     - 30.9
     - 655
     - 6.16
     - 0
     - 0
     - 55
     - equal (3)
   * - ``erf_thr_cal``
     - 26,735
     - 6
     - 3,872
     - 472
     - 32.8
     - 1024
     - 2.79
     - 0
     - 0
     - 76
     - equal (5)
   * - ``erf_soft_asm``
     - 30,446
     - 12
     - 21,946
     - 613
     - 48.8
     - 730
     - 22.89
     - 0
     - 0
     - 123
     - equal (6)
   * - ``erf_llr_map``
     - 40,944
     - 2
     - 6,228
     - 702
     - 44.3
     - 1148
     - 8.80
     - 0
     - 0
     - 84
     - equal (14)
   * - ``erf_read_issue``
     - 39,412
     - 0
     - 5,198
     - 281
     - 48.9
     - 569
     - 11.85
     - 0
     - 0
     - 90
     - equal (12)
   * - ``erf_raid``
     - 62,039
     - 4
     - 9,604
     - 356
     - 33.5
     - 609
     - 4.60
     - 0
     - 0
     - 114
     - equal (14)
   * - ``erf_ldpc_dec``
     - 120,991
     - 67
     - 26,486
     - 193
     - 12.9
     - 532
     - 7.36
     - 0
     - 0
     - 189
     - equal (21)
   * - ``erf_flow_seq``
     - 158,323
     - 22
     - 24,174
     - 116
     - 30.9
     - 490
     - 8.66
     - 0
     - 0
     - 211
     - equal (36)

The tightest figures are the hold slacks at the fast corner (2.79 ps in ``erf_thr_cal``, 4.6 ps in ``erf_raid``,
6.16 ps in ``erf_stats``, 7.36 ps in ``erf_ldpc_dec`` and 8.66 ps in ``erf_flow_seq``) and the setup slack of the flow
sequencer at the slow corner (116 ps). The flow sequencer's worst setup endpoint at the slow corner is the
``commit_ok`` output, reached from the ``abort_tag`` input, a path between ports of the unit. The register and
statistics units took the OR of the error causes from ``erf_top`` in this run, and their figures moved by a few
cells and picoseconds. The other eleven units gave the same figures as their last runs before it.

The decoder and the flow sequencer closed only with the settings of their own described under Macro pin edges. In
attempt 3 of both units nearly all of the violations lay on M4 within 0.5 um of a macro pin edge. In the decoder they
sat at the pins of ``fakeregfile_128x64``, most of them inside the macro, 0.04 to 0.09 um from its edge. The one we
traced in the routed design was a via dropped from M5 onto a pin, whose M4 enclosure came too close to a supply
rectangle of the macro. Wider channels and a lower utilization alone moved the count but did not clear it. Attempts 1
and 2 ran on the earlier RTL, the others on the RTL of the rows above. Attempt 3 repeats the settings of that time on
the newer RTL. The last attempt of each unit is the run in the table above. Attempts 6 and 7 of the decoder separate the
new settings. The hook before global routing clears the violations on its own, and the channels free of rows are kept
because they also leave no rail without a via. The flow sequencer was not taken apart in this way.

.. list-table::
   :header-rows: 1

   * - unit
     - attempt
     - settings
     - result
   * - ``erf_ldpc_dec``
     - 1
     - halo 2 um, utilization 40 %
     - 4,699 violations after 7 rounds, unrouted nets, so the flow stopped in detailed routing
   * - ``erf_ldpc_dec``
     - 2
     - halo 5 um, utilization 30 %
     - 2,603 violations after 6 rounds, unrouted nets, stopped in detailed routing
   * - ``erf_ldpc_dec``
     - 3
     - as attempt 2
     - 3,335 violations after 6 rounds (3,274 within 0.5 um of a pin edge), and extraction refused the design, so
       there is no sign-off timing. Setup slack +182 ps after global routing. Layout 399 s on two threads. The routed
       netlist was proved equal to its RTL in 34 s, which says nothing about the violations.
   * - ``erf_ldpc_dec``
     - 4
     - halo 7 um by 2 um, rows and core grid 4 um off the long macro edges, M5 blocked over the pins, M4 capacity
       halved beside the pin edges, utilization 30 %
     - no violation, every net routed, but hold at the fast corner missed by 1.87 ps at 3 endpoints. Layout 365 s on
       two threads.
   * - ``erf_ldpc_dec``
     - 5
     - as attempt 4 with a hold margin of 10 ps (now in ``syn/config.mk``)
     - signed off, see the table above
   * - ``erf_ldpc_dec``
     - 6
     - the settings of attempt 2 with the hook before global routing and the hold margin of attempt 5
     - no violation, every net routed, signed off (fast-corner hold slack +3.15 ps, 125,909 cells), but the two rail
       pieces without vias of attempt 3 are still there. Layout 448 s on two threads, not proved.
   * - ``erf_ldpc_dec``
     - 7
     - attempt 5 without the hook before global routing
     - 2,687 violations after 7 rounds (2,658 within 0.5 um of a pin edge), the flow stopped. Layout 519 s on two
       threads.
   * - ``erf_flow_seq``
     - 1
     - halo 2 um, utilization 40 % (the defaults)
     - 919 violations after 8 rounds, then extraction refused the design (6 shorts)
   * - ``erf_flow_seq``
     - 2
     - halo 5 um, utilization 30 %
     - 1,328 violations after 7 rounds, extraction refused the design (71 shorts)
   * - ``erf_flow_seq``
     - 3
     - as attempt 1
     - 855 violations after 4 rounds (846 within 0.5 um of a pin edge), the flow stopped in detailed routing and wrote
       no routed netlist. Setup slack +143 ps after global routing. Layout 362 s on two threads.
   * - ``erf_flow_seq``
     - 4
     - as attempt 4 of the decoder, at utilization 40 %
     - signed off (fast-corner hold slack +4.86 ps). Layout 393 s on two threads.
   * - ``erf_flow_seq``
     - 5
     - as attempt 4 with a hold margin of 10 ps (now in ``syn/config.mk``)
     - signed off, see the table above

In attempt 3 of the decoder the power grid also left two short rail pieces in one channel without any via to the
straps, so a cell placed on them would have had no supply. With the rows out of the channels no such rail is left in
either unit.

At gate level the netlist of ``erf_top`` of the current RTL (368,022 cells at CIRC 64, from ``pnr-synth-top``)
passed both tests in the same run of ``make pnr``. The reset test
checked 2,010 samples of the control outputs with no unknown value and read both registers as expected. The top-level
test ran four jobs to completion with 2,255 checks and no error.

The netlist of ``erf_hd_top`` at ``CIRC`` 64 (391,183 cells, 192 ``fakeregfile_32x46`` tiles, from ``pnr-hd-synth-top``)
passed both of its tests in the same run, within ``make pnr-hd``. The reset test checked 201 samples of the control
outputs and read the four registers as expected. The block test matched 416 output beats in 13 packets with 3,610 checks
and no error.
