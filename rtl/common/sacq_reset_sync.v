module sacq_reset_sync #(
    parameter STAGES = 2
) (
    input  wire clk,
    input  wire arst_n,
    output wire rst_n
);

  // the one asynchronous reset in the design; the async fifo memory has no reset at all
  reg [STAGES-1:0] stage_reg;

  always @(posedge clk or negedge arst_n) begin
    if (!arst_n) begin
      stage_reg <= {STAGES{1'b0}};
    end else begin
      stage_reg <= {stage_reg[STAGES-2:0], 1'b1};
    end
  end

  assign rst_n = stage_reg[STAGES-1];

endmodule
