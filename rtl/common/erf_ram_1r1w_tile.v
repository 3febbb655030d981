// One ASAP7 register-file macro, picked by KIND from the table in erf_asap7_rf_shapes.vh
module erf_ram_1r1w_tile #(
    parameter KIND   = 0,
    parameter ADDR_W = 7,
    parameter DATA_W = 64
) (
    input wire clk,
    input wire rd_en,
    input wire [ADDR_W-1:0] rd_addr,
    output wire [DATA_W-1:0] rd_data,
    input wire wr_en,
    input wire [ADDR_W-1:0] wr_addr,
    input wire [DATA_W-1:0] wr_data
);

  generate
    case (KIND)
      0: begin : g_fakeregfile_128x64
        fakeregfile_128x64 u_macro (
            .rclk     (clk),
            .ren_in   (rd_en),
            .raddr_in (rd_addr),
            .rdata_out(rd_data),
            .wclk     (clk),
            .wen_in   (wr_en),
            .waddr_in (wr_addr),
            .wdata_in (wr_data),
            .wmask_in ({DATA_W{1'b1}})
        );
      end
      1: begin : g_fakeregfile_32x46
        fakeregfile_32x46 u_macro (
            .rclk     (clk),
            .ren_in   (rd_en),
            .raddr_in (rd_addr),
            .rdata_out(rd_data),
            .wclk     (clk),
            .wen_in   (wr_en),
            .waddr_in (wr_addr),
            .wdata_in (wr_data),
            .wmask_in ({DATA_W{1'b1}})
        );
      end
      default:
      begin : g_fakeregfile_64x64
        fakeregfile_64x64 u_macro (
            .rclk     (clk),
            .ren_in   (rd_en),
            .raddr_in (rd_addr),
            .rdata_out(rd_data),
            .wclk     (clk),
            .wen_in   (wr_en),
            .waddr_in (wr_addr),
            .wdata_in (wr_data),
            .wmask_in ({DATA_W{1'b1}})
        );
      end
    endcase
  endgenerate

endmodule
