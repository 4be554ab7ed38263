module sacq_trk_loop_arb_props #(
    parameter integer CHANNELS  = 12,
    parameter integer CHANNEL_W = 4
) (
    input wire                 fe_gclk,
    input wire                 fe_rst_n,
    input wire [ CHANNELS-1:0] req,
    input wire                 enable,
    input wire                 grant,
    input wire [CHANNEL_W-1:0] grant_channel
);

  localparam integer PASS_W = CHANNEL_W + 1;
  localparam integer PASS_LIMIT_VALUE = CHANNELS - 1;
  localparam [PASS_W-1:0] PASS_LIMIT = PASS_LIMIT_VALUE[PASS_W-1:0];
  localparam integer CHANNELS_VALUE = CHANNELS;
  localparam [CHANNEL_W:0] CHANNEL_COUNT = CHANNELS_VALUE[CHANNEL_W:0];

  // grants to other channels while a channel requests without a grant
  reg     [PASS_W*CHANNELS-1:0] passed;
  reg                           passed_over;
  reg                           granted_requester;
  integer                       channel;

  always @(posedge fe_gclk) begin
    if (!fe_rst_n) begin
      passed <= {(PASS_W * CHANNELS) {1'b0}};
    end else begin
      for (channel = 0; channel < CHANNELS; channel = channel + 1) begin
        if (!req[channel] || (grant && grant_channel == channel[CHANNEL_W-1:0])) begin
          passed[channel*PASS_W+:PASS_W] <= {PASS_W{1'b0}};
        end else if (grant && passed[channel*PASS_W+:PASS_W] != {PASS_W{1'b1}}) begin
          passed[channel*PASS_W+:PASS_W] <= passed[channel*PASS_W+:PASS_W] + 1'b1;
        end
      end
    end
  end

  always @(*) begin
    passed_over = 1'b0;
    granted_requester = 1'b0;
    for (channel = 0; channel < CHANNELS; channel = channel + 1) begin
      if (passed[channel*PASS_W+:PASS_W] > PASS_LIMIT) begin
        passed_over = 1'b1;
      end
      if (req[channel] && grant_channel == channel[CHANNEL_W-1:0]) begin
        granted_requester = 1'b1;
      end
    end
  end

  // a grant whenever enabled with a request, and only to a requesting channel
  a_arb_grant :
  assert property (@(posedge fe_gclk) disable iff (!fe_rst_n) grant == (enable && req != {CHANNELS{1'b0}}));

  a_arb_grant_requester :
  assert property (@(posedge fe_gclk) disable iff (!fe_rst_n)
      !grant || (granted_requester && {1'b0, grant_channel} < CHANNEL_COUNT));

  // a waiting channel is granted before any other channel is granted twice
  a_arb_fair :
  assert property (@(posedge fe_gclk) disable iff (!fe_rst_n) !passed_over);

`ifndef FORMAL
  // the same rules as concurrent properties
  s_arb_grant :
  assert property (@(posedge fe_gclk) disable iff (!fe_rst_n)
      enable && req != {CHANNELS{1'b0}} |-> grant && req[grant_channel]);

  s_arb_idle :
  assert property (@(posedge fe_gclk) disable iff (!fe_rst_n) !enable || req == {CHANNELS{1'b0}} |-> !grant);

  for (genvar index = 0; index < CHANNELS; index++) begin : g_channel
    s_arb_fair :
    assert property (@(posedge fe_gclk) disable iff (!fe_rst_n)
        req[index] && grant && grant_channel != index |-> passed[index*PASS_W+:PASS_W] < PASS_LIMIT);
  end
`endif

`ifdef FORMAL
  // reachable
  c_arb_last_waits :
  cover property (@(posedge fe_gclk) disable iff (!fe_rst_n)
      grant && passed[(CHANNELS-1)*PASS_W+:PASS_W] == PASS_LIMIT && grant_channel == CHANNEL_W'(CHANNELS - 1));
`endif

endmodule

bind sacq_trk_loop_arb sacq_trk_loop_arb_props #(
    .CHANNELS (CHANNELS),
    .CHANNEL_W(CHANNEL_W)
) u_arb_props (
    .fe_gclk      (fe_gclk),
    .fe_rst_n     (fe_rst_n),
    .req          (req),
    .enable       (enable),
    .grant        (grant),
    .grant_channel(grant_channel)
);
