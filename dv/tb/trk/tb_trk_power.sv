package tb_trk_power_pkg;

  import tb_trk_regs_pkg::CHANNELS;

  // engine pulses, copied from the engine's ports for the monitor on the free-running clock
  logic [CHANNELS-1:0] engine_take = '0;
  logic [CHANNELS-1:0] engine_done = '0;
  logic [CHANNELS-1:0] engine_result = '0;
  int engine_monitors = 0;
  int power_monitors = 0;

  // channel idle and start pulses at the handoff
  logic [CHANNELS-1:0] channel_idle = '0;
  logic [CHANNELS-1:0] channel_start = '0;
  int handoff_monitors = 0;

  // counts of the measurement window, with the first unexpected edges printed unless forced
  bit window = 1'b0;
  bit forced = 1'b0;
  longint cycles = 0;
  longint idle_channel_cycles = 0;
  longint idle_channel_edges = 0;
  longint idle_entry_edges = 0;
  longint engine_enabled = 0;
  longint engine_valid = 0;
  longint engine_enabled_idle = 0;
  longint quiet_cycles = 0;
  longint quiet_awake = 0;
  longint quiet_entry_awake = 0;

  // the handoff's idle channels against the model's in every cycle of the run
  longint idle_compared = 0;
  longint idle_mismatches = 0;

  function automatic void clear_window();
    cycles = 0;
    idle_channel_cycles = 0;
    idle_channel_edges = 0;
    idle_entry_edges = 0;
    engine_enabled = 0;
    engine_valid = 0;
    engine_enabled_idle = 0;
    quiet_cycles = 0;
    quiet_awake = 0;
    quiet_entry_awake = 0;
  endfunction

endpackage

module tb_trk_power_engine (
    input logic [11:0] take,
    input logic [11:0] done,
    input logic [11:0] res_valid
);

  initial tb_trk_power_pkg::engine_monitors++;

  always @* begin
    tb_trk_power_pkg::engine_take = take;
    tb_trk_power_pkg::engine_done = done;
    tb_trk_power_pkg::engine_result = res_valid;
  end

endmodule

module tb_trk_power_handoff (
    input logic [11:0] ch_idle,
    input logic [11:0] start_valid
);

  initial tb_trk_power_pkg::handoff_monitors++;

  always @* begin
    tb_trk_power_pkg::channel_idle = ch_idle;
    tb_trk_power_pkg::channel_start = start_valid;
  end

endmodule

// Each cycle of fe_clk is judged at the edge that ends it: the ports are sampled there, and a
// gated clock edge at that time belongs to the same cycle. The counts are added at the falling
// edge, after every gated edge of that time has been seen.
module tb_trk_power_monitor (
    input logic fe_clk,
    input logic fe_rst_n,
    input logic [11:0] ch_req,
    input logic [11:0] ch_gclk,
    input logic loop_gclk,
    input logic ram_sleep
);

  import tb_trk_regs_pkg::CHANNELS;
  import tb_trk_power_pkg::*;

  initial power_monitors++;

  logic [CHANNELS-1:0] channel_edge = '0;
  logic engine_edge = 1'b0;

  for (genvar c = 0; c < CHANNELS; c++) begin : g_channel
    always @(posedge ch_gclk[c]) channel_edge[c] = 1'b1;
  end

  always @(posedge loop_gclk) engine_edge = 1'b1;

  // the cycle that ends at this edge
  logic in_reset;
  logic [CHANNELS-1:0] idle;
  logic [CHANNELS-1:0] idle_before = '0;
  logic request;
  logic serving = 1'b0;
  logic engine_data;
  logic awake;
  logic quiet_before = 1'b0;

  always @(posedge fe_clk) begin
    in_reset = !fe_rst_n;
    idle = channel_idle & ~channel_start;
    request = ch_req != 0;
    if (engine_take != 0) serving = 1'b1;
    engine_data = request || serving;
    if (engine_done != 0 || engine_result != 0) serving = 1'b0;
    awake = !ram_sleep;
  end

  // the idle state that the counts use is the specification's: the model's channels that are
  // not busy before the sample of the cycle's count, checked one cycle later once the model has it
  longint idle_count = -1;
  logic [CHANNELS-1:0] idle_seen;

  always @(posedge fe_clk) begin
    int busy;
    if (idle_count >= 0) begin
      busy = tb_trk_pkg::tb_trk_model_busy(idle_count);
      if (busy >= 0) begin
        idle_compared++;
        if (idle_seen !== ~CHANNELS'(busy)) begin
          idle_mismatches++;
          if (idle_mismatches <= 8)
            $display("tb_trk: power: ch_idle 0x%03h at count %0d, the model's idle channels 0x%03h", idle_seen,
                     idle_count, ~CHANNELS'(busy));
        end
      end
    end
    idle_count = fe_rst_n && !tb_trk_pkg::fe_in_reset && tb_trk_pkg::fe_count >= 0 ? tb_trk_pkg::fe_count : -1;
    idle_seen = channel_idle;
  end

  always @(negedge fe_clk) begin
    logic quiet;
    quiet = idle == '1 && !engine_data;
    if (window && !in_reset) begin
      cycles++;
      for (int c = 0; c < CHANNELS; c++) begin
        if (!idle[c]) continue;
        idle_channel_cycles++;
        if (channel_edge[c]) begin
          idle_channel_edges++;
          if (!idle_before[c]) idle_entry_edges++;
          if (idle_channel_edges <= 8 && !forced)
            $display("tb_trk: power: clock edge of idle channel %0d at about count %0d%s (its last loss at %0d, the last command at %0d)",
                     c, tb_trk_pkg::fe_count, idle_before[c] ? "" : ", its first idle cycle",
                     tb_trk_pkg::last_loss_count[c], tb_trk_pkg::last_cmd_count);
        end
      end
      engine_enabled += longint'(engine_edge);
      engine_valid += longint'(engine_data);
      if (engine_edge && !engine_data) engine_enabled_idle++;
      if (quiet) begin
        quiet_cycles++;
        if (awake) begin
          quiet_awake++;
          if (!quiet_before) quiet_entry_awake++;
          if (quiet_awake <= 8 && !forced)
            $display("tb_trk: power: state RAM awake at about count %0d with nothing busy%s", tb_trk_pkg::fe_count,
                     quiet_before ? "" : ", the first such cycle");
        end
      end
    end
    idle_before = in_reset ? '0 : idle;
    quiet_before = !in_reset && quiet;
    if (in_reset) serving = 1'b0;
    channel_edge = '0;
    engine_edge = 1'b0;
  end

endmodule

bind sacq_trk_loop tb_trk_power_engine u_tb_power_engine (
    .take(take),
    .done(done),
    .res_valid(res_valid)
);

bind sacq_trk_handoff tb_trk_power_handoff u_tb_power_handoff (
    .ch_idle(ch_idle),
    .start_valid(start_valid)
);

bind sacq_trk_power tb_trk_power_monitor u_tb_power_monitor (
    .fe_clk(fe_clk),
    .fe_rst_n(fe_rst_n),
    .ch_req(ch_req),
    .ch_gclk(ch_gclk),
    .loop_gclk(loop_gclk),
    .ram_sleep(ram_sleep)
);
