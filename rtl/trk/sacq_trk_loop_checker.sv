module sacq_trk_loop_checker (
    input wire         clk,
    input wire         rst_n,
    input wire [ 11:0] ch_req,
    input wire [ 23:0] ch_req_kind,
    input wire [ 11:0] take,
    input wire [ 11:0] done,
    input wire [ 11:0] res_valid,
    input wire         busy,
    input wire [287:0] config_words,
    input wire [  3:0] state,
    input wire [  3:0] channel,
    input wire         close,
    input wire         lf_write,
    input wire [ 23:0] lf_next,
    input wire         ram_access,
    input wire         awake,
    input wire [  4:0] ms,
    input wire         synced,
    input wire         no_bits,
    input wire         prior_block_write,
    input wire         prior_half_write,
    input wire         average_write,
    input wire [ 15:0] average_next,
    input wire         bit_sum_write,
    input wire         lock_write,
    input wire         track,
    input wire         track_next,
    input wire [ 15:0] mode_count_next
);

  `include "sacq_trk_defs.vh"
  `include "sacq_trk_loop_defs.vh"

  localparam int CH = TRK_CHANNELS;
  localparam int DUMP_LIMIT = 256;
  localparam int WAIT_LIMIT = UPDATE_LAG * 3 / 4;

  // requests and results in flight
  logic [CH-1:0] in_flight;
  int wait_cycles[CH];
  int dump_age;
  logic [287:0] config_past;
  logic busy_past;
  logic [3:0] state_past;

  wire [CH-1:0] dump_taken;
  wire [CH-1:0] start_or_stop;
  genvar c;
  generate
    for (c = 0; c < CH; c++) begin : g_kind
      assign dump_taken[c] = take[c] && ch_req_kind[c*REQ_KIND_W+:REQ_KIND_W] == REQ_DUMP;
      assign start_or_stop[c] = ch_req_kind[c*REQ_KIND_W+:REQ_KIND_W] != REQ_DUMP;
    end
  endgenerate

  always @(posedge clk) begin
    if (!rst_n) begin
      in_flight <= '0;
      dump_age  <= 0;
      for (int k = 0; k < CH; k++) wait_cycles[k] <= 0;
    end else begin
      in_flight <= (in_flight & ~res_valid) | dump_taken;
      dump_age  <= (|dump_taken) ? 1 : (|in_flight && !(|res_valid)) ? dump_age + 1 : 0;
      for (int k = 0; k < CH; k++) begin
        wait_cycles[k] <= (ch_req[k] && !take[k] && !done[k]) ? wait_cycles[k] + 1 : 0;
      end
    end
    config_past <= config_words;
    busy_past   <= busy;
    state_past  <= state;
  end

  // verilog_format: off
  // pulses
  a_one_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0({take, done, res_valid}))
  else $error("more than one of take, done and res_valid");

  a_take_request :
  assert property (@(posedge clk) disable iff (!rst_n) (take & ~ch_req) == '0)
  else $error("take of a channel without a request (take %h req %h)", take, ch_req);

  a_done_request :
  assert property (@(posedge clk) disable iff (!rst_n) (done & ~ch_req) == '0)
  else $error("done of a channel without a request (done %h req %h)", done, ch_req);

  a_done_kind :
  assert property (@(posedge clk) disable iff (!rst_n) (done & ~start_or_stop) == '0)
  else $error("done answers a dump");

  a_result_taken :
  assert property (@(posedge clk) disable iff (!rst_n) (res_valid & ~in_flight) == '0)
  else $error("result of channel %0d without a dump in flight", channel);

  a_pulse_busy :
  assert property (@(posedge clk) disable iff (!rst_n) |{take, done, res_valid} |-> busy)
  else $error("engine pulse while not busy");

  // time bounds
  a_dump_time :
  assert property (@(posedge clk) disable iff (!rst_n) dump_age <= DUMP_LIMIT)
  else $error("dump still in flight %0d cycles after its take", dump_age);

  generate
    for (c = 0; c < CH; c++) begin : g_wait
      a_request_wait :
      assert property (@(posedge clk) disable iff (!rst_n) wait_cycles[c] <= WAIT_LIMIT)
      else $error("channel %0d has waited %0d cycles", c, wait_cycles[c]);
    end
  endgenerate

  // sequencer
  a_block_entry :
  assert property (@(posedge clk) disable iff (!rst_n)
    state == ST_BLOCK && state_past != ST_BLOCK |-> state_past == ST_PRODUCTS && close)
  else $error("block vectoring entered from state %0d with close %0d", state_past, close);

  a_block_skip :
  assert property (@(posedge clk) disable iff (!rst_n)
    state == ST_UPDATE && state_past == ST_PRODUCTS |-> !close)
  else $error("a closing block skipped its vectoring");

  a_filter_write :
  assert property (@(posedge clk) disable iff (!rst_n) lf_write |-> state == ST_BLOCK)
  else $error("lock filter written in state %0d", state);

  // LF moves toward a phase error between 0 and 2^23, so it never turns negative
  a_filter_range :
  assert property (@(posedge clk) disable iff (!rst_n) lf_write |-> !lf_next[23])
  else $error("lock filter negative (%h)", lf_next);

  a_access_awake :
  assert property (@(posedge clk) disable iff (!rst_n) ram_access |-> awake)
  else $error("state RAM access while asleep");

  // the earlier half of a window is kept only when a half closes
  wire half_end = (ms == 5'd9 || ms == 5'd19);

  a_prior_block :
  assert property (@(posedge clk) disable iff (!rst_n)
    prior_block_write |-> lf_write && !no_bits && !synced && half_end)
  else $error("IBP, MAXP, MINP and ABP kept on a dump with m %0d, synced %0d, no bits %0d",
              ms, synced, no_bits);

  a_prior_half :
  assert property (@(posedge clk) disable iff (!rst_n)
    prior_half_write |-> lf_write && no_bits && half_end)
  else $error("IHP and QHP kept on a dump with m %0d, no bits %0d", ms, no_bits);

  // every close of a half keeps it
  a_prior_kept :
  assert property (@(posedge clk) disable iff (!rst_n)
    lf_write && !synced && half_end |-> prior_block_write || prior_half_write)
  else $error("a closing half at m %0d was not kept", ms);

  a_average_track :
  assert property (@(posedge clk) disable iff (!rst_n)
    average_write && track |-> average_next == '0)
  else $error("average phase error %h left by a dump in track", average_next);

  // IBP and bit_sum share their bits, so each is written only in its own mode
  a_bit_sum_synced :
  assert property (@(posedge clk) disable iff (!rst_n) bit_sum_write |-> synced)
  else $error("bit_sum written before bit sync");

  // the shared lock and loss counter starts track at 0
  a_track_count :
  assert property (@(posedge clk) disable iff (!rst_n)
    lock_write && track_next && !track |-> mode_count_next == '0)
  else $error("track entered with the mode counter at %0d", mode_count_next);

  // the configuration stays fixed while the engine works
  a_config_stable :
  assert property (@(posedge clk) disable iff (!rst_n) busy && busy_past |-> config_words == config_past)
  else $error("loop configuration changed during a request");
  // verilog_format: on

endmodule

bind sacq_trk_loop sacq_trk_loop_checker u_loop_checker (
    .clk(fe_gclk),
    .rst_n(fe_rst_n),
    .ch_req(ch_req),
    .ch_req_kind(ch_req_kind),
    .take(take),
    .done(done),
    .res_valid(res_valid),
    .busy(busy),
    .config_words({
      if_step, pll_pull_in, pll_track, fll_gain, dll_gain, lock_cfg, lock_time, pull_in_cfg, cn0_cfg
    }),
    .state(state),
    .channel(channel),
    .close(close),
    .lf_write(lf_write),
    .lf_next(lf_next),
    .ram_access(ram_access),
    .awake(awake),
    .ms(ms_reg),
    .synced(synced),
    .no_bits(no_bits),
    .prior_block_write(prior_block_write),
    .prior_half_write(prior_half_write),
    .average_write(average_write),
    .average_next(average_next),
    .bit_sum_write(bit_sum_write),
    .lock_write(lock_write),
    .track(track),
    .track_next(track_next),
    .mode_count_next(mode_count_next)
);
