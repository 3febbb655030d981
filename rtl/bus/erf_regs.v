// APB4 register block and table-window decoder.
// An access is decoded in its first access-phase cycle. A register access answers with PREADY one cycle later, so every
// access has one wait state. A table or statistics access is sent to the owning unit as a one-cycle cfg request, and
// PREADY follows the cycle after the unit's cfg_ready. Writes with a partial PSTRB, writes to read-only registers
// and unmapped addresses answer PSLVERR without reaching any unit.

`include "erf_defs.vh"

// PPROT is an input that the block ignores.
// verilog_format: off
`pragma diagnostic push
`pragma diagnostic ignore="-Wunused-port"
// verilog_format: on

module erf_regs #(
    parameter CIRC       = 256,
    parameter CONTEXTS   = 32,
    parameter SOFT_BITS  = 3,
    parameter STRIPE_MAX = 31
) (
    input wire clk,
    input wire rst,
    input wire rst_por,

    // APB4 slave
    input  wire        s_apb_psel,
    input  wire        s_apb_penable,
    input  wire        s_apb_pwrite,
    // bits 1:0 of PADDR are ignored
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [15:0] s_apb_paddr,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [31:0] s_apb_pwdata,
    input  wire [ 3:0] s_apb_pstrb,
    // PPROT carries no meaning for this block
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [ 2:0] s_apb_pprot,
    /* verilator lint_on UNUSEDSIGNAL */
    output wire [31:0] s_apb_prdata,
    output wire        s_apb_pready,
    output wire        s_apb_pslverr,

    // configuration bus
    output wire        cfg_write,
    output wire [13:0] cfg_addr,
    output wire [31:0] cfg_wdata,
    output wire        cfg_valid_flow,
    output wire        cfg_valid_llr,
    output wire        cfg_valid_cal,
    output wire        cfg_valid_dec,
    output wire        cfg_valid_stats,
    output wire        cfg_valid_raid,
    input  wire        cfg_ready_flow,
    input  wire        cfg_ready_llr,
    input  wire        cfg_ready_cal,
    input  wire        cfg_ready_dec,
    input  wire        cfg_ready_stats,
    input  wire        cfg_ready_raid,
    input  wire [31:0] cfg_rdata_flow,
    input  wire [31:0] cfg_rdata_llr,
    input  wire [31:0] cfg_rdata_cal,
    input  wire [31:0] cfg_rdata_dec,
    input  wire [31:0] cfg_rdata_stats,
    input  wire [31:0] cfg_rdata_raid,
    input  wire        cfg_error_flow,
    input  wire        cfg_error_llr,
    input  wire        cfg_error_cal,
    input  wire        cfg_error_dec,
    input  wire        cfg_error_stats,
    input  wire        cfg_error_raid,

    // settings
    output wire                       ctrl_enable,
    output wire [                7:0] table_valid,
    output wire [               95:0] cap,
    output wire [               15:0] erased_limit,
    output wire [               15:0] zero_limit,
    output wire [               15:0] synd_limit,
    output wire [`ERF_DEC_MODE_W-1:0] dec_mode,
    output wire [               15:0] flat_limit,
    output wire [               23:0] quarantine_time,
    output wire                       quar_clear,
    output wire                       abort_valid,
    output wire [               15:0] abort_tag,

    // errors and status
    input  wire        err_stale_tag,
    input  wire [ 5:0] err_set_flow,
    input  wire [ 5:0] err_set_axi,
    input  wire [ 7:0] busy_contexts,
    input  wire        flow_idle,
    input  wire        dec_busy,
    input  wire        writer_idle,
    input  wire        guard_active,
    input  wire        quarantine_active,
    input  wire [31:0] cycle_count,
    output wire        irq
);

  localparam CAP_W = 6;
  localparam ERR_W = 6;

  // register word offsets, PADDR[9:2]
  localparam [7:0] REG_ID = 8'h00;
  localparam [7:0] REG_CONFIG = 8'h01;
  localparam [7:0] REG_CTRL = 8'h02;
  localparam [7:0] REG_TABLE_VALID = 8'h03;
  localparam [7:0] REG_STATUS = 8'h04;
  localparam [7:0] REG_ERR_CAUSE = 8'h05;
  localparam [7:0] REG_ERR_MASK = 8'h06;
  localparam [7:0] REG_ABORT = 8'h07;
  localparam [7:0] REG_QUARANTINE = 8'h08;
  localparam [7:0] REG_QUAR_CLEAR = 8'h09;
  localparam [7:0] REG_ERASED_LIMIT = 8'h0A;
  localparam [7:0] REG_ZERO_LIMIT = 8'h0B;
  localparam [7:0] REG_SYND_LIMIT = 8'h0C;
  localparam [7:0] REG_DEC_OFFSET = 8'h0D;
  localparam [7:0] REG_FLAT_LIMIT = 8'h0E;
  localparam [7:0] REG_CYCLE = 8'h0F;
  localparam [7:0] REG_CAP_FIRST = 8'h10;
  localparam [7:0] REG_CAP_LAST = 8'h1F;

  localparam [23:0] ID_IDENTIFIER = 24'h455246;
  localparam [3:0] ID_MAJOR = 4'd1;
  localparam [3:0] ID_MINOR = 4'd0;
  localparam [31:0] ID_VALUE = {ID_IDENTIFIER, ID_MAJOR, ID_MINOR};
  localparam [23:0] QUARANTINE_RESET = 24'h010000;
  localparam [15:0] LIMIT_RESET = 16'h0200;
  localparam [15:0] SYND_RESET = 16'hFFFF;
  localparam [`ERF_DEC_MODE_W-1:0] DEC_MODE_RESET = 4'b0001;
  localparam DEC_SCALE_BIT = 4;
  localparam DEC_FINE_BIT = 5;
  localparam [CAP_W-1:0] CAP_RESET = 6'd4;

  localparam integer CONFIG_INT = CIRC + (CONTEXTS << 10) + (SOFT_BITS << 16) + (STRIPE_MAX << 18);
  localparam [31:0] CONFIG_VALUE = CONFIG_INT[31:0];

  localparam [15:0] WIN_STATS = 16'h0100;
  localparam [15:0] WIN_STATS_END = 16'h0200;
  localparam [15:0] WIN_BIAS_END = 16'h0C00;
  localparam [15:0] WIN_STRIPE_END = 16'h6000;
  localparam [15:0] WIN_DEFECT_END = 16'hC000;

  // access targets
  localparam [2:0] TARGET_REGS = 3'd0;
  localparam [2:0] TARGET_FLOW = 3'd1;
  localparam [2:0] TARGET_LLR = 3'd2;
  localparam [2:0] TARGET_CAL = 3'd3;
  localparam [2:0] TARGET_DEC = 3'd4;
  localparam [2:0] TARGET_NONE = 3'd5;
  localparam [2:0] TARGET_STATS = 3'd6;
  localparam [2:0] TARGET_RAID = 3'd7;

  // access states
  localparam [1:0] ST_IDLE = 2'd0;
  localparam [1:0] ST_UNIT = 2'd1;
  localparam [1:0] ST_RESP = 2'd2;

  reg [1:0] state_reg;
  reg [2:0] target_reg;
  reg pready_reg;
  reg pslverr_reg;
  reg [31:0] prdata_reg;

  reg cfg_write_reg;
  reg [13:0] cfg_addr_reg;
  reg [31:0] cfg_wdata_reg;
  reg cfg_valid_flow_reg;
  reg cfg_valid_llr_reg;
  reg cfg_valid_cal_reg;
  reg cfg_valid_dec_reg;
  reg cfg_valid_stats_reg;
  reg cfg_valid_raid_reg;

  reg ctrl_enable_reg;
  reg [7:0] table_valid_reg;
  reg [ERR_W-1:0] err_cause_reg;
  reg [ERR_W-1:0] err_mask_reg;
  reg [23:0] quarantine_reg;
  reg [15:0] erased_limit_reg;
  reg [15:0] zero_limit_reg;
  reg [15:0] synd_limit_reg;
  reg [`ERF_DEC_MODE_W-1:0] dec_mode_reg;
  reg [15:0] flat_limit_reg;
  reg [CAP_W-1:0] cap_reg[0:15];
  reg abort_valid_reg;
  reg [15:0] abort_tag_reg;
  reg quar_clear_reg;
  reg irq_reg;

  // address decode
  wire access_start = s_apb_psel && s_apb_penable && (state_reg == ST_IDLE) && !rst;
  wire strobe_bad = s_apb_pwrite && (s_apb_pstrb != 4'hF);
  wire [15:2] address = s_apb_paddr[15:2];
  wire [7:0] reg_index = address[9:2];
  wire is_cap = (address[15:10] == 6'd0) && (reg_index >= REG_CAP_FIRST) && (reg_index <= REG_CAP_LAST);
  wire [3:0] cap_index = reg_index[3:0];

  // window owners
  wire [15:0] byte_address = {address, 2'b00};
  reg [2:0] target;
  always @* begin
    if ((byte_address >= WIN_STATS) && (byte_address < WIN_STATS_END)) begin
      target = TARGET_STATS;
    end else if (byte_address < `ERF_WIN_PROGRAMS) begin
      target = TARGET_REGS;
    end else if (byte_address < `ERF_WIN_LLR) begin
      target = TARGET_FLOW;
    end else if (byte_address < `ERF_WIN_BIAS) begin
      target = TARGET_LLR;
    end else if (byte_address < WIN_BIAS_END) begin
      target = TARGET_CAL;
    end else if (byte_address < `ERF_WIN_RETRY) begin
      target = TARGET_NONE;
    end else if (byte_address < `ERF_WIN_CODE_P1) begin
      target = TARGET_FLOW;
    end else if (byte_address < `ERF_WIN_STRIPE) begin
      target = TARGET_DEC;
    end else if (byte_address < WIN_STRIPE_END) begin
      target = TARGET_RAID;
    end else if (byte_address < `ERF_WIN_DEFECT) begin
      target = TARGET_NONE;
    end else if (byte_address < WIN_DEFECT_END) begin
      target = TARGET_LLR;
    end else begin
      target = TARGET_NONE;
    end
  end

  // register read and write decode
  reg reg_mapped;
  reg reg_writable;
  reg [31:0] reg_rdata;
  always @* begin
    reg_mapped = 1'b1;
    reg_writable = 1'b1;
    reg_rdata = 32'd0;
    if (is_cap) begin
      reg_rdata[CAP_W-1:0] = cap_reg[cap_index];
    end else begin
      case (reg_index)
        REG_ID: begin
          reg_rdata = ID_VALUE;
          reg_writable = 1'b0;
        end
        REG_CONFIG: begin
          reg_rdata = CONFIG_VALUE;
          reg_writable = 1'b0;
        end
        REG_CTRL: reg_rdata[0] = ctrl_enable_reg;
        REG_TABLE_VALID: reg_rdata[7:0] = table_valid_reg;
        REG_STATUS: begin
          reg_rdata[0] = flow_idle && !dec_busy && writer_idle;
          reg_rdata[1] = quarantine_active;
          reg_rdata[2] = guard_active;
          reg_rdata[15:8] = busy_contexts;
          reg_writable = 1'b0;
        end
        REG_ERR_CAUSE: reg_rdata[ERR_W-1:0] = err_cause_reg;
        REG_ERR_MASK: reg_rdata[ERR_W-1:0] = err_mask_reg;
        REG_ABORT: reg_rdata = 32'd0;
        REG_QUARANTINE: reg_rdata[23:0] = quarantine_reg;
        REG_QUAR_CLEAR: reg_rdata = 32'd0;
        REG_ERASED_LIMIT: reg_rdata[15:0] = erased_limit_reg;
        REG_ZERO_LIMIT: reg_rdata[15:0] = zero_limit_reg;
        REG_SYND_LIMIT: reg_rdata[15:0] = synd_limit_reg;
        REG_DEC_OFFSET: begin
          reg_rdata[1:0] = dec_mode_reg[`ERF_DEC_MODE_OFFSET];
          reg_rdata[DEC_SCALE_BIT] = dec_mode_reg[`ERF_DEC_MODE_SCALE];
          reg_rdata[DEC_FINE_BIT] = dec_mode_reg[`ERF_DEC_MODE_FINE];
        end
        REG_FLAT_LIMIT: reg_rdata[15:0] = flat_limit_reg;
        REG_CYCLE: begin
          reg_rdata = cycle_count;
          reg_writable = 1'b0;
        end
        default: begin
          reg_mapped   = 1'b0;
          reg_writable = 1'b0;
        end
      endcase
    end
  end

  wire reg_error = !reg_mapped || strobe_bad || (s_apb_pwrite && !reg_writable);
  wire reg_write = access_start && (target == TARGET_REGS) && s_apb_pwrite && !reg_error;
  wire unit_start = access_start && (target != TARGET_REGS) && (target != TARGET_NONE) && !strobe_bad;

  // answer of the selected unit
  reg unit_ready;
  reg [31:0] unit_rdata;
  reg unit_error;
  always @* begin
    case (target_reg)
      TARGET_FLOW: begin
        unit_ready = cfg_ready_flow;
        unit_rdata = cfg_rdata_flow;
        unit_error = cfg_error_flow;
      end
      TARGET_LLR: begin
        unit_ready = cfg_ready_llr;
        unit_rdata = cfg_rdata_llr;
        unit_error = cfg_error_llr;
      end
      TARGET_CAL: begin
        unit_ready = cfg_ready_cal;
        unit_rdata = cfg_rdata_cal;
        unit_error = cfg_error_cal;
      end
      TARGET_STATS: begin
        unit_ready = cfg_ready_stats;
        unit_rdata = cfg_rdata_stats;
        unit_error = cfg_error_stats;
      end
      TARGET_RAID: begin
        unit_ready = cfg_ready_raid;
        unit_rdata = cfg_rdata_raid;
        unit_error = cfg_error_raid;
      end
      default: begin
        unit_ready = cfg_ready_dec;
        unit_rdata = cfg_rdata_dec;
        unit_error = cfg_error_dec;
      end
    endcase
  end

  wire unit_done = (state_reg == ST_UNIT) && unit_ready;

  // access sequence
  always @(posedge clk) begin
    if (rst) begin
      state_reg <= ST_IDLE;
      target_reg <= TARGET_REGS;
      pready_reg <= 1'b0;
      pslverr_reg <= 1'b0;
      prdata_reg <= 32'd0;
      cfg_valid_flow_reg <= 1'b0;
      cfg_valid_llr_reg <= 1'b0;
      cfg_valid_cal_reg <= 1'b0;
      cfg_valid_dec_reg <= 1'b0;
      cfg_valid_stats_reg <= 1'b0;
      cfg_valid_raid_reg <= 1'b0;
    end else begin
      cfg_valid_flow_reg <= 1'b0;
      cfg_valid_llr_reg <= 1'b0;
      cfg_valid_cal_reg <= 1'b0;
      cfg_valid_dec_reg <= 1'b0;
      cfg_valid_stats_reg <= 1'b0;
      cfg_valid_raid_reg <= 1'b0;
      pready_reg <= 1'b0;
      pslverr_reg <= 1'b0;
      case (state_reg)
        ST_IDLE: begin
          if (access_start) begin
            target_reg <= target;
            if (unit_start) begin
              state_reg <= ST_UNIT;
              cfg_valid_flow_reg <= (target == TARGET_FLOW);
              cfg_valid_llr_reg <= (target == TARGET_LLR);
              cfg_valid_cal_reg <= (target == TARGET_CAL);
              cfg_valid_dec_reg <= (target == TARGET_DEC);
              cfg_valid_stats_reg <= (target == TARGET_STATS);
              cfg_valid_raid_reg <= (target == TARGET_RAID);
            end else begin
              state_reg  <= ST_RESP;
              pready_reg <= 1'b1;
              if (target == TARGET_REGS) begin
                pslverr_reg <= reg_error;
                prdata_reg  <= (s_apb_pwrite || reg_error) ? 32'd0 : reg_rdata;
              end else begin
                pslverr_reg <= 1'b1;
                prdata_reg  <= 32'd0;
              end
            end
          end
        end
        ST_UNIT: begin
          if (unit_ready) begin
            state_reg   <= ST_RESP;
            pready_reg  <= 1'b1;
            pslverr_reg <= unit_error;
            prdata_reg  <= (cfg_write_reg || unit_error) ? 32'd0 : unit_rdata;
          end
        end
        default: begin
          state_reg <= ST_IDLE;
        end
      endcase
    end
  end

  // request held for the unit
  always @(posedge clk) begin
    if (rst) begin
      cfg_write_reg <= 1'b0;
      cfg_addr_reg  <= 14'd0;
      cfg_wdata_reg <= 32'd0;
    end else if (unit_start) begin
      cfg_write_reg <= s_apb_pwrite;
      cfg_addr_reg  <= address[15:2];
      cfg_wdata_reg <= s_apb_pwdata;
    end
  end

  // quarantine time
  // The tag quarantine outlives rst, so its length does too. Only rst_por brings back the reset value.
  always @(posedge clk) begin
    if (rst_por) begin
      quarantine_reg <= QUARANTINE_RESET;
    end else if (reg_write && !rst && (reg_index == REG_QUARANTINE)) begin
      quarantine_reg <= s_apb_pwdata[23:0];
    end
  end

  // control and limit registers
  always @(posedge clk) begin
    if (rst) begin
      ctrl_enable_reg <= 1'b0;
      table_valid_reg <= 8'd0;
      err_mask_reg <= {ERR_W{1'b0}};
      erased_limit_reg <= LIMIT_RESET;
      zero_limit_reg <= LIMIT_RESET;
      synd_limit_reg <= SYND_RESET;
      dec_mode_reg <= DEC_MODE_RESET;
      flat_limit_reg <= 16'd0;
    end else begin
      if (reg_write) begin
        case (reg_index)
          REG_CTRL: ctrl_enable_reg <= s_apb_pwdata[0];
          REG_TABLE_VALID: table_valid_reg <= s_apb_pwdata[7:0];
          REG_ERR_MASK: err_mask_reg <= s_apb_pwdata[ERR_W-1:0];
          REG_ERASED_LIMIT: erased_limit_reg <= s_apb_pwdata[15:0];
          REG_ZERO_LIMIT: zero_limit_reg <= s_apb_pwdata[15:0];
          REG_SYND_LIMIT: synd_limit_reg <= s_apb_pwdata[15:0];
          REG_DEC_OFFSET: begin
            dec_mode_reg <= {s_apb_pwdata[DEC_FINE_BIT], s_apb_pwdata[DEC_SCALE_BIT], s_apb_pwdata[1:0]};
          end
          REG_FLAT_LIMIT: flat_limit_reg <= s_apb_pwdata[15:0];
          default: ;
        endcase
      end

      // A code-table write that the decoder accepted invalidates the code. A refused one changes nothing.
      if (unit_done && (target_reg == TARGET_DEC) && cfg_write_reg && !unit_error) begin
        table_valid_reg[0] <= 1'b0;
      end
    end
  end

  // channel caps
  integer channel;
  always @(posedge clk) begin
    for (channel = 0; channel < 16; channel = channel + 1) begin
      if (rst) begin
        cap_reg[channel] <= CAP_RESET;
      end else if (reg_write && is_cap && (cap_index == channel[3:0])) begin
        cap_reg[channel] <= s_apb_pwdata[CAP_W-1:0];
      end
    end
  end

  genvar c;
  generate
    for (c = 0; c < 16; c = c + 1) begin : g_cap
      assign cap[c*CAP_W+:CAP_W] = cap_reg[c];
    end
  endgenerate

  // error causes, set wins over clear
  wire [ERR_W-1:0] err_set = {{(ERR_W - 1) {1'b0}}, err_stale_tag} | err_set_flow | err_set_axi;
  wire [ERR_W-1:0] err_clear = (reg_write && (reg_index == REG_ERR_CAUSE)) ? s_apb_pwdata[ERR_W-1:0] : {ERR_W{1'b0}};

  always @(posedge clk) begin
    if (rst) begin
      err_cause_reg <= {ERR_W{1'b0}};
      irq_reg <= 1'b0;
    end else begin
      err_cause_reg <= (err_cause_reg & ~err_clear) | err_set;
      irq_reg <= |(err_cause_reg & err_mask_reg);
    end
  end

  // command pulses
  always @(posedge clk) begin
    if (rst) begin
      abort_valid_reg <= 1'b0;
      abort_tag_reg   <= 16'd0;
      quar_clear_reg  <= 1'b0;
    end else begin
      abort_valid_reg <= reg_write && (reg_index == REG_ABORT);
      quar_clear_reg  <= reg_write && (reg_index == REG_QUAR_CLEAR) && s_apb_pwdata[0];
      if (reg_write && (reg_index == REG_ABORT)) begin
        abort_tag_reg <= s_apb_pwdata[15:0];
      end
    end
  end

  // outputs, forced low while rst is asserted
  assign s_apb_pready = pready_reg && !rst;
  assign s_apb_pslverr = pslverr_reg && !rst;
  assign s_apb_prdata = prdata_reg;

  assign cfg_write = cfg_write_reg;
  assign cfg_addr = cfg_addr_reg;
  assign cfg_wdata = cfg_wdata_reg;
  assign cfg_valid_flow = cfg_valid_flow_reg && !rst;
  assign cfg_valid_llr = cfg_valid_llr_reg && !rst;
  assign cfg_valid_cal = cfg_valid_cal_reg && !rst;
  assign cfg_valid_dec = cfg_valid_dec_reg && !rst;
  assign cfg_valid_stats = cfg_valid_stats_reg && !rst;
  assign cfg_valid_raid = cfg_valid_raid_reg && !rst;

  assign ctrl_enable = ctrl_enable_reg;
  assign table_valid = table_valid_reg;
  assign erased_limit = erased_limit_reg;
  assign zero_limit = zero_limit_reg;
  assign synd_limit = synd_limit_reg;
  assign dec_mode = dec_mode_reg;
  assign flat_limit = flat_limit_reg;
  assign quarantine_time = quarantine_reg;
  assign quar_clear = quar_clear_reg && !rst;
  assign abort_valid = abort_valid_reg && !rst;
  assign abort_tag = abort_tag_reg;
  assign irq = irq_reg && !rst;

endmodule

// verilog_format: off
`pragma diagnostic pop
// verilog_format: on
