// flow sequencer
+incdir+rtl/flow
+incdir+rtl/raid
rtl/flow/erf_flow_step_check.v
rtl/flow/erf_flow_step_plan.v
rtl/flow/erf_flow_intake.v
rtl/flow/erf_flow_tables.v
rtl/flow/erf_flow_queue.v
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
