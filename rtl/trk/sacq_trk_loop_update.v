module sacq_trk_loop_update (
    input  wire [31:0] lock_time,
    input  wire [31:0] pull_in_cfg,
    input  wire        ok,
    input  wire        bad,
    input  wire        track,
    input  wire [15:0] pull,
    input  wire [15:0] mode_count,
    output wire [15:0] pull_next,
    output wire [15:0] mode_count_next,
    output wire        track_next,
    output wire        lost
);

  localparam integer COUNTER_W = 16;
  localparam [COUNTER_W-1:0] COUNTER_MAX = {COUNTER_W{1'b1}};
  localparam [COUNTER_W-1:0] COUNTER_ONE = {{(COUNTER_W - 1) {1'b0}}, 1'b1};

  // the pull-in field's top half is the bit synchronizer's margin and a spare byte
  /* verilator lint_off UNUSEDSIGNAL */
  wire [15:0] unused_pull_in = pull_in_cfg[31:16];
  /* verilator lint_on UNUSEDSIGNAL */

  // limits, where 0 acts as 1
  wire [COUNTER_W-1:0] lock_limit = (lock_time[15:0] == 16'd0) ? COUNTER_ONE : lock_time[15:0];
  wire [COUNTER_W-1:0] loss_limit = (lock_time[31:16] == 16'd0) ? COUNTER_ONE : lock_time[31:16];
  wire [COUNTER_W-1:0] pull_limit = (pull_in_cfg[15:0] == 16'd0) ? COUNTER_ONE : pull_in_cfg[15:0];

  // The mode counter is lock_count in pull-in and loss_count in track. Each
  // of the two stays 0 in the other mode and both are 0 at the switch, so
  // one field holds both.
  wire [COUNTER_W-1:0] count_up = (mode_count == COUNTER_MAX) ? mode_count : mode_count + 1'b1;
  wire [COUNTER_W-1:0] count_down = (mode_count == {COUNTER_W{1'b0}}) ? mode_count : mode_count - 1'b1;

  // pull-in
  wire [COUNTER_W-1:0] pull_step = (pull == COUNTER_MAX) ? pull : pull + 1'b1;
  wire [COUNTER_W-1:0] lock_run = ok ? count_up : {COUNTER_W{1'b0}};
  wire locked = !track && (lock_run >= lock_limit);
  wire pull_expired = (pull_step >= pull_limit);

  // track, with a loss count that decays
  wire [COUNTER_W-1:0] loss_run = bad ? count_up : count_down;

  assign pull_next = track ? pull : pull_step;
  assign mode_count_next = track ? loss_run : locked ? {COUNTER_W{1'b0}} : lock_run;
  assign track_next = track || locked;
  assign lost = track ? (loss_run >= loss_limit) : (!locked && pull_expired);

endmodule
