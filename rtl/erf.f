// Suhl-ERF RTL, top erf_top. Paths are relative to the repository root.

// common blocks and shared header
-f rtl/common/erf_common.f

// flow sequencer (rtl/flow)

// read issuer and intake (rtl/io)

// soft assembler and LLR mapper (rtl/soft)

// threshold calibration (rtl/cal)

// LDPC decoder (rtl/ldpc)

// register and bus port, RAID unit (rtl/bus)

// top (rtl/top)
