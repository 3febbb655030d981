// Flow sequencer record layout, events and phases
`ifndef ERF_FLOW_DEFS_VH
`define ERF_FLOW_DEFS_VH

// context record
`define ERF_FREC_TAG          15:0
`define ERF_FREC_PROG         18:16
`define ERF_FREC_CHAN         22:19
`define ERF_FREC_DIE          25:23
`define ERF_FREC_PLANE        26
`define ERF_FREC_PTYPE        28:27
`define ERF_FREC_BLOCK        44:29
`define ERF_FREC_WL           56:45
`define ERF_FREC_BUDGET       62:57
`define ERF_FREC_DEFECT       64:63
`define ERF_FREC_DRAM         112:65
`define ERF_FREC_ACCEPT       144:113
`define ERF_FREC_PHASE        147:145
`define ERF_FREC_STEP         151:148
`define ERF_FREC_STEP_WORD    215:152
`define ERF_FREC_FAIL_TGT     160:156
`define ERF_FREC_ITER         165:161
`define ERF_FREC_OFFSETS      247:216
`define ERF_FREC_RERUN        248
`define ERF_FREC_STARTED      249
`define ERF_FREC_DECODED      250
`define ERF_FREC_BUF_VALID    251
`define ERF_FREC_BUF          253:252
`define ERF_FREC_NBUF_VALID   254
`define ERF_FREC_NBUF         256:255
`define ERF_FREC_ARRIVALS     261:257
`define ERF_FREC_EXPECTED     266:262
`define ERF_FREC_OUTCOME      269:267
`define ERF_FREC_REASON       273:270
`define ERF_FREC_ITERS        278:274
`define ERF_FREC_WEIGHT_VALID 279
`define ERF_FREC_WEIGHT       295:280
`define ERF_FREC_CNT01        311:296
`define ERF_FREC_CNT10        327:312
`define ERF_FREC_STEPS        335:328
`define ERF_FREC_DECODES      343:336
`define ERF_FREC_TRACE        407:344
`define ERF_FREC_SLOT         408
`define ERF_FREC_LAST_STEP    412:409
`define ERF_FREC_TRACE_COUNT  420:413
`define ERF_FREC_W            421

// context phases
`define ERF_PHASE_W           3
`define ERF_PHASE_IDLE        3'd0
`define ERF_PHASE_WAIT_BUF    3'd1
`define ERF_PHASE_READING     3'd2
`define ERF_PHASE_DECODING    3'd3
`define ERF_PHASE_BIASING     3'd4
`define ERF_PHASE_WRITING     3'd5
`define ERF_PHASE_STEP_WAIT   3'd6
`define ERF_PHASE_DONE        3'd7

// engine events
`define ERF_EV_W              4
`define ERF_EV_JOB            4'd0
`define ERF_EV_GRANT          4'd1
`define ERF_EV_RD_DONE        4'd2
`define ERF_EV_BUDGET_CUT     4'd3
`define ERF_EV_DECODE         4'd4
`define ERF_EV_BIAS           4'd5
`define ERF_EV_WR_DONE        4'd6
`define ERF_EV_STEP           4'd7
`define ERF_EV_KILL           4'd8
`define ERF_EV_CPL            4'd9

// job as held between intake and engine
`define ERF_FJOB_TAG          15:0
`define ERF_FJOB_PROG         18:16
`define ERF_FJOB_CHAN         22:19
`define ERF_FJOB_DIE          25:23
`define ERF_FJOB_PLANE        26
`define ERF_FJOB_PTYPE        28:27
`define ERF_FJOB_BLOCK        44:29
`define ERF_FJOB_WL           56:45
`define ERF_FJOB_BUDGET       62:57
`define ERF_FJOB_DEFECT       64:63
`define ERF_FJOB_DRAM         112:65
`define ERF_FJOB_ACCEPT       144:113
`define ERF_FJOB_BAD          145
`define ERF_FJOB_REASON       149:146
`define ERF_FJOB_W            150

`endif
