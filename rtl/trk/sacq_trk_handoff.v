module sacq_trk_handoff (
    input  wire         fe_clk,
    input  wire         fe_rst_n,
    input  wire [ 63:0] count,
    input  wire [ 31:0] if_step,
    input  wire [ 23:0] hit_age,
    input  wire         hit_valid,
    output wire         hit_take,
    input  wire [  7:0] hit_prn,
    input  wire [  7:0] hit_seq,
    input  wire [ 13:0] hit_code_phase,
    input  wire [ 15:0] hit_doppler,
    input  wire [ 63:0] hit_start_count,
    input  wire         sw_start,
    input  wire [  3:0] sw_start_channel,
    input  wire [  9:0] sw_start_g2,
    input  wire [ 63:0] sw_start_sample,
    input  wire [ 31:0] sw_start_code,
    input  wire [ 31:0] sw_start_carrier,
    input  wire         sw_start_no_bits,
    output wire         sw_refused_busy,
    output wire         sw_refused_late,
    output wire         drop_no_channel,
    output wire         drop_bad_prn,
    output wire         drop_ahead,
    output wire         drop_too_old,
    input  wire [ 11:0] ch_idle,
    output wire [ 11:0] start_valid,
    output wire [219:0] start_data
);

  `include "sacq_trk_defs.vh"

  localparam integer CH = TRK_CHANNELS;
  localparam integer FRAC_W = 32;
  localparam integer PRODUCT_W = 2 * STEP_W;
  localparam integer AID_PRODUCT_W = STEP_W + AID_SHIFT;
  localparam integer WORD_W = 32;
  localparam integer PERIOD_K_W = 24;
  localparam integer PERIOD_DOPPLER_W = PERIOD_K_W + DOPPLER_W;

  localparam [WORD_W-1:0] MARGIN_WORD = START_MARGIN;
  localparam [WORD_W-1:0] PERIOD_K_WORD = PERIOD_DOPPLER_K;
  localparam [WORD_W-1:0] AID_K_WORD = AID_K;
  localparam [COUNT_W-1:0] MARGIN = {{(COUNT_W - WORD_W) {1'b0}}, MARGIN_WORD};
  localparam [PERIOD_DOPPLER_W-1:0] PERIOD_K = {
    {(PERIOD_DOPPLER_W - WORD_W) {1'b0}}, PERIOD_K_WORD
  };
  localparam [STEP_W-1:0] CARRIER_K = TRK_DOPPLER_STEP_250HZ;
  localparam [AID_PRODUCT_W-1:0] AID_FACTOR = {{(AID_PRODUCT_W - WORD_W) {1'b0}}, AID_K_WORD};
  localparam [STEP_W-1:0] CODE_NOMINAL = TRK_CODE_NOMINAL;
  localparam [PRN_W-1:0] SBAS_FIRST = SBAS_PRN_FIRST[PRN_W-1:0];
  localparam [PRN_W-1:0] SBAS_LAST = SBAS_PRN_LAST[PRN_W-1:0];

  // code step of a carrier Doppler step, 2^28 + (d x 43,577) >> 26 with d
  // signed; the product is formed modulo 2^(32 + 26), which holds it exactly
  /* verilator lint_off UNUSEDSIGNAL */
  function [STEP_W-1:0] aided_code_step;
    input [STEP_W-1:0] doppler_step;
    reg [AID_PRODUCT_W-1:0] wide;
    reg [AID_PRODUCT_W-1:0] product;
    begin
      wide = {{(AID_PRODUCT_W - STEP_W) {doppler_step[STEP_W-1]}}, doppler_step};
      product = wide * AID_FACTOR;
      aided_code_step = CODE_NOMINAL + product[AID_SHIFT+:STEP_W];
    end
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  reg stepping_reg;
  reg [CH-1:0] reserved_reg;

  // software start, judged in its own cycle
  wire [CH-1:0] sw_select = {{(CH - 1) {1'b0}}, 1'b1} << sw_start_channel;
  wire sw_free = |(sw_select & ch_idle & ~reserved_reg);
  wire [COUNT_W-1:0] earliest = count + MARGIN;
  wire sw_late = sw_start_sample < earliest;
  wire sw_accept = sw_start && sw_free && !sw_late;
  wire [CH-1:0] sw_pick = sw_accept ? sw_select : {CH{1'b0}};
  wire [STEP_W-1:0] sw_doppler = sw_start_carrier - if_step;
  wire [STEP_W-1:0] sw_code_step = aided_code_step(sw_doppler);

  // hit checks in the take cycle
  wire prn_known;
  wire [G2_W-1:0] prn_g2;

  sacq_trk_prn_table u_prn_table (
      .prn  (hit_prn),
      .known(prn_known),
      .g2   (prn_g2)
  );

  assign hit_take = hit_valid && !stepping_reg;

  wire [COUNT_W-1:0] hit_age_wide = {{(COUNT_W - HIT_AGE_W) {1'b0}}, hit_age};
  wire [COUNT_W-1:0] hit_elapsed = count - hit_start_count;
  wire [CH-1:0] available = ch_idle & ~reserved_reg & ~sw_pick;
  wire hit_ahead = hit_start_count > count;
  wire hit_old = hit_elapsed > hit_age_wide;
  wire hit_bad_prn = !prn_known;
  wire hit_no_channel = available == {CH{1'b0}};
  wire hit_keep = hit_take && !hit_bad_prn && !hit_ahead && !hit_old && !hit_no_channel;

  // lowest available channel
  wire [CH-1:0] hit_pick = hit_keep ? available & (~available + 1'b1) : {CH{1'b0}};

  // carrier and code steps of the hit
  wire [STEP_W-1:0] doppler_wide = {{(STEP_W - DOPPLER_W) {hit_doppler[DOPPLER_W-1]}}, hit_doppler};
  wire [STEP_W-1:0] hit_doppler_step = doppler_wide * CARRIER_K;
  wire [PERIOD_DOPPLER_W-1:0] doppler_period_wide = {
    {(PERIOD_DOPPLER_W - DOPPLER_W) {hit_doppler[DOPPLER_W-1]}}, hit_doppler
  };
  wire [PERIOD_DOPPLER_W-1:0] period_shift = doppler_period_wide * PERIOD_K;
  wire [COUNT_W-1:0] hit_period = PERIOD_NOMINAL -
      {{(COUNT_W - PERIOD_DOPPLER_W) {period_shift[PERIOD_DOPPLER_W-1]}}, period_shift};
  wire [COUNT_W-1:0] hit_first_epoch = hit_start_count +
      {{(COUNT_W - CODE_PHASE_W_HIT) {1'b0}}, hit_code_phase};
  wire hit_no_bits = (hit_prn >= SBAS_FIRST) && (hit_prn <= SBAS_LAST);

  // hit held through stepping and the multiply
  reg [CH-1:0] hit_channel_reg;
  reg [G2_W-1:0] hit_g2_reg;
  reg [PRN_W-1:0] hit_prn_reg;
  reg [SEQ_W-1:0] hit_seq_reg;
  reg hit_no_bits_reg;
  reg [STEP_W-1:0] hit_carrier_reg;
  reg [STEP_W-1:0] hit_doppler_step_reg;
  reg [STEP_W-1:0] hit_code_step_reg;
  reg [COUNT_W-1:0] period_reg;
  reg [COUNT_W-1:0] limit_reg;
  reg [COUNT_W-1:0] epoch_whole_reg;
  reg [FRAC_W-1:0] epoch_frac_reg;

  always @(posedge fe_clk) begin
    if (hit_keep) begin
      hit_channel_reg      <= hit_pick;
      hit_g2_reg           <= prn_g2;
      hit_prn_reg          <= hit_prn;
      hit_seq_reg          <= hit_seq;
      hit_no_bits_reg      <= hit_no_bits;
      hit_carrier_reg      <= if_step + hit_doppler_step;
      hit_doppler_step_reg <= hit_doppler_step;
      hit_code_step_reg    <= aided_code_step(hit_doppler_step);
      period_reg           <= hit_period;
      limit_reg            <= earliest;
    end
  end

  // epoch stepping, one code period per cycle, in 2^-32 sample
  wire stepped = epoch_whole_reg >= limit_reg;
  wire [COUNT_W+FRAC_W-1:0] epoch_next = {epoch_whole_reg, epoch_frac_reg} +
      {{FRAC_W{1'b0}}, period_reg};
  wire frac_zero = epoch_frac_reg == {FRAC_W{1'b0}};

  always @(posedge fe_clk) begin
    if (hit_keep) begin
      epoch_whole_reg <= hit_first_epoch;
      epoch_frac_reg  <= {FRAC_W{1'b0}};
    end else if (stepping_reg && !stepped) begin
      epoch_whole_reg <= epoch_next[FRAC_W+:COUNT_W];
      epoch_frac_reg  <= epoch_next[FRAC_W-1:0];
    end
  end

  // T rounds the epoch up, and the code fraction is the distance to it times
  // R0, one 32 by 32 multiply whose low half is dropped
  wire [COUNT_W-1:0] hit_start_sample = epoch_whole_reg + {{(COUNT_W - 1) {1'b0}}, !frac_zero};
  wire [FRAC_W-1:0] gap = -epoch_frac_reg;
  /* verilator lint_off UNUSEDSIGNAL */
  wire [PRODUCT_W-1:0] frac_product = gap * hit_code_step_reg;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [PHASE_W-1:0] hit_frac = frac_product[PRODUCT_W-1:PRODUCT_W-PHASE_W];

  // A software start judged in the same cycle is issued first, and the hit
  // waits one cycle.
  wire hit_issue = stepping_reg && stepped && !sw_accept;

  always @(posedge fe_clk) begin
    if (!fe_rst_n) begin
      stepping_reg <= 1'b0;
    end else if (hit_keep) begin
      stepping_reg <= 1'b1;
    end else if (hit_issue) begin
      stepping_reg <= 1'b0;
    end
  end

  // reservations last until the channel is no longer idle
  always @(posedge fe_clk) begin
    if (!fe_rst_n) begin
      reserved_reg <= {CH{1'b0}};
    end else begin
      reserved_reg <= (reserved_reg & ch_idle) | sw_pick | hit_pick;
    end
  end

  // start bus
  reg [CH-1:0] start_valid_reg;
  reg [START_W-1:0] start_data_reg;

  always @(posedge fe_clk) begin
    if (!fe_rst_n) begin
      start_valid_reg <= {CH{1'b0}};
    end else if (sw_accept) begin
      start_valid_reg <= sw_pick;
    end else if (hit_issue) begin
      start_valid_reg <= hit_channel_reg;
    end else begin
      start_valid_reg <= {CH{1'b0}};
    end
  end

  always @(posedge fe_clk) begin
    if (sw_accept) begin
      start_data_reg <= {
        sw_start_no_bits,
        1'b1,
        {SEQ_W{1'b0}},
        {PRN_W{1'b0}},
        sw_doppler,
        sw_code_step,
        sw_start_carrier,
        sw_start_code,
        sw_start_sample,
        sw_start_g2
      };
    end else if (hit_issue) begin
      start_data_reg <= {
        hit_no_bits_reg,
        1'b0,
        hit_seq_reg,
        hit_prn_reg,
        hit_doppler_step_reg,
        hit_code_step_reg,
        hit_carrier_reg,
        hit_frac,
        hit_start_sample,
        hit_g2_reg
      };
    end
  end

  assign start_valid     = start_valid_reg;
  assign start_data      = start_data_reg;

  // Refusals and drops are flagged in the cycle of their judgement, as the
  // flags of that count. A refused software start can give both reasons.
  assign sw_refused_busy = sw_start && !sw_free;
  assign sw_refused_late = sw_start && sw_late;
  assign drop_bad_prn    = hit_take && hit_bad_prn;
  assign drop_ahead      = hit_take && !hit_bad_prn && hit_ahead;
  assign drop_too_old    = hit_take && !hit_bad_prn && !hit_ahead && hit_old;
  assign drop_no_channel = hit_take && !hit_bad_prn && !hit_ahead && !hit_old && hit_no_channel;

endmodule
