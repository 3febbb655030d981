# Test list. Every test runs once per seed from a random start state, with assertions on, and passes only if the
# simulator exits with 0 and the testbench prints a line beginning with TEST PASSED.
#
# A test is a name added to UNIT_TESTS or TOP_TESTS, with these variables:
#   NAME_FILES     file lists (.f), paths from the repository root
#   NAME_TOP       testbench top module
#   NAME_DUT       design module whose instances start in a random two-state state
#   NAME_SEEDS     seeds, one run each
#   NAME_DEFINES   optional macros, as NAME or NAME=VALUE
#   NAME_PARAMS    optional parameters of the testbench top, as NAME=VALUE
#   NAME_PLUSARGS  optional plusargs without the +, as WORD or WORD=VALUE
#   NAME_CSRC      optional C files for DPI-C, paths from the repository root
#   NAME_TIMEOUT   optional limit in seconds, 600 by default

# common blocks
UNIT_TESTS += fifo
fifo_FILES := dv/unit/common/erf_fifo_tb.f
fifo_TOP := erf_fifo_tb
fifo_DUT := erf_fifo
fifo_SEEDS := 1 2 3

UNIT_TESTS += rr_arb
rr_arb_FILES := dv/unit/common/erf_rr_arb_tb.f
rr_arb_TOP := erf_rr_arb_tb
rr_arb_DUT := erf_rr_arb
rr_arb_SEEDS := 1 2 3

UNIT_TESTS += ram_sp
ram_sp_FILES := dv/unit/common/erf_ram_sp_tb.f
ram_sp_TOP := erf_ram_sp_tb
ram_sp_DUT := erf_ram_sp
ram_sp_SEEDS := 1 2

UNIT_TESTS += ram_sp_asap7
ram_sp_asap7_FILES := rtl/erf_asap7.f dv/unit/common/erf_ram_sp_tb.f
ram_sp_asap7_TOP := erf_ram_sp_tb
ram_sp_asap7_DUT := erf_ram_sp
ram_sp_asap7_SEEDS := 1 2

UNIT_TESTS += ram_1r1w
ram_1r1w_FILES := dv/unit/common/erf_ram_1r1w_tb.f
ram_1r1w_TOP := erf_ram_1r1w_tb
ram_1r1w_DUT := erf_ram_1r1w
ram_1r1w_SEEDS := 1 2

UNIT_TESTS += ram_1r1w_asap7
ram_1r1w_asap7_FILES := rtl/erf_asap7.f dv/unit/common/erf_ram_1r1w_tb.f
ram_1r1w_asap7_TOP := erf_ram_1r1w_tb
ram_1r1w_asap7_DUT := erf_ram_1r1w
ram_1r1w_asap7_SEEDS := 1 2

# read issuer
UNIT_TESTS += read_issue
read_issue_FILES := dv/unit/io/erf_read_issue_tb.f
read_issue_TOP := erf_read_issue_tb
read_issue_DUT := erf_read_issue
read_issue_SEEDS := 1 2 3

# LDPC decoder unit tests
include dv/tests_ldpc.mk

# threshold calibration unit tests
include dv/tests_cal.mk

# hard decoder unit tests
include dv/tests_hd.mk

# top-level tests
include dv/tests_top.mk

# the hard decoder's known-failing block tests join the list that tests_top.mk starts
KNOWN_FAILING += $(HD_KNOWN_FAILING)
