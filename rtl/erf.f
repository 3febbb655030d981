// Suhl-ERF RTL, top erf_top. Paths are relative to the repository root.

// common blocks and shared header
-f rtl/common/erf_common.f

// flow sequencer (rtl/flow)
-f rtl/flow/erf_flow.f

// read issuer and intake (rtl/io)
rtl/io/erf_read_issue.v
rtl/io/erf_intake.v

// soft assembler and LLR mapper (rtl/soft)
-f rtl/soft/erf_soft.f

// threshold calibration (rtl/cal)
-f rtl/cal/erf_cal.f

// LDPC decoder (rtl/ldpc)
-f rtl/ldpc/erf_ldpc.f

// RAID unit (rtl/raid)
-f rtl/raid/erf_raid.f

// register and bus port (rtl/bus)
rtl/bus/erf_crc32c.v
rtl/bus/erf_regs.v
rtl/bus/erf_stats.v
rtl/bus/erf_cpl.v
rtl/bus/erf_obuf.v
rtl/bus/erf_axi_wr.v

// top (rtl/top)
rtl/top/erf_top.v
