module sacq_fft_r22 #(
    parameter SPAN  = 1024,
    parameter STAGE = 0
) (
    input  wire        clk,
    input  wire        rst_n,
    input  wire        flush,
    input  wire        advance,
    input  wire        sleep,
    output wire        awake,
    input  wire        s_valid,
    input  wire        s_first,
    input  wire        s_last,
    input  wire [15:0] s_re,
    input  wire [15:0] s_im,
    input  wire        s_sat,
    input  wire [10:0] s_schedule,
    output wire        m_valid,
    output wire        m_first,
    output wire        m_last,
    output wire [15:0] m_re,
    output wire [15:0] m_im,
    output wire        m_sat,
    output wire [10:0] m_schedule
);

  `include "sacq_defs.vh"

  // first stage
  wire                  first_awake;
  wire                  first_valid;
  wire                  first_first;
  wire                  first_last;
  wire [    DATA_W-1:0] first_re;
  wire [    DATA_W-1:0] first_im;
  wire                  first_sat;
  wire [SCHEDULE_W-1:0] first_schedule;

  sacq_fft_bf #(
      .SPAN  (SPAN),
      .STAGE (STAGE),
      .ROTATE(0)
  ) u_first (
      .clk       (clk),
      .rst_n     (rst_n),
      .flush     (flush),
      .advance   (advance),
      .sleep     (sleep),
      .awake     (first_awake),
      .s_valid   (s_valid),
      .s_first   (s_first),
      .s_last    (s_last),
      .s_re      (s_re),
      .s_im      (s_im),
      .s_sat     (s_sat),
      .s_schedule(s_schedule),
      .m_valid   (first_valid),
      .m_first   (first_first),
      .m_last    (first_last),
      .m_re      (first_re),
      .m_im      (first_im),
      .m_sat     (first_sat),
      .m_schedule(first_schedule)
  );

  // second stage, with -j
  wire              second_awake;
  wire              second_valid;
  wire              second_first;
  wire              second_last;
  wire [DATA_W-1:0] second_re;
  wire [DATA_W-1:0] second_im;
  wire              second_sat;

  sacq_fft_bf #(
      .SPAN  (SPAN / 2),
      .STAGE (STAGE + 1),
      .ROTATE(1)
  ) u_second (
      .clk       (clk),
      .rst_n     (rst_n),
      .flush     (flush),
      .advance   (advance),
      .sleep     (sleep),
      .awake     (second_awake),
      .s_valid   (first_valid),
      .s_first   (first_first),
      .s_last    (first_last),
      .s_re      (first_re),
      .s_im      (first_im),
      .s_sat     (first_sat),
      .s_schedule(first_schedule),
      .m_valid   (second_valid),
      .m_first   (second_first),
      .m_last    (second_last),
      .m_re      (second_re),
      .m_im      (second_im),
      .m_sat     (second_sat),
      .m_schedule(m_schedule)
  );

  // Twiddles. The schedule bypasses the multiplier because the second stage
  // holds it for far longer than the multiplier latency.
  sacq_fft_twiddle #(
      .SPAN(SPAN / 2)
  ) u_twiddle (
      .clk    (clk),
      .rst_n  (rst_n),
      .flush  (flush),
      .s_valid(second_valid),
      .s_first(second_first),
      .s_last (second_last),
      .s_re   (second_re),
      .s_im   (second_im),
      .s_sat  (second_sat),
      .m_valid(m_valid),
      .m_first(m_first),
      .m_last (m_last),
      .m_re   (m_re),
      .m_im   (m_im),
      .m_sat  (m_sat)
  );

  assign awake = first_awake & second_awake;

endmodule
