`timescale 1ps / 1ps

module tb_trk;

  import tb_check_pkg::*;
  import tb_trk_pkg::*;

  localparam int FE_PERIOD = 61095;

  tb_trk_if bus ();
  tb_trk_env_pkg::tb_trk_env env;

  // clocks; clk runs only while the testbench has an access or hit in flight or holds it free
  bit clocks_on = 1'b0;
  int fe_phase = 0;

  initial begin
    wait (clocks_on);
    forever begin
      wait (bus.clk_free || bus.clk_users > 0);
      #(bus.clk_period / 2) bus.clk = 1'b1;
      bus.clk_cycles++;
      #(bus.clk_period - bus.clk_period / 2) bus.clk = 1'b0;
    end
  end

  initial begin
    wait (clocks_on);
    #(fe_phase);
    forever begin
      wait (bus.fe_run);
      #(FE_PERIOD / 2) bus.fe_clk = 1'b1;
      #(FE_PERIOD - FE_PERIOD / 2) bus.fe_clk = 1'b0;
    end
  end

  sacq_trk dut (
      .clk(bus.clk),
      .rst_n(bus.rst_n),
      .fe_clk(bus.fe_clk),
      .fe_rst_n(bus.fe_rst_n),
      .fe_sample(bus.fe_sample),
      .test_en(bus.test_en),
      .irq(bus.irq),
      .s_apb_psel(bus.psel),
      .s_apb_penable(bus.penable),
      .s_apb_pwrite(bus.pwrite),
      .s_apb_paddr(bus.paddr),
      .s_apb_pwdata(bus.pwdata),
      .s_apb_pstrb(bus.pstrb),
      .s_apb_pprot(bus.pprot),
      .s_apb_prdata(bus.prdata),
      .s_apb_pready(bus.pready),
      .s_apb_pslverr(bus.pslverr),
      .s_hit_valid(bus.hit_valid),
      .s_hit_ready(bus.hit_ready),
      .s_hit_prn(bus.hit_prn),
      .s_hit_seq(bus.hit_seq),
      .s_hit_code_phase(bus.hit_code_phase),
      .s_hit_doppler(bus.hit_doppler),
      .s_hit_peak(bus.hit_peak),
      .s_hit_noise(bus.hit_noise),
      .s_hit_start_count(bus.hit_start_count)
  );

  // front-end timeline: absolute edges, edges since the last front-end reset
  longint edges = 0;
  longint since_release = 0;
  bit reset_pending = 1'b0;
  longint block_index = -1;
  bit [2*BLOCK-1:0] block_codes;

  always @(posedge bus.fe_clk) edges <= edges + 1;

  always @(bus.fe_clk) tb_trk_pkg::fe_clock = bus.fe_clk;

  always @(posedge bus.fe_clk or negedge bus.fe_rst_n) begin
    if (!bus.fe_rst_n) since_release <= 0;
    else since_release <= since_release + 1;
  end

  always @(negedge bus.fe_rst_n) reset_pending = 1'b1;

  // the model's cycle, half a period after the edge, when every monitor has seen that edge
  always @(negedge bus.fe_clk) begin
    longint next;
    bus.fe_cycles++;
    if (reset_pending || !bus.fe_rst_n) begin
      if (!fe_in_reset || reset_pending) model_reset();
      reset_pending = 1'b0;
      fe_in_reset = 1'b1;
      fe_count = -3;
    end
    if (bus.fe_rst_n) begin
      fe_in_reset = 1'b0;
      fe_count = since_release - 3;
      if (fe_count == 0) begin
        stream_base = edges - 1;
        tb_trk_fe_base(stream_base);
      end
      if (fe_count >= 1) model_cycle(fe_count - 1, bus.irq === 1'b1);
    end

    // the sample for the next edge
    next = edges;
    if (next / BLOCK != block_index) begin
      block_index = next / BLOCK;
      tb_trk_block(block_index, block_codes);
    end
    bus.fe_sample = block_codes[2*(next%BLOCK)+:2];
    driven[next%256] = bus.fe_sample;
  end

  // bus side outputs: low in a bus reset, hit_ready only with a hit offered and for one cycle
  logic bus_reset_seen = 1'b0;

  always @(posedge bus.clk or negedge bus.rst_n) begin
    if (!bus.rst_n) bus_reset_seen <= 1'b1;
    else bus_reset_seen <= 1'b0;
  end

  always @(negedge bus.clk) begin
    if (bus_reset_seen)
      check(bus.pready === 1'b0 && bus.hit_ready === 1'b0, $sformatf(
            "bus reset: s_apb_pready %b, s_hit_ready %b after a clk edge in reset", bus.pready, bus.hit_ready));
    if (bus.rst_n && !$isunknown(bus.hit_ready) && bus.hit_ready && !bus.hit_valid)
      fail("s_hit_ready high without s_hit_valid");
    if (bus.rst_n && $isunknown({bus.pready, bus.hit_ready})) fail("s_apb_pready or s_hit_ready unknown");
  end

  a_ready_single :
  assert property (@(posedge bus.clk) disable iff (!bus.rst_n) bus.hit_ready |=> !bus.hit_ready)
  else fail("s_hit_ready high for two cycles");

  // watchdog in fe_clk cycles
  longint watchdog_limit = 0;

  always @(negedge bus.fe_clk) begin
    if (watchdog_limit > 0 && bus.fe_cycles >= watchdog_limit) begin
      fail($sformatf("watchdog: %0d fe_clk cycles and the test has not ended", bus.fe_cycles));
      env.finish_test();
    end
  end

  initial begin
    string test_name;
    int seed;
    int watchdog;
    void'(tb_trk_simulator_errors(1000000));
    env = new(bus);
    if (!$value$plusargs("test=%s", test_name)) begin
      fail("no +test= given");
      finish("none", 0);
    end
    env.test_name = test_name;
    seed = 1;
    void'($value$plusargs("seed=%d", seed));
    env.seed(seed);
    watchdog = 40000;
    void'($value$plusargs("watchdog_kcycles=%d", watchdog));
    watchdog_limit = longint'(watchdog) * 1000;
    fe_phase = env.rnd_range(0, FE_PERIOD - 1);
    for (int i = 0; i < 256; i++) driven[i] = 2'b00;
    tb_trk_open();
    env.configure(test_name);

    // power-on: both resets low before the first clock edge
    #100;
    bus.rst_n = 1'b0;
    bus.fe_rst_n = 1'b0;
    $display("tb_trk: test %s, seed %0d, front-end phase %0d ps, watchdog %0d fe_clk cycles", test_name, seed,
             fe_phase, watchdog_limit);
    clocks_on = 1'b1;
    env.run_test(test_name);
    env.finish_test();
  end

endmodule
