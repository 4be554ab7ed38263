module sacq_trk_loop_lock (
    fe_gclk,
    state,
    step,
    lock_cfg,
    lock_time,
    pull_in_cfg,
    ms,
    ip,
    qp,
    sum,
    cordic_done,
    cordic_angle,
    lf,
    ok,
    bad,
    block_active,
    ib,
    qb,
    ih,
    qh,
    ab,
    imax,
    imin,
    ibp,
    maxp,
    minp,
    abp,
    ihp,
    qhp,
    synced,
    no_bits,
    best,
    track,
    pull,
    mode_count,
    alu_issue,
    alu_first,
    alu_negate,
    alu_shift,
    alu_a,
    alu_b,
    block_write,
    block_active_next,
    ib_next,
    qb_next,
    ih_next,
    qh_next,
    ab_next,
    imax_next,
    imin_next,
    close,
    prior_block_write,
    prior_half_write,
    block_x,
    block_y,
    lf_write,
    lf_next,
    ok_next,
    bad_next,
    lock_write,
    pull_next,
    mode_count_next,
    track_next,
    lost
);

  `include "sacq_trk_defs.vh"
  `include "sacq_trk_loop_defs.vh"

  localparam integer SPLIT = 12;
  localparam integer HIGH_W = PAIR_W - SPLIT;
  localparam integer ERROR_W = ANGLE_W + LOCK_ERROR_SHIFT;
  localparam integer STEP_SUM_W = LOCK_FILTER_W + 3;
  localparam integer LIMIT_W = LOCK_FILTER_W + 1;
  localparam integer LAST_MS_INDEX = MS_PER_BIT - 1;
  localparam integer HALF_BLOCK = MS_PER_BIT / 2;
  localparam integer HALF_LAST_INDEX = HALF_BLOCK - 1;
  localparam integer HALF_COPY_INDEX = HALF_BLOCK / 2 - 1;
  localparam integer SECOND_COPY_INDEX = HALF_BLOCK + HALF_COPY_INDEX;
  localparam [MS_W-1:0] LAST_MS = LAST_MS_INDEX[MS_W-1:0];
  localparam [MS_W-1:0] HALF_FIRST = HALF_BLOCK[MS_W-1:0];
  localparam [MS_W-1:0] HALF_LAST = HALF_LAST_INDEX[MS_W-1:0];
  localparam [MS_W-1:0] HALF_COPY = HALF_COPY_INDEX[MS_W-1:0];
  localparam [MS_W-1:0] SECOND_COPY = SECOND_COPY_INDEX[MS_W-1:0];
  localparam [3:0] SHIFT_LIMIT = 4'd15;
  localparam [ANGLE_W-1:0] ZERO_ERROR = QUARTER_TURN[ANGLE_W-1:0];
  localparam [LOCK_FILTER_W-1:0] LF_START = LOCK_FILTER_START[LOCK_FILTER_W-1:0];
  localparam integer WEAK_W = PAIR_W + WEAK_FACTOR_W;
  localparam [WEAK_W-1:0] BIT_FACTOR = WEAK_BIT_FACTOR[WEAK_W-1:0];
  localparam [WEAK_W-1:0] BLOCK_FACTOR = WEAK_BLOCK_FACTOR[WEAK_W-1:0];
  localparam [WEAK_W-1:0] BLOCK_MAGNITUDE_FACTOR = WEAK_BLOCK_MAGNITUDE_FACTOR[WEAK_W-1:0];
  localparam [WEAK_W-1:0] WINDOW_IN_FACTOR = WEAK_WINDOW_IN_FACTOR[WEAK_W-1:0];
  localparam [WEAK_W-1:0] WINDOW_QUAD_FACTOR = WEAK_WINDOW_QUAD_FACTOR[WEAK_W-1:0];

  input wire fe_gclk;
  input wire [STATE_CODE_W-1:0] state;
  input wire [STEP_COUNT_W-1:0] step;
  input wire [TRK_DATA_W-1:0] lock_cfg;
  input wire [TRK_DATA_W-1:0] lock_time;
  input wire [TRK_DATA_W-1:0] pull_in_cfg;
  input wire [MS_W-1:0] ms;
  input wire [ACC_W-1:0] ip;
  input wire [ACC_W-1:0] qp;
  input wire [SUM_W-1:0] sum;
  input wire cordic_done;
  input wire [ANGLE_W-1:0] cordic_angle;
  input wire [LOCK_FILTER_W-1:0] lf;
  input wire ok;
  input wire bad;
  input wire block_active;
  input wire [BLOCK_SUM_W-1:0] ib;
  input wire [BLOCK_SUM_W-1:0] qb;
  input wire [BLOCK_SUM_W-1:0] ih;
  input wire [BLOCK_SUM_W-1:0] qh;
  input wire [BLOCK_SUM_W-1:0] ab;
  input wire [PREFIX_W-1:0] imax;
  input wire [PREFIX_W-1:0] imin;
  input wire [BLOCK_SUM_W-1:0] ibp;
  input wire [PREFIX_W-1:0] maxp;
  input wire [PREFIX_W-1:0] minp;
  input wire [BLOCK_SUM_W-1:0] abp;
  input wire [BLOCK_SUM_W-1:0] ihp;
  input wire [BLOCK_SUM_W-1:0] qhp;
  input wire synced;
  input wire no_bits;
  input wire [MS_W-1:0] best;
  input wire track;
  input wire [COUNTER_W-1:0] pull;
  input wire [COUNTER_W-1:0] mode_count;
  output reg alu_issue;
  output reg alu_first;
  output reg alu_negate;
  output reg [SHIFT_W-1:0] alu_shift;
  output reg [A_W-1:0] alu_a;
  output reg [B_W-1:0] alu_b;
  output wire block_write;
  output wire block_active_next;
  output wire [BLOCK_SUM_W-1:0] ib_next;
  output wire [BLOCK_SUM_W-1:0] qb_next;
  output wire [BLOCK_SUM_W-1:0] ih_next;
  output wire [BLOCK_SUM_W-1:0] qh_next;
  output wire [BLOCK_SUM_W-1:0] ab_next;
  output wire [PREFIX_W-1:0] imax_next;
  output wire [PREFIX_W-1:0] imin_next;
  output wire close;
  output wire prior_block_write;
  output wire prior_half_write;
  output wire [VALUE_W-1:0] block_x;
  output wire [VALUE_W-1:0] block_y;
  output wire lf_write;
  output wire [LOCK_FILTER_W-1:0] lf_next;
  output wire ok_next;
  output wire bad_next;
  output wire lock_write;
  output wire [COUNTER_W-1:0] pull_next;
  output wire [COUNTER_W-1:0] mode_count_next;
  output wire track_next;
  output wire lost;

  // the register bits above the fields carry nothing for the loop
  /* verilator lint_off UNUSEDSIGNAL */
  wire [7:0] unused_config = lock_cfg[31:24];
  /* verilator lint_on UNUSEDSIGNAL */
  wire [7:0] lock_threshold = lock_cfg[7:0];
  wire [7:0] loss_threshold = lock_cfg[15:8];
  wire [3:0] lock_shift = lock_cfg[19:16];
  wire [3:0] sync_shift = lock_cfg[23:20];

  // block boundaries of the channel as the dump finds it
  wire ten_periods = !no_bits && !synced;
  wire [MS_W-1:0] block_last_ms = (best == {MS_W{1'b0}}) ? LAST_MS : best - 1'b1;
  wire half_start = (ms == {MS_W{1'b0}}) || (ms == HALF_FIRST);
  wire half_end = (ms == HALF_LAST) || (ms == LAST_MS);
  reg block_start;
  reg block_end;

  always @(*) begin
    if (no_bits) begin
      block_start = 1'b1;
      block_end   = 1'b1;
    end else if (synced) begin
      block_start = (ms == best);
      block_end   = (ms == block_last_ms);
    end else begin
      block_start = half_start;
      block_end   = half_end;
    end
  end

  // block sums
  wire [BLOCK_SUM_W-1:0] ip_wide = {{(BLOCK_SUM_W - ACC_W) {ip[ACC_W-1]}}, ip};
  wire [BLOCK_SUM_W-1:0] qp_wide = {{(BLOCK_SUM_W - ACC_W) {qp[ACC_W-1]}}, qp};
  wire [BLOCK_SUM_W-1:0] ip_magnitude = ip[ACC_W-1] ? -ip_wide : ip_wide;
  wire block_running = block_start || block_active;
  wire half_copy = ten_periods && (ms == HALF_COPY || ms == SECOND_COPY);
  wire block_close = block_end && block_running;
  reg close_reg;

  // halves of 10 periods of the prompt magnitudes, for a channel without data bits
  wire [BLOCK_SUM_W-1:0] qp_magnitude = qp[ACC_W-1] ? -qp_wide : qp_wide;
  wire [BLOCK_SUM_W-1:0] ih_half = half_start ? ip_magnitude : ih + ip_magnitude;
  wire [BLOCK_SUM_W-1:0] qh_half = half_start ? qp_magnitude : qh + qp_magnitude;

  assign ib_next = block_start ? ip_wide : block_active ? ib + ip_wide : ib;
  assign qb_next = block_start ? qp_wide : block_active ? qb + qp_wide : qb;
  assign ab_next = block_start ? ip_magnitude : block_active ? ab + ip_magnitude : ab;
  assign ih_next = no_bits ? ih_half : half_copy ? ib_next : ih;
  assign qh_next = no_bits ? qh_half : half_copy ? qb_next : qh;
  assign block_active_next = block_running && !block_end;

  // Prefix extremes of the 10-period block before bit sync. A block start sets IB to IP, so
  // max(0, IP) and min(0, IP) are the extremes of the new IB with the old ones dropped. IMAX is
  // never negative and IMIN never positive, so both are held as magnitudes (imin is -IMIN).
  wire [BLOCK_SUM_W-1:0] imax_wide = {{(BLOCK_SUM_W - PREFIX_W) {1'b0}}, imax};
  wire [BLOCK_SUM_W-1:0] imin_wide = {{(BLOCK_SUM_W - PREFIX_W) {1'b0}}, imin};
  wire [BLOCK_SUM_W-1:0] prefix_negated = -ib_next;
  wire prefix_negative = ib_next[BLOCK_SUM_W-1];
  wire prefix_above = !prefix_negative && (ib_next > imax_wide);
  wire prefix_below = prefix_negative && (prefix_negated > imin_wide);
  wire [PREFIX_W-1:0] prefix_low = ib_next[PREFIX_W-1:0];
  wire [PREFIX_W-1:0] prefix_negated_low = prefix_negated[PREFIX_W-1:0];
  reg [PREFIX_W-1:0] imax_step;
  reg [PREFIX_W-1:0] imin_step;

  always @(*) begin
    imax_step = imax;
    imin_step = imin;
    if (block_start) begin
      imax_step = prefix_negative ? {PREFIX_W{1'b0}} : prefix_low;
      imin_step = prefix_negative ? prefix_negated_low : {PREFIX_W{1'b0}};
    end else begin
      if (prefix_above) imax_step = prefix_low;
      if (prefix_below) imin_step = prefix_negated_low;
    end
  end

  assign imax_next   = ten_periods ? imax_step : imax;
  assign imin_next   = ten_periods ? imin_step : imin;
  assign block_write = (state == ST_PRODUCTS) && (step == 5'd0);

  always @(posedge fe_gclk) begin
    if (block_write) begin
      close_reg <= block_close;
    end
  end

  assign close = close_reg;

  // sums of a bit change after the fifth period
  function [PAIR_W-1:0] pair_of;
    input [BLOCK_SUM_W-1:0] value;
    begin
      pair_of = {{(PAIR_W - BLOCK_SUM_W) {value[BLOCK_SUM_W-1]}}, value};
    end
  endfunction

  wire [PAIR_W-1:0] ib_pair = pair_of(ib);
  wire [PAIR_W-1:0] qb_pair = pair_of(qb);
  wire [PAIR_W-1:0] di = (pair_of(ih) << 1) - ib_pair;
  wire [PAIR_W-1:0] dq = (pair_of(qh) << 1) - qb_pair;

  // DI^2 + DQ^2 - IB^2 - QB^2, each square as two products of a low and a high part
  reg  [PAIR_W-1:0] square_value;

  always @(*) begin
    case (step)
      5'd7, 5'd8: square_value = di;
      5'd9, 5'd10: square_value = dq;
      5'd11, 5'd12: square_value = ib_pair;
      default: square_value = qb_pair;
    endcase
  end

  always @(*) begin
    alu_issue  = 1'b0;
    alu_first  = 1'b0;
    alu_negate = 1'b0;
    alu_shift  = {SHIFT_W{1'b0}};
    alu_a      = square_value;
    alu_b      = {{(B_W - SPLIT) {1'b0}}, square_value[SPLIT-1:0]};
    if (state == ST_PRODUCTS && step >= 5'd7 && step <= 5'd14) begin
      alu_issue  = 1'b1;
      alu_first  = (step == 5'd7);
      alu_negate = (step >= 5'd11);
      if (!step[0]) begin
        alu_shift = SPLIT[SHIFT_W-1:0];
        alu_b = {{(B_W - HIGH_W) {square_value[PAIR_W-1]}}, square_value[PAIR_W-1:SPLIT]};
      end
    end
  end

  wire signed [SUM_W-1:0] square_difference = sum;
  reg half_turn_reg;

  always @(posedge fe_gclk) begin
    if (state == ST_PRODUCTS && step == 5'd16) begin
      half_turn_reg <= ten_periods && (square_difference > 0);
    end
  end

  // block phase pair, turned into the right half plane
  wire [PAIR_W-1:0] pair_i = half_turn_reg ? di : ib_pair;
  wire [PAIR_W-1:0] pair_q = half_turn_reg ? dq : qb_pair;
  wire [VALUE_W-1:0] pair_i_wide = {{(VALUE_W - PAIR_W) {pair_i[PAIR_W-1]}}, pair_i};
  wire [VALUE_W-1:0] pair_q_wide = {{(VALUE_W - PAIR_W) {pair_q[PAIR_W-1]}}, pair_q};
  wire pair_flip = pair_i[PAIR_W-1];
  wire pair_zero = (pair_i == {PAIR_W{1'b0}}) && (pair_q == {PAIR_W{1'b0}});

  assign block_x = pair_flip ? -pair_i_wide : pair_i_wide;
  assign block_y = pair_flip ? -pair_q_wide : pair_q_wide;

  // lock filter
  wire [ANGLE_W-1:0] angle_magnitude = cordic_angle[ANGLE_W-1] ? -cordic_angle : cordic_angle;
  wire [ANGLE_W-1:0] block_error = pair_zero ? ZERO_ERROR : angle_magnitude;
  wire [4:0] lock_shift_slow = {1'b0, lock_shift} + 5'd3;
  reg [3:0] filter_shift;

  always @(*) begin
    if (no_bits) begin
      filter_shift = lock_shift_slow[4] ? SHIFT_LIMIT : lock_shift_slow[3:0];
    end else if (synced) begin
      filter_shift = sync_shift;
    end else begin
      filter_shift = lock_shift;
    end
  end

  wire signed [STEP_SUM_W-1:0] error_wide = {
    {(STEP_SUM_W - ERROR_W) {1'b0}}, block_error, {LOCK_ERROR_SHIFT{1'b0}}
  };
  wire signed [STEP_SUM_W-1:0] lf_wide = {{(STEP_SUM_W - LOCK_FILTER_W) {lf[LOCK_FILTER_W-1]}}, lf};
  wire signed [STEP_SUM_W-1:0] lf_step = (error_wide - lf_wide) >>> filter_shift;
  // the filter keeps its low 24 bits, as the specification wraps it
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [STEP_SUM_W-1:0] lf_sum = lf_wide + lf_step;
  /* verilator lint_on UNUSEDSIGNAL */
  wire signed [LIMIT_W-1:0] lf_compare = {lf_next[LOCK_FILTER_W-1], lf_next};
  wire signed [LIMIT_W-1:0] lock_limit = {
    {(LIMIT_W - 8 - LOCK_THRESHOLD_SHIFT) {1'b0}}, lock_threshold, {LOCK_THRESHOLD_SHIFT{1'b0}}
  };
  wire signed [LIMIT_W-1:0] loss_limit = {
    {(LIMIT_W - 8 - LOCK_THRESHOLD_SHIFT) {1'b0}}, loss_threshold, {LOCK_THRESHOLD_SHIFT{1'b0}}
  };

  // a weak block in track restarts the filter at a quarter turn
  function [WEAK_W-1:0] signed_weak;
    input [BLOCK_SUM_W-1:0] value;
    begin
      signed_weak = {{(WEAK_W - BLOCK_SUM_W) {value[BLOCK_SUM_W-1]}}, value};
    end
  endfunction

  function [WEAK_W-1:0] unsigned_weak;
    input [BLOCK_SUM_W-1:0] value;
    begin
      unsigned_weak = {{(WEAK_W - BLOCK_SUM_W) {1'b0}}, value};
    end
  endfunction

  function [WEAK_W-1:0] prefix_weak;
    input [PREFIX_W-1:0] value;
    begin
      prefix_weak = {{(WEAK_W - PREFIX_W) {1'b0}}, value};
    end
  endfunction

  wire [BLOCK_SUM_W-1:0] ib_magnitude = ib[BLOCK_SUM_W-1] ? -ib : ib;
  wire [WEAK_W-1:0] ab_weak = unsigned_weak(ab);
  wire [WEAK_W-1:0] bit_weak_sum = unsigned_weak(ib_magnitude) * BIT_FACTOR;

  // window of the closing block and the block before it, with IW = IBP + IB and the
  // largest in-phase sum of one sign change M = max(2 max(MAXP, IBP + IMAX) - IW,
  // IW - 2 min(MINP, IBP + IMIN)); minp and imin are magnitudes
  wire [WEAK_W-1:0] ibp_weak = signed_weak(ibp);
  wire [WEAK_W-1:0] window_sum = ibp_weak + signed_weak(ib);
  wire [WEAK_W-1:0] earlier_high = prefix_weak(maxp);
  wire [WEAK_W-1:0] later_high = ibp_weak + prefix_weak(imax);
  wire [WEAK_W-1:0] earlier_low = -prefix_weak(minp);
  wire [WEAK_W-1:0] later_low = ibp_weak - prefix_weak(imin);
  wire [WEAK_W-1:0] window_high = ($signed(
      later_high
  ) > $signed(
      earlier_high
  )) ? later_high : earlier_high;
  wire [WEAK_W-1:0] window_low = ($signed(
      later_low
  ) < $signed(
      earlier_low
  )) ? later_low : earlier_low;
  // both are at least |IW|, so they compare as unsigned
  wire [WEAK_W-1:0] rise = (window_high << 1) - window_sum;
  wire [WEAK_W-1:0] fall = window_sum - (window_low << 1);
  wire [WEAK_W-1:0] change_peak = (rise > fall) ? rise : fall;
  wire [WEAK_W-1:0] block_weak_sum = change_peak * BLOCK_FACTOR;
  wire [WEAK_W-1:0] block_weak_limit = (unsigned_weak(abp) + ab_weak) * BLOCK_MAGNITUDE_FACTOR;

  // halves of a channel without data bits
  wire [WEAK_W-1:0] window_in_sum = (unsigned_weak(ihp) + unsigned_weak(ih)) * WINDOW_IN_FACTOR;
  wire [WEAK_W-1:0] window_quad_sum = (unsigned_weak(qhp) + unsigned_weak(qh)) * WINDOW_QUAD_FACTOR;

  wire bit_weak = synced && (bit_weak_sum < ab_weak);
  wire block_weak = ten_periods && half_end && (block_weak_sum < block_weak_limit);
  wire window_weak = no_bits && half_end && (window_in_sum < window_quad_sum);
  wire weak_dump = track && (bit_weak || block_weak || window_weak);

  assign lf_next = weak_dump ? LF_START : lf_sum[LOCK_FILTER_W-1:0];
  assign ok_next = (lf_compare < lock_limit);
  assign bad_next = (lf_compare > loss_limit);
  assign lf_write = (state == ST_BLOCK) && cordic_done;

  // after its test, every close keeps the closing half for the next window, in pull-in too
  assign prior_block_write = lf_write && ten_periods;
  assign prior_half_write = lf_write && no_bits && half_end;

  // lock counters and mode, from the flags held between closes
  wire lost_next;
  reg  lost_reg;

  sacq_trk_loop_update u_update (
      .lock_time      (lock_time),
      .pull_in_cfg    (pull_in_cfg),
      .ok             (ok),
      .bad            (bad),
      .track          (track),
      .pull           (pull),
      .mode_count     (mode_count),
      .pull_next      (pull_next),
      .mode_count_next(mode_count_next),
      .track_next     (track_next),
      .lost           (lost_next)
  );

  assign lock_write = (state == ST_UPDATE);

  always @(posedge fe_gclk) begin
    if (state == ST_UPDATE) begin
      lost_reg <= lost_next;
    end
  end

  assign lost = lost_reg;

endmodule
