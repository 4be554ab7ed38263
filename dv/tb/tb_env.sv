package tb_env_pkg;

  timeunit 1ps; timeprecision 1ps;

  import tb_regs_pkg::*;
  import tb_check_pkg::*;
  import tb_pkg::*;

  localparam int CLK_PERIOD = 2777;
  localparam int FE_PERIOD = 61095;

  class tb_env;

    virtual tb_if vif;
    int banks;
    int lanes;
    int code_slots;
    string build;
    string test_name = "none";

    function new(virtual tb_if vif, int banks, int lanes, int code_slots, string build);
      this.vif = vif;
      this.banks = banks;
      this.lanes = lanes;
      this.code_slots = code_slots;
      this.build = build;
    endfunction

    // stimulus generator, seeded from the case so that every simulator draws the same values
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

    task clocks(int count);
      repeat (count) @(posedge vif.clk);
    endtask

    // resets, asserted and released away from clock edges
    task core_reset(int cycles);
      #(rnd_range(100, CLK_PERIOD - 100));
      vif.rst_n = 1'b0;
      repeat (cycles) @(posedge vif.clk);
      #(rnd_range(100, CLK_PERIOD - 100));
      vif.rst_n = 1'b1;
    endtask

    task fe_reset(int periods);
      #(rnd_range(1000, FE_PERIOD - 1000));
      vif.fe_rst_n = 1'b0;
      repeat (periods) @(posedge vif.fe_clk);
      #(rnd_range(1000, FE_PERIOD - 1000));
      vif.fe_rst_n = 1'b1;
    endtask

    task reset_all();
      fork
        core_reset(rnd_range(4, 12));
        fe_reset(rnd_range(2, 5));
      join
      shadow_reset();
    endtask

    // front-end stream: stream sample 0 is taken at the front-end edge after the next
    task fe_arm();
      @(negedge vif.fe_clk);
      vif.stream_base = vif.fe_count + 1;
    endtask

    function void fe_disarm();
      vif.stream_base = -1;
      vif.fe_fast = 1'b0;
    endfunction

    // APB master: drives at the rising edge and samples the slave in the middle of the cycle
    bit apb_busy = 1'b0;
    int code_ram_wake_allowance = 16;
    bit apb_relaxed = 1'b0;

    task apb_access(input bit write, input logic [13:0] addr, input logic [31:0] wdata,
                    input logic [3:0] strb, output logic [31:0] rdata, output bit error,
                    output int waits);
      bit ready;
      while (apb_busy) @(posedge vif.clk);
      apb_busy = 1'b1;
      @(posedge vif.clk);
      vif.psel <= 1'b1;
      vif.penable <= 1'b0;
      vif.pwrite <= write;
      vif.paddr <= addr;
      vif.pwdata <= write ? wdata : 32'(rnd());
      vif.pstrb <= write ? strb : 4'h0;
      vif.pprot <= 3'(rnd());
      @(posedge vif.clk);
      vif.penable <= 1'b1;
      waits = 0;
      forever begin
        @(negedge vif.clk);
        ready = vif.pready === 1'b1;
        rdata = vif.prdata;
        error = vif.pslverr;
        @(posedge vif.clk);
        if (ready) break;
        waits++;
        if (waits > 200000) begin
          fail($sformatf("APB access to 0x%04h never completed", addr));
          finish_test();
        end
      end
      vif.psel <= 1'b0;
      vif.penable <= 1'b0;
      checks += 2;
      if ($isunknown(error)) fail($sformatf("PSLVERR unknown at 0x%04h", addr));
      if (!write && $isunknown(rdata)) fail($sformatf("PRDATA unknown at 0x%04h: %h", addr, rdata));
      if (apb_relaxed) apb_relaxed = 1'b0;
      else if (addr < CODE_RAM_BASE ? waits != 1 : waits < 1 || waits > 32 + code_ram_wake_allowance)
        fail($sformatf("access to 0x%04h took %0d wait states", addr, waits));
      apb_busy = 1'b0;
    endtask

    task apb_write(input logic [13:0] addr, input logic [31:0] data, input bit expect_error = 1'b0);
      logic [31:0] unused;
      bit error;
      int waits;
      apb_access(1'b1, addr, data, 4'hf, unused, error, waits);
      checks++;
      if (error != expect_error)
        fail($sformatf(
             "write 0x%08h to 0x%04h: PSLVERR %0b, expected %0b", data, addr, error, expect_error));
    endtask

    task apb_write_strobe(input logic [13:0] addr, input logic [31:0] data, input logic [3:0] strb,
                          input bit expect_error);
      logic [31:0] unused;
      bit error;
      int waits;
      apb_access(1'b1, addr, data, strb, unused, error, waits);
      check(error == expect_error, $sformatf(
            "write 0x%08h to 0x%04h with PSTRB %h: PSLVERR %0b, expected %0b",
            data,
            addr,
            strb,
            error,
            expect_error
            ));
    endtask

    task apb_read(input logic [13:0] addr, output logic [31:0] data, input bit expect_error = 1'b0);
      bit error;
      int waits;
      apb_access(1'b0, addr, 32'h0, 4'h0, data, error, waits);
      checks++;
      if (error != expect_error)
        fail($sformatf("read of 0x%04h: PSLVERR %0b, expected %0b", addr, error, expect_error));
    endtask

    task apb_expect(input logic [13:0] addr, input logic [31:0] expected,
                    input logic [31:0] mask = '1, input bit expect_error = 1'b0);
      logic [31:0] data;
      apb_read(addr, data, expect_error);
      check((data & mask) === (expected & mask), $sformatf(
            "read of 0x%04h: 0x%08h, expected 0x%08h (mask 0x%08h)", addr, data, expected, mask));
    endtask

    // the first access after a core reset waits out the release sequence
    task first_access();
      logic [31:0] data;
      bit error;
      int waits;
      apb_relaxed = 1'b1;
      apb_access(1'b0, REG_ID, 32'h0, 4'h0, data, error, waits);
      check(waits < 1000, $sformatf("first access after reset waited %0d cycles", waits));
    endtask

    // register shadow of what the testbench wrote
    bit port_enable;
    int capture_len;
    int unsigned cfg_if_step;
    int cfg_scale_code;
    int cfg_scale_signal;
    int cfg_scale_inverse;
    int cfg_shifts;
    int cfg_fine_threshold;
    int cfg_candidates;
    int next_seq;

    function void shadow_reset();
      port_enable = 1'b0;
      capture_len = banks;
      cfg_if_step = IF_STEP_RESET;
      cfg_scale_code = SCALE_CODE_RESET;
      cfg_scale_signal = SCALE_SIGNAL_RESET;
      cfg_scale_inverse = SCALE_INVERSE_RESET;
      cfg_shifts = SHIFTS_RESET;
      cfg_fine_threshold = FINE_THRESHOLD_RESET;
      cfg_candidates = CANDIDATES_RESET;
      next_seq = 0;
    endfunction

    // a CANDIDATES value of 0 or above CANDIDATES_MAX is refused and ignored
    function bit candidates_refused(int unsigned value);
      return (value & CANDIDATES_MASK) == 0 || (value & CANDIDATES_MASK) > CANDIDATES_MAX;
    endfunction

    task write_config(input logic [13:0] addr, input int unsigned value);
      apb_write(addr, value, addr == REG_CANDIDATES && candidates_refused(value));
      case (addr)
        REG_IF_STEP: cfg_if_step = value;
        REG_SCALE_CODE: cfg_scale_code = value & SCALE_MASK;
        REG_SCALE_SIGNAL: cfg_scale_signal = value & SCALE_MASK;
        REG_SCALE_INVERSE: cfg_scale_inverse = value & SCALE_MASK;
        REG_SHIFTS: cfg_shifts = value & SHIFTS_MASK;
        REG_FINE_THRESHOLD: cfg_fine_threshold = value & FINE_THRESHOLD_MASK;
        REG_CAPTURE_LEN: capture_len = value & CAPTURE_LEN_MASK;
        REG_CANDIDATES: if (!candidates_refused(value)) cfg_candidates = value & CANDIDATES_MASK;
        default: ;
      endcase
    endtask

    task set_port_enable(bit enable);
      port_enable = enable;
      apb_write(REG_CTRL, {29'd0, enable, 2'b00});
    endtask

    // code slots
    task load_slot(int slot, int prn);
      tb_code_set(slot, prn, int'(rnd() & 1));
      for (int word = 0; word < CODE_WORDS_PER_SLOT; word++)
        apb_write(CODE_RAM_BASE + 14'(slot * CODE_SLOT_BYTES + word * 4), tb_code_word(slot, word));
    endtask

    task check_slot(int slot);
      for (int word = 0; word < CODE_WORDS_PER_SLOT; word++)
        apb_expect(CODE_RAM_BASE + 14'(slot * CODE_SLOT_BYTES + word * 4), tb_code_word(slot, word));
    endtask

    // job push; the expected outcome comes from the model when the job reaches the units, and a job
    // that can never get its banks expects a capture-error record only
    task push_job(input int slot, input int prn, input int center, input int rows, input int m,
                  input int threshold, output int job, input bit runs = 1'b1);
      apb_write(REG_JOB_CODE, {16'd0, 8'(prn), 2'b00, 6'(slot)});
      apb_write(REG_JOB_SEARCH, {11'd0, 5'(m), 3'd0, 5'(rows), 8'(center)});
      apb_write(REG_JOB_THRESHOLD, {16'd0, 16'(threshold)});
      apb_write(REG_JOB_PUSH, rnd());
      job = tb_job_new(
          next_seq,
          slot,
          prn,
          center,
          rows,
          m,
          threshold,
          cfg_if_step,
          cfg_scale_code,
          cfg_scale_signal,
          cfg_scale_inverse,
          cfg_shifts,
          cfg_fine_threshold,
          cfg_candidates
      );
      if (runs) expect_job(job, port_enable);
      else begin
        tb_job_capture_error(job);
        record_queue.push_back(job);
      end
      next_seq = (next_seq + 1) % 256;
    endtask

    task push_refused(input int slot, input int prn, input int center, input int rows, input int m,
                      input int threshold, input string why);
      logic [31:0] flags;
      apb_write(REG_ERROR_FLAGS, 32'h0000_0008);
      apb_write(REG_JOB_CODE, {16'd0, 8'(prn), 2'b00, 6'(slot)});
      apb_write(REG_JOB_SEARCH, {11'd0, 5'(m), 3'd0, 5'(rows), 8'(center)});
      apb_write(REG_JOB_THRESHOLD, {16'd0, 16'(threshold)});
      apb_write(REG_JOB_PUSH, rnd(), 1'b1);
      apb_read(REG_ERROR_FLAGS, flags);
      check(flags[3], $sformatf(
            "push refused (%s) without ERROR_FLAGS.PUSH_REFUSED: 0x%08h", why, flags));
      apb_write(REG_ERROR_FLAGS, 32'h0000_0008);
    endtask

    // forget every job after a core reset
    function void forget_jobs();
      disarm();
      record_queue.delete();
      port_queue.delete();
      port_skipped.delete();
    endfunction

    // status polling
    task read_status(output logic [31:0] status);
      apb_read(REG_STATUS, status);
    endtask

    // every queued job has started, so configuration written now is for later jobs
    task wait_queue_empty();
      wait_status(32'h0000_3f00, 32'd0, 64'd20_000_000, "queued jobs start");
    endtask

    task wait_status(input logic [31:0] mask, input logic [31:0] value, input longint limit,
                     input string what);
      logic [31:0] status;
      longint start;
      start = vif.cycle;
      forever begin
        apb_read(REG_STATUS, status);
        if ((status & mask) == value) break;
        if (vif.cycle - start > limit) begin
          fail($sformatf("%s: STATUS 0x%08h after %0d cycles", what, status, vif.cycle - start));
          break;
        end
        clocks(60);
      end
    endtask

    task wait_irq(input logic [31:0] bits, input longint limit, input string what,
                  output longint waited);
      logic [31:0] data;
      longint start;
      start = vif.cycle;
      forever begin
        apb_read(REG_IRQ_STATUS, data);
        if ((data & bits) == bits) break;
        if (vif.cycle - start > limit) begin
          fail($sformatf("%s: IRQ_STATUS 0x%02h after %0d cycles", what, data, vif.cycle - start));
          break;
        end
      end
      waited = vif.cycle - start;
    endtask

    task expect_flags(input logic [13:0] addr, input logic [31:0] bits, input string what);
      logic [31:0] data;
      apb_read(addr, data);
      check((data & bits) == bits, $sformatf(
            "%s: 0x%04h reads 0x%08h, bits 0x%08h expected", what, addr, data, bits));
    endtask

    // snapshot bank probes
    task probe_capture();
      probe_request = PROBE_READ;
      probe_served  = 0;
      probe_epoch++;
      wait (probe_served == probe_banks.size());
    endtask

    task backdoor_load(int count);
      probe_request = PROBE_WRITE;
      probe_write_banks = count;
      probe_served = 0;
      probe_epoch++;
      wait (probe_served == probe_banks.size());
    endtask

    function bit probes_ok();
      bit seen[int];
      if (probe_banks.size() != banks) return 1'b0;
      foreach (probe_banks[i]) begin
        if (probe_banks[i] < 0 || probe_banks[i] >= banks || seen.exists(probe_banks[i]))
          return 1'b0;
        seen[probe_banks[i]] = 1'b1;
      end
      return 1'b1;
    endfunction

    // captures
    longint start_count = 0;
    int fe_lag = -1;
    int fe_lag_forced = -1;
    int stream_offset = 0;
    int captures = 0;
    longint capture_first_edge = -1;
    int capture_open_len = 0;

    task read_start_count(output longint value);
      logic [31:0] low;
      logic [31:0] high;
      apb_read(REG_START_COUNT_LO, low);
      apb_read(REG_START_COUNT_HI, high);
      value = longint'({high, low});
    endtask

    task capture_start(input int len, input int mode);
      logic [31:0] flags;
      write_config(REG_CAPTURE_LEN, len);
      if (mode != CAPTURE_FRONT_END) vif.fe_fast = 1'b1;
      apb_write(REG_ERROR_FLAGS, 32'h1);
      fe_arm();
      apb_write(REG_CTRL, {29'd0, port_enable, 2'b01});
      tb_capture_begin();
      captures++;
      clocks(8);
      apb_read(REG_ERROR_FLAGS, flags);
      check(!flags[0], $sformatf("capture start %0d refused, ERROR_FLAGS 0x%02h", captures, flags));
    endtask

    // once bank 0 is filled: locate the capture in the stream and place the model's snapshot
    task capture_track(input int len, input int mode);
      longint first_edge;
      int offset;
      wait_status(32'h0001_0000, 32'h0001_0000, 64'd2_000_000, "bank 0 never filled");
      read_start_count(start_count);
      probe_capture();
      offset = probes_ok() ? tb_capture_locate(1) : -1;
      if (offset < 0) begin
        fail($sformatf(
             "bank 0 does not hold a window of the front-end stream (%0d bank probes)",
             probe_banks.size()
             ));
        foreach (probe_paths[i])
        $display("tb: bank probe %s bank %0d", probe_paths[i], probe_banks[i]);
        offset = fe_lag_forced >= 0 ? int'(start_count + fe_lag_forced - vif.stream_base) : 0;
      end
      first_edge = vif.stream_base + offset;
      capture_first_edge = first_edge;
      if (fe_lag < 0) begin
        fe_lag = int'(first_edge - start_count);
        $display(
            "tb: capture %0d: first sample at front-end edge %0d, stream sample %0d, START_COUNT %0d, lag %0d",
            captures, first_edge, offset, start_count, fe_lag);
        check(fe_lag >= 0 && fe_lag <= 8, $sformatf(
              "START_COUNT %0d is %0d edges from the first sample", start_count, fe_lag));
        if (fe_lag_forced >= 0)
          check(fe_lag == fe_lag_forced, $sformatf(
                "counter lag %0d, expected %0d", fe_lag, fe_lag_forced));
      end else begin
        check(first_edge - start_count == fe_lag, $sformatf(
              "capture %0d: START_COUNT %0d but the first sample was taken at edge %0d (lag %0d)",
              captures,
              start_count,
              first_edge,
              fe_lag
              ));
      end
      stream_offset = offset;
      if (mode == CAPTURE_BACKDOOR) tb_snapshot_place(tb_stream_lead(), len);
      else tb_snapshot_place(offset, len);
    endtask

    // the end of a capture, then every bank word against the stream
    task capture_finish(input int len, input int mode);
      longint count;
      int bad;
      logic [31:0] status;
      wait_status(32'h0000_0003, 32'h0000_0002, 64'd30_000_000, "capture never ended");
      apb_read(REG_STATUS, status);
      check(status[31:16] == 16'((1 << len) - 1), $sformatf(
            "FILLED 0x%04h after a %0d ms capture", status[31:16], len));
      read_start_count(count);
      check(count == start_count, $sformatf(
            "START_COUNT changed from %0d to %0d", start_count, count));
      fe_disarm();
      probe_capture();
      bad = probes_ok() ? tb_capture_compare(stream_offset, len) : -1;
      check(bad == 0, $sformatf("%0d snapshot words differ from the front-end stream", bad));
      if (mode == CAPTURE_BACKDOOR) begin
        backdoor_load(len);
        probe_capture();
        bad = tb_capture_compare(tb_stream_lead(), len);
        check(bad == 0, $sformatf("%0d snapshot words differ after the backdoor load", bad));
      end
      capture_open_len = 0;
    endtask

    task capture(input int len, input int mode);
      capture_start(len, mode);
      capture_track(len, mode);
      if (mode != CAPTURE_FRONT_END) capture_finish(len, mode);
      else capture_open_len = len;
    endtask

    // result port hits, called by the sink for a transfer; the hit is found by its SEQ, and the jobs
    // passed over must turn out aborted or not hits once their records are read
    function void port_hit();
      int job;
      int found;
      int unsigned id;
      int unsigned w0, w1, w2, w3;
      found = -1;
      foreach (port_queue[i]) begin
        void'(tb_job_record_fields(port_queue[i], id));
        if (id[31:24] == vif.res_seq) begin
          found = i;
          break;
        end
      end
      if (found < 0) begin
        fail($sformatf(
             "result port offered an unexpected hit: prn %0d seq %0d", vif.res_prn, vif.res_seq));
        return;
      end
      for (int i = 0; i < found; i++) port_skipped[port_queue.pop_front()] = 1'b1;
      job = port_queue.pop_front();
      void'(tb_job_record(job, w0, w1, w2, w3));
      hits_checked++;
      check_phase(job, int'(vif.res_code_phase), 2, "result port hit");
      check(record_kind(w0
            ) == int'(KIND_HIT) && vif.res_prn == w0[7:0] && vif.res_seq == w0[31:24] &&
                vif.res_code_phase == w1[13:0] && vif.res_doppler == w1[31:16] &&
                vif.res_peak == w2 && vif.res_noise == w3 && vif.res_start_count == start_count,
            $sformatf(
            "result port hit prn %0d seq %0d phase %0d doppler %0d peak %0d noise %0d start %0d; model kind %0d prn %0d seq %0d phase %0d doppler %0d peak %0d noise %0d start %0d",
            vif.res_prn,
            vif.res_seq,
            vif.res_code_phase,
            $signed(
                vif.res_doppler
            ),
            vif.res_peak,
            vif.res_noise,
            vif.res_start_count,
            record_kind(
                w0
            ),
            w0[7:0],
            w0[31:24],
            w1[13:0],
            $signed(
                w1[31:16]
            ),
            w2,
            w3,
            start_count
            ));
    endfunction

    // signal code phases of some jobs, and where they were checked (bit 0 record, bit 1 port hit)
    real phase_truth[int];
    int phase_tolerance[int];
    int phase_seen[int];

    function real phase_distance(int phase, real truth);
      real distance;
      distance = real'(phase) - truth;
      while (distance < 0.0) distance += real'(SAMPLES_PER_MS);
      while (distance >= real'(SAMPLES_PER_MS)) distance -= real'(SAMPLES_PER_MS);
      return distance > real'(SAMPLES_PER_MS) / 2.0 ? real'(SAMPLES_PER_MS) - distance : distance;
    endfunction

    function void check_phase(int job, int phase, int seen, string where);
      if (!phase_truth.exists(job)) return;
      phase_seen[job] |= seen;
      check(phase_distance(phase, phase_truth[job]) <= phase_tolerance[job], $sformatf(
            "%s of job %0d: code phase %0d, the signal's %.2f, more than %0d samples apart",
            where, job, phase, phase_truth[job], phase_tolerance[job]));
    endfunction

    // result records through the FIFO; with an abort, a job not yet retired may give an aborted record
    int records_aborted = 0;

    task read_record(output int unsigned w0, output int unsigned w1, output int unsigned w2,
                     output int unsigned w3, output int unsigned w4);
      logic [31:0] data[RESULT_WORDS];
      for (int i = 0; i < RESULT_WORDS; i++) apb_read(REG_RESULT_WORD0 + 14'(4 * i), data[i]);
      apb_write(REG_RESULT_POP, rnd());
      w0 = data[0];
      w1 = data[1];
      w2 = data[2];
      w3 = data[3];
      w4 = data[4];
    endtask

    function void check_record(int unsigned w0, int unsigned w1, int unsigned w2, int unsigned w3,
                               int unsigned w4, bit abort_allowed);
      int job;
      int unsigned e0, e1, e2, e3, e4;
      if (record_queue.size() == 0) begin
        fail($sformatf("unexpected record %08h %08h %08h %08h", w0, w1, w2, w3));
        return;
      end
      job = record_queue.pop_front();
      records_checked++;
      if (abort_allowed && record_kind(w0) == int'(KIND_ABORT)) begin
        e0 = 0;
        void'(tb_job_record_fields(job, e0));
        records_aborted++;
        // the later jobs can only be aborted as well
        aborted_from_here = 1'b1;
        port_forget(job);
        check(
            w0[7:0] == e0[7:0] && w0[13:8] == e0[13:8] && w0[31:24] == e0[31:24] && w0[17] &&
              w0[23:18] == 0 && w1 == 0 && w2 == 0 && w3 == 0 && w4 == 0,
            $sformatf(
            "aborted record of job %0d: %08h %08h %08h %08h %08h, job word 0 %08h",
            job,
            w0,
            w1,
            w2,
            w3,
            w4,
            e0
            ));
        return;
      end
      if (aborted_from_here) begin
        fail($sformatf("record %08h of job %0d after an aborted record of an earlier job", w0, job
             ));
        return;
      end
      void'(tb_job_record(job, e0, e1, e2, e3));
      e4 = tb_job_record_word4(job);
      if (port_skipped.exists(job) && record_kind(e0) == int'(KIND_HIT))
        fail($sformatf(
             "the hit of job %0d (seq %0d) never reached the result port, a later hit did",
             job,
             e0[31:24]
             ));
      if (record_kind(e0) != int'(KIND_HIT)) port_forget(job);
      check_phase(job, int'(w1[REC_CODE_PHASE_LSB+:REC_CODE_PHASE_W]), 1, "record");
      if ({w0, w1, w2, w3, w4} != {e0, e1, e2, e3, e4}) begin
        fail($sformatf(
             "record of job %0d: %08h %08h %08h %08h %08h, model %08h %08h %08h %08h %08h",
             job,
             w0,
             w1,
             w2,
             w3,
             w4,
             e0,
             e1,
             e2,
             e3,
             e4
             ));
        tb_job_describe(job);
      end
    endfunction

    bit aborted_from_here = 1'b0;

    task drain_records(input int count, input longint limit, input bit abort_allowed = 1'b0);
      logic [31:0] level;
      int unsigned w0, w1, w2, w3, w4;
      longint start;
      int taken;
      start = vif.cycle;
      taken = 0;
      aborted_from_here = 1'b0;
      while (taken < count) begin
        apb_read(REG_RESULT_LEVEL, level);
        check(level <= 32, $sformatf("RESULT_LEVEL %0d", level));
        if (level[5:0] != 0) begin
          read_record(w0, w1, w2, w3, w4);
          check_record(w0, w1, w2, w3, w4, abort_allowed);
          taken++;
        end else begin
          if (vif.cycle - start > limit) begin
            fail($sformatf("%0d of %0d records after %0d cycles", taken, count, vif.cycle - start));
            return;
          end
          clocks(200);
        end
      end
      aborted_from_here = 1'b0;
    endtask

    // nothing outstanding at the end of a run
    task expect_idle(input longint limit);
      longint start;
      int unsigned w0, w1, w2, w3;
      wait_status(32'h0000_0004, 32'h0000_0000, limit, "BUSY never cleared");
      apb_expect(REG_RESULT_LEVEL, 0);
      start = vif.cycle;
      while (port_queue.size() > 0 && vif.cycle - start < 100000) @(posedge vif.clk);
      check(port_queue.size() == 0, $sformatf(
            "%0d hits never reached the result port", port_queue.size()));
      clocks(20);
      for (int lane = 0; lane < lanes; lane++) begin
        check(
            frame_queue[lane].size() == 0, $sformatf(
            "lane %0d: %0d expected transform frames never came out", lane, frame_queue[lane].size()
            ));
        check(row_queue[lane].size() == 0, $sformatf(
              "lane %0d: %0d expected row results never came out", lane, row_queue[lane].size()));
      end
      check(record_queue.size() == 0, $sformatf("%0d records never retired", record_queue.size()));
      check(fine_outstanding() == 0 && fine_result_queue.size() == 0, $sformatf(
            "%0d fine commands and %0d fine results never came", fine_outstanding(), fine_result_queue.size()));
    endtask

    // irq follows IRQ_STATUS and IRQ_ENABLE
    task check_irq();
      logic [31:0] status;
      logic [31:0] enable;
      apb_read(REG_IRQ_STATUS, status);
      apb_read(REG_IRQ_ENABLE, enable);
      @(negedge vif.clk);
      check(vif.irq == |(status & enable & 32'h7f), $sformatf(
            "irq %0b with IRQ_STATUS 0x%02h and IRQ_ENABLE 0x%02h", vif.irq, status, enable));
    endtask

    function void finish_test();
      tb_pkg::finish(test_name, build, vif.cycle);
    endfunction

    `include "tb_tests.svh"
    `include "tb_measure_tests.svh"
    `include "tb_tests_power.svh"
    `include "tb_tests_corner.svh"
    `include "tb_tests_random.svh"
    `include "tb_tests_candidates.svh"
    `include "tb_tests_same_cycle.svh"

  endclass

endpackage
