module sacq_fine (
    input  wire         clk,
    input  wire         rst_n,
    input  wire         flush,
    output wire         busy,
    input  wire         s_cmd_valid,
    output wire         s_cmd_ready,
    input  wire [  5:0] s_cmd_slot,
    input  wire [  4:0] s_cmd_m,
    input  wire [ 13:0] s_cmd_start,
    input  wire [ 15:0] s_cmd_doppler,
    input  wire [ 31:0] s_cmd_if_step,
    output wire         m_res_valid,
    input  wire         m_res_ready,
    output wire [ 39:0] m_res_peak,
    output wire [  5:0] m_res_tap,
    output wire [  1:0] m_res_row,
    output wire         m_snap_valid,
    input  wire         m_snap_ready,
    output wire [  3:0] m_snap_bank,
    output wire [  7:0] m_snap_addr,
    input  wire         s_snap_rvalid,
    input  wire [127:0] s_snap_rdata,
    output wire         m_code_valid,
    input  wire         m_code_ready,
    output wire [  5:0] m_code_slot,
    output wire [  4:0] m_code_word,
    input  wire         s_code_rvalid,
    input  wire [ 31:0] s_code_rdata
);

  `include "sacq_defs.vh"

  localparam BANK_W = 4;
  localparam WORD_INDEX_W = 5;
  localparam CHIP_W = CODE_PHASE_W - CODE_PHASE_FRAC_W;
  localparam MIX_W = 4;
  localparam GROUP_W = FINE_PARALLEL * SAMPLE_W;
  localparam LANE_W = FINE_ROWS * FINE_PARALLEL * MIX_W;
  localparam GROUP_INDEX_W = $clog2(FINE_GROUPS_PER_MS);
  localparam PREROLL_W = $clog2(FINE_PREROLL + 1);
  localparam CELLS = FINE_ROWS * FINE_TAPS;

  localparam [1:0] STATE_IDLE = 2'd0;
  localparam [1:0] STATE_SETUP = 2'd1;
  localparam [1:0] STATE_RUN = 2'd2;

  localparam integer LAST_GROUP_VALUE = FINE_GROUPS_PER_MS - 1;
  localparam integer LAST_ROW_VALUE = FINE_ROWS - 1;
  localparam integer LAST_TAP_VALUE = FINE_TAPS - 1;
  localparam [PREROLL_W-1:0] PREROLL_STEPS = FINE_PREROLL[PREROLL_W-1:0];
  localparam [GROUP_INDEX_W-1:0] LAST_GROUP = LAST_GROUP_VALUE[GROUP_INDEX_W-1:0];
  localparam [FINE_ROW_W-1:0] LAST_ROW = LAST_ROW_VALUE[FINE_ROW_W-1:0];
  localparam [FINE_TAP_W-1:0] LAST_TAP = LAST_TAP_VALUE[FINE_TAP_W-1:0];

  reg  [              1:0] state_reg;
  reg  [              1:0] state_next;

  wire                     code_busy;
  wire                     code_ready;
  wire                     code_step_ok;
  wire                     samples_busy;
  wire                     group_ok;
  wire [      GROUP_W-1:0] group;
  wire                     max_busy;
  wire                     max_valid;
  wire [   FINE_SUM_W-1:0] max_peak;
  wire [   FINE_ROW_W-1:0] max_row;
  wire [   FINE_TAP_W-1:0] max_tap;

  // command, taken once the previous command's last group has been stepped
  // in, while its last dump and its result drain
  wire                     fetch_busy = code_busy | samples_busy;
  wire                     command_accept = s_cmd_valid & s_cmd_ready;

  reg  [CODE_SLOT_W-1:0] slot_reg;
  reg  [          M_W-1:0] banks_reg;
  reg  [CODE_PHASE_SAMPLE_W-1:0] start_reg;
  reg  [    DOPPLER_W-1:0] doppler_reg;
  reg  [        NCO_W-1:0] if_step_reg;
  reg                      load_reg;

  always @(posedge clk) begin
    if (command_accept) begin
      slot_reg    <= s_cmd_slot;
      banks_reg   <= s_cmd_m;
      start_reg   <= s_cmd_start;
      doppler_reg <= s_cmd_doppler;
      if_step_reg <= s_cmd_if_step;
    end
  end

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      load_reg <= 1'b0;
    end else begin
      load_reg <= command_accept;
    end
  end

  // steps, the pre-roll ahead of group 0 then one group of samples each
  reg  [    PREROLL_W-1:0] preroll_count_reg;
  reg  [GROUP_INDEX_W-1:0] group_index_reg;
  reg  [          M_W-1:0] ms_index_reg;
  reg                      preroll_reg;

  wire                     running = (state_reg == STATE_RUN);
  wire                     step = running & code_step_ok & (preroll_reg | group_ok);
  wire                     group_step = step & ~preroll_reg;
  wire                     group_first = (group_index_reg == {GROUP_INDEX_W{1'b0}});
  wire                     ms_last = (group_index_reg == LAST_GROUP);
  wire                     ms_first = (ms_index_reg == {M_W{1'b0}});
  wire                     ms_final = (ms_index_reg == banks_reg - 1'b1);
  wire                     job_last = group_step & ms_last & ms_final;

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      preroll_reg <= 1'b0;
    end else if (load_reg) begin
      preroll_reg <= 1'b1;
    end else if (step && preroll_count_reg == {{(PREROLL_W - 1) {1'b0}}, 1'b1}) begin
      preroll_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      preroll_count_reg <= {PREROLL_W{1'b0}};
      group_index_reg   <= {GROUP_INDEX_W{1'b0}};
      ms_index_reg      <= {M_W{1'b0}};
    end else if (load_reg) begin
      preroll_count_reg <= PREROLL_STEPS;
      group_index_reg   <= {GROUP_INDEX_W{1'b0}};
      ms_index_reg      <= {M_W{1'b0}};
    end else if (step) begin
      if (preroll_reg) begin
        preroll_count_reg <= preroll_count_reg - 1'b1;
      end else if (ms_last) begin
        group_index_reg <= {GROUP_INDEX_W{1'b0}};
        ms_index_reg    <= ms_index_reg + 1'b1;
      end else begin
        group_index_reg <= group_index_reg + 1'b1;
      end
    end
  end

  // control
  always @(*) begin
    state_next = state_reg;
    case (state_reg)
      STATE_IDLE:  if (command_accept) state_next = STATE_SETUP;
      STATE_SETUP: if (code_ready) state_next = STATE_RUN;
      STATE_RUN:   if (job_last) state_next = STATE_IDLE;
      default:     state_next = STATE_IDLE;
    endcase
  end

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      state_reg <= STATE_IDLE;
    end else begin
      state_reg <= state_next;
    end
  end

  wire active = (state_reg == STATE_SETUP) | running;

  // code phase and delay line
  wire [FINE_LINE-1:0] line;

  sacq_code_nco #(
      .LINE        (FINE_LINE),
      .PARALLEL    (FINE_PARALLEL),
      .PREROLL     (FINE_PREROLL),
      .START_W     (CODE_PHASE_SAMPLE_W),
      .DOPPLER_W   (DOPPLER_W),
      .FRAC_W      (CODE_PHASE_FRAC_W),
      .CHIP_W      (CHIP_W),
      .CHIPS       (CODE_CHIPS),
      .SLOT_W      (CODE_SLOT_W),
      .WORD_W      (CODE_WORD_W),
      .WORD_INDEX_W(WORD_INDEX_W),
      .RATE_NOMINAL(CODE_RATE_NOMINAL),
      .RATE_K      (CODE_DOPPLER_K)
  ) u_code_nco (
      .clk          (clk),
      .rst_n        (rst_n),
      .flush        (flush),
      .busy         (code_busy),
      .load         (load_reg),
      .slot         (slot_reg),
      .start        (start_reg),
      .doppler      (doppler_reg),
      .active       (active),
      .ready        (code_ready),
      .m_code_valid (m_code_valid),
      .m_code_ready (m_code_ready),
      .m_code_slot  (m_code_slot),
      .m_code_word  (m_code_word),
      .s_code_rvalid(s_code_rvalid),
      .s_code_rdata (s_code_rdata),
      .step_ok      (code_step_ok),
      .step         (step),
      .line         (line)
  );

  // snapshot samples
  sacq_fine_samples #(
      .BANK_W           (BANK_W),
      .ADDR_W           (BANK_ADDR_W),
      .WORD_W           (BANK_WORD_W),
      .M_W              (M_W),
      .PARALLEL         (FINE_PARALLEL),
      .LAST_WORD_SAMPLES(BANK_LAST_WORD_SAMPLES)
  ) u_samples (
      .clk          (clk),
      .rst_n        (rst_n),
      .flush        (flush),
      .busy         (samples_busy),
      .load         (load_reg),
      .banks        (banks_reg),
      .active       (active),
      .m_snap_valid (m_snap_valid),
      .m_snap_ready (m_snap_ready),
      .m_snap_bank  (m_snap_bank),
      .m_snap_addr  (m_snap_addr),
      .s_snap_rvalid(s_snap_rvalid),
      .s_snap_rdata (s_snap_rdata),
      .group_ok     (group_ok),
      .take         (group_step),
      .group        (group)
  );

  // mix stage, a cycle after the step so that the carrier phases advance on
  // a register rather than on the step decision
  reg               mix_valid_reg;
  reg               mix_group_first_reg;
  reg               mix_ms_last_reg;
  reg               mix_ms_first_reg;
  reg               mix_ms_final_reg;
  reg [GROUP_W-1:0] mix_group_reg;

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      mix_valid_reg <= 1'b0;
    end else begin
      mix_valid_reg <= group_step;
    end
  end

  always @(posedge clk) begin
    if (group_step) begin
      mix_group_first_reg <= group_first;
      mix_ms_last_reg     <= ms_last;
      mix_ms_first_reg    <= ms_first;
      mix_ms_final_reg    <= ms_final;
      mix_group_reg       <= group;
    end
  end

  wire [LANE_W-1:0] mix_i_pos;
  wire [LANE_W-1:0] mix_i_neg;
  wire [LANE_W-1:0] mix_q_pos;
  wire [LANE_W-1:0] mix_q_neg;

  sacq_fine_carrier #(
      .ROWS     (FINE_ROWS),
      .PARALLEL (FINE_PARALLEL),
      .PHASE_W  (NCO_W),
      .DOPPLER_W(DOPPLER_W),
      .MIX_W    (MIX_W)
  ) u_carrier (
      .clk    (clk),
      .rst_n  (rst_n),
      .flush  (flush),
      .load   (load_reg),
      .if_step(if_step_reg),
      .doppler(doppler_reg),
      .advance(mix_valid_reg),
      .group  (mix_group_reg),
      .i_pos  (mix_i_pos),
      .i_neg  (mix_i_neg),
      .q_pos  (mix_q_pos),
      .q_neg  (mix_q_neg)
  );

  // correlate stage, with the delay line as it stood after the group's step;
  // a flush keeps the cell operands as they are
  wire                mix_take = mix_valid_reg & ~flush;

  reg                 correlate_valid_reg;
  reg                 correlate_group_first_reg;
  reg                 correlate_ms_last_reg;
  reg                 correlate_ms_first_reg;
  reg                 correlate_ms_final_reg;
  reg [FINE_LINE-1:0] correlate_line_reg;

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      correlate_valid_reg <= 1'b0;
    end else begin
      correlate_valid_reg <= mix_valid_reg;
    end
  end

  always @(posedge clk) begin
    if (mix_take) begin
      correlate_group_first_reg <= mix_group_first_reg;
      correlate_ms_last_reg     <= mix_ms_last_reg;
      correlate_ms_first_reg    <= mix_ms_first_reg;
      correlate_ms_final_reg    <= mix_ms_final_reg;
      correlate_line_reg        <= line;
    end
  end

  // accumulate stage, then the dump a cycle after a millisecond's last group
  reg accumulate_valid_reg;
  reg accumulate_first_reg;
  reg accumulate_ms_last_reg;
  reg accumulate_ms_first_reg;
  reg accumulate_ms_final_reg;
  reg dump_reg;
  reg dump_first_reg;
  reg dump_final_reg;

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      accumulate_valid_reg <= 1'b0;
      dump_reg             <= 1'b0;
    end else begin
      accumulate_valid_reg <= correlate_valid_reg;
      dump_reg             <= accumulate_valid_reg & accumulate_ms_last_reg;
    end
  end

  always @(posedge clk) begin
    if (correlate_valid_reg) begin
      accumulate_first_reg    <= correlate_group_first_reg;
      accumulate_ms_last_reg  <= correlate_ms_last_reg;
      accumulate_ms_first_reg <= correlate_ms_first_reg;
      accumulate_ms_final_reg <= correlate_ms_final_reg;
    end
    if (accumulate_valid_reg && accumulate_ms_last_reg) begin
      dump_first_reg <= accumulate_ms_first_reg;
      dump_final_reg <= accumulate_ms_final_reg;
    end
  end

  wire [FINE_ACC_W-1:0] head_i;
  wire [FINE_ACC_W-1:0] head_q;
  reg                   drain_valid_reg;

  sacq_fine_cells #(
      .TAPS    (FINE_TAPS),
      .ROWS    (FINE_ROWS),
      .PARALLEL(FINE_PARALLEL),
      .ACC_W   (FINE_ACC_W),
      .MIX_W   (MIX_W)
  ) u_cells (
      .clk       (clk),
      .valid     (correlate_valid_reg),
      .line      (correlate_line_reg),
      .i_pos     (mix_i_pos),
      .i_neg     (mix_i_neg),
      .q_pos     (mix_q_pos),
      .q_neg     (mix_q_neg),
      .accumulate(accumulate_valid_reg),
      .restart   (accumulate_first_reg),
      .dump      (dump_reg),
      .shift     (drain_valid_reg),
      .head_i    (head_i),
      .head_q    (head_q)
  );

  // shadow drain, one cell per cycle in row then tap order
  reg  [FINE_ROW_W-1:0] drain_row_reg;
  reg  [FINE_TAP_W-1:0] drain_tap_reg;
  reg                   drain_first_reg;
  reg                   drain_final_reg;
  wire                  drain_last_tap = (drain_tap_reg == LAST_TAP);
  wire                  drain_last = drain_last_tap & (drain_row_reg == LAST_ROW);

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      drain_valid_reg <= 1'b0;
    end else if (dump_reg) begin
      drain_valid_reg <= 1'b1;
    end else if (drain_last) begin
      drain_valid_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (dump_reg) begin
      drain_first_reg <= dump_first_reg;
      drain_final_reg <= dump_final_reg;
    end
  end

  always @(posedge clk) begin
    if (!rst_n || dump_reg) begin
      drain_row_reg <= {FINE_ROW_W{1'b0}};
      drain_tap_reg <= {FINE_TAP_W{1'b0}};
    end else if (drain_valid_reg) begin
      if (drain_last_tap) begin
        drain_tap_reg <= {FINE_TAP_W{1'b0}};
        drain_row_reg <= drain_row_reg + 1'b1;
      end else begin
        drain_tap_reg <= drain_tap_reg + 1'b1;
      end
    end
  end

  // squares, sums and the best cell
  sacq_fine_max #(
      .CELLS  (CELLS),
      .ACC_W  (FINE_ACC_W),
      .POWER_W(FINE_POWER_W),
      .SUM_W  (FINE_SUM_W),
      .ROW_W  (FINE_ROW_W),
      .TAP_W  (FINE_TAP_W)
  ) u_max (
      .clk    (clk),
      .rst_n  (rst_n),
      .flush  (flush),
      .busy   (max_busy),
      .s_valid(drain_valid_reg),
      .s_first(drain_first_reg),
      .s_final(drain_final_reg),
      .s_last (drain_last),
      .s_row  (drain_row_reg),
      .s_tap  (drain_tap_reg),
      .s_i    (head_i),
      .s_q    (head_q),
      .m_valid(max_valid),
      .m_peak (max_peak),
      .m_row  (max_row),
      .m_tap  (max_tap)
  );

  // result, one per command; the sequencer takes it before the next
  // command's result arrives
  reg                  result_valid_reg;
  reg [FINE_SUM_W-1:0] result_peak_reg;
  reg [FINE_ROW_W-1:0] result_row_reg;
  reg [FINE_TAP_W-1:0] result_tap_reg;

  wire                 result_load = max_valid & ~flush;

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      result_valid_reg <= 1'b0;
    end else if (max_valid) begin
      result_valid_reg <= 1'b1;
    end else if (m_res_ready) begin
      result_valid_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (result_load) begin
      result_peak_reg <= max_peak;
      result_row_reg  <= max_row;
      result_tap_reg  <= max_tap;
    end
  end

  assign s_cmd_ready = (state_reg == STATE_IDLE) & ~flush & ~fetch_busy;
  assign m_res_valid = result_valid_reg;
  assign m_res_peak = result_peak_reg;
  assign m_res_row = result_row_reg;
  assign m_res_tap = result_tap_reg;
  assign busy        = (state_reg != STATE_IDLE) | fetch_busy | mix_valid_reg | correlate_valid_reg |
      accumulate_valid_reg | dump_reg | drain_valid_reg | max_busy | result_valid_reg;

endmodule
