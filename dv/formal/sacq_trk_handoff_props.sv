module sacq_trk_handoff_props (
    input wire        fe_clk,
    input wire        fe_rst_n,
    input wire [11:0] ch_idle,
    input wire [11:0] sw_pick,
    input wire [11:0] hit_pick,
    input wire [11:0] start_valid,
    input wire        sw_start,
    input wire        sw_refused_busy,
    input wire [ 3:0] sw_start_channel
);

  wire [11:0] picks = sw_pick | hit_pick;

  // Reservations by the rule: a picked channel is reserved until it is seen
  // out of idle. A pick waits for its start on the start bus.
  reg  [11:0] reserved;
  reg  [11:0] to_start;
  reg  [11:0] started_once;

  always @(posedge fe_clk) begin
    if (!fe_rst_n) begin
      reserved <= 12'd0;
      to_start <= 12'd0;
      started_once <= 12'd0;
    end else begin
      started_once <= started_once | start_valid;
      reserved <= (reserved & ch_idle) | picks;
      to_start <= (to_start & ~start_valid) | picks;
    end
  end

  wire [15:0] requested = 16'd1 << sw_start_channel;

  // no channel picked twice
  a_handoff_one_pick :
  assert property (@(posedge fe_clk) disable iff (!fe_rst_n)
      (sw_pick & hit_pick) == 12'd0 && (sw_pick & (sw_pick - 12'd1)) == 12'd0 &&
      (hit_pick & (hit_pick - 12'd1)) == 12'd0);

  a_handoff_pick_free :
  assert property (@(posedge fe_clk) disable iff (!fe_rst_n) (picks & (reserved | ~ch_idle)) == 12'd0);

  a_handoff_start_once :
  assert property (@(posedge fe_clk) disable iff (!fe_rst_n)
      (start_valid & ~to_start) == 12'd0 && (picks & to_start) == 12'd0);

  a_handoff_busy_refusal :
  assert property (@(posedge fe_clk) disable iff (!fe_rst_n)
      !sw_start || sw_refused_busy == ((requested[11:0] & ch_idle & ~reserved) == 12'd0));

`ifndef FORMAL
  // the same rules as concurrent properties
  for (genvar channel = 0; channel < 12; channel++) begin : g_channel
    s_handoff_reserved :
    assert property (@(posedge fe_clk) disable iff (!fe_rst_n)
        picks[channel] |=> !picks[channel] && (ch_idle[channel] || !to_start[channel]));

    s_handoff_held :
    assert property (@(posedge fe_clk) disable iff (!fe_rst_n)
        reserved[channel] && ch_idle[channel] |-> !picks[channel]);

    s_handoff_started :
    assert property (@(posedge fe_clk) disable iff (!fe_rst_n)
        start_valid[channel] |-> to_start[channel] ##1 !to_start[channel] || picks[channel]);
  end
`endif

`ifdef FORMAL
  // reachable
  c_handoff_both :
  cover property (@(posedge fe_clk) disable iff (!fe_rst_n) sw_pick != 12'd0 && hit_pick != 12'd0);

  c_handoff_reuse :
  cover property (@(posedge fe_clk) disable iff (!fe_rst_n) hit_pick[0] && started_once[0] && sw_pick[1]);
`endif

endmodule

bind sacq_trk_handoff sacq_trk_handoff_props u_handoff_props (
    .fe_clk          (fe_clk),
    .fe_rst_n        (fe_rst_n),
    .ch_idle         (ch_idle),
    .sw_pick         (sw_pick),
    .hit_pick        (hit_pick),
    .start_valid     (start_valid),
    .sw_start        (sw_start),
    .sw_refused_busy (sw_refused_busy),
    .sw_start_channel(sw_start_channel)
);
