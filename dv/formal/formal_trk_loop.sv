module formal_trk_loop (
    input wire        fe_clk,
    input wire        fe_rst_n,
    input wire [11:0] raise,
    input wire [23:0] raise_kind,
    input wire [47:0] raise_generation,
    input wire [11:0] restart,
    input wire        keep_awake
);

  `include "sacq_trk_defs.vh"

  localparam integer CH = TRK_CHANNELS;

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

  // Channels as the engine sees them: a request is raised with any kind and
  // generation, a dump request ends at its take and a start or stop request
  // at its done. A waiting request that is not yet taken may be replaced by
  // a start (restart), as a channel restarted after its stop does. A channel
  // dumps only once a start of it has been answered, so that the engine
  // never reads the state of a channel it has not seeded.
  wire    [           CH-1:0] take;
  wire    [           CH-1:0] done;
  reg     [           CH-1:0] req_reg;
  reg     [           CH-1:0] taken_reg;
  reg     [           CH-1:0] seeded_reg;
  reg     [CH*REQ_KIND_W-1:0] kind_reg;
  reg     [     CH*GEN_W-1:0] generation_reg;
  wire    [    CH*DUMP_W-1:0] dump;
  integer                     channel;

  always @(posedge fe_clk) begin
    if (!fe_rst_n) begin
      req_reg    <= {CH{1'b0}};
      taken_reg  <= {CH{1'b0}};
      seeded_reg <= {CH{1'b0}};
      kind_reg   <= {(CH * REQ_KIND_W) {1'b0}};
    end else begin
      for (channel = 0; channel < CH; channel = channel + 1) begin
        if (!req_reg[channel]) begin
          if (raise[channel] && raise_kind[channel*2+:2] != 2'd3 &&
              (seeded_reg[channel] || raise_kind[channel*2+:2] != REQ_DUMP)) begin
            req_reg[channel]                     <= 1'b1;
            kind_reg[channel*2+:2]               <= raise_kind[channel*2+:2];
            generation_reg[channel*GEN_W+:GEN_W] <= raise_generation[channel*GEN_W+:GEN_W];
          end
        end else if (take[channel] && kind_reg[channel*2+:2] == REQ_DUMP) begin
          req_reg[channel] <= 1'b0;
        end else if (take[channel]) begin
          taken_reg[channel] <= 1'b1;
        end else if (done[channel]) begin
          req_reg[channel]    <= 1'b0;
          taken_reg[channel]  <= 1'b0;
          seeded_reg[channel] <= kind_reg[channel*2+:2] == REQ_START;
        end else if (!taken_reg[channel] && restart[channel]) begin
          kind_reg[channel*2+:2] <= REQ_START;
        end
      end
    end
  end

  genvar slot;
  generate
    for (slot = 0; slot < CH; slot = slot + 1) begin : g_dump
      assign dump[slot*DUMP_W+:DUMP_W] = {
        {MS_W{1'b0}}, generation_reg[slot*GEN_W+:GEN_W], {(6 * ACC_W) {1'b0}}
      };
    end
  endgenerate

  // The state RAM sleeps, as the power controller has it, in the same cycle
  // as its busy terms fall. A channel can be busy without a request (it runs
  // between dumps) and POWER_FORCE keeps the RAM awake, so a free input
  // holds it awake at any time.
  wire busy;
  wire ram_sleep = !((|req_reg) || busy || keep_awake);

`ifdef FORMAL
  // reachable: a take after the RAM has slept
  reg slept_reg;

  always @(posedge fe_clk) begin
    if (!fe_rst_n || take != {CH{1'b0}}) begin
      slept_reg <= 1'b0;
    end else if (ram_sleep) begin
      slept_reg <= 1'b1;
    end
  end

  c_loop_take_after_sleep :
  cover property (@(posedge fe_clk) disable iff (!fe_rst_n) take != {CH{1'b0}} && slept_reg);
`endif

  // outputs are checked by the bound properties
  /* verilator lint_off UNUSEDSIGNAL */
  wire [CH-1:0] res_valid;
  wire [RES_W-1:0] res_data;
  /* verilator lint_on UNUSEDSIGNAL */

  sacq_trk_loop dut (
      .fe_gclk        (fe_clk),
      .fe_rst_n       (fe_rst_n),
      .ch_req         (req_reg),
      .ch_req_kind    (kind_reg),
      .ch_dump        (dump),
      .ch_seed_doppler({(CH * STEP_W) {1'b0}}),
      .ch_seed_no_bits({CH{1'b0}}),
      .take           (take),
      .done           (done),
      .res_valid      (res_valid),
      .res_data       (res_data),
      .if_step        (TRK_IF_STEP_RESET),
      .pll_pull_in    (PLL_PULL_IN_RESET),
      .pll_track      (PLL_TRACK_RESET),
      .fll_gain       (FLL_GAIN_RESET),
      .dll_gain       (DLL_GAIN_RESET),
      .lock_cfg       (LOCK_CFG_RESET),
      .lock_time      (LOCK_TIME_RESET),
      .pull_in_cfg    (PULL_IN_CFG_RESET),
      .cn0_cfg        (CN0_CFG_RESET),
      .ram_sleep      (ram_sleep),
      .busy           (busy)
  );

endmodule
