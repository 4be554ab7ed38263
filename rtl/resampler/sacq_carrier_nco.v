module sacq_carrier_nco (
    input  wire        clk,
    input  wire        rst_n,
    input  wire        flush,
    input  wire        capture,
    input  wire        load,
    input  wire        restart,
    input  wire        advance_next,
    input  wire        short_next,
    input  wire [31:0] step,
    output wire [23:0] phase_msbs
);

  `include "sacq_defs.vh"

  localparam integer WINDOW_SAMPLES = 8;
  localparam integer ODD_MULTIPLES = WINDOW_SAMPLES / 2;
  localparam integer HALF_W = NCO_W / 2;
  localparam integer LOW_W = HALF_W + 1;

  // step multiples of the taken command
  // A command is taken one cycle or more before its frame loads the
  // accumulators, so every multiple is formed and registered here and a
  // restart loads registers only.
  reg  [NCO_W-1:0] taken_step_reg;
  reg  [NCO_W-1:0] taken_x3_reg;
  reg  [NCO_W-1:0] taken_x5_reg;
  reg  [NCO_W-1:0] taken_x7_reg;

  wire [NCO_W-1:0] step_x2 = step << 1;
  wire [NCO_W-1:0] step_x4 = step << 2;
  wire [NCO_W-1:0] step_x8 = step << 3;

  always @(posedge clk) begin
    if (capture) begin
      taken_step_reg <= step;
      taken_x3_reg   <= step_x2 + step;
      taken_x5_reg   <= step_x4 + step;
      taken_x7_reg   <= step_x8 - step;
    end
  end

  wire [NCO_W-1:0] taken_x8 = taken_step_reg << 3;
  wire [WINDOW_SAMPLES*NCO_W-1:0] multiples = {
    taken_x7_reg,
    taken_x3_reg << 1,
    taken_x5_reg,
    taken_step_reg << 2,
    taken_x3_reg,
    taken_step_reg << 1,
    taken_step_reg,
    {NCO_W{1'b0}}
  };

  // restart values of the low halves, which run a cycle ahead
  // Position k starts its low half at (8 + k) steps and its carry at the
  // carry out of the low halves of k steps and 8 steps. The odd factors 9,
  // 11, 13 and 15 are registered, and the even ones are shifts of the
  // registered multiples.
  wire [LOW_W-1:0] low_step = step[LOW_W-1:0];
  wire [LOW_W-1:0] low_step_x8 = step_x8[LOW_W-1:0];
  wire [WINDOW_SAMPLES*NCO_W-1:0] step_multiples = {
    step_x8 - step,
    step_x4 + step_x2,
    step_x4 + step,
    step_x4,
    step_x2 + step,
    step_x2,
    step,
    {NCO_W{1'b0}}
  };

  reg [ODD_MULTIPLES*HALF_W-1:0] taken_odd_ahead_reg;
  reg [WINDOW_SAMPLES-1:0] taken_carry_reg;

  genvar multiple;
  generate
    for (multiple = 0; multiple < WINDOW_SAMPLES; multiple = multiple + 1) begin : g_ahead
      localparam integer FACTOR_VALUE = WINDOW_SAMPLES + multiple;
      localparam [LOW_W-1:0] FACTOR = FACTOR_VALUE[LOW_W-1:0];

      wire [LOW_W-1:0] ahead = low_step * FACTOR;
      wire [NCO_W-1:0] start = step_multiples[multiple*NCO_W+:NCO_W];

      always @(posedge clk) begin
        if (capture) begin
          taken_carry_reg[multiple] <= ahead[HALF_W] ^ start[HALF_W] ^ low_step_x8[HALF_W];
        end
      end

      if (multiple % 2 == 1) begin : g_odd
        always @(posedge clk) begin
          if (capture) begin
            taken_odd_ahead_reg[(multiple/2)*HALF_W+:HALF_W] <= ahead[HALF_W-1:0];
          end
        end
      end
    end
  endgenerate

  wire [HALF_W-1:0] ahead_x9 = taken_odd_ahead_reg[0*HALF_W+:HALF_W];
  wire [HALF_W-1:0] ahead_x11 = taken_odd_ahead_reg[1*HALF_W+:HALF_W];
  wire [HALF_W-1:0] ahead_x13 = taken_odd_ahead_reg[2*HALF_W+:HALF_W];
  wire [HALF_W-1:0] ahead_x15 = taken_odd_ahead_reg[3*HALF_W+:HALF_W];
  wire [HALF_W-1:0] ahead_x10 = taken_x5_reg[HALF_W-1:0] << 1;
  wire [HALF_W-1:0] ahead_x12 = taken_x3_reg[HALF_W-1:0] << 2;
  wire [HALF_W-1:0] ahead_x14 = taken_x7_reg[HALF_W-1:0] << 1;
  wire [WINDOW_SAMPLES*HALF_W-1:0] ahead_multiples = {
    ahead_x15, ahead_x14, ahead_x13, ahead_x12, ahead_x11, ahead_x10, ahead_x9, taken_x8[HALF_W-1:0]
  };

  // frame increments
  reg [NCO_W-1:0] step_reg;
  reg [NCO_W-1:0] step_x7_reg;

  always @(posedge clk) begin
    if (load) begin
      step_reg    <= taken_step_reg;
      step_x7_reg <= taken_x7_reg;
    end
  end

  // increment of the next cycle
  // The increment is zero while the walk stands, so the phase adders have no
  // enable and no window flag fans out into them.
  reg [NCO_W-1:0] increment_next;

  always @(*) begin
    if (!rst_n || flush || !advance_next) begin
      increment_next = {NCO_W{1'b0}};
    end else if (load) begin
      increment_next = taken_x8;
    end else if (short_next) begin
      increment_next = step_x7_reg;
    end else begin
      increment_next = step_reg << 3;
    end
  end

  // The high half of the increment is registered and meets the carry that
  // the low half registered in the same cycle.
  reg [HALF_W-1:0] increment_high_reg;

  always @(posedge clk) begin
    increment_high_reg <= increment_next[NCO_W-1:HALF_W];
  end

  // one accumulator per window position, split into halves
  // The low half holds the phase of the next cycle and registers its carry,
  // and the high half adds that carry and the registered high increment, so
  // the high half holds the phase of this cycle with one half-width carry
  // chain in each stage. A restart loads the high half with the position's
  // multiple and the low half with that multiple plus the next increment,
  // which is 8 steps or none.
  wire advance = rst_n && !flush && advance_next;
  wire [HALF_W-1:0] increment_low_next = increment_next[HALF_W-1:0];

  reg [WINDOW_SAMPLES*HALF_W-1:0] low_reg;
  reg [WINDOW_SAMPLES-1:0] carry_reg;
  reg [WINDOW_SAMPLES*HALF_W-1:0] high_reg;

  genvar position;
  generate
    for (position = 0; position < WINDOW_SAMPLES; position = position + 1) begin : g_phase
      wire [NCO_W-1:0] start = multiples[position*NCO_W+:NCO_W];
      wire [HALF_W-1:0] start_ahead = ahead_multiples[position*HALF_W+:HALF_W];
      wire [HALF_W-1:0] restart_low = advance ? start_ahead : start[HALF_W-1:0];
      wire [LOW_W-1:0] low_sum = {1'b0, low_reg[position*HALF_W+:HALF_W]} +
          {1'b0, increment_low_next};

      always @(posedge clk) begin
        if (load && restart) begin
          low_reg[position*HALF_W+:HALF_W]  <= restart_low;
          high_reg[position*HALF_W+:HALF_W] <= start[NCO_W-1:HALF_W];
        end else begin
          low_reg[position*HALF_W+:HALF_W] <= low_sum[HALF_W-1:0];
          high_reg[position*HALF_W+:HALF_W] <= high_reg[position*HALF_W+:HALF_W] +
              increment_high_reg + {{(HALF_W - 1) {1'b0}}, carry_reg[position]};
        end
      end

      // The carry is zero while the walk stands, as the increment is, which
      // also keeps an unknown low half before the first restart from
      // reaching it.
      always @(posedge clk) begin
        if (!advance) begin
          carry_reg[position] <= 1'b0;
        end else if (load && restart) begin
          carry_reg[position] <= taken_carry_reg[position];
        end else begin
          carry_reg[position] <= low_sum[HALF_W];
        end
      end

      assign phase_msbs[position*TRIG_W+:TRIG_W] = high_reg[(position+1)*HALF_W-1-:TRIG_W];
    end
  endgenerate

endmodule
