module sacq_trk_channel_checker (
    input wire         fe_gclk,
    input wire         fe_rst_n,
    input wire [ 63:0] count,
    input wire         start_valid,
    input wire [ 63:0] start_sample,
    input wire [ 63:0] end_sample,
    input wire         idle,
    input wire         state_starting,
    input wire         state_stopping,
    input wire         lag_end,
    input wire         epoch,
    input wire         commit_now,
    input wire         results_ready,
    input wire         busy,
    input wire         req,
    input wire [  1:0] req_kind,
    input wire [116:0] dump,
    input wire [ 31:0] seed_doppler,
    input wire         seed_no_bits,
    input wire         take,
    input wire         done,
    input wire [ 17:0] live_status,
    input wire [ 31:0] carrier,
    input wire [ 31:0] code,
    input wire [223:0] meas,
    input wire         lock_event,
    input wire         sync_event,
    input wire         loss_event,
    input wire         overrun_event,
    input wire         bit_valid
);

  `include "sacq_trk_defs.vh"


  wire req_dump = req && req_kind == REQ_DUMP;
  wire req_seed = req && req_kind == REQ_START;
  wire req_stop = req && req_kind == REQ_STOP;
  wire pulses = lock_event || sync_event || loss_event || overrun_event || bit_valid;

  // verilog_format: off

  // engine timing
  a_no_dump_overrun :
  assert property (@(posedge fe_gclk) disable iff (!fe_rst_n) epoch |-> !req_dump || take)
  else $error("channel reached an epoch with its last dump still waiting");

  a_results_in_time :
  assert property (@(posedge fe_gclk) disable iff (!fe_rst_n) commit_now |-> results_ready)
  else $error("channel results missing at their commit sample");

  a_seeded_before_start :
  assert property (@(posedge fe_gclk) disable iff (!fe_rst_n)
      state_starting && !(req_seed && done) |-> count + 1'b1 < start_sample)
  else $error("channel start at %0d not seeded by count %0d", start_sample, count);

  a_stop_retired :
  assert property (@(posedge fe_gclk) disable iff (!fe_rst_n) state_stopping && lag_end |-> !req || done)
  else $error("channel stop not answered by the end of its lag");

  // requests hold until their take or done
  a_dump_held :
  assert property (@(posedge fe_gclk) disable iff (!fe_rst_n)
      req_dump && !take |=> req_dump && $stable(dump))
  else $error("dump request changed before its take");

  a_seed_held :
  assert property (@(posedge fe_gclk) disable iff (!fe_rst_n)
      req_seed && !done && !start_valid |=> req_seed && $stable(seed_doppler) && $stable(seed_no_bits))
  else $error("start request changed before its done");

  a_stop_held :
  assert property (@(posedge fe_gclk) disable iff (!fe_rst_n) req_stop && !done |=> req_stop)
  else $error("stop request dropped before its done");

  a_start_when_idle :
  assert property (@(posedge fe_gclk) disable iff (!fe_rst_n) start_valid |-> idle)
  else $error("start of a channel that is not idle");

  // The clock stops when busy falls. A loss stops it with the pulse
  // registers set, so an idle channel may pulse only for that loss, in the
  // cycle of its commit sample.
  a_quiet_when_not_busy :
  assert property (@(posedge fe_gclk) disable iff (!fe_rst_n) !busy |-> !req)
  else $error("channel clock may stop with a request high");

  a_idle_pulse_only_at_loss :
  assert property (@(posedge fe_gclk) disable iff (!fe_rst_n)
      idle && pulses |-> loss_event && !overrun_event && count == end_sample)
  else $error("idle channel pulses outside the cycle of its loss");

  a_zero_when_idle :
  assert property (@(posedge fe_gclk) disable iff (!fe_rst_n)
      idle |-> carrier == '0 && code == '0 && meas == '0 && live_status == '0)
  else $error("idle channel shows a live value");

  // verilog_format: on

endmodule

bind sacq_trk_channel sacq_trk_channel_checker u_channel_checker (
    .fe_gclk(fe_gclk),
    .fe_rst_n(fe_rst_n),
    .count(count),
    .start_valid(start_valid),
    .start_sample(start_sample_reg),
    .end_sample(end_sample_reg),
    .idle(idle_now),
    .state_starting(state_starting),
    .state_stopping(state_stopping),
    .lag_end(lag_end),
    .epoch(epoch),
    .commit_now(commit_now),
    .results_ready(results_ready),
    .busy(busy),
    .req(req),
    .req_kind(req_kind),
    .dump(dump),
    .seed_doppler(seed_doppler),
    .seed_no_bits(seed_no_bits),
    .take(take),
    .done(done),
    .live_status({
      status[STATUS_CN0_LSB+:CN0_W],
      status[STATUS_POSITION_LSB+:MS_W],
      status[STATUS_SYNC_BIT:STATUS_STATE_LSB]
    }),
    .carrier(carrier),
    .code(code),
    .meas(meas),
    .lock_event(lock_event),
    .sync_event(sync_event),
    .loss_event(loss_event),
    .overrun_event(overrun_event),
    .bit_valid(bit_valid)
);
