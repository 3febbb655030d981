# Top-level tests. Each reads the reference model's output for its case, which top-cases writes first.

TOP_FILES := rtl/erf.f dv/sva/units.f dv/tb/erf_tb.f
# the register header through DPI-C, for the register map test
TOP_CSRC := dv/tb/erf_regs_header.c
# Case output sits in the build folder, so runs with their own BUILD never rewrite each other's cases.
TOP_CASES := $(abspath $(or $(BUILD),build)/top_cases)

# $(1) test name, $(2) plusargs, $(3) seeds, $(4) parameters
define top_test
TOP_TESTS += $(1)
$(1)_FILES := $$(TOP_FILES)
$(1)_CSRC := $$(TOP_CSRC)
$(1)_TOP := erf_tb_top
$(1)_DUT := erf_top
$(1)_SEEDS := $(3)
$(1)_PLUSARGS := $(2)
$(1)_PARAMS := $(4)
$(1)_TIMEOUT := 900
endef

$(eval $(call top_test,top_registers,TEST=registers,1 2,))
$(eval $(call top_test,top_register_map,TEST=register_map,1,))
$(eval $(call top_test,top_table_rules,TEST=table_rules CASE_DIR=$(TOP_CASES)/timing_base,1,))
$(eval $(call top_test,top_dram_error_cap,TEST=dram_error_cap CASE_DIR=$(TOP_CASES)/timing_base,1,))
$(eval $(call top_test,top_stray_response,TEST=stray_response,1,))
$(eval $(call top_test,top_hard_offset_set,TEST=case CASE_DIR=$(TOP_CASES)/hard_offset_set,1 2,))
$(eval $(call top_test,top_hard_adaptive,TEST=case CASE_DIR=$(TOP_CASES)/hard_adaptive,1 2,))
$(eval $(call top_test,top_program_exhausted,TEST=case CASE_DIR=$(TOP_CASES)/program_exhausted,1,))
$(eval $(call top_test,top_erased_page,TEST=case CASE_DIR=$(TOP_CASES)/erased_page,1,))
$(eval $(call top_test,top_dead_die,TEST=case CASE_DIR=$(TOP_CASES)/dead_die,1 2,))
$(eval $(call top_test,top_dr8_budget,TEST=case CASE_DIR=$(TOP_CASES)/budget,1 2,))
$(eval $(call top_test,top_packet_errors,TEST=case CASE_DIR=$(TOP_CASES)/packet_errors,1 2 3,))
$(eval $(call top_test,top_read_disturb,TEST=case CASE_DIR=$(TOP_CASES)/read_disturb,1,))
$(eval $(call top_test,top_bad_jobs,TEST=case CASE_DIR=$(TOP_CASES)/bad_jobs,1 2,))
$(eval $(call top_test,top_bad_job_order,TEST=case CASE_DIR=$(TOP_CASES)/bad_job_order,1,))
$(eval $(call top_test,top_many_jobs,TEST=case CASE_DIR=$(TOP_CASES)/many_jobs,1,CONTEXTS=32))
$(eval $(call top_test,top_many_jobs_x4,TEST=case CASE_DIR=$(TOP_CASES)/many_jobs,1,CONTEXTS=4))
$(eval $(call top_test,top_many_jobs_x12,TEST=case CASE_DIR=$(TOP_CASES)/many_jobs,1,CONTEXTS=12))
$(eval $(call top_test,top_cpl_stall,TEST=case CASE_DIR=$(TOP_CASES)/many_jobs CPL_STALL=60000,1,))
$(eval $(call top_test,top_z256_hard_offset_set,TEST=case CASE_DIR=$(TOP_CASES)/hard_offset_set_z256,1,CIRC=256 CONTEXTS=32 STRIPE_MAX=31))
$(eval $(call top_test,top_backpressure,TEST=case CASE_DIR=$(TOP_CASES)/many_jobs CPL_READY=30 RD_READY=30 AW_READY=30 W_READY=30 JOB_GAP=40 RDAT_GAP=20,1 2,))
$(eval $(call top_test,top_dr1_soft_ladder,TEST=case CASE_DIR=$(TOP_CASES)/soft_ladder,1 2,))
$(eval $(call top_test,top_dr2_soft_reverse,TEST=case CASE_DIR=$(TOP_CASES)/soft_ladder RDAT_REVERSE LAT_MIN=600 LAT_MAX=650,1,))
$(eval $(call top_test,top_dr3_calibrate_contexts,TEST=case CASE_DIR=$(TOP_CASES)/calibrate_contexts,1,))
$(eval $(call top_test,top_scaled_soft_ladder,TEST=case CASE_DIR=$(TOP_CASES)/soft_ladder_scaled,1 2,))
$(eval $(call top_test,top_scaled_calibrate_contexts,TEST=case CASE_DIR=$(TOP_CASES)/calibrate_contexts_scaled,1,))
$(eval $(call top_test,top_dr7_neighbor_open_block,TEST=case CASE_DIR=$(TOP_CASES)/neighbor_open_block,1,))
$(eval $(call top_test,top_dr8_soft_faults,TEST=case CASE_DIR=$(TOP_CASES)/soft_faults LAT_MIN=300 LAT_MAX=400,1 2,))
$(eval $(call top_test,top_dr11_weight_limit,TEST=case CASE_DIR=$(TOP_CASES)/weight_limit,1,))
$(eval $(call top_test,top_sweep_valleys,TEST=case CASE_DIR=$(TOP_CASES)/sweep_valleys,1,))
$(eval $(call top_test,top_sweep_rerun,TEST=case CASE_DIR=$(TOP_CASES)/sweep_rerun,1 2,))
$(eval $(call top_test,top_dr4_abort_phases,TEST=dr4_abort_phases CASE_DIR=$(TOP_CASES)/timing_base,1 2,))
$(eval $(call top_test,top_dr4_deadline_phases,TEST=dr4_deadline_phases CASE_DIR=$(TOP_CASES)/timing_base,1 2,))
$(eval $(call top_test,top_dr12_deadlines_at_once,TEST=dr12_deadlines_at_once CASE_DIR=$(TOP_CASES)/timing_base,1,))
$(eval $(call top_test,top_dr6_reset_quarantine,TEST=dr6_reset_quarantine CASE_DIR=$(TOP_CASES)/timing_base,1 2,))
$(eval $(call top_test,top_reset_write_guard,TEST=reset_write_guard CASE_DIR=$(TOP_CASES)/timing_base,1 2,))
$(eval $(call top_test,top_abort_mid_packet,TEST=abort_mid_packet CASE_DIR=$(TOP_CASES)/timing_base,1 2,))
$(eval $(call top_test,top_statistics,TEST=statistics CASE_DIR=$(TOP_CASES)/statistics,1 2,))
$(eval $(call top_test,top_defect_bitmap,TEST=case CASE_DIR=$(TOP_CASES)/defect_bitmap,1 2,))

# Parameter ends. CIRC 64, CONTEXTS 8 and SOFT_BITS 3 are the testbench's own values, used by the tests above, and
# the high end keeps SOFT_BITS 3 so that it shares its build with top_z256_hard_offset_set.
# STRIPE_MAX changes nothing that a test can reach until the RAID step runs, so it only follows the other ends.
HIGH_END := CIRC=256 CONTEXTS=32 STRIPE_MAX=31
LOW_END := CIRC=64 CONTEXTS=4 SOFT_BITS=2 STRIPE_MAX=4
$(eval $(call top_test,top_dr10_ten_iterations,TEST=dr10_ten_iterations CASE_DIR=$(TOP_CASES)/dr10_ten_iterations,1,$(HIGH_END)))
$(eval $(call top_test,top_registers_low_end,TEST=registers,1,$(LOW_END)))
$(eval $(call top_test,top_registers_high_end,TEST=registers,1,$(HIGH_END)))
$(eval $(call top_test,top_register_map_low_end,TEST=register_map,1,$(LOW_END)))
$(eval $(call top_test,top_register_map_high_end,TEST=register_map,1,$(HIGH_END)))
$(eval $(call top_test,top_z256_faults,TEST=case CASE_DIR=$(TOP_CASES)/faults_z256,1,$(HIGH_END)))
$(eval $(call top_test,top_z256_faults_low_end,TEST=case CASE_DIR=$(TOP_CASES)/faults_z256,1,CIRC=256 CONTEXTS=4 SOFT_BITS=2 STRIPE_MAX=4))
$(eval $(call top_test,top_x4_soft_faults,TEST=case CASE_DIR=$(TOP_CASES)/soft_faults LAT_MIN=300 LAT_MAX=400,1,CONTEXTS=4))
$(eval $(call top_test,top_x4_calibrate_contexts,TEST=case CASE_DIR=$(TOP_CASES)/calibrate_contexts,1,CONTEXTS=4))
$(eval $(call top_test,top_x32_calibrate_contexts,TEST=case CASE_DIR=$(TOP_CASES)/calibrate_contexts,1,CONTEXTS=32))
$(eval $(call top_test,top_x32_packet_errors,TEST=case CASE_DIR=$(TOP_CASES)/packet_errors,1,CONTEXTS=32))
$(eval $(call top_test,top_s2_soft_ladder,TEST=soft_step_limits CASE_DIR=$(TOP_CASES)/soft_ladder_s2,1 2,$(LOW_END)))
$(eval $(call top_test,top_s3_soft_ladder_s2,TEST=soft_step_limits CASE_DIR=$(TOP_CASES)/soft_ladder_s2,1,))
$(eval $(call top_test,top_s2_hard_adaptive,TEST=case CASE_DIR=$(TOP_CASES)/hard_adaptive,1,$(LOW_END)))
$(eval $(call top_test,top_s2_defect_bitmap,TEST=case CASE_DIR=$(TOP_CASES)/defect_bitmap,1,$(LOW_END)))

# Cases whose decoder activity the statistics tests need, counted by the reference model
DECODE_CASES := statistics dr10_ten_iterations random_1 random_2 random_3 random_4 random_dead_members random_carried_5 random_carried_6

# stripe rebuild
RAID_LAT := LAT_MIN=40 LAT_MAX=1500
$(eval $(call top_test,top_raid_dead_die,TEST=case CASE_DIR=$(TOP_CASES)/raid_dead_die $(RAID_LAT),1 2,))
$(eval $(call top_test,top_dr9_raid_width4,TEST=case CASE_DIR=$(TOP_CASES)/raid_width4 $(RAID_LAT),1 2,))
$(eval $(call top_test,top_dr9_raid_width4_reverse,TEST=case CASE_DIR=$(TOP_CASES)/raid_width4 RDAT_REVERSE LAT_MIN=300 LAT_MAX=400,1,))
$(eval $(call top_test,top_dr9_raid_width31,TEST=case CASE_DIR=$(TOP_CASES)/raid_width31 $(RAID_LAT),1 2,STRIPE_MAX=31))
$(eval $(call top_test,top_dr5_raid_noisy_members,TEST=case CASE_DIR=$(TOP_CASES)/raid_noisy31 $(RAID_LAT),1,STRIPE_MAX=31))
# Rebuild time of a lone rebuild against the specification's figure, 1,100 cycles a survivor plus three member-read
# times of 842 cycles, at a fixed latency of 770 cycles with every ready held high
RAID_TIMED := SERIAL LAT_MIN=770 LAT_MAX=770 RD_READY=100 RDAT_GAP=0 CPL_READY=100 AW_READY=100 W_READY=100
$(eval $(call top_test,top_dr9_raid_width4_time,TEST=case CASE_DIR=$(TOP_CASES)/raid_width4 $(RAID_TIMED) REBUILD_LIMIT=6926,1,))
$(eval $(call top_test,top_dr9_raid_width31_time,TEST=case CASE_DIR=$(TOP_CASES)/raid_width31 $(RAID_TIMED) REBUILD_LIMIT=36626,1,STRIPE_MAX=31))
$(eval $(call top_test,top_raid_member_fails,TEST=case CASE_DIR=$(TOP_CASES)/raid_member_faults $(RAID_LAT),1 2,))
$(eval $(call top_test,top_r2_1_raid_member_reread,TEST=case CASE_DIR=$(TOP_CASES)/raid_member_reread $(RAID_LAT),1 2,))
$(eval $(call top_test,top_dr8_raid_member_budget,TEST=case CASE_DIR=$(TOP_CASES)/raid_budget $(RAID_LAT),1 2,))
$(eval $(call top_test,top_raid_queue,TEST=case CASE_DIR=$(TOP_CASES)/raid_queue LAT_MIN=300 LAT_MAX=600,1 2,))
$(eval $(call top_test,top_raid_queue_deep,TEST=case CASE_DIR=$(TOP_CASES)/raid_queue_deep LAT_MIN=300 LAT_MAX=600,1 2,))
$(eval $(call top_test,top_dr9_raid_not_in_group,TEST=case CASE_DIR=$(TOP_CASES)/raid_groups,1,))
$(eval $(call top_test,top_dr4_raid_abort,TEST=raid_abort CASE_DIR=$(TOP_CASES)/raid_timing_base,1 2,))
$(eval $(call top_test,top_dr4_raid_deadline,TEST=raid_deadline CASE_DIR=$(TOP_CASES)/raid_timing_base,1 2,))

# open gaps: shared-tag abort, jobs queued on a falling edge, resets in traffic, a rebuild under full load
$(eval $(call top_test,top_abort_shared_tag,TEST=abort_shared_tag CASE_DIR=$(TOP_CASES)/timing_base,1 2,))
$(eval $(call top_test,top_job_falling_edge,TEST=job_falling_edge CASE_DIR=$(TOP_CASES)/timing_base,1 2,))
$(eval $(call top_test,top_reset_traffic,TEST=reset_traffic CASE_DIR=$(TOP_CASES)/timing_base,1 2,))
$(eval $(call top_test,top_raid_full_load,TEST=raid_full_load CASE_DIR=$(TOP_CASES)/raid_full_load $(RAID_LAT),1 2,STRIPE_MAX=31))

# constrained-random traffic: the model draws each case from its seed, the simulator's seed draws the timing
RANDOM_TRAFFIC = TEST=random_traffic CASE_DIR=$(TOP_CASES)/random_$(1)
$(eval $(call top_test,top_random_1,$(call RANDOM_TRAFFIC,1),1,))
$(eval $(call top_test,top_random_2,$(call RANDOM_TRAFFIC,2),2,))
$(eval $(call top_test,top_random_3,$(call RANDOM_TRAFFIC,3),3,CONTEXTS=4))
$(eval $(call top_test,top_random_4,$(call RANDOM_TRAFFIC,4),4,CONTEXTS=32))
$(eval $(call top_test,top_random_dead_members,$(call RANDOM_TRAFFIC,dead_members),1 2 3,))
# retry state, read disturb and faults midway through multi-read steps
$(eval $(call top_test,top_random_carried_5,$(call RANDOM_TRAFFIC,carried_5),5 6,))
$(eval $(call top_test,top_random_carried_6,$(call RANDOM_TRAFFIC,carried_6),6,CONTEXTS=4))

# stale responses right after an abnormal one, a stale packet while the soft buffer is kept, QUARANTINE over rst
$(eval $(call top_test,top_stale_after_abnormal,TEST=stale_after_abnormal CASE_DIR=$(TOP_CASES)/stale_after_abnormal,1,CONTEXTS=4))
$(eval $(call top_test,top_z256_stale_after_abnormal,TEST=stale_after_abnormal CASE_DIR=$(TOP_CASES)/stale_after_abnormal_z256,1,$(HIGH_END)))
$(eval $(call top_test,top_kept_buffer_quiet,TEST=kept_buffer_quiet CASE_DIR=$(TOP_CASES)/stale_after_abnormal,1,))
$(eval $(call top_test,top_kept_buffer_quiet_x4,TEST=kept_buffer_quiet CASE_DIR=$(TOP_CASES)/stale_after_abnormal,1,CONTEXTS=4))
$(eval $(call top_test,top_z256_kept_buffer_quiet,TEST=kept_buffer_quiet CASE_DIR=$(TOP_CASES)/stale_after_abnormal_z256,1,$(HIGH_END)))
$(eval $(call top_test,top_quarantine_por,TEST=quarantine_por CASE_DIR=$(TOP_CASES)/timing_base,1,))

# Tests that fail for a reason in the known issues. make test runs them and prints their results apart, and they do
# not fail it.
KNOWN_FAILING :=

# model output for every case, written once before any top-level run
.PHONY: top-cases
top-cases:
	@mkdir -p $(TOP_CASES)
	@cd model && $(or $(PYTHON),python3) -m erf_model cases ../dv/tests/cases --out $(TOP_CASES) > $(TOP_CASES)/model.log 2>&1 \
	  || { cat $(TOP_CASES)/model.log; echo "top-cases: the reference model failed"; exit 1; }
	@for name in $(DECODE_CASES); do \
	  $(or $(PYTHON),python3) dv/tests/case_decodes.py dv/tests/cases/$$name.json --out $(TOP_CASES)/$$name \
	    >> $(TOP_CASES)/model.log 2>&1 || { cat $(TOP_CASES)/model.log; echo "top-cases: decodes of $$name failed"; exit 1; }; \
	done

# The hard decoder's block tests read their committed cases directly.
$(foreach t,$(filter-out hd_%,$(TOP_TESTS)),$(foreach s,$($(t)_SEEDS),$(eval sim-$(t)-$(s): top-cases)))
