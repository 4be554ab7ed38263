module sacq_seq #(
    parameter BANKS = 4,
    parameter LANES = 1
) (
    input wire clk,
    input wire rst_n,

    // job queue and configuration
    input  wire             s_job_valid,
    output wire             s_job_ready,
    input  wire [      7:0] s_job_seq,
    input  wire [      7:0] s_job_prn,
    input  wire [      5:0] s_job_slot,
    input  wire [      7:0] s_job_center,
    input  wire [      4:0] s_job_rows,
    input  wire [      4:0] s_job_m,
    input  wire [     15:0] s_job_threshold,
    input  wire [     31:0] cfg_if_step,
    input  wire [     10:0] cfg_scale_code,
    input  wire [     10:0] cfg_scale_signal,
    input  wire [     10:0] cfg_scale_inverse,
    input  wire [      4:0] cfg_prod_shift,
    input  wire [      4:0] cfg_power_shift,
    input  wire [     15:0] cfg_fine_threshold,
    input  wire [      2:0] cfg_candidates,
    input  wire [BANKS-1:0] cap_filled,
    input  wire             cap_running,
    input  wire             abort_req,

    // records and status
    output wire        m_rec_valid,
    input  wire        m_rec_ready,
    output wire [31:0] m_rec_word0,
    output wire [31:0] m_rec_word1,
    output wire [31:0] m_rec_word2,
    output wire [31:0] m_rec_word3,
    output wire [31:0] m_rec_word4,
    output wire        busy,
    output wire        aborting,
    output wire        abort_done,
    output wire [ 5:0] sat_event,
    output wire        capture_error,

    // resampler
    output wire        m_rs_cmd_valid,
    input  wire        m_rs_cmd_ready,
    output wire        m_rs_cmd_code,
    output wire [ 5:0] m_rs_cmd_slot,
    output wire [ 3:0] m_rs_cmd_block,
    output wire [31:0] m_rs_cmd_step_a,
    output wire [31:0] m_rs_cmd_step_b,
    input  wire        rs_frame_ready,
    output wire        rs_frame_start,
    output wire        rs_frame_active_b,
    output wire [18:0] rs_frame_tag_a,
    output wire [18:0] rs_frame_tag_b,
    output wire [10:0] rs_frame_schedule,

    // spectrum units
    output wire [LANES*BANKS-1:0] sp_clear_bank,
    output wire                   sp_clear_code,
    output wire                   sp_frame_start,
    output wire [      LANES-1:0] sp_frame_active,
    output wire [            3:0] sp_frame_block,
    output wire [    LANES*4-1:0] sp_frame_rotation,
    output wire [            4:0] sp_frame_prod_shift,
    output wire [   LANES*19-1:0] sp_frame_tag,
    output wire [           10:0] sp_frame_schedule,
    input  wire [LANES*BANKS-1:0] sp_bank_written,
    input  wire                   sp_code_written,
    input  wire [      LANES-1:0] sp_out_last,
    input  wire [      LANES-1:0] sp_out_sat,
    input  wire [   LANES*19-1:0] sp_out_tag,

    // transforms
    input wire [   LANES-1:0] fft_out_last,
    input wire [   LANES-1:0] fft_out_sat,
    input wire [LANES*19-1:0] fft_out_tag,

    // detectors
    input wire [   LANES-1:0] det_row_valid,
    input wire [ LANES*5-1:0] det_row_index,
    input wire [   LANES-1:0] det_row_job,
    input wire [LANES*28-1:0] det_row_peak,
    input wire [LANES*11-1:0] det_row_lag,
    input wire [LANES*28-1:0] det_row_second,
    input wire [LANES*11-1:0] det_row_second_lag,
    input wire [LANES*39-1:0] det_row_sum,
    input wire [   LANES-1:0] det_row_sat,

    // fine bank
    output wire        m_fine_valid,
    input  wire        m_fine_ready,
    output wire [ 5:0] m_fine_slot,
    output wire [ 4:0] m_fine_m,
    output wire [13:0] m_fine_start,
    output wire [15:0] m_fine_doppler,
    output wire [31:0] m_fine_if_step,
    input  wire        s_fine_valid,
    output wire        s_fine_ready,
    input  wire [39:0] s_fine_peak,
    input  wire [ 5:0] s_fine_tap,
    input  wire [ 1:0] s_fine_row,

    // flush and unit activity
    output wire             flush,
    input  wire             rs_busy,
    input  wire [LANES-1:0] fft_busy,
    input  wire [LANES-1:0] sp_busy,
    input  wire [LANES-1:0] det_busy,
    input  wire             fine_busy
);

  `include "sacq_defs.vh"

  localparam integer ENTRIES = 2;
  localparam integer LIST_SLOTS = ENTRIES * FINE_CANDIDATES;
  localparam integer SAT_EVENTS = 6;

  // unit activity, registered once
  reg unit_busy_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      unit_busy_reg <= 1'b0;
    end else begin
      unit_busy_reg <= rs_busy || (|fft_busy) || (|sp_busy) || (|det_busy) || fine_busy;
    end
  end

  // candidate count, sampled at job start with the rest of the configuration
  reg [CANDIDATE_W-1:0] job_candidates_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      job_candidates_reg <= {CANDIDATE_W{1'b0}};
    end else if (s_job_valid && s_job_ready) begin
      job_candidates_reg <= cfg_candidates;
    end
  end

  // links between the parts
  wire stop;
  wire handoff_take;
  // read only by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  wire [HANDOFF_LEVEL_W-1:0] handoff_level;
  /* verilator lint_on UNUSEDSIGNAL */
  wire frame_idle;
  wire alloc_valid;
  wire alloc_entry;
  wire alloc_capture_error;
  wire alloc_parity;
  wire [SEQ_W-1:0] alloc_seq;
  wire [PRN_W-1:0] alloc_prn;
  wire [CODE_SLOT_W-1:0] alloc_slot;
  wire [CENTER_W-1:0] alloc_center;
  wire [ROW_INDEX_W-1:0] alloc_rows;
  wire [M_W-1:0] alloc_m;
  wire [THRESHOLD_W-1:0] alloc_threshold;
  wire [NCO_W-1:0] alloc_if_step;
  wire [NOISE_EXPONENT_W-1:0] alloc_noise_exponent;
  wire [THRESHOLD_W-1:0] alloc_fine_threshold;
  wire coarse_done;
  wire coarse_entry;
  wire [ENTRIES-1:0] result_passed;
  wire [ENTRIES*CANDIDATE_W-1:0] result_listed;
  wire [LIST_SLOTS*CODE_PHASE_SAMPLE_W-1:0] result_start;
  wire [LIST_SLOTS*DOPPLER_W-1:0] result_doppler;
  wire [ENTRIES*ROW_W-1:0] result_peak;
  wire [ENTRIES*ROW_SUM_W-1:0] result_sum;
  wire [ENTRIES*SECOND_W-1:0] result_second;
  wire [ENTRIES*FFT_LOG2-1:0] result_second_lag;
  wire [ENTRIES-1:0] result_sat;
  wire [SAT_EVENTS-2:0] frame_sat_event;
  wire clip_event;
  wire retire_busy;

  sacq_frame_issue #(
      .BANKS(BANKS),
      .LANES(LANES)
  ) u_frame_issue (
      .clk                 (clk),
      .rst_n               (rst_n),
      .s_job_valid         (s_job_valid),
      .s_job_ready         (s_job_ready),
      .s_job_seq           (s_job_seq),
      .s_job_prn           (s_job_prn),
      .s_job_slot          (s_job_slot),
      .s_job_center        (s_job_center),
      .s_job_rows          (s_job_rows),
      .s_job_m             (s_job_m),
      .s_job_threshold     (s_job_threshold),
      .cfg_if_step         (cfg_if_step),
      .cfg_scale_code      (cfg_scale_code),
      .cfg_scale_signal    (cfg_scale_signal),
      .cfg_scale_inverse   (cfg_scale_inverse),
      .cfg_prod_shift      (cfg_prod_shift),
      .cfg_power_shift     (cfg_power_shift),
      .cfg_fine_threshold  (cfg_fine_threshold),
      .cap_filled          (cap_filled),
      .cap_running         (cap_running),
      .stop                (stop),
      .aborting            (aborting),
      .handoff_take        (handoff_take),
      .handoff_level       (handoff_level),
      .idle                (frame_idle),
      .alloc_valid         (alloc_valid),
      .alloc_entry         (alloc_entry),
      .alloc_capture_error (alloc_capture_error),
      .alloc_parity        (alloc_parity),
      .alloc_seq           (alloc_seq),
      .alloc_prn           (alloc_prn),
      .alloc_slot          (alloc_slot),
      .alloc_center        (alloc_center),
      .alloc_rows          (alloc_rows),
      .alloc_m             (alloc_m),
      .alloc_threshold     (alloc_threshold),
      .alloc_if_step       (alloc_if_step),
      .alloc_noise_exponent(alloc_noise_exponent),
      .alloc_fine_threshold(alloc_fine_threshold),
      .m_rs_cmd_valid      (m_rs_cmd_valid),
      .m_rs_cmd_ready      (m_rs_cmd_ready),
      .m_rs_cmd_code       (m_rs_cmd_code),
      .m_rs_cmd_slot       (m_rs_cmd_slot),
      .m_rs_cmd_block      (m_rs_cmd_block),
      .m_rs_cmd_step_a     (m_rs_cmd_step_a),
      .m_rs_cmd_step_b     (m_rs_cmd_step_b),
      .rs_frame_ready      (rs_frame_ready),
      .rs_frame_start      (rs_frame_start),
      .rs_frame_active_b   (rs_frame_active_b),
      .rs_frame_tag_a      (rs_frame_tag_a),
      .rs_frame_tag_b      (rs_frame_tag_b),
      .rs_frame_schedule   (rs_frame_schedule),
      .sp_clear_bank       (sp_clear_bank),
      .sp_clear_code       (sp_clear_code),
      .sp_frame_start      (sp_frame_start),
      .sp_frame_active     (sp_frame_active),
      .sp_frame_block      (sp_frame_block),
      .sp_frame_rotation   (sp_frame_rotation),
      .sp_frame_prod_shift (sp_frame_prod_shift),
      .sp_frame_tag        (sp_frame_tag),
      .sp_frame_schedule   (sp_frame_schedule),
      .sp_bank_written     (sp_bank_written),
      .sp_code_written     (sp_code_written)
  );

  sacq_row_collect #(
      .LANES(LANES)
  ) u_row_collect (
      .clk                (clk),
      .rst_n              (rst_n),
      .stop               (stop),
      .alloc_valid        (alloc_valid),
      .alloc_entry        (alloc_entry),
      .alloc_capture_error(alloc_capture_error),
      .alloc_parity       (alloc_parity),
      .alloc_center       (alloc_center),
      .alloc_rows         (alloc_rows),
      .alloc_threshold    (alloc_threshold),
      .det_row_valid      (det_row_valid),
      .det_row_index      (det_row_index),
      .det_row_job        (det_row_job),
      .det_row_peak       (det_row_peak),
      .det_row_lag        (det_row_lag),
      .det_row_second     (det_row_second),
      .det_row_second_lag (det_row_second_lag),
      .det_row_sum        (det_row_sum),
      .det_row_sat        (det_row_sat),
      .fft_out_last       (fft_out_last),
      .fft_out_sat        (fft_out_sat),
      .fft_out_tag        (fft_out_tag),
      .sp_out_last        (sp_out_last),
      .sp_out_sat         (sp_out_sat),
      .sp_out_tag         (sp_out_tag),
      .sat_event          (frame_sat_event),
      .coarse_done        (coarse_done),
      .coarse_entry       (coarse_entry),
      .result_passed      (result_passed),
      .result_listed      (result_listed),
      .result_start       (result_start),
      .result_doppler     (result_doppler),
      .result_peak        (result_peak),
      .result_sum         (result_sum),
      .result_second      (result_second),
      .result_second_lag  (result_second_lag),
      .result_sat         (result_sat)
  );

  sacq_retire u_retire (
      .clk                 (clk),
      .rst_n               (rst_n),
      .abort_req           (abort_req),
      .unit_busy           (unit_busy_reg),
      .frame_idle          (frame_idle),
      .s_job_valid         (s_job_valid),
      .stop                (stop),
      .aborting            (aborting),
      .flush               (flush),
      .abort_done          (abort_done),
      .busy                (retire_busy),
      .alloc_valid         (alloc_valid),
      .alloc_entry         (alloc_entry),
      .alloc_capture_error (alloc_capture_error),
      .alloc_seq           (alloc_seq),
      .alloc_prn           (alloc_prn),
      .alloc_slot          (alloc_slot),
      .alloc_m             (alloc_m),
      .alloc_if_step       (alloc_if_step),
      .alloc_noise_exponent(alloc_noise_exponent),
      .alloc_fine_threshold(alloc_fine_threshold),
      .alloc_candidates    (job_candidates_reg),
      .coarse_done         (coarse_done),
      .coarse_entry        (coarse_entry),
      .result_passed       (result_passed),
      .result_listed       (result_listed),
      .result_start        (result_start),
      .result_doppler      (result_doppler),
      .result_peak         (result_peak),
      .result_sum          (result_sum),
      .result_second       (result_second),
      .result_second_lag   (result_second_lag),
      .result_sat          (result_sat),
      .handoff_take        (handoff_take),
      .m_fine_valid        (m_fine_valid),
      .m_fine_ready        (m_fine_ready),
      .m_fine_slot         (m_fine_slot),
      .m_fine_m            (m_fine_m),
      .m_fine_start        (m_fine_start),
      .m_fine_doppler      (m_fine_doppler),
      .m_fine_if_step      (m_fine_if_step),
      .s_fine_valid        (s_fine_valid),
      .s_fine_ready        (s_fine_ready),
      .s_fine_peak         (s_fine_peak),
      .s_fine_tap          (s_fine_tap),
      .s_fine_row          (s_fine_row),
      .m_rec_valid         (m_rec_valid),
      .m_rec_ready         (m_rec_ready),
      .m_rec_word0         (m_rec_word0),
      .m_rec_word1         (m_rec_word1),
      .m_rec_word2         (m_rec_word2),
      .m_rec_word3         (m_rec_word3),
      .m_rec_word4         (m_rec_word4),
      .capture_error       (capture_error),
      .clip_event          (clip_event)
  );

  assign sat_event = {clip_event, frame_sat_event};
  assign busy = retire_busy || !frame_idle;

endmodule
