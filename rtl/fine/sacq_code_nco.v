module sacq_code_nco #(
    parameter TAPS = 35,
    parameter START_W = 14,
    parameter DOPPLER_W = 16,
    parameter FRAC_W = 32,
    parameter CHIP_W = 10,
    parameter CHIPS = 1023,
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
    input  wire [     START_W-1:0] start,
    input  wire [   DOPPLER_W-1:0] doppler,
    input  wire                    active,
    output wire                    ready,
    output wire                    m_code_valid,
    input  wire                    m_code_ready,
    output wire [WORD_INDEX_W-1:0] m_code_word,
    input  wire                    s_code_rvalid,
    input  wire [      WORD_W-1:0] s_code_rdata,
    output wire                    step_ok,
    input  wire                    step,
    output wire [        TAPS-1:0] line
);

  // The rate 2^28 + (dc x 10,905 + 128) / 2^8 stays below 2^29 for every
  // 16-bit dc, so 29 bits hold it.
  localparam RATE_W = 29;
  localparam RATE_LOW_W = 16;
  localparam RATE_HIGH_W = RATE_W - RATE_LOW_W;
  localparam K_W = 15;
  localparam PRODUCT_W = DOPPLER_W + K_W - 1;
  localparam ROUND_SHIFT = 8;
  localparam ADJUST_W = PRODUCT_W - ROUND_SHIFT;
  localparam COUNT_W = START_W + 1;
  localparam TOTAL_W = COUNT_W + RATE_W;
  localparam WHOLE_W = TOTAL_W - FRAC_W;
  localparam BIT_W = CHIP_W - WORD_INDEX_W;
  localparam SETUP_STAGES = 5;
  localparam LEVEL_W = $clog2(FIFO_DEPTH + 1);
  localparam OUTSTANDING_W = LEVEL_W + 1;

  localparam signed [K_W-1:0] K = RATE_K;
  localparam signed [PRODUCT_W-1:0] ROUND = 1 << (ROUND_SHIFT - 1);
  localparam [RATE_W-1:0] NOMINAL = RATE_NOMINAL[RATE_W-1:0];
  localparam [COUNT_W-1:0] PREROLL = TAPS - 1;
  localparam [WHOLE_W-1:0] WHOLE_CHIPS = CHIPS;
  localparam [CHIP_W-1:0] LAST_CHIP = CHIPS - 1;
  localparam [CHIP_W-1:0] CHIP_COUNT = CHIPS;

  // setup pipeline
  reg [SETUP_STAGES-1:0] setup_reg;

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      setup_reg <= {SETUP_STAGES{1'b0}};
    end else begin
      setup_reg <= {setup_reg[SETUP_STAGES-2:0], load};
    end
  end

  // code rate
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
      count_reg        <= {1'b0, start} + PREROLL;
    end
    if (setup_reg[0]) begin
      rate_reg <= NOMINAL + {{(RATE_W - ADJUST_W) {rate_adjust[ADJUST_W-1]}}, rate_adjust};
    end
  end

  // start phase, (-(s0 + 34) R) mod (1,023 x 2^32), as a split multiply
  wire [COUNT_W+RATE_LOW_W-1:0] partial_low = count_reg * rate_reg[RATE_LOW_W-1:0];
  wire [COUNT_W+RATE_HIGH_W-1:0] partial_high = count_reg * rate_reg[RATE_W-1:RATE_LOW_W];

  reg [COUNT_W+RATE_LOW_W-1:0] partial_low_reg;
  reg [COUNT_W+RATE_HIGH_W-1:0] partial_high_reg;
  reg [TOTAL_W-1:0] total_reg;
  reg [CHIP_W-1:0] whole_reg;
  reg [FRAC_W-1:0] frac_reg;

  wire [        TOTAL_W-1:0] total_next = {partial_high_reg, {RATE_LOW_W{1'b0}}} +
      {{(TOTAL_W - COUNT_W - RATE_LOW_W) {1'b0}}, partial_low_reg};
  wire [WHOLE_W-1:0] total_whole = total_reg[TOTAL_W-1:FRAC_W];
  // the product stays below 2 x 1,023 x 2^32, so one subtraction reduces it
  wire whole_wraps = total_whole >= WHOLE_CHIPS;
  wire [CHIP_W-1:0] whole_low = total_whole[CHIP_W-1:0];
  wire [CHIP_W-1:0] whole_reduced = whole_wraps ? whole_low - CHIP_COUNT : whole_low;

  always @(posedge clk) begin
    if (setup_reg[1]) begin
      partial_low_reg  <= partial_low;
      partial_high_reg <= partial_high;
    end
    if (setup_reg[2]) begin
      total_reg <= total_next;
    end
    if (setup_reg[3]) begin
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

  // phase accumulator
  reg [FRAC_W-1:0] phase_frac_reg;
  reg [CHIP_W-1:0] chip_reg;
  reg ready_reg;
  wire [FRAC_W:0] frac_sum = {1'b0, phase_frac_reg} + {{(FRAC_W + 1 - RATE_W) {1'b0}}, rate_reg};
  wire [CHIP_W-1:0] chip_up = (chip_reg == LAST_CHIP) ? {CHIP_W{1'b0}} : chip_reg + 1'b1;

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
    end else if (step) begin
      phase_frac_reg <= frac_sum[FRAC_W-1:0];
      if (frac_sum[FRAC_W]) begin
        chip_reg <= chip_up;
      end
    end
  end

  // code word requests, in chip order from the start word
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
  reg [WORD_INDEX_W-1:0] request_word_reg;
  reg [OUTSTANDING_W-1:0] outstanding_reg;
  wire [OUTSTANDING_W-1:0] reserved = outstanding_reg + {{(OUTSTANDING_W - LEVEL_W) {1'b0}}, fifo_level};
  wire fetch = active & ready_reg;

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      request_valid_reg <= 1'b0;
    end else if (request_valid_reg) begin
      request_valid_reg <= ~m_code_ready;
    end else begin
      request_valid_reg <= fetch && (reserved < FIFO_DEPTH);
    end
  end

  always @(posedge clk) begin
    if (setup_reg[SETUP_STAGES-1]) begin
      request_word_reg <= start_chip[CHIP_W-1:BIT_W];
    end else if (request_accept) begin
      request_word_reg <= request_word_reg + 1'b1;
    end
  end

  // Responses of reads accepted before a flush still arrive and are dropped.
  always @(posedge clk) begin
    if (!rst_n) begin
      outstanding_reg <= {OUTSTANDING_W{1'b0}};
    end else begin
      outstanding_reg <= outstanding_reg + {{(OUTSTANDING_W - 1) {1'b0}}, request_accept} -
          {{(OUTSTANDING_W - 1) {1'b0}}, s_code_rvalid};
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

  // chip lookup, moving to the next word when the chip crosses into it
  reg                     use_next_reg;
  reg  [      WORD_W-1:0] word_reg;
  reg  [WORD_INDEX_W-1:0] word_index_reg;
  wire [WORD_INDEX_W-1:0] chip_word = chip_reg[CHIP_W-1:BIT_W];
  wire [       BIT_W-1:0] chip_bit = chip_reg[BIT_W-1:0];
  wire                    code_bit = use_next_reg ? fifo_word[chip_bit] : word_reg[chip_bit];

  // Whether the next step needs the fifo head is kept in a register, worked
  // out from the chip after the step, to keep the compare out of the step
  // decision that enables every phase accumulator.
  wire [WORD_INDEX_W-1:0] chip_word_next = frac_sum[FRAC_W] ? chip_up[CHIP_W-1:BIT_W] : chip_word;
  wire [WORD_INDEX_W-1:0] word_index_next = use_next_reg ? chip_word : word_index_reg;

  assign fifo_pop = step & use_next_reg;

  always @(posedge clk) begin
    if (!rst_n || flush || load) begin
      use_next_reg <= 1'b1;
    end else if (step) begin
      use_next_reg <= (chip_word_next != word_index_next);
    end
  end

  always @(posedge clk) begin
    if (fifo_pop) begin
      word_reg       <= fifo_word;
      word_index_reg <= chip_word;
    end
  end

  // delay line, tap 0 newest
  reg [TAPS-1:0] line_reg;

  always @(posedge clk) begin
    if (step) begin
      line_reg <= {line_reg[TAPS-2:0], code_bit};
    end
  end

  assign step_ok      = ready_reg & (~use_next_reg | fifo_valid);
  assign line         = line_reg;
  assign ready        = ready_reg;
  assign m_code_valid = request_valid_reg;
  assign m_code_word  = request_word_reg;
  assign busy         = request_valid_reg | (outstanding_reg != {OUTSTANDING_W{1'b0}});

endmodule
