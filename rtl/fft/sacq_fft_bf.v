module sacq_fft_bf #(
    parameter SPAN   = 1,
    parameter STAGE  = 10,
    parameter ROTATE = 0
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

  localparam integer SPAN_LOG2 = $clog2(SPAN);
  localparam integer INDEX_W = FFT_LOG2;
  localparam integer SUM_W = DATA_W + 2;
  localparam integer COMPLEX_W = 2 * DATA_W;
  localparam integer LAST_POSITION = FFT_N - 1;
  localparam [INDEX_W-1:0] LAST_INDEX = LAST_POSITION[INDEX_W-1:0];
  localparam [DATA_W-1:0] DATA_MAX = {1'b0, {(DATA_W - 1) {1'b1}}};
  localparam [DATA_W-1:0] DATA_MIN = {1'b1, {(DATA_W - 1) {1'b0}}};

  // round half up when halving, then clip to DATA_W; returns {clipped, value}
  function [DATA_W:0] scale_clip;
    input [SUM_W-1:0] sum;
    input scale;
    reg [SUM_W-1:0] scaled;
    begin
      scaled = scale ? {sum[SUM_W-1], sum[SUM_W-1:1]} : sum;
      if (scaled[SUM_W-1:DATA_W-1] == {(SUM_W - DATA_W + 1) {scaled[SUM_W-1]}}) begin
        scale_clip = {1'b0, scaled[DATA_W-1:0]};
      end else if (scaled[SUM_W-1]) begin
        scale_clip = {1'b1, DATA_MIN};
      end else begin
        scale_clip = {1'b1, DATA_MAX};
      end
    end
  endfunction

  // input position
  reg  [INDEX_W-1:0] in_count_reg;
  wire [INDEX_W-1:0] in_index = s_first ? {INDEX_W{1'b0}} : in_count_reg;

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      in_count_reg <= {INDEX_W{1'b0}};
    end else if (s_valid) begin
      in_count_reg <= in_index + 1'b1;
    end
  end

  // The second half of every 2 x SPAN block meets its partner at the end of
  // the delay line, and -j applies to the second half of every 4 x SPAN block.
  wire butterfly = s_valid & in_index[SPAN_LOG2];
  wire rotate;

  generate
    if (ROTATE != 0) begin : g_rotate
      assign rotate = in_index[SPAN_LOG2+1];
    end else begin : g_no_rotate
      assign rotate = 1'b0;
    end
  endgenerate

  // frame schedule
  reg [SCHEDULE_W-1:0] schedule_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      schedule_reg <= {SCHEDULE_W{1'b0}};
    end else if (s_valid && s_first) begin
      schedule_reg <= s_schedule;
    end
  end

  wire halve = schedule_reg[STAGE];

  // delay line
  wire [COMPLEX_W-1:0] delay_in;
  wire [COMPLEX_W-1:0] delay_out;

  sacq_fft_delay #(
      .DELAY(SPAN),
      .WIDTH(COMPLEX_W)
  ) u_delay (
      .clk    (clk),
      .rst_n  (rst_n),
      .advance(advance),
      .s_data (delay_in),
      .m_data (delay_out),
      .sleep  (sleep),
      .awake  (awake)
  );

  // butterfly
  wire [DATA_W-1:0] a_re = delay_out[COMPLEX_W-1:DATA_W];
  wire [DATA_W-1:0] a_im = delay_out[DATA_W-1:0];
  wire [DATA_W-1:0] b_to_re = rotate ? s_im : s_re;
  wire [DATA_W-1:0] b_to_im = rotate ? s_re : s_im;
  wire [SUM_W-1:0] a_re_wide = {{2{a_re[DATA_W-1]}}, a_re};
  wire [SUM_W-1:0] a_im_wide = {{2{a_im[DATA_W-1]}}, a_im};
  wire [SUM_W-1:0] b_re_wide = {{2{b_to_re[DATA_W-1]}}, b_to_re};
  wire [SUM_W-1:0] b_im_wide = {{2{b_to_im[DATA_W-1]}}, b_to_im};
  wire [SUM_W-1:0] round_in = {{(SUM_W - 1) {1'b0}}, halve};

  // with -j the imaginary rail of b is -re(b), which flips its add and subtract
  wire [SUM_W-1:0] sum_re = a_re_wide + b_re_wide + round_in;
  wire [SUM_W-1:0] diff_re = a_re_wide - b_re_wide + round_in;
  wire [SUM_W-1:0] sum_im = rotate ? a_im_wide - b_im_wide + round_in :
      a_im_wide + b_im_wide + round_in;
  wire [SUM_W-1:0] diff_im = rotate ? a_im_wide + b_im_wide + round_in :
      a_im_wide - b_im_wide + round_in;

  wire [DATA_W:0] sum_re_clip = scale_clip(sum_re, halve);
  wire [DATA_W:0] sum_im_clip = scale_clip(sum_im, halve);
  wire [DATA_W:0] diff_re_clip = scale_clip(diff_re, halve);
  wire [DATA_W:0] diff_im_clip = scale_clip(diff_im, halve);

  wire clipped = sum_re_clip[DATA_W] | sum_im_clip[DATA_W] | diff_re_clip[DATA_W] |
      diff_im_clip[DATA_W];

  assign delay_in = butterfly ? {diff_re_clip[DATA_W-1:0], diff_im_clip[DATA_W-1:0]} : {s_re, s_im};

  // Output position. Sums leave while the second half arrives, and the
  // differences drain from the delay line in the next SPAN cycles whether or
  // not the next frame has started.
  reg  [INDEX_W-1:0] out_count_reg;
  wire               drain = out_count_reg[SPAN_LOG2];
  wire               issue = butterfly | drain;
  wire               issue_first = issue && (out_count_reg == {INDEX_W{1'b0}});
  wire               issue_last = issue && (out_count_reg == LAST_INDEX);

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      out_count_reg <= {INDEX_W{1'b0}};
    end else if (issue) begin
      out_count_reg <= out_count_reg + 1'b1;
    end
  end

  // Saturation of the frame, with the flag from upstream. The next frame's
  // first butterfly comes at least one cycle after this frame's last output.
  reg sat_reg;

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      sat_reg <= 1'b0;
    end else begin
      sat_reg <= (sat_reg & ~issue_last) | (butterfly & clipped) | (s_valid & s_last & s_sat);
    end
  end

  // output register
  reg                 m_valid_reg;
  reg                 m_first_reg;
  reg                 m_last_reg;
  reg                 m_sat_reg;
  reg [COMPLEX_W-1:0] m_sample_reg;

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      m_valid_reg <= 1'b0;
      m_first_reg <= 1'b0;
      m_last_reg  <= 1'b0;
      m_sat_reg   <= 1'b0;
    end else begin
      m_valid_reg <= issue;
      m_first_reg <= issue_first;
      m_last_reg  <= issue_last;
      m_sat_reg   <= issue_last & sat_reg;
    end
  end

  always @(posedge clk) begin
    if (issue) begin
      m_sample_reg <= butterfly ? {sum_re_clip[DATA_W-1:0], sum_im_clip[DATA_W-1:0]} : delay_out;
    end
  end

  assign m_valid = m_valid_reg;
  assign m_first = m_first_reg;
  assign m_last = m_last_reg;
  assign m_re = m_sample_reg[COMPLEX_W-1:DATA_W];
  assign m_im = m_sample_reg[DATA_W-1:0];
  assign m_sat = m_sat_reg;
  assign m_schedule = schedule_reg;

endmodule
