// Flow sequencer record layout, events and phases
`ifndef ERF_FLOW_DEFS_VH
`define ERF_FLOW_DEFS_VH

// context record
`define ERF_FREC_TAG           15:0
`define ERF_FREC_PROG          18:16
`define ERF_FREC_CHAN          22:19
`define ERF_FREC_DIE           25:23
`define ERF_FREC_PLANE         26
`define ERF_FREC_PTYPE         28:27
`define ERF_FREC_BLOCK         44:29
`define ERF_FREC_WL            56:45
`define ERF_FREC_BUDGET        62:57
`define ERF_FREC_DEFECT        64:63
`define ERF_FREC_DRAM          112:65
`define ERF_FREC_ACCEPT        144:113
`define ERF_FREC_PHASE         148:145
`define ERF_FREC_STEP          152:149
`define ERF_FREC_STEP_WORD     216:153
// fields of the step word in the record
`define ERF_FREC_FAIL_TGT      161:157
`define ERF_FREC_ITER          166:162
`define ERF_FREC_OPCODE        156:153
`define ERF_FREC_LLR_SEL       169:167
`define ERF_FREC_READS         178:176
`define ERF_FREC_NEIGHBOR      180
`define ERF_FREC_DELTA         192:185
`define ERF_FREC_SWEEP_STEP    204:197
`define ERF_FREC_OFFSETS       248:217
`define ERF_FREC_RERUN         249
`define ERF_FREC_STARTED       250
`define ERF_FREC_DECODED       251
`define ERF_FREC_BUF_VALID     252
`define ERF_FREC_BUF           254:253
`define ERF_FREC_NBUF_VALID    255
`define ERF_FREC_NBUF          257:256
`define ERF_FREC_ARRIVALS      262:258
`define ERF_FREC_EXPECTED      267:263
`define ERF_FREC_OUTCOME       270:268
`define ERF_FREC_REASON        274:271
`define ERF_FREC_ITERS         279:275
`define ERF_FREC_WEIGHT_VALID  280
`define ERF_FREC_WEIGHT        296:281
`define ERF_FREC_CNT01         312:297
`define ERF_FREC_CNT10         328:313
`define ERF_FREC_STEPS         336:329
`define ERF_FREC_DECODES       344:337
`define ERF_FREC_TRACE         408:345
`define ERF_FREC_SLOT          409
`define ERF_FREC_LAST_STEP     413:410
`define ERF_FREC_TRACE_COUNT   421:414
// held soft buffer
`define ERF_FREC_CENTER        453:422
`define ERF_FREC_HELD_READS    456:454
`define ERF_FREC_HELD_DELTA    464:457
// reads of the running step
`define ERF_FREC_FIRST         467:465
`define ERF_FREC_CLEAR         468
`define ERF_FREC_FULL          474:469
// tally and calibrated table
`define ERF_FREC_TALLY_VALID   475
`define ERF_FREC_TALLY_NEIGHBOR 476
`define ERF_FREC_CAL_VALID     477
// sweep progress
`define ERF_FREC_SWEEP_MASK    481:478
`define ERF_FREC_SWEEP_LEFT    485:482
`define ERF_FREC_SWEEP_NEW     517:486
`define ERF_FREC_SWEEP_EDGE    518
// stripe rebuild
`define ERF_FREC_RAID_ACC      519
`define ERF_FREC_RAID_FILL     520
`define ERF_FREC_RAID_EMPTY    521
`define ERF_FREC_RAID_FINAL    522
`define ERF_FREC_RAID_SLOT0    571:523
`define ERF_FREC_RAID_SLOT1    620:572
`define ERF_FREC_RAID_STATE0   525:523
`define ERF_FREC_RAID_STATE1   574:572
`define ERF_FREC_W             621

// one landing slot of a rebuild: the member it holds and how far it got
`define ERF_RSLOT_W            49
`define ERF_RSLOT_STATE        2:0
`define ERF_RSLOT_INDEX        7:3
`define ERF_RSLOT_CHAN         11:8
`define ERF_RSLOT_DIE          14:12
`define ERF_RSLOT_PARITY       15
`define ERF_RSLOT_FAILED       16
`define ERF_RSLOT_OFFSETS      48:17

`define ERF_RSTATE_W           3
`define ERF_RSTATE_EMPTY       3'd0
`define ERF_RSTATE_PENDING     3'd1
`define ERF_RSTATE_READING     3'd2
`define ERF_RSTATE_READ_IN     3'd3
`define ERF_RSTATE_DECODING    3'd4
`define ERF_RSTATE_DONE        3'd5
`define ERF_RSTATE_FAILED      3'd6
`define ERF_RSTATE_LOST        3'd7

// context phases
`define ERF_PHASE_W           4
`define ERF_PHASE_IDLE        4'd0
`define ERF_PHASE_WAIT_BUF    4'd1
`define ERF_PHASE_READING     4'd2
`define ERF_PHASE_DECODING    4'd3
`define ERF_PHASE_BIASING     4'd4
`define ERF_PHASE_WRITING     4'd5
`define ERF_PHASE_STEP_WAIT   4'd6
`define ERF_PHASE_DONE        4'd7
`define ERF_PHASE_FITTING     4'd8
`define ERF_PHASE_CALIBRATING 4'd9
`define ERF_PHASE_WAIT_RAID   4'd10
`define ERF_PHASE_RAID_WALK   4'd11
`define ERF_PHASE_RAID_ROUND  4'd12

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
`define ERF_EV_FIT            4'd10
`define ERF_EV_LLR            4'd11
`define ERF_EV_RAID           4'd12
`define ERF_EV_NONE           4'd15

// RAID unit event as held in the flow
`define ERF_FRAID_W           21
`define ERF_FRAID_MEMBER      20
`define ERF_FRAID_ANSWER      19:18
`define ERF_FRAID_ACC         17
`define ERF_FRAID_NONE        16
`define ERF_FRAID_INDEX       15:11
`define ERF_FRAID_CHAN        10:7
`define ERF_FRAID_DIE         6:4
`define ERF_FRAID_PARITY      3
`define ERF_FRAID_PLANE       2
`define ERF_FRAID_PTYPE       1:0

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
