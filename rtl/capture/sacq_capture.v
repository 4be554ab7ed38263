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
    output wire [    127:0] m_wr_data,
    output wire             core_busy,
    output wire [      5:0] cap_fifo_level,
    output wire             fe_hold,
    output wire             core_hold
);

  `include "sacq_defs.vh"

  localparam FIFO_ADDR_W = 5;

  wire        core_reset_fe_n;
  wire        fe_reset_core_n;
  wire        fe_hold_seen;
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

  // front-end half
  sacq_capture_fe u_fe (
      .fe_clk        (fe_clk),
      .fe_rst_n      (fe_rst_n),
      .crossing_rst_n(fe_crossing_rst_n),
      .fe_sample     (fe_sample),
      .cap_req       (cap_req),
      .cap_len       (req_len),
      .cap_ack       (cap_ack),
      .overflow      (fe_overflow),
      .start_count   (fe_start_count),
      .m_valid       (fe_word_valid),
      .m_ready       (fe_word_ready),
      .m_data        (fe_word)
  );

  // crossing fifo
  sacq_async_fifo #(
      .WIDTH (FIFO_WORD_W),
      .ADDR_W(FIFO_ADDR_W)
  ) u_fifo (
      .wr_clk  (fe_clk),
      .wr_rst_n(fe_crossing_rst_n),
      .s_valid (fe_word_valid),
      .s_ready (fe_word_ready),
      .s_data  (fe_word),
      .rd_clk  (clk),
      .rd_rst_n(core_crossing_rst_n),
      .m_valid (core_word_valid),
      .m_ready (core_word_ready),
      .m_data  (core_word),
      .rd_level(cap_fifo_level)
  );

  // core half
  sacq_capture_core #(
      .BANKS(BANKS)
  ) u_core (
      .clk            (clk),
      .rst_n          (rst_n),
      .crossing_rst_n (core_crossing_rst_n),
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
      .m_wr_valid     (m_wr_valid),
      .m_wr_ready     (m_wr_ready),
      .m_wr_bank      (m_wr_bank),
      .m_wr_addr      (m_wr_addr),
      .m_wr_data      (m_wr_data),
      .core_busy      (core_busy)
  );

endmodule
