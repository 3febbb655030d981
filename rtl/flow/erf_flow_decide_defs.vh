// Command and exit-request bundles of the decision pieces, commands in the order of erf_flow_decide's ports
`ifndef ERF_FLOW_DECIDE_DEFS_VH
`define ERF_FLOW_DECIDE_DEFS_VH

`define ERF_DCMD_W (60 + `ERF_FOLD_W + 2 * `ERF_OFFSETS_W + 5 * `ERF_BUF_W + `ERF_WL_W + 2 * `ERF_CHAN_W + \
    2 * `ERF_DIE_W + `ERF_RC_W + 2 * `ERF_MEMBER_W + `ERF_BUDGET_W + `ERF_LLR_SEL_W + `ERF_STEP_W)

`define ERF_DCMD_FIELDS { \
    act_start, act_end, act_gen_inc, act_write_pending, act_cpl_done, job_start, \
    read_group, group_kind, group_level, group_series, group_first, group_count, group_delta, group_fold, \
    group_own_page, group_offsets, group_buf, group_wl, group_chan, group_die, group_chan1, group_die1, \
    group_offsets1, group_buf1, \
    raid_cmd, raid_kind, raid_index, raid_left, \
    buf_setup, setup_buf, setup_clear, setup_neighbor, setup_ones, \
    decode, decode_buf, decode_nbuf, decode_llr_sel, decode_reads, decode_first, decode_member, decode_parity, \
    decode_index, decode_src_acc, decode_defect, decode_output, \
    write, bias, alloc_request, alloc_two, alloc_keep, alloc_release, fit_request, llr_request, retry_write, \
    step_push, step_target, cpl_push, bad_job \
}

`define ERF_DREQ_W (8 + 2 * `ERF_TRC_W + `ERF_OUT_W + `ERF_REASON_W + 5 + `ERF_LLR_SEL_W)

`define ERF_DREQ_FIELDS { \
    trace_request, trace_result0, trace_result1, end_request, end_outcome, end_reason, target_request, target_step, \
    escalate_request, drop_request, decode_request, decode_select, decode_neighbor \
}

// decoded event of the decision stage, registered beside the event in stage 2
`define ERF_DKIND_W             35
`define ERF_DKIND_JOB           0
`define ERF_DKIND_GRANT         1
`define ERF_DKIND_READ_DONE     2
`define ERF_DKIND_BUDGET_CUT    3
`define ERF_DKIND_DECODE        4
`define ERF_DKIND_BIAS          5
`define ERF_DKIND_WRITE_DONE    6
`define ERF_DKIND_STEP          7
`define ERF_DKIND_KILL          8
`define ERF_DKIND_CPL           9
`define ERF_DKIND_FIT           10
`define ERF_DKIND_LLR           11
`define ERF_DKIND_RAID          12
`define ERF_DKIND_PIECE_STEP    13
`define ERF_DKIND_PIECE_RESULT  14
`define ERF_DKIND_PIECE_REBUILD 15
`define ERF_DKIND_GRANTING      16
`define ERF_DKIND_COUNTED       17
`define ERF_DKIND_WRITES        18
`define ERF_DKIND_GRANT_FITS    19
`define ERF_DKIND_WAIT_BUF      20
`define ERF_DKIND_READING       21
`define ERF_DKIND_DECODING      22
`define ERF_DKIND_BIASING       23
`define ERF_DKIND_WRITING       24
`define ERF_DKIND_STEP_WAIT     25
`define ERF_DKIND_FITTING       26
`define ERF_DKIND_CALIBRATING   27
`define ERF_DKIND_WAIT_RAID     28
`define ERF_DKIND_RAID_WALK     29
`define ERF_DKIND_MEMBERS       30
`define ERF_DKIND_ACTIVE        31
`define ERF_DKIND_RERUN_FITS    32
`define ERF_DKIND_WALK_FITS     33
`define ERF_DKIND_OTHER_DECODING 34

`endif
