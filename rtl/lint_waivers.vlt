`verilator_config
// Lint waivers, one per finding, each with its reason on the line above

// The flat-valley limit, the bin counts and the decision tallies feed the threshold sweep and the LLR calibration step,
// which this release does not run yet.
lint_off -rule UNUSEDSIGNAL -file "*rtl/top/erf_top.v" -match "*'flat_limit'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/top/erf_top.v" -match "*'bin_count*'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/top/erf_top.v" -match "*'tally_cells'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/top/erf_top.v" -match "*'tally_ones'*"
// The decoder's stall and iteration counters are read by the statistics block, which this release does not have yet.
lint_off -rule UNUSEDSIGNAL -file "*rtl/top/erf_top.v" -match "*'dec_stall_count'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/top/erf_top.v" -match "*'dec_iter_count'*"
