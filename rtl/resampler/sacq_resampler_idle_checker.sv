module sacq_resampler_idle_checker (
    clk,
    enable,
    rst_n,
    flush,
    cmd_accept,
    frame_start,
    init,
    fetch_take,
    cmd_valid,
    cmd_fetched,
    cmd_started,
    snap_grant,
    code_grant,
    returned,
    dropped,
    buffer_push,
    buffer_write,
    buffer_pop,
    reserved,
    outstanding,
    drop,
    received,
    start_delay,
    run,
    nco_advance_next,
    nco_increment,
    nco_carry,
    window_valid,
    pair_valid,
    out_valid,
    out_first,
    out_last
);

  parameter COUNT_W = 4;
  parameter READY_W = 3;
  parameter START_STAGES = 4;

  /* verilator lint_off UNUSEDPARAM */
  `include "sacq_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer READY_WORDS = 4;

  input wire clk;
  input wire enable;
  input wire rst_n;
  input wire flush;
  input wire cmd_accept;
  input wire frame_start;
  input wire init;
  input wire fetch_take;
  input wire cmd_valid;
  input wire cmd_fetched;
  input wire cmd_started;
  input wire snap_grant;
  input wire code_grant;
  input wire returned;
  input wire dropped;
  input wire buffer_push;
  input wire buffer_write;
  input wire buffer_pop;
  input wire [COUNT_W-1:0] reserved;
  input wire [COUNT_W-1:0] outstanding;
  input wire [COUNT_W-1:0] drop;
  input wire [READY_W-1:0] received;
  input wire [START_STAGES-1:0] start_delay;
  input wire run;
  input wire nco_advance_next;
  input wire [NCO_W/2-1:0] nco_increment;
  input wire [7:0] nco_carry;
  input wire window_valid;
  input wire pair_valid;
  input wire out_valid;
  input wire out_first;
  input wire out_last;

  // values the registers would take at this edge
  wire grant = snap_grant || code_grant;

  wire cmd_valid_next = cmd_accept ? 1'b1 : init ? 1'b0 : cmd_valid;
  wire cmd_fetched_next = fetch_take ? 1'b1 : init ? 1'b0 : cmd_fetched;
  wire cmd_started_next = init ? 1'b0 : frame_start ? 1'b1 : cmd_started;

  wire [COUNT_W-1:0] reserved_next = reserved + grant - buffer_pop;
  wire [COUNT_W-1:0] outstanding_next = outstanding + grant - returned;
  wire [COUNT_W-1:0] drop_next = drop - dropped;
  wire [READY_W-1:0] received_next = fetch_take ? {READY_W{1'b0}} :
      received + (buffer_push && (32'(received) != READY_WORDS));

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // The unit's clock stops while enable is low, so every register must
  // hold at such an edge. A load flag stands for the data it loads.
  a_idle_flush :
  assert property (!enable |-> !flush)
  else $error("flush with the resampler clock stopped");

  a_idle_command :
  assert property (!enable |-> !cmd_accept && cmd_valid_next == cmd_valid &&
      cmd_fetched_next == cmd_fetched && cmd_started_next == cmd_started)
  else $error("command register would change with the resampler clock stopped");

  // a grant moves the read address on or ends the fetch
  a_idle_fetch :
  assert property (!enable |-> !fetch_take && !grant)
  else $error("word fetch would change with the resampler clock stopped");

  a_idle_accounting :
  assert property (!enable |-> reserved_next == reserved && outstanding_next == outstanding &&
      drop_next == drop && received_next == received)
  else $error("buffer accounting would change with the resampler clock stopped");

  a_idle_buffer :
  assert property (!enable |-> !buffer_write && !buffer_pop)
  else $error("word buffer would be written or read with the resampler clock stopped");

  // The start delay line, the walk and every pipeline stage hold only
  // when empty, because each shifts or loads from the stage before it.
  a_idle_start :
  assert property (!enable |-> !frame_start && start_delay == '0)
  else $error("frame start would move with the resampler clock stopped");

  a_idle_walk :
  assert property (!enable |-> !init && !run)
  else $error("window walk would move with the resampler clock stopped");

  // Lane B's oscillator takes the same load and advance as lane A's. The
  // phase holds when the high increment and the low half's carries are zero
  // and no advance is coming.
  a_idle_carrier :
  assert property (!enable |-> !nco_advance_next && nco_increment == '0 && nco_carry == '0)
  else $error("carrier phase would move with the resampler clock stopped");

  a_idle_pipeline :
  assert property (!enable |-> !window_valid && !pair_valid && !out_valid && !out_first &&
      !out_last)
  else $error("output pipeline would move with the resampler clock stopped");

endmodule

bind sacq_resampler sacq_resampler_idle_checker #(
    .COUNT_W     (COUNT_W),
    .READY_W     (READY_W),
    .START_STAGES(START_STAGES)
) u_resampler_idle_checker (
    .clk             (resampler_gate.CK),
    .enable          (resampler_gate.E || resampler_gate.SE),
    .rst_n           (rst_n),
    .flush           (flush),
    .cmd_accept      (cmd_accept),
    .frame_start     (frame_start),
    .init            (init),
    .fetch_take      (fetch_take),
    .cmd_valid       (cmd_valid_reg),
    .cmd_fetched     (cmd_fetched_reg),
    .cmd_started     (cmd_started_reg),
    .snap_grant      (snap_grant),
    .code_grant      (code_grant),
    .returned        (returned),
    .dropped         (dropped),
    .buffer_push     (buffer_push),
    .buffer_write    (u_buffer.push),
    .buffer_pop      (buffer_pop),
    .reserved        (reserved_reg),
    .outstanding     (outstanding_reg),
    .drop            (drop_reg),
    .received        (received_reg),
    .start_delay     (start_delay_reg),
    .run             (run_reg),
    .nco_advance_next(nco_advance_next),
    .nco_increment   (u_nco_a.increment_high_reg),
    .nco_carry       (u_nco_a.carry_reg),
    .window_valid    (window_valid_reg),
    .pair_valid      (pair_valid_reg),
    .out_valid       (out_valid_reg),
    .out_first       (out_first_reg),
    .out_last        (out_last_reg)
);
