module formal_trk_loop_arb #(
    parameter integer CHANNELS  = 12,
    parameter integer CHANNEL_W = 4
) (
    input wire                fe_clk,
    input wire                fe_rst_n,
    input wire [CHANNELS-1:0] req,
    input wire                enable
);

  // reset in the first cycle
  /* verilator lint_off PROCASSINIT */
  reg started = 1'b0;
  /* verilator lint_on PROCASSINIT */

  always @(posedge fe_clk) begin
    started <= 1'b1;
  end

`ifdef FORMAL
  always @(*) begin
    if (!started) begin
      assume (!fe_rst_n);
    end
  end
`endif

  // outputs are checked by the bound properties
  /* verilator lint_off UNUSEDSIGNAL */
  wire                 grant;
  wire [CHANNEL_W-1:0] grant_channel;
  /* verilator lint_on UNUSEDSIGNAL */

  sacq_trk_loop_arb #(
      .CHANNELS (CHANNELS),
      .CHANNEL_W(CHANNEL_W)
  ) dut (
      .fe_gclk      (fe_clk),
      .fe_rst_n     (fe_rst_n),
      .req          (req),
      .enable       (enable),
      .grant        (grant),
      .grant_channel(grant_channel)
  );

endmodule
