module sacq_fft_twiddle #(
    parameter SPAN = 2
) (
    input  wire        clk,
    input  wire        rst_n,
    input  wire        flush,
    input  wire        s_valid,
    input  wire        s_first,
    input  wire        s_last,
    input  wire [15:0] s_re,
    input  wire [15:0] s_im,
    input  wire        s_sat,
    output wire        m_valid,
    output wire        m_first,
    output wire        m_last,
    output wire [15:0] m_re,
    output wire [15:0] m_im,
    output wire        m_sat
);

  `include "sacq_defs.vh"

  localparam integer SPAN_LOG2 = $clog2(SPAN);
  localparam integer INDEX_W = FFT_LOG2;
  localparam integer STRIDE_LOG2 = FFT_LOG2 - SPAN_LOG2 - 2;
  localparam integer OCTANT_LOG2 = FFT_LOG2 - 3;
  localparam integer ROM_INDEX_W = OCTANT_LOG2 + 1;
  localparam integer MAGNITUDE_W = TWIDDLE_W - 1;
  localparam integer SUM_W = DATA_W + TWIDDLE_W + 1;
  localparam integer PRODUCT_SHIFT = TWIDDLE_W - 2;
  localparam integer ROUNDED_W = SUM_W - PRODUCT_SHIFT;
  localparam integer OCTANT_STEPS = 1 << OCTANT_LOG2;
  localparam integer COMPLEX_W = 2 * DATA_W;
  localparam [ROM_INDEX_W-1:0] OCTANT_END = OCTANT_STEPS[ROM_INDEX_W-1:0];
  localparam [SUM_W-1:0] PRODUCT_HALF = {
    {(SUM_W - PRODUCT_SHIFT) {1'b0}}, 1'b1, {(PRODUCT_SHIFT - 1) {1'b0}}
  };
  localparam [DATA_W-1:0] DATA_MAX = {1'b0, {(DATA_W - 1) {1'b1}}};
  localparam [DATA_W-1:0] DATA_MIN = {1'b1, {(DATA_W - 1) {1'b0}}};

  // input position
  reg  [INDEX_W-1:0] in_count_reg;
  wire [INDEX_W-1:0] in_index = s_first ? {INDEX_W{1'b0}} : in_count_reg;

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      in_count_reg <= {INDEX_W{1'b0}};
    end else if (s_valid) begin
      in_count_reg <= in_index + 1'b1;
    end
  end

  // exponent m x K[u] x stride, K = {0, 2, 1, 3}
  wire [SPAN_LOG2-1:0] offset = in_index[SPAN_LOG2-1:0];
  wire [          1:0] quarter = in_index[SPAN_LOG2+1:SPAN_LOG2];
  wire [  INDEX_W-1:0] offset_wide = {{(INDEX_W - SPAN_LOG2) {1'b0}}, offset};
  reg  [  INDEX_W-1:0] multiple;

  always @(*) begin
    case (quarter)
      2'd1: multiple = offset_wide << 1;
      2'd2: multiple = offset_wide;
      2'd3: multiple = offset_wide + (offset_wide << 1);
      default: multiple = {INDEX_W{1'b0}};
    endcase
  end

  wire [INDEX_W-1:0] exponent = multiple << STRIDE_LOG2;
  wire [2:0] octant = exponent[INDEX_W-1:OCTANT_LOG2];
  wire [ROM_INDEX_W-1:0] octant_offset = {1'b0, exponent[OCTANT_LOG2-1:0]};

  // Odd octants run backwards through the table. Swap and signs give
  // W = (cos, -sin) from the first octant.
  wire [ROM_INDEX_W-1:0] rom_index = octant[0] ? OCTANT_END - octant_offset : octant_offset;
  wire swap = octant[0] ^ octant[1];
  wire negate_re = octant[1] ^ octant[2];
  wire negate_im = ~octant[2];

  // pipeline controls
  localparam integer STAGES = 6;

  reg [STAGES-1:0] valid_reg;
  reg [STAGES-1:0] first_reg;
  reg [STAGES-1:0] last_reg;
  reg [STAGES-1:0] upstream_sat_reg;

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      valid_reg <= {STAGES{1'b0}};
      first_reg <= {STAGES{1'b0}};
      last_reg <= {STAGES{1'b0}};
      upstream_sat_reg <= {STAGES{1'b0}};
    end else begin
      valid_reg <= {valid_reg[STAGES-2:0], s_valid};
      first_reg <= {first_reg[STAGES-2:0], s_valid & s_first};
      last_reg <= {last_reg[STAGES-2:0], s_valid & s_last};
      upstream_sat_reg <= {upstream_sat_reg[STAGES-2:0], s_valid & s_last & s_sat};
    end
  end

  // stage 1: table index
  reg [ROM_INDEX_W-1:0] rom_index_reg;
  reg                   swap_reg;
  reg                   negate_re_reg;
  reg                   negate_im_reg;
  reg [  COMPLEX_W-1:0] sample1_reg;

  always @(posedge clk) begin
    if (s_valid) begin
      rom_index_reg <= rom_index;
      swap_reg      <= swap;
      negate_re_reg <= negate_re;
      negate_im_reg <= negate_im;
      sample1_reg   <= {s_re, s_im};
    end
  end

  // stage 2: twiddle magnitudes
  wire [MAGNITUDE_W-1:0] cos_magnitude;
  wire [MAGNITUDE_W-1:0] sin_magnitude;

  sacq_fft_twiddle_rom u_rom (
      .index        (rom_index_reg),
      .cos_magnitude(cos_magnitude),
      .sin_magnitude(sin_magnitude)
  );

  reg [TWIDDLE_W-1:0] magnitude_re_reg;
  reg [TWIDDLE_W-1:0] magnitude_im_reg;
  reg                 sign_re_reg;
  reg                 sign_im_reg;
  reg [COMPLEX_W-1:0] sample2_reg;

  always @(posedge clk) begin
    if (valid_reg[0]) begin
      magnitude_re_reg <= {1'b0, swap_reg ? sin_magnitude : cos_magnitude};
      magnitude_im_reg <= {1'b0, swap_reg ? cos_magnitude : sin_magnitude};
      sign_re_reg      <= negate_re_reg;
      sign_im_reg      <= negate_im_reg;
      sample2_reg      <= sample1_reg;
    end
  end

  // Stage 3: signs and operand sums. The product takes three multiplies,
  // re = c(a + b) - b(c + d) and im = c(a + b) + a(d - c), so that each
  // operand register feeds one multiply, and |c| + |d| < 2^16 keeps the
  // twiddle sums in TWIDDLE_W. A negated magnitude is its ones' complement
  // plus a carry, which leaves each sum one carry network.
  localparam integer OPERAND_W = DATA_W + 1;

  wire signed [   DATA_W-1:0] a = $signed(sample2_reg[COMPLEX_W-1:DATA_W]);
  wire signed [   DATA_W-1:0] b = $signed(sample2_reg[DATA_W-1:0]);
  wire        [TWIDDLE_W-1:0] c_ones = magnitude_re_reg ^ {TWIDDLE_W{sign_re_reg}};
  wire        [TWIDDLE_W-1:0] d_ones = magnitude_im_reg ^ {TWIDDLE_W{sign_im_reg}};
  wire        [TWIDDLE_W-1:0] c_carry = {{(TWIDDLE_W - 1) {1'b0}}, sign_re_reg};
  wire        [TWIDDLE_W-1:0] d_carry = {{(TWIDDLE_W - 1) {1'b0}}, sign_im_reg};
  wire        [TWIDDLE_W-1:0] minus_c_carry = {{(TWIDDLE_W - 1) {1'b0}}, ~sign_re_reg};

  reg signed  [OPERAND_W-1:0] sample_sum_reg;
  reg signed  [OPERAND_W-1:0] sample_a_reg;
  reg signed  [OPERAND_W-1:0] sample_b_reg;
  reg         [TWIDDLE_W-1:0] twiddle_c_reg;
  reg         [TWIDDLE_W-1:0] twiddle_sum_reg;
  reg         [TWIDDLE_W-1:0] twiddle_diff_reg;

  always @(posedge clk) begin
    if (valid_reg[1]) begin
      sample_sum_reg   <= a + b;
      sample_a_reg     <= {a[DATA_W-1], a};
      sample_b_reg     <= {b[DATA_W-1], b};
      twiddle_c_reg    <= c_ones + c_carry;
      twiddle_sum_reg  <= c_ones + d_ones + c_carry + d_carry;
      twiddle_diff_reg <= d_ones + ~c_ones + d_carry + minus_c_carry;
    end
  end

  // stage 4: partial products, each twiddle operand split into a signed high
  // part and an unsigned low part so that one multiply fits the cycle
  localparam integer LOW_W = 9;
  localparam integer HIGH_W = TWIDDLE_W - LOW_W;
  localparam integer LOW_PRODUCT_W = OPERAND_W + LOW_W + 1;
  localparam integer HIGH_PRODUCT_W = OPERAND_W + HIGH_W;

  wire signed [HIGH_W-1:0] c_high = twiddle_c_reg[TWIDDLE_W-1:LOW_W];
  wire signed [HIGH_W-1:0] sum_high = twiddle_sum_reg[TWIDDLE_W-1:LOW_W];
  wire signed [HIGH_W-1:0] diff_high = twiddle_diff_reg[TWIDDLE_W-1:LOW_W];
  wire signed [   LOW_W:0] c_low = $signed({1'b0, twiddle_c_reg[LOW_W-1:0]});
  wire signed [   LOW_W:0] sum_low = $signed({1'b0, twiddle_sum_reg[LOW_W-1:0]});
  wire signed [   LOW_W:0] diff_low = $signed({1'b0, twiddle_diff_reg[LOW_W-1:0]});

  reg signed [HIGH_PRODUCT_W-1:0] common_high_reg;
  reg signed [HIGH_PRODUCT_W-1:0] re_high_reg;
  reg signed [HIGH_PRODUCT_W-1:0] im_high_reg;
  reg signed [ LOW_PRODUCT_W-1:0] common_low_reg;
  reg signed [ LOW_PRODUCT_W-1:0] re_low_reg;
  reg signed [ LOW_PRODUCT_W-1:0] im_low_reg;

  always @(posedge clk) begin
    if (valid_reg[2]) begin
      common_high_reg <= sample_sum_reg * c_high;
      re_high_reg     <= sample_b_reg * sum_high;
      im_high_reg     <= sample_a_reg * diff_high;
      common_low_reg  <= sample_sum_reg * c_low;
      re_low_reg      <= sample_b_reg * sum_low;
      im_low_reg      <= sample_a_reg * diff_low;
    end
  end

  // stage 5: products c(a + b), b(c + d) and a(d - c)
  localparam integer LOW_PAD = SUM_W - LOW_PRODUCT_W;

  wire [SUM_W-1:0] common_high = {common_high_reg, {LOW_W{1'b0}}};
  wire [SUM_W-1:0] re_high = {re_high_reg, {LOW_W{1'b0}}};
  wire [SUM_W-1:0] im_high = {im_high_reg, {LOW_W{1'b0}}};
  wire [SUM_W-1:0] common_low = {{LOW_PAD{common_low_reg[LOW_PRODUCT_W-1]}}, common_low_reg};
  wire [SUM_W-1:0] re_low = {{LOW_PAD{re_low_reg[LOW_PRODUCT_W-1]}}, re_low_reg};
  wire [SUM_W-1:0] im_low = {{LOW_PAD{im_low_reg[LOW_PRODUCT_W-1]}}, im_low_reg};

  reg  [SUM_W-1:0] common_reg;
  reg  [SUM_W-1:0] re_product_reg;
  reg  [SUM_W-1:0] im_product_reg;

  always @(posedge clk) begin
    if (valid_reg[3]) begin
      common_reg     <= common_high + common_low;
      re_product_reg <= re_high + re_low;
      im_product_reg <= im_high + im_low;
    end
  end

  // stage 6: sums, ac - bd and ad + bc
  reg [SUM_W-1:0] sum_re_reg;
  reg [SUM_W-1:0] sum_im_reg;

  always @(posedge clk) begin
    if (valid_reg[4]) begin
      sum_re_reg <= common_reg - re_product_reg;
      sum_im_reg <= common_reg + im_product_reg;
    end
  end

  // stage 7: round, shift and clip
  // The low PRODUCT_SHIFT bits of each rounded sum are shifted out.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [SUM_W-1:0] round_re = sum_re_reg + PRODUCT_HALF;
  wire [SUM_W-1:0] round_im = sum_im_reg + PRODUCT_HALF;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [ROUNDED_W-1:0] rounded_re = round_re[SUM_W-1:PRODUCT_SHIFT];
  wire [ROUNDED_W-1:0] rounded_im = round_im[SUM_W-1:PRODUCT_SHIFT];
  wire fits_re = rounded_re[ROUNDED_W-1:DATA_W-1] ==
      {(ROUNDED_W - DATA_W + 1) {rounded_re[ROUNDED_W-1]}};
  wire fits_im = rounded_im[ROUNDED_W-1:DATA_W-1] ==
      {(ROUNDED_W - DATA_W + 1) {rounded_im[ROUNDED_W-1]}};
  wire [DATA_W-1:0] clip_re = fits_re ? rounded_re[DATA_W-1:0] :
      rounded_re[ROUNDED_W-1] ? DATA_MIN : DATA_MAX;
  wire [DATA_W-1:0] clip_im = fits_im ? rounded_im[DATA_W-1:0] :
      rounded_im[ROUNDED_W-1] ? DATA_MIN : DATA_MAX;
  wire clipped = ~(fits_re & fits_im);

  // saturation of the frame
  wire output_last = valid_reg[5] & last_reg[5];
  reg sat_reg;

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      sat_reg <= 1'b0;
    end else if (valid_reg[5]) begin
      sat_reg <= ~last_reg[5] & (sat_reg | clipped);
    end
  end

  // output register
  reg                 m_valid_reg;
  reg                 m_first_reg;
  reg                 m_last_reg;
  reg                 m_sat_reg;
  reg [COMPLEX_W-1:0] m_sample_reg;

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      m_valid_reg <= 1'b0;
      m_first_reg <= 1'b0;
      m_last_reg  <= 1'b0;
      m_sat_reg   <= 1'b0;
    end else begin
      m_valid_reg <= valid_reg[5];
      m_first_reg <= valid_reg[5] & first_reg[5];
      m_last_reg  <= output_last;
      m_sat_reg   <= output_last & (sat_reg | clipped | upstream_sat_reg[5]);
    end
  end

  always @(posedge clk) begin
    if (valid_reg[5]) begin
      m_sample_reg <= {clip_re, clip_im};
    end
  end

  assign m_valid = m_valid_reg;
  assign m_first = m_first_reg;
  assign m_last = m_last_reg;
  assign m_re = m_sample_reg[COMPLEX_W-1:DATA_W];
  assign m_im = m_sample_reg[DATA_W-1:0];
  assign m_sat = m_sat_reg;

endmodule
