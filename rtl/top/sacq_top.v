module sacq_top #(
    parameter BANKS = 4,
    parameter LANES = 1,
    parameter CODE_SLOTS = 32,
    parameter JOB_DEPTH = 32,
    parameter RESULT_DEPTH = 32
) (
    input wire clk,
    input wire rst_n,
    input wire fe_clk,
    input wire fe_rst_n,
    input wire [1:0] fe_sample,
    input wire test_en,
    input wire abort,
    output wire irq,
    input wire s_apb_psel,
    input wire s_apb_penable,
    input wire s_apb_pwrite,
    input wire [13:0] s_apb_paddr,
    input wire [31:0] s_apb_pwdata,
    input wire [3:0] s_apb_pstrb,
    input wire [2:0] s_apb_pprot,
    output wire [31:0] s_apb_prdata,
    output wire s_apb_pready,
    output wire s_apb_pslverr,
    output wire m_res_valid,
    input wire m_res_ready,
    output wire [7:0] m_res_prn,
    output wire [7:0] m_res_seq,
    output wire [13:0] m_res_code_phase,
    output wire [15:0] m_res_doppler,
    output wire [31:0] m_res_peak,
    output wire [31:0] m_res_noise,
    output wire [63:0] m_res_start_count
);

  `include "sacq_defs.vh"

  // resets
  wire core_rst_n;
  wire fe_core_rst_n;

  sacq_reset_sync core_reset (
      .clk   (clk),
      .arst_n(rst_n),
      .rst_n (core_rst_n)
  );

  sacq_reset_sync fe_reset (
      .clk   (fe_clk),
      .arst_n(fe_rst_n),
      .rst_n (fe_core_rst_n)
  );

  // gated clocks and power controls
  wire resampler_clk;
  wire fine_clk;
  wire [6:0] power_force;

  // capture
  wire cap_start;
  wire [4:0] cap_len;
  wire cap_stop;
  wire cap_idle;
  wire cap_running;
  wire [BANKS-1:0] cap_filled;
  wire cap_done;
  wire cap_overflow;
  wire cap_fe_reset;
  wire [63:0] cap_start_count;
  wire cap_count_valid;
  wire cap_wr_valid;
  wire cap_wr_ready;
  wire [3:0] cap_wr_bank;
  wire [7:0] cap_wr_addr;
  wire [BANK_WORD_W-1:0] cap_wr_data;

  sacq_capture #(
      .BANKS(BANKS)
  ) capture (
      .clk            (clk),
      .rst_n          (core_rst_n),
      .arst_n         (rst_n),
      .fe_clk         (fe_clk),
      .fe_rst_n       (fe_core_rst_n),
      .fe_arst_n      (fe_rst_n),
      .fe_sample      (fe_sample),
      .test_en        (test_en),
      .force_core     (power_force[0]),
      .force_fe       (power_force[1]),
      .cap_start      (cap_start),
      .cap_len        (cap_len),
      .cap_stop       (cap_stop),
      .cap_idle       (cap_idle),
      .cap_running    (cap_running),
      .cap_filled     (cap_filled),
      .cap_done       (cap_done),
      .cap_overflow   (cap_overflow),
      .cap_fe_reset   (cap_fe_reset),
      .cap_start_count(cap_start_count),
      .cap_count_valid(cap_count_valid),
      .m_wr_valid     (cap_wr_valid),
      .m_wr_ready     (cap_wr_ready),
      .m_wr_bank      (cap_wr_bank),
      .m_wr_addr      (cap_wr_addr),
      .m_wr_data      (cap_wr_data)
  );

  // snapshot banks
  wire crs_valid;
  wire crs_ready;
  wire [3:0] crs_bank;
  wire [7:0] crs_addr;
  wire crs_rvalid;
  wire [BANK_WORD_W-1:0] crs_rdata;
  wire fin_snap_valid;
  wire fin_snap_ready;
  wire [3:0] fin_snap_bank;
  wire [7:0] fin_snap_addr;
  wire fin_snap_rvalid;
  wire [BANK_WORD_W-1:0] fin_snap_rdata;
  wire [BANKS-1:0] snapshot_sleep;

  sacq_arb #(
      .BANKS(BANKS)
  ) arb (
      .clk         (clk),
      .rst_n       (core_rst_n),
      .sleep       (snapshot_sleep),
      .s_wr_valid  (cap_wr_valid),
      .s_wr_ready  (cap_wr_ready),
      .s_wr_bank   (cap_wr_bank),
      .s_wr_addr   (cap_wr_addr),
      .s_wr_data   (cap_wr_data),
      .s_crs_valid (crs_valid),
      .s_crs_ready (crs_ready),
      .s_crs_bank  (crs_bank),
      .s_crs_addr  (crs_addr),
      .s_crs_rvalid(crs_rvalid),
      .s_crs_rdata (crs_rdata),
      .s_fin_valid (fin_snap_valid),
      .s_fin_ready (fin_snap_ready),
      .s_fin_bank  (fin_snap_bank),
      .s_fin_addr  (fin_snap_addr),
      .s_fin_rvalid(fin_snap_rvalid),
      .s_fin_rdata (fin_snap_rdata)
  );

  // registers
  wire job_valid;
  wire job_ready;
  wire [SEQ_W-1:0] job_seq;
  wire [PRN_W-1:0] job_prn;
  wire [5:0] job_slot;
  wire [CENTER_W-1:0] job_center;
  wire [ROW_INDEX_W-1:0] job_rows;
  wire [M_W-1:0] job_m;
  wire [THRESHOLD_W-1:0] job_threshold;
  wire [NCO_W-1:0] cfg_if_step;
  wire [SCHEDULE_W-1:0] cfg_scale_code;
  wire [SCHEDULE_W-1:0] cfg_scale_signal;
  wire [SCHEDULE_W-1:0] cfg_scale_inverse;
  wire [SHIFT_W-1:0] cfg_prod_shift;
  wire [SHIFT_W-1:0] cfg_power_shift;
  wire [THRESHOLD_W-1:0] cfg_fine_threshold;
  wire [CANDIDATE_W-1:0] cfg_candidates;
  wire abort_req;
  wire rec_valid;
  wire rec_ready;
  wire [FIGURE_W-1:0] rec_word0;
  wire [FIGURE_W-1:0] rec_word1;
  wire [FIGURE_W-1:0] rec_word2;
  wire [FIGURE_W-1:0] rec_word3;
  wire [FIGURE_W-1:0] rec_word4;
  wire seq_busy;
  wire seq_aborting;
  wire seq_abort_done;
  wire [5:0] sat_event;
  wire capture_error;
  wire apb_code_valid;
  wire apb_code_ready;
  wire apb_code_write;
  wire [5:0] apb_code_slot;
  wire [4:0] apb_code_word;
  wire [CODE_WORD_W-1:0] apb_code_wdata;
  wire apb_code_rvalid;
  wire [CODE_WORD_W-1:0] apb_code_rdata;
  wire [3:0] awake_force;
  wire apb_code_access;
  wire job_push;
  wire [M_W-1:0] job_push_m;

  sacq_regs #(
      .BANKS       (BANKS),
      .LANES       (LANES),
      .CODE_SLOTS  (CODE_SLOTS),
      .JOB_DEPTH   (JOB_DEPTH),
      .RESULT_DEPTH(RESULT_DEPTH)
  ) regs (
      .clk               (clk),
      .rst_n             (core_rst_n),
      .s_apb_psel        (s_apb_psel),
      .s_apb_penable     (s_apb_penable),
      .s_apb_pwrite      (s_apb_pwrite),
      .s_apb_paddr       (s_apb_paddr),
      .s_apb_pwdata      (s_apb_pwdata),
      .s_apb_pstrb       (s_apb_pstrb),
      .s_apb_prdata      (s_apb_prdata),
      .s_apb_pready      (s_apb_pready),
      .s_apb_pslverr     (s_apb_pslverr),
      .abort_pin         (abort),
      .irq               (irq),
      .cap_start         (cap_start),
      .cap_len           (cap_len),
      .cap_stop          (cap_stop),
      .cap_idle          (cap_idle),
      .cap_running       (cap_running),
      .cap_filled        (cap_filled),
      .cap_done          (cap_done),
      .cap_overflow      (cap_overflow),
      .cap_fe_reset      (cap_fe_reset),
      .cap_start_count   (cap_start_count),
      .cap_count_valid   (cap_count_valid),
      .m_job_valid       (job_valid),
      .m_job_ready       (job_ready),
      .m_job_seq         (job_seq),
      .m_job_prn         (job_prn),
      .m_job_slot        (job_slot),
      .m_job_center      (job_center),
      .m_job_rows        (job_rows),
      .m_job_m           (job_m),
      .m_job_threshold   (job_threshold),
      .cfg_if_step       (cfg_if_step),
      .cfg_scale_code    (cfg_scale_code),
      .cfg_scale_signal  (cfg_scale_signal),
      .cfg_scale_inverse (cfg_scale_inverse),
      .cfg_prod_shift    (cfg_prod_shift),
      .cfg_power_shift   (cfg_power_shift),
      .cfg_fine_threshold(cfg_fine_threshold),
      .cfg_candidates    (cfg_candidates),
      .abort_req         (abort_req),
      .s_rec_valid       (rec_valid),
      .s_rec_ready       (rec_ready),
      .s_rec_word0       (rec_word0),
      .s_rec_word1       (rec_word1),
      .s_rec_word2       (rec_word2),
      .s_rec_word3       (rec_word3),
      .s_rec_word4       (rec_word4),
      .seq_busy          (seq_busy),
      .seq_aborting      (seq_aborting),
      .seq_abort_done    (seq_abort_done),
      .sat_event         (sat_event),
      .capture_error     (capture_error),
      .m_code_valid      (apb_code_valid),
      .m_code_ready      (apb_code_ready),
      .m_code_write      (apb_code_write),
      .m_code_slot       (apb_code_slot),
      .m_code_word       (apb_code_word),
      .m_code_wdata      (apb_code_wdata),
      .s_code_rvalid     (apb_code_rvalid),
      .s_code_rdata      (apb_code_rdata),
      .m_res_valid       (m_res_valid),
      .m_res_ready       (m_res_ready),
      .m_res_prn         (m_res_prn),
      .m_res_seq         (m_res_seq),
      .m_res_code_phase  (m_res_code_phase),
      .m_res_doppler     (m_res_doppler),
      .m_res_peak        (m_res_peak),
      .m_res_noise       (m_res_noise),
      .m_res_start_count (m_res_start_count),
      .job_push          (job_push),
      .job_push_m        (job_push_m),
      .power_force       (power_force),
      .awake_force       (awake_force),
      .code_access       (apb_code_access)
  );

  // code RAM
  wire rs_code_valid;
  wire rs_code_ready;
  wire [5:0] rs_code_slot;
  wire [4:0] rs_code_word;
  wire rs_code_rvalid;
  wire [CODE_WORD_W-1:0] rs_code_rdata;
  wire fin_code_valid;
  wire fin_code_ready;
  wire [5:0] fin_code_slot;
  wire [4:0] fin_code_word;
  wire fin_code_rvalid;
  wire [CODE_WORD_W-1:0] fin_code_rdata;
  wire code_sleep;

  sacq_code_ram #(
      .CODE_SLOTS(CODE_SLOTS)
  ) code_ram (
      .clk         (clk),
      .rst_n       (core_rst_n),
      .sleep       (code_sleep),
      .s_rs_valid  (rs_code_valid),
      .s_rs_ready  (rs_code_ready),
      .s_rs_slot   (rs_code_slot),
      .s_rs_word   (rs_code_word),
      .s_rs_rvalid (rs_code_rvalid),
      .s_rs_rdata  (rs_code_rdata),
      .s_fin_valid (fin_code_valid),
      .s_fin_ready (fin_code_ready),
      .s_fin_slot  (fin_code_slot),
      .s_fin_word  (fin_code_word),
      .s_fin_rvalid(fin_code_rvalid),
      .s_fin_rdata (fin_code_rdata),
      .s_apb_valid (apb_code_valid),
      .s_apb_ready (apb_code_ready),
      .s_apb_write (apb_code_write),
      .s_apb_slot  (apb_code_slot),
      .s_apb_word  (apb_code_word),
      .s_apb_wdata (apb_code_wdata),
      .s_apb_rvalid(apb_code_rvalid),
      .s_apb_rdata (apb_code_rdata)
  );

  // power controls
  wire en_resampler;
  wire [LANES-1:0] en_transform;
  wire [LANES-1:0] en_spectrum;
  wire [LANES-1:0] en_detector;
  wire en_fine;
  wire [LANES-1:0] spectrum_sleep;
  wire [BANKS-1:0] spectrum_bank_enable;
  wire [LANES-1:0] transform_sleep;
  wire [LANES-1:0] fft_incoming;
  wire [LANES-1:0] sp_incoming;
  wire [LANES-1:0] det_incoming;

  // A job starts only once the lane RAMs are awake, because the transform
  // takes its first frame without back-pressure.
  wire [LANES-1:0] lane_awake;
  wire lanes_awake = &lane_awake;

  // sequencer
  wire seq_flush;
  wire rs_cmd_valid;
  wire rs_cmd_ready;
  wire rs_cmd_code;
  wire [5:0] rs_cmd_slot;
  wire [3:0] rs_cmd_block;
  wire [NCO_W-1:0] rs_cmd_step_a;
  wire [NCO_W-1:0] rs_cmd_step_b;
  wire rs_frame_ready;
  wire rs_frame_start;
  wire rs_frame_active_b;
  wire [TAG_W-1:0] rs_frame_tag_a;
  wire [TAG_W-1:0] rs_frame_tag_b;
  wire [SCHEDULE_W-1:0] rs_frame_schedule;
  wire [LANES*BANKS-1:0] sp_clear_bank;
  wire sp_clear_code;
  wire sp_frame_start;
  wire [LANES-1:0] sp_frame_active;
  wire [3:0] sp_frame_block;
  wire [LANES*4-1:0] sp_frame_rotation;
  wire [SHIFT_W-1:0] sp_frame_prod_shift;
  wire [LANES*TAG_W-1:0] sp_frame_tag;
  wire [SCHEDULE_W-1:0] sp_frame_schedule;
  wire [LANES*BANKS-1:0] sp_bank_written;
  wire sp_code_written;
  wire [LANES-1:0] sp_out_last;
  wire [LANES-1:0] sp_out_sat;
  wire [LANES*TAG_W-1:0] sp_out_tag;
  wire [LANES-1:0] fft_out_last;
  wire [LANES-1:0] fft_out_sat;
  wire [LANES*TAG_W-1:0] fft_out_tag;
  wire [LANES-1:0] det_row_valid;
  wire [LANES*ROW_INDEX_W-1:0] det_row_index;
  wire [LANES-1:0] det_row_job;
  wire [LANES*ROW_W-1:0] det_row_peak;
  wire [LANES*FFT_LOG2-1:0] det_row_lag;
  wire [LANES*ROW_W-1:0] det_row_second;
  wire [LANES*FFT_LOG2-1:0] det_row_second_lag;
  wire [LANES*ROW_SUM_W-1:0] det_row_sum;
  wire [LANES-1:0] det_row_sat;
  wire fine_cmd_valid;
  wire fine_cmd_ready;
  wire [5:0] fine_cmd_slot;
  wire [M_W-1:0] fine_cmd_m;
  wire [CODE_PHASE_SAMPLE_W-1:0] fine_cmd_start;
  wire [DOPPLER_W-1:0] fine_cmd_doppler;
  wire [NCO_W-1:0] fine_cmd_if_step;
  wire fine_res_valid;
  wire fine_res_ready;
  wire [FINE_SUM_W-1:0] fine_res_peak;
  wire [FINE_TAP_W-1:0] fine_res_tap;
  wire [1:0] fine_res_row;
  wire rs_busy;
  wire rs_active;
  wire [LANES-1:0] fft_busy;
  wire [LANES-1:0] sp_busy;
  wire [LANES-1:0] det_busy;
  wire fine_busy;

  sacq_seq #(
      .BANKS(BANKS),
      .LANES(LANES)
  ) seq (
      .clk                (clk),
      .rst_n              (core_rst_n),
      .s_job_valid        (job_valid && lanes_awake),
      .s_job_ready        (job_ready),
      .s_job_seq          (job_seq),
      .s_job_prn          (job_prn),
      .s_job_slot         (job_slot),
      .s_job_center       (job_center),
      .s_job_rows         (job_rows),
      .s_job_m            (job_m),
      .s_job_threshold    (job_threshold),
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
      .m_rec_valid        (rec_valid),
      .m_rec_ready        (rec_ready),
      .m_rec_word0        (rec_word0),
      .m_rec_word1        (rec_word1),
      .m_rec_word2        (rec_word2),
      .m_rec_word3        (rec_word3),
      .m_rec_word4        (rec_word4),
      .busy               (seq_busy),
      .aborting           (seq_aborting),
      .abort_done         (seq_abort_done),
      .sat_event          (sat_event),
      .capture_error      (capture_error),
      .m_rs_cmd_valid     (rs_cmd_valid),
      .m_rs_cmd_ready     (rs_cmd_ready),
      .m_rs_cmd_code      (rs_cmd_code),
      .m_rs_cmd_slot      (rs_cmd_slot),
      .m_rs_cmd_block     (rs_cmd_block),
      .m_rs_cmd_step_a    (rs_cmd_step_a),
      .m_rs_cmd_step_b    (rs_cmd_step_b),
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
      .m_fine_valid       (fine_cmd_valid),
      .m_fine_ready       (fine_cmd_ready),
      .m_fine_slot        (fine_cmd_slot),
      .m_fine_m           (fine_cmd_m),
      .m_fine_start       (fine_cmd_start),
      .m_fine_doppler     (fine_cmd_doppler),
      .m_fine_if_step     (fine_cmd_if_step),
      .s_fine_valid       (fine_res_valid),
      .s_fine_ready       (fine_res_ready),
      .s_fine_peak        (fine_res_peak),
      .s_fine_tap         (fine_res_tap),
      .s_fine_row         (fine_res_row),
      .flush              (seq_flush),
      .rs_busy            (rs_busy),
      .fft_busy           (fft_busy),
      .sp_busy            (sp_busy),
      .det_busy           (det_busy),
      .fine_busy          (fine_busy)
  );

  // resampler
  wire rs_valid;
  wire rs_first;
  wire rs_last;
  wire [DATA_W-1:0] rs_re_a;
  wire [DATA_W-1:0] rs_im_a;
  wire [DATA_W-1:0] rs_re_b;
  wire [DATA_W-1:0] rs_im_b;
  wire [TAG_W-1:0] rs_tag_a;
  wire [TAG_W-1:0] rs_tag_b;
  wire [SCHEDULE_W-1:0] rs_schedule;

  sacq_resampler #(
      .LANES(LANES)
  ) resampler (
      .clk           (resampler_clk),
      .rst_n         (core_rst_n),
      .flush         (seq_flush),
      .busy          (rs_busy),
      .active        (rs_active),
      .s_cmd_valid   (rs_cmd_valid),
      .s_cmd_ready   (rs_cmd_ready),
      .s_cmd_code    (rs_cmd_code),
      .s_cmd_slot    (rs_cmd_slot),
      .s_cmd_block   (rs_cmd_block),
      .s_cmd_step_a  (rs_cmd_step_a),
      .s_cmd_step_b  (rs_cmd_step_b),
      .frame_ready   (rs_frame_ready),
      .frame_start   (rs_frame_start),
      .frame_tag_a   (rs_frame_tag_a),
      .frame_tag_b   (rs_frame_tag_b),
      .frame_schedule(rs_frame_schedule),
      .m_valid       (rs_valid),
      .m_first       (rs_first),
      .m_last        (rs_last),
      .m_re_a        (rs_re_a),
      .m_im_a        (rs_im_a),
      .m_re_b        (rs_re_b),
      .m_im_b        (rs_im_b),
      .m_tag_a       (rs_tag_a),
      .m_tag_b       (rs_tag_b),
      .m_schedule    (rs_schedule),
      .m_snap_valid  (crs_valid),
      .m_snap_ready  (crs_ready),
      .m_snap_bank   (crs_bank),
      .m_snap_addr   (crs_addr),
      .s_snap_rvalid (crs_rvalid),
      .s_snap_rdata  (crs_rdata),
      .m_code_valid  (rs_code_valid),
      .m_code_ready  (rs_code_ready),
      .m_code_slot   (rs_code_slot),
      .m_code_word   (rs_code_word),
      .s_code_rvalid (rs_code_rvalid),
      .s_code_rdata  (rs_code_rdata)
  );

  // Lane 1 takes a resampler frame only when the sequencer started it for
  // both lanes. The flag is delayed to the frame's first output sample,
  // because the next start can come before the current frame has left.
  reg [RESAMPLER_LATENCY-1:0] lane_b_start_reg;
  reg lane_b_frame_reg;

  always @(posedge clk) begin
    if (!core_rst_n || seq_flush) begin
      lane_b_start_reg <= {RESAMPLER_LATENCY{1'b0}};
      lane_b_frame_reg <= 1'b0;
    end else begin
      lane_b_start_reg <= {lane_b_start_reg[RESAMPLER_LATENCY-2:0], rs_frame_start && rs_frame_active_b};
      if (rs_valid && rs_first) begin
        lane_b_frame_reg <= lane_b_start_reg[RESAMPLER_LATENCY-1];
      end
    end
  end

  wire rs_valid_b = rs_valid && (rs_first ? lane_b_start_reg[RESAMPLER_LATENCY-1] : lane_b_frame_reg);

  // lanes
  wire [DATA_W-1:0] code_spectrum_re;
  wire [DATA_W-1:0] code_spectrum_im;

  genvar lane;
  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_lane
      wire forward_valid = (lane == 0) ? rs_valid : rs_valid_b;
      wire [DATA_W-1:0] forward_re = (lane == 0) ? rs_re_a : rs_re_b;
      wire [DATA_W-1:0] forward_im = (lane == 0) ? rs_im_a : rs_im_b;
      wire [TAG_W-1:0] forward_tag = (lane == 0) ? rs_tag_a : rs_tag_b;

      wire sp_valid;
      wire sp_first;
      wire sp_last;
      wire [DATA_W-1:0] sp_re;
      wire [DATA_W-1:0] sp_im;
      wire [TAG_W-1:0] sp_tag;
      wire sp_inverse;
      wire [SCHEDULE_W-1:0] sp_schedule;
      wire sp_sat;
      wire [DATA_W-1:0] sp_code_re;
      wire [DATA_W-1:0] sp_code_im;
      wire lane_code_written;

      // Transform input, one producer at a time. Between samples the
      // transform is given its last sample again from a copy, because a
      // producer's outputs can move while it has nothing for this lane.
      localparam integer FFT_IN_W = 2 + 2 * DATA_W + TAG_W + SCHEDULE_W;

      wire fft_in_valid = forward_valid || sp_valid;
      wire [FFT_IN_W-1:0] fft_in_offered = sp_valid ?
          {sp_first, sp_re, sp_im, sp_tag, sp_inverse, sp_schedule} :
          {rs_first, forward_re, forward_im, forward_tag, 1'b0, rs_schedule};
      reg [FFT_IN_W-1:0] fft_in_held_reg;
      wire fft_in_first;
      wire [DATA_W-1:0] fft_in_re;
      wire [DATA_W-1:0] fft_in_im;
      wire [TAG_W-1:0] fft_in_tag;
      wire fft_in_inverse;
      wire [SCHEDULE_W-1:0] fft_in_schedule;

      assign {fft_in_first, fft_in_re, fft_in_im, fft_in_tag, fft_in_inverse, fft_in_schedule} =
          fft_in_valid ? fft_in_offered : fft_in_held_reg;

      // forward frames go to the spectrum unit and inverse frames to the
      // detector, each from its own output registers
      wire fft_forward_valid;
      wire fft_forward_first;
      wire fft_forward_last;
      wire [FFT_LOG2-1:0] fft_forward_index;
      wire [DATA_W-1:0] fft_forward_re;
      wire [DATA_W-1:0] fft_forward_im;
      wire [TAG_W-1:0] fft_forward_tag;
      wire fft_forward_sat;
      wire fft_inverse_valid;
      wire fft_inverse_first;
      wire fft_inverse_last;
      wire [FFT_LOG2-1:0] fft_inverse_index;
      wire [DATA_W-1:0] fft_inverse_re;
      wire [DATA_W-1:0] fft_inverse_im;
      wire [TAG_W-1:0] fft_inverse_tag;
      wire fft_inverse_sat;
      wire fft_awake;
      wire sp_awake;
      wire det_awake;

      // lane clocks
      wire transform_clk;
      wire spectrum_clk;
      wire detector_clk;

      sacq_clock_gate transform_gate (
          .CK (clk),
          .E  (en_transform[lane]),
          .SE (test_en),
          .GCK(transform_clk)
      );

      sacq_clock_gate spectrum_gate (
          .CK (clk),
          .E  (en_spectrum[lane]),
          .SE (test_en),
          .GCK(spectrum_clk)
      );

      sacq_clock_gate detector_gate (
          .CK (clk),
          .E  (en_detector[lane]),
          .SE (test_en),
          .GCK(detector_clk)
      );

      always @(posedge transform_clk) begin
        if (fft_in_valid) begin
          fft_in_held_reg <= fft_in_offered;
        end
      end

      assign lane_awake[lane] = fft_awake && sp_awake && det_awake;
      assign fft_incoming[lane] = fft_in_valid;
      assign sp_incoming[lane] = fft_forward_valid || sp_frame_start
          || (|sp_clear_bank[lane*BANKS+:BANKS]) || sp_clear_code;
      assign det_incoming[lane] = fft_inverse_valid;

      sacq_fft fft (
          .clk            (transform_clk),
          .rst_n          (core_rst_n),
          .flush          (seq_flush),
          .sleep          (transform_sleep[lane]),
          .awake          (fft_awake),
          .busy           (fft_busy[lane]),
          .s_valid        (fft_in_valid),
          .s_first        (fft_in_first),
          .s_re           (fft_in_re),
          .s_im           (fft_in_im),
          .s_tag          (fft_in_tag),
          .s_inverse      (fft_in_inverse),
          .s_schedule     (fft_in_schedule),
          .m_forward_valid(fft_forward_valid),
          .m_forward_first(fft_forward_first),
          .m_forward_last (fft_forward_last),
          .m_forward_index(fft_forward_index),
          .m_forward_re   (fft_forward_re),
          .m_forward_im   (fft_forward_im),
          .m_forward_tag  (fft_forward_tag),
          .m_forward_sat  (fft_forward_sat),
          .m_inverse_valid(fft_inverse_valid),
          .m_inverse_first(fft_inverse_first),
          .m_inverse_last (fft_inverse_last),
          .m_inverse_index(fft_inverse_index),
          .m_inverse_re   (fft_inverse_re),
          .m_inverse_im   (fft_inverse_im),
          .m_inverse_tag  (fft_inverse_tag),
          .m_inverse_sat  (fft_inverse_sat)
      );

      assign fft_out_last[lane] = (fft_forward_valid && fft_forward_last) ||
          (fft_inverse_valid && fft_inverse_last);
      assign fft_out_sat[lane] = fft_inverse_valid ? fft_inverse_sat : fft_forward_sat;
      assign fft_out_tag[lane*TAG_W+:TAG_W] = fft_inverse_valid ? fft_inverse_tag : fft_forward_tag;

      sacq_spectrum #(
          .BANKS   (BANKS),
          .HAS_CODE((lane == 0) ? 1 : 0)
      ) spectrum (
          .clk             (spectrum_clk),
          .rst_n           (core_rst_n),
          .flush           (seq_flush),
          .busy            (sp_busy[lane]),
          .s_valid         (fft_forward_valid),
          .s_first         (fft_forward_first),
          .s_last          (fft_forward_last),
          .s_index         (fft_forward_index),
          .s_re            (fft_forward_re),
          .s_im            (fft_forward_im),
          .s_tag           (fft_forward_tag),
          .clear_bank      (sp_clear_bank[lane*BANKS+:BANKS]),
          .clear_code      (sp_clear_code),
          .bank_written    (sp_bank_written[lane*BANKS+:BANKS]),
          .code_written    (lane_code_written),
          .frame_start     (sp_frame_start),
          .frame_active    (sp_frame_active[lane]),
          .frame_block     (sp_frame_block),
          .frame_rotation  (sp_frame_rotation[lane*4+:4]),
          .frame_prod_shift(sp_frame_prod_shift),
          .frame_tag       (sp_frame_tag[lane*TAG_W+:TAG_W]),
          .frame_schedule  (sp_frame_schedule),
          .export_code     ((LANES > 1) && (lane == 0) && sp_frame_active[LANES-1]),
          .m_valid         (sp_valid),
          .m_first         (sp_first),
          .m_last          (sp_last),
          .m_re            (sp_re),
          .m_im            (sp_im),
          .m_tag           (sp_tag),
          .m_inverse       (sp_inverse),
          .m_schedule      (sp_schedule),
          .m_sat           (sp_sat),
          .m_code_re       (sp_code_re),
          .m_code_im       (sp_code_im),
          .s_code_re       (code_spectrum_re),
          .s_code_im       (code_spectrum_im),
          .sleep           (spectrum_sleep[lane]),
          .bank_enable     (spectrum_bank_enable),
          .awake           (sp_awake)
      );

      if (lane == 0) begin : g_code_source
        assign code_spectrum_re = sp_code_re;
        assign code_spectrum_im = sp_code_im;
        assign sp_code_written  = lane_code_written;
      end else begin : g_code_user
        // only lane 0 holds a code spectrum
        /* verilator lint_off UNUSEDSIGNAL */
        wire unused_code = &{1'b0, sp_code_re, sp_code_im, lane_code_written};
        /* verilator lint_on UNUSEDSIGNAL */
      end

      assign sp_out_last[lane] = sp_valid && sp_last;
      assign sp_out_sat[lane] = sp_sat;
      assign sp_out_tag[lane*TAG_W+:TAG_W] = sp_tag;

      sacq_detector detector (
          .clk             (detector_clk),
          .rst_n           (core_rst_n),
          .flush           (seq_flush),
          .sleep           (transform_sleep[lane]),
          .awake           (det_awake),
          .busy            (det_busy[lane]),
          .s_valid         (fft_inverse_valid),
          .s_first         (fft_inverse_first),
          .s_last          (fft_inverse_last),
          .s_index         (fft_inverse_index),
          .s_re            (fft_inverse_re),
          .s_im            (fft_inverse_im),
          .s_tag           (fft_inverse_tag),
          .m_row_valid     (det_row_valid[lane]),
          .m_row_index     (det_row_index[lane*ROW_INDEX_W+:ROW_INDEX_W]),
          .m_row_job       (det_row_job[lane]),
          .m_row_peak      (det_row_peak[lane*ROW_W+:ROW_W]),
          .m_row_lag       (det_row_lag[lane*FFT_LOG2+:FFT_LOG2]),
          .m_row_second    (det_row_second[lane*ROW_W+:ROW_W]),
          .m_row_second_lag(det_row_second_lag[lane*FFT_LOG2+:FFT_LOG2]),
          .m_row_sum       (det_row_sum[lane*ROW_SUM_W+:ROW_SUM_W]),
          .m_row_sat       (det_row_sat[lane])
      );
    end
  endgenerate

  // fine bank
  sacq_fine fine (
      .clk          (fine_clk),
      .rst_n        (core_rst_n),
      .flush        (seq_flush),
      .busy         (fine_busy),
      .s_cmd_valid  (fine_cmd_valid),
      .s_cmd_ready  (fine_cmd_ready),
      .s_cmd_slot   (fine_cmd_slot),
      .s_cmd_m      (fine_cmd_m),
      .s_cmd_start  (fine_cmd_start),
      .s_cmd_doppler(fine_cmd_doppler),
      .s_cmd_if_step(fine_cmd_if_step),
      .m_res_valid  (fine_res_valid),
      .m_res_ready  (fine_res_ready),
      .m_res_peak   (fine_res_peak),
      .m_res_tap    (fine_res_tap),
      .m_res_row    (fine_res_row),
      .m_snap_valid (fin_snap_valid),
      .m_snap_ready (fin_snap_ready),
      .m_snap_bank  (fin_snap_bank),
      .m_snap_addr  (fin_snap_addr),
      .s_snap_rvalid(fin_snap_rvalid),
      .s_snap_rdata (fin_snap_rdata),
      .m_code_valid (fin_code_valid),
      .m_code_ready (fin_code_ready),
      .m_code_slot  (fin_code_slot),
      .m_code_word  (fin_code_word),
      .s_code_rvalid(fin_code_rvalid),
      .s_code_rdata (fin_code_rdata)
  );

  // power
  // The resampler is clocked for what it takes in, so it sleeps while it
  // holds a command or a read request and waits for a start or a grant.
  wire rs_incoming = (rs_cmd_valid && rs_cmd_ready) || rs_frame_start || (crs_valid && crs_ready) ||
      (rs_code_valid && rs_code_ready) || crs_rvalid || rs_code_rvalid;

  sacq_power #(
      .BANKS    (BANKS),
      .LANES    (LANES),
      .JOB_DEPTH(JOB_DEPTH)
  ) power (
      .clk                 (clk),
      .rst_n               (core_rst_n),
      .power_force         (power_force),
      .awake_force         (awake_force),
      .flush               (seq_flush),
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
      .fine_incoming       (fine_cmd_valid),
      .job_push            (job_push),
      .job_push_m          (job_push_m),
      .job_retire          (rec_valid && rec_ready),
      .job_queued          (job_valid),
      .seq_busy            (seq_busy),
      .cap_running         (cap_running),
      .cap_len             (cap_len),
      .code_access         (apb_code_access),
      .code_rs_valid       (rs_code_valid),
      .code_fin_valid      (fin_code_valid),
      .snap_wr_valid       (cap_wr_valid),
      .snap_wr_bank        (cap_wr_bank),
      .snap_crs_valid      (crs_valid),
      .snap_crs_bank       (crs_bank),
      .snap_fin_valid      (fin_snap_valid),
      .snap_fin_bank       (fin_snap_bank),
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

  sacq_clock_gate resampler_gate (
      .CK (clk),
      .E  (en_resampler),
      .SE (test_en),
      .GCK(resampler_clk)
  );

  sacq_clock_gate fine_gate (
      .CK (clk),
      .E  (en_fine),
      .SE (test_en),
      .GCK(fine_clk)
  );

  // protection attributes are ignored, and the transform counts its own frame length
  /* verilator lint_off UNUSEDSIGNAL */
  wire unused_inputs = &{1'b0, s_apb_pprot, rs_last};
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
