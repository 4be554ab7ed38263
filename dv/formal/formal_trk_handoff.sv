module formal_trk_handoff (
    input wire        fe_clk,
    input wire        fe_rst_n,
    input wire [63:0] count,
    input wire [31:0] if_step,
    input wire [23:0] hit_age,
    input wire        hit_valid,
    input wire [ 7:0] hit_prn,
    input wire [ 7:0] hit_seq,
    input wire [13:0] hit_code_phase,
    input wire [15:0] hit_doppler,
    input wire [63:0] hit_start_count,
    input wire        sw_start,
    input wire [ 3:0] sw_start_channel,
    input wire [ 9:0] sw_start_g2,
    input wire [63:0] sw_start_sample,
    input wire [31:0] sw_start_code,
    input wire [31:0] sw_start_carrier,
    input wire        sw_start_no_bits,
    input wire [11:0] ch_release,
    input wire [11:0] ch_stop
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

  // Channels as the handoff sees them: idle after reset, busy from the cycle
  // after their start, and idle again whenever the free release says so
  // (the end of a stop or a loss). A channel released by a loss is idle in
  // the cycle of its commit sample, where a stop discards the loss and takes
  // it out of idle at once, so the free stop does that only in the first
  // cycle after a release.
  wire [11:0] start_valid;
  wire [11:0] ch_idle;
  reg  [11:0] idle_reg;
  reg  [11:0] released_reg;

  assign ch_idle = idle_reg & ~(released_reg & ch_stop);

  always @(posedge fe_clk) begin
    if (!fe_rst_n) begin
      idle_reg     <= 12'hfff;
      released_reg <= 12'h000;
    end else begin
      idle_reg     <= (ch_idle & ~start_valid) | (~idle_reg & ch_release);
      released_reg <= ~idle_reg & ch_release;
    end
  end

  // outputs are checked by the bound properties
  /* verilator lint_off UNUSEDSIGNAL */
  wire         hit_take;
  wire         sw_refused_busy;
  wire         sw_refused_late;
  wire         drop_no_channel;
  wire         drop_bad_prn;
  wire         drop_ahead;
  wire         drop_too_old;
  wire [219:0] start_data;
  /* verilator lint_on UNUSEDSIGNAL */

  sacq_trk_handoff dut (
      .fe_clk          (fe_clk),
      .fe_rst_n        (fe_rst_n),
      .count           (count),
      .if_step         (if_step),
      .hit_age         (hit_age),
      .hit_valid       (hit_valid),
      .hit_take        (hit_take),
      .hit_prn         (hit_prn),
      .hit_seq         (hit_seq),
      .hit_code_phase  (hit_code_phase),
      .hit_doppler     (hit_doppler),
      .hit_start_count (hit_start_count),
      .sw_start        (sw_start),
      .sw_start_channel(sw_start_channel),
      .sw_start_g2     (sw_start_g2),
      .sw_start_sample (sw_start_sample),
      .sw_start_code   (sw_start_code),
      .sw_start_carrier(sw_start_carrier),
      .sw_start_no_bits(sw_start_no_bits),
      .sw_refused_busy (sw_refused_busy),
      .sw_refused_late (sw_refused_late),
      .drop_no_channel (drop_no_channel),
      .drop_bad_prn    (drop_bad_prn),
      .drop_ahead      (drop_ahead),
      .drop_too_old    (drop_too_old),
      .ch_idle         (ch_idle),
      .start_valid     (start_valid),
      .start_data      (start_data)
  );

`ifdef FORMAL
  // reachable: a software start refused as busy in the cycle of such a stop
  wire [15:0] requested = 16'd1 << sw_start_channel;

  c_handoff_stop_refused :
  cover property (@(posedge fe_clk) disable iff (!fe_rst_n)
      sw_start && sw_refused_busy && (released_reg & ch_stop & idle_reg & requested[11:0]) != 12'd0);
`endif

endmodule
