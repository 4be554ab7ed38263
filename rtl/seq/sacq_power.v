module sacq_power #(
    parameter BANKS = 4,
    parameter LANES = 1,
    parameter JOB_DEPTH = 32,
    parameter WAKE_CYCLES = 4
) (
    input wire clk,
    input wire rst_n,

    // debug forcing from POWER_FORCE
    // Bits 0 and 1 force the capture unit's own gates and are not used here.
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [6:0] power_force,
    /* verilator lint_on UNUSEDSIGNAL */
    input wire [3:0] awake_force,

    // unit activity
    // The resampler's clock follows rs_active instead of rs_busy, because it
    // can hold a command or a request for a long time with nothing to do.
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

    // jobs: an accepted push with its M, an accepted record, the queue head
    input wire       job_push,
    input wire [4:0] job_push_m,
    input wire       job_retire,
    input wire       job_queued,
    input wire       seq_busy,

    // capture
    input wire       cap_running,
    input wire [4:0] cap_len,

    // requests waiting at the RAM arbiters
    input wire       code_access,
    input wire       code_rs_valid,
    input wire       code_fin_valid,
    input wire       snap_wr_valid,
    input wire [3:0] snap_wr_bank,
    input wire       snap_crs_valid,
    input wire [3:0] snap_crs_bank,
    input wire       snap_fin_valid,
    input wire [3:0] snap_fin_bank,

    // clock enables
    output wire             en_resampler,
    output wire [LANES-1:0] en_transform,
    output wire [LANES-1:0] en_spectrum,
    output wire [LANES-1:0] en_detector,
    output wire             en_fine,

    // RAM sleep
    output wire [BANKS-1:0] snapshot_sleep,
    output wire             code_sleep,
    output wire [LANES-1:0] spectrum_sleep,
    output wire [BANKS-1:0] spectrum_bank_enable,
    output wire [LANES-1:0] transform_sleep
);

  `include "sacq_defs.vh"

  localparam integer BANK_SEL_W = 4;
  localparam integer LEN_W = 5;

  // Jobs pushed and not yet retired: the queue, the two handoff entries, a
  // record waiting for the result FIFO, and one more for margin.
  localparam integer IN_FLIGHT = 4;
  localparam integer PENDING_DEPTH = JOB_DEPTH + IN_FLIGHT;
  localparam integer PENDING_W = $clog2(PENDING_DEPTH + 1);
  localparam integer SETTLE_W = $clog2(WAKE_CYCLES + 1);
  localparam [SETTLE_W-1:0] SETTLE_CYCLES = WAKE_CYCLES[SETTLE_W-1:0];

  // POWER_FORCE fields
  localparam integer FORCE_RESAMPLER = 2;
  localparam integer FORCE_TRANSFORM = 3;
  localparam integer FORCE_SPECTRUM = 4;
  localparam integer FORCE_DETECTOR = 5;
  localparam integer FORCE_FINE = 6;
  localparam integer AWAKE_SNAPSHOT = 0;
  localparam integer AWAKE_CODE = 1;
  localparam integer AWAKE_SPECTRUM = 2;
  localparam integer AWAKE_TRANSFORM = 3;

  // pushes, registered
  // A push is decoded from the APB address in the same cycle, so it is
  // registered before it reaches the counters. A job retires long after
  // the cycle this costs.
  reg push_reg;
  reg [M_W-1:0] push_m_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      push_reg   <= 1'b0;
      push_m_reg <= {M_W{1'b0}};
    end else begin
      push_reg <= job_push;
      if (job_push) begin
        push_m_reg <= job_push_m;
      end
    end
  end

  // Ms of the pending jobs, oldest first
  // Records retire in push order, so the head is the M of the next
  // retirement.
  wire pending_ready;
  wire pending_valid;
  wire [M_W-1:0] retire_m;
  wire [PENDING_W-1:0] pending_level;

  sacq_fifo #(
      .WIDTH(M_W),
      .DEPTH(PENDING_DEPTH)
  ) u_pending (
      .clk    (clk),
      .rst_n  (rst_n),
      .flush  (1'b0),
      .s_valid(push_reg),
      .s_ready(pending_ready),
      .s_data (push_m_reg),
      .m_valid(pending_valid),
      .m_ready(job_retire),
      .m_data (retire_m),
      .level  (pending_level)
  );

  // fifo status, read only by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  wire pending_status = pending_ready | pending_valid | (|pending_level);
  /* verilator lint_on UNUSEDSIGNAL */

  // jobs needing each bank
  reg [PENDING_W-1:0] need_count_reg[0:BANKS-1];
  wire [BANKS-1:0] need;

  genvar bank;
  generate
    for (bank = 0; bank < BANKS; bank = bank + 1) begin : g_need
      localparam [M_W-1:0] BANK_INDEX = bank;
      wire add = push_reg && (push_m_reg > BANK_INDEX);
      wire remove = job_retire && (retire_m > BANK_INDEX);

      always @(posedge clk) begin
        if (!rst_n) begin
          need_count_reg[bank] <= {PENDING_W{1'b0}};
        end else if (add && !remove) begin
          need_count_reg[bank] <= need_count_reg[bank] + 1'b1;
        end else if (remove && !add) begin
          need_count_reg[bank] <= need_count_reg[bank] - 1'b1;
        end
      end

      assign need[bank] = (need_count_reg[bank] != {PENDING_W{1'b0}});
    end
  endgenerate

  wire jobs_active = need[0] || job_queued || seq_busy;

  // capture length, frozen while the capture runs
  // The capture samples cap_len with its start, one edge before cap_running
  // rises, and the register may be rewritten during the capture.
  reg [LEN_W-1:0] fill_len_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      fill_len_reg <= {LEN_W{1'b0}};
    end else if (!cap_running) begin
      fill_len_reg <= cap_len;
    end
  end

  // snapshot banks
  reg  [BANKS-1:0] snapshot_sleep_reg;
  wire [BANKS-1:0] snapshot_request;

  generate
    for (bank = 0; bank < BANKS; bank = bank + 1) begin : g_snapshot
      localparam [BANK_SEL_W-1:0] BANK_SELECT = bank;
      localparam [LEN_W-1:0] BANK_LEN = bank;
      wire filling = cap_running && (fill_len_reg > BANK_LEN);

      always @(posedge clk) begin
        if (!rst_n) begin
          snapshot_sleep_reg[bank] <= 1'b1;
        end else begin
          snapshot_sleep_reg[bank] <= !(need[bank] || filling || awake_force[AWAKE_SNAPSHOT]);
        end
      end

      assign snapshot_request[bank] = (snap_wr_valid && (snap_wr_bank == BANK_SELECT)) ||
          (snap_crs_valid && (snap_crs_bank == BANK_SELECT)) ||
          (snap_fin_valid && (snap_fin_bank == BANK_SELECT));
    end
  endgenerate

  // A request waiting at the arbiter keeps its RAM awake without a register
  // in between, so sleep never rises in the cycle of a grant.
  assign snapshot_sleep = snapshot_sleep_reg & ~snapshot_request;

  // code RAM, awake while its readers work or software accesses it
  reg  code_sleep_reg;
  wire code_readers = rs_busy || rs_incoming || fine_busy || fine_incoming;

  always @(posedge clk) begin
    if (!rst_n) begin
      code_sleep_reg <= 1'b1;
    end else begin
      code_sleep_reg <= !(code_readers || code_access || awake_force[AWAKE_CODE]);
    end
  end

  assign code_sleep = code_sleep_reg && !(code_rs_valid || code_fin_valid || code_access);

  // spectrum banks above the largest pending M
  // An enabled bank stays on while a spectrum unit is busy, because an
  // abort can retire a job before the units have dropped its frames.
  reg [BANKS-1:0] bank_enable_reg;
  wire [BANKS-1:0] bank_enable_next = need | {BANKS{awake_force[AWAKE_SPECTRUM]}} |
      (bank_enable_reg & {BANKS{|sp_busy}});
  wire bank_enable_change = (bank_enable_next != bank_enable_reg);

  always @(posedge clk) begin
    if (!rst_n) begin
      bank_enable_reg <= {BANKS{1'b0}};
    end else begin
      bank_enable_reg <= bank_enable_next;
    end
  end

  // lane RAMs and their settling edges
  // The RAM wrappers of a gated unit count their wake-up delay in gated
  // edges, so the unit is clocked for WAKE_CYCLES edges after every change
  // of its sleep inputs. The wrapper then reports the true state. A reset
  // also moves the sleep inputs and can be shorter than the wake-up time,
  // so the counters load the full count in reset and run on after the release.
  reg [LANES-1:0] transform_sleep_reg;
  reg [LANES-1:0] spectrum_sleep_reg;
  reg [SETTLE_W-1:0] transform_settle_reg[0:LANES-1];
  reg [SETTLE_W-1:0] spectrum_settle_reg[0:LANES-1];
  wire [LANES-1:0] transform_settling;
  wire [LANES-1:0] spectrum_settling;

  genvar lane;
  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_lane
      wire transform_sleep_next = !(jobs_active || fft_busy[lane] || det_busy[lane] ||
          awake_force[AWAKE_TRANSFORM]);
      wire spectrum_sleep_next = !(jobs_active || sp_busy[lane] || awake_force[AWAKE_SPECTRUM]);
      wire transform_change = (transform_sleep_next != transform_sleep_reg[lane]);
      wire spectrum_change = (spectrum_sleep_next != spectrum_sleep_reg[lane]) ||
          bank_enable_change;

      always @(posedge clk) begin
        if (!rst_n) begin
          transform_sleep_reg[lane] <= 1'b1;
          spectrum_sleep_reg[lane]  <= 1'b1;
        end else begin
          transform_sleep_reg[lane] <= transform_sleep_next;
          spectrum_sleep_reg[lane]  <= spectrum_sleep_next;
        end
      end

      always @(posedge clk) begin
        if (!rst_n || transform_change) begin
          transform_settle_reg[lane] <= SETTLE_CYCLES;
        end else if (transform_settling[lane]) begin
          transform_settle_reg[lane] <= transform_settle_reg[lane] - 1'b1;
        end
      end

      always @(posedge clk) begin
        if (!rst_n || spectrum_change) begin
          spectrum_settle_reg[lane] <= SETTLE_CYCLES;
        end else if (spectrum_settling[lane]) begin
          spectrum_settle_reg[lane] <= spectrum_settle_reg[lane] - 1'b1;
        end
      end

      assign transform_settling[lane] = (transform_settle_reg[lane] != {SETTLE_W{1'b0}});
      assign spectrum_settling[lane]  = (spectrum_settle_reg[lane] != {SETTLE_W{1'b0}});
    end
  endgenerate

  assign transform_sleep = transform_sleep_reg;
  assign spectrum_sleep = spectrum_sleep_reg;
  assign spectrum_bank_enable = bank_enable_reg;

  // clock enables
  // The enables are not registered. Every term is a registered unit output
  // or a valid that arrives with its data, and a registered enable would
  // need that valid one cycle earlier or would add a cycle after the work.
  wire always_on = !rst_n || flush;

  assign en_resampler = always_on || power_force[FORCE_RESAMPLER] || rs_active || rs_incoming;
  assign en_transform = {LANES{always_on || power_force[FORCE_TRANSFORM]}} | fft_busy |
      fft_incoming | transform_settling;
  assign en_spectrum = {LANES{always_on || power_force[FORCE_SPECTRUM]}} | sp_busy | sp_incoming |
      spectrum_settling;
  assign en_detector = {LANES{always_on || power_force[FORCE_DETECTOR]}} | det_busy |
      det_incoming | transform_settling;
  assign en_fine = always_on || power_force[FORCE_FINE] || fine_busy || fine_incoming;

endmodule
