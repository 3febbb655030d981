// Top-level testbench classes
`timescale 1ns / 1ps

package erf_tb_pkg;
  `include "erf_tb_util.svh"
  `include "erf_regs_header.svh"
  `include "erf_job_agent.svh"
  `include "erf_stripe_map.svh"
  `include "erf_apb_agent.svh"
  `include "erf_nand_model.svh"
  `include "erf_sequencer_model.svh"
  `include "erf_dram_model.svh"
  `include "erf_scoreboard.svh"
  `include "erf_env.svh"
  `include "erf_case.svh"
endpackage
