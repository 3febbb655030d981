// Classes of the hard decoder testbench
`timescale 1ns / 1ps

package erf_hd_tb_pkg;
  `include "erf_hd_regs_header.svh"
  `include "erf_hd_tb_util.svh"
  `include "erf_hd_tb_case.svh"
  `include "erf_hd_tb_apb.svh"
  `include "erf_hd_tb_source.svh"
  `include "erf_hd_tb_sink.svh"
  `include "erf_hd_tb_scoreboard.svh"
  `include "erf_hd_tb_env.svh"
  `include "erf_hd_tb_register_map.svh"
endpackage
