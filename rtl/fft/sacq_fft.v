module sacq_fft (
    clk,
    rst_n,
    flush,
    sleep,
    awake,
    busy,
    s_valid,
    s_first,
    s_re,
    s_im,
    s_tag,
    s_inverse,
    s_schedule,
    m_valid,
    m_first,
    m_last,
    m_index,
    m_re,
    m_im,
    m_tag,
    m_inverse,
    m_sat
);

  `include "sacq_defs.vh"

  input wire clk;
  input wire rst_n;
  input wire flush;
  input wire sleep;
  output wire awake;
  output wire busy;
  input wire s_valid;
  input wire s_first;
  input wire [DATA_W-1:0] s_re;
  input wire [DATA_W-1:0] s_im;
  input wire [TAG_W-1:0] s_tag;
  input wire s_inverse;
  input wire [SCHEDULE_W-1:0] s_schedule;
  output wire m_valid;
  output wire m_first;
  output wire m_last;
  output wire [FFT_LOG2-1:0] m_index;
  output wire [DATA_W-1:0] m_re;
  output wire [DATA_W-1:0] m_im;
  output wire [TAG_W-1:0] m_tag;
  output wire m_inverse;
  output wire m_sat;

  // latency from the first input sample to the first output sample
  localparam integer PAIRS = 5;
  localparam integer INPUT_LATENCY = 1;
  localparam integer BUTTERFLY_LATENCY = 1;
  localparam integer TWIDDLE_LATENCY = 7;
  localparam integer OUTPUT_LATENCY = 1;
  localparam integer PIPELINE_LATENCY = INPUT_LATENCY + (FFT_N - 1) +
      FFT_LOG2 * BUTTERFLY_LATENCY + PAIRS * TWIDDLE_LATENCY + OUTPUT_LATENCY;

  localparam integer INDEX_W = FFT_LOG2;
  localparam integer DESCRIPTOR_W = TAG_W + 1;
  localparam integer DESCRIPTOR_DEPTH = 2;
  localparam integer DESCRIPTOR_LEVEL_W = $clog2(DESCRIPTOR_DEPTH + 1);
  localparam integer OCCUPANCY_W = $clog2(PIPELINE_LATENCY + 2);
  localparam integer FIRST_SPAN = FFT_N / 2;

  wire                  accept = s_valid & ~flush;

  // input register, re and im swapped for inverse frames
  reg                   in_valid_reg;
  reg                   in_first_reg;
  reg                   in_inverse_reg;
  reg  [SCHEDULE_W-1:0] in_schedule_reg;
  reg  [    DATA_W-1:0] in_re_reg;
  reg  [    DATA_W-1:0] in_im_reg;

  wire                  in_swap = s_first ? s_inverse : in_inverse_reg;

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      in_valid_reg <= 1'b0;
      in_first_reg <= 1'b0;
    end else begin
      in_valid_reg <= s_valid;
      in_first_reg <= s_valid & s_first;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      in_inverse_reg  <= 1'b0;
      in_schedule_reg <= {SCHEDULE_W{1'b0}};
    end else if (accept && s_first) begin
      in_inverse_reg  <= s_inverse;
      in_schedule_reg <= s_schedule;
    end
  end

  always @(posedge clk) begin
    if (accept) begin
      in_re_reg <= in_swap ? s_im : s_re;
      in_im_reg <= in_swap ? s_re : s_im;
    end
  end

  // Samples inside, from the input register to the output register. The
  // pipeline advances in every cycle in which this is not zero.
  reg [OCCUPANCY_W-1:0] occupancy_reg;
  reg [OCCUPANCY_W-1:0] occupancy_next;
  reg                   busy_reg;
  reg                   m_valid_reg;

  always @(*) begin
    case ({
      accept, m_valid_reg
    })
      2'b10:   occupancy_next = occupancy_reg + 1'b1;
      2'b01:   occupancy_next = occupancy_reg - 1'b1;
      default: occupancy_next = occupancy_reg;
    endcase
  end

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      occupancy_reg <= {OCCUPANCY_W{1'b0}};
      busy_reg <= 1'b0;
    end else begin
      occupancy_reg <= occupancy_next;
      busy_reg <= (occupancy_next != {OCCUPANCY_W{1'b0}});
    end
  end

  wire                          advance = busy_reg;

  // descriptors wait here from the first input sample to the first output sample
  wire                          head_valid;
  wire [      DESCRIPTOR_W-1:0] head_descriptor;
  wire                          descriptor_ready;
  wire [DESCRIPTOR_LEVEL_W-1:0] descriptor_level;
  wire                          pop;

  sacq_fifo #(
      .WIDTH(DESCRIPTOR_W),
      .DEPTH(DESCRIPTOR_DEPTH)
  ) u_descriptors (
      .clk    (clk),
      .rst_n  (rst_n),
      .flush  (flush),
      .s_valid(accept & s_first),
      .s_ready(descriptor_ready),
      .s_data ({s_tag, s_inverse}),
      .m_valid(head_valid),
      .m_ready(pop),
      .m_data (head_descriptor),
      .level  (descriptor_level)
  );

  wire [     TAG_W-1:0] head_tag = head_descriptor[DESCRIPTOR_W-1:1];
  wire                  head_inverse = head_descriptor[0];

  // stage pairs
  wire [       PAIRS:0] chain_valid;
  wire [       PAIRS:0] chain_first;
  wire [       PAIRS:0] chain_last;
  wire [       PAIRS:0] chain_sat;
  wire [    DATA_W-1:0] chain_re                                     [0:PAIRS];
  wire [    DATA_W-1:0] chain_im                                     [0:PAIRS];
  wire [SCHEDULE_W-1:0] chain_schedule                               [0:PAIRS];
  wire [     PAIRS-1:0] pair_awake;

  assign chain_valid[0] = in_valid_reg;
  assign chain_first[0] = in_first_reg;
  assign chain_last[0] = 1'b0;
  assign chain_sat[0] = 1'b0;
  assign chain_re[0] = in_re_reg;
  assign chain_im[0] = in_im_reg;
  assign chain_schedule[0] = in_schedule_reg;

  genvar pair;
  generate
    for (pair = 0; pair < PAIRS; pair = pair + 1) begin : g_pair
      sacq_fft_r22 #(
          .SPAN (FIRST_SPAN >> (2 * pair)),
          .STAGE(2 * pair)
      ) u_pair (
          .clk       (clk),
          .rst_n     (rst_n),
          .flush     (flush),
          .advance   (advance),
          .sleep     (sleep),
          .awake     (pair_awake[pair]),
          .s_valid   (chain_valid[pair]),
          .s_first   (chain_first[pair]),
          .s_last    (chain_last[pair]),
          .s_re      (chain_re[pair]),
          .s_im      (chain_im[pair]),
          .s_sat     (chain_sat[pair]),
          .s_schedule(chain_schedule[pair]),
          .m_valid   (chain_valid[pair+1]),
          .m_first   (chain_first[pair+1]),
          .m_last    (chain_last[pair+1]),
          .m_re      (chain_re[pair+1]),
          .m_im      (chain_im[pair+1]),
          .m_sat     (chain_sat[pair+1]),
          .m_schedule(chain_schedule[pair+1])
      );
    end
  endgenerate

  // final radix-2 stage
  wire                  last_awake;
  wire                  last_valid;
  wire                  last_first;
  wire                  last_last;
  wire [    DATA_W-1:0] last_re;
  wire [    DATA_W-1:0] last_im;
  wire                  last_sat;
  wire [SCHEDULE_W-1:0] last_schedule;

  sacq_fft_bf #(
      .SPAN  (1),
      .STAGE (FFT_LOG2 - 1),
      .ROTATE(0)
  ) u_last (
      .clk       (clk),
      .rst_n     (rst_n),
      .flush     (flush),
      .advance   (advance),
      .sleep     (sleep),
      .awake     (last_awake),
      .s_valid   (chain_valid[PAIRS]),
      .s_first   (chain_first[PAIRS]),
      .s_last    (chain_last[PAIRS]),
      .s_re      (chain_re[PAIRS]),
      .s_im      (chain_im[PAIRS]),
      .s_sat     (chain_sat[PAIRS]),
      .s_schedule(chain_schedule[PAIRS]),
      .m_valid   (last_valid),
      .m_first   (last_first),
      .m_last    (last_last),
      .m_re      (last_re),
      .m_im      (last_im),
      .m_sat     (last_sat),
      .m_schedule(last_schedule)
  );

  // output register, re and im swapped back for inverse frames
  reg               m_first_reg;
  reg               m_last_reg;
  reg               m_sat_reg;
  reg [INDEX_W-1:0] m_index_reg;
  reg [  TAG_W-1:0] m_tag_reg;
  reg               m_inverse_reg;
  reg [ DATA_W-1:0] m_re_reg;
  reg [ DATA_W-1:0] m_im_reg;

  assign pop = last_valid & last_first;

  wire out_swap = last_first ? head_inverse : m_inverse_reg;

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      m_valid_reg   <= 1'b0;
      m_first_reg   <= 1'b0;
      m_last_reg    <= 1'b0;
      m_sat_reg     <= 1'b0;
      m_index_reg   <= {INDEX_W{1'b0}};
      m_tag_reg     <= {TAG_W{1'b0}};
      m_inverse_reg <= 1'b0;
    end else begin
      m_valid_reg <= last_valid;
      m_first_reg <= last_valid & last_first;
      m_last_reg  <= last_valid & last_last;
      m_sat_reg   <= last_valid & last_last & last_sat;
      if (last_valid) begin
        m_index_reg <= last_first ? {INDEX_W{1'b0}} : m_index_reg + 1'b1;
      end
      if (pop) begin
        m_tag_reg     <= head_tag;
        m_inverse_reg <= head_inverse;
      end
    end
  end

  always @(posedge clk) begin
    if (last_valid) begin
      m_re_reg <= out_swap ? last_im : last_re;
      m_im_reg <= out_swap ? last_re : last_im;
    end
  end

  // fifo status for the checker, and the schedule past the last stage
  /* verilator lint_off UNUSEDSIGNAL */
  wire unused_status = head_valid | descriptor_ready | (|descriptor_level) | (|last_schedule);
  /* verilator lint_on UNUSEDSIGNAL */

  assign awake = (&pair_awake) & last_awake;
  assign busy = busy_reg;
  assign m_valid = m_valid_reg;
  assign m_first = m_first_reg;
  assign m_last = m_last_reg;
  assign m_index = m_index_reg;
  assign m_re = m_re_reg;
  assign m_im = m_im_reg;
  assign m_tag = m_tag_reg;
  assign m_inverse = m_inverse_reg;
  assign m_sat = m_sat_reg;

endmodule
