module sacq_trk_cordic (
    input  wire        fe_gclk,
    input  wire        fe_rst_n,
    input  wire        start,
    input  wire        divide,
    input  wire [23:0] x_in,
    input  wire [23:0] y_in,
    output wire        done,
    output wire [23:0] magnitude,
    output wire [16:0] angle
);

  `include "sacq_trk_defs.vh"

  localparam integer Y_W = 32;
  localparam integer STEP_COUNT_W = 4;
  localparam integer VECTOR_LAST_STEP = CORDIC_STEPS - 1;
  localparam integer DIVIDE_LAST_STEP = DIVIDE_STEPS - 1;
  localparam [STEP_COUNT_W-1:0] VECTOR_LAST = VECTOR_LAST_STEP[STEP_COUNT_W-1:0];
  localparam [STEP_COUNT_W-1:0] DIVIDE_LAST = DIVIDE_LAST_STEP[STEP_COUNT_W-1:0];
  localparam [ANGLE_W-1:0] TURN_QUARTER = QUARTER_TURN[ANGLE_W-1:0];
  localparam [ANGLE_W-1:0] ANGLE_ONE = {{(ANGLE_W - 1) {1'b0}}, 1'b1};

  // control
  reg                    run_reg;
  reg                    divide_reg;
  reg                    zero_reg;
  reg                    done_reg;
  reg [STEP_COUNT_W-1:0] step_reg;
  wire step_last = (step_reg == (divide_reg ? DIVIDE_LAST : VECTOR_LAST));

  always @(posedge fe_gclk) begin
    if (!fe_rst_n) begin
      run_reg  <= 1'b0;
      done_reg <= 1'b0;
      step_reg <= {STEP_COUNT_W{1'b0}};
    end else begin
      done_reg <= run_reg && step_last;
      if (start) begin
        run_reg  <= 1'b1;
        step_reg <= {STEP_COUNT_W{1'b0}};
      end else if (run_reg) begin
        step_reg <= step_reg + 1'b1;
        if (step_last) begin
          run_reg <= 1'b0;
        end
      end
    end
  end

  // arctangent table, 2^-16 cycle
  reg [ANGLE_W-1:0] arctangent;

  always @(*) begin
    case (step_reg)
      4'd0: arctangent = 17'd8192;
      4'd1: arctangent = 17'd4836;
      4'd2: arctangent = 17'd2555;
      4'd3: arctangent = 17'd1297;
      4'd4: arctangent = 17'd651;
      4'd5: arctangent = 17'd326;
      4'd6: arctangent = 17'd163;
      4'd7: arctangent = 17'd81;
      4'd8: arctangent = 17'd41;
      4'd9: arctangent = 17'd20;
      4'd10: arctangent = 17'd10;
      4'd11: arctangent = 17'd5;
      4'd12: arctangent = 17'd3;
      4'd13: arctangent = 17'd1;
      default: arctangent = {ANGLE_W{1'b0}};
    endcase
  end

  // quarter-turn pre-rotation and the zero vector
  wire signed [CORDIC_W-1:0] x_start = x_in;
  wire signed [CORDIC_W-1:0] y_start = y_in;
  wire x_negative = x_start[CORDIC_W-1];
  wire y_negative = y_start[CORDIC_W-1];
  wire start_zero = divide ? (x_start == {CORDIC_W{1'b0}}) :
      (x_start == {CORDIC_W{1'b0}}) && (y_start == {CORDIC_W{1'b0}});
  reg signed [CORDIC_W-1:0] x_load;
  reg signed [CORDIC_W-1:0] y_load;
  reg [ANGLE_W-1:0] z_load;

  always @(*) begin
    x_load = x_start;
    y_load = y_start;
    z_load = {ANGLE_W{1'b0}};
    if (!divide && x_negative) begin
      if (!y_negative) begin
        x_load = y_start;
        y_load = -x_start;
        z_load = TURN_QUARTER;
      end else begin
        x_load = -y_start;
        y_load = x_start;
        z_load = -TURN_QUARTER;
      end
    end
  end

  // rotation steps
  reg signed [CORDIC_W-1:0] x_reg;
  reg signed [     Y_W-1:0] y_reg;
  reg        [ ANGLE_W-1:0] z_reg;

  wire signed [CORDIC_W-1:0] x_shift = x_reg >>> step_reg;
  // the vector mode keeps y within x's width, so the high bits of the shift are not read
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [Y_W-1:0] y_shift = y_reg >>> step_reg;
  /* verilator lint_on UNUSEDSIGNAL */
  wire signed [Y_W-1:0] x_shift_wide = {{(Y_W - CORDIC_W) {x_shift[CORDIC_W-1]}}, x_shift};
  wire y_negative_now = y_reg[Y_W-1];
  wire [ANGLE_W-1:0] divide_weight = ANGLE_ONE << (DIVIDE_LAST - step_reg);
  wire [ANGLE_W-1:0] z_weight = divide_reg ? divide_weight : arctangent;

  always @(posedge fe_gclk) begin
    if (start) begin
      divide_reg <= divide;
      zero_reg   <= start_zero;
      x_reg      <= x_load;
      y_reg      <= {{(Y_W - CORDIC_W) {y_load[CORDIC_W-1]}}, y_load};
      z_reg      <= z_load;
    end else if (run_reg) begin
      if (!y_negative_now) begin
        y_reg <= y_reg - x_shift_wide;
        z_reg <= z_reg + z_weight;
        if (!divide_reg) begin
          x_reg <= x_reg + y_shift[CORDIC_W-1:0];
        end
      end else begin
        y_reg <= y_reg + x_shift_wide;
        z_reg <= z_reg - z_weight;
        if (!divide_reg) begin
          x_reg <= x_reg - y_shift[CORDIC_W-1:0];
        end
      end
    end
  end

  assign done = done_reg;
  assign magnitude = zero_reg ? {CORDIC_W{1'b0}} : x_reg;
  assign angle = zero_reg ? {ANGLE_W{1'b0}} : z_reg;

endmodule
