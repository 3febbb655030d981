[options]
mode prove

[engines]
abc pdr

[script]
# The decision stage is combinational, so the miter of the reference and the current version has no state and the
# proof covers every input. erf_flow_decide_equiv.sh puts the reference under ref/.
read_slang -I ref --top erf_flow_decide ref/erf_flow_decide_step.v ref/erf_flow_decide_result.v ref/erf_flow_decide_rebuild.v ref/erf_flow_decide_end.v ref/erf_flow_decide.v
prep -flatten -top erf_flow_decide
rename erf_flow_decide reference
# outputs removed since the reference, because nothing loads them
delete -port reference/llr_neighbor reference/setup_total
design -stash reference
# Stage 2 decodes the event's kind since the reference, so the current stage is read through a wrapper that forms
# the kind from the event type as stage 2 does.
read_slang -I new --top erf_flow_decide_typed new/erf_flow_decide_kind.v new/erf_flow_decide_step.v new/erf_flow_decide_result.v new/erf_flow_decide_rebuild.v new/erf_flow_decide_end.v new/erf_flow_decide.v new/erf_flow_decide_typed.sv
prep -flatten -top erf_flow_decide_typed
rename erf_flow_decide_typed current
design -stash current
design -copy-from reference -as reference reference
design -copy-from current -as current current
miter -equiv -flatten -make_assert reference current miter
hierarchy -top miter
opt -fast

[files]
ref/erf_defs.vh build/formal/flow_decide_equiv_ref/rtl/common/erf_defs.vh
ref/erf_flow_defs.vh build/formal/flow_decide_equiv_ref/rtl/flow/erf_flow_defs.vh
ref/erf_raid_defs.vh build/formal/flow_decide_equiv_ref/rtl/raid/erf_raid_defs.vh
ref/erf_flow_decide_defs.vh build/formal/flow_decide_equiv_ref/rtl/flow/erf_flow_decide_defs.vh
ref/erf_flow_decide_common.vh build/formal/flow_decide_equiv_ref/rtl/flow/erf_flow_decide_common.vh
ref/erf_flow_decide_step.v build/formal/flow_decide_equiv_ref/rtl/flow/erf_flow_decide_step.v
ref/erf_flow_decide_result.v build/formal/flow_decide_equiv_ref/rtl/flow/erf_flow_decide_result.v
ref/erf_flow_decide_rebuild.v build/formal/flow_decide_equiv_ref/rtl/flow/erf_flow_decide_rebuild.v
ref/erf_flow_decide_end.v build/formal/flow_decide_equiv_ref/rtl/flow/erf_flow_decide_end.v
ref/erf_flow_decide.v build/formal/flow_decide_equiv_ref/rtl/flow/erf_flow_decide.v
new/erf_defs.vh rtl/common/erf_defs.vh
new/erf_flow_defs.vh rtl/flow/erf_flow_defs.vh
new/erf_raid_defs.vh rtl/raid/erf_raid_defs.vh
new/erf_flow_decide_defs.vh rtl/flow/erf_flow_decide_defs.vh
new/erf_flow_decide_common.vh rtl/flow/erf_flow_decide_common.vh
new/erf_flow_decide_kind.v rtl/flow/erf_flow_decide_kind.v
new/erf_flow_decide_step.v rtl/flow/erf_flow_decide_step.v
new/erf_flow_decide_result.v rtl/flow/erf_flow_decide_result.v
new/erf_flow_decide_rebuild.v rtl/flow/erf_flow_decide_rebuild.v
new/erf_flow_decide_end.v rtl/flow/erf_flow_decide_end.v
new/erf_flow_decide.v rtl/flow/erf_flow_decide.v
new/erf_flow_decide_typed.sv dv/formal/erf_flow_decide_typed.sv
