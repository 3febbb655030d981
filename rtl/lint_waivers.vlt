`verilator_config
// Lint waivers, one per finding, each with its reason on the line above

// The per-bin cell counts of the soft assembler have no consumer in this release, because the LLR calibration works
// from the decoder's decision tally.
lint_off -rule UNUSEDSIGNAL -file "*rtl/top/erf_top.v" -match "*'bin_count*'*"
