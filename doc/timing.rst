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

.. begin generated part

Results
-------

Measured by ``make synth`` with the RTL of all units as it stood when the long paths below were fixed. The flow
sequencer and calibration were still changing at that point, so their rows will move. The rows of the read issuer and
the statistics unit come from a later run, made after their own paths were fixed, and the row of the flow sequencer
from a run made after its event selection was fixed. The totals include neither.

.. list-table::
   :header-rows: 1

   * - unit
     - module
     - cells
     - area (um\ :sup:`2`)
     - RAM macros
     - worst slack (ps)
     - worst path
   * - ``u_axi``
     - ``erf_axi_wr``
     - 2,757
     - 406
     - 0
     - 417
     - abort tag register to the write address
   * - ``u_cal``
     - ``erf_thr_cal``
     - 19,659
     - 3,341
     - 6
     - 304
     - sweep word to the fit histogram
   * - ``u_cpl``
     - ``erf_cpl``
     - 2,066
     - 676
     - 6
     - 115
     - head record to the latency subtract
   * - ``u_dec``
     - ``erf_ldpc_dec``
     - 205,156
     - 71,120
     - 225
     - 116
     - code-table request to the pass-2 table read
   * - ``u_flow``
     - ``erf_flow_seq``
     - 112,843
     - 20,001
     - 22
     - -125
     - job deadline field to a context deadline in ``erf_flow_watch``
   * - ``u_intake``
     - ``erf_intake``
     - 2,581
     - 389
     - 0
     - 800
     - packet context to the class register
   * - ``u_issue``
     - ``erf_read_issue``
     - 26,479
     - 3,812
     - 0
     - 116
     - channel counters to the outstanding count of a context
   * - ``u_llr``
     - ``erf_llr_map``
     - 72,629
     - 15,115
     - 2
     - 291
     - bin buffer to the cell tally
   * - ``u_obuf``
     - ``erf_obuf``
     - 6,114
     - 3,684
     - 8
     - 1,027
     - decoder state to the column index
   * - ``u_regs``
     - ``erf_regs``
     - 1,354
     - 188
     - 0
     - 511
     - APB address to a capability register
   * - ``u_soft``
     - ``erf_soft_asm``
     - 21,013
     - 36,089
     - 12
     - 737
     - context register to a soft buffer address
   * - ``u_stats``
     - ``erf_stats``
     - 7,427
     - 1,018
     - 0
     - 155
     - decoder iteration count to its step subtract
   * - total
     -
     - 462,446
     - 153,133
     - 279
     - -162
     -

The 279 macros are 129 ``fakeregfile_128x64``, 107 ``fakeregfile_32x46``, 14 ``fakeram7_256x256``, 12
``fakeram_32x46``, 9 ``fakeram_64x20`` and 8 ``fakeram7_128x64``. The design holds 104,709 registers. The layout
estimate meets the 2,222 ps clock with 9 ps to spare, and the latest path it sees runs from the step engine's
command register into the read issuer's context selection.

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
       and the generation compare. The FIFO still holds the order. Both figures are from full runs.
   * - ``u_flow`` job deadline field to a context deadline in ``erf_flow_watch``
     -
     -
     - The intake registers the whole sum, and the context's deadline register loads it one cycle after acceptance.
       For that one cycle the context compares the registered sum with the counter in place of its own register,
       so the timeout cycle is unchanged. The earlier split of the sum into halves is gone, because synthesis had
       merged the halves back into one ripple chain.
   * - ``u_flow`` ``s_job_tvalid`` to the free context pick in ``erf_flow_intake``
     -
     -
     - The lowest free context is found both with and without this cycle's acceptance, and the accepted beat only
       chooses between the two, so the job handshake no longer runs through the priority encoder.

The counter copies equal ``cycle_count`` in every cycle after reset, because both are reset together and the
counter advances once a clock. A job cut short by ``TLAST`` on beat 1 now gets no deadline, as one cut short on beat 0
already did. It completes as a bad job straight away, so the deadline never came into play.

An event that finds its queue empty and the head register free is written to the head register directly, so it
reaches the selection in the same cycle as before. The FIFO of the decode queue and that of the grant queue hold one
entry less than the queue, so ``dd_ready`` and the allocator's grant limit fall at the same count as before. The
after figures of the four flow paths come from the synthesis of ``erf_flow_seq`` alone at ``CONTEXTS`` = 32 (``make
synth-unit``), where its inputs arrive at 30 percent of the clock, because the full run reports only the three worst
endpoints of each unit.

The RAID figures come from the synthesis of ``erf_raid`` alone at full size (``make synth-unit UNIT=erf_raid
PARAMS="CIRC=256 CONTEXTS=32 STRIPE_MAX=31"``), where its inputs arrive at 30 percent of the clock. The grant path
showed -19 ps in one run and 11 ps in another, between which the RTL differed only in how a release is taken. In the
full run made after these changes (``make synth``), the worst endpoint of ``u_raid`` had 345 ps to spare. The
completion records of every RAID test, latencies included, came out the same before and after both changes.

The copied registers carry a ``keep`` attribute. Without it synthesis merges the equal copies back into one register,
and the decoder's address path fails again.

Paths that still miss
---------------------

These fail only in the ideal timing. They lie in units whose RTL was being changed while we measured, so we left
them to their owners. The best slack is the best seen over the runs made for these fixes.

.. list-table::
   :header-rows: 1

   * - path
     - slack (ps)
     - best slack (ps)
     - file
   * - free tag register of the read issuer (``u_issue``)
     - -88
     - -88
     - ``rtl/io/erf_read_issue.v``
   * - event queue head through the source arbiter to a queue FIFO write (``u_flow``)
     - -62
     - -62
     - ``rtl/flow/erf_flow_select.v``
   * - engine stage 4 or soft-buffer state to the count of the allocator's request order (``u_flow``)
     - -137
     - 51
     - ``rtl/flow/erf_flow_alloc.v``

The free tag path first showed up in the full run made before the deadline fix, whose layout estimate was met with 16
ps to spare.

The two flow rows come from the last full run, made after the deadline and free context fixes, whose layout estimate
was met with 0 ps to spare. Before those fixes the two paths were hidden behind the three deadline endpoints, which are
all that a full run reports per unit, and the event selection path stood at -92 ps. That path runs from a queue head
through the generation and lock checks and the source arbiter into the bypass that decides whether an arriving event
is written to its FIFO. Closing it means taking the pop off the FIFO write without adding a cycle to any event.
