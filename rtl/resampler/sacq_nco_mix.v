module sacq_nco_mix (
    input  wire        clk,
    input  wire        enable,
    input  wire        code,
    input  wire        short_window,
    input  wire [15:0] samples,
    input  wire [23:0] phase_msbs,
    output wire [ 6:0] re_sum,
    output wire [ 6:0] im_sum
);

  `include "sacq_defs.vh"

  localparam integer WINDOW_SAMPLES = 8;
  localparam integer PAIRS = WINDOW_SAMPLES / 2;
  localparam integer PRODUCT_W = 4;
  localparam integer PAIR_W = PRODUCT_W + 1;
  localparam integer SUM_W = PAIR_W + 2;

  // mixed samples
  wire [WINDOW_SAMPLES*PRODUCT_W-1:0] re_products;
  wire [WINDOW_SAMPLES*PRODUCT_W-1:0] im_products;

  genvar position;
  generate
    for (position = 0; position < WINDOW_SAMPLES; position = position + 1) begin : g_mix
      wire sign = samples[position*SAMPLE_W+1];
      wire magnitude = samples[position*SAMPLE_W];
      wire [TRIG_W-1:0] phase = phase_msbs[position*TRIG_W+:TRIG_W];

      // the last position is outside the window every 128th output
      wire used = (position != WINDOW_SAMPLES - 1) || !short_window;

      // table signs and doubled entries
      wire cos_negative = !code && (phase[2] ^ phase[1]);
      wire cos_double = !code && !(phase[1] ^ phase[0]);
      wire sin_negative = phase[2];
      wire sin_double = phase[1] ^ phase[0];

      wire [PRODUCT_W-1:0] level = magnitude ? 4'd3 : 4'd1;
      wire [PRODUCT_W-1:0] re_level = cos_double ? level << 1 : level;
      wire [PRODUCT_W-1:0] im_level = sin_double ? level << 1 : level;
      wire re_negative = sign ^ cos_negative;
      wire im_negative = !(sign ^ sin_negative);

      assign re_products[position*PRODUCT_W+:PRODUCT_W] =
          !used ? {PRODUCT_W{1'b0}} : re_negative ? -re_level : re_level;
      assign im_products[position*PRODUCT_W+:PRODUCT_W] =
          (!used || code) ? {PRODUCT_W{1'b0}} : im_negative ? -im_level : im_level;
    end
  endgenerate

  // pair sums
  reg  [PAIRS*PAIR_W-1:0] re_pairs_reg;
  reg  [PAIRS*PAIR_W-1:0] im_pairs_reg;
  wire [PAIRS*PAIR_W-1:0] re_pairs;
  wire [PAIRS*PAIR_W-1:0] im_pairs;

  genvar pair;
  generate
    for (pair = 0; pair < PAIRS; pair = pair + 1) begin : g_pair
      wire signed [PRODUCT_W-1:0] re_low = re_products[(2*pair)*PRODUCT_W+:PRODUCT_W];
      wire signed [PRODUCT_W-1:0] re_high = re_products[(2*pair+1)*PRODUCT_W+:PRODUCT_W];
      wire signed [PRODUCT_W-1:0] im_low = im_products[(2*pair)*PRODUCT_W+:PRODUCT_W];
      wire signed [PRODUCT_W-1:0] im_high = im_products[(2*pair+1)*PRODUCT_W+:PRODUCT_W];
      wire signed [PAIR_W-1:0] re_pair = re_low + re_high;
      wire signed [PAIR_W-1:0] im_pair = im_low + im_high;

      assign re_pairs[pair*PAIR_W+:PAIR_W] = re_pair;
      assign im_pairs[pair*PAIR_W+:PAIR_W] = im_pair;
    end
  endgenerate

  always @(posedge clk) begin
    if (enable) begin
      re_pairs_reg <= re_pairs;
      im_pairs_reg <= im_pairs;
    end
  end

  // window sums
  wire [PAIRS*SUM_W-1:0] re_wide;
  wire [PAIRS*SUM_W-1:0] im_wide;

  generate
    for (pair = 0; pair < PAIRS; pair = pair + 1) begin : g_widen
      wire [PAIR_W-1:0] re_pair = re_pairs_reg[pair*PAIR_W+:PAIR_W];
      wire [PAIR_W-1:0] im_pair = im_pairs_reg[pair*PAIR_W+:PAIR_W];

      assign re_wide[pair*SUM_W+:SUM_W] = {{(SUM_W - PAIR_W) {re_pair[PAIR_W-1]}}, re_pair};
      assign im_wide[pair*SUM_W+:SUM_W] = {{(SUM_W - PAIR_W) {im_pair[PAIR_W-1]}}, im_pair};
    end
  endgenerate

  wire [SUM_W-1:0] re_total = (re_wide[0*SUM_W+:SUM_W] + re_wide[1*SUM_W+:SUM_W]) +
      (re_wide[2*SUM_W+:SUM_W] + re_wide[3*SUM_W+:SUM_W]);
  wire [SUM_W-1:0] im_total = (im_wide[0*SUM_W+:SUM_W] + im_wide[1*SUM_W+:SUM_W]) +
      (im_wide[2*SUM_W+:SUM_W] + im_wide[3*SUM_W+:SUM_W]);

  assign re_sum = re_total;
  assign im_sum = im_total;

endmodule
