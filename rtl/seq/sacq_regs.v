module sacq_regs #(
    parameter BANKS = 4,
    parameter LANES = 1,
    parameter CODE_SLOTS = 32,
    parameter JOB_DEPTH = 32,
    parameter RESULT_DEPTH = 32
) (
    input wire clk,
    input wire rst_n,

    input  wire        s_apb_psel,
    input  wire        s_apb_penable,
    input  wire        s_apb_pwrite,
    input  wire [13:0] s_apb_paddr,
    input  wire [31:0] s_apb_pwdata,
    input  wire [ 3:0] s_apb_pstrb,
    output wire [31:0] s_apb_prdata,
    output wire        s_apb_pready,
    output wire        s_apb_pslverr,

    input  wire abort_pin,
    output wire irq,

    output wire             cap_start,
    output wire [      4:0] cap_len,
    output wire             cap_stop,
    input  wire             cap_idle,
    input  wire             cap_running,
    input  wire [BANKS-1:0] cap_filled,
    input  wire             cap_done,
    input  wire             cap_overflow,
    input  wire             cap_fe_reset,
    input  wire [     63:0] cap_start_count,
    input  wire             cap_count_valid,

    output wire        m_job_valid,
    input  wire        m_job_ready,
    output wire [ 7:0] m_job_seq,
    output wire [ 7:0] m_job_prn,
    output wire [ 5:0] m_job_slot,
    output wire [ 7:0] m_job_center,
    output wire [ 4:0] m_job_rows,
    output wire [ 4:0] m_job_m,
    output wire [15:0] m_job_threshold,

    output wire [31:0] cfg_if_step,
    output wire [10:0] cfg_scale_code,
    output wire [10:0] cfg_scale_signal,
    output wire [10:0] cfg_scale_inverse,
    output wire [ 4:0] cfg_prod_shift,
    output wire [ 4:0] cfg_power_shift,
    output wire [15:0] cfg_fine_threshold,
    output wire [ 2:0] cfg_candidates,

    output wire        abort_req,
    input  wire        s_rec_valid,
    output wire        s_rec_ready,
    input  wire [31:0] s_rec_word0,
    input  wire [31:0] s_rec_word1,
    input  wire [31:0] s_rec_word2,
    input  wire [31:0] s_rec_word3,
    input  wire [31:0] s_rec_word4,
    input  wire        seq_busy,
    input  wire        seq_aborting,
    input  wire        seq_abort_done,
    input  wire [ 5:0] sat_event,
    input  wire        capture_error,

    output wire        m_code_valid,
    input  wire        m_code_ready,
    output wire        m_code_write,
    output wire [ 5:0] m_code_slot,
    output wire [ 4:0] m_code_word,
    output wire [31:0] m_code_wdata,
    input  wire        s_code_rvalid,
    input  wire [31:0] s_code_rdata,

    output wire        m_res_valid,
    input  wire        m_res_ready,
    output wire [ 7:0] m_res_prn,
    output wire [ 7:0] m_res_seq,
    output wire [13:0] m_res_code_phase,
    output wire [15:0] m_res_doppler,
    output wire [31:0] m_res_peak,
    output wire [31:0] m_res_noise,
    output wire [63:0] m_res_start_count,

    output wire             job_push,
    output wire [      4:0] job_push_m,

    output wire [6:0] power_force,
    output wire [3:0] awake_force,
    output wire       code_access
);

  `include "sacq_defs.vh"

  localparam integer VERSION = 2;
  localparam integer JOB_W = SEQ_W + PRN_W + CODE_SLOT_W + CENTER_W + ROW_INDEX_W + M_W + THRESHOLD_W;
  localparam integer JOB_LEVEL_W = $clog2(JOB_DEPTH + 1);
  localparam integer RESULT_LEVEL_W = $clog2(RESULT_DEPTH + 1);
  localparam integer RESULT_LOW_W = (RECORD_WORDS - 1) * RECORD_WORD_W;
  localparam integer IRQ_W = 7;
  localparam integer SAT_FLAG_W = 6;
  localparam integer ERROR_FLAG_W = 6;

  localparam integer IRQ_RESULT = 0;
  localparam integer IRQ_IDLE = 1;
  localparam integer IRQ_CAPTURE_DONE = 2;
  localparam integer IRQ_OVERFLOW = 3;
  localparam integer IRQ_ERROR = 4;
  localparam integer IRQ_ABORT_DONE = 5;
  localparam integer IRQ_SATURATION = 6;

  localparam integer ERROR_START_REFUSED = 0;
  localparam integer ERROR_OVERFLOW = 1;
  localparam integer ERROR_FE_RESET = 2;
  localparam integer ERROR_PUSH_REFUSED = 3;
  localparam integer ERROR_POP_EMPTY = 4;
  localparam integer ERROR_CAPTURE_ERROR = 5;

  localparam [6:0] SLOT_LIMIT = CODE_SLOTS[6:0];
  localparam [5:0] BANK_LIMIT = BANKS[5:0];
  localparam [4:0] ROW_LIMIT = MAX_ROWS[4:0];
  localparam [CANDIDATE_W-1:0] CANDIDATE_LIMIT = FINE_CANDIDATES[CANDIDATE_W-1:0];
  localparam [THRESHOLD_W-1:0] FINE_THRESHOLD_RESET = 16'h0628;

  localparam [1:0] APB_IDLE = 2'd0;
  localparam [1:0] APB_CODE = 2'd1;
  localparam [1:0] APB_DONE = 2'd2;

  localparam [31:0] ID_VALUE = {8'h5A, 1'b0, CODE_SLOTS[6:0], LANES[2:0], BANKS[4:0], VERSION[7:0]};

  // apb access phases
  reg [1:0] apb_state_reg;
  reg [31:0] prdata_reg;
  reg pslverr_reg;

  wire access_start = s_apb_psel && s_apb_penable && (apb_state_reg == APB_IDLE);
  wire write_access = access_start && s_apb_pwrite;
  wire read_access = access_start && !s_apb_pwrite;
  wire strobe_ok = (s_apb_pstrb == 4'hF);
  wire code_space = s_apb_paddr[13];
  wire [5:0] code_slot = s_apb_paddr[12:7];
  wire code_slot_ok = ({1'b0, code_slot} < SLOT_LIMIT) && (s_apb_paddr[1:0] == 2'b00);
  wire [APB_ADDR_W-1:0] reg_addr = s_apb_paddr;

  assign s_apb_pready  = (apb_state_reg == APB_DONE);
  assign s_apb_prdata  = prdata_reg;
  assign s_apb_pslverr = pslverr_reg && s_apb_pready;

  // configuration and control registers
  reg port_enable_reg;
  reg [IRQ_W-1:0] irq_status_reg;
  reg [IRQ_W-1:0] irq_enable_reg;
  reg [4:0] capture_len_reg;
  reg [4:0] captured_len_reg;
  reg captured_reg;
  reg [31:0] if_step_reg;
  reg [SCHEDULE_W-1:0] scale_code_reg;
  reg [SCHEDULE_W-1:0] scale_signal_reg;
  reg [SCHEDULE_W-1:0] scale_inverse_reg;
  reg [SHIFT_W-1:0] prod_shift_reg;
  reg [SHIFT_W-1:0] power_shift_reg;
  reg [THRESHOLD_W-1:0] fine_threshold_reg;
  reg [CANDIDATE_W-1:0] candidates_reg;
  reg [SAT_FLAG_W-1:0] sat_flags_reg;
  reg [ERROR_FLAG_W-1:0] error_flags_reg;
  reg [6:0] power_force_reg;
  reg [3:0] awake_force_reg;
  reg [CODE_SLOT_W-1:0] job_slot_reg;
  reg [PRN_W-1:0] job_prn_reg;
  reg [CENTER_W-1:0] job_center_reg;
  reg [ROW_INDEX_W-1:0] job_rows_reg;
  reg [M_W-1:0] job_m_reg;
  reg [THRESHOLD_W-1:0] job_threshold_reg;
  reg [SEQ_W-1:0] job_seq_reg;
  reg abort_pin_reg;

  wire port_enable = port_enable_reg;

  // the capture keeps the count across a core reset, which clears it here
  wire [63:0] start_count = cap_count_valid ? cap_start_count : 64'd0;

  // queues
  wire job_push_ready;
  wire [JOB_LEVEL_W-1:0] job_level;
  wire [JOB_W-1:0] job_head;
  wire result_valid;
  wire result_push_ready;
  wire [FULL_RECORD_W-1:0] result_head;
  wire [RESULT_LEVEL_W-1:0] result_level;
  wire result_low_valid;
  wire result_low_ready;
  wire result_high_valid;
  wire result_high_ready;
  // both parts move together, so one level serves
  /* verilator lint_off UNUSEDSIGNAL */
  wire [RESULT_LEVEL_W-1:0] result_high_level;
  /* verilator lint_on UNUSEDSIGNAL */

  // decoded writes
  wire write_ok = write_access && !code_space && strobe_ok;
  wire write_ctrl = write_ok && (reg_addr == REG_CTRL);
  wire write_capture_len = write_ok && (reg_addr == REG_CAPTURE_LEN);
  wire write_candidates = write_ok && (reg_addr == REG_CANDIDATES);
  wire write_push = write_ok && (reg_addr == REG_JOB_PUSH);
  wire write_pop = write_ok && (reg_addr == REG_RESULT_POP);
  wire capture_len_ok = (s_apb_pwdata[4:0] != 5'd0) && ({1'b0, s_apb_pwdata[4:0]} <= BANK_LIMIT);
  wire [CANDIDATE_W-1:0] candidates_field = s_apb_pwdata[CANDIDATE_W-1:0];
  wire candidates_ok = (candidates_field != {CANDIDATE_W{1'b0}}) &&
      (candidates_field <= CANDIDATE_LIMIT);
  wire read_result = read_access && !code_space && (reg_addr >= REG_RESULT_WORD0)
      && (reg_addr <= REG_RESULT_WORD4);

  // abort
  wire abort_pin_rise = abort_pin && !abort_pin_reg;
  wire abort_write = write_ctrl && s_apb_pwdata[1];
  wire abort_now = (abort_pin_rise || abort_write) && !seq_aborting;
  wire aborting = seq_aborting || abort_now;

  // capture start
  wire queue_empty = (job_level == {JOB_LEVEL_W{1'b0}});
  wire start_write = write_ctrl && s_apb_pwdata[0];
  wire start_ok = cap_idle && !seq_busy && queue_empty && !aborting;
  wire start_accept = start_write && start_ok;
  wire start_refused = start_write && !start_ok;

  // job validation
  wire [M_W-1:0] push_m = job_m_reg;
  wire m_ok = (push_m != {M_W{1'b0}}) && ({1'b0, push_m} <= BANK_LIMIT) && (push_m <= captured_len_reg);
  wire rows_ok = (job_rows_reg != {ROW_INDEX_W{1'b0}}) && (job_rows_reg <= ROW_LIMIT);
  wire slot_ok = ({1'b0, job_slot_reg} < SLOT_LIMIT);
  wire push_ok = captured_reg && m_ok && rows_ok && slot_ok && job_push_ready && !aborting;
  wire push_accept = write_push && push_ok;
  wire push_refused = write_push && !push_ok;

  // result pop
  wire pop_accept = write_pop && result_valid;
  wire pop_empty = (write_pop || read_result) && !result_valid;

  // code RAM access
  wire code_access_ok = code_space && code_slot_ok && (strobe_ok || !s_apb_pwrite);
  reg code_valid_reg;
  reg code_write_reg;
  reg [5:0] code_slot_reg;
  reg [4:0] code_word_reg;
  reg [31:0] code_wdata_reg;

  assign m_code_valid = code_valid_reg;
  assign m_code_write = code_write_reg;
  assign m_code_slot  = code_slot_reg;
  assign m_code_word  = code_word_reg;
  assign m_code_wdata = code_wdata_reg;
  assign code_access  = (apb_state_reg == APB_CODE);

  // read mux
  reg [31:0] read_data;
  reg read_known;

  always @(*) begin
    read_data  = 32'd0;
    read_known = 1'b1;
    case (reg_addr)
      REG_ID: read_data = ID_VALUE;
      REG_CTRL: read_data = {29'd0, port_enable, 2'b00};
      REG_STATUS: begin
        read_data[0] = cap_running;
        read_data[1] = cap_idle;
        read_data[2] = seq_busy || !queue_empty;
        read_data[3] = seq_aborting;
        read_data[4] = captured_reg;
        read_data[8+:JOB_LEVEL_W] = job_level;
        read_data[16+:BANKS] = cap_filled;
      end
      REG_IRQ_STATUS: read_data[IRQ_W-1:0] = irq_status_reg;
      REG_IRQ_ENABLE: read_data[IRQ_W-1:0] = irq_enable_reg;
      REG_CAPTURE_LEN: read_data[4:0] = capture_len_reg;
      REG_START_COUNT_LO: read_data = start_count[31:0];
      REG_START_COUNT_HI: read_data = start_count[63:32];
      REG_IF_STEP: read_data = if_step_reg;
      REG_SCALE_CODE: read_data[SCHEDULE_W-1:0] = scale_code_reg;
      REG_SCALE_SIGNAL: read_data[SCHEDULE_W-1:0] = scale_signal_reg;
      REG_SCALE_INVERSE: read_data[SCHEDULE_W-1:0] = scale_inverse_reg;
      REG_SHIFTS: begin
        read_data[4:0]  = prod_shift_reg;
        read_data[12:8] = power_shift_reg;
      end
      REG_FINE_THRESHOLD: read_data[THRESHOLD_W-1:0] = fine_threshold_reg;
      REG_SAT_FLAGS: read_data[SAT_FLAG_W-1:0] = sat_flags_reg;
      REG_ERROR_FLAGS: read_data[ERROR_FLAG_W-1:0] = error_flags_reg;
      REG_POWER_FORCE: read_data = {12'd0, awake_force_reg, 9'd0, power_force_reg};
      REG_CANDIDATES: read_data[CANDIDATE_W-1:0] = candidates_reg;
      REG_JOB_CODE: read_data = {16'd0, job_prn_reg, 2'b00, job_slot_reg};
      REG_JOB_SEARCH: read_data = {11'd0, job_m_reg, 3'd0, job_rows_reg, job_center_reg};
      REG_JOB_THRESHOLD: read_data[THRESHOLD_W-1:0] = job_threshold_reg;
      REG_JOB_PUSH: read_data = 32'd0;
      REG_RESULT_LEVEL: read_data[RESULT_LEVEL_W-1:0] = result_level;
      REG_RESULT_POP: read_data = 32'd0;
      REG_RESULT_WORD0: read_data = result_head[31:0];
      REG_RESULT_WORD1: read_data = result_head[63:32];
      REG_RESULT_WORD2: read_data = result_head[95:64];
      REG_RESULT_WORD3: read_data = result_head[127:96];
      REG_RESULT_WORD4: read_data = result_head[159:128];
      default: read_known = 1'b0;
    endcase
    if (read_result && !result_valid) begin
      read_data = 32'd0;
    end
  end

  wire reg_error = !read_known || (s_apb_pwrite && !strobe_ok)
      || (write_capture_len && !capture_len_ok) || (write_candidates && !candidates_ok)
      || push_refused || pop_empty;

  // apb state machine
  always @(posedge clk) begin
    if (!rst_n) begin
      apb_state_reg  <= APB_IDLE;
      prdata_reg     <= 32'd0;
      pslverr_reg    <= 1'b0;
      code_valid_reg <= 1'b0;
      code_write_reg <= 1'b0;
      code_slot_reg  <= 6'd0;
      code_word_reg  <= 5'd0;
      code_wdata_reg <= 32'd0;
    end else begin
      case (apb_state_reg)
        APB_IDLE: begin
          if (access_start) begin
            if (code_space && code_access_ok) begin
              apb_state_reg  <= APB_CODE;
              code_valid_reg <= 1'b1;
              code_write_reg <= s_apb_pwrite;
              code_slot_reg  <= code_slot;
              code_word_reg  <= s_apb_paddr[6:2];
              code_wdata_reg <= s_apb_pwdata;
              prdata_reg     <= 32'd0;
              pslverr_reg    <= 1'b0;
            end else if (code_space) begin
              apb_state_reg <= APB_DONE;
              prdata_reg    <= 32'd0;
              pslverr_reg   <= 1'b1;
            end else begin
              apb_state_reg <= APB_DONE;
              prdata_reg    <= s_apb_pwrite ? 32'd0 : read_data;
              pslverr_reg   <= reg_error;
            end
          end
        end
        APB_CODE: begin
          if (code_valid_reg && m_code_ready) begin
            code_valid_reg <= 1'b0;
            if (code_write_reg) begin
              apb_state_reg <= APB_DONE;
            end
          end
          if (s_code_rvalid) begin
            prdata_reg    <= s_code_rdata;
            apb_state_reg <= APB_DONE;
          end
        end
        default: begin
          apb_state_reg <= APB_IDLE;
          pslverr_reg   <= 1'b0;
        end
      endcase
    end
  end

  // register writes
  always @(posedge clk) begin
    if (!rst_n) begin
      port_enable_reg    <= 1'b0;
      irq_enable_reg     <= {IRQ_W{1'b0}};
      capture_len_reg    <= BANKS[4:0];
      captured_len_reg   <= 5'd0;
      captured_reg       <= 1'b0;
      if_step_reg        <= IF_STEP_RESET;
      scale_code_reg     <= 11'h000;
      scale_signal_reg   <= 11'h000;
      scale_inverse_reg  <= 11'h03F;
      prod_shift_reg     <= 5'd7;
      power_shift_reg    <= 5'd7;
      fine_threshold_reg <= FINE_THRESHOLD_RESET;
      candidates_reg     <= CANDIDATE_LIMIT;
      power_force_reg    <= 7'd0;
      awake_force_reg    <= 4'd0;
      job_slot_reg       <= 6'd0;
      job_prn_reg        <= {PRN_W{1'b0}};
      job_center_reg     <= {CENTER_W{1'b0}};
      job_rows_reg       <= {ROW_INDEX_W{1'b0}};
      job_m_reg          <= {M_W{1'b0}};
      job_threshold_reg  <= {THRESHOLD_W{1'b0}};
      job_seq_reg        <= {SEQ_W{1'b0}};
      // a pin already high when reset ends is no rising edge
      abort_pin_reg      <= 1'b1;
    end else begin
      abort_pin_reg <= abort_pin;
      if (write_ctrl) begin
        port_enable_reg <= s_apb_pwdata[2];
      end
      if (start_accept) begin
        captured_reg     <= 1'b1;
        captured_len_reg <= capture_len_reg;
      end
      if (push_accept) begin
        job_seq_reg <= job_seq_reg + 1'b1;
      end
      if (write_ok) begin
        case (reg_addr)
          REG_IRQ_ENABLE:     irq_enable_reg <= s_apb_pwdata[IRQ_W-1:0];
          REG_CAPTURE_LEN:    if (capture_len_ok) capture_len_reg <= s_apb_pwdata[4:0];
          REG_IF_STEP:        if_step_reg <= s_apb_pwdata;
          REG_SCALE_CODE:     scale_code_reg <= s_apb_pwdata[SCHEDULE_W-1:0];
          REG_SCALE_SIGNAL:   scale_signal_reg <= s_apb_pwdata[SCHEDULE_W-1:0];
          REG_SCALE_INVERSE:  scale_inverse_reg <= s_apb_pwdata[SCHEDULE_W-1:0];
          REG_SHIFTS: begin
            prod_shift_reg  <= s_apb_pwdata[4:0];
            power_shift_reg <= s_apb_pwdata[12:8];
          end
          REG_FINE_THRESHOLD: fine_threshold_reg <= s_apb_pwdata[THRESHOLD_W-1:0];
          REG_CANDIDATES:     if (candidates_ok) candidates_reg <= candidates_field;
          REG_POWER_FORCE: begin
            power_force_reg <= s_apb_pwdata[6:0];
            awake_force_reg <= s_apb_pwdata[19:16];
          end
          REG_JOB_CODE: begin
            job_slot_reg <= s_apb_pwdata[5:0];
            job_prn_reg  <= s_apb_pwdata[15:8];
          end
          REG_JOB_SEARCH: begin
            job_center_reg <= s_apb_pwdata[7:0];
            job_rows_reg   <= s_apb_pwdata[12:8];
            job_m_reg      <= s_apb_pwdata[20:16];
          end
          REG_JOB_THRESHOLD:  job_threshold_reg <= s_apb_pwdata[THRESHOLD_W-1:0];
          default:            ;
        endcase
      end
    end
  end

  // sticky flags, hardware set wins over a same-cycle clear
  wire write_irq_clear = write_ok && (reg_addr == REG_IRQ_STATUS);
  wire write_sat_clear = write_ok && (reg_addr == REG_SAT_FLAGS);
  wire write_error_clear = write_ok && (reg_addr == REG_ERROR_FLAGS);

  wire [ERROR_FLAG_W-1:0] error_set;
  assign error_set[ERROR_START_REFUSED] = start_refused;
  assign error_set[ERROR_OVERFLOW] = cap_overflow;
  assign error_set[ERROR_FE_RESET] = cap_fe_reset;
  assign error_set[ERROR_PUSH_REFUSED] = push_refused;
  assign error_set[ERROR_POP_EMPTY] = pop_empty;
  assign error_set[ERROR_CAPTURE_ERROR] = capture_error;

  wire record_accept = s_rec_valid && s_rec_ready;
  wire work_pending = seq_busy || !queue_empty;
  reg work_pending_reg;

  wire [IRQ_W-1:0] irq_set;
  assign irq_set[IRQ_RESULT] = record_accept;
  assign irq_set[IRQ_IDLE] = work_pending_reg && !work_pending;
  assign irq_set[IRQ_CAPTURE_DONE] = cap_done;
  assign irq_set[IRQ_OVERFLOW] = cap_overflow;
  assign irq_set[IRQ_ERROR] = |error_set;
  assign irq_set[IRQ_ABORT_DONE] = seq_abort_done;
  assign irq_set[IRQ_SATURATION] = |sat_event;

  always @(posedge clk) begin
    if (!rst_n) begin
      irq_status_reg   <= {IRQ_W{1'b0}};
      sat_flags_reg    <= {SAT_FLAG_W{1'b0}};
      error_flags_reg  <= {ERROR_FLAG_W{1'b0}};
      work_pending_reg <= 1'b0;
    end else begin
      work_pending_reg <= work_pending;
      irq_status_reg <= (irq_status_reg & ~(write_irq_clear ? s_apb_pwdata[IRQ_W-1:0] : {IRQ_W{1'b0}}))
          | irq_set;
      sat_flags_reg <= (sat_flags_reg
          & ~(write_sat_clear ? s_apb_pwdata[SAT_FLAG_W-1:0] : {SAT_FLAG_W{1'b0}})) | sat_event;
      error_flags_reg <= (error_flags_reg
          & ~(write_error_clear ? s_apb_pwdata[ERROR_FLAG_W-1:0] : {ERROR_FLAG_W{1'b0}}))
          | error_set;
    end
  end

  assign irq = |(irq_status_reg & irq_enable_reg);

  // job queue
  wire [JOB_W-1:0] job_entry = {
    job_seq_reg,
    job_prn_reg,
    job_slot_reg,
    job_center_reg,
    job_rows_reg,
    job_m_reg,
    job_threshold_reg
  };

  sacq_fifo #(
      .WIDTH(JOB_W),
      .DEPTH(JOB_DEPTH)
  ) job_queue (
      .clk    (clk),
      .rst_n  (rst_n),
      .flush  (1'b0),
      .s_valid(push_accept),
      .s_ready(job_push_ready),
      .s_data (job_entry),
      .m_valid(m_job_valid),
      .m_ready(m_job_ready),
      .m_data (job_head),
      .level  (job_level)
  );

  assign {m_job_seq, m_job_prn, m_job_slot, m_job_center, m_job_rows, m_job_m, m_job_threshold} =
      job_head;

  // result port register
  reg port_valid_reg;
  reg [PRN_W-1:0] port_prn_reg;
  reg [SEQ_W-1:0] port_seq_reg;
  reg [CODE_PHASE_SAMPLE_W-1:0] port_code_phase_reg;
  reg [DOPPLER_W-1:0] port_doppler_reg;
  reg [FIGURE_W-1:0] port_peak_reg;
  reg [FIGURE_W-1:0] port_noise_reg;
  reg [63:0] port_start_count_reg;

  wire record_hit = (s_rec_word0[15:14] == KIND_HIT);
  wire port_load = record_accept && record_hit && port_enable;

  assign s_rec_ready = result_push_ready && (!port_enable || !port_valid_reg);

  always @(posedge clk) begin
    if (!rst_n) begin
      port_valid_reg       <= 1'b0;
      port_prn_reg         <= {PRN_W{1'b0}};
      port_seq_reg         <= {SEQ_W{1'b0}};
      port_code_phase_reg  <= {CODE_PHASE_SAMPLE_W{1'b0}};
      port_doppler_reg     <= {DOPPLER_W{1'b0}};
      port_peak_reg        <= {FIGURE_W{1'b0}};
      port_noise_reg       <= {FIGURE_W{1'b0}};
      port_start_count_reg <= 64'd0;
    end else begin
      if (port_load) begin
        port_valid_reg       <= 1'b1;
        port_prn_reg         <= s_rec_word0[7:0];
        port_seq_reg         <= s_rec_word0[31:24];
        port_code_phase_reg  <= s_rec_word1[13:0];
        port_doppler_reg     <= s_rec_word1[31:16];
        port_peak_reg        <= s_rec_word2;
        port_noise_reg       <= s_rec_word3;
        port_start_count_reg <= start_count;
      end else if (port_valid_reg && m_res_ready) begin
        port_valid_reg <= 1'b0;
      end
    end
  end

  assign m_res_valid       = port_valid_reg;
  assign m_res_prn         = port_prn_reg;
  assign m_res_seq         = port_seq_reg;
  assign m_res_code_phase  = port_code_phase_reg;
  assign m_res_doppler     = port_doppler_reg;
  assign m_res_peak        = port_peak_reg;
  assign m_res_noise       = port_noise_reg;
  assign m_res_start_count = port_start_count_reg;

  // result FIFO
  // Word 4 has a FIFO of its own, pushed and popped with the other four
  // words, because a single memory of five words would exceed the largest
  // array that synthesis keeps in flops.
  sacq_fifo #(
      .WIDTH(RESULT_LOW_W),
      .DEPTH(RESULT_DEPTH)
  ) result_fifo (
      .clk    (clk),
      .rst_n  (rst_n),
      .flush  (1'b0),
      .s_valid(s_rec_valid && s_rec_ready),
      .s_ready(result_low_ready),
      .s_data ({s_rec_word3, s_rec_word2, s_rec_word1, s_rec_word0}),
      .m_valid(result_low_valid),
      .m_ready(pop_accept),
      .m_data (result_head[RESULT_LOW_W-1:0]),
      .level  (result_level)
  );

  sacq_fifo #(
      .WIDTH(RECORD_WORD_W),
      .DEPTH(RESULT_DEPTH)
  ) result_second_fifo (
      .clk    (clk),
      .rst_n  (rst_n),
      .flush  (1'b0),
      .s_valid(s_rec_valid && s_rec_ready),
      .s_ready(result_high_ready),
      .s_data (s_rec_word4),
      .m_valid(result_high_valid),
      .m_ready(pop_accept),
      .m_data (result_head[FULL_RECORD_W-1:RESULT_LOW_W]),
      .level  (result_high_level)
  );

  assign result_valid = result_low_valid && result_high_valid;
  assign result_push_ready = result_low_ready && result_high_ready;

  // unit controls
  assign cap_start = start_accept;
  assign cap_len = capture_len_reg;
  assign cap_stop = abort_now;
  assign abort_req = abort_now;

  assign cfg_if_step = if_step_reg;
  assign cfg_scale_code = scale_code_reg;
  assign cfg_scale_signal = scale_signal_reg;
  assign cfg_scale_inverse = scale_inverse_reg;
  assign cfg_prod_shift = prod_shift_reg;
  assign cfg_power_shift = power_shift_reg;
  assign cfg_fine_threshold = fine_threshold_reg;
  assign cfg_candidates = candidates_reg;

  assign job_push = push_accept;
  assign job_push_m = job_m_reg;

  assign power_force = power_force_reg;
  assign awake_force = awake_force_reg;

endmodule
