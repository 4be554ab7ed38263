module sacq_capture #(
    parameter BANKS = 4
) (
    input  wire             clk,
    input  wire             rst_n,
    input  wire             arst_n,
    input  wire             fe_clk,
    input  wire             fe_rst_n,
    input  wire             fe_arst_n,
    input  wire [      1:0] fe_sample,
    input  wire             test_en,
    input  wire             force_core,
    input  wire             force_fe,
    input  wire             cap_start,
    input  wire [      4:0] cap_len,
    input  wire             cap_stop,
    output wire             cap_idle,
    output wire             cap_running,
    output wire [BANKS-1:0] cap_filled,
    output wire             cap_done,
    output wire             cap_overflow,
    output wire             cap_fe_reset,
    output wire [     63:0] cap_start_count,
    output wire             cap_count_valid,
    output wire             m_wr_valid,
    input  wire             m_wr_ready,
    output wire [      3:0] m_wr_bank,
    output wire [      7:0] m_wr_addr,
    output wire [    127:0] m_wr_data
);

  `include "sacq_defs.vh"

  // A burst stops at a bank word boundary, so a wake level of 24 gives at
  // least 21 words per burst. The fifo holds 32 words: 24, one more that can
  // arrive through the synchronizer before the burst starts, and seven
  // (about 2,400 cycles) for bank write stalls such as a bank waking up.
  localparam FIFO_ADDR_W = 5;
  localparam WAKE_LEVEL = 24;

  wire        core_reset_fe_n;
  wire        fe_reset_core_n;
  wire        fe_hold;
  wire        core_enable;
  wire        fe_enable;

  // valid levels, read by the testbench's power measurement
  /* verilator lint_off UNUSEDSIGNAL */
  wire        core_valid;
  wire        fe_valid;
  /* verilator lint_on UNUSEDSIGNAL */

  wire        core_hold;
  wire        fe_hold_seen;
  wire [ 5:0] cap_fifo_level;
  wire        fe_crossing_rst_n;
  wire        core_crossing_rst_n;
  wire        cap_req;
  wire [ 4:0] req_len;
  wire        cap_ack;
  wire        fe_overflow;
  wire [63:0] fe_start_count;
  wire        fe_word_valid;
  wire        fe_word_ready;
  wire [31:0] fe_word;
  wire        core_word_valid;
  wire        core_word_ready;
  wire [31:0] core_word;
  wire        fe_gclk;
  wire        core_gclk;
  wire        force_fe_seen;

  // each reset into the other clock
  sacq_reset_sync #(
      .STAGES(2)
  ) u_core_reset_fe (
      .clk   (fe_clk),
      .arst_n(arst_n),
      .rst_n (core_reset_fe_n)
  );

  sacq_reset_sync #(
      .STAGES(2)
  ) u_fe_reset_core (
      .clk   (clk),
      .arst_n(fe_arst_n),
      .rst_n (fe_reset_core_n)
  );

  // Both inputs assert asynchronously, so fe_hold rises as soon as either
  // reset pin falls and cannot be missed by the core. It falls only after
  // the front-end half has taken at least one reset edge.
  assign fe_hold = !(fe_rst_n && core_reset_fe_n);
  assign fe_crossing_rst_n = !fe_hold;

  // The core half stays held until it has seen fe_hold low, so the fifo
  // write pointer is known to be clear before the read side starts.
  sacq_sync #(
      .WIDTH      (1),
      .STAGES     (2),
      .RESET_VALUE(1'b1)
  ) u_fe_hold_sync (
      .clk  (clk),
      .rst_n(rst_n && fe_reset_core_n),
      .d    (fe_hold),
      .q    (fe_hold_seen)
  );

  assign core_hold = !(rst_n && fe_reset_core_n) || fe_hold_seen;
  assign core_crossing_rst_n = !core_hold;

  // debug force of the front-end gate
  sacq_sync #(
      .WIDTH      (1),
      .STAGES     (2),
      .RESET_VALUE(1'b0)
  ) u_force_fe_sync (
      .clk  (fe_clk),
      .rst_n(fe_crossing_rst_n),
      .d    (force_fe),
      .q    (force_fe_seen)
  );

  // clock gates
  // Each enable is held high while its half of the crossing is held, so
  // that the gated pointers and registers take their synchronous reset.
  sacq_clock_gate u_fe_gate (
      .CK (fe_clk),
      .E  (fe_enable),
      .SE (test_en),
      .GCK(fe_gclk)
  );

  sacq_clock_gate u_core_gate (
      .CK (clk),
      .E  (core_enable),
      .SE (test_en),
      .GCK(core_gclk)
  );

  // front-end half
  sacq_capture_fe u_fe (
      .fe_clk        (fe_clk),
      .fe_gclk       (fe_gclk),
      .fe_rst_n      (fe_rst_n),
      .crossing_rst_n(fe_crossing_rst_n),
      .force_enable  (force_fe_seen),
      .fe_sample     (fe_sample),
      .cap_req       (cap_req),
      .cap_len       (req_len),
      .cap_ack       (cap_ack),
      .overflow      (fe_overflow),
      .start_count   (fe_start_count),
      .m_valid       (fe_word_valid),
      .m_ready       (fe_word_ready),
      .m_data        (fe_word),
      .fe_enable     (fe_enable),
      .fe_valid      (fe_valid)
  );

  // crossing fifo
  sacq_async_fifo #(
      .WIDTH (FIFO_WORD_W),
      .ADDR_W(FIFO_ADDR_W)
  ) u_fifo (
      .wr_clk  (fe_gclk),
      .wr_rst_n(fe_crossing_rst_n),
      .s_valid (fe_word_valid),
      .s_ready (fe_word_ready),
      .s_data  (fe_word),
      .rd_clk  (clk),
      .rd_gclk (core_gclk),
      .rd_rst_n(core_crossing_rst_n),
      .m_valid (core_word_valid),
      .m_ready (core_word_ready),
      .m_data  (core_word),
      .rd_level(cap_fifo_level)
  );

  // core half
  sacq_capture_core #(
      .BANKS     (BANKS),
      .LEVEL_W   (FIFO_ADDR_W + 1),
      .WAKE_LEVEL(WAKE_LEVEL)
  ) u_core (
      .clk            (clk),
      .gclk           (core_gclk),
      .rst_n          (rst_n),
      .crossing_rst_n (core_crossing_rst_n),
      .force_enable   (force_core),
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
      .cap_req        (cap_req),
      .req_len        (req_len),
      .cap_ack        (cap_ack),
      .fe_overflow    (fe_overflow),
      .fe_start_count (fe_start_count),
      .s_valid        (core_word_valid),
      .s_ready        (core_word_ready),
      .s_data         (core_word),
      .s_level        (cap_fifo_level),
      .m_wr_valid     (m_wr_valid),
      .m_wr_ready     (m_wr_ready),
      .m_wr_bank      (m_wr_bank),
      .m_wr_addr      (m_wr_addr),
      .m_wr_data      (m_wr_data),
      .core_enable    (core_enable),
      .core_valid     (core_valid)
  );

endmodule
