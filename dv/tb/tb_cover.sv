module tb_cover #(
    parameter int LANES = 1,
    parameter int RESULT_DEPTH = 32
) (
    input logic        clk,
    input logic        rst_n,
    input logic        rec_valid,
    input logic        rec_ready,
    input logic [31:0] rec_word0,
    input logic        sp_frame_start,
    input logic [LANES-1:0] sp_frame_active,
    input logic [LANES*4-1:0] sp_frame_rotation,
    input logic [LANES-1:0] det_row_valid,
    input logic [10:0] det_row_lag_0,
    input logic        fine_cmd_valid,
    input logic        fine_cmd_ready,
    input logic [13:0] fine_cmd_start,
    input logic        m_res_valid,
    input logic        m_res_ready,
    input logic        abort_req,
    input logic        fft_busy_0,
    input logic        cap_running,
    input logic [5:0]  sat_event,
    input logic        cap_fe_reset,
    input logic        job_valid,
    input logic        job_ready,
    input logic [4:0]  job_m,
    input logic [4:0]  job_rows,
    input logic [5:0]  result_level
);

  wire record = rec_valid && rec_ready;
  wire [1:0] kind = rec_word0[15:14];
  wire coarse = rec_word0[17];
  wire job_start = job_valid && job_ready;
  wire [3:0] rotation_0 = sp_frame_rotation[3:0];

  // one record of every kind
  c_record_hit :
  cover property (@(posedge clk) disable iff (!rst_n) record && kind == 2'd0);
  c_record_fine_miss :
  cover property (@(posedge clk) disable iff (!rst_n) record && kind == 2'd1 && !coarse);
  c_record_coarse_miss :
  cover property (@(posedge clk) disable iff (!rst_n) record && kind == 2'd1 && coarse);
  c_record_aborted :
  cover property (@(posedge clk) disable iff (!rst_n) record && kind == 2'd2);
  c_record_capture_error :
  cover property (@(posedge clk) disable iff (!rst_n) record && kind == 2'd3);

  // edge rows, where the bin rotation wraps
  c_rotation_top :
  cover property (@(posedge clk) disable iff (!rst_n)
      sp_frame_start && sp_frame_active[0] && rotation_0 == 4'd5);
  c_rotation_bottom :
  cover property (@(posedge clk) disable iff (!rst_n)
      sp_frame_start && sp_frame_active[0] && rotation_0 == 4'hb);

  // code-period wrap in both steps
  c_peak_at_wrap :
  cover property (@(posedge clk) disable iff (!rst_n)
      det_row_valid[0] && (det_row_lag_0 <= 11'd1 || det_row_lag_0 >= 11'd2046));
  c_fine_window_wrap :
  cover property (@(posedge clk) disable iff (!rst_n)
      fine_cmd_valid && fine_cmd_ready && fine_cmd_start > 14'd16333);

  // back-pressure
  c_result_fifo_full :
  cover property (@(posedge clk) disable iff (!rst_n) result_level == 6'(RESULT_DEPTH));
  c_retire_held :
  cover property (@(posedge clk) disable iff (!rst_n) rec_valid && !rec_ready);
  c_port_stalled :
  cover property (@(posedge clk) disable iff (!rst_n) m_res_valid && !m_res_ready);

  // aborts and errors
  c_abort_transform_busy :
  cover property (@(posedge clk) disable iff (!rst_n) abort_req && fft_busy_0);
  c_abort_during_capture :
  cover property (@(posedge clk) disable iff (!rst_n) abort_req && cap_running);
  c_saturation :
  cover property (@(posedge clk) disable iff (!rst_n) sat_event != 6'd0);
  c_front_end_reset_capture :
  cover property (@(posedge clk) disable iff (!rst_n) cap_fe_reset);

  // job shapes
  c_job_one_row :
  cover property (@(posedge clk) disable iff (!rst_n) job_start && job_rows == 5'd1);
  c_job_all_rows :
  cover property (@(posedge clk) disable iff (!rst_n) job_start && job_rows == 5'd21);

  generate
    if (LANES > 1) begin : g_two_lanes
      c_lane_rows_together :
      cover property (@(posedge clk) disable iff (!rst_n) det_row_valid == 2'b11);
      c_lane_1_alone :
      cover property (@(posedge clk) disable iff (!rst_n)
          sp_frame_start && sp_frame_active == 2'b10);
      c_job_m16 :
      cover property (@(posedge clk) disable iff (!rst_n) job_start && job_m == 5'd16);
      c_job_19_rows :
      cover property (@(posedge clk) disable iff (!rst_n) job_start && job_rows == 5'd19);
    end
  endgenerate

endmodule

bind sacq_top tb_cover #(
    .LANES       (LANES),
    .RESULT_DEPTH(RESULT_DEPTH)
) u_tb_cover (
    .clk              (clk),
    .rst_n            (core_rst_n),
    .rec_valid        (rec_valid),
    .rec_ready        (rec_ready),
    .rec_word0        (rec_word0),
    .sp_frame_start   (sp_frame_start),
    .sp_frame_active  (sp_frame_active),
    .sp_frame_rotation(sp_frame_rotation),
    .det_row_valid    (det_row_valid),
    .det_row_lag_0    (det_row_lag[10:0]),
    .fine_cmd_valid   (fine_cmd_valid),
    .fine_cmd_ready   (fine_cmd_ready),
    .fine_cmd_start   (fine_cmd_start),
    .m_res_valid      (m_res_valid),
    .m_res_ready      (m_res_ready),
    .abort_req        (abort_req),
    .fft_busy_0       (fft_busy[0]),
    .cap_running      (cap_running),
    .sat_event        (sat_event),
    .cap_fe_reset     (cap_fe_reset),
    .job_valid        (job_valid),
    .job_ready        (job_ready),
    .job_m            (job_m),
    .job_rows         (job_rows),
    .result_level     (regs.result_level)
);
