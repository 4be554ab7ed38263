module sacq_regs_checker #(
    parameter LEVEL_W = 6
) (
    input wire               clk,
    input wire               rst_n,
    input wire               result_low_valid,
    input wire               result_low_ready,
    input wire [LEVEL_W-1:0] result_level,
    input wire               result_high_valid,
    input wire               result_high_ready,
    input wire [LEVEL_W-1:0] result_high_level
);

  // the two parts of the result FIFO
  a_result_parts_together :
  assert property (@(posedge clk) disable iff (!rst_n)
      result_low_valid == result_high_valid && result_low_ready == result_high_ready &&
      result_level == result_high_level)
  else
    $error(
        "result FIFO parts differ: valid %b %b, ready %b %b, level %0d %0d",
        result_low_valid,
        result_high_valid,
        result_low_ready,
        result_high_ready,
        result_level,
        result_high_level
    );

endmodule

bind sacq_regs sacq_regs_checker #(
    .LEVEL_W(RESULT_LEVEL_W)
) u_regs_checker (
    .clk              (clk),
    .rst_n            (rst_n),
    .result_low_valid (result_low_valid),
    .result_low_ready (result_low_ready),
    .result_level     (result_level),
    .result_high_valid(result_high_valid),
    .result_high_ready(result_high_ready),
    .result_high_level(result_high_level)
);
