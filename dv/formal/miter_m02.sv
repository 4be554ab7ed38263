module miter_m02 (
    clk,
    rst_n,
    flush,
    s_cmd_valid,
    s_cmd_slot,
    s_cmd_m,
    s_cmd_start,
    s_cmd_doppler,
    s_cmd_if_step,
    m_res_ready,
    m_snap_ready,
    s_snap_rvalid,
    s_snap_rdata,
    m_code_ready,
    s_code_rvalid,
    s_code_rdata
);

  `include "sacq_defs.vh"

  localparam integer SLOT_W = 6;
  localparam integer BANK_W = 4;
  localparam integer WORD_INDEX_W = 5;
  localparam integer PEAK_LSB = 5;
  localparam integer TAP_LSB = PEAK_LSB + FINE_SUM_W;
  localparam integer ROW_LSB = TAP_LSB + FINE_TAP_W;
  localparam integer BANK_LSB = ROW_LSB + FINE_ROW_W;
  localparam integer ADDR_LSB = BANK_LSB + BANK_W;
  localparam integer SLOT_LSB = ADDR_LSB + BANK_ADDR_W;
  localparam integer WORD_LSB = SLOT_LSB + SLOT_W;
  localparam integer OUTPUT_W = WORD_LSB + WORD_INDEX_W;
  localparam integer WORD_FIFO_DEPTH = 2;

  input wire clk;
  input wire rst_n;
  input wire flush;
  input wire s_cmd_valid;
  input wire [SLOT_W-1:0] s_cmd_slot;
  input wire [M_W-1:0] s_cmd_m;
  input wire [CODE_PHASE_SAMPLE_W-1:0] s_cmd_start;
  input wire [DOPPLER_W-1:0] s_cmd_doppler;
  input wire [NCO_W-1:0] s_cmd_if_step;
  input wire m_res_ready;
  input wire m_snap_ready;
  input wire s_snap_rvalid;
  input wire [BANK_WORD_W-1:0] s_snap_rdata;
  input wire m_code_ready;
  input wire s_code_rvalid;
  input wire [CODE_WORD_W-1:0] s_code_rdata;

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

  // original and mutant on the same inputs
  wire [OUTPUT_W-1:0] gold_out;
  wire [OUTPUT_W-1:0] gate_out;

  sacq_fine_gold gold (
      .clk          (clk),
      .rst_n        (rst_n),
      .flush        (flush),
      .busy         (gold_out[0]),
      .s_cmd_valid  (s_cmd_valid),
      .s_cmd_ready  (gold_out[1]),
      .s_cmd_slot   (s_cmd_slot),
      .s_cmd_m      (s_cmd_m),
      .s_cmd_start  (s_cmd_start),
      .s_cmd_doppler(s_cmd_doppler),
      .s_cmd_if_step(s_cmd_if_step),
      .m_res_valid  (gold_out[2]),
      .m_res_ready  (m_res_ready),
      .m_res_peak   (gold_out[PEAK_LSB+:FINE_SUM_W]),
      .m_res_tap    (gold_out[TAP_LSB+:FINE_TAP_W]),
      .m_res_row    (gold_out[ROW_LSB+:FINE_ROW_W]),
      .m_snap_valid (gold_out[3]),
      .m_snap_ready (m_snap_ready),
      .m_snap_bank  (gold_out[BANK_LSB+:BANK_W]),
      .m_snap_addr  (gold_out[ADDR_LSB+:BANK_ADDR_W]),
      .s_snap_rvalid(s_snap_rvalid),
      .s_snap_rdata (s_snap_rdata),
      .m_code_valid (gold_out[4]),
      .m_code_ready (m_code_ready),
      .m_code_slot  (gold_out[SLOT_LSB+:SLOT_W]),
      .m_code_word  (gold_out[WORD_LSB+:WORD_INDEX_W]),
      .s_code_rvalid(s_code_rvalid),
      .s_code_rdata (s_code_rdata)
  );

  sacq_fine_gate gate (
      .clk          (clk),
      .rst_n        (rst_n),
      .flush        (flush),
      .busy         (gate_out[0]),
      .s_cmd_valid  (s_cmd_valid),
      .s_cmd_ready  (gate_out[1]),
      .s_cmd_slot   (s_cmd_slot),
      .s_cmd_m      (s_cmd_m),
      .s_cmd_start  (s_cmd_start),
      .s_cmd_doppler(s_cmd_doppler),
      .s_cmd_if_step(s_cmd_if_step),
      .m_res_valid  (gate_out[2]),
      .m_res_ready  (m_res_ready),
      .m_res_peak   (gate_out[PEAK_LSB+:FINE_SUM_W]),
      .m_res_tap    (gate_out[TAP_LSB+:FINE_TAP_W]),
      .m_res_row    (gate_out[ROW_LSB+:FINE_ROW_W]),
      .m_snap_valid (gate_out[3]),
      .m_snap_ready (m_snap_ready),
      .m_snap_bank  (gate_out[BANK_LSB+:BANK_W]),
      .m_snap_addr  (gate_out[ADDR_LSB+:BANK_ADDR_W]),
      .s_snap_rvalid(s_snap_rvalid),
      .s_snap_rdata (s_snap_rdata),
      .m_code_valid (gate_out[4]),
      .m_code_ready (m_code_ready),
      .m_code_slot  (gate_out[SLOT_LSB+:SLOT_W]),
      .m_code_word  (gate_out[WORD_LSB+:WORD_INDEX_W]),
      .s_code_rvalid(s_code_rvalid),
      .s_code_rdata (s_code_rdata)
  );

  // Every register of both copies is equal, the pre-roll count included,
  // because the mutated load value is the same constant. These lemmas make
  // the equal outputs provable by induction.
  always @(*) begin
    assert (gold_out == gate_out);

    // steps and control
    assert (gold.state_reg == gate.state_reg);
    assert (gold.slot_reg == gate.slot_reg);
    assert (gold.banks_reg == gate.banks_reg);
    assert (gold.start_reg == gate.start_reg);
    assert (gold.doppler_reg == gate.doppler_reg);
    assert (gold.if_step_reg == gate.if_step_reg);
    assert (gold.load_reg == gate.load_reg);
    assert (gold.preroll_count_reg == gate.preroll_count_reg);
    assert (gold.group_index_reg == gate.group_index_reg);
    assert (gold.ms_index_reg == gate.ms_index_reg);
    assert (gold.preroll_reg == gate.preroll_reg);

    // pipeline
    assert (gold.mix_valid_reg == gate.mix_valid_reg);
    assert (gold.mix_group_first_reg == gate.mix_group_first_reg);
    assert (gold.mix_ms_last_reg == gate.mix_ms_last_reg);
    assert (gold.mix_ms_first_reg == gate.mix_ms_first_reg);
    assert (gold.mix_ms_final_reg == gate.mix_ms_final_reg);
    assert (gold.mix_group_reg == gate.mix_group_reg);
    assert (gold.correlate_valid_reg == gate.correlate_valid_reg);
    assert (gold.correlate_group_first_reg == gate.correlate_group_first_reg);
    assert (gold.correlate_ms_last_reg == gate.correlate_ms_last_reg);
    assert (gold.correlate_ms_first_reg == gate.correlate_ms_first_reg);
    assert (gold.correlate_ms_final_reg == gate.correlate_ms_final_reg);
    assert (gold.correlate_line_reg == gate.correlate_line_reg);
    assert (gold.accumulate_valid_reg == gate.accumulate_valid_reg);
    assert (gold.accumulate_first_reg == gate.accumulate_first_reg);
    assert (gold.accumulate_ms_last_reg == gate.accumulate_ms_last_reg);
    assert (gold.accumulate_ms_first_reg == gate.accumulate_ms_first_reg);
    assert (gold.accumulate_ms_final_reg == gate.accumulate_ms_final_reg);
    assert (gold.dump_reg == gate.dump_reg);
    assert (gold.dump_first_reg == gate.dump_first_reg);
    assert (gold.dump_final_reg == gate.dump_final_reg);
    assert (gold.drain_valid_reg == gate.drain_valid_reg);
    assert (gold.drain_row_reg == gate.drain_row_reg);
    assert (gold.drain_tap_reg == gate.drain_tap_reg);
    assert (gold.drain_first_reg == gate.drain_first_reg);
    assert (gold.drain_final_reg == gate.drain_final_reg);
    assert (gold.result_valid_reg == gate.result_valid_reg);
    assert (gold.result_peak_reg == gate.result_peak_reg);
    assert (gold.result_row_reg == gate.result_row_reg);
    assert (gold.result_tap_reg == gate.result_tap_reg);

    // code phase
    assert (gold.u_code_nco.setup_reg == gate.u_code_nco.setup_reg);
    assert (gold.u_code_nco.rate_product_reg == gate.u_code_nco.rate_product_reg);
    assert (gold.u_code_nco.count_reg == gate.u_code_nco.count_reg);
    assert (gold.u_code_nco.rate_reg == gate.u_code_nco.rate_reg);
    assert (gold.u_code_nco.g_multiple[2].multiple_reg == gate.u_code_nco.g_multiple[2].multiple_reg);
    assert (gold.u_code_nco.g_multiple[3].multiple_reg == gate.u_code_nco.g_multiple[3].multiple_reg);
    assert (gold.u_code_nco.g_multiple[4].multiple_reg == gate.u_code_nco.g_multiple[4].multiple_reg);
    assert (gold.u_code_nco.g_multiple[5].multiple_reg == gate.u_code_nco.g_multiple[5].multiple_reg);
    assert (gold.u_code_nco.g_multiple[6].multiple_reg == gate.u_code_nco.g_multiple[6].multiple_reg);
    assert (gold.u_code_nco.g_multiple[7].multiple_reg == gate.u_code_nco.g_multiple[7].multiple_reg);
    assert (gold.u_code_nco.g_multiple[8].multiple_reg == gate.u_code_nco.g_multiple[8].multiple_reg);
    assert (gold.u_code_nco.crossing_reg == gate.u_code_nco.crossing_reg);
    assert (gold.u_code_nco.slice_0_reg == gate.u_code_nco.slice_0_reg);
    assert (gold.u_code_nco.slice_1_reg == gate.u_code_nco.slice_1_reg);
    assert (gold.u_code_nco.slice_2_reg == gate.u_code_nco.slice_2_reg);
    assert (gold.u_code_nco.slice_3_reg == gate.u_code_nco.slice_3_reg);
    assert (gold.u_code_nco.pair_low_reg == gate.u_code_nco.pair_low_reg);
    assert (gold.u_code_nco.pair_high_reg == gate.u_code_nco.pair_high_reg);
    assert (gold.u_code_nco.total_reg == gate.u_code_nco.total_reg);
    assert (gold.u_code_nco.whole_reg == gate.u_code_nco.whole_reg);
    assert (gold.u_code_nco.frac_reg == gate.u_code_nco.frac_reg);
    assert (gold.u_code_nco.phase_frac_reg == gate.u_code_nco.phase_frac_reg);
    assert (gold.u_code_nco.chip_reg == gate.u_code_nco.chip_reg);
    assert (gold.u_code_nco.ready_reg == gate.u_code_nco.ready_reg);
    assert (gold.u_code_nco.request_valid_reg == gate.u_code_nco.request_valid_reg);
    assert (gold.u_code_nco.request_slot_reg == gate.u_code_nco.request_slot_reg);
    assert (gold.u_code_nco.request_word_reg == gate.u_code_nco.request_word_reg);
    assert (gold.u_code_nco.word_next_reg == gate.u_code_nco.word_next_reg);
    assert (gold.u_code_nco.outstanding_reg == gate.u_code_nco.outstanding_reg);
    assert (gold.u_code_nco.current_valid_reg == gate.u_code_nco.current_valid_reg);
    assert (gold.u_code_nco.following_valid_reg == gate.u_code_nco.following_valid_reg);
    assert (gold.u_code_nco.current_word_reg == gate.u_code_nco.current_word_reg);
    assert (gold.u_code_nco.following_word_reg == gate.u_code_nco.following_word_reg);
    assert (gold.u_code_nco.line_reg == gate.u_code_nco.line_reg);
    assert (gold.u_code_nco.u_word_fifo.wr_ptr_reg == gate.u_code_nco.u_word_fifo.wr_ptr_reg);
    assert (gold.u_code_nco.u_word_fifo.rd_ptr_reg == gate.u_code_nco.u_word_fifo.rd_ptr_reg);
    assert (gold.u_code_nco.u_word_fifo.level_reg == gate.u_code_nco.u_word_fifo.level_reg);
    assert (gold.u_code_nco.u_word_fifo.full_reg == gate.u_code_nco.u_word_fifo.full_reg);
    assert (gold.u_code_nco.u_word_fifo.empty_reg == gate.u_code_nco.u_word_fifo.empty_reg);

    // snapshot samples
    assert (gold.u_samples.request_valid_reg == gate.u_samples.request_valid_reg);
    assert (gold.u_samples.request_done_reg == gate.u_samples.request_done_reg);
    assert (gold.u_samples.request_bank_reg == gate.u_samples.request_bank_reg);
    assert (gold.u_samples.request_addr_reg == gate.u_samples.request_addr_reg);
    assert (gold.u_samples.bank_next_reg == gate.u_samples.bank_next_reg);
    assert (gold.u_samples.addr_next_reg == gate.u_samples.addr_next_reg);
    assert (gold.u_samples.outstanding_reg == gate.u_samples.outstanding_reg);
    assert (gold.u_samples.word_reg == gate.u_samples.word_reg);
    assert (gold.u_samples.word_valid_reg == gate.u_samples.word_valid_reg);
    assert (gold.u_samples.pointer_reg == gate.u_samples.pointer_reg);
    assert (gold.u_samples.word_addr_reg == gate.u_samples.word_addr_reg);
    assert (gold.u_samples.u_word_fifo.wr_ptr_reg == gate.u_samples.u_word_fifo.wr_ptr_reg);
    assert (gold.u_samples.u_word_fifo.rd_ptr_reg == gate.u_samples.u_word_fifo.rd_ptr_reg);
    assert (gold.u_samples.u_word_fifo.level_reg == gate.u_samples.u_word_fifo.level_reg);
    assert (gold.u_samples.u_word_fifo.full_reg == gate.u_samples.u_word_fifo.full_reg);
    assert (gold.u_samples.u_word_fifo.empty_reg == gate.u_samples.u_word_fifo.empty_reg);

    // carrier
    assert (gold.u_carrier.center_step_reg == gate.u_carrier.center_step_reg);
    assert (gold.u_carrier.setup_reg == gate.u_carrier.setup_reg);

    // cell shadows and maximum
    assert (gold.u_cells.shadow_i_reg == gate.u_cells.shadow_i_reg);
    assert (gold.u_cells.shadow_q_reg == gate.u_cells.shadow_q_reg);
    assert (gold.u_max.magnitude_valid_reg == gate.u_max.magnitude_valid_reg);
    assert (gold.u_max.magnitude_first_reg == gate.u_max.magnitude_first_reg);
    assert (gold.u_max.magnitude_final_reg == gate.u_max.magnitude_final_reg);
    assert (gold.u_max.magnitude_last_reg == gate.u_max.magnitude_last_reg);
    assert (gold.u_max.magnitude_row_reg == gate.u_max.magnitude_row_reg);
    assert (gold.u_max.magnitude_tap_reg == gate.u_max.magnitude_tap_reg);
    assert (gold.u_max.magnitude_i_reg == gate.u_max.magnitude_i_reg);
    assert (gold.u_max.magnitude_q_reg == gate.u_max.magnitude_q_reg);
    assert (gold.u_max.square_valid_reg == gate.u_max.square_valid_reg);
    assert (gold.u_max.square_first_reg == gate.u_max.square_first_reg);
    assert (gold.u_max.square_final_reg == gate.u_max.square_final_reg);
    assert (gold.u_max.square_last_reg == gate.u_max.square_last_reg);
    assert (gold.u_max.square_row_reg == gate.u_max.square_row_reg);
    assert (gold.u_max.square_tap_reg == gate.u_max.square_tap_reg);
    assert (gold.u_max.square_i_reg == gate.u_max.square_i_reg);
    assert (gold.u_max.square_q_reg == gate.u_max.square_q_reg);
    assert (gold.u_max.energy_valid_reg == gate.u_max.energy_valid_reg);
    assert (gold.u_max.energy_first_reg == gate.u_max.energy_first_reg);
    assert (gold.u_max.energy_final_reg == gate.u_max.energy_final_reg);
    assert (gold.u_max.energy_last_reg == gate.u_max.energy_last_reg);
    assert (gold.u_max.energy_row_reg == gate.u_max.energy_row_reg);
    assert (gold.u_max.energy_tap_reg == gate.u_max.energy_tap_reg);
    assert (gold.u_max.energy_reg == gate.u_max.energy_reg);
    assert (gold.u_max.ring_reg == gate.u_max.ring_reg);
    assert (gold.u_max.sum_valid_reg == gate.u_max.sum_valid_reg);
    assert (gold.u_max.sum_first_cell_reg == gate.u_max.sum_first_cell_reg);
    assert (gold.u_max.sum_last_reg == gate.u_max.sum_last_reg);
    assert (gold.u_max.sum_row_reg == gate.u_max.sum_row_reg);
    assert (gold.u_max.sum_tap_reg == gate.u_max.sum_tap_reg);
    assert (gold.u_max.sum_reg == gate.u_max.sum_reg);
    assert (gold.u_max.best_done_reg == gate.u_max.best_done_reg);
    assert (gold.u_max.best_sum_reg == gate.u_max.best_sum_reg);
    assert (gold.u_max.best_row_reg == gate.u_max.best_row_reg);
    assert (gold.u_max.best_tap_reg == gate.u_max.best_tap_reg);
  end

  // word buffers
  genvar entry;
  generate
    for (entry = 0; entry < WORD_FIFO_DEPTH; entry = entry + 1) begin : g_entry
      always @(*) begin
        assert (gold.u_code_nco.u_word_fifo.mem[entry] == gate.u_code_nco.u_word_fifo.mem[entry]);
        assert (gold.u_samples.u_word_fifo.mem[entry] == gate.u_samples.u_word_fifo.mem[entry]);
      end
    end
  endgenerate

  // per row and per cell
  genvar row;
  genvar tap;
  generate
    for (row = 0; row < FINE_ROWS; row = row + 1) begin : g_row
      always @(*) begin
        assert (gold.u_carrier.g_row[row].step_reg == gate.u_carrier.g_row[row].step_reg);
        assert (gold.u_carrier.g_row[row].phase_reg == gate.u_carrier.g_row[row].phase_reg);
        assert (gold.u_carrier.g_row[row].g_multiple[2].multiple_reg ==
                gate.u_carrier.g_row[row].g_multiple[2].multiple_reg);
        assert (gold.u_carrier.g_row[row].g_multiple[3].multiple_reg ==
                gate.u_carrier.g_row[row].g_multiple[3].multiple_reg);
        assert (gold.u_carrier.g_row[row].g_multiple[4].multiple_reg ==
                gate.u_carrier.g_row[row].g_multiple[4].multiple_reg);
        assert (gold.u_carrier.g_row[row].g_sample[0].i_reg == gate.u_carrier.g_row[row].g_sample[0].i_reg);
        assert (gold.u_carrier.g_row[row].g_sample[0].q_reg == gate.u_carrier.g_row[row].g_sample[0].q_reg);
        assert (gold.u_carrier.g_row[row].g_sample[1].i_reg == gate.u_carrier.g_row[row].g_sample[1].i_reg);
        assert (gold.u_carrier.g_row[row].g_sample[1].q_reg == gate.u_carrier.g_row[row].g_sample[1].q_reg);
        assert (gold.u_carrier.g_row[row].g_sample[2].i_reg == gate.u_carrier.g_row[row].g_sample[2].i_reg);
        assert (gold.u_carrier.g_row[row].g_sample[2].q_reg == gate.u_carrier.g_row[row].g_sample[2].q_reg);
        assert (gold.u_carrier.g_row[row].g_sample[3].i_reg == gate.u_carrier.g_row[row].g_sample[3].i_reg);
        assert (gold.u_carrier.g_row[row].g_sample[3].q_reg == gate.u_carrier.g_row[row].g_sample[3].q_reg);
      end

      for (tap = 0; tap < FINE_TAPS; tap = tap + 1) begin : g_tap
        always @(*) begin
          assert (gold.u_cells.g_row[row].g_tap[tap].group_i_reg == gate.u_cells.g_row[row].g_tap[tap].group_i_reg);
          assert (gold.u_cells.g_row[row].g_tap[tap].group_q_reg == gate.u_cells.g_row[row].g_tap[tap].group_q_reg);
          assert (gold.u_cells.g_row[row].g_tap[tap].acc_i_reg == gate.u_cells.g_row[row].g_tap[tap].acc_i_reg);
          assert (gold.u_cells.g_row[row].g_tap[tap].acc_q_reg == gate.u_cells.g_row[row].g_tap[tap].acc_q_reg);
        end
      end
    end
  endgenerate

endmodule
