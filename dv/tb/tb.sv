`timescale 1ps / 1ps

`ifdef SACQ_LARGE
`define SACQ_BUILD sacq_large
`else
`define SACQ_BUILD sacq_small
`endif

module tb;

  import tb_check_pkg::*;
  import tb_pkg::*;

`ifdef SACQ_LARGE
  localparam int BANKS = 16;
  localparam int LANES = 2;
  localparam int CODE_SLOTS = 64;
  localparam string BUILD = "sacq_large";
`else
  localparam int BANKS = 4;
  localparam int LANES = 1;
  localparam int CODE_SLOTS = 32;
  localparam string BUILD = "sacq_small";
`endif

  localparam int FE_PERIOD = 61095;
  localparam int FE_FAST_PERIOD = 11111;

  tb_if bus ();
  tb_env_pkg::tb_env env;

  // clocks; fe_clk starts at a random phase and drifts by 1 ps a period against clk, and a test
  // may slow clk down
  bit clocks_on = 1'b0;
  int fe_phase = 0;

  initial begin
    wait (clocks_on);
    forever begin
      #(bus.clk_period / 2) bus.clk = 1'b1;
      #(bus.clk_period - bus.clk_period / 2) bus.clk = 1'b0;
    end
  end

  initial begin
    wait (clocks_on);
    #(fe_phase);
    forever begin
      if (bus.fe_fast) begin
        #(FE_FAST_PERIOD / 2) bus.fe_clk = 1'b1;
        #(FE_FAST_PERIOD - FE_FAST_PERIOD / 2) bus.fe_clk = 1'b0;
      end else begin
        #(FE_PERIOD / 2) bus.fe_clk = 1'b1;
        #(FE_PERIOD - FE_PERIOD / 2) bus.fe_clk = 1'b0;
      end
    end
  end

  always @(posedge bus.clk) bus.cycle <= bus.cycle + 1;

  // design
  `SACQ_BUILD dut (
      .clk(bus.clk),
      .rst_n(bus.rst_n),
      .fe_clk(bus.fe_clk),
      .fe_rst_n(bus.fe_rst_n),
      .fe_sample(bus.fe_sample),
      .test_en(bus.test_en),
      .abort(bus.abort),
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
      .m_res_valid(bus.res_valid),
      .m_res_ready(bus.res_ready),
      .m_res_prn(bus.res_prn),
      .m_res_seq(bus.res_seq),
      .m_res_code_phase(bus.res_code_phase),
      .m_res_doppler(bus.res_doppler),
      .m_res_peak(bus.res_peak),
      .m_res_noise(bus.res_noise),
      .m_res_start_count(bus.res_start_count)
  );

  // front-end samples: the sample taken at edge k (counted from 0 after the fe_rst_n release) is stream
  // sample k - stream_base, or filler while the stream is not armed
  function automatic logic [1:0] sample_for(longint edge_count);
    if (bus.stream_base >= 0 && edge_count >= bus.stream_base)
      return 2'(tb_stream_sample(edge_count - bus.stream_base));
    return 2'(tb_stream_sample(-1 - edge_count));
  endfunction

  always @(posedge bus.fe_clk or negedge bus.fe_rst_n) begin
    if (!bus.fe_rst_n) begin
      bus.fe_count  <= 0;
      bus.fe_sample <= sample_for(0);
    end else begin
      bus.fe_sample <= sample_for(bus.fe_count + 1);
      bus.fe_count  <= bus.fe_count + 1;
    end
  end

  // result port sink with random back-pressure
  always @(posedge bus.clk) begin
    if (!bus.rst_n) bus.res_ready <= 1'b0;
    else bus.res_ready <= int'(env.rnd() % 100) < bus.ready_percent;
  end

  always @(negedge bus.clk) begin
    if (bus.rst_n && bus.res_valid === 1'b1 && bus.res_ready) env.port_hit();
  end

  wire [173:0] res_fields = {
    bus.res_prn,
    bus.res_seq,
    bus.res_code_phase,
    bus.res_doppler,
    bus.res_peak,
    bus.res_noise,
    bus.res_start_count
  };

  logic [173:0] res_held;
  logic res_waiting = 1'b0;

  always @(posedge bus.clk) begin
    res_held <= res_fields;
    res_waiting <= bus.rst_n && bus.res_valid && !bus.res_ready;
  end

  a_res_hold :
  assert property (@(posedge bus.clk) disable iff (!bus.rst_n)
                   res_waiting |-> bus.res_valid && res_fields == res_held)
  else fail("result port changed while m_res_valid waited for m_res_ready");

  // outputs in a core reset
  // The reset synchronizer asserts at once and releases no earlier than the first clk edge after
  // rst_n rises, so the logic resets at that edge and at every edge while rst_n is low, even for a
  // pulse between two edges. The outputs must be low after each of these edges.
  logic reset_held = 1'b0;
  logic core_quiet = 1'b0;

  always @(posedge bus.clk or negedge bus.rst_n) begin
    if (!bus.rst_n) reset_held <= 1'b1;
    else reset_held <= 1'b0;
  end

  always @(posedge bus.clk) core_quiet <= reset_held;

  // irq needs IRQ_ENABLE and m_res_valid needs PORT_ENABLE, both 0 after a reset, so neither may
  // rise before the first access after the release completes
  logic no_access = 1'b0;

  always @(posedge bus.clk) begin
    if (reset_held) no_access <= 1'b1;
    else if (bus.psel && bus.penable && bus.pready === 1'b1) no_access <= 1'b0;
  end

  always @(negedge bus.clk) begin
    a_reset_quiet :
    assert (!core_quiet || (bus.pready === 1'b0 && bus.res_valid === 1'b0 && bus.irq === 1'b0))
    else
      fail($sformatf("core reset: s_apb_pready %b, m_res_valid %b, irq %b after a clk edge in reset (t=%0t)",
                     bus.pready, bus.res_valid, bus.irq, $time));
    a_release_quiet :
    assert (!no_access || bus.pready === 1'b1 || (bus.res_valid === 1'b0 && bus.irq === 1'b0))
    else
      fail($sformatf("core reset: m_res_valid %b, irq %b before the first access after the release (t=%0t)",
                     bus.res_valid, bus.irq, $time));
  end

  wire [2:0] port_controls = {bus.irq, bus.res_valid, bus.pready};

  a_known :
  assert property (@(posedge bus.clk) disable iff (!bus.rst_n) !$isunknown(port_controls))
  else fail("irq, m_res_valid or s_apb_pready unknown");

  // watchdog in clk cycles
  longint watchdog_limit = 0;

  always @(posedge bus.clk) begin
    if (watchdog_limit > 0 && bus.cycle >= watchdog_limit) begin
      fail($sformatf("watchdog: %0d clk cycles and the test has not ended", bus.cycle));
      env.finish_test();
    end
  end

  initial begin
    string test_name;
    string case_path;
    int watchdog;
    void'(tb_simulator_errors(1000000));
    env = new(bus, BANKS, LANES, CODE_SLOTS, BUILD);
    sb_lanes = LANES;
    tb_set_build(BANKS, LANES);
    if (!$value$plusargs("test=%s", test_name)) begin
      fail("no +test= given");
      env.finish_test();
    end
    env.test_name = test_name;
    if ($value$plusargs("case=%s", case_path) && tb_case_open(case_path) != 0) begin
      fail($sformatf("cannot read case %s", case_path));
      env.finish_test();
    end
    env.seed(longint'(tb_case_value("seed", 1)));
    void'($value$plusargs("fe_lag=%d", env.fe_lag_forced));
    bus.ready_percent = tb_case_value("ready_percent", 70);
    watchdog = tb_case_value("watchdog_kcycles", 4000);
    void'($value$plusargs("watchdog_kcycles=%d", watchdog));
    watchdog_limit = longint'(watchdog) * 1000;
    fe_phase = env.rnd_range(0, FE_PERIOD - 1);

    // power-on: both resets fall before the first clock edge
    #100;
    bus.rst_n = 1'b0;
    bus.fe_rst_n = 1'b0;
    $display("tb: test %s on %s, front-end phase %0d ps, watchdog %0d cycles", test_name, BUILD,
             fe_phase, watchdog_limit);
    clocks_on = 1'b1;
    env.shadow_reset();
    env.run_test(test_name);
    env.finish_test();
  end

endmodule
