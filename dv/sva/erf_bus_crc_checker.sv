// Checker for erf_crc32c: a result only three cycles after a last word that no reset or flush cut short
module erf_bus_crc_checker (
    input logic clk,
    input logic rst,
    input logic flush,
    input logic in_valid,
    input logic in_last,
    input logic crc_valid
);

  logic quiet;
  assign quiet = !rst && !flush;

  assert property (@(posedge clk) disable iff (rst) crc_valid |->
                   $past(in_valid && in_last && quiet, 3) && $past(quiet, 2) && $past(quiet, 1))
  else $error("erf_crc32c: result without a last word three cycles before");

endmodule

bind erf_crc32c erf_bus_crc_checker u_erf_bus_crc_checker (
    .clk      (clk),
    .rst      (rst),
    .flush    (flush),
    .in_valid (in_valid),
    .in_last  (in_last),
    .crc_valid(crc_valid)
);
