// Port bundles of the top-level testbench
`timescale 1ns / 1ps

interface erf_apb_if (
    input logic clk
);
  logic        psel;
  logic        penable;
  logic        pwrite;
  logic [15:0] paddr;
  logic [31:0] pwdata;
  logic [ 3:0] pstrb;
  logic [ 2:0] pprot;
  logic [31:0] prdata;
  logic        pready;
  logic        pslverr;
endinterface

interface erf_axis_if #(
    parameter int DATA_W = 64,
    parameter int USER_W = 1
) (
    input logic clk
);
  logic              tvalid;
  logic              tready;
  logic              tlast;
  logic [DATA_W-1:0] tdata;
  logic [USER_W-1:0] tuser;
endinterface

// The job queue's source drives only through its clocking block, so that stream has an interface of its own and the
// streams that the block drives have no clocking output on their valid.
interface erf_axis_source_if #(
    parameter int DATA_W = 64,
    parameter int USER_W = 1
) (
    input logic clk
);
  logic              tvalid;
  logic              tready;
  logic              tlast;
  logic [DATA_W-1:0] tdata;
  logic [USER_W-1:0] tuser;

  // The testbench's cycle count again, so that the clocking block can sample it with the ready
  longint cycle = 0;
  always @(posedge clk) cycle <= cycle + 1;

  clocking source_cb @(posedge clk);
    input tready, cycle;
    output tvalid, tlast, tdata, tuser;
  endclocking
endinterface

interface erf_axi_wr_if (
    input logic clk
);
  logic         awvalid;
  logic         awready;
  logic [ 47:0] awaddr;
  logic [  3:0] awid;
  logic [  7:0] awlen;
  logic [  2:0] awsize;
  logic [  1:0] awburst;
  logic [  3:0] awcache;
  logic [  2:0] awprot;
  logic         wvalid;
  logic         wready;
  logic         wlast;
  logic [127:0] wdata;
  logic [ 15:0] wstrb;
  logic         bvalid;
  logic         bready;
  logic [  3:0] bid;
  logic [  1:0] bresp;
endinterface

interface erf_tb_ctl_if (
    input logic clk
);
  logic   rst;
  logic   rst_por;
  longint cycle;
  logic   irq;
endinterface
