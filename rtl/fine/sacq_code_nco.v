module sacq_code_nco #(
    parameter LINE = 38,
    parameter PARALLEL = 4,
    parameter PREROLL = 9,
    parameter START_W = 14,
    parameter DOPPLER_W = 16,
    parameter FRAC_W = 32,
    parameter CHIP_W = 10,
    parameter CHIPS = 1023,
    parameter SLOT_W = 6,
    parameter WORD_W = 32,
    parameter WORD_INDEX_W = 5,
    parameter RATE_NOMINAL = 32'h1000_0000,
    parameter RATE_K = 10905,
    parameter FIFO_DEPTH = 2
) (
    input  wire                    clk,
    input  wire                    rst_n,
    input  wire                    flush,
    output wire                    busy,
    input  wire                    load,
    input  wire [      SLOT_W-1:0] slot,
    input  wire [     START_W-1:0] start,
    input  wire [   DOPPLER_W-1:0] doppler,
    input  wire                    active,
    output wire                    ready,
    output wire                    m_code_valid,
    input  wire                    m_code_ready,
    output wire [      SLOT_W-1:0] m_code_slot,
    output wire [WORD_INDEX_W-1:0] m_code_word,
    input  wire                    s_code_rvalid,
    input  wire [      WORD_W-1:0] s_code_rdata,
    output wire                    step_ok,
    input  wire                    step,
    output wire [        LINE-1:0] line
);

  // The rate 2^28 + (dc x 10,905 + 128) / 2^8 stays below 2^29 for every
  // 16-bit dc, so 29 bits hold it, and eight rate steps stay below one chip.
  localparam RATE_W = 29;
  localparam MULTIPLES = 2 * PARALLEL;
  localparam K_W = 15;
  localparam PRODUCT_W = DOPPLER_W + K_W - 1;
  localparam ROUND_SHIFT = 8;
  localparam ADJUST_W = PRODUCT_W - ROUND_SHIFT;
  localparam COUNT_W = START_W + 1;
  localparam SLICE_W = 8;
  localparam TOP_SLICE_W = RATE_W - 3 * SLICE_W;
  localparam SLICE_PRODUCT_W = COUNT_W + SLICE_W;
  localparam PAIR_W = SLICE_PRODUCT_W + SLICE_W + 1;
  localparam TOTAL_W = COUNT_W + RATE_W;
  localparam WHOLE_W = TOTAL_W - FRAC_W;
  localparam BIT_W = CHIP_W - WORD_INDEX_W;
  localparam SETUP_STAGES = 6;
  localparam LEVEL_W = $clog2(FIFO_DEPTH + 1);
  localparam CLAIM_W = LEVEL_W + 1;

  localparam signed [K_W-1:0] K = RATE_K;
  localparam signed [PRODUCT_W-1:0] ROUND = 1 << (ROUND_SHIFT - 1);
  localparam [RATE_W-1:0] NOMINAL = RATE_NOMINAL[RATE_W-1:0];
  localparam [COUNT_W-1:0] PREROLL_CHIPS = PREROLL * PARALLEL;
  localparam [WHOLE_W-1:0] WHOLE_CHIPS = CHIPS;
  localparam [CHIP_W-1:0] LAST_CHIP = CHIPS - 1;
  localparam [CHIP_W-1:0] CHIP_COUNT = CHIPS;
  localparam [WORD_INDEX_W-1:0] LAST_WORD = LAST_CHIP[CHIP_W-1:BIT_W];
  localparam [BIT_W-1:0] LAST_BIT = {BIT_W{1'b1}};
  localparam [BIT_W-1:0] LAST_WORD_BIT = LAST_CHIP[BIT_W-1:0];
  localparam [CLAIM_W-1:0] CLAIM_LIMIT = FIFO_DEPTH;

  // setup pipeline
  reg [SETUP_STAGES-1:0] setup_reg;

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      setup_reg <= {SETUP_STAGES{1'b0}};
    end else begin
      setup_reg <= {setup_reg[SETUP_STAGES-2:0], load};
    end
  end

  // code rate and its multiples
  reg signed  [PRODUCT_W-1:0] rate_product_reg;
  reg         [  COUNT_W-1:0] count_reg;
  reg         [   RATE_W-1:0] rate_reg;

  wire signed [DOPPLER_W-1:0] doppler_signed = doppler;
  wire signed [PRODUCT_W-1:0] rate_product = doppler_signed * K;
  // the low bits are rounded off
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [PRODUCT_W-1:0] rate_rounded = rate_product_reg + ROUND;
  /* verilator lint_on UNUSEDSIGNAL */
  wire        [ ADJUST_W-1:0] rate_adjust = rate_rounded[PRODUCT_W-1:ROUND_SHIFT];

  always @(posedge clk) begin
    if (load) begin
      rate_product_reg <= rate_product;
      count_reg        <= {1'b0, start} + PREROLL_CHIPS;
    end
    if (setup_reg[0]) begin
      rate_reg <= NOMINAL + {{(RATE_W - ADJUST_W) {rate_adjust[ADJUST_W-1]}}, rate_adjust};
    end
  end

  wire [MULTIPLES*FRAC_W-1:0] multiples;

  genvar k;
  assign multiples[FRAC_W-1:0] = {{(FRAC_W - RATE_W) {1'b0}}, rate_reg};

  generate
    for (k = 2; k <= MULTIPLES; k = k + 1) begin : g_multiple
      localparam [FRAC_W-1:0] FACTOR = k;

      reg [FRAC_W-1:0] multiple_reg;

      always @(posedge clk) begin
        if (setup_reg[1]) begin
          multiple_reg <= {{(FRAC_W - RATE_W) {1'b0}}, rate_reg} * FACTOR;
        end
      end

      assign multiples[(k-1)*FRAC_W+:FRAC_W] = multiple_reg;
    end
  endgenerate

  // start phase, (-(s0 + pre-roll) R) mod (1,023 x 2^32), as four slice
  // products summed in pairs and then in one, so no stage holds a wide carry
  wire [SLICE_PRODUCT_W-1:0] slice_0 = count_reg * rate_reg[SLICE_W-1:0];
  wire [SLICE_PRODUCT_W-1:0] slice_1 = count_reg * rate_reg[2*SLICE_W-1:SLICE_W];
  wire [SLICE_PRODUCT_W-1:0] slice_2 = count_reg * rate_reg[3*SLICE_W-1:2*SLICE_W];
  wire [SLICE_PRODUCT_W-1:0] slice_3 = count_reg * {{(SLICE_W - TOP_SLICE_W) {1'b0}}, rate_reg[RATE_W-1:3*SLICE_W]};

  reg [SLICE_PRODUCT_W-1:0] slice_0_reg;
  reg [SLICE_PRODUCT_W-1:0] slice_1_reg;
  reg [SLICE_PRODUCT_W-1:0] slice_2_reg;
  reg [SLICE_PRODUCT_W-1:0] slice_3_reg;
  reg [PAIR_W-1:0] pair_low_reg;
  reg [PAIR_W-1:0] pair_high_reg;
  reg [TOTAL_W-1:0] total_reg;
  reg [CHIP_W-1:0] whole_reg;
  reg [FRAC_W-1:0] frac_reg;

  wire [PAIR_W-1:0] pair_low_next = {1'b0, slice_1_reg, {SLICE_W{1'b0}}} + {{(SLICE_W + 1) {1'b0}}, slice_0_reg};
  wire [PAIR_W-1:0] pair_high_next = {1'b0, slice_3_reg, {SLICE_W{1'b0}}} + {{(SLICE_W + 1) {1'b0}}, slice_2_reg};
  // the product is below 2^TOTAL_W, so the top bits of the sum are zero
  /* verilator lint_off UNUSEDSIGNAL */
  wire [PAIR_W+2*SLICE_W-1:0] total_sum = {pair_high_reg, {(2 * SLICE_W) {1'b0}}} +
      {{(2 * SLICE_W) {1'b0}}, pair_low_reg};
  /* verilator lint_on UNUSEDSIGNAL */
  wire [TOTAL_W-1:0] total_next = total_sum[TOTAL_W-1:0];
  wire [WHOLE_W-1:0] total_whole = total_reg[TOTAL_W-1:FRAC_W];
  // the product stays below 2 x 1,023 x 2^32, so one subtraction reduces it
  wire whole_wraps = total_whole >= WHOLE_CHIPS;
  wire [CHIP_W-1:0] whole_low = total_whole[CHIP_W-1:0];
  wire [CHIP_W-1:0] whole_reduced = whole_wraps ? whole_low - CHIP_COUNT : whole_low;

  always @(posedge clk) begin
    if (setup_reg[1]) begin
      slice_0_reg <= slice_0;
      slice_1_reg <= slice_1;
      slice_2_reg <= slice_2;
      slice_3_reg <= slice_3;
    end
    if (setup_reg[2]) begin
      pair_low_reg  <= pair_low_next;
      pair_high_reg <= pair_high_next;
    end
    if (setup_reg[3]) begin
      total_reg <= total_next;
    end
    if (setup_reg[4]) begin
      whole_reg <= whole_reduced;
      frac_reg  <= total_reg[FRAC_W-1:0];
    end
  end

  // negate modulo the code period
  wire frac_zero = (frac_reg == {FRAC_W{1'b0}});
  wire whole_zero = (whole_reg == {CHIP_W{1'b0}});
  wire [CHIP_W-1:0]  start_chip = frac_zero ? (whole_zero ? {CHIP_W{1'b0}} : CHIP_COUNT - whole_reg) :
      LAST_CHIP - whole_reg;
  wire [FRAC_W-1:0] start_frac = -frac_reg;

  // phase accumulator, one chip crossing at most per step
  reg  [  FRAC_W-1:0] phase_frac_reg;
  reg  [  CHIP_W-1:0] chip_reg;
  reg  [PARALLEL-1:0] crossing_reg;
  reg                 ready_reg;
  wire [PARALLEL-1:0] start_crossing;
  wire [PARALLEL-1:0] step_crossing;

  // The crossings of a step are registered with the step before it, from the
  // phase plus (PARALLEL + k) times the rate, so that selecting the chips and
  // moving the word window start from flops. A step that already crosses at
  // PARALLEL times the rate leaves no crossing to the next one.
  generate
    for (k = 1; k <= PARALLEL; k = k + 1) begin : g_phase
      wire [FRAC_W-1:0] multiple = multiples[(k-1)*FRAC_W+:FRAC_W];
      wire [FRAC_W-1:0] multiple_ahead = multiples[(PARALLEL+k-1)*FRAC_W+:FRAC_W];
      wire [  FRAC_W:0] start_margin = {1'b0, multiple} - {1'b0, frac_reg};
      wire [  FRAC_W:0] ahead_sum = {1'b0, phase_frac_reg} + {1'b0, multiple_ahead};

      // the start phase -f crosses where k times the rate reaches f, unless f is 0
      assign start_crossing[k-1] = ~frac_zero & ~start_margin[FRAC_W];
      assign step_crossing[k-1]  = ahead_sum[FRAC_W] & ~crossing_reg[PARALLEL-1];
    end
  endgenerate

  wire [  FRAC_W-1:0] frac_next = phase_frac_reg + multiples[(PARALLEL-1)*FRAC_W+:FRAC_W];
  wire [PARALLEL-1:0] crossed = {crossing_reg[PARALLEL-2:0], 1'b0};
  wire                advance = crossing_reg[PARALLEL-1];
  wire [  CHIP_W-1:0] chip_up = (chip_reg == LAST_CHIP) ? {CHIP_W{1'b0}} : chip_reg + 1'b1;

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      ready_reg <= 1'b0;
    end else if (load || !active) begin
      ready_reg <= 1'b0;
    end else if (setup_reg[SETUP_STAGES-1]) begin
      ready_reg <= 1'b1;
    end
  end

  always @(posedge clk) begin
    if (setup_reg[SETUP_STAGES-1]) begin
      phase_frac_reg <= start_frac;
      chip_reg       <= start_chip;
      crossing_reg   <= start_crossing;
    end else if (step) begin
      phase_frac_reg <= frac_next;
      crossing_reg   <= step_crossing;
      if (advance) begin
        chip_reg <= chip_up;
      end
    end
  end

  // word requests in chip order from the start word; the address moves only
  // with a new request, so it holds while the port is idle
  wire request_accept = m_code_valid & m_code_ready;
  wire [LEVEL_W-1:0] fifo_level;
  wire fifo_valid;
  wire [WORD_W-1:0] fifo_word;
  wire fifo_pop;
  // credits keep the fifo from filling, so its ready is only checked
  /* verilator lint_off UNUSEDSIGNAL */
  wire fifo_ready;
  /* verilator lint_on UNUSEDSIGNAL */

  reg request_valid_reg;
  reg [SLOT_W-1:0] request_slot_reg;
  reg [WORD_INDEX_W-1:0] request_word_reg;
  reg [WORD_INDEX_W-1:0] word_next_reg;
  reg [CLAIM_W-1:0] outstanding_reg;
  wire fetch = active & ready_reg;
  wire [CLAIM_W-1:0] claimed = outstanding_reg + {{(CLAIM_W - LEVEL_W) {1'b0}}, fifo_level} +
      {{(CLAIM_W - 1) {1'b0}}, request_valid_reg};
  wire request_waiting = request_valid_reg & ~m_code_ready;
  wire request_new = ~request_waiting & ~flush & fetch & (claimed < CLAIM_LIMIT);

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      request_valid_reg <= 1'b0;
    end else begin
      request_valid_reg <= request_waiting | request_new;
    end
  end

  always @(posedge clk) begin
    if (setup_reg[SETUP_STAGES-1]) begin
      word_next_reg <= start_chip[CHIP_W-1:BIT_W];
    end else if (request_new) begin
      word_next_reg <= word_next_reg + 1'b1;
    end
  end

  always @(posedge clk) begin
    if (request_new) begin
      request_slot_reg <= slot;
      request_word_reg <= word_next_reg;
    end
  end

  // Responses of reads accepted before a flush still arrive and are dropped.
  always @(posedge clk) begin
    if (!rst_n) begin
      outstanding_reg <= {CLAIM_W{1'b0}};
    end else begin
      outstanding_reg <= outstanding_reg + {{(CLAIM_W - 1) {1'b0}}, request_accept} -
          {{(CLAIM_W - 1) {1'b0}}, s_code_rvalid};
    end
  end

  sacq_fifo #(
      .WIDTH(WORD_W),
      .DEPTH(FIFO_DEPTH)
  ) u_word_fifo (
      .clk    (clk),
      .rst_n  (rst_n),
      .flush  (flush | ~fetch),
      .s_valid(s_code_rvalid & fetch),
      .s_ready(fifo_ready),
      .s_data (s_code_rdata),
      .m_valid(fifo_valid),
      .m_ready(fifo_pop),
      .m_data (fifo_word),
      .level  (fifo_level)
  );

  // word window, the word of the current chip and the one after it, so that
  // a step can reach the next chip
  reg                     current_valid_reg;
  reg                     following_valid_reg;
  reg  [      WORD_W-1:0] current_word_reg;
  reg  [      WORD_W-1:0] following_word_reg;
  wire [WORD_INDEX_W-1:0] chip_word = chip_reg[CHIP_W-1:BIT_W];
  wire [       BIT_W-1:0] chip_bit = chip_reg[BIT_W-1:0];
  wire                    word_end = chip_bit == ((chip_word == LAST_WORD) ? LAST_WORD_BIT : LAST_BIT);
  wire                    bit_now = current_word_reg[chip_bit];
  wire                    bit_after = word_end ? following_word_reg[0] : current_word_reg[chip_bit+1'b1];
  wire                    word_move = step & advance & word_end;
  wire                    fill_current = ~current_valid_reg & fifo_valid;
  wire                    fill_following = current_valid_reg & ~following_valid_reg & fifo_valid;

  assign fifo_pop = word_move | fill_current | fill_following;

  always @(posedge clk) begin
    if (!rst_n || flush || !fetch) begin
      current_valid_reg   <= 1'b0;
      following_valid_reg <= 1'b0;
    end else if (fill_current) begin
      current_valid_reg <= 1'b1;
    end else if (word_move || fill_following) begin
      following_valid_reg <= fifo_valid;
    end
  end

  always @(posedge clk) begin
    if (fill_current) begin
      current_word_reg <= fifo_word;
    end else if (word_move) begin
      current_word_reg   <= following_word_reg;
      following_word_reg <= fifo_word;
    end else if (fill_following) begin
      following_word_reg <= fifo_word;
    end
  end

  // delay line, newest chip at bit 0
  wire [PARALLEL-1:0] chips;

  generate
    for (k = 0; k < PARALLEL; k = k + 1) begin : g_chip
      assign chips[PARALLEL-1-k] = crossed[k] ? bit_after : bit_now;
    end
  endgenerate

  reg [LINE-1:0] line_reg;

  always @(posedge clk) begin
    if (step) begin
      line_reg <= {line_reg[LINE-PARALLEL-1:0], chips};
    end
  end

  assign step_ok      = ready_reg & current_valid_reg & following_valid_reg;
  assign line         = line_reg;
  assign ready        = ready_reg;
  assign m_code_valid = request_valid_reg;
  assign m_code_slot  = request_slot_reg;
  assign m_code_word  = request_word_reg;
  assign busy         = request_valid_reg | (outstanding_reg != {CLAIM_W{1'b0}});

endmodule
