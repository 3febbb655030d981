[tasks]
bmc

[options]
mode bmc
depth 18

[engines]
abc bmc3

[script]
read_slang -G CONTEXTS=4 --top erf_flow_seq_formal erf_fifo.v erf_rr_arb.v erf_ram_1r1w_tile.v erf_ram_1r1w.v erf_ctx_sel.v erf_flow_queue.v erf_flow_step_check.v erf_flow_step_plan.v erf_flow_intake.v erf_flow_tables.v erf_flow_alloc.v erf_flow_watch.v erf_flow_contexts.v erf_flow_select.v erf_flow_decide_kind.v erf_flow_decide_step.v erf_flow_decide_result.v erf_flow_decide_rebuild.v erf_flow_decide_end.v erf_flow_decide.v erf_flow_engine_fetch.v erf_flow_engine_act.v erf_flow_engine.v erf_flow_seq.v erf_flow_seq_formal.sv
prep -flatten -top erf_flow_seq_formal
# Table words are read as free values, which covers every program, offset set and retry state.
cutpoint -noscopeinfo w:u_dut.prog_rd_data w:u_dut.oset_data w:u_dut.retry_rd_data w:u_dut.raid_steps
# A deadline may pass in any cycle, which keeps the 32-bit cycle count and deadlines out of the model.
cutpoint -noscopeinfo w:u_dut.u_watch.deadline_hit
memory_map
opt -fast

[files]
rtl/common/erf_defs.vh
rtl/common/erf_asap7_rf_shapes.vh
rtl/common/erf_asap7_tiling.vh
rtl/flow/erf_flow_defs.vh
rtl/flow/erf_flow_decide_defs.vh
rtl/flow/erf_flow_decide_common.vh
rtl/raid/erf_raid_defs.vh
rtl/common/erf_fifo.v
rtl/common/erf_rr_arb.v
rtl/common/erf_ram_1r1w_tile.v
rtl/common/erf_ram_1r1w.v
rtl/common/erf_ctx_sel.v
rtl/flow/erf_flow_queue.v
rtl/flow/erf_flow_step_check.v
rtl/flow/erf_flow_step_plan.v
rtl/flow/erf_flow_intake.v
rtl/flow/erf_flow_tables.v
rtl/flow/erf_flow_alloc.v
rtl/flow/erf_flow_watch.v
rtl/flow/erf_flow_contexts.v
rtl/flow/erf_flow_select.v
rtl/flow/erf_flow_decide_kind.v
rtl/flow/erf_flow_decide_step.v
rtl/flow/erf_flow_decide_result.v
rtl/flow/erf_flow_decide_rebuild.v
rtl/flow/erf_flow_decide_end.v
rtl/flow/erf_flow_decide.v
rtl/flow/erf_flow_engine_fetch.v
rtl/flow/erf_flow_engine_act.v
rtl/flow/erf_flow_engine.v
rtl/flow/erf_flow_seq.v
dv/formal/erf_flow_seq_formal.sv
