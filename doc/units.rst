Unit interfaces
===============

The units meet only in ``erf_top``. This page lists the signals between them, so each unit can be built and tested on its
own. Widths use the names of ``rtl/common/erf_defs.vh``. ``CTX_W`` is ``$clog2(CONTEXTS)`` (at least 1), ``Z`` is ``CIRC``,
``SB`` is ``SOFT_BITS``, and ``G`` is ``ERF_GEN_W``. Vectors indexed by context or buffer are flat, entry ``i`` in bits ``[i*W
+: W]``.

Every valid/ready pair follows the AXI rules (valid never waits for ready, data stable while valid and not ready). An
*event* is a one-cycle pulse with no ready.

Generations
-----------

The flow sequencer keeps a generation per context in flops and exports them as ``ctx_gen[CONTEXTS*G]``. Every command and
event that belongs to a context carries the generation it was issued under. A unit that holds such a command compares the
generation with ``ctx_gen`` and drops the command when they differ. The flow sequencer drops any event whose generation is
old. Generations increment whenever a context leaves a step early, ends a job or abandons a decode.

A unit reads one context's generation out of ``ctx_gen`` through the common selector ``erf_ctx_sel``, an AND-OR over
one-hot compares of the context number. No part-select is indexed by the context, so the selection stays inside the
vector when ``CONTEXTS`` is not a power of two. The intake uses one for the packet's context, the decoder control one for
a new command and one for the running decode, the RAID unit one for the head of its wait queue and one for each
accumulator owner, and the statistics unit one for the decode command it counts.

Configuration bus
-----------------

``erf_regs`` decodes APB addresses. Every unit that owns a table window gets its own ``cfg_valid`` and shares the rest.

.. code-block:: text

   cfg_valid              regs -> unit   1       one-cycle request
   cfg_write              regs -> unit   1
   cfg_addr               regs -> unit   14      word address, PADDR[15:2]
   cfg_wdata              regs -> unit   32
   cfg_ready              unit -> regs   1       one-cycle answer, at least one cycle after cfg_valid
   cfg_rdata              unit -> regs   32      valid with cfg_ready
   cfg_error              unit -> regs   1       valid with cfg_ready, gives PSLVERR

A unit answers every request exactly once, also for addresses in its window that hold nothing (with ``cfg_error``). An
answer to a write, or one with ``cfg_error``, carries zero ``cfg_rdata``.

Windows: ``erf_flow_seq`` owns programs, offset sets and retry state; ``erf_llr_map`` owns the LLR tables and defect bitmaps;
``erf_thr_cal`` owns the bias table; ``erf_ldpc_dec`` owns both code-table windows; ``erf_raid`` owns the stripe map
(``cfg_valid_raid``, 0x4000 to 0x5FFF).

Settings from ``erf_regs`` are plain wires: ``ctrl_enable``, ``table_valid[8]``, ``cap[16*6]``, ``erased_limit[16]``,
``zero_limit[16]``, ``synd_limit[16]``, ``dec_mode[4]``, ``flat_limit[16]``, ``quarantine_time[24]``, and the pulses
``quar_clear`` and ``abort_valid`` with ``abort_tag[16]``. Units set error causes with one-cycle pulses in the bit
order of ``ERR_CAUSE``. The intake drives only ``STALE_TAG``, as ``err_stale_tag``, the flow sequencer raises
``SHORT``, ``LONG`` and ``FAIL_STATUS`` on ``err_set_flow[6]`` when it takes a read-done event, and the AXI writer
raises ``DRAM`` on ``err_set_axi[6]``. ``erf_regs`` and ``erf_stats`` each take the three and OR them into their own
``err_set``, so ``erf_top`` holds only wiring and all of its logic lies in units that are laid out.

``dec_mode`` (width ``ERF_DEC_MODE_W``) carries the three arithmetic fields of ``DEC_OFFSET`` to the decoder as
``{fine, scale, b[1:0]}``, with the field positions in ``erf_defs.vh``. The decoder control takes it into its command
register when a decode starts and the channel initialization, pass 1 and pass 2 read it from there.

Flow sequencer and read issuer
------------------------------

.. code-block:: text

   job_start_valid        flow -> issue  1       context starts a job: reads used := 0
   job_start_ctx          flow -> issue  CTX_W
   job_start_budget       flow -> issue  6
   reads_used             issue -> flow  CONTEXTS*6   reads issued so far per context
   ctx_reads_idle         issue -> flow  CONTEXTS     no read of the context outstanding
   rg_valid               flow -> issue  1       event: read group, replaces the context's pending group
   rg_ctx                 flow -> issue  CTX_W
   rg_gen                 flow -> issue  G
   rg_kind                flow -> issue  1       ERF_KIND_*
   rg_level               flow -> issue  3       level of a level sense
   rg_series              flow -> issue  2       0 single, 1 soft series, 2 sweep series
   rg_first               flow -> issue  5       index of the first read of the series to issue
   rg_count               flow -> issue  5       reads in the group, 1 to 16
   rg_delta               flow -> issue  8       soft delta or sweep step
   rg_offsets             flow -> issue  32      center offsets
   rg_buf                 flow -> issue  2       soft buffer
   rg_fold                flow -> issue  2       ERF_FOLD_*
   rg_own_page            flow -> issue  1       classify erased and all-zero
   rg_chan, rg_die, rg_plane, rg_ptype, rg_block, rg_wl   page address
   rg_chan1, rg_die1      flow -> issue  4, 3    second read of a member pair
   rg_offsets1, rg_buf1   flow -> issue  32, 2
   budget_cut_valid       issue -> flow  1       event: a group was cut because a read would pass the budget
   budget_cut_ctx         issue -> flow  CTX_W
   budget_cut_gen         issue -> flow  G

The issuer holds one pending group per context and takes a group in any cycle outside reset, so ``rg_valid`` needs no
ready.

Read ``i`` of a soft series is a page read at the center offsets plus ``delta * k`` on every slot, with ``k`` = 0, +1, -1, +2,
-2, +3, -3 for ``i`` = 0 to 6. Read ``i`` of a sweep series is a level sense at the center plus ``delta * (i - 8)`` on slot 0.
A single read is read 0 at the center. The issuer records the read index in the tag entry. A member pair (series 3,
two reads) reads the first member at ``rg_chan``, ``rg_die``, ``rg_offsets`` into ``rg_buf`` and the second at
``rg_chan1``, ``rg_die1``, ``rg_offsets1`` into ``rg_buf1``, with read indices 0 and 1, which are the landing slots.

Intake and flow sequencer
-------------------------

.. code-block:: text

   rd_done_valid          intake -> flow 1       event at the end of every response not yet found stale
   rd_done_ctx            intake -> flow CTX_W
   rd_done_gen            intake -> flow G
   rd_done_status         intake -> flow 3       ERF_RDONE_*
   rd_done_fold           intake -> flow 2
   rd_done_index          intake -> flow 5
   rd_done_ones           intake -> flow 16      count of one cells (sweep sample)

The flow sequencer queues these events in a 64-entry FIFO, so the intake never waits.

Intake and soft assembler
-------------------------

.. code-block:: text

   fa_valid               intake -> soft 1       one beat of a live response
   fa_buf                 intake -> soft 2
   fa_word                intake -> soft 8       buffer word, beat / 2
   fa_half                intake -> soft 1       0 first beat of the word, 1 second
   fa_data                intake -> soft 128
   fa_fold                intake -> soft 2
   fa_ctx                 intake -> soft CTX_W
   fa_gen                 intake -> soft G       checked again against ctx_gen before the write

Flow sequencer and soft assembler
---------------------------------

.. code-block:: text

   buf_setup_valid        flow -> soft   1       a step starts on a buffer
   buf_setup_buf          flow -> soft   2
   buf_setup_clear        flow -> soft   1       clear the written-word map
   buf_setup_neighbor     flow -> soft   1       the buffer takes a neighbor read, sb_rd_nbits gives its bit 0
   buf_setup_ones         flow -> soft   1       with neighbor set, reads as all ones without a read (wordline 4095)
   buf_quiet              soft -> flow   4       no beat of the buffer on the fa_* inputs or in the arrival stage

A buffer may be granted or cleared only while its ``buf_quiet`` bit is high and no decode reads it.

Decoder commands and results
----------------------------

.. code-block:: text

   dc_valid, dc_ready     flow -> dec    1, 1    decode command queue head
   dc_ctx                 flow -> dec    CTX_W
   dc_gen                 flow -> dec    G
   dc_buf                 flow -> dec    2
   dc_nbuf                flow -> dec    2       neighbor buffer for table 5
   dc_llr_sel             flow -> dec    3       ERF_LLR_*
   dc_reads               flow -> dec    3       reads folded, for the channel hard decision
   dc_iter_limit          flow -> dec    5
   dc_first               flow -> dec    1       first decode of the job: escalation on the weight
   dc_defect              flow -> dec    2       job's defect slot field
   dc_output              flow -> dec    1       write the information cells to an output slot when converged
   dc_member              flow -> dec    1       stripe member: check, fold when good, keep nothing
   dc_parity              flow -> dec    1       the member is parity, judged on its syndrome only
   dc_acc                 flow -> dec    1       accumulator of the rebuild
   dc_index               flow -> dec    5       member position, for the RAID unit's bitmap
   dc_src_acc             flow -> dec    1       rebuilt decode: read the accumulator instead of a buffer
   dd_valid, dd_ready     dec -> flow    1, 1    decode result
   dd_ctx, dd_gen
   dd_converged           dec -> flow    1
   dd_crc_ok              dec -> flow    1
   dd_early               dec -> flow    1       stopped at the end of iteration 1 on the weight
   dd_iters               dec -> flow    5
   dd_weight              dec -> flow    16
   dd_cnt01, dd_cnt10     dec -> flow    16 each
   dd_slot                dec -> flow    1       output slot, held when converged with a good CRC
   dd_folded              dec -> flow    1       the member was folded into its accumulator
   dec_buf_active         dec -> soft    4       buffers read by the running decode
   dec_busy               dec -> regs    1

The decoder takes a command from the head of the queue, drops it if its generation is old, and aborts a running decode when
the context's generation changes. An aborted decode gives no result and frees its output slot.

Decoder and soft assembler, LLR mapper, output buffer
-----------------------------------------------------

.. code-block:: text

   sb_rd_valid            dec -> soft    1       column read, result two cycles later
   sb_rd_buf, sb_rd_nbuf  dec -> soft    2, 2
   sb_rd_col              dec -> soft    8
   sb_rd_bins             soft -> dec    Z*SB    cell j of the column in bits [j*SB +: SB]
   sb_rd_nbits            soft -> dec    Z       bit 0 of the neighbor buffer
   map_valid              dec -> llr     1       Z cells, result two cycles later
   map_sel                dec -> llr     3
   map_buf                dec -> llr     2       buffer whose calibrated table is used
   map_defect             dec -> llr     2
   map_col                dec -> llr     8
   map_bins               dec -> llr     Z*SB
   map_nbits              dec -> llr     Z
   map_llr                llr -> dec     Z*5     cell j in bits [j*5 +: 5]
   tally_valid            dec -> llr     1       one column of the final pass
   tally_start            dec -> llr     1       first column: clear the buffer's tally
   tally_buf, tally_defect, tally_col, tally_bins, tally_nbits
   tally_dec              dec -> llr     Z       decisions
   ob_req                 dec -> obuf    1       request an output slot
   ob_gnt                 obuf -> dec    1
   ob_gnt_slot            obuf -> dec    1
   ob_wr_valid            dec -> obuf    1       one information column
   ob_wr_slot             dec -> obuf    1
   ob_wr_col              dec -> obuf    7
   ob_wr_data             dec -> obuf    Z
   ob_cancel              dec -> obuf    1       free the slot, decode abandoned
   ob_crc_valid           obuf -> dec    1       event after the last column
   ob_crc_ok              obuf -> dec    1
   dd_valid               dec -> obuf    1       watched: a full slot passes to the writer when the flow
   dd_ready               flow -> obuf   1       takes the decode result

DRAM writer, flow sequencer and completions
-------------------------------------------

.. code-block:: text

   wr_valid, wr_ready     flow -> axi    1, 1    write request
   wr_ctx, wr_gen
   wr_slot                flow -> axi    1
   wr_addr                flow -> axi    48
   commit_req             axi -> flow    1       the writer wants to raise AWVALID for (commit_ctx, commit_gen)
   commit_ctx, commit_gen
   commit_ack             flow -> axi    1       one cycle later
   commit_ok              flow -> axi    1       1: committed, 0: the context moved on, drop the write and free the slot
   wr_done_valid          axi -> flow    1       event after the write response
   wr_done_ctx, wr_done_gen
   wr_done_ok             axi -> flow    1
   ob_rd_valid            axi -> obuf    1       read one 128-bit beat, data two cycles later
   ob_rd_slot, ob_rd_beat
   ob_rd_data             obuf -> axi    128
   ob_free_valid          axi -> obuf    1
   ob_free_slot           axi -> obuf    1
   cq_valid, cq_ready     flow -> cpl    1, 1    completion record
   cq_record              flow -> cpl    256     beats 0 to 3, acceptance cycle in the latency field
   cycle_count            flow -> *      32      free-running cycle counter

Once ``commit_ok`` is given the flow sequencer no longer lets a deadline or abort end the job, and the writer raises
``m_axi_awvalid`` the next cycle.

RAID unit
---------

The flow sends commands from its engine's last stage. A rebuild request is answered once, by a refusal or by the
accumulator grant. A member request is answered once, with the member or with ``re_none`` when the walk is empty.

.. code-block:: text

   rc_valid               flow -> raid   1       command
   rc_kind                flow -> raid   2       0 rebuild, 1 next member, 2 repeat member, 3 release
   rc_ctx, rc_gen         flow -> raid
   rc_acc                 flow -> raid   1       accumulator of the rebuild
   rc_index               flow -> raid   5       member of a repeat
   rc_chan, rc_die, rc_plane, rc_ptype   flow -> raid   the job's page
   rc_left                flow -> raid   6       budget left for the step
   re_valid               raid -> flow   1       event
   re_ctx, re_gen         raid -> flow
   re_member              raid -> flow   1       0 answer to a rebuild request, 1 member
   re_answer              raid -> flow   2       0 ready, 1 budget, 2 not in group, 3 map unloaded
   re_acc                 raid -> flow   1       accumulator granted
   re_none                raid -> flow   1       no member left in the walk
   re_index               raid -> flow   5
   re_chan, re_die, re_parity   raid -> flow   4, 3, 1
   re_plane, re_ptype     raid -> flow   1, 2    address of the member's retry state
   fold_valid             dec -> raid    1       one decided column of a member's fold pass, columns in order
   fold_acc, fold_ctx, fold_gen, fold_index   dec -> raid
   fold_col               dec -> raid    8
   fold_data              dec -> raid    Z
   acc_rd_valid           dec -> raid    1       column read of a rebuilt decode, result two cycles later
   acc_rd_acc             dec -> raid    1
   acc_rd_col             dec -> raid    8
   acc_rd_bits            raid -> dec    Z

The RAID unit takes ``map_loaded`` from ``TABLE_VALID`` bit 6 and ``ctx_gen`` from the flow. It releases an
accumulator on a release command and as soon as the owner's generation changes.

Flow sequencer and threshold calibration
----------------------------------------

.. code-block:: text

   bias_req_valid         flow -> cal    1       after a failed decode
   bias_req_ctx, bias_req_gen
   bias_req_ptype         flow -> cal    2
   bias_req_offsets       flow -> cal    32
   bias_req_cnt01         flow -> cal    16
   bias_req_cnt10         flow -> cal    16
   bias_rsp_valid         cal -> flow    1       event, a few cycles later, in request order
   bias_rsp_ctx, bias_rsp_gen
   bias_rsp_offsets       cal -> flow    32

Status
------

``erf_regs`` reads ``busy_contexts[8]`` and ``flow_idle`` from the flow sequencer, ``dec_busy`` from the decoder,
``writer_idle`` and ``guard_active`` from the writer, and ``quarantine_active`` from the read issuer.

Sweep, valley fit and LLR calibration
-------------------------------------

The threshold calibration unit watches the intake's ``rd_done`` events itself and keeps those whose fold mode is
``ERF_FOLD_SWEEP``. Each one writes ``rd_done_ones`` into count ``rd_done_index`` of the context's sweep word by
read-modify-write. The flow sequencer counts the same events, and when all 16 senses of a threshold are in it asks for the
fit. The unit serves requests in order behind its own count updates, so a fit always sees every count.

.. code-block:: text

   fit_req_valid          flow -> cal    1       event
   fit_req_ctx, fit_req_gen
   fit_req_offset         flow -> cal    8       the swept threshold's current offset (the sweep center)
   fit_req_step           flow -> cal    8       sweep step
   fit_rsp_valid          cal -> flow    1       event, in request order
   fit_rsp_ctx, fit_rsp_gen
   fit_rsp_offset         cal -> flow    8       new offset of the threshold
   fit_rsp_edge           cal -> flow    1       the valley sat at the first or last bin
   llr_req_valid          flow -> cal    1       event: recompute the calibrated table of a buffer
   llr_req_ctx, llr_req_gen
   llr_req_buf            flow -> cal    2
   llr_rsp_valid          cal -> flow    1       event after the last class is written
   llr_rsp_ctx, llr_rsp_gen
   tally_cells            llr -> cal     4*16*16  per buffer and class, from the mapper
   tally_ones             llr -> cal     4*16*16
   cal_wr_valid           cal -> llr     1       one calibrated class
   cal_wr_buf, cal_wr_class, cal_wr_llr

The exact arithmetic of the soft series, the sweep, the fit and the LLR calibration is given in *Soft reads and
calibration rules*.

Statistics
----------

``erf_stats`` owns the window at 0x100 and counts events that already cross the top level: completion records on
``m_cpl``, descriptors on ``m_rd``, read-done events taken or dropped by the flow sequencer, decoder commands and
results, the decoder's free-running ``stat_stalls`` and ``stat_iters``, and the error-cause pulses. Five signals exist
only for it.

.. code-block:: text

   rsp_drop_valid         intake -> stats 1      event: a response ended without a read-done event (free,
                                                 quarantined or stale tag)
   rsp_taken_valid        flow -> stats  1       event: the engine took a read-done event
   rsp_taken_status       flow -> stats  3       its status, ERF_RDONE_*
   rsp_stale_valid        flow -> stats  1       event: a queued read-done event was dropped as stale
   buf_wait               flow -> stats  CONTEXTS  context waits for a buffer grant
