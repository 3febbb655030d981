// RAID unit command and event codes
`ifndef ERF_RAID_DEFS_VH
`define ERF_RAID_DEFS_VH

// commands from the flow sequencer
`define ERF_RC_W              2
`define ERF_RC_REBUILD        2'd0
`define ERF_RC_NEXT           2'd1
`define ERF_RC_REPEAT         2'd2
`define ERF_RC_RELEASE        2'd3

// answers to a rebuild request
`define ERF_RA_W              2
`define ERF_RA_READY          2'd0
`define ERF_RA_BUDGET         2'd1
`define ERF_RA_NOT_IN_GROUP   2'd2
`define ERF_RA_UNLOADED       2'd3

// stripe member index
`define ERF_MEMBER_W          5

`endif
