module sacq_power_checker #(
    parameter BANKS = 4,
    parameter LANES = 1,
    parameter WAKE_CYCLES = 4,
    parameter IDLE_WINDOW = 10000
) (
    input wire             clk,
    input wire             rst_n,
    input wire [      6:0] power_force,
    input wire [      3:0] awake_force,
    input wire             flush,
    input wire             rs_busy,
    input wire             rs_active,
    input wire             rs_incoming,
    input wire [LANES-1:0] fft_busy,
    input wire [LANES-1:0] fft_incoming,
    input wire [LANES-1:0] sp_busy,
    input wire [LANES-1:0] sp_incoming,
    input wire [LANES-1:0] det_busy,
    input wire [LANES-1:0] det_incoming,
    input wire             fine_busy,
    input wire             fine_incoming,
    input wire             job_push,
    input wire [      4:0] job_push_m,
    input wire             job_retire,
    input wire             job_queued,
    input wire             seq_busy,
    input wire             cap_running,
    input wire [      4:0] cap_len,
    input wire             code_access,
    input wire             code_rs_valid,
    input wire             code_fin_valid,
    input wire [BANKS-1:0] snapshot_request,
    input wire             pending_ready,
    input wire             pending_valid,
    input wire             en_resampler,
    input wire [LANES-1:0] en_transform,
    input wire [LANES-1:0] en_spectrum,
    input wire [LANES-1:0] en_detector,
    input wire             en_fine,
    input wire [BANKS-1:0] snapshot_sleep,
    input wire             code_sleep,
    input wire [LANES-1:0] spectrum_sleep,
    input wire [BANKS-1:0] spectrum_bank_enable,
    input wire [LANES-1:0] transform_sleep
);

  localparam int GRACE = WAKE_CYCLES + 2;

  // reference model of the pending jobs
  // A queue of the pushed Ms gives the jobs that need each bank, without
  // the counters of the design. It takes the pushes as the controller
  // registers them.
  logic [4:0] pending_m[$];
  logic [BANKS-1:0] model_need;
  int model_pending;

  always @(posedge clk) begin
    if (!rst_n) begin
      pending_m.delete();
    end else begin
      if (job_retire && pending_m.size() != 0) begin
        void'(pending_m.pop_front());
      end
      if (job_push) begin
        pending_m.push_back(job_push_m);
      end
    end
  end

  always_comb begin
    model_need = '0;
    for (int entry = 0; entry < pending_m.size(); entry++) begin
      for (int bank = 0; bank < BANKS; bank++) begin
        if (int'(pending_m[entry]) > bank) begin
          model_need[bank] = 1'b1;
        end
      end
    end
    model_pending = pending_m.size();
  end

  // capture length of the running capture
  logic [4:0] fill_len;
  logic [BANKS-1:0] filling;

  always @(posedge clk) begin
    if (!cap_running) begin
      fill_len <= cap_len;
    end
  end

  always_comb begin
    for (int bank = 0; bank < BANKS; bank++) begin
      filling[bank] = cap_running && (int'(fill_len) > bank);
    end
  end

  wire jobs_active = (model_pending != 0) || job_queued || seq_busy;
  wire [LANES-1:0] lanes_all = {LANES{1'b1}};
  wire all_enabled = en_resampler && en_fine && (en_transform == lanes_all) &&
      (en_spectrum == lanes_all) && (en_detector == lanes_all);
  wire any_enabled = en_resampler || en_fine || (|en_transform) || (|en_spectrum) || (|en_detector);

  // idle window
  // The window starts when no job is pending or queued, no capture runs and
  // nothing is forced. After GRACE cycles for the RAMs to settle into sleep,
  // no enable may be high for as long as the window lasts. Windows of at
  // least IDLE_WINDOW cycles are counted, so a testbench can show that the
  // check was exercised.
  wire idle = rst_n && !jobs_active && !cap_running && !flush && (power_force == 7'd0) &&
      (awake_force == 4'd0);
  int idle_cycles;
  int idle_windows;

  always @(posedge clk) begin
    if (!idle) begin
      idle_cycles <= 0;
    end else if (idle_cycles < IDLE_WINDOW) begin
      idle_cycles <= idle_cycles + 1;
      if (idle_cycles + 1 == IDLE_WINDOW) begin
        idle_windows <= idle_windows + 1;
      end
    end
  end

  initial begin
    idle_windows = 0;
  end

  final begin
    $display("power checker: %0d idle windows of %0d cycles", idle_windows, IDLE_WINDOW);
  end

  // settling edges after a lane's sleep inputs change
  // The counts run on through a core reset, because a reset moves the sleep
  // inputs and can end before the RAMs have seen WAKE_CYCLES edges.
  for (genvar lane = 0; lane < LANES; lane++) begin : g_settle
    int transform_left;
    int spectrum_left;

    always @(posedge clk) begin
      if ($changed(transform_sleep[lane])) begin
        transform_left <= WAKE_CYCLES - 1;
      end else if (transform_left > 0) begin
        transform_left <= transform_left - 1;
      end
      if ($changed(spectrum_sleep[lane]) || $changed(spectrum_bank_enable)) begin
        spectrum_left <= WAKE_CYCLES - 1;
      end else if (spectrum_left > 0) begin
        spectrum_left <= spectrum_left - 1;
      end
    end
  end

  // verilog_format: off
  // enables
  a_reset_all_on :
  assert property (@(posedge clk) !rst_n |-> all_enabled)
  else $error("an enable is low during reset");

  a_flush_all_on :
  assert property (@(posedge clk) disable iff (!rst_n) flush |-> all_enabled)
  else $error("an enable is low during flush");

  a_resampler_work :
  assert property (@(posedge clk) rs_active || rs_incoming || power_force[2] |-> en_resampler)
  else $error("resampler has work while its clock is stopped");

  a_fine_work :
  assert property (@(posedge clk) fine_busy || fine_incoming || power_force[6] |-> en_fine)
  else $error("fine bank has work while its clock is stopped");

  a_idle_quiet :
  assert property (@(posedge clk) idle && idle_cycles >= GRACE |-> !any_enabled)
  else $error("gated unit clocked with no job, capture or force");

  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    a_transform_work :
    assert property (@(posedge clk)
        fft_busy[lane] || fft_incoming[lane] || power_force[3] |-> en_transform[lane])
    else $error("transform lane %0d has work while its clock is stopped", lane);

    a_spectrum_work :
    assert property (@(posedge clk)
        sp_busy[lane] || sp_incoming[lane] || power_force[4] |-> en_spectrum[lane])
    else $error("spectrum lane %0d has work while its clock is stopped", lane);

    a_detector_work :
    assert property (@(posedge clk)
        det_busy[lane] || det_incoming[lane] || power_force[5] |-> en_detector[lane])
    else $error("detector lane %0d has work while its clock is stopped", lane);

    a_settle_clocked :
    assert property (@(posedge clk) disable iff (!rst_n)
        $changed(transform_sleep[lane]) || g_settle[lane].transform_left > 0 |->
            en_transform[lane] && en_detector[lane])
    else $error("transform lane %0d not clocked while its RAMs settle", lane);

    a_spectrum_settle_clocked :
    assert property (@(posedge clk) disable iff (!rst_n)
        $changed(spectrum_sleep[lane]) || $changed(spectrum_bank_enable) ||
            g_settle[lane].spectrum_left > 0 |-> en_spectrum[lane])
    else $error("spectrum lane %0d not clocked while its RAMs settle", lane);

    a_lane_awake_for_jobs :
    assert property (@(posedge clk) disable iff (!rst_n) $past(jobs_active) && $past(rst_n)
        |-> !transform_sleep[lane] && !spectrum_sleep[lane])
    else $error("lane %0d RAMs asleep with a job pending", lane);

    a_lane_asleep_between_jobs :
    assert property (@(posedge clk) disable iff (!rst_n)
        $past(!jobs_active && !fft_busy[lane] && !det_busy[lane] && !sp_busy[lane] &&
            awake_force == 4'd0) |-> transform_sleep[lane] && spectrum_sleep[lane])
    else $error("lane %0d RAMs awake with no job", lane);
  end

  // pending jobs
  a_push_room :
  assert property (@(posedge clk) disable iff (!rst_n) job_push |-> pending_ready)
  else $error("job pushed with the pending list full");

  a_retire_pending :
  assert property (@(posedge clk) disable iff (!rst_n) job_retire |-> pending_valid)
  else $error("job retired with none pending");

  a_push_m_range :
  assert property (@(posedge clk) disable iff (!rst_n) job_push |-> job_push_m >= 5'd1 &&
      32'(job_push_m) <= BANKS)
  else $error("job pushed with M %0d", job_push_m);

  // snapshot banks
  for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank
    a_bank_awake_needed :
    assert property (@(posedge clk) disable iff (!rst_n) $past(rst_n) &&
        $past(model_need[bank] || filling[bank] || awake_force[0]) |-> !snapshot_sleep[bank])
    else $error("snapshot bank %0d asleep while needed", bank);

    a_bank_asleep_unneeded :
    assert property (@(posedge clk) disable iff (!rst_n)
        $past(!model_need[bank] && !filling[bank] && !awake_force[0]) && !snapshot_request[bank]
            |-> snapshot_sleep[bank])
    else $error("snapshot bank %0d awake with no job needing it", bank);

    a_bank_request_awake :
    assert property (@(posedge clk) snapshot_request[bank] |-> !snapshot_sleep[bank])
    else $error("snapshot bank %0d asleep with a request waiting", bank);

    a_spectrum_bank_needed :
    assert property (@(posedge clk) disable iff (!rst_n) $past(rst_n) &&
        $past(model_need[bank] || awake_force[2]) |-> spectrum_bank_enable[bank])
    else $error("spectrum bank %0d off while a job needs it", bank);

    a_spectrum_bank_unneeded :
    assert property (@(posedge clk) disable iff (!rst_n)
        $past(!model_need[bank] && !awake_force[2] && sp_busy == '0) |-> !spectrum_bank_enable[bank])
    else $error("spectrum bank %0d on above the pending jobs' M", bank);
  end

  // code RAM
  a_code_awake_readers :
  assert property (@(posedge clk) disable iff (!rst_n) $past(rst_n) &&
      $past(rs_busy || rs_incoming || fine_busy || fine_incoming || code_access || awake_force[1])
      |-> !code_sleep)
  else $error("code RAM asleep while a reader or software needs it");

  a_code_request_awake :
  assert property (@(posedge clk) code_rs_valid || code_fin_valid || code_access |-> !code_sleep)
  else $error("code RAM asleep with a request waiting");

  a_code_asleep_unused :
  assert property (@(posedge clk) disable iff (!rst_n)
      $past(!(rs_busy || rs_incoming || fine_busy || fine_incoming || code_access || awake_force[1]))
      && !(code_rs_valid || code_fin_valid || code_access) |-> code_sleep)
  else $error("code RAM awake with no reader");

  // verilog_format: on

endmodule

bind sacq_power sacq_power_checker #(
    .BANKS      (BANKS),
    .LANES      (LANES),
    .WAKE_CYCLES(WAKE_CYCLES)
) u_power_checker (
    .clk                 (clk),
    .rst_n               (rst_n),
    .power_force         (power_force),
    .awake_force         (awake_force),
    .flush               (flush),
    .rs_busy             (rs_busy),
    .rs_active           (rs_active),
    .rs_incoming         (rs_incoming),
    .fft_busy            (fft_busy),
    .fft_incoming        (fft_incoming),
    .sp_busy             (sp_busy),
    .sp_incoming         (sp_incoming),
    .det_busy            (det_busy),
    .det_incoming        (det_incoming),
    .fine_busy           (fine_busy),
    .fine_incoming       (fine_incoming),
    .job_push            (push_reg),
    .job_push_m          (push_m_reg),
    .job_retire          (job_retire),
    .job_queued          (job_queued),
    .seq_busy            (seq_busy),
    .cap_running         (cap_running),
    .cap_len             (cap_len),
    .code_access         (code_access),
    .code_rs_valid       (code_rs_valid),
    .code_fin_valid      (code_fin_valid),
    .snapshot_request    (snapshot_request),
    .pending_ready       (pending_ready),
    .pending_valid       (pending_valid),
    .en_resampler        (en_resampler),
    .en_transform        (en_transform),
    .en_spectrum         (en_spectrum),
    .en_detector         (en_detector),
    .en_fine             (en_fine),
    .snapshot_sleep      (snapshot_sleep),
    .code_sleep          (code_sleep),
    .spectrum_sleep      (spectrum_sleep),
    .spectrum_bank_enable(spectrum_bank_enable),
    .transform_sleep     (transform_sleep)
);
