package tb_trk_env_pkg;

  timeunit 1ps; timeprecision 1ps;

  import tb_trk_regs_pkg::*;
  import tb_check_pkg::*;
  import tb_trk_pkg::*;

  localparam int FE_PERIOD = 61095;
  localparam int MS = 16368;

  class tb_trk_env;

    virtual tb_trk_if vif;
    string test_name = "none";

    function new(virtual tb_trk_if vif);
      this.vif = vif;
    endfunction

    // stimulus generator, the same values in every simulator
    longint unsigned rng_state = 64'h2545_f491_4f6c_dd1d;

    function void seed(longint value);
      rng_state ^= 64'(value) * 64'h9e37_79b9_7f4a_7c15;
      void'(rnd());
    endfunction

    function int unsigned rnd();
      rng_state ^= rng_state >> 12;
      rng_state ^= rng_state << 25;
      rng_state ^= rng_state >> 27;
      return 32'((rng_state * 64'h2545_f491_4f6c_dd1d) >> 32);
    endfunction

    function int rnd_range(int low, int high);
      return low + int'(rnd() % (high - low + 1));
    endfunction

    function real rnd_real(real low, real high);
      return low + (high - low) * real'(rnd()) / 4294967296.0;
    endfunction

    // time
    task fe_cycles(longint count);
      repeat (count) @(negedge vif.fe_clk);
    endtask

    task wait_count(longint count);
      while (fe_count < count) @(negedge vif.fe_clk);
    endtask

    task clocks(int count);
      vif.clk_users++;
      repeat (count) @(posedge vif.clk);
      vif.clk_users--;
    endtask

    // resets, asserted and released away from clock edges
    int fe_resets = 0;
    int bus_resets = 0;
    int fe_releases = 0;
    int fe_releases_seen = 0;

    task bus_reset(int cycles);
      vif.clk_users++;
      @(posedge vif.clk);
      #(rnd_range(100, vif.clk_period - 100));
      vif.rst_n = 1'b0;
      bus_resets++;
      repeat (cycles) @(posedge vif.clk);
      #(rnd_range(100, vif.clk_period - 100));
      vif.rst_n = 1'b1;
      vif.clk_users--;
    endtask

    task fe_reset(int periods);
      @(posedge vif.fe_clk);
      #(rnd_range(3000, FE_PERIOD - 3000));
      vif.fe_rst_n = 1'b0;
      fe_resets++;
      repeat (periods) @(posedge vif.fe_clk);
      #(rnd_range(3000, FE_PERIOD - 3000));
      vif.fe_rst_n = 1'b1;
      fe_releases++;
    endtask

    // both resets from power-on, then count 0 and a few cycles for the bus side
    task power_on();
      vif.clk_users++;
      repeat (rnd_range(4, 10)) @(posedge vif.clk);
      fork
        begin
          #(rnd_range(100, vif.clk_period - 100));
          vif.rst_n = 1'b1;
        end
        begin
          repeat (rnd_range(2, 4)) @(posedge vif.fe_clk);
          #(rnd_range(3000, FE_PERIOD - 3000));
          vif.fe_rst_n = 1'b1;
          fe_releases++;
        end
      join
      vif.clk_users--;
      wait_count(2);
    endtask

    // APB master: drives at the rising edge of clk and samples in the middle of the cycle
    bit apb_busy = 1'b0;
    bit apb_lenient = 1'b0;
    int last_waits = 0;

    task apb_access(input bit write, input logic [11:0] addr, input logic [31:0] wdata,
                    input logic [3:0] strb, output logic [31:0] rdata, output bit error,
                    output bit completed);
      bit ready;
      bit fe_reset_during;
      bit timed;
      bit stale;
      int fe_resets_before;
      int bus_resets_before;
      realtime phase_start;
      realtime elapsed;
      reg_expect_t x;
      vif.clk_users++;
      while (apb_busy) @(posedge vif.clk);
      apb_busy = 1'b1;
      completed = 1'b0;
      rdata = '0;
      error = 1'b0;
      if (reg_expects.size() > 0 && !stale_allowed) begin
        fail($sformatf("%0d front-end accesses that no APB access made", reg_expects.size()));
        reg_expects.delete();
      end
      stale = stale_allowed;
      stale_allowed = 1'b0;
      fe_resets_before = fe_resets;
      bus_resets_before = bus_resets;
      fe_reset_during = !vif.fe_rst_n || fe_releases != fe_releases_seen;
      fe_releases_seen = fe_releases;
      timed = vif.fe_rst_n && vif.fe_run;
      while (!vif.rst_n) @(posedge vif.clk);
      @(posedge vif.clk);
      vif.psel <= 1'b1;
      vif.penable <= 1'b0;
      vif.pwrite <= write;
      vif.paddr <= addr;
      vif.pwdata <= write ? wdata : 32'(rnd());
      vif.pstrb <= write ? strb : 4'(rnd());
      vif.pprot <= 3'(rnd());
      @(posedge vif.clk);
      vif.penable <= 1'b1;
      phase_start = $realtime;
      last_waits = 0;
      forever begin
        @(negedge vif.clk);
        ready = vif.pready === 1'b1;
        rdata = vif.prdata;
        error = vif.pslverr;
        if (!vif.fe_rst_n) fe_reset_during = 1'b1;
        @(posedge vif.clk);
        if (bus_resets != bus_resets_before || !vif.rst_n) break;
        if (ready) begin
          completed = 1'b1;
          break;
        end
        last_waits++;
        if (last_waits > 2000000) begin
          fail($sformatf("APB access to 0x%03h never completed", addr));
          finish_test();
        end
      end
      elapsed = $realtime - phase_start;
      vif.psel <= 1'b0;
      vif.penable <= 1'b0;
      if (fe_resets != fe_resets_before) fe_reset_during = 1'b1;

      if (!completed) begin
        // cut by a bus reset: the access may have acted once or not at all
        stale_allowed = 1'b1;
      end else begin
        checks += 2;
        if ($isunknown(error)) fail($sformatf("PSLVERR unknown at 0x%03h", addr));
        if (!write && $isunknown(rdata)) fail($sformatf("PRDATA unknown at 0x%03h: %h", addr, rdata));
        // an access cut by a bus reset may still reach the front end ahead of this one
        if (reg_expects.size() == 0 && !fe_reset_during && vif.fe_run)
          repeat (3) if (reg_expects.size() == 0 && vif.fe_rst_n) @(negedge vif.fe_clk);
        while (stale && reg_expects.size() > 0 && (reg_expects.size() > 1 || reg_expects[0].addr != addr ||
                                                    reg_expects[0].write != write))
          void'(reg_expects.pop_front());
        if (reg_expects.size() > 0) begin
          x = reg_expects.pop_front();
          check(x.addr == addr && x.write == write, $sformatf(
                "APB %s of 0x%03h reached the front end as a %s of 0x%03h", write ? "write" : "read", addr,
                x.write ? "write" : "read", x.addr));
          if (!(fe_reset_during && error)) begin
            if (error != x.slverr) wrong_slverr++;
            if (!write && rdata !== x.data) wrong_reads++;
            check(error == x.slverr, $sformatf(
                  "%s of 0x%03h at count %0d: PSLVERR %0b, model %0b", write ? "write" : "read", addr,
                  x.count, error, x.slverr));
            if (!write)
              check(rdata === x.data, $sformatf(
                    "read of 0x%03h at count %0d: 0x%08h, model 0x%08h", addr, x.count, rdata, x.data));
          end
        end else begin
          check(fe_reset_during && error === 1'b1 && rdata === 32'h0, $sformatf(
                "%s of 0x%03h completed with PSLVERR %b and data 0x%08h without reaching the front end",
                write ? "write" : "read", addr, error, rdata));
        end
        if (timed && !fe_reset_during && vif.fe_run && !apb_lenient)
          check(elapsed <= realtime'(4 * FE_PERIOD + 7 * vif.clk_period), $sformatf(
                "access to 0x%03h took %0t, above 4 fe_clk and 6 clk cycles", addr, elapsed));
      end
      apb_lenient = 1'b0;
      apb_busy = 1'b0;
      repeat (2) @(posedge vif.clk);
      vif.clk_users--;
    endtask

    bit stale_allowed = 1'b0;

    task wr(input logic [11:0] addr, input logic [31:0] data, input logic [3:0] strb = 4'hF);
      logic [31:0] unused;
      bit error;
      bit completed;
      apb_access(1'b1, addr, data, strb, unused, error, completed);
      last_error = error;
    endtask

    task rd(input logic [11:0] addr, output logic [31:0] data);
      bit error;
      bit completed;
      apb_access(1'b0, addr, 32'h0, 4'h0, data, error, completed);
      last_error = error;
    endtask

    bit last_error = 1'b0;

    // hit port; a hit stays offered until s_hit_ready
    int next_seq = 0;

    task offer_hit(input int prn, input int code_phase, input int doppler, input longint start_count,
                   output bit taken);
      hit_event_t h;
      longint waited;
      vif.clk_users++;
      while (!vif.rst_n) @(posedge vif.clk);
      h.count = 0;
      h.prn = prn;
      h.seq = next_seq;
      h.code_phase = code_phase;
      h.doppler = doppler;
      h.start_count = start_count;
      next_seq = (next_seq + 1) % 256;
      if (offered.size() > 0) begin
        if (!offered_cut) fail("a hit offered earlier was never taken");
        offered.delete();
      end
      offered_cut = 1'b0;
      offered.push_back(h);
      @(posedge vif.clk);
      vif.hit_valid <= 1'b1;
      vif.hit_prn <= 8'(prn);
      vif.hit_seq <= 8'(h.seq);
      vif.hit_code_phase <= 14'(code_phase);
      vif.hit_doppler <= 16'(doppler);
      vif.hit_peak <= rnd();
      vif.hit_noise <= rnd();
      vif.hit_start_count <= 64'(start_count);
      taken = 1'b0;
      waited = 0;
      forever begin
        @(negedge vif.clk);
        taken = vif.hit_ready === 1'b1;
        @(posedge vif.clk);
        if (!vif.rst_n) begin
          offered_cut = 1'b1;
          taken = 1'b0;
          break;
        end
        if (taken) break;
        waited++;
        if (waited > 2000000) begin
          fail("hit never taken");
          finish_test();
        end
      end
      vif.hit_valid <= 1'b0;
      repeat (2) @(posedge vif.clk);
      vif.clk_users--;

      // s_hit_ready may come before the testbench has handled the cycle of hit_take
      if (taken) begin
        repeat (3) if (offered.size() != 0 && vif.fe_rst_n) @(negedge vif.fe_clk);
        check(offered.size() == 0, "s_hit_ready without hit_take at the handoff");
      end
    endtask

    // register access helpers
    task ch_read(input int channel, input logic [11:0] offset, output logic [31:0] data);
      rd(channel_reg(channel, offset), data);
    endtask

    task ch_state(input int channel, output int state);
      logic [31:0] data;
      ch_read(channel, CH_STATUS, data);
      state = int'(data[STATE_LSB+:STATE_W]);
    endtask

    // every register of a channel and the global ones, each against the model
    task read_all_channel(int channel);
      logic [31:0] data;
      for (int offset = 0; offset < 'h40; offset += 4) ch_read(channel, 12'(offset), data);
    endtask

    task read_globals();
      logic [31:0] data;
      for (int addr = 0; addr <= 'h90; addr += 4) rd(12'(addr), data);
    endtask

    // loop settings for a strong signal, written while no channel runs
    int unsigned if_step = IF_STEP_RESET;

    // the gains are written too, so a run never rests on the reset values
    task fast_loops(int lock_ms = 8, int loss_ms = 100, int margin = 2, int shift = 3);
      wr(REG_PLL_PULL_IN, PLL_PULL_IN_RESET);
      wr(REG_PLL_TRACK, PLL_TRACK_RESET);
      wr(REG_FLL_GAIN, FLL_GAIN_RESET);
      wr(REG_DLL_GAIN, DLL_GAIN_RESET);
      wr(REG_LOCK_CFG, lock_cfg('h48, 'h64, shift) | 32'h0010_0000);
      wr(REG_LOCK_TIME, lock_time(lock_ms, loss_ms));
      wr(REG_PULL_IN_CFG, pull_in_cfg(1500, margin));
      wr(REG_CN0_CFG, 32'h0000_0005);
    endtask

    // software start of a channel on a satellite, with the code epoch at T from the signal's truth
    task sw_start(input int channel, input int satellite, input int prn, input longint lead,
                  output longint start_sample);
      int code_frac;
      int carrier;
      start_sample = tb_trk_start_truth(satellite, fe_count + lead, code_frac, carrier, if_step);
      sw_start_values(channel, tb_trk_g2(prn), start_sample, code_frac, carrier);
    endtask

    task sw_start_values(int channel, int g2, longint start_sample, int code_frac, int carrier);
      wr(REG_START_G2, 32'(g2));
      wr(REG_START_SAMPLE_LO, start_sample[31:0]);
      wr(REG_START_SAMPLE_HI, start_sample[63:32]);
      wr(REG_START_CODE, 32'(code_frac));
      wr(REG_START_CARRIER, 32'(carrier));
      wr(REG_CH_CMD, cmd_start(channel));
    endtask

    // a hit on the satellite as the acquisition engine would give it, from a snapshot that began
    // age samples before now
    task hit_on(input int satellite, input int prn, input int age, output bit taken);
      int code_phase;
      int doppler;
      longint start_count;
      start_count = fe_count - age;
      if (start_count < 0) start_count = 0;
      tb_trk_hit_truth(satellite, start_count, code_phase, doppler);
      offer_hit(prn, code_phase, doppler, start_count, taken);
    endtask

    // polls CH_STATUS every half millisecond; returns the count at which the state was first read
    task wait_state(input int channel, input int state, input int limit_ms, input string what,
                    output longint reached);
      int seen;
      longint limit;
      limit = fe_count + longint'(limit_ms) * MS;
      reached = -1;
      forever begin
        ch_state(channel, seen);
        if (seen == state) begin
          reached = fe_count;
          return;
        end
        if (fe_count > limit) begin
          fail($sformatf("%s: channel %0d in state %0d after %0d ms", what, channel, seen, limit_ms));
          return;
        end
        fe_cycles(MS / 2);
      end
    endtask

    task wait_status_bit(input int channel, input int bit_number, input int limit_ms,
                         input string what, output longint reached);
      logic [31:0] data;
      longint limit;
      limit = fe_count + longint'(limit_ms) * MS;
      reached = -1;
      forever begin
        ch_read(channel, CH_STATUS, data);
        if (data[bit_number]) begin
          reached = fe_count;
          return;
        end
        if (fe_count > limit) begin
          fail($sformatf("%s: CH_STATUS of channel %0d 0x%08h after %0d ms", what, channel, data, limit_ms));
          return;
        end
        fe_cycles(MS / 2);
      end
    endtask

    // bit FIFO: every entry read is compared with the model by the read itself
    task pop_bits(input int most, output int popped);
      logic [31:0] status;
      logic [31:0] entry;
      popped = 0;
      rd(REG_STATUS, status);
      for (int i = 0; i < int'(status[STATUS_FIFO_LEVEL_LSB+:STATUS_FIFO_LEVEL_W]) && i < most; i++) begin
        rd(REG_BIT_DATA, entry);
        wr(REG_BIT_POP, rnd());
        popped++;
      end
    endtask

    function void finish_test();
      finish(test_name, vif.fe_cycles);
    endfunction

    // signal of each test, set before the first sample is generated
    int satellite_prn[$];

    function int add_satellite(int prn, real cn0, real doppler, int bit_offset = -1, real code_phase = -1.0,
                               longint on_sample = 0);
      int index;
      if (bit_offset < 0) bit_offset = rnd_range(0, 19);
      if (code_phase < 0.0) code_phase = rnd_real(0.0, 1022.9);
      index = tb_trk_satellite(prn, cn0, doppler, 0.0, code_phase, rnd_real(0.0, 1.0), bit_offset, on_sample);
      satellite_prn.push_back(prn);
      return index;
    endfunction

    `include "tb_trk_tests.svh"
    `include "tb_trk_random.svh"
    `include "tb_trk_corners.svh"
    `include "tb_trk_power_tests.svh"

  endclass

endpackage
