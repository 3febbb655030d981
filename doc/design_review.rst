Design review
=============

The plan was reviewed before design work by reviewers who had only the requirements and the plan. They worked concrete cases
through it and reported only faults they could show. A second review of the plan later added the cases R2-1 to R2-5, and a review of the documents for the
scaled and fine decoder arithmetic added DA-1 to DA-7. A review of the rebuild rate added RB-1, and the review of the hard decoder's plan added HD-1 to HD-5. Each
row gives the failing case, its severity, the fix now in the design or the reason for none, the test or run that covers it,
and where it stands. The tests run in ``make test``.

.. list-table::
   :header-rows: 1
   :widths: 6 6 30 30 18 10

   * - id
     - severity
     - failing case
     - fix
     - covering test or run
     - status
   * - DR-1
     - high
     - The bias moved the offsets after every failed decode, so a soft step could never extend its buffer and a 1-3-5-7
       ladder cost 16 reads instead of 7.
     - The buffer records the center it was read at and extending steps read around it. A fresh read happens only once the
       bias reaches half the step's delta.
     - ``top_dr1_soft_ladder`` (7 reads with small bias, a fresh read at half the delta)
     - passes
   * - DR-2
     - high
     - Load or add was fixed at issue, so out-of-order responses loaded over earlier reads.
     - Load or add is decided on arrival from the buffer's written-word map, which is cleared when a non-extending step
       starts or reruns.
     - ``top_dr2_soft_reverse`` (reverse and random arrival order, bins)
     - passes
   * - DR-3
     - high
     - One tally and one calibrated table served every context, so a queued calibration decode used another context's table.
     - Tally and calibrated table are kept per soft buffer and commands name the buffer.
     - ``top_dr3_calibrate_contexts``
     - passes
   * - DR-4
     - high
     - An early exit left reads, events, decodes and output slots of the abandoned step acting on the context's next job.
     - Every command, event and tag carries the context's generation. Every early exit increments it, stale work is dropped,
       and the commit point is the first cycle of the write address.
     - ``top_dr4_abort_phases``, ``top_dr4_deadline_phases``, ``top_dr8_soft_faults`` (fail status midway through a soft read), ``top_abort_mid_packet``,
       ``top_random_carried_5`` and ``top_random_carried_6`` (faults midway through soft reads, sweeps and rebuilds
       among random aborts and deadlines, each outcome checked against the phase of the stop)
     - passes
   * - DR-5
     - high
     - A raw XOR of 30 noisy members carries about 3 % errors, beyond the code.
     - Every member is hard-decoded before its corrected codeword is folded in.
     - ``top_dr5_raid_noisy_members`` (width 31, every member at a raw error rate of about 1e-3)
     - passes
   * - DR-6
     - high
     - After a block reset a pre-reset response landed on a tag that a new job had taken.
     - Tags are quarantined after a reset, and descriptor beats carry their kind.
     - ``top_dr6_reset_quarantine``
     - passes
   * - DR-7
     - high
     - A neighbor level sense of an unwritten wordline was classified as erased.
     - Only page reads of the job's own page are classified.
     - ``top_erased_page``, ``top_dr7_neighbor_open_block``
     - passes
   * - DR-8
     - high
     - The budget was checked at step start only, so re-reads and reruns could pass it.
     - The issuer checks the budget before every read, and a rerun is checked at its full read count.
     - ``top_dr8_budget``, ``top_dr8_soft_faults`` (short packet in an extension at the budget limit), ``top_dr8_raid_member_budget`` (member re-read at the budget limit)
     - passes
   * - DR-9
     - high
     - The stripe map held one die too few, so a rebuild missed a survivor or read the dead die.
     - The map holds ``STRIPE_MAX + 1`` dies and skips the job's own die. A job whose die is not in its group is a bad job.
     - ``top_dr9_raid_width4``, ``top_dr9_raid_width4_reverse``, ``top_dr9_raid_width31`` (failed die first and last),
       ``top_dr9_raid_not_in_group``
     - passes
   * - DR-10
     - high
     - A layer order tuned for one layer still stalled about 8 cycles per transition, 7,250 cycles for ten iterations.
     - A separate pass-2 write order, 36 circulants per layer, no column in two adjacent layers, and the scoreboard.
     - decoder unit tests ``ldpc_dec_c256`` and the others print cycles per iteration and stalls;
       ``top_dr10_ten_iterations`` measures ten iterations at the ports (5,965 cycles against 6,400, no stall)
     - 576 cycles per iteration, no stall
   * - DR-11
     - medium
     - The first syndrome weight could not come from the decoder's own sign products in iteration 1.
     - The decoder reads the channel hard decisions from the idle soft-buffer port through a one-bit rotator.
     - ``ldpc_dec`` (weight against the model, escalation one above and at the limit), ``top_dr11_weight_limit``
     - passes
   * - DR-12
     - medium
     - Cancel, deadlines, abort and the valley fit searched tables, and the completion bound had no DRAM term.
     - Generations, deadlines and tags in flops compared in parallel, sweep counts in one word, and a bound in cycles with
       a stated DRAM latency.
     - ``top_dr12_deadlines_at_once``, the random tests (the bound under random completion and write readiness)
     - passes
   * - R2-1
     - high
     - A member decode that later fails was already XORed into the accumulator, so a rebuild could return the XOR of the
       other data members as rebuilt.
     - The final pass only checks a member. A second pass folds it in after zero syndrome and, except for parity, a good
       CRC.
     - ``top_r2_1_raid_member_reread`` (a parity member and a data member that fail their first decode), the bound
       check that no member is folded before a good decode
     - passes
   * - R2-2
     - high
     - A block reset in the middle of a DRAM burst left the fabric owed beats, which the next job's data then filled.
     - A write-burst guard cleared only by the power-on reset sends the owed beats with no strobes and drains the
       responses before any new write.
     - ``top_reset_write_guard``
     - passes
   * - R2-3
     - high
     - A packet accepted just before its step was abandoned kept folding into the cleared or reassigned buffer.
     - The generation is checked on every beat up to the buffer write, stale packets are not counted as arrivals, and a
       buffer is cleared or granted only when its fold pipeline is empty.
     - ``top_abort_mid_packet``
     - passes
   * - R2-4
     - medium
     - A rebuild queued again for landing buffers in every member round and could wait behind many ordinary jobs.
     - A rebuild keeps its landing buffers until its last member is folded in.
     - ``top_raid_queue`` (three rebuilds for two accumulators), the bound check that a folding rebuild holds its two
       landing buffers; a width-31 rebuild with every context busy is not run
     - passes
   * - R2-5
     - medium
     - Signing the bias by each threshold's direction moved some thresholds of a multi-threshold page the wrong way.
     - The bias table holds a signed amount per page type, threshold and log-ratio bin, the middle bin included.
     - ``top_hard_adaptive`` (both thresholds of a lower page move down, the middle bin included)
     - passes
   * - DA-1
     - medium
     - The scale and fine bits of ``DEC_OFFSET`` had no wire from the register block to the decoder, so a write of 0x30
       could not reach the arithmetic.
     - The register block sends ``{fine, scale, b}`` as the 4-bit ``dec_mode``, which the decoder takes into its command
       register when a decode starts.
     - ``top_registers`` (``DEC_OFFSET`` reads back 0x33 after an all-ones write), the decoder cases ``scaled_fine``,
       ``fine_erasures`` and ``fine_saturation``, and ``top_scaled_soft_ladder`` and ``top_scaled_calibrate_contexts``
       at the top level
     - passes
   * - DA-2
     - medium
     - ``DEC_OFFSET`` is sampled when a decode starts, which the ports do not show, so a decode queued behind another
       across a ``DEC_OFFSET`` write can take either value.
     - The specification states that such a decode uses either value and that firmware writes ``DEC_OFFSET`` while
       ``STATUS.IDLE`` is set to know which applies.
     - none beyond the register readback of ``top_registers``, because the outcome is left free
     - documented
   * - DA-3
     - medium
     - A member decode that is the job's first decode (dead-die escalation on a fail status before any decode, then the
       RAID step) could stop after iteration 1 on the weight if the command carried ``dc_first``, although members never
       escalate. The flow clears ``dc_first`` for member and rebuilt decodes, so the engine never sent such a command.
     - The decoder ignores the weight for a stop when ``dc_member`` or ``dc_src_acc`` is set, and still measures and
       reports it.
     - ``ldpc_dec_raid`` cases ``member_first`` (weight above the limit, runs to its limit of 4 iterations like the model)
       and ``rebuilt_first`` (a rebuilt decode with the weight above the limit converges like the model)
     - passes
   * - DA-4
     - medium
     - A separate pipeline stage for the scale would move pass 2 one cycle later, and its last Q-store read could meet the
       write of layer L + 2 to the same word when pass-2 slot 35 names position 0.
     - No stage is added. The scale is one 10-bit add in the stage that applies the offset, and synthesis leaves the
       worst endpoint of pass 1 at +760 ps at Z = 256.
     - ``make synth-unit UNIT=erf_ldpc_dec PARAMS="CIRC=256 CONTEXTS=32"``, and 576 cycles per iteration without a stall
       in ``ldpc_dec_c256``
     - passes
   * - DA-5
     - medium
     - No unit test ran the new arithmetic.
     - The decoder unit tests add the cases ``scaled_fine`` (0x30, soft input), ``scaled_small_minima`` (0x10, row minima
       of 1, 2 and 3), ``fine_erasures`` (0x21 with defect cells) and ``fine_saturation`` (a weight-8 column, posteriors at
       255), with expected values from the model.
     - ``ldpc_dec``, ``ldpc_dec_soft2``, ``ldpc_dec_c128``, ``ldpc_dec_c256``, ``ldpc_dec_asap7``
     - passes
   * - DA-6
     - low
     - The decoder document still described 8-bit shifter lanes, a 2,048-bit word and 64 APP tiles, and showed the
       synthesis figures of the 8-bit build.
     - Text updated and synthesis run again on the 9-bit build.
     - ``make synth-unit UNIT=erf_ldpc_dec`` at ``CIRC=256 CONTEXTS=32`` and ``CIRC=64 CONTEXTS=4``
     - passes
   * - DA-7
     - low
     - The soft assembler's per-bin cell counts had no load, so synthesis removed the counters that the documents
       described. A proposal to expose them on the register bus was rejected, because firmware or a testbench cannot tie
       a buffer's counts to a job.
     - The counters, their ports, the checker's sum assertion and the arrival count that started them are removed. Cells
       are counted per bin by the LLR mapper's decision tally, which counts the cells and the cells decided 1 per class
       (the bin, or the neighbor bit and the bin) with defect cells left out, and which the LLR calibration reads. A
       count in the assembler could neither leave defect cells out nor split a bin by the neighbor bit, so no unit could
       have used it. The same search of the elaborated top found ``rg_ready`` and ``llr_req_neighbor`` without a load,
       and both are removed, as are the step's arrival total and the intake's first-beat flag, which only the arrival
       count had read.
     - ``make lint``, ``make elab`` and ``make test``. ``make synth-unit UNIT=erf_soft_asm`` gives 20,634 cells, down
       from 27,947.
     - closed
   * - RB-1
     - medium
     - A width-31 rebuild took about 50 member-read times for 16 member pairs. Each round read two members, decoded both
       and only then asked for the next two, so the decoder sat idle for a member read in every round, and a member
       that failed waited for its partner before it was read again.
     - A landing buffer asks for its next member as soon as its own member is folded in or has failed, and reads it
       while the other buffer's member decodes. It waits while the other buffer's read is out, because the read issuer
       holds one read group per context and the budget check must count every earlier read, and it walks on to no new
       member while the other buffer's member is on its second try. A member lost for good ends the job once the other
       buffer's member decode has returned, so the decode count does not depend on how the reads raced. The step
       checker's rule that no buffer is read while it waits for a decode is now kept per buffer.
     - ``top_dr9_raid_width4_time`` and ``top_dr9_raid_width31_time`` (rebuild time against the specification's
       figure), every other rebuild test, ``top_raid_full_load``, ``top_random_dead_members`` (member reads against
       every order that the rebuild rules allow)
     - passes
   * - HD-1
     - high
     - The hard decoder's no-progress stop looked only at the next threshold. Two errors on one check each have energy
       3, so with a schedule of 4, 4, 4, 4, 3 the frame stopped after two flip-free iterations at 4 as uncorrectable,
       although iteration 4 at threshold 3 corrects both. At 1e-3 most frames hold such a pair.
     - The frame stops for no progress only when its threshold is no higher than every schedule entry from the next
       iteration up to the cap.
     - Model case of the hold-then-drop schedule (``make test-model``), core vectors (``hd_core_c64``, ``hd_core_c128``,
       ``hd_core_c256``) and ``hd_top_hd1_stop_rules``
     - passes
   * - HD-2
     - medium
     - Reading the 16 parity columns after the 128 information columns held the drain 147 cycles per frame against one
       arrival every 144, so the input fell below line rate with no errors at all.
     - The output reads the parity beats through the banks that the information reads leave idle, so the difference
       counts are final with the last information beat and the drain holds its buffer 128 cycles plus its pipeline.
     - ``hd_top_hd2_line_rate_clean_c256`` and ``hd_top_hd2_line_rate_c256`` (input always valid, output always ready,
       at least 99 % of cycles take a beat; both measured 100 % over 24 codewords)
     - passes
   * - HD-3
     - medium
     - The zero test looked at the syndrome before a commit, so a zero made by the last group's commit was never seen and
       a correct word was reported uncorrectable. As written, a 4,096-input OR gated the commit enables in its own cycle.
     - Every commit applies. The zero test after a commit is made from registered values and registered before the next
       commit needs it, which it squashes with every later commit. The outcome comes from the final syndrome whatever
       rule stopped the frame, and the zero-syndrome rule wins over the cap at the same step.
     - Core vector ``zero_at_cap`` (``hd_core_c64``), ``hd_top_hd3_last_group`` and the core checker's assertion of no
       commit after the zero commit. The proof and the full-size synthesis of the core are not run yet.
     - passes in simulation
   * - HD-4
     - medium
     - One 576 x 12 table memory was read by the core (16 entries per cycle) and by the input (4 per beat) in the same
       cycle.
     - The column table is held in flops by core group, with its own registered read port for the core and for the
       input.
     - ``hd_top_hd4_busy`` (48 frames with input and core busy on different frames)
     - passes
   * - HD-5
     - medium
     - A reset of the block alone in mid-packet let the producer's next beat start a bogus packet, and left a cut output
       packet that misframed every later packet at a beat-counting consumer.
     - Both streams carry a first-beat flag. After reset the input drops beats until a flagged beat, and an output
       packet cut by a reset is never finished. The specification states what a reset of the block does.
     - ``hd_top_hd5_reset_in``, ``hd_top_hd5_reset_out``, ``hd_top_hd5_reset_out_streaming``,
       ``hd_top_hd5_reset_random``, each with an access and an input beat in the first cycle after reset
     - passes
