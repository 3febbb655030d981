`verilator_config
// Lint waivers, one per finding, each with its reason on the line above

// The decoder's stall and iteration counters are read by the statistics block, which this release does not have yet.
lint_off -rule UNUSEDSIGNAL -file "*rtl/top/erf_top.v" -match "*'dec_stall_count'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/top/erf_top.v" -match "*'dec_iter_count'*"
// The per-bin cell counts of the soft assembler have no consumer in this release, because the LLR calibration works
// from the decoder's decision tally.
lint_off -rule UNUSEDSIGNAL -file "*rtl/top/erf_top.v" -match "*'bin_count*'*"
