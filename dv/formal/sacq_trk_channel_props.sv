module sacq_trk_channel_props (
    input wire fe_gclk,
    input wire fe_rst_n,
    input wire start_accept,
    input wire stop_accept,
    input wire commit_lost,
    input wire epoch,
    input wire sample_step,
    input wire req_dump,
    input wire take,
    input wire res_valid,
    input wire res_accept,
    input wire commit_apply,
    input wire pending_valid
);

  // A run ends at a stop, at a loss and at the next start. A dump, a result
  // in flight and a result waiting for its commit are stale once their run
  // has ended.
  wire run_end = start_accept || stop_accept || commit_lost;

`ifdef FORMAL
  // The proof cuts the epoch to a free input, which may only fire on a
  // sample that the channel processes.
  always @(*) begin
    assume (!epoch || sample_step);
  end
`endif

  reg dump_stale;
  reg flight_stale;
  reg pending_stale;

  always @(posedge fe_gclk) begin
    if (!fe_rst_n) begin
      dump_stale    <= 1'b0;
      flight_stale  <= 1'b0;
      pending_stale <= 1'b0;
    end else begin
      if (epoch) begin
        dump_stale <= 1'b0;
      end else if (run_end) begin
        dump_stale <= 1'b1;
      end

      if (take && req_dump) begin
        flight_stale <= dump_stale || run_end;
      end else if (run_end) begin
        flight_stale <= 1'b1;
      end

      if (res_accept) begin
        pending_stale <= flight_stale || run_end;
      end else if (run_end) begin
        pending_stale <= 1'b1;
      end
    end
  end

  wire commit_stale = res_accept ? flight_stale : pending_stale;

  // no result of an ended run is accepted or committed
  a_channel_accept_current :
  assert property (@(posedge fe_gclk) disable iff (!fe_rst_n) !res_accept || !flight_stale);

  a_channel_commit_current :
  assert property (@(posedge fe_gclk) disable iff (!fe_rst_n) !commit_apply || !commit_stale);

`ifndef FORMAL
  // the same rules as concurrent properties
  s_channel_accept_current :
  assert property (@(posedge fe_gclk) disable iff (!fe_rst_n) res_accept |-> !flight_stale);

  s_channel_commit_current :
  assert property (@(posedge fe_gclk) disable iff (!fe_rst_n) commit_apply |-> !commit_stale);

  s_channel_stop_clears :
  assert property (@(posedge fe_gclk) disable iff (!fe_rst_n) stop_accept |=> !pending_valid);
`endif

`ifdef FORMAL
  // reachable
  c_channel_stale_dropped :
  cover property (@(posedge fe_gclk) disable iff (!fe_rst_n) res_valid && flight_stale && !start_accept);

  c_channel_commit :
  cover property (@(posedge fe_gclk) disable iff (!fe_rst_n) commit_apply && !res_accept);
`endif

endmodule

bind sacq_trk_channel sacq_trk_channel_props u_channel_props (
    .fe_gclk      (fe_gclk),
    .fe_rst_n     (fe_rst_n),
    .start_accept (start_accept),
    .stop_accept  (stop_accept),
    .commit_lost  (commit_lost),
    .epoch        (epoch),
    .sample_step  (sample_step),
    .req_dump     (req_dump),
    .take         (take),
    .res_valid    (res_valid),
    .res_accept   (res_accept),
    .commit_apply (commit_apply),
    .pending_valid(pending_valid_reg)
);
