# ASAP7 settings of synthesis and layout, in the variables of OpenROAD-flow-scripts

SYN_DIR := $(abspath $(dir $(lastword $(MAKEFILE_LIST))))

export PLATFORM = asap7
export DESIGN_NAME ?= erf_top
export PLATFORM_DIR ?= $(FLOW_HOME)/platforms/asap7
LIB_DIR ?= $(PLATFORM_DIR)/lib/NLDM

# libraries, RVT at the slow and fast corners
WC_NLDM_LIB_FILES ?= $(LIB_DIR)/asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz \
  $(LIB_DIR)/asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz \
  $(LIB_DIR)/asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz \
  $(LIB_DIR)/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib \
  $(LIB_DIR)/asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz
BC_NLDM_LIB_FILES ?= $(LIB_DIR)/asap7sc7p5t_AO_RVT_FF_nldm_211120.lib.gz \
  $(LIB_DIR)/asap7sc7p5t_INVBUF_RVT_FF_nldm_220122.lib.gz \
  $(LIB_DIR)/asap7sc7p5t_OA_RVT_FF_nldm_211120.lib.gz \
  $(LIB_DIR)/asap7sc7p5t_SEQ_RVT_FF_nldm_220123.lib \
  $(LIB_DIR)/asap7sc7p5t_SIMPLE_RVT_FF_nldm_211120.lib.gz

# memory macros that the RAM wrappers can pick
MACROS = fakeram7_128x64 fakeram7_2048x39 fakeram7_256x256 fakeram7_256x32 fakeram7_256x34 fakeram7_64x21 \
  fakeram7_64x25 fakeram7_64x256 fakeram7_64x28 fakeram_256x128 fakeram_256x64 fakeram_32x46 fakeram_512x8 \
  fakeram_64x20 fakeram_64x22 fakeregfile_128x64 fakeregfile_32x46 fakeregfile_64x64
export ADDITIONAL_LIBS = $(foreach m,$(MACROS),$(LIB_DIR)/$(m).lib)
export ADDITIONAL_LEFS = $(foreach m,$(MACROS),$(PLATFORM_DIR)/lef/$(m).lef)
export GDS_ALLOW_EMPTY = fake.*

# Synthesis times the slow corner, and layout signs off at both.
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

TECH_LEF = $(PLATFORM_DIR)/lef/asap7_tech_1x_201209.lef
SC_LEF = $(PLATFORM_DIR)/lef/asap7sc7p5t_28_R_1x_220121a.lef

DONT_USE_CELLS = *x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*

export SDC_FILE = $(SYN_DIR)/erf.sdc

# layout of one netlist, named by SYNTH_NETLIST_FILES
export VERILOG_FILES = $(SYNTH_NETLIST_FILES)
export CORE_UTILIZATION ?= 40
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2
export PLACE_DENSITY ?= 0.60
export MACRO_PLACE_HALO = 2 2

# The decoder, the flow sequencer and the hard decoder's frame buffers are dense with fakeregfile macros, which carry
# their pins on M4 along one long side. The halo is wide across that side and narrow along the other, and the row halo
# takes the rows out of the channels, so that no rail or via stack of the power grid lands beside a pin. The hook
# before global routing keeps the router off M5 over the pins and takes M4 capacity away beside them.
ifneq ($(filter $(DESIGN_NAME),erf_ldpc_dec erf_flow_seq erf_hd_frames),)
export MACRO_PLACE_HALO = 7 2
export MACRO_ROWS_HALO_X = 4
export MACRO_ROWS_HALO_Y = 2
export PDN_TCL = $(SYN_DIR)/macro_pdn.tcl
export PRE_GLOBAL_ROUTE_TCL = $(SYN_DIR)/macro_pin_edges.tcl
# Without a hold margin the routed decoder missed hold at the fast corner by 1.87 ps.
export HOLD_SLACK_MARGIN = 10
endif
ifeq ($(DESIGN_NAME),erf_ldpc_dec)
export CORE_UTILIZATION = 30
endif
# The hard decoder's frame buffers hold 192 fakeregfile_32x46 tiles with few cells between them, and at 40 % the
# tiles and their halos would not fit in the core.
ifeq ($(DESIGN_NAME),erf_hd_frames)
export CORE_UTILIZATION = 20
endif
ifeq ($(DESIGN_NAME),erf_cpl)
export POST_CTS_TCL = $(SYN_DIR)/hold_buffers.tcl
endif
# The frame buffers' clock tree reaches its registers and tiles about 450 ps after the clock port, so the 1,024
# syndrome bits and the records that go from ports straight into registers and tiles need chains of hold buffers,
# more than the default repair's share. Without a limit the tree builder spent 246 ps of skew here, which the hold
# repairs then paid for in buffers. The hold repair on global routes also left write data chains with slew over the
# limit, which syn/slew_after_hold.tcl repairs.
ifeq ($(DESIGN_NAME),erf_hd_frames)
export POST_CTS_TCL = $(SYN_DIR)/hold_buffers.tcl
export CTS_ARGS = -sink_clustering_enable -repair_clock_nets -max_skew 60
export POST_GLOBAL_ROUTE_TCL = $(SYN_DIR)/slew_after_hold.tcl
endif

# The hard decoder's core is laid out module by module, and its modules pass whole syndrome and edge-slot words between
# them, so they have far more ports than their area gives edge for. These take a pin on every track, and the flip
# module, with 8,197 ports on 2,500 um2 of cells, a lower utilization as well.
ifneq ($(filter $(DESIGN_NAME),erf_hd_core_synd erf_hd_core_flip erf_hd_core_select),)
export PLACE_PINS_ARGS = -min_distance 1 -min_distance_in_tracks
endif
ifeq ($(DESIGN_NAME),erf_hd_core_synd)
export CORE_UTILIZATION = 30
endif
ifeq ($(DESIGN_NAME),erf_hd_core_flip)
export CORE_UTILIZATION = 20
endif
# The core modules pass words down chains of registers with no logic between them. The routed flip module missed
# hold at the fast corner by 1.94 ps on such a chain without a margin. With the margin alone it still missed by
# 0.35 ps, because the repair after clock tree synthesis stopped at its default share of buffers with thousands of
# chain bits inside the margin, so the flip module also takes the larger hold repair.
ifneq ($(filter $(DESIGN_NAME),erf_hd_core_flip erf_hd_core_merge erf_hd_core_select),)
export HOLD_SLACK_MARGIN = 10
endif
ifeq ($(DESIGN_NAME),erf_hd_core_flip)
export POST_CTS_TCL = $(SYN_DIR)/hold_buffers.tcl
endif

export TNS_END_PERCENT = 100
export NUM_CORES ?= 4

# The reset nets are buffered by the repair after global placement, so their paths are timed from clock tree
# synthesis on.
export PRE_CTS_TCL = $(SYN_DIR)/time_resets.tcl

# sign-off figures per corner for pnr_report.py
export POST_FINAL_REPORT_TCL = $(SYN_DIR)/signoff.tcl

# The static IR drop analysis is left out to keep the run short, because no power target binds this block.
export PWR_NETS_VOLTAGES =
export GND_NETS_VOLTAGES =

# Units laid out one by one at CIRC 64, each with the parameters that erf_top gives it. The whole of erf_top is far
# past the 40,000 cells up to which a block is laid out whole.
PNR_CIRC = 64
PNR_CONTEXTS = 32
PNR_SOFT_BITS = 3
PNR_STRIPE_MAX = 31
PNR_UNITS = erf_regs erf_intake erf_cpl erf_axi_wr erf_obuf erf_stats erf_thr_cal erf_soft_asm erf_llr_map \
  erf_read_issue erf_raid erf_ldpc_dec erf_flow_seq
PNR_PARAMS_erf_regs = CIRC=$(PNR_CIRC) CONTEXTS=$(PNR_CONTEXTS) SOFT_BITS=$(PNR_SOFT_BITS) STRIPE_MAX=$(PNR_STRIPE_MAX)
PNR_PARAMS_erf_flow_seq = CIRC=$(PNR_CIRC) CONTEXTS=$(PNR_CONTEXTS) SOFT_BITS=$(PNR_SOFT_BITS) \
  STRIPE_MAX=$(PNR_STRIPE_MAX)
PNR_PARAMS_erf_thr_cal = CONTEXTS=$(PNR_CONTEXTS)
PNR_PARAMS_erf_read_issue = CONTEXTS=$(PNR_CONTEXTS)
PNR_PARAMS_erf_intake = CIRC=$(PNR_CIRC) CONTEXTS=$(PNR_CONTEXTS)
PNR_PARAMS_erf_soft_asm = CIRC=$(PNR_CIRC) CONTEXTS=$(PNR_CONTEXTS) SOFT_BITS=$(PNR_SOFT_BITS)
PNR_PARAMS_erf_llr_map = CIRC=$(PNR_CIRC) SOFT_BITS=$(PNR_SOFT_BITS)
PNR_PARAMS_erf_ldpc_dec = CIRC=$(PNR_CIRC) CONTEXTS=$(PNR_CONTEXTS) SOFT_BITS=$(PNR_SOFT_BITS) RAID=1
PNR_PARAMS_erf_raid = CIRC=$(PNR_CIRC) CONTEXTS=$(PNR_CONTEXTS) STRIPE_MAX=$(PNR_STRIPE_MAX)
PNR_PARAMS_erf_obuf = CIRC=$(PNR_CIRC)
PNR_PARAMS_erf_axi_wr = CIRC=$(PNR_CIRC) CONTEXTS=$(PNR_CONTEXTS)
PNR_PARAMS_erf_cpl = CONTEXTS=$(PNR_CONTEXTS)
PNR_PARAMS_erf_stats = CONTEXTS=$(PNR_CONTEXTS)

# Hard decoder units, laid out one by one at CIRC 64 with the parameters that erf_hd_top gives them. The core is laid
# out module by module, because it synthesizes to about 250,000 cells at this size.
PNR_HD_CIRC = 64
PNR_HD_UNITS = erf_hd_regs erf_hd_core_ctrl erf_hd_core_synd erf_hd_core_count erf_hd_out erf_hd_coltab erf_hd_in \
  erf_hd_core_flip erf_hd_core_merge erf_hd_core_select erf_hd_frames
# erf_hd_core holds only the wiring between its six modules, which are laid out in its place.
PNR_HD_WIRING = erf_hd_core
$(foreach u,$(filter-out erf_hd_core_count,$(PNR_HD_UNITS)),$(eval PNR_PARAMS_$(u) = CIRC=$(PNR_HD_CIRC)))
# the core's syndrome count, over 16 layers of CIRC rows
PNR_PARAMS_erf_hd_core_count = BITS=1024 RADIX=16
