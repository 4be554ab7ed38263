module sacq_trk_loop_arb #(
    parameter integer CHANNELS  = 12,
    parameter integer CHANNEL_W = 4
) (
    input  wire                 fe_gclk,
    input  wire                 fe_rst_n,
    input  wire [ CHANNELS-1:0] req,
    input  wire                 enable,
    output wire                 grant,
    output reg  [CHANNEL_W-1:0] grant_channel
);

  reg     [CHANNEL_W-1:0] last_reg;
  reg                     found;
  integer                 candidate;

  // lowest requesting channel above the one served last, else the lowest
  always @(*) begin
    grant_channel = {CHANNEL_W{1'b0}};
    found         = 1'b0;
    for (candidate = CHANNELS - 1; candidate >= 0; candidate = candidate - 1) begin
      if (req[candidate]) begin
        grant_channel = candidate[CHANNEL_W-1:0];
        found         = 1'b1;
      end
    end
    for (candidate = CHANNELS - 1; candidate >= 0; candidate = candidate - 1) begin
      if (req[candidate] && (candidate[CHANNEL_W-1:0] > last_reg)) begin
        grant_channel = candidate[CHANNEL_W-1:0];
      end
    end
  end

  assign grant = enable && found;

  always @(posedge fe_gclk) begin
    if (!fe_rst_n) begin
      last_reg <= {CHANNEL_W{1'b0}};
    end else if (grant) begin
      last_reg <= grant_channel;
    end
  end

endmodule
