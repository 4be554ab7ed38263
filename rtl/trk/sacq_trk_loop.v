module sacq_trk_loop (
    input  wire          fe_gclk,
    input  wire          fe_rst_n,
    input  wire [  11:0] ch_req,
    input  wire [  23:0] ch_req_kind,
    input  wire [1403:0] ch_dump,
    input  wire [ 383:0] ch_seed_doppler,
    input  wire [  11:0] ch_seed_no_bits,
    output wire [  11:0] take,
    output wire [  11:0] done,
    output wire [  11:0] res_valid,
    output wire [ 102:0] res_data,
    input  wire [  31:0] if_step,
    input  wire [  31:0] pll_pull_in,
    input  wire [  31:0] pll_track,
    input  wire [  31:0] fll_gain,
    input  wire [  31:0] dll_gain,
    input  wire [  31:0] lock_cfg,
    input  wire [  31:0] lock_time,
    input  wire [  31:0] pull_in_cfg,
    input  wire [  31:0] cn0_cfg,
    input  wire          ram_sleep,
    output wire          busy
);

  `include "sacq_trk_defs.vh"

  localparam integer CH = TRK_CHANNELS;
  localparam integer CHANNEL_W = TRK_CHANNEL_W;

  // state RAM: nine 64-bit words per channel, words 0 to 7 at {channel, word}
  // and word 8 at 96 + channel, in one 128 x 64 macro
  localparam integer RAM_DEPTH = 128;
  localparam integer RAM_WIDTH = 64;
  localparam integer RAM_ADDR_W = 7;
  localparam integer WORDS = 9;
  localparam integer WORD_W = 4;
  localparam integer STATE_W = WORDS * RAM_WIDTH;
  localparam integer WAKE_CYCLES = 4;
  localparam integer SETTLE_W = 3;
  localparam integer READ_LATENCY = 3;
  localparam integer LAST_WORD_INDEX = WORDS - 1;
  localparam [WORD_W-1:0] LAST_WORD = LAST_WORD_INDEX[WORD_W-1:0];
  localparam [SETTLE_W-1:0] SETTLED = WAKE_CYCLES[SETTLE_W-1:0];

  // loop state fields
  localparam integer COUNTER_W = 16;
  localparam integer LD_W = LOCK_W;
  localparam integer COUNT_CN0_W = CN0_LOG_MAX + 1;
  localparam integer W_LSB = 0;
  localparam integer IPP_LSB = W_LSB + FREQ_W;
  localparam integer QPP_LSB = IPP_LSB + ACC_W;
  localparam integer LD_LSB = QPP_LSB + ACC_W;
  localparam integer LP_LSB = LD_LSB + LD_W;
  localparam integer PULL_LSB = LP_LSB + LD_W;
  localparam integer LOCK_COUNT_LSB = PULL_LSB + COUNTER_W;
  localparam integer LOSS_COUNT_LSB = LOCK_COUNT_LSB + COUNTER_W;
  localparam integer TRACK_BIT = LOSS_COUNT_LSB + COUNTER_W;
  localparam integer SYNCED_BIT = TRACK_BIT + 1;
  localparam integer NO_BITS_BIT = SYNCED_BIT + 1;
  localparam integer ACTIVE_BIT = NO_BITS_BIT + 1;
  localparam integer BEST_LSB = ACTIVE_BIT + 1;
  localparam integer BEST_COUNT_LSB = BEST_LSB + MS_W;
  localparam integer SECOND_LSB = BEST_COUNT_LSB + HIST_W;
  localparam integer BIT_SUM_LSB = SECOND_LSB + HIST_W;
  localparam integer BIT_INDEX_LSB = BIT_SUM_LSB + BIT_SUM_W;
  localparam integer S1_LSB = BIT_INDEX_LSB + BIT_INDEX_W;
  localparam integer S2_LSB = S1_LSB + CN0_S1_W;
  localparam integer CN0_COUNT_LSB = S2_LSB + CN0_S2_W;
  localparam integer CN0_LSB = CN0_COUNT_LSB + COUNT_CN0_W;
  localparam integer HIST_LSB = CN0_LSB + CN0_W;

  // arithmetic
  localparam integer A_W = 25;
  localparam integer B_W = 18;
  localparam integer SUM_W = 58;
  localparam integer SHIFT_W = 5;
  localparam integer VALUE_W = 38;
  localparam integer NBP_W = 36;
  localparam integer LOG_W = 56;
  localparam integer DEN_W = LOG_W + 1;
  localparam integer EXPONENT_W = 6;
  localparam integer MANTISSA_W = 18;
  localparam integer CN0_SUM_W = 32;
  localparam integer HALF_S1_W = CN0_S1_W / 2;
  localparam integer LD_SCALED_W = LD_W + 8;
  localparam [COUNTER_W-1:0] COUNTER_MAX = {COUNTER_W{1'b1}};
  localparam [HIST_W-1:0] HIST_MAX = {HIST_W{1'b1}};
  localparam [MS_W-1:0] LAST_MS = 5'd19;
  localparam [STEP_W-1:0] CODE_BASE = TRK_CODE_NOMINAL;
  localparam [B_W-1:0] AID_CONSTANT = AID_K[B_W-1:0];
  localparam [A_W-1:0] LOG_CONSTANT = LOG2_DB[A_W-1:0];
  localparam [3:0] LOG_LIMIT = CN0_LOG_MAX[3:0];
  localparam [CN0_W-1:0] CN0_FULL = CN0_MAX[CN0_W-1:0];

  // sequencer states
  localparam integer STATE_CODE_W = 4;
  localparam [STATE_CODE_W-1:0] ST_IDLE = 4'd0;
  localparam [STATE_CODE_W-1:0] ST_TAKE = 4'd1;
  localparam [STATE_CODE_W-1:0] ST_SEED = 4'd2;
  localparam [STATE_CODE_W-1:0] ST_FINISH = 4'd3;
  localparam [STATE_CODE_W-1:0] ST_PLL = 4'd4;
  localparam [STATE_CODE_W-1:0] ST_CROSS = 4'd5;
  localparam [STATE_CODE_W-1:0] ST_FLL = 4'd6;
  localparam [STATE_CODE_W-1:0] ST_EARLY = 4'd7;
  localparam [STATE_CODE_W-1:0] ST_LATE = 4'd8;
  localparam [STATE_CODE_W-1:0] ST_DIVIDE = 4'd9;
  localparam [STATE_CODE_W-1:0] ST_PRODUCTS = 4'd10;
  localparam [STATE_CODE_W-1:0] ST_UPDATE = 4'd11;
  localparam [STATE_CODE_W-1:0] ST_CN0 = 4'd12;
  localparam [STATE_CODE_W-1:0] ST_WRITE = 4'd13;
  localparam [STATE_CODE_W-1:0] ST_RESULT = 4'd14;
  localparam integer STEP_COUNT_W = 5;

  // configuration fields
  /* verilator lint_off UNUSEDSIGNAL */
  wire [23:0] unused_config = {lock_cfg[31:20], pull_in_cfg[31:24], cn0_cfg[15:12]};
  wire [ 7:0] unused_log = cn0_cfg[11:4];
  /* verilator lint_on UNUSEDSIGNAL */
  wire [GAIN_W-1:0] k1_pull_in = pll_pull_in[15:0];
  wire [GAIN_W-1:0] k2_pull_in = pll_pull_in[31:16];
  wire [GAIN_W-1:0] k1_track = pll_track[15:0];
  wire [GAIN_W-1:0] k2_track = pll_track[31:16];
  wire [7:0] lock_threshold = lock_cfg[7:0];
  wire [7:0] loss_threshold = lock_cfg[15:8];
  wire [3:0] lock_shift = lock_cfg[19:16];
  wire [COUNTER_W-1:0] lock_limit = (lock_time[15:0] == 16'd0) ? 16'd1 : lock_time[15:0];
  wire [COUNTER_W-1:0] loss_limit = (lock_time[31:16] == 16'd0) ? 16'd1 : lock_time[31:16];
  wire [COUNTER_W-1:0] pull_limit = (pull_in_cfg[15:0] == 16'd0) ? 16'd1 : pull_in_cfg[15:0];
  wire [HIST_W-1:0] bitsync_margin = pull_in_cfg[23:16];
  wire [3:0] cn0_log = (cn0_cfg[3:0] > LOG_LIMIT) ? LOG_LIMIT : cn0_cfg[3:0];
  wire [15:0] cn0_offset = cn0_cfg[31:16];

  // sequencer and request registers
  reg  [STATE_CODE_W-1:0] state_reg;
  reg  [STEP_COUNT_W-1:0] step_reg;
  reg                     first_idle_reg;
  reg  [    SETTLE_W-1:0] settle_reg;
  reg  [   CHANNEL_W-1:0] channel_reg;
  reg  [   CHANNEL_W-1:0] last_reg;
  reg  [     STATE_W-1:0] loop_reg;
  reg  [       ACC_W-1:0] ie_reg;
  reg  [       ACC_W-1:0] qe_reg;
  reg  [       ACC_W-1:0] ip_reg;
  reg  [       ACC_W-1:0] qp_reg;
  reg  [       ACC_W-1:0] il_reg;
  reg  [       ACC_W-1:0] ql_reg;
  reg  [       GEN_W-1:0] generation_reg;
  reg  [        MS_W-1:0] ms_reg;

  wire                    awake;
  wire                    cordic_done;
  wire [    CORDIC_W-1:0] cordic_magnitude;
  wire [     ANGLE_W-1:0] cordic_angle;
  wire [       SUM_W-1:0] sum;
  wire [  EXPONENT_W-1:0] log_exponent;
  wire [  MANTISSA_W-1:0] log_mantissa;
  wire [    CORDIC_W-1:0] scaled0;
  wire [    CORDIC_W-1:0] scaled1;
  wire [    CORDIC_W-1:0] scaled2;
  wire [    CORDIC_W-1:0] scaled3;

  // The kind is read in the take cycle, because a stop can replace a waiting
  // dump request between the grant and the take.
  wire take_valid = ch_req[channel_reg];
  wire [REQ_KIND_W-1:0] take_kind = ch_req_kind[channel_reg*REQ_KIND_W+:REQ_KIND_W];

  // round-robin arbiter, starting after the channel served last
  reg  [   CHANNEL_W-1:0] grant_channel;
  reg                     grant_found;
  integer                 candidate;

  always @(*) begin
    grant_channel = {CHANNEL_W{1'b0}};
    grant_found   = 1'b0;
    for (candidate = CH - 1; candidate >= 0; candidate = candidate - 1) begin
      if (ch_req[candidate]) begin
        grant_channel = candidate[CHANNEL_W-1:0];
        grant_found   = 1'b1;
      end
    end
    for (candidate = CH - 1; candidate >= 0; candidate = candidate - 1) begin
      if (ch_req[candidate] && (candidate[CHANNEL_W-1:0] > last_reg)) begin
        grant_channel = candidate[CHANNEL_W-1:0];
      end
    end
  end

  // A request after an idle stretch waits WAKE_CYCLES clocked cycles of a
  // low sleep, because the RAM's wake-up shift register stops with the
  // engine's clock and may still show awake from before a sleep.
  wire ram_ready = awake && (first_idle_reg || settle_reg == SETTLED);
  wire grant = (state_reg == ST_IDLE) && grant_found && ram_ready;

  always @(posedge fe_gclk) begin
    if (!fe_rst_n) begin
      settle_reg <= {SETTLE_W{1'b0}};
    end else if (ram_sleep || (first_idle_reg && !grant)) begin
      settle_reg <= {SETTLE_W{1'b0}};
    end else if (settle_reg != SETTLED) begin
      settle_reg <= settle_reg + 1'b1;
    end
  end

  // loop state views
  wire signed [FREQ_W-1:0] w_state = loop_reg[W_LSB+:FREQ_W];
  wire signed [ACC_W-1:0] ipp_state = loop_reg[IPP_LSB+:ACC_W];
  wire signed [ACC_W-1:0] qpp_state = loop_reg[QPP_LSB+:ACC_W];
  wire signed [LD_W-1:0] ld_state = loop_reg[LD_LSB+:LD_W];
  wire signed [LD_W-1:0] lp_state = loop_reg[LP_LSB+:LD_W];
  wire [COUNTER_W-1:0] pull_state = loop_reg[PULL_LSB+:COUNTER_W];
  wire [COUNTER_W-1:0] lock_count_state = loop_reg[LOCK_COUNT_LSB+:COUNTER_W];
  wire [COUNTER_W-1:0] loss_count_state = loop_reg[LOSS_COUNT_LSB+:COUNTER_W];
  wire track_state = loop_reg[TRACK_BIT];
  wire synced_state = loop_reg[SYNCED_BIT];
  wire no_bits_state = loop_reg[NO_BITS_BIT];
  wire active_state = loop_reg[ACTIVE_BIT];
  wire [MS_W-1:0] best_state = loop_reg[BEST_LSB+:MS_W];
  wire [HIST_W-1:0] best_count_state = loop_reg[BEST_COUNT_LSB+:HIST_W];
  wire [HIST_W-1:0] second_state = loop_reg[SECOND_LSB+:HIST_W];
  wire signed [BIT_SUM_W-1:0] bit_sum_state = loop_reg[BIT_SUM_LSB+:BIT_SUM_W];
  wire [BIT_INDEX_W-1:0] bit_index_state = loop_reg[BIT_INDEX_LSB+:BIT_INDEX_W];
  wire [CN0_S1_W-1:0] s1_state = loop_reg[S1_LSB+:CN0_S1_W];
  wire [CN0_S2_W-1:0] s2_state = loop_reg[S2_LSB+:CN0_S2_W];
  wire [COUNT_CN0_W-1:0] cn0_count_state = loop_reg[CN0_COUNT_LSB+:COUNT_CN0_W];
  wire [CN0_W-1:0] cn0_state = loop_reg[CN0_LSB+:CN0_W];
  wire [HIST_W-1:0] bin_state = loop_reg[HIST_LSB+ms_reg*HIST_W+:HIST_W];

  // gains of the mode before the dump
  wire [GAIN_W-1:0] k1 = track_state ? k1_track : k1_pull_in;
  wire [GAIN_W-1:0] k2 = track_state ? k2_track : k2_pull_in;
  wire [GAIN_W-1:0] kf = track_state ? fll_gain[31:16] : fll_gain[15:0];
  wire [GAIN_W-1:0] kd = track_state ? dll_gain[31:16] : dll_gain[15:0];

  // state RAM reader, which runs beside the phase discriminator
  reg                    reading_reg;
  reg                    loaded_reg;
  reg [      WORD_W-1:0] read_word_reg;
  reg [READ_LATENCY-1:0] read_pipe_reg;
  reg [      WORD_W-1:0] read_pipe_word_reg [0:READ_LATENCY-1];
  wire read_issue = reading_reg && awake;

  always @(posedge fe_gclk) begin
    if (!fe_rst_n) begin
      reading_reg   <= 1'b0;
      loaded_reg    <= 1'b0;
      read_word_reg <= {WORD_W{1'b0}};
      read_pipe_reg <= {READ_LATENCY{1'b0}};
    end else begin
      read_pipe_reg <= {read_pipe_reg[READ_LATENCY-2:0], read_issue};
      if (state_reg == ST_TAKE) begin
        reading_reg   <= take_valid && (take_kind == REQ_DUMP);
        loaded_reg    <= 1'b0;
        read_word_reg <= {WORD_W{1'b0}};
      end else begin
        if (read_issue) begin
          read_word_reg <= read_word_reg + 1'b1;
          if (read_word_reg == LAST_WORD) begin
            reading_reg <= 1'b0;
          end
        end
        if (read_pipe_reg[READ_LATENCY-1] && read_pipe_word_reg[READ_LATENCY-1] == LAST_WORD) begin
          loaded_reg <= 1'b1;
        end
      end
    end
  end

  always @(posedge fe_gclk) begin
    if (read_issue) begin
      read_pipe_word_reg[0] <= read_word_reg;
    end
    if (read_pipe_reg[0]) begin
      read_pipe_word_reg[1] <= read_pipe_word_reg[0];
    end
    if (read_pipe_reg[1]) begin
      read_pipe_word_reg[2] <= read_pipe_word_reg[1];
    end
  end

  // state RAM port
  wire write_issue = (state_reg == ST_SEED || state_reg == ST_WRITE) && awake;
  wire [WORD_W-1:0] access_word = write_issue ? step_reg[WORD_W-1:0] : read_word_reg;
  wire [RAM_ADDR_W-1:0] access_addr = (access_word == LAST_WORD) ? {3'b110, channel_reg} :
      {channel_reg[CHANNEL_W-1:0], access_word[2:0]};
  wire [RAM_WIDTH-1:0] write_data = loop_reg[access_word*RAM_WIDTH+:RAM_WIDTH];
  wire [RAM_WIDTH-1:0] read_data;
  /* verilator lint_off UNUSEDSIGNAL */
  wire ram_ce;
  wire ram_we;
  wire [RAM_ADDR_W-1:0] ram_addr;
  wire [RAM_WIDTH-1:0] ram_wdata;
  /* verilator lint_on UNUSEDSIGNAL */

  sacq_ram_access #(
      .DEPTH(RAM_DEPTH),
      .WIDTH(RAM_WIDTH)
  ) u_state_ram (
      .clk     (fe_gclk),
      .clear   (!fe_rst_n),
      .access  (read_issue || write_issue),
      .write   (write_issue),
      .addr    (access_addr),
      .wdata   (write_data),
      .rdata   (read_data),
      .ram_ce  (ram_ce),
      .ram_we  (ram_we),
      .ram_addr(ram_addr),
      .ram_wdata(ram_wdata),
      .sleep   (ram_sleep),
      .awake   (awake)
  );

  // scaling inputs: the prompt pair, the frequency pair, or the four arms
  function [VALUE_W-1:0] widen;
    input [ACC_W-1:0] value;
    begin
      widen = {{(VALUE_W - ACC_W) {value[ACC_W-1]}}, value};
    end
  endfunction

  reg  [VALUE_W-1:0] cross_reg;
  reg  [VALUE_W-1:0] dot_reg;
  wire               ip_negative = ip_reg[ACC_W-1];
  wire               dot_negative = dot_reg[VALUE_W-1];
  reg  [VALUE_W-1:0] scale_in0;
  reg  [VALUE_W-1:0] scale_in1;
  reg  [VALUE_W-1:0] scale_in2;
  reg  [VALUE_W-1:0] scale_in3;

  always @(*) begin
    scale_in0 = widen(ie_reg);
    scale_in1 = widen(qe_reg);
    scale_in2 = widen(il_reg);
    scale_in3 = widen(ql_reg);
    if (state_reg == ST_PLL) begin
      scale_in0 = ip_negative ? -widen(ip_reg) : widen(ip_reg);
      scale_in1 = ip_negative ? -widen(qp_reg) : widen(qp_reg);
      scale_in2 = {VALUE_W{1'b0}};
      scale_in3 = {VALUE_W{1'b0}};
    end else if (state_reg == ST_FLL) begin
      scale_in0 = dot_negative ? -dot_reg : dot_reg;
      scale_in1 = dot_negative ? -cross_reg : cross_reg;
      scale_in2 = {VALUE_W{1'b0}};
      scale_in3 = {VALUE_W{1'b0}};
    end
  end

  sacq_trk_scale u_scale (
      .value0 (scale_in0),
      .value1 (scale_in1),
      .value2 (scale_in2),
      .value3 (scale_in3),
      .scaled0(scaled0),
      .scaled1(scaled1),
      .scaled2(scaled2),
      .scaled3(scaled3)
  );

  // CORDIC operands
  reg  [CORDIC_W-1:0] late_x_reg;
  reg  [CORDIC_W-1:0] late_y_reg;
  reg  [CORDIC_W-1:0] early_reg;
  reg  [CORDIC_W-1:0] late_reg;
  wire                early_flip = scaled0[CORDIC_W-1];
  wire                late_flip = scaled2[CORDIC_W-1];
  wire [CORDIC_W-1:0] envelope_sum = early_reg + late_reg;
  wire [CORDIC_W-1:0] envelope_difference = early_reg - late_reg;
  wire                cordic_start = (step_reg == {STEP_COUNT_W{1'b0}}) &&
      (state_reg == ST_PLL || state_reg == ST_FLL || state_reg == ST_EARLY ||
       state_reg == ST_LATE || state_reg == ST_DIVIDE);
  reg  [CORDIC_W-1:0] cordic_x;
  reg  [CORDIC_W-1:0] cordic_y;

  always @(*) begin
    cordic_x = scaled0;
    cordic_y = scaled1;
    if (state_reg == ST_EARLY) begin
      cordic_x = early_flip ? -scaled0 : scaled0;
      cordic_y = early_flip ? -scaled1 : scaled1;
    end else if (state_reg == ST_LATE) begin
      cordic_x = late_x_reg;
      cordic_y = late_y_reg;
    end else if (state_reg == ST_DIVIDE) begin
      cordic_x = envelope_sum;
      cordic_y = envelope_difference;
    end
  end

  sacq_trk_cordic u_cordic (
      .fe_gclk  (fe_gclk),
      .fe_rst_n (fe_rst_n),
      .start    (cordic_start),
      .divide   (state_reg == ST_DIVIDE),
      .x_in     (cordic_x),
      .y_in     (cordic_y),
      .done     (cordic_done),
      .magnitude(cordic_magnitude),
      .angle    (cordic_angle)
  );

  always @(posedge fe_gclk) begin
    if (cordic_start && state_reg == ST_EARLY) begin
      late_x_reg <= late_flip ? -scaled2 : scaled2;
      late_y_reg <= late_flip ? -scaled3 : scaled3;
    end
  end

  // multiplier program
  reg  [  ANGLE_W-1:0] theta_reg;
  reg  [  ANGLE_W-1:0] phi_reg;
  reg  [  ANGLE_W-1:0] d_reg;
  reg                  alu_issue;
  reg                  alu_first;
  reg                  alu_negate;
  reg  [  SHIFT_W-1:0] alu_shift;
  reg  [      A_W-1:0] alu_a;
  reg  [      B_W-1:0] alu_b;
  reg  [EXPONENT_W-1:0] exponent_num_reg;
  reg  [EXPONENT_W-1:0] exponent_den_reg;
  wire [STEP_W-1:0] w_step = w_state[FREQ_W-1:FREQ_SHIFT];
  wire [HALF_S1_W-1:0] s1_low = s1_state[HALF_S1_W-1:0];
  wire [HALF_S1_W-1:0] s1_high = s1_state[CN0_S1_W-1:HALF_S1_W];
  wire [EXPONENT_W:0] exponent_difference = {1'b0, exponent_num_reg} - {1'b0, exponent_den_reg};

  function [A_W-1:0] signed_a;
    input [ANGLE_W-1:0] value;
    begin
      signed_a = {{(A_W - ANGLE_W) {value[ANGLE_W-1]}}, value};
    end
  endfunction

  function [A_W-1:0] prompt_a;
    input [ACC_W-1:0] value;
    begin
      prompt_a = {{(A_W - ACC_W) {value[ACC_W-1]}}, value};
    end
  endfunction

  function [B_W-1:0] gain_b;
    input [GAIN_W-1:0] value;
    begin
      gain_b = {{(B_W - GAIN_W) {1'b0}}, value};
    end
  endfunction

  // the frequency products need the previous prompt from the state RAM
  wire cross_wait = (state_reg == ST_CROSS) && (step_reg == {STEP_COUNT_W{1'b0}}) && !loaded_reg;

  always @(*) begin
    alu_issue  = 1'b0;
    alu_first  = 1'b1;
    alu_negate = 1'b0;
    alu_shift  = {SHIFT_W{1'b0}};
    alu_a      = {A_W{1'b0}};
    alu_b      = {B_W{1'b0}};
    if (state_reg == ST_CROSS) begin
      alu_issue = (step_reg <= 5'd3) && !cross_wait;
      alu_first = !step_reg[0];
      case (step_reg[1:0])
        2'd0: begin
          alu_a = prompt_a(ipp_state);
          alu_b = qp_reg;
        end
        2'd1: begin
          alu_a = prompt_a(qpp_state);
          alu_b = ip_reg;
          alu_negate = 1'b1;
        end
        2'd2: begin
          alu_a = prompt_a(ipp_state);
          alu_b = ip_reg;
        end
        default: begin
          alu_a = prompt_a(qpp_state);
          alu_b = qp_reg;
        end
      endcase
    end else if (state_reg == ST_PRODUCTS) begin
      case (step_reg)
        5'd0: begin
          alu_issue = 1'b1;
          alu_a = signed_a(theta_reg);
          alu_b = gain_b(k2);
        end
        5'd1: begin
          alu_issue = 1'b1;
          alu_first = 1'b0;
          alu_shift = FLL_SHIFT[SHIFT_W-1:0];
          alu_a = signed_a(phi_reg);
          alu_b = gain_b(kf);
        end
        5'd2: begin
          alu_issue = 1'b1;
          alu_a = signed_a(theta_reg);
          alu_b = gain_b(k1);
        end
        5'd4: begin
          alu_issue = 1'b1;
          alu_a = {{(A_W - 16) {1'b0}}, w_step[15:0]};
          alu_b = AID_CONSTANT;
        end
        5'd5: begin
          alu_issue = 1'b1;
          alu_first = 1'b0;
          alu_shift = 5'd16;
          alu_a = {{(A_W - 16) {w_step[31]}}, w_step[31:16]};
          alu_b = AID_CONSTANT;
        end
        5'd6: begin
          alu_issue = 1'b1;
          alu_a = signed_a(d_reg);
          alu_b = gain_b(kd);
        end
        5'd7, 5'd9: begin
          alu_issue = 1'b1;
          alu_a = prompt_a(ip_reg);
          alu_b = ip_reg;
        end
        5'd8, 5'd10: begin
          alu_issue = 1'b1;
          alu_first = 1'b0;
          alu_negate = (step_reg == 5'd8);
          alu_a = prompt_a(qp_reg);
          alu_b = qp_reg;
        end
        5'd13, 5'd15: begin
          alu_issue = 1'b1;
          alu_a = {{(A_W - 16) {1'b0}}, lp_state[15:0]};
          alu_b = {{(B_W - 8) {1'b0}}, (step_reg == 5'd13) ? lock_threshold : loss_threshold};
        end
        5'd14, 5'd16: begin
          alu_issue = 1'b1;
          alu_first = 1'b0;
          alu_shift = 5'd16;
          alu_a = {lp_state[LD_W-1], lp_state[LD_W-1:16]};
          alu_b = {{(B_W - 8) {1'b0}}, (step_reg == 5'd14) ? lock_threshold : loss_threshold};
        end
        default: begin
          alu_issue = 1'b0;
        end
      endcase
    end else if (state_reg == ST_CN0) begin
      case (step_reg)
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

  sacq_trk_loop_alu u_alu (
      .fe_gclk (fe_gclk),
      .fe_rst_n(fe_rst_n),
      .issue   (alu_issue),
      .first   (alu_first),
      .negate  (alu_negate),
      .shift   (alu_shift),
      .a       (alu_a),
      .b       (alu_b),
      .sum     (sum)
  );

  // filter results
  wire signed [SUM_W-1:0] sum_signed = sum;
  wire signed [FREQ_W-1:0] w_next = w_state + sum[FREQ_W-1:0];
  wire [STEP_W-1:0] sum_high16 = sum[PROP_SHIFT+:STEP_W];
  wire [STEP_W-1:0] sum_high26 = sum[AID_SHIFT+:STEP_W];
  wire [STEP_W-1:0] carrier_next = if_step + w_step + sum_high16;
  reg [STEP_W-1:0] carrier_reg;
  reg [STEP_W-1:0] code_reg;

  // lock filters
  wire signed [SUM_W-1:0] ld_wide = {{(SUM_W - LD_W) {ld_state[LD_W-1]}}, ld_state};
  wire signed [SUM_W-1:0] lp_wide = {{(SUM_W - LD_W) {lp_state[LD_W-1]}}, lp_state};
  // a filter step lies between the old value and the new power, so its high bits are not read
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [SUM_W-1:0] ld_step = (sum_signed - ld_wide) >>> lock_shift;
  wire signed [SUM_W-1:0] lp_step = (sum_signed - lp_wide) >>> lock_shift;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [LD_W-1:0] ld_next = ld_state + ld_step[LD_W-1:0];
  wire [LD_W-1:0] lp_next = lp_state + lp_step[LD_W-1:0];
  wire signed [SUM_W-1:0] ld_scaled = {{(SUM_W - LD_SCALED_W) {ld_state[LD_W-1]}}, ld_state, 8'd0};
  reg ok_reg;
  reg bad_reg;
  reg [NBP_W-1:0] nbp_reg;

  // lock counters
  wire [COUNTER_W-1:0] pull_step = (pull_state == COUNTER_MAX) ? pull_state : pull_state + 1'b1;
  wire [COUNTER_W-1:0] lock_step = (lock_count_state == COUNTER_MAX) ? lock_count_state :
      lock_count_state + 1'b1;
  wire [COUNTER_W-1:0] lock_count_next = ok_reg ? lock_step : {COUNTER_W{1'b0}};
  wire locked = (lock_count_next >= lock_limit);
  wire pull_expired = (pull_step >= pull_limit);
  wire [COUNTER_W-1:0] loss_up = (loss_count_state == COUNTER_MAX) ? loss_count_state :
      loss_count_state + 1'b1;
  wire [COUNTER_W-1:0] loss_down = (loss_count_state == {COUNTER_W{1'b0}}) ? loss_count_state :
      loss_count_state - 1'b1;
  wire [COUNTER_W-1:0] loss_count_next = bad_reg ? loss_up : loss_down;
  wire lost_next = track_state ? (loss_count_next >= loss_limit) : (!locked && pull_expired);

  // bit synchronizer
  wire bit_sync_run = track_state && !synced_state && !no_bits_state;
  wire sign_change = ip_reg[ACC_W-1] != ipp_state[ACC_W-1];
  wire [HIST_W-1:0] bin_next = (sign_change && bin_state != HIST_MAX) ? bin_state + 1'b1 : bin_state;
  reg [MS_W-1:0] best_next;
  reg [HIST_W-1:0] best_count_next;
  reg [HIST_W-1:0] second_next;

  always @(*) begin
    best_next       = best_state;
    best_count_next = best_count_state;
    second_next     = second_state;
    if (ms_reg == best_state) begin
      best_count_next = bin_next;
    end else if (bin_next > best_count_state) begin
      second_next     = best_count_state;
      best_next       = ms_reg;
      best_count_next = bin_next;
    end else if (bin_next > second_state) begin
      second_next = bin_next;
    end
  end

  wire [HIST_W:0] sync_floor = {1'b0, second_next} + {1'b0, bitsync_margin};
  wire synced_next = ({1'b0, best_count_next} >= sync_floor);

  // data bits
  wire [MS_W-1:0] bit_last_ms = (best_state == {MS_W{1'b0}}) ? LAST_MS : best_state - 1'b1;
  wire bit_first = (ms_reg == best_state);
  wire active_next = bit_first || active_state;
  wire signed [BIT_SUM_W-1:0] ip_wide = {{(BIT_SUM_W - ACC_W) {ip_reg[ACC_W-1]}}, ip_reg};
  wire [BIT_SUM_W-1:0] bit_sum_next = bit_first ? ip_wide : bit_sum_state + ip_wide;
  wire bit_complete = synced_state && active_next && (ms_reg == bit_last_ms);
  reg lost_reg;
  reg bit_valid_reg;
  reg bit_value_reg;
  reg [BIT_INDEX_W-1:0] bit_index_reg;

  // C/N0 sums
  wire [ACC_W-1:0] ip_magnitude = ip_negative ? -ip_reg : ip_reg;
  wire [CN0_S1_W-1:0] s1_next = s1_state + {{(CN0_S1_W - ACC_W) {1'b0}}, ip_magnitude};
  wire [CN0_S2_W-1:0] s2_next = s2_state + {{(CN0_S2_W - NBP_W) {1'b0}}, nbp_reg};
  wire [COUNT_CN0_W-1:0] cn0_count_next = cn0_count_state + 1'b1;
  wire [COUNT_CN0_W-1:0] cn0_period = {{(COUNT_CN0_W - 1) {1'b0}}, 1'b1} << cn0_log;
  wire estimate_next = (cn0_count_next >= cn0_period);

  // C/N0 estimate
  reg [LOG_W-1:0] num_reg;
  reg [DEN_W-1:0] den_reg;
  reg [MANTISSA_W-1:0] mantissa_num_reg;
  reg [MANTISSA_W-1:0] mantissa_den_reg;
  wire [DEN_W-1:0] s2_shifted = {{(DEN_W - CN0_S2_W) {1'b0}}, s2_state} << cn0_log;
  wire [DEN_W-1:0] den_next = s2_shifted - sum[DEN_W-1:0];
  wire [LOG_W-1:0] log_value = (step_reg == 5'd5) ? num_reg : den_reg[LOG_W-1:0];
  wire signed [CN0_SUM_W-1:0] cn0_total = sum[CN0_SUM_W-1:0] +
      {{(CN0_SUM_W - MANTISSA_W) {1'b0}}, mantissa_num_reg} -
      {{(CN0_SUM_W - MANTISSA_W) {1'b0}}, mantissa_den_reg} + CN0_BASE +
      {{(CN0_SUM_W - 24) {cn0_offset[15]}}, cn0_offset, 8'd0} + CN0_ROUND;
  wire signed [CN0_SUM_W-1:0] cn0_shifted = cn0_total >>> CN0_SHIFT;
  wire den_positive = !den_reg[DEN_W-1] && (den_reg != {DEN_W{1'b0}});
  reg [CN0_W-1:0] cn0_next;

  always @(*) begin
    if (!den_positive) begin
      cn0_next = CN0_FULL;
    end else if (num_reg == {LOG_W{1'b0}}) begin
      cn0_next = {CN0_W{1'b0}};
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

  // seeded state
  wire [STEP_W-1:0] seed_doppler = ch_seed_doppler[channel_reg*STEP_W+:STEP_W];
  wire [STATE_W-1:0] seed_state = ({{(STATE_W - FREQ_W) {1'b0}}, seed_doppler, {FREQ_SHIFT{1'b0}}}) |
      ({{(STATE_W - 1) {1'b0}}, ch_seed_no_bits[channel_reg]} << NO_BITS_BIT);

  // sequencer
  wire [DUMP_W-1:0] dump_word = ch_dump[channel_reg*DUMP_W+:DUMP_W];
  wire ram_step = (state_reg == ST_SEED || state_reg == ST_WRITE);
  wire last_write = write_issue && (step_reg[WORD_W-1:0] == LAST_WORD);

  always @(posedge fe_gclk) begin
    if (!fe_rst_n) begin
      state_reg      <= ST_IDLE;
      step_reg       <= {STEP_COUNT_W{1'b0}};
      first_idle_reg <= 1'b0;
      channel_reg    <= {CHANNEL_W{1'b0}};
      last_reg       <= {CHANNEL_W{1'b0}};
    end else begin
      first_idle_reg <= 1'b0;
      if (!ram_step || write_issue) begin
        step_reg <= step_reg + 1'b1;
      end
      case (state_reg)
        ST_IDLE: begin
          step_reg <= {STEP_COUNT_W{1'b0}};
          if (grant) begin
            state_reg   <= ST_TAKE;
            channel_reg <= grant_channel;
            last_reg    <= grant_channel;
          end
        end
        ST_TAKE: begin
          step_reg <= {STEP_COUNT_W{1'b0}};
          if (!take_valid) begin
            state_reg      <= ST_IDLE;
            first_idle_reg <= 1'b1;
          end else if (take_kind == REQ_START) begin
            state_reg <= ST_SEED;
          end else if (take_kind == REQ_DUMP) begin
            state_reg <= ST_PLL;
          end else begin
            state_reg <= ST_FINISH;
          end
        end
        ST_SEED: begin
          if (last_write) begin
            state_reg <= ST_FINISH;
          end
        end
        ST_FINISH: begin
          state_reg      <= ST_IDLE;
          first_idle_reg <= 1'b1;
        end
        ST_PLL, ST_FLL, ST_EARLY, ST_LATE, ST_DIVIDE: begin
          step_reg <= {{(STEP_COUNT_W - 1) {1'b0}}, 1'b1};
          if (cordic_done) begin
            step_reg <= {STEP_COUNT_W{1'b0}};
            case (state_reg)
              ST_PLL: state_reg <= ST_CROSS;
              ST_FLL: state_reg <= ST_EARLY;
              ST_EARLY: state_reg <= ST_LATE;
              ST_LATE: state_reg <= ST_DIVIDE;
              default: state_reg <= ST_PRODUCTS;
            endcase
          end
        end
        ST_CROSS: begin
          if (cross_wait) begin
            step_reg <= step_reg;
          end
          if (step_reg == 5'd5) begin
            state_reg <= ST_FLL;
            step_reg  <= {STEP_COUNT_W{1'b0}};
          end
        end
        ST_PRODUCTS: begin
          if (step_reg == 5'd18) begin
            state_reg <= ST_UPDATE;
            step_reg  <= {STEP_COUNT_W{1'b0}};
          end
        end
        ST_UPDATE: begin
          state_reg <= estimate_next ? ST_CN0 : ST_WRITE;
          step_reg  <= {STEP_COUNT_W{1'b0}};
        end
        ST_CN0: begin
          if (step_reg == 5'd9) begin
            state_reg <= ST_WRITE;
            step_reg  <= {STEP_COUNT_W{1'b0}};
          end
        end
        ST_WRITE: begin
          if (last_write) begin
            state_reg <= ST_RESULT;
          end
        end
        default: begin
          state_reg      <= ST_IDLE;
          first_idle_reg <= 1'b1;
        end
      endcase
    end
  end

  // request capture
  always @(posedge fe_gclk) begin
    if (state_reg == ST_TAKE && take_kind == REQ_DUMP) begin
      ie_reg         <= dump_word[DUMP_IE_LSB+:ACC_W];
      qe_reg         <= dump_word[DUMP_QE_LSB+:ACC_W];
      ip_reg         <= dump_word[DUMP_IP_LSB+:ACC_W];
      qp_reg         <= dump_word[DUMP_QP_LSB+:ACC_W];
      il_reg         <= dump_word[DUMP_IL_LSB+:ACC_W];
      ql_reg         <= dump_word[DUMP_QL_LSB+:ACC_W];
      generation_reg <= dump_word[DUMP_GEN_LSB+:GEN_W];
      ms_reg         <= dump_word[DUMP_MS_LSB+:MS_W];
    end
  end

  // datapath captures
  always @(posedge fe_gclk) begin
    if (cordic_done) begin
      case (state_reg)
        ST_PLL: theta_reg <= cordic_angle;
        ST_FLL: phi_reg <= cordic_angle;
        ST_EARLY: early_reg <= cordic_magnitude;
        ST_LATE: late_reg <= cordic_magnitude;
        default: d_reg <= cordic_angle;
      endcase
    end
    if (state_reg == ST_CROSS && step_reg == 5'd3) begin
      cross_reg <= sum[VALUE_W-1:0];
    end
    if (state_reg == ST_CROSS && step_reg == 5'd5) begin
      dot_reg <= sum[VALUE_W-1:0];
    end
    if (state_reg == ST_PRODUCTS) begin
      case (step_reg)
        5'd4: carrier_reg <= carrier_next;
        5'd7: code_reg <= CODE_BASE + sum_high26;
        5'd8: code_reg <= code_reg + sum_high16;
        5'd12: nbp_reg <= sum[NBP_W-1:0];
        5'd16: ok_reg <= (ld_scaled >= sum_signed);
        5'd18: bad_reg <= (ld_scaled < sum_signed);
        default: begin
        end
      endcase
    end
    if (state_reg == ST_UPDATE) begin
      lost_reg      <= lost_next;
      bit_valid_reg <= bit_complete;
      bit_value_reg <= bit_complete && bit_sum_next[BIT_SUM_W-1];
      bit_index_reg <= bit_complete ? bit_index_state : {BIT_INDEX_W{1'b0}};
    end
    if (state_reg == ST_CN0) begin
      case (step_reg)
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
        default: begin
        end
      endcase
    end
  end

  // loop state updates
  always @(posedge fe_gclk) begin
    if (state_reg == ST_TAKE && take_kind == REQ_START) begin
      loop_reg <= seed_state;
    end
    if (read_pipe_reg[READ_LATENCY-1]) begin
      loop_reg[read_pipe_word_reg[READ_LATENCY-1]*RAM_WIDTH+:RAM_WIDTH] <= read_data;
    end
    if (state_reg == ST_PRODUCTS) begin
      case (step_reg)
        5'd3: loop_reg[W_LSB+:FREQ_W] <= w_next;
        5'd10: loop_reg[LD_LSB+:LD_W] <= ld_next;
        5'd12: loop_reg[LP_LSB+:LD_W] <= lp_next;
        default: begin
        end
      endcase
    end
    if (state_reg == ST_UPDATE) begin
      loop_reg[IPP_LSB+:ACC_W] <= ip_reg;
      loop_reg[QPP_LSB+:ACC_W] <= qp_reg;
      if (!track_state) begin
        loop_reg[PULL_LSB+:COUNTER_W] <= pull_step;
        loop_reg[LOCK_COUNT_LSB+:COUNTER_W] <= locked ? {COUNTER_W{1'b0}} : lock_count_next;
        if (locked) begin
          loop_reg[LOSS_COUNT_LSB+:COUNTER_W] <= {COUNTER_W{1'b0}};
          loop_reg[TRACK_BIT] <= 1'b1;
        end
      end else begin
        loop_reg[LOSS_COUNT_LSB+:COUNTER_W] <= loss_count_next;
      end
      if (bit_sync_run) begin
        loop_reg[HIST_LSB+ms_reg*HIST_W+:HIST_W] <= bin_next;
        loop_reg[BEST_LSB+:MS_W] <= best_next;
        loop_reg[BEST_COUNT_LSB+:HIST_W] <= best_count_next;
        loop_reg[SECOND_LSB+:HIST_W] <= second_next;
        loop_reg[SYNCED_BIT] <= synced_next;
      end
      if (synced_state) begin
        loop_reg[ACTIVE_BIT] <= active_next;
        if (active_next) begin
          loop_reg[BIT_SUM_LSB+:BIT_SUM_W] <= bit_sum_next;
        end
        if (bit_complete) begin
          loop_reg[BIT_INDEX_LSB+:BIT_INDEX_W] <= bit_index_state + 1'b1;
        end
      end
      loop_reg[S1_LSB+:CN0_S1_W] <= s1_next;
      loop_reg[S2_LSB+:CN0_S2_W] <= s2_next;
      loop_reg[CN0_COUNT_LSB+:COUNT_CN0_W] <= cn0_count_next;
    end
    if (state_reg == ST_CN0 && step_reg == 5'd9) begin
      loop_reg[CN0_LSB+:CN0_W] <= cn0_next;
      loop_reg[S1_LSB+:CN0_S1_W] <= {CN0_S1_W{1'b0}};
      loop_reg[S2_LSB+:CN0_S2_W] <= {CN0_S2_W{1'b0}};
      loop_reg[CN0_COUNT_LSB+:COUNT_CN0_W] <= {COUNT_CN0_W{1'b0}};
    end
  end

  // result word
  reg [RES_W-1:0] result_reg;
  wire [MS_W-1:0] position = synced_state ? best_state : {MS_W{1'b0}};

  always @(posedge fe_gclk) begin
    if (last_write && state_reg == ST_WRITE) begin
      result_reg <= {bit_index_reg, bit_value_reg, bit_valid_reg, lost_reg, cn0_state, position,
                     synced_state, ok_reg, track_state, generation_reg, code_reg, carrier_reg};
    end
  end

  // outputs
  wire [CH-1:0] channel_one_hot = {{(CH - 1) {1'b0}}, 1'b1} << channel_reg;

  assign take = (state_reg == ST_TAKE && take_valid) ? channel_one_hot : {CH{1'b0}};
  assign done = (state_reg == ST_FINISH) ? channel_one_hot : {CH{1'b0}};
  assign res_valid = (state_reg == ST_RESULT) ? channel_one_hot : {CH{1'b0}};
  assign res_data = result_reg;
  assign busy = (state_reg != ST_IDLE) || first_idle_reg;

endmodule
