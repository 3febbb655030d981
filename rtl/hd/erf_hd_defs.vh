// Hard decoder shared sizes, codes and record fields
`ifndef ERF_HD_DEFS_VH
`define ERF_HD_DEFS_VH

// identity
`define ERF_HD_ID             32'h48444310

// code structure
`define ERF_HD_LAYERS         16
`define ERF_HD_LAYER_W        4
`define ERF_HD_COLUMNS        144
`define ERF_HD_WEIGHT         4
`define ERF_HD_ENTRIES        576
`define ERF_HD_ENTRY_IDX_W    10
`define ERF_HD_BEAT_BITS      256
`define ERF_HD_GROUP_BITS     1024
`define ERF_HD_BANKS          4
`define ERF_HD_BANK_W         2

// stale window D of the core
`define ERF_HD_STALE          6

// iteration cap and schedule
`define ERF_HD_ITER_W         5
`define ERF_HD_THR_W          3
`define ERF_HD_SCHED_ENTRIES  32
`define ERF_HD_SCHED_W        96
`define ERF_HD_ITER_CAP_RESET 5'd20
`define ERF_HD_SCHED_RESET    {{31{3'd3}}, 3'd4}

// limits and counts
`define ERF_HD_TAG_W          16
`define ERF_HD_BEATS_W        16
`define ERF_HD_LIMIT_W        16
`define ERF_HD_LIMIT_RESET    16'h0200
`define ERF_HD_WEIGHT_W       13
`define ERF_HD_FLIPS_W        16
`define ERF_HD_FRAMES_W       3

// outcomes
`define ERF_HD_OUT_CLEAN      3'd0
`define ERF_HD_OUT_CORRECTED  3'd1
`define ERF_HD_OUT_UNCORR     3'd2
`define ERF_HD_OUT_CRC        3'd3
`define ERF_HD_OUT_ERASED     3'd4
`define ERF_HD_OUT_ALL_ZERO   3'd5
`define ERF_HD_OUT_LENGTH     3'd6
`define ERF_HD_OUTCOMES       7

// stop rules
`define ERF_HD_STOP_NONE      2'd0
`define ERF_HD_STOP_ZERO      2'd1
`define ERF_HD_STOP_STUCK     2'd2
`define ERF_HD_STOP_CAP       2'd3

// status record, m_cw_tuser[128:1]
`define ERF_HD_REC_W          128
`define ERF_HD_REC_TAG        15:0
`define ERF_HD_REC_OUTCOME    18:16
`define ERF_HD_REC_STOP       20:19
`define ERF_HD_REC_ITER       25:21
`define ERF_HD_REC_WEIGHT_IN  44:32
`define ERF_HD_REC_WEIGHT_OUT 60:48
`define ERF_HD_REC_FLIPS_UP   79:64
`define ERF_HD_REC_FLIPS_DOWN 95:80
`define ERF_HD_REC_BEATS      111:96

// handover record, input to frame buffers
`define ERF_HD_HAND_W         40
`define ERF_HD_HAND_TAG       15:0
`define ERF_HD_HAND_BEATS     31:16
`define ERF_HD_HAND_LENGTH    32
`define ERF_HD_HAND_ERASED    33
`define ERF_HD_HAND_ALL_ZERO  34
`define ERF_HD_HAND_CAP       39:35

// drain record, frame buffers to output
`define ERF_HD_DRAIN_W        70
`define ERF_HD_DRAIN_TAG      15:0
`define ERF_HD_DRAIN_BEATS    31:16
`define ERF_HD_DRAIN_LENGTH   32
`define ERF_HD_DRAIN_ERASED   33
`define ERF_HD_DRAIN_ALL_ZERO 34
`define ERF_HD_DRAIN_DECODED  35
`define ERF_HD_DRAIN_ZERO     36
`define ERF_HD_DRAIN_STOP     38:37
`define ERF_HD_DRAIN_ITER     43:39
`define ERF_HD_DRAIN_W_IN     56:44
`define ERF_HD_DRAIN_W_OUT    69:57

// register addresses
`define ERF_HD_ADDR_W         13
`define ERF_HD_REG_ID         13'h000
`define ERF_HD_REG_BUILD      13'h004
`define ERF_HD_REG_CTRL       13'h008
`define ERF_HD_REG_STATUS     13'h00C
`define ERF_HD_REG_CODE_VALID 13'h010
`define ERF_HD_REG_ITER_CAP   13'h014
`define ERF_HD_REG_ERASED     13'h018
`define ERF_HD_REG_ZERO       13'h01C
`define ERF_HD_REG_ERR_CAUSE  13'h020
`define ERF_HD_REG_ERR_MASK   13'h024
`define ERF_HD_REG_STAT_CLEAR 13'h028
`define ERF_HD_REG_STATS      13'h040
`define ERF_HD_REG_SCHEDULE   13'h100
`define ERF_HD_REG_COLUMN     13'h1000

// error causes
`define ERF_HD_ERR_W          4
`define ERF_HD_ERR_TABLE      0
`define ERF_HD_ERR_ENABLE     1
`define ERF_HD_ERR_LENGTH     2
`define ERF_HD_ERR_ACCESS     3

`endif
