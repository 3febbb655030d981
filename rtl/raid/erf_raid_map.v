`include "erf_defs.vh"

// Stripe map: the group of every die in flops and the member table in one small RAM per member position.
// A lookup reads one group's whole row from all member RAMs at once, so the member walk never searches the table. A
// configuration access to the member table waits for a cycle without a lookup.
module erf_raid_map #(
    parameter STRIPE_MAX = 31
) (
    clk,
    rst,
    cfg_valid,
    cfg_write,
    cfg_addr,
    cfg_wdata,
    cfg_ready,
    cfg_rdata,
    cfg_error,
    die_index,
    die_group,
    die_grouped,
    row_en,
    row_group,
    row_data
);

  localparam MEMBERS = STRIPE_MAX + 1;
  localparam SLOTS = 32;
  localparam ENTRY_W = 9;
  localparam DIES = 128;
  localparam GROUP_W = 5;
  localparam MEMBER_W = 5;
  localparam integer LAST_INT = STRIPE_MAX;
  localparam [MEMBER_W-1:0] LAST_MEMBER = LAST_INT[MEMBER_W-1:0];

  // word address windows, PADDR[15:2]
  localparam [3:0] WIN_GROUP = 4'h4;
  localparam [3:0] WIN_MEMBER = 4'h5;

  input wire clk;
  input wire rst;
  input wire cfg_valid;
  input wire cfg_write;
  input wire [13:0] cfg_addr;
  input wire [31:0] cfg_wdata;
  output wire cfg_ready;
  output wire [31:0] cfg_rdata;
  output wire cfg_error;
  input wire [6:0] die_index;
  output wire [GROUP_W-1:0] die_group;
  output wire die_grouped;
  input wire row_en;
  input wire [GROUP_W-1:0] row_group;
  output wire [MEMBERS*ENTRY_W-1:0] row_data;

  // group table
  reg [GROUP_W-1:0] group_reg[0:DIES-1];
  reg grouped_reg[0:DIES-1];

  assign die_group   = group_reg[die_index];
  assign die_grouped = grouped_reg[die_index];

  // configuration request
  reg pending_reg;
  reg write_reg;
  reg [13:0] addr_reg;
  // reserved bits of a table word are not kept
  /* verilator lint_off UNUSEDSIGNAL */
  reg [31:0] wdata_reg;
  /* verilator lint_on UNUSEDSIGNAL */
  reg ready_reg;
  reg error_reg;
  reg [31:0] rdata_reg;
  reg member_read_reg;
  reg [MEMBER_W-1:0] read_member_reg;

  wire is_group = (addr_reg[13:10] == WIN_GROUP) && (addr_reg[9:7] == 3'd0);
  wire [MEMBER_W:0] member_slack = {1'b0, LAST_MEMBER} - {1'b0, addr_reg[4:0]};
  wire is_member = (addr_reg[13:10] == WIN_MEMBER) && !member_slack[MEMBER_W];
  wire [6:0] cfg_die = addr_reg[6:0];
  wire [GROUP_W-1:0] cfg_group = addr_reg[9:5];
  wire [MEMBER_W-1:0] cfg_member = addr_reg[4:0];
  wire member_go = pending_reg && is_member && !row_en;
  wire group_go = pending_reg && !is_member;

  always @(posedge clk) begin
    if (rst) begin
      pending_reg <= 1'b0;
    end else if (cfg_valid) begin
      pending_reg <= 1'b1;
    end else if (member_go || group_go) begin
      pending_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (cfg_valid) begin
      write_reg <= cfg_write;
      addr_reg  <= cfg_addr;
      wdata_reg <= cfg_wdata;
    end
  end

  always @(posedge clk) begin
    if (group_go && is_group && write_reg) begin
      group_reg[cfg_die]   <= wdata_reg[GROUP_W-1:0];
      grouped_reg[cfg_die] <= wdata_reg[8];
    end
  end

  // answers: a group access or an error at once, a member access one cycle after its RAM cycle
  always @(posedge clk) begin
    if (rst) begin
      ready_reg <= 1'b0;
      error_reg <= 1'b0;
      member_read_reg <= 1'b0;
    end else begin
      ready_reg <= group_go || member_read_reg;
      error_reg <= group_go && !is_group;
      member_read_reg <= member_go;
    end
  end

  always @(posedge clk) begin
    if (member_go) begin
      read_member_reg <= cfg_member;
    end
  end

  wire [ENTRY_W-1:0] row_entry[0:SLOTS-1];
  wire [ENTRY_W-1:0] member_entry = row_entry[read_member_reg];

  always @(posedge clk) begin
    if (group_go) begin
      rdata_reg <= {23'd0, grouped_reg[cfg_die], 3'd0, group_reg[cfg_die]};
    end else if (member_read_reg) begin
      rdata_reg <= {22'd0, member_entry[8:7], 1'b0, member_entry[6:0]};
    end
  end

  assign cfg_ready = ready_reg && !rst;
  assign cfg_error = error_reg;
  assign cfg_rdata = (write_reg || error_reg) ? 32'd0 : rdata_reg;

  // member table, one RAM per member position
  // An entry is {parity, valid, die, channel}.
  wire [ENTRY_W-1:0] entry_wdata = {wdata_reg[9:8], wdata_reg[6:0]};

  generate
    genvar m;
    for (m = 0; m < MEMBERS; m = m + 1) begin : g_member
      erf_ram_sp #(
          .DEPTH(32),
          .WIDTH(ENTRY_W)
      ) u_entries (
          .clk  (clk),
          .en   (!rst && (row_en || (member_go && (cfg_member == m)))),
          .we   (!row_en && write_reg),
          .addr (row_en ? row_group : cfg_group),
          .wdata(entry_wdata),
          .rdata(row_data[m*ENTRY_W+:ENTRY_W])
      );

      assign row_entry[m] = row_data[m*ENTRY_W+:ENTRY_W];
    end
    for (m = MEMBERS; m < SLOTS; m = m + 1) begin : g_none
      assign row_entry[m] = {ENTRY_W{1'b0}};
    end
  endgenerate

endmodule
