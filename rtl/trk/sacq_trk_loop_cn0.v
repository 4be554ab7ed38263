module sacq_trk_loop_cn0 (
    fe_gclk,
    state,
    step,
    cn0_cfg,
    ip,
    sum,
    s1,
    s2,
    cn0_count,
    alu_issue,
    alu_first,
    alu_shift,
    alu_a,
    alu_b,
    estimate,
    sums_write,
    s1_next,
    s2_next,
    cn0_count_next,
    cn0_write,
    cn0_next
);

  `include "sacq_trk_defs.vh"
  `include "sacq_trk_loop_defs.vh"

  localparam integer LOG_W = 56;
  localparam integer DEN_W = LOG_W + 1;
  localparam integer EXPONENT_W = 6;
  localparam integer MANTISSA_W = 18;
  localparam integer CN0_SUM_W = 32;
  localparam integer HALF_S1_W = CN0_S1_W / 2;
  localparam [A_W-1:0] LOG_CONSTANT = LOG2_DB[A_W-1:0];
  localparam [3:0] LOG_LOW = CN0_LOG_MIN[3:0];
  localparam [3:0] LOG_HIGH = CN0_LOG_MAX[3:0];
  localparam [CN0_W-1:0] CN0_FULL = CN0_MAX[CN0_W-1:0];
  localparam integer INDEX_W = 8;
  localparam integer INDEX_TOP = (1 << INDEX_W) - 1;
  localparam [INDEX_W-1:0] INDEX_LAST = INDEX_TOP[INDEX_W-1:0];
  localparam integer CN0_DONE_STEP = 10;

  input wire fe_gclk;
  input wire [STATE_CODE_W-1:0] state;
  input wire [STEP_COUNT_W-1:0] step;
  input wire [TRK_DATA_W-1:0] cn0_cfg;
  input wire [ACC_W-1:0] ip;
  // the estimate reads the accumulator below its top bit
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [SUM_W-1:0] sum;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [CN0_S1_W-1:0] s1;
  input wire [CN0_S2_W-1:0] s2;
  input wire [COUNT_CN0_W-1:0] cn0_count;
  output reg alu_issue;
  output reg alu_first;
  output reg [SHIFT_W-1:0] alu_shift;
  output reg [A_W-1:0] alu_a;
  output reg [B_W-1:0] alu_b;
  output wire estimate;
  output wire sums_write;
  output wire [CN0_S1_W-1:0] s1_next;
  output wire [CN0_S2_W-1:0] s2_next;
  output wire [COUNT_CN0_W-1:0] cn0_count_next;
  output wire cn0_write;
  output reg [CN0_W-1:0] cn0_next;

  // the log field's top bits carry nothing for the loop
  /* verilator lint_off UNUSEDSIGNAL */
  wire [11:0] unused_log = cn0_cfg[15:4];
  /* verilator lint_on UNUSEDSIGNAL */
  wire [3:0] cn0_log = (cn0_cfg[3:0] < LOG_LOW) ? LOG_LOW :
      (cn0_cfg[3:0] > LOG_HIGH) ? LOG_HIGH : cn0_cfg[3:0];
  wire [15:0] cn0_offset = cn0_cfg[31:16];
  wire update = (state == ST_UPDATE);
  wire clear = (state == ST_CN0) && (step == CN0_DONE_STEP[STEP_COUNT_W-1:0]);

  // sums over the estimation period
  wire ip_negative = ip[ACC_W-1];
  wire [ACC_W-1:0] ip_magnitude = ip_negative ? -ip : ip;
  wire [CN0_S1_W-1:0] s1_sum = s1 + {{(CN0_S1_W - ACC_W) {1'b0}}, ip_magnitude};
  reg [POWER_W-1:0] power_reg;
  wire [CN0_S2_W-1:0] s2_sum = s2 + {{(CN0_S2_W - POWER_W) {1'b0}}, power_reg};
  wire [COUNT_CN0_W-1:0] count_sum = cn0_count + 1'b1;
  wire [COUNT_CN0_W-1:0] cn0_period = {{(COUNT_CN0_W - 1) {1'b0}}, 1'b1} << cn0_log;

  assign estimate = (count_sum >= cn0_period);
  assign sums_write = update || clear;
  assign s1_next = update ? s1_sum : {CN0_S1_W{1'b0}};
  assign s2_next = update ? s2_sum : {CN0_S2_W{1'b0}};
  assign cn0_count_next = update ? count_sum : {COUNT_CN0_W{1'b0}};

  // estimate
  reg [LOG_W-1:0] num_reg;
  reg [DEN_W-1:0] den_reg;
  reg [EXPONENT_W-1:0] exponent_num_reg;
  reg [EXPONENT_W-1:0] exponent_den_reg;
  reg [MANTISSA_W-1:0] mantissa_num_reg;
  reg [MANTISSA_W-1:0] mantissa_den_reg;
  wire [EXPONENT_W-1:0] log_exponent;
  wire [MANTISSA_W-1:0] log_mantissa;
  wire [HALF_S1_W-1:0] s1_low = s1[HALF_S1_W-1:0];
  wire [HALF_S1_W-1:0] s1_high = s1[CN0_S1_W-1:HALF_S1_W];
  wire [EXPONENT_W:0] exponent_difference = {1'b0, exponent_num_reg} - {1'b0, exponent_den_reg};

  // the prompt power of every dump, S1 squared in three products, then the exponent term
  always @(*) begin
    alu_issue = 1'b0;
    alu_first = 1'b1;
    alu_shift = {SHIFT_W{1'b0}};
    alu_a     = {A_W{1'b0}};
    alu_b     = {B_W{1'b0}};
    if (state == ST_PRODUCTS && step == 5'd15) begin
      alu_issue = 1'b1;
      alu_a = {{(A_W - ACC_W) {ip[ACC_W-1]}}, ip};
      alu_b = ip;
    end
    if (state == ST_CN0) begin
      case (step)
        5'd0: begin
          alu_issue = 1'b1;
          alu_a = {{(A_W - HALF_S1_W) {1'b0}}, s1_low};
          alu_b = {{(B_W - HALF_S1_W) {1'b0}}, s1_low};
        end
        5'd1: begin
          alu_issue = 1'b1;
          alu_first = 1'b0;
          alu_shift = HALF_S1_W[SHIFT_W-1:0] + 1'b1;
          alu_a = {{(A_W - HALF_S1_W) {1'b0}}, s1_high};
          alu_b = {{(B_W - HALF_S1_W) {1'b0}}, s1_low};
        end
        5'd2: begin
          alu_issue = 1'b1;
          alu_first = 1'b0;
          alu_shift = CN0_S1_W[SHIFT_W-1:0];
          alu_a = {{(A_W - HALF_S1_W) {1'b0}}, s1_high};
          alu_b = {{(B_W - HALF_S1_W) {1'b0}}, s1_high};
        end
        5'd7: begin
          alu_issue = 1'b1;
          alu_a = LOG_CONSTANT;
          alu_b = {{(B_W - EXPONENT_W - 1) {exponent_difference[EXPONENT_W]}}, exponent_difference};
        end
        default: begin
          alu_issue = 1'b0;
        end
      endcase
    end
  end

  wire [DEN_W-1:0] s2_shifted = {{(DEN_W - CN0_S2_W) {1'b0}}, s2} << cn0_log;
  wire [DEN_W-1:0] den_next = s2_shifted - sum[DEN_W-1:0];
  wire [LOG_W-1:0] log_value = (step == 5'd5) ? num_reg : den_reg[LOG_W-1:0];
  // ratio in 2^-16 dB, then the bias entry it selects
  reg signed [CN0_SUM_W-1:0] ratio_reg;
  wire signed [CN0_SUM_W-1:0] ratio_next = sum[CN0_SUM_W-1:0] +
      {{(CN0_SUM_W - MANTISSA_W) {1'b0}}, mantissa_num_reg} -
      {{(CN0_SUM_W - MANTISSA_W) {1'b0}}, mantissa_den_reg};
  wire signed [CN0_SUM_W-1:0] bias_offset = ratio_reg - CN0_BIAS_BASE;
  // the index is clamped to eight bits, so the high bits only pick the clamp
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [CN0_SUM_W-1:0] bias_step = bias_offset >>> CN0_BIAS_STEP;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [INDEX_W-1:0] bias_index = bias_step[CN0_SUM_W-1] ? {INDEX_W{1'b0}} :
      (bias_step > INDEX_TOP) ? INDEX_LAST : bias_step[INDEX_W-1:0];
  wire [CN0_BIAS_W-1:0] bias;

  sacq_trk_cn0_table u_bias (
      .index(bias_index),
      .value(bias)
  );

  wire signed [CN0_SUM_W-1:0] cn0_total = ratio_reg +
      {{(CN0_SUM_W - CN0_BIAS_W - 8) {bias[CN0_BIAS_W-1]}}, bias, 8'd0} + CN0_BASE +
      {{(CN0_SUM_W - 24) {cn0_offset[15]}}, cn0_offset, 8'd0} + CN0_ROUND;
  wire signed [CN0_SUM_W-1:0] cn0_shifted = cn0_total >>> CN0_SHIFT;
  wire den_positive = !den_reg[DEN_W-1] && (den_reg != {DEN_W{1'b0}});

  always @(*) begin
    if (num_reg == {LOG_W{1'b0}}) begin
      cn0_next = {CN0_W{1'b0}};
    end else if (!den_positive) begin
      cn0_next = CN0_FULL;
    end else if (cn0_shifted < 0) begin
      cn0_next = {CN0_W{1'b0}};
    end else if (cn0_shifted > CN0_MAX) begin
      cn0_next = CN0_FULL;
    end else begin
      cn0_next = cn0_shifted[CN0_W-1:0];
    end
  end

  sacq_trk_log u_log (
      .value      (log_value),
      .exponent   (log_exponent),
      .mantissa_db(log_mantissa)
  );

  always @(posedge fe_gclk) begin
    if (state == ST_PRODUCTS && step == 5'd17) begin
      power_reg <= sum[POWER_W-1:0];
    end
    if (state == ST_CN0) begin
      case (step)
        5'd4: begin
          num_reg <= sum[LOG_W-1:0];
          den_reg <= den_next;
        end
        5'd5: begin
          exponent_num_reg <= log_exponent;
          mantissa_num_reg <= log_mantissa;
        end
        5'd6: begin
          exponent_den_reg <= log_exponent;
          mantissa_den_reg <= log_mantissa;
        end
        5'd9: begin
          ratio_reg <= ratio_next;
        end
        default: begin
        end
      endcase
    end
  end

  assign cn0_write = clear;

endmodule
