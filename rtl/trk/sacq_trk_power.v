module sacq_trk_power (
    input  wire        fe_clk,
    input  wire        fe_rst_n,
    input  wire        test_en,
    input  wire [13:0] power_force,
    input  wire [11:0] ch_busy,
    input  wire [11:0] start_valid,
    input  wire [11:0] ch_req,
    input  wire        loop_busy,
    output wire [11:0] ch_gclk,
    output wire        loop_gclk,
    output wire        ram_sleep
);

  `include "sacq_trk_defs.vh"

  localparam integer CH = TRK_CHANNELS;

  // Every enable is forced on in reset so that each gated unit takes its
  // synchronous reset.
  wire [CH-1:0] ch_enable = ch_busy | start_valid | power_force[CH-1:0] | {CH{!fe_rst_n}};
  wire loop_enable = (|ch_req) | loop_busy | power_force[FORCE_ENGINE_BIT] | !fe_rst_n;

  genvar channel;
  generate
    for (channel = 0; channel < CH; channel = channel + 1) begin : g_gate
      sacq_clock_gate u_channel_gate (
          .CK (fe_clk),
          .E  (ch_enable[channel]),
          .SE (test_en),
          .GCK(ch_gclk[channel])
      );
    end
  endgenerate

  sacq_clock_gate u_loop_gate (
      .CK (fe_clk),
      .E  (loop_enable),
      .SE (test_en),
      .GCK(loop_gclk)
  );

  // state RAM sleep
  // Taken straight from the busy terms, so the RAM sleeps in the cycle the
  // last of them falls. It feeds only the RAM wrapper's wake-up shift
  // register and the engine's wake-up wait, both sampled on the engine's
  // clock, so a glitch between edges has no effect.
  assign ram_sleep = !((|ch_busy) || loop_busy || power_force[FORCE_RAM_BIT]);

endmodule
