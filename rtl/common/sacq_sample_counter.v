module sacq_sample_counter (
    input  wire        fe_clk,
    input  wire        fe_rst_n,
    output wire [63:0] count
);

  localparam integer COUNT_W = 64;

  reg [COUNT_W-1:0] count_reg;

  always @(posedge fe_clk) begin
    if (!fe_rst_n) begin
      count_reg <= {COUNT_W{1'b0}};
    end else begin
      count_reg <= count_reg + 1'b1;
    end
  end

  assign count = count_reg;

endmodule
