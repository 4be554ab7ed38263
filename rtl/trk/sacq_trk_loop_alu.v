module sacq_trk_loop_alu (
    input  wire        fe_gclk,
    input  wire        fe_rst_n,
    input  wire        issue,
    input  wire        first,
    input  wire        negate,
    input  wire [ 4:0] shift,
    input  wire [24:0] a,
    input  wire [17:0] b,
    output wire [57:0] sum
);

  localparam integer A_W = 25;
  localparam integer B_W = 18;
  localparam integer PRODUCT_W = A_W + B_W;
  localparam integer SHIFT_W = 5;
  localparam integer SUM_W = 58;

  // operands
  reg                valid_reg;
  reg                first_reg;
  reg                negate_reg;
  reg [ SHIFT_W-1:0] shift_reg;
  reg [     A_W-1:0] a_reg;
  reg [     B_W-1:0] b_reg;

  always @(posedge fe_gclk) begin
    if (!fe_rst_n) begin
      valid_reg <= 1'b0;
    end else begin
      valid_reg <= issue;
    end
  end

  always @(posedge fe_gclk) begin
    if (issue) begin
      first_reg  <= first;
      negate_reg <= negate;
      shift_reg  <= shift;
      a_reg      <= a;
      b_reg      <= b;
    end
  end

  // product and accumulation
  wire signed [PRODUCT_W-1:0] product = $signed(a_reg) * $signed(b_reg);
  wire signed [SUM_W-1:0] product_wide = {{(SUM_W - PRODUCT_W) {product[PRODUCT_W-1]}}, product};
  wire signed [SUM_W-1:0] term = product_wide <<< shift_reg;
  reg  signed [SUM_W-1:0] sum_reg;
  wire signed [SUM_W-1:0] base = first_reg ? {SUM_W{1'b0}} : sum_reg;

  always @(posedge fe_gclk) begin
    if (valid_reg) begin
      sum_reg <= negate_reg ? base - term : base + term;
    end
  end

  assign sum = sum_reg;

endmodule
