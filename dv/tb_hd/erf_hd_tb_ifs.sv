// Port bundles of the hard decoder testbench
`timescale 1ns / 1ps

interface erf_hd_tb_ctl_if (
    input logic clk
);
  logic   rst;
  logic   irq;
  longint cycle;
endinterface

interface erf_hd_tb_apb_if (
    input logic clk
);
  logic        psel;
  logic        penable;
  logic        pwrite;
  logic [12:0] paddr;
  logic [31:0] pwdata;
  logic [ 3:0] pstrb;
  logic [ 2:0] pprot;
  logic [31:0] prdata;
  logic        pready;
  logic        pslverr;
endinterface

interface erf_hd_tb_in_if (
    input logic clk
);
  logic         tvalid;
  logic         tready;
  logic         tlast;
  logic [255:0] tdata;
  logic [ 16:0] tuser;
endinterface

interface erf_hd_tb_out_if (
    input logic clk
);
  logic         tvalid;
  logic         tready;
  logic         tlast;
  logic [255:0] tdata;
  logic [128:0] tuser;
endinterface
