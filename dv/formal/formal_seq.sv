module formal_seq (
    clk,
    rst_n,
    s_job_valid,
    s_job_seq,
    s_job_prn,
    s_job_slot,
    s_job_center,
    s_job_rows,
    s_job_m,
    s_job_threshold,
    cfg_if_step,
    cfg_scale_code,
    cfg_scale_signal,
    cfg_scale_inverse,
    cfg_prod_shift,
    cfg_power_shift,
    cfg_fine_threshold,
    cfg_candidates,
    cap_filled,
    cap_running,
    abort_req,
    m_rec_ready,
    m_rs_cmd_ready,
    rs_frame_ready,
    sp_bank_written,
    sp_code_written,
    sp_out_last,
    sp_out_sat,
    sp_out_tag,
    fft_out_last,
    fft_out_sat,
    fft_out_tag,
    det_row_valid,
    det_row_index,
    det_row_job,
    det_row_peak,
    det_row_lag,
    det_row_second,
    det_row_second_lag,
    det_row_sum,
    det_row_sat,
    m_fine_ready,
    s_fine_valid,
    s_fine_peak,
    s_fine_tap,
    s_fine_row,
    rs_busy,
    fft_busy,
    sp_busy,
    det_busy,
    fine_busy
);

  parameter BANKS = 4;
  parameter LANES = 1;

  `include "sacq_defs.vh"

  localparam integer SAT_EVENTS = 6;

  input wire clk;
  input wire rst_n;
  input wire s_job_valid;
  input wire [SEQ_W-1:0] s_job_seq;
  input wire [PRN_W-1:0] s_job_prn;
  input wire [CODE_SLOT_W-1:0] s_job_slot;
  input wire [CENTER_W-1:0] s_job_center;
  input wire [ROW_INDEX_W-1:0] s_job_rows;
  input wire [M_W-1:0] s_job_m;
  input wire [THRESHOLD_W-1:0] s_job_threshold;
  input wire [NCO_W-1:0] cfg_if_step;
  input wire [SCHEDULE_W-1:0] cfg_scale_code;
  input wire [SCHEDULE_W-1:0] cfg_scale_signal;
  input wire [SCHEDULE_W-1:0] cfg_scale_inverse;
  input wire [SHIFT_W-1:0] cfg_prod_shift;
  input wire [SHIFT_W-1:0] cfg_power_shift;
  input wire [THRESHOLD_W-1:0] cfg_fine_threshold;
  input wire [CANDIDATE_W-1:0] cfg_candidates;
  input wire [BANKS-1:0] cap_filled;
  input wire cap_running;
  input wire abort_req;
  input wire m_rec_ready;
  input wire m_rs_cmd_ready;
  input wire rs_frame_ready;
  input wire [LANES*BANKS-1:0] sp_bank_written;
  input wire sp_code_written;
  input wire [LANES-1:0] sp_out_last;
  input wire [LANES-1:0] sp_out_sat;
  input wire [LANES*TAG_W-1:0] sp_out_tag;
  input wire [LANES-1:0] fft_out_last;
  input wire [LANES-1:0] fft_out_sat;
  input wire [LANES*TAG_W-1:0] fft_out_tag;
  input wire [LANES-1:0] det_row_valid;
  input wire [LANES*ROW_INDEX_W-1:0] det_row_index;
  input wire [LANES-1:0] det_row_job;
  input wire [LANES*ROW_W-1:0] det_row_peak;
  input wire [LANES*FFT_LOG2-1:0] det_row_lag;
  input wire [LANES*ROW_W-1:0] det_row_second;
  input wire [LANES*FFT_LOG2-1:0] det_row_second_lag;
  input wire [LANES*ROW_SUM_W-1:0] det_row_sum;
  input wire [LANES-1:0] det_row_sat;
  input wire m_fine_ready;
  input wire s_fine_valid;
  input wire [FINE_SUM_W-1:0] s_fine_peak;
  input wire [FINE_TAP_W-1:0] s_fine_tap;
  input wire [FINE_ROW_W-1:0] s_fine_row;
  input wire rs_busy;
  input wire [LANES-1:0] fft_busy;
  input wire [LANES-1:0] sp_busy;
  input wire [LANES-1:0] det_busy;
  input wire fine_busy;

  // outputs are checked by the bound properties
  /* verilator lint_off UNUSEDSIGNAL */
  wire s_job_ready;
  wire m_rec_valid;
  wire [RECORD_WORD_W-1:0] m_rec_word0;
  wire [RECORD_WORD_W-1:0] m_rec_word1;
  wire [RECORD_WORD_W-1:0] m_rec_word2;
  wire [RECORD_WORD_W-1:0] m_rec_word3;
  wire busy;
  wire aborting;
  wire abort_done;
  wire [SAT_EVENTS-1:0] sat_event;
  wire capture_error;
  wire m_rs_cmd_valid;
  wire m_rs_cmd_code;
  wire [CODE_SLOT_W-1:0] m_rs_cmd_slot;
  wire [BLOCK_INDEX_W-1:0] m_rs_cmd_block;
  wire [NCO_W-1:0] m_rs_cmd_step_a;
  wire [NCO_W-1:0] m_rs_cmd_step_b;
  wire rs_frame_start;
  wire rs_frame_active_b;
  wire [TAG_W-1:0] rs_frame_tag_a;
  wire [TAG_W-1:0] rs_frame_tag_b;
  wire [SCHEDULE_W-1:0] rs_frame_schedule;
  wire [LANES*BANKS-1:0] sp_clear_bank;
  wire sp_clear_code;
  wire sp_frame_start;
  wire [LANES-1:0] sp_frame_active;
  wire [BLOCK_INDEX_W-1:0] sp_frame_block;
  wire [LANES*BIN_ROTATION_W-1:0] sp_frame_rotation;
  wire [SHIFT_W-1:0] sp_frame_prod_shift;
  wire [LANES*TAG_W-1:0] sp_frame_tag;
  wire [SCHEDULE_W-1:0] sp_frame_schedule;
  wire m_fine_valid;
  wire [CODE_SLOT_W-1:0] m_fine_slot;
  wire [M_W-1:0] m_fine_m;
  wire [CODE_PHASE_SAMPLE_W-1:0] m_fine_start;
  wire [DOPPLER_W-1:0] m_fine_doppler;
  wire [NCO_W-1:0] m_fine_if_step;
  wire s_fine_ready;
  wire flush;
  /* verilator lint_on UNUSEDSIGNAL */

  // reset in the first cycle
  /* verilator lint_off PROCASSINIT */
  reg started = 1'b0;
  /* verilator lint_on PROCASSINIT */

  always @(posedge clk) begin
    started <= 1'b1;
  end

  always @(*) begin
    if (!started) begin
      assume (!rst_n);
    end
  end

  // the registers refuse a candidate count outside 1 to FINE_CANDIDATES
  always @(*) begin
    assume (cfg_candidates != 0 && cfg_candidates <= FINE_CANDIDATES);
  end

  // the job queue holds its head until it is taken
  localparam integer JOB_W = SEQ_W + PRN_W + CODE_SLOT_W + CENTER_W + ROW_INDEX_W + M_W + THRESHOLD_W;

  reg              job_waiting;
  reg  [JOB_W-1:0] job_last;
  wire [JOB_W-1:0] job_now = {
    s_job_seq, s_job_prn, s_job_slot, s_job_center, s_job_rows, s_job_m, s_job_threshold
  };

  always @(posedge clk) begin
    job_waiting <= rst_n && s_job_valid && !s_job_ready;
    job_last    <= job_now;
  end

  always @(*) begin
    if (started && job_waiting) begin
      assume (s_job_valid && job_now == job_last);
    end
  end

  sacq_seq #(
      .BANKS(BANKS),
      .LANES(LANES)
  ) dut (
      .clk                (clk),
      .rst_n              (rst_n),
      .s_job_valid        (s_job_valid),
      .s_job_ready        (s_job_ready),
      .s_job_seq          (s_job_seq),
      .s_job_prn          (s_job_prn),
      .s_job_slot         (s_job_slot),
      .s_job_center       (s_job_center),
      .s_job_rows         (s_job_rows),
      .s_job_m            (s_job_m),
      .s_job_threshold    (s_job_threshold),
      .cfg_if_step        (cfg_if_step),
      .cfg_scale_code     (cfg_scale_code),
      .cfg_scale_signal   (cfg_scale_signal),
      .cfg_scale_inverse  (cfg_scale_inverse),
      .cfg_prod_shift     (cfg_prod_shift),
      .cfg_power_shift    (cfg_power_shift),
      .cfg_fine_threshold (cfg_fine_threshold),
      .cfg_candidates     (cfg_candidates),
      .cap_filled         (cap_filled),
      .cap_running        (cap_running),
      .abort_req          (abort_req),
      .m_rec_valid        (m_rec_valid),
      .m_rec_ready        (m_rec_ready),
      .m_rec_word0        (m_rec_word0),
      .m_rec_word1        (m_rec_word1),
      .m_rec_word2        (m_rec_word2),
      .m_rec_word3        (m_rec_word3),
      .busy               (busy),
      .aborting           (aborting),
      .abort_done         (abort_done),
      .sat_event          (sat_event),
      .capture_error      (capture_error),
      .m_rs_cmd_valid     (m_rs_cmd_valid),
      .m_rs_cmd_ready     (m_rs_cmd_ready),
      .m_rs_cmd_code      (m_rs_cmd_code),
      .m_rs_cmd_slot      (m_rs_cmd_slot),
      .m_rs_cmd_block     (m_rs_cmd_block),
      .m_rs_cmd_step_a    (m_rs_cmd_step_a),
      .m_rs_cmd_step_b    (m_rs_cmd_step_b),
      .rs_frame_ready     (rs_frame_ready),
      .rs_frame_start     (rs_frame_start),
      .rs_frame_active_b  (rs_frame_active_b),
      .rs_frame_tag_a     (rs_frame_tag_a),
      .rs_frame_tag_b     (rs_frame_tag_b),
      .rs_frame_schedule  (rs_frame_schedule),
      .sp_clear_bank      (sp_clear_bank),
      .sp_clear_code      (sp_clear_code),
      .sp_frame_start     (sp_frame_start),
      .sp_frame_active    (sp_frame_active),
      .sp_frame_block     (sp_frame_block),
      .sp_frame_rotation  (sp_frame_rotation),
      .sp_frame_prod_shift(sp_frame_prod_shift),
      .sp_frame_tag       (sp_frame_tag),
      .sp_frame_schedule  (sp_frame_schedule),
      .sp_bank_written    (sp_bank_written),
      .sp_code_written    (sp_code_written),
      .sp_out_last        (sp_out_last),
      .sp_out_sat         (sp_out_sat),
      .sp_out_tag         (sp_out_tag),
      .fft_out_last       (fft_out_last),
      .fft_out_sat        (fft_out_sat),
      .fft_out_tag        (fft_out_tag),
      .det_row_valid      (det_row_valid),
      .det_row_index      (det_row_index),
      .det_row_job        (det_row_job),
      .det_row_peak       (det_row_peak),
      .det_row_lag        (det_row_lag),
      .det_row_second     (det_row_second),
      .det_row_second_lag (det_row_second_lag),
      .det_row_sum        (det_row_sum),
      .det_row_sat        (det_row_sat),
      .m_fine_valid       (m_fine_valid),
      .m_fine_ready       (m_fine_ready),
      .m_fine_slot        (m_fine_slot),
      .m_fine_m           (m_fine_m),
      .m_fine_start       (m_fine_start),
      .m_fine_doppler     (m_fine_doppler),
      .m_fine_if_step     (m_fine_if_step),
      .s_fine_valid       (s_fine_valid),
      .s_fine_ready       (s_fine_ready),
      .s_fine_peak        (s_fine_peak),
      .s_fine_tap         (s_fine_tap),
      .s_fine_row         (s_fine_row),
      .flush              (flush),
      .rs_busy            (rs_busy),
      .fft_busy           (fft_busy),
      .sp_busy            (sp_busy),
      .det_busy           (det_busy),
      .fine_busy          (fine_busy)
  );

endmodule
