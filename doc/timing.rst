Timing
======

The full-size design (``CIRC`` 256, ``CONTEXTS`` 32, ``SOFT_BITS`` 3, ``STRIPE_MAX`` 31) is synthesized for ASAP7 at
the slow corner against the 450 MHz clock of ``syn/erf.sdc`` by ``make synth``. Every array over 4,096 bits becomes
fakeram or fakeregfile tiles, and the unit modules keep their hierarchy, so each row below is one unit instance of
``erf_top``. The constraints and the reports are described in the synthesis section of the build document.

Two figures come out of a run. The layout estimate adds wires, a clock tree and buffers on high-fanout nets, and it
decides whether the design meets the clock. Synthesis trades any time the estimate leaves over for area, so the
estimate always lands a few picoseconds above zero when it is met. The slack per unit is the second figure, taken
with ideal clocks and wires by fan-out before any buffering. It is pessimistic on nets of high fanout, and we use it
to find paths that would be hard to close in layout.

After a run of ``make synth``, ``make timing-doc`` rewrites the results and the list of timing exceptions below from
that run's reports and from the SDC, so every figure in them comes from one run. The paths we fixed are kept by hand.
The results below come from ``make synth-full``, the part of ``make synth`` that synthesizes ``erf_top``, run on the
RTL after the release, with its changes to the flow sequencer and the output buffer, with the event's kind decoded
in engine stage 2 of the flow sequencer, and with the response counts taken from the event selection, the soft
assembler's quiet buffers covering its input stage and ``QUARANTINE`` reset by ``rst_por`` only.

.. begin generated part
.. Written by syn/timing_doc.py (make timing-doc) from one synthesis run and syn/erf.sdc. Edit the script, not
.. this part.

Results
-------

Measured by one run of ``make synth`` (CIRC 256, CONTEXTS 32, SOFT_BITS 3, STRIPE_MAX 31). Each row is one unit instance
of ``erf_top``, and the slack is that of its worst endpoint with ideal clocks and wires by fan-out.

.. list-table::
   :header-rows: 1

   * - unit
     - module
     - cells
     - area (um\ :sup:`2`)
     - RAM macros
     - worst slack (ps)
     - worst endpoint
   * - ``u_axi``
     - ``erf_axi_wr``
     - 2,756
     - 405
     - 0
     - 157
     - ``u_axi/awaddr_reg[0]$_SDFFE_PP0P_/D``
   * - ``u_cal``
     - ``erf_thr_cal``
     - 19,711
     - 3,345
     - 6
     - 192
     - ``u_cal/u_llr.count_zeros_reg[16]$_DFF_P_/D``
   * - ``u_cpl``
     - ``erf_cpl``
     - 2,061
     - 676
     - 6
     - 212
     - ``u_cpl/latency_reg[30]$_SDFFE_PP0P_/D``
   * - ``u_dec``
     - ``erf_ldpc_dec``
     - 229,847
     - 78,011
     - 237
     - 161
     - ``u_dec/u_q_ram.g_macros.read_row_reg$_DFFE_PP_/D``
   * - ``u_flow``
     - ``erf_flow_seq``
     - 118,386
     - 20,637
     - 22
     - -27
     - ``u_flow/u_alloc.u_grants.head_reg[10]$_DFFE_PP_/D``
   * - ``u_intake``
     - ``erf_intake``
     - 2,950
     - 415
     - 0
     - 664
     - ``u_intake/s2_ctx_reg[1]$_DFFE_PP_/D``
   * - ``u_issue``
     - ``erf_read_issue``
     - 32,460
     - 4,670
     - 0
     - 113
     - ``u_issue/u_arb.mask_reg[13]$_SDFFE_PP1P_/D``
   * - ``u_llr``
     - ``erf_llr_map``
     - 72,266
     - 15,080
     - 2
     - 409
     - ``u_llr/t2_ones_reg[316]$_DFFE_PP_/D``
   * - ``u_obuf``
     - ``erf_obuf``
     - 6,326
     - 3,708
     - 8
     - 983
     - ``u_obuf/col_index_reg[2]$_SDFFE_PP0P_/D``
   * - ``u_raid``
     - ``erf_raid``
     - 57,305
     - 13,739
     - 16
     - 46
     - ``u_raid/rank_reg[26][4]$_SDFFE_PP0P_/D``
   * - ``u_regs``
     - ``erf_regs``
     - 1,386
     - 195
     - 0
     - 187
     - ``u_regs/prdata_reg[24]$_SDFFE_PP0P_/D``
   * - ``u_soft``
     - ``erf_soft_asm``
     - 20,953
     - 36,041
     - 12
     - 571
     - ``u_soft/g_buffer[3].u_ram.g_macros.g_row[0].g_col[0].u_tile.g_fakeram7_256x256.u_macro/addr_in[5]``
   * - ``u_stats``
     - ``erf_stats``
     - 7,145
     - 1,011
     - 0
     - 177
     - ``u_stats/iter_step_reg[30]$_SDFF_PP0_/D``
   * - (top)
     - ``erf_top``
     - 98
     - 8
     - 0
     - -
     -
   * - total
     -
     - 573,650
     - 177,940
     - 309
     - -27
     - ``u_flow/u_alloc.u_grants.head_reg[10]$_DFFE_PP_/D``

The RAM macros are 24 fakeram7_128x64, 14 fakeram7_256x256, 12 fakeram_32x46, 9 fakeram_64x20, 141 fakeregfile_128x64,
109 fakeregfile_32x46. The design holds 128,783 registers. The layout estimate meets the 2,222 ps clock by 7 ps, and its
latest path runs from ``u_flow/u_engine.u_act.p4_ctx[2]$_DFF_P_/QN`` to ``u_issue/u_arb.mask_reg[13]$_SDFFE_PP1P_/D``.
With ideal clocks and wires by fan-out, before any repair, the worst slack is -27 ps and the total negative slack -112
ps.

Timing exceptions
-----------------

These are all the exceptions in ``syn/erf.sdc``, each with the reason written beside it.

.. list-table::
   :header-rows: 1

   * - exception
     - reason
   * - ``set_false_path -from $reset_ports``
     - rst and rst_por are synchronous and reach the data pins of most registers over one net each, which stays unbuffered until placement buffers it. Before placement we time data pins only, so the paths from these two ports are cut, to keep synthesis from sizing logic against an unbuffered net. Layout takes the cut back before clock tree synthesis (syn/time_resets.tcl), once the reset trees exist, and times the resets like any other input from then on.

.. end generated part

Paths we fixed
--------------

The first run met the layout estimate, but several paths failed by far in the ideal timing. Each was fixed in the RTL
without touching the clock or the constraints, and the unit tests of the changed unit and the top-level tests were
run again after each change. Where the fix removed the failing endpoint, the slack after it is the worst slack of
the unit.

.. list-table::
   :header-rows: 1

   * - path
     - before (ps)
     - after (ps)
     - fix
   * - ``u_dec`` APP read address to 64 register-file tiles
     - -731
     - 242
     - The APP word is built in slices of 256 bits, eight tiles each, and every slice has its own copy of the read
       address register. The copies load the address of the next cycle (the prefetch head after this cycle's pop,
       or the final-pass column), so the read schedule and its stall count are unchanged.
   * - ``u_flow`` ``s_job_tdata`` into the 32-bit deadline add
     - -398
     - 252
     - The deadline field is registered from beat 1 and cleared at the end of each job, the cycle counter is copied
       one cycle ahead into the intake, and the sum is split into two halves with a carry select.
   * - ``u_cpl`` cycle counter into the 32-bit latency subtract
     - -233
     - 115
     - The completion queue keeps its own copy of the cycle counter, one cycle ahead, so the subtract starts from
       local registers.
   * - ``u_issue`` selected context into the offset step
     - -113
     - 116
     - The step is formed one cycle later, from the delta, series and index taken at select, and goes through the
       descriptor queue beside the center offsets. The offsets are added and saturated as the descriptor leaves the
       queue, so every beat reaches the port in the same cycle as before.
   * - ``u_issue`` channel counters to the selected read index
     - -63
     - 116
     - The index is read at select rather than at the grant. The grant has advanced the group's index by then, so
       the read's index is one below it.
   * - ``u_issue`` select stage into the free-tag search
     - -88
     - 89
     - The free mask is a register written a cycle ahead, without the tag going busy and the tag on offer, so the
       search for the next tag starts from flops. A released tag can now be granted three cycles after its release
       rather than two.
   * - ``u_issue`` selected context into the channel counts
     - -39
     - 89
     - This path came up once the free-tag search was fixed. The selected channel now only chooses between each
       count and its increment or decrement.
   * - ``u_stats`` decoder stall count into its 32-bit saturating add
     - -73
     - 155
     - The low halves of the two decoder counters are added to the next step one cycle early, so the count itself
       adds only the high halves. A flag holds a saturated counter at its limit until the next clear.
   * - ``u_stats`` page read count into its 32-bit saturating add
     - -122
     - 155
     - This path came up once the decoder counters were fixed. The other counters add less than 2\ :sup:`16` a
       cycle, so the high half takes the carry of the low half by choosing between itself and itself plus one, which
       are both ready before the carry.
   * - ``u_flow`` event queue pointers to the context lock
     - -210
     - 371
     - Every event queue keeps its head in a register beside its FIFO, so the head context and generation come from
       flops. The lock is set from a one-hot context that is decoded for each head ahead of the grant.
   * - ``u_flow`` engine stage 3 to the selected event's generation
     - -119
     - 607
     - The generation of a kill or completion event is taken over the arbiter's one-hot grant rather than through
       its index, and the queue heads now come from registers.
   * - ``u_flow`` soft assembler buffer register to the grant queue
     - -69
     - 97
     - The request order and the grant queue of the allocator have head registers too, so the grant decision starts
       from the flops of the order head and the new grant only has to reach a four-entry FIFO or its head.
   * - ``u_flow`` grant queue pointer to its count
     - -34
     - 271
     - The grant queue pointer now drives only the head register. The event selection reads the grant from that
       register, and its pop reaches the count through one short step.
   * - ``u_raid`` RAID command through the die lookup to the member row read
     - -47
     - 216
     - The command is registered together with the group it looked up and its owner check, so the member RAMs are
       addressed and enabled from flops. The row compare and the survivor count now share a stage, so every answer
       leaves as many cycles after its command as before. A release is still taken in the cycle it arrives.
   * - ``u_raid`` wait queue pointer through the staleness check to the accumulator grant
     - -19
     - 216
     - This path came up once the row read was fixed. A free accumulator loads the wait queue's head in every cycle,
       so the grant sets only the owned bits and no longer reaches about 150 register enables.
   * - ``u_raid`` wait queue read pointer through the head's staleness to the queue count
     - -348
     - 170
     - The wait queue became one entry per context, and the pop then waited for the FIFO read, the decode of the
       head context and the staleness pick. Each context now keeps its place in the queue in a register, and the
       head is a one-hot register decoded from those places, so the staleness of the head is an AND-OR of flops
       and the generation compare. The head's context number is encoded from the one-hot, and no FIFO repeats the order.
       Both figures are from full runs.
   * - ``u_flow`` engine stage 4 or soft-buffer state to the allocator's request order and grant queue
     - -33
     - 36
     - The request order and the grant queue are built like the event queues. Before the change, the worst endpoint
       of the allocator in a full run was the grant queue's storage, reached from the event selection through the
       grant pop and the bypass, and two earlier full runs had shown -137 and -212 on the request order's count.
       After it, the worst is the grant queue's head register, reached through the same pop, and the request
       order's count is not among the twelve worst endpoints of the allocator, which reach down to 98. Both
       figures are from full runs.
   * - ``u_flow`` request order head through the pop and the push to the order's count
     - -105
     - 663
     - The head context went through a decode and two 32-way selects to the pending and two-buffer bits, then
       through the pop and the push to the count. A one-hot copy of the head context now sits in a register beside
       the head and is loaded from the queue's next head, so both bits are an AND-OR of flops. The push is worked
       out for both values of the pop, which picks between them last. After the change, the worst path into the
       count starts at the decoder's state, and the worst endpoint of the allocator is the grant queue's head
       register at 100.
       Both figures are from full runs of ``make synth``.
   * - ``u_flow`` job deadline field to a context deadline in ``erf_flow_watch``
     - -125
     - 1,303
     - The intake registers the whole sum, and the context's deadline register loads it one cycle after acceptance.
       For that one cycle the context compares the registered sum with the counter in place of its own register,
       so the timeout cycle is unchanged. The earlier split of the sum into halves is gone, because synthesis had
       merged the halves back into one ripple chain.
   * - ``u_issue`` intake packet context through the stop on an abnormal response to the arbiter mask
     - -162
     - -47
     - The stop no longer enters the requests. The group is still dropped at the end of the release cycle, and a
       grant that the context wins in that cycle is dropped one cycle later at select, where the stop comes from a
       register. Such a grant takes no tag, credit or descriptor slot and is never counted, so no read leaves after
       the stop, as before. The outstanding counts and the slot count now take the grant as the last choice between a
       count and its increment, because the chosen channel's credit through the arbiter into these adders showed up
       once the stop was off the path.
   * - ``u_flow`` event type of engine stage 3 through the decision stage into the next generation of stage 4
     - -231
     - -73
     - Stage 2 decodes the event for the decision stage and registers it beside the event as flags: the event type
       one-hot, the piece that owns the event, the record write, the phase tests of the pieces, and the budget checks
       of a grant, a packet rerun and the next stripe member. The stepped generation is added in stage 2 as well, so
       ``act_gen_inc`` only chooses between two registered values. The flags are functions of the event, record and
       read count that stage 3 receives, so every decision and its cycle are unchanged. Both figures are from full
       runs, and the after figure is the worst endpoint of ``u_flow``, now in the event selection.
   * - ``u_flow`` context generations through the source arbiter and a queue's pop into the registered unlock match
       of a queue head (``fresh_reg``)
     - -200
     - -73
     - This path came up in a full run once the budget checks had moved to stage 2. The next head and the present
       head are now compared with the unlocked context separately, and the pop only chooses between the two results.
       The after figure is the worst endpoint of ``u_flow``, and this endpoint is not among its three worst.
   * - ``u_flow`` ``s_job_tvalid`` to the free context pick in ``erf_flow_intake``
     - not measured
     - not measured
     - This path had not failed yet and was taken off the handshake while the deadline was fixed. The lowest free
       context is found both with and without this cycle's acceptance, and the accepted beat only chooses between the
       two, so the job handshake no longer runs through the priority encoder.

The counter copies equal ``cycle_count`` in every cycle after reset, because both are reset together and the
counter advances once a clock. A job cut short by ``TLAST`` on beat 1 now gets no deadline, as one cut short on beat 0
already did. It completes as a bad job straight away, so the deadline never came into play.

An event that finds its queue empty and the head register free is written to the head register directly, so it
reaches the selection in the same cycle as before. Every queue holds as many entries as its head register and FIFO
did together, so ``dd_ready`` and the allocator's grant limit fall at the same count as before. The after figures of
the four flow paths come from the synthesis of ``erf_flow_seq`` alone at ``CONTEXTS`` = 32 (``make
synth-unit``), where its inputs arrive at 30 percent of the clock, because the full run reports only the three worst
endpoints of each unit.

The RAID figures come from the synthesis of ``erf_raid`` alone at full size (``make synth-unit UNIT=erf_raid
PARAMS="CIRC=256 CONTEXTS=32 STRIPE_MAX=31"``), where its inputs arrive at 30 percent of the clock. The grant path
showed -19 ps in one run and 11 ps in another, between which the RTL differed only in how a release is taken. In the
full run made after these changes (``make synth``), the worst endpoint of ``u_raid`` had 345 ps to spare. The
completion records of every RAID test, latencies included, came out the same before and after both changes.

The issuer figures of the stop come from runs of ``make synth`` on the RTL before the change, which gave the -162 ps
of the results above again, and on the final RTL. A run in between, with the stop fixed but the counts not yet
changed, showed -84 ps at the slot count, from the channel counts through the arbiter. On the synthesized
netlists the stop's longest path went from 34 cells, from the intake's packet context through the arbiter to its mask,
to 22 cells, ending at a context's outstanding count, and no path from the stop reaches the arbiter any more. The
worst endpoint of ``u_issue`` after the change is still the arbiter mask, now reached from the flow's engine stage 4
through ``rg_valid``, and is listed below.

The copied registers carry a ``keep`` attribute. Without it synthesis merges the equal copies back into one register,
and the decoder's address path fails again.

Paths that still miss
---------------------

These fail only in the ideal timing, and the layout estimate of the same run meets the clock by 7 ps. The slack is
that of the run in the results above. The best slack is the best seen over the runs made while fixing these paths.
Figures of one path move by up to about 150 ps between runs whose RTL differs only in other units, so a single run
decides little. A full run reports only the three worst endpoints of each unit. In the run above they are two bits of
the allocator's grant queue head and a context lock of the selection, all reached from the head register of the
decode-result queue through the source arbiter and the pop. They add up to -78 ps of the total negative slack of
-112 ps, so the endpoints that the reports do not name fail by 34 ps in all.

.. list-table::
   :header-rows: 1

   * - path
     - slack (ps)
     - best slack (ps)
     - file
   * - read pointer of the flow intake's job FIFO through the source arbiter and a queue's next head into that
       queue's registered generation check (``u_flow``)
     - not among the three worst of ``u_flow``
     - -8
     - ``rtl/flow/erf_flow_select.v``
   * - the same start as the row above into a queue's behind pointer and count (``u_flow``, ``g_queue[5]``)
     - not among the three worst of ``u_flow``
     - -36 (release run)
     - ``rtl/flow/erf_flow_queue.v``
   * - head register of the decode-result queue through the source arbiter and the pop into the allocator's grant
       queue head and a context lock (``u_flow``)
     - -27, -27, -23
     - -27 (this run, not worked on)
     - ``rtl/flow/erf_flow_select.v``, ``rtl/flow/erf_flow_alloc.v``

The generation path of the run after the release had 22 cells from ``p3_type`` in ``erf_flow_engine_fetch`` to
``p4_gen_next`` in ``erf_flow_engine_act``. Five of its nets drove 129, 125, 56, 60 and 71 loads and took about 1.3 ns
of the path's 2.39 ns. The first two followed the event type directly, and the other three were the piece selects of
the decision stage. The path ended in the choice of ``act_gen_inc`` and the generation's increment. The full runs made
while moving the decode to stage 2 gave these worst endpoints, each on the RTL of the step before the next:

.. list-table::
   :header-rows: 1

   * - RTL
     - worst slack (ps)
     - total negative slack (ps)
     - worst endpoint, and where its path starts
   * - after the release
     - -231
     - -1,225
     - ``p4_gen_next[7]``, from the event type of stage 3
   * - type flags, piece selects, record write and stepped generation from stage 2
     - -116
     - -998
     - phase of the stage-4 record, from the record's budget through the grant's budget check
   * - the grant's budget check in stage 2
     - -85
     - -4,906
     - ``p4_decode_reads[1]``, from the record's budget through the next stripe member's budget check
   * - the phase tests, the rerun's and the stripe member's budget checks in stage 2
     - -200
     - -2,991
     - a queue head's ``fresh_reg`` in the selection, from a context generation
   * - the unlock match chosen by the pop
     - -73
     - -91
     - a queue's behind pointer, from the job FIFO's read pointer

A further run kept the context of the head job in a head register of the intake's queue, so that the job's lock check
starts from flops. It gave -160 ps and a total of -10,931 ps at the head register of another queue, reached from a
context generation through the grant's check in the same cycle, the source arbiter and the pop, and its layout estimate
was met by 2 ps. We dropped that change, and the RTL of the results above does not have it.

The run of the results above followed the unlock match by two more changes. The counting of responses in the event
selection adds a register load on the read-done queue's drop, and the soft assembler's input stage in ``buf_quiet``
adds one gate before the allocator's grant. The worst endpoint moved within the spread between runs named above, and
no path was worked on for it.

The decision stage after the change was proved equal to the one before it for every input, with the miter of
``dv/formal/erf_flow_decide_equiv.sby`` (``dv/formal/erf_flow_decide_equiv.sh``, reference the commit before the
change). A wrapper forms the event's kind from the event type as stage 2 does. The same miter failed, as it should, on a
copy in which the decode-count flag ignored the stale-result bit. The completion logs of thirteen top-level tests that
load the sequencer most (24 runs, among them ``top_many_jobs``, ``top_raid_full_load`` and ``top_packet_errors``) were
identical before and after the change, times, records and latencies included.

Before the change, the sequencer synthesized alone at full size (``make synth-unit UNIT=erf_flow_seq
PARAMS="CIRC=256 CONTEXTS=32 SOFT_BITS=3 STRIPE_MAX=31"``), which keeps its own units apart where the full run flattens
them inside ``u_flow``, met on the generation path by 61 ps, and its only failing endpoint was the registered
generation check of a queue head (the first row) at -31 ps, with a layout estimate met by 3 ps. On the RTL with the
kind decoded in stage 2 the same run met with 74 ps to spare and no negative slack, and its layout estimate is met by 12 ps.
Its worst endpoint is the one-hot head of the allocator's request order, reached from the ``dec_buf_active`` input.
The engine's worst endpoint there is a phase bit of the stage-4 record at 112 ps, and the selection's is a queue count
at 109 ps, reached from the job FIFO's read pointer.

The high-fanout nets count unbuffered in this timing. At ``CIRC`` 64 the synthesis of the sequencer alone
(``make pnr-erf_flow_seq``, inputs at 30 percent of the clock) had 1.8 ps to spare at its worst endpoint, a bit of
the stage-4 record, and the routed sequencer met setup at the slow corner by 146 ps. In the run of ``make pnr`` on
the current RTL the same synthesis has 89 ps to spare, at the head of the allocator's grant queue, and the routed
sequencer meets setup at the slow corner by 116 ps, at the ``commit_ok`` output (the layout document, section
Results). The synthesis of the whole ``erf_top`` at ``CIRC`` 64 in that run (``pnr-synth-top``) met the layout
estimate by 2 ps and had a worst slack of -6.5 ps at a queue's behind pointer in the event selection.

The event selection path used to run from a queue head through the generation and lock checks and the source arbiter
into the pop of another queue. The queues write every accepted event to their ring at once and keep only the checked
fields in the head register, so the pop reaches only the head register, the read pointers and the occupancy registers.
The generation check of each queue head is made a cycle ahead and registered, as the section "Events and the engine" of
the flow sequencer document describes, so no event waits longer. In a full run (``make synth``) of the RTL before that
change the path from one queue head to another had 31 cells and -51 ps, which a second run repeated. After it the worst
such path had 21 cells and 232 ps (a path report on the same netlist, restricted to the queue heads), and the worst
endpoint of the design was the lock set at selection, at -8 ps with 27 cells. In the release run the worst endpoint was
the registered generation check itself, at -83 ps with 29 cells from the job FIFO's read pointer: the job's lock check
and the source arbiter decide the pop, the pop picks the queue's next head, and the next head's generation is compared.
Taking the next head from the ring's following entry without waiting for the pop, and registering the lock check of the
job and grant heads in the same way, would be the next steps. A head register for the job's context alone was tried
once and dropped, as described above, and the rest were not tried.

The issuer path through ``rg_valid`` to the arbiter mask showed -47 ps in the run after the stop was fixed and met by
34 ps in the release run, where the worst endpoint of ``u_issue`` was a channel count. In the run after the release it
was again the worst endpoint of ``u_issue``, reached from ``p4_valid`` of the flow's engine stage 4, and met by 61 ps.
In the run above the worst endpoint of ``u_issue`` is the arbiter mask again, reached from a channel count, and meets
by 85 ps. The allocator path is among the paths we fixed above.

Hard decoder
------------

``make synth-hd`` synthesizes the hard decoder ``erf_hd_top`` at ``CIRC`` 256 in a run of its own, with the
libraries, macros and constraints of the runs above. ``make synth`` starts it after the run of ``erf_top``. The
constraints of ``syn/erf.sdc`` name only ``clk`` and the reset ports, so they apply to the decoder's ports as they are
(``s_apb_*``, ``s_cw_*``, ``m_cw_*`` and ``irq`` take the input and output delays, and ``rst`` is cut). At this size
each frame buffer bank holds 36 words of 256 bits, which is over the 4,096-bit limit, so the 32 banks become
fakeregfile tiles. Every other array stays in flops. The deeper banks of the CIRC 64 macro build (see *Hard decoder
units*, section Frame buffers) do not apply at this size.

The run of ``make synth-hd`` within ``make synth`` on the current RTL gave the figures below. Each row is one unit
instance of ``erf_hd_top``, and the slack is that of its worst endpoint with ideal clocks and wires by fan-out.

.. list-table::
   :header-rows: 1

   * - unit
     - module
     - cells
     - area (um\ :sup:`2`)
     - RAM macros
     - worst slack (ps)
     - worst endpoint
   * - ``u_coltab``
     - ``erf_hd_coltab``
     - 32,977
     - 4,734
     - 0
     - 725
     - ``u_coltab/rd_entry_reg[7]``
   * - ``u_core``
     - ``erf_hd_core``
     - 285,162
     - 38,931
     - 0
     - 635
     - ``u_core/u_select.partial_reg[303]``
   * - ``u_frames``
     - ``erf_hd_frames``
     - 70,236
     - 39,941
     - 128
     - 544
     - write address of a frame buffer tile
   * - ``u_in``
     - ``erf_hd_in``
     - 52,916
     - 6,885
     - 0
     - 599
     - ``u_in/ahead_reg[2]``
   * - ``u_out``
     - ``erf_hd_out``
     - 18,320
     - 2,688
     - 0
     - 562
     - ``u_out/record_reg[32]``
   * - ``u_regs``
     - ``erf_hd_regs``
     - 2,753
     - 365
     - 0
     - 270
     - ``u_regs/count_reg[229]``
   * - (top)
     - ``erf_hd_top``
     - 139
     - 49
     - 0
     - -
     -
   * - total
     -
     - 462,503
     - 93,593
     - 128
     - 270
     - ``u_regs/count_reg[229]``

The RAM macros are 128 fakeregfile_64x64 tiles, four for each bank. The design holds 61,173 registers. The layout
estimate meets the 2,222 ps clock by 218 ps, and its latest path runs from ``u_in/valid_b_reg`` through the frame
buffers' write steering to the write data of a frame buffer tile. With ideal clocks and wires by fan-out the total
negative slack is 0.

No path failed, so no RTL was changed. The worst endpoint is a 32-bit statistics counter of the register unit, whose
saturating add ends in a carry that selects all 32 bits, and that net counts unbuffered in the ideal timing.
``syn/erf.sdc`` holds the decoder's only timing exception, the reset cut described above.

Layout at CIRC 64
~~~~~~~~~~~~~~~~~

``make pnr-hd`` lays the hard decoder out at ``CIRC`` 64 unit by unit, with the flow, settings and sign-off check of
Suhl-ERF's units (Layout, sections Steps and Sign-off check), and ``make pnr`` runs it after them. The eleven units of
``PNR_HD_UNITS`` in ``syn/config.mk`` synthesize to 391,457 cells together, far past the 40,000 cells up to which a
block is laid out whole. The core alone comes to 250,292 cells, so its six modules are units of their own, and
``erf_hd_top`` and ``erf_hd_core``, which hold only wiring, are not laid out. Every unit takes the parameters that its
parent gives it, ``CIRC`` 64 for all but the syndrome count, which takes ``BITS`` 1024 and ``RADIX`` 16. In the macro
build the frame buffer banks are deepened to one row of register-file tiles, as the units document describes, so the
frame buffers synthesize to 52,267 cells and 192 ``fakeregfile_32x46`` tiles.

Each unit's ports are timed with 30 percent of the clock on the far side, as in Suhl-ERF. Most of them meet another
unit inside the block, so this is the same budget the units are written to. ``make pnr-erf_hd_in`` (or any other unit
module) runs one unit with its four steps.

The units that differ from the defaults of ``syn/config.mk`` are these.

.. list-table::
   :header-rows: 1

   * - unit
     - settings
     - why
   * - ``erf_hd_core_synd``, ``erf_hd_core_flip``, ``erf_hd_core_select``
     - ``PLACE_PINS_ARGS`` = ``-min_distance 1 -min_distance_in_tracks``
     - The modules pass whole syndrome and slot words between them and have 3,077 to 8,197 ports. With a pin on every
       second track, the syndrome register's 3,077 pins did not fit the 185 um perimeter of its die.
   * - ``erf_hd_core_synd``, ``erf_hd_core_flip``
     - ``CORE_UTILIZATION`` 30 and 20
     - The die is sized for the ports rather than the cells.
   * - ``erf_hd_core_flip``, ``erf_hd_core_merge``, ``erf_hd_core_select``
     - ``HOLD_SLACK_MARGIN`` 10
     - Words pass down chains of registers with no logic between them.
   * - ``erf_hd_frames``
     - the settings of the decoder and the flow sequencer under Macro pin edges in the layout document, and
       ``CORE_UTILIZATION`` 20
     - The unit is packed with ``fakeregfile_32x46`` tiles, which carry their pins on one long edge, and at 40 % the
       tiles and their halos would not fit in the core.
   * - ``erf_hd_core_flip``
     - ``POST_CTS_TCL`` = ``syn/hold_buffers.tcl``
     - With the margin alone the repair after clock tree synthesis stopped at its default share of buffers with
       thousands of chain bits inside the margin, and two of them missed hold once routed.
   * - ``erf_hd_frames``
     - ``POST_CTS_TCL`` = ``syn/hold_buffers.tcl``, the completion unit's hold repair with room for buffers up to
       40 % of the cells
     - The 1,024 syndrome bits and the records go from the ports straight into registers and tiles, and the clock
       tree reaches them far later than the port delays assume (see below).
   * - ``erf_hd_frames``
     - ``CTS_ARGS`` with ``-max_skew 60``, and ``POST_GLOBAL_ROUTE_TCL`` = ``syn/slew_after_hold.tcl``
     - Without a limit the clock tree spent 246 ps of skew, which the hold repairs paid for in buffers. The hold
       repair on global routes ended some write data chains in a small buffer that drives eight tiles, over the slew
       limit, so the slew repair runs once more after it, followed by a hold repair.

Results
^^^^^^^

Measured by ``make pnr-hd`` within one run of ``make synth`` and then ``make pnr`` on a clean checkout of the current
RTL (Layout, section Results). Synthesized cells are those of the unit's own synthesis. Cells are the placed standard
cells with the tap cells and the buffers of the repairs, without fill. Slacks are in ps after extraction of the
routed design. Layout and proof times are wall-clock seconds on four threads. Every unit routes with no DRC violation
and no open net, meets setup and hold at both corners, has no slew or capacitance violation and no timing exception
left, and is proved equal to its RTL. Together the units hold 630,280 cells, 192 RAM macros and 90,187
um\ :sup:`2` of cell and macro area.

.. list-table::
   :header-rows: 1

   * - unit
     - synthesized cells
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
   * - ``erf_hd_regs``
     - 2,747
     - 3,456
     - 0
     - 408
     - 561
     - 24.90
     - 705
     - 18.92
     - 0
     - 0
     - 44
     - equal (1)
   * - ``erf_hd_core_ctrl``
     - 596
     - 881
     - 0
     - 105
     - 661
     - 6.55
     - 757
     - 0.61
     - 0
     - 0
     - 41
     - equal (1)
   * - ``erf_hd_core_synd``
     - 4,663
     - 10,386
     - 0
     - 1,163
     - 1108
     - 34.85
     - 1345
     - 20.15
     - 0
     - 0
     - 48
     - equal (2)
   * - ``erf_hd_core_count``
     - 2,940
     - 4,333
     - 0
     - 526
     - 946
     - 62.53
     - 1245
     - 21.04
     - 0
     - 0
     - 45
     - equal (3)
   * - ``erf_hd_out``
     - 18,643
     - 24,162
     - 0
     - 3,084
     - 457
     - 25.41
     - 643
     - 3.53
     - 0
     - 0
     - 68
     - equal (12)
   * - ``erf_hd_coltab``
     - 28,040
     - 32,757
     - 0
     - 4,436
     - 690
     - 48.71
     - 1124
     - 24.55
     - 0
     - 0
     - 95
     - equal (15)
   * - ``erf_hd_in``
     - 39,468
     - 47,677
     - 0
     - 5,547
     - 458
     - 38.15
     - 658
     - 4.61
     - 0
     - 0
     - 87
     - equal (11)
   * - ``erf_hd_core_flip``
     - 14,659
     - 36,196
     - 0
     - 4,163
     - 1010
     - 46.88
     - 1270
     - 8.87
     - 0
     - 0
     - 69
     - equal (9)
   * - ``erf_hd_core_merge``
     - 153,063
     - 204,896
     - 0
     - 22,591
     - 546
     - 44.62
     - 1155
     - 7.15
     - 0
     - 0
     - 318
     - equal (29)
   * - ``erf_hd_core_select``
     - 74,371
     - 102,476
     - 0
     - 12,769
     - 616
     - 39.70
     - 1093
     - 8.14
     - 0
     - 0
     - 265
     - equal (15)
   * - ``erf_hd_frames``
     - 52,267
     - 163,060
     - 192
     - 35,395
     - 225
     - 64.35
     - 582
     - 15.86
     - 0
     - 0
     - 492
     - equal (19)

The tightest figures are the fast-corner hold slacks of the core control (0.61 ps), the output unit (3.53 ps) and the
input unit (4.61 ps). The merge module, at 204,896 cells, is the largest unit laid out in the repository.

Three units needed more than one attempt. Every other unit signed off at its first attempt with the settings above.
Attempts 3 to 5 of the frame buffers ran on the current RTL with their settings given to the flow from the command
line, and with the sign-off check that counts slew.

.. list-table::
   :header-rows: 1

   * - unit
     - attempt
     - settings
     - result
   * - ``erf_hd_core_synd``
     - 1
     - the defaults
     - Pin placement refused the design, because 3,077 pins need more than the 1,868 positions on a 185 um
       perimeter.
   * - ``erf_hd_core_synd``
     - 2
     - a pin on every track, utilization 30 %
     - signed off, see the table above
   * - ``erf_hd_core_flip``
     - 1
     - a pin on every track, utilization 20 %
     - Hold at the fast corner missed by 1.94 ps at 55 endpoints, all in the chain from ``back_dec_reg`` through
       ``merge_dec_reg`` to ``commit_dec_reg``. Everything else met, and the routed netlist was proved equal in 15 s.
       Layout 117 s.
   * - ``erf_hd_core_flip``
     - 2
     - as attempt 1 with a hold margin of 10 ps
     - Hold at the fast corner missed by 0.35 ps at two endpoints (``merge_dec_reg[359]`` and ``[518]``). The repair
       after clock tree synthesis found 4,090 endpoints inside the margin and stopped at its limit of 4,987 buffers,
       so many chain bits kept less than the margin, and two fell below zero once routed. Layout 99 s. A run of
       ``make pnr-hd`` repeated this result.
   * - ``erf_hd_core_flip``
     - 3
     - as attempt 2 with ``syn/hold_buffers.tcl`` after clock tree synthesis
     - signed off, see the table above
   * - ``erf_hd_frames``
     - 1
     - the macro pin edge settings, utilization 20 %
     - No DRC violation, every net routed and the netlist proved equal in 36 s, but hold missed by 244.71 ps at the
       slow corner (938 endpoints) and 170.50 ps at the fast one (2,619), setup by 2.50 ps at one tile's write data,
       and 21 pins exceeded the slew limit. The repair after clock tree synthesis stopped at its limit of 20,740
       buffers. Layout 478 s.
   * - ``erf_hd_frames``
     - 2
     - as attempt 1 with ``syn/hold_buffers.tcl`` after clock tree synthesis
     - Signed off by the check of that time, with setup 90 ps and hold 7.79 ps at the slow corner and hold 15.35 ps
       at the fast one, 174,599 cells. Three hold buffers drove a slew of up to 483 ps against the limit of 320 ps,
       which the check now counts. Layout 491 s.
   * - ``erf_hd_frames``
     - 3
     - as attempt 2 with ``syn/slew_after_hold.tcl`` after global routing
     - signed off with no slew violation, setup 85 ps, hold 8.50 ps at the slow corner and 15.09 ps at the fast one,
       177,481 cells. Layout 649 s on three threads.
   * - ``erf_hd_frames``
     - 4
     - as attempt 2 with the clock skew held to 60 ps
     - The tree's skew fell from 246 ps to 25 ps, setup rose to 232 ps and the unit came to 160,600 cells, but six pins
       exceeded the slew limit. Layout 752 s on three threads.
   * - ``erf_hd_frames``
     - 5
     - attempts 3 and 4 together (now in ``syn/config.mk``)
     - signed off, see the table above

In the frame buffers the clock tree reaches the registers and tiles 439 to 464 ps after the clock port, as the tree
builder reports it, over a die of 375 um by 375 um. The ports carry a minimum input delay of 67 ps, so each bit that
goes from a port into a register or a tile needs that difference in buffers. The routed unit holds 163,060 cells
where its synthesis gave 52,267, and 68,834 of them are hold buffers. Inside ``erf_hd_top`` these ports are driven by registers of the input unit and the core
on the same clock tree, so the buffers come from laying the unit out alone with the block's port budget.
