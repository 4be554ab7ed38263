module sacq_trk_loop_update (
    input  wire [31:0] lock_time,
    input  wire [31:0] pull_in_cfg,
    input  wire        ok,
    input  wire        bad,
    input  wire [ 4:0] ms,
    input  wire [17:0] ip,
    input  wire        ip_previous_negative,
    input  wire        track,
    input  wire        synced,
    input  wire        no_bits,
    input  wire        active,
    input  wire [15:0] pull,
    input  wire [15:0] lock_count,
    input  wire [15:0] loss_count,
    input  wire [ 4:0] best,
    input  wire [ 7:0] best_count,
    input  wire [ 7:0] second,
    input  wire [ 7:0] bin,
    input  wire [22:0] bit_sum,
    output wire [15:0] pull_next,
    output wire [15:0] lock_count_next,
    output wire [15:0] loss_count_next,
    output wire        track_next,
    output wire        lost,
    output wire        bit_sync_run,
    output wire [ 7:0] bin_next,
    output reg  [ 4:0] best_next,
    output reg  [ 7:0] best_count_next,
    output reg  [ 7:0] second_next,
    output wire        synced_next,
    output wire        active_next,
    output wire [22:0] bit_sum_next,
    output wire        bit_complete,
    output wire        bit_value
);

  `include "sacq_trk_defs.vh"

  localparam integer COUNTER_W = 16;
  localparam [COUNTER_W-1:0] COUNTER_MAX = {COUNTER_W{1'b1}};
  localparam [COUNTER_W-1:0] COUNTER_ONE = {{(COUNTER_W - 1) {1'b0}}, 1'b1};
  localparam [HIST_W-1:0] HIST_MAX = {HIST_W{1'b1}};
  localparam integer LAST_MS_INDEX = MS_PER_BIT - 1;
  localparam [MS_W-1:0] LAST_MS = LAST_MS_INDEX[MS_W-1:0];

  // the pull-in field's top byte carries nothing for the loop
  /* verilator lint_off UNUSEDSIGNAL */
  wire [7:0] unused_pull_in = pull_in_cfg[31:24];
  /* verilator lint_on UNUSEDSIGNAL */

  // limits, where 0 acts as 1
  wire [COUNTER_W-1:0] lock_limit = (lock_time[15:0] == 16'd0) ? COUNTER_ONE : lock_time[15:0];
  wire [COUNTER_W-1:0] loss_limit = (lock_time[31:16] == 16'd0) ? COUNTER_ONE : lock_time[31:16];
  wire [COUNTER_W-1:0] pull_limit = (pull_in_cfg[15:0] == 16'd0) ? COUNTER_ONE : pull_in_cfg[15:0];
  wire [HIST_W-1:0] bitsync_margin = pull_in_cfg[23:16];

  // pull-in
  wire [COUNTER_W-1:0] pull_step = (pull == COUNTER_MAX) ? pull : pull + 1'b1;
  wire [COUNTER_W-1:0] lock_step = (lock_count == COUNTER_MAX) ? lock_count : lock_count + 1'b1;
  wire [COUNTER_W-1:0] lock_run = ok ? lock_step : {COUNTER_W{1'b0}};
  wire locked = !track && (lock_run >= lock_limit);
  wire pull_expired = (pull_step >= pull_limit);

  // track, with a loss count that decays
  wire [COUNTER_W-1:0] loss_up = (loss_count == COUNTER_MAX) ? loss_count : loss_count + 1'b1;
  wire [COUNTER_W-1:0] loss_down = (loss_count == {COUNTER_W{1'b0}}) ? loss_count : loss_count - 1'b1;
  wire [COUNTER_W-1:0] loss_run = bad ? loss_up : loss_down;

  assign pull_next = track ? pull : pull_step;
  assign lock_count_next = track ? lock_count : locked ? {COUNTER_W{1'b0}} : lock_run;
  assign loss_count_next = locked ? {COUNTER_W{1'b0}} : track ? loss_run : loss_count;
  assign track_next = track || locked;
  assign lost = track ? (loss_run >= loss_limit) : (!locked && pull_expired);

  // bit synchronizer
  wire sign_change = ip[ACC_W-1] != ip_previous_negative;

  assign bit_sync_run = track && !synced && !no_bits;
  assign bin_next = (sign_change && bin != HIST_MAX) ? bin + 1'b1 : bin;

  always @(*) begin
    best_next       = best;
    best_count_next = best_count;
    second_next     = second;
    if (ms == best) begin
      best_count_next = bin_next;
    end else if (bin_next > best_count) begin
      second_next     = best_count;
      best_next       = ms;
      best_count_next = bin_next;
    end else if (bin_next > second) begin
      second_next = bin_next;
    end
  end

  wire [HIST_W:0] sync_floor = {1'b0, second_next} + {1'b0, bitsync_margin};

  assign synced_next = ({1'b0, best_count_next} >= sync_floor);

  // data bits
  wire [MS_W-1:0] bit_last_ms = (best == {MS_W{1'b0}}) ? LAST_MS : best - 1'b1;
  wire bit_first = (ms == best);
  wire [BIT_SUM_W-1:0] ip_wide = {{(BIT_SUM_W - ACC_W) {ip[ACC_W-1]}}, ip};

  assign active_next = bit_first || active;
  assign bit_sum_next = bit_first ? ip_wide : bit_sum + ip_wide;
  assign bit_complete = synced && active_next && (ms == bit_last_ms);
  assign bit_value = bit_complete && bit_sum_next[BIT_SUM_W-1];

endmodule
