module sacq_fft (
    input  wire        clk,
    input  wire        rst_n,
    input  wire        flush,
    input  wire        sleep,
    output wire        awake,
    output wire        busy,
    input  wire        s_valid,
    input  wire        s_first,
    input  wire [15:0] s_re,
    input  wire [15:0] s_im,
    input  wire [18:0] s_tag,
    input  wire        s_inverse,
    input  wire [10:0] s_schedule,
    output wire        m_forward_valid,
    output wire        m_forward_first,
    output wire        m_forward_last,
    output wire [10:0] m_forward_index,
    output wire [15:0] m_forward_re,
    output wire [15:0] m_forward_im,
    output wire [18:0] m_forward_tag,
    output wire        m_forward_sat,
    output wire        m_inverse_valid,
    output wire        m_inverse_first,
    output wire        m_inverse_last,
    output wire [10:0] m_inverse_index,
    output wire [15:0] m_inverse_re,
    output wire [15:0] m_inverse_im,
    output wire [18:0] m_inverse_tag,
    output wire        m_inverse_sat
);

  `include "sacq_defs.vh"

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
  reg  [OCCUPANCY_W-1:0] occupancy_reg;
  reg  [OCCUPANCY_W-1:0] occupancy_next;
  reg                    busy_reg;
  wire                   out_leave;

  always @(*) begin
    case ({
      accept, out_leave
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

  // A delay-line RAM loads its read register at the edge after a read, so
  // busy stays high for one edge after the pipeline stops.
  reg                           busy_tail_reg;

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      busy_tail_reg <= 1'b0;
    end else begin
      busy_tail_reg <= busy_reg;
    end
  end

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

  // Output registers, one set per direction. A set loads only with the
  // samples of its own frames, so the unit behind it sees its inputs hold
  // while frames of the other direction leave.
  localparam integer DIRECTIONS = 2;

  reg                           frame_inverse_reg;
  wire [        DIRECTIONS-1:0] out_valid;
  wire [        DIRECTIONS-1:0] out_first;
  wire [        DIRECTIONS-1:0] out_last;
  wire [        DIRECTIONS-1:0] out_sat;
  wire [DIRECTIONS*INDEX_W-1:0] out_index;
  wire [ DIRECTIONS*DATA_W-1:0] out_re;
  wire [ DIRECTIONS*DATA_W-1:0] out_im;
  wire [  DIRECTIONS*TAG_W-1:0] out_tag;

  assign pop = last_valid & last_first;

  wire last_inverse = last_first ? head_inverse : frame_inverse_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      frame_inverse_reg <= 1'b0;
    end else if (pop) begin
      frame_inverse_reg <= head_inverse;
    end
  end

  genvar direction;
  generate
    for (direction = 0; direction < DIRECTIONS; direction = direction + 1) begin : g_output
      localparam INVERSE = (direction == 1);

      wire               load = last_valid && (last_inverse == INVERSE);
      reg                valid_reg;
      reg                first_reg;
      reg                last_reg;
      reg                sat_reg;
      reg  [INDEX_W-1:0] index_reg;
      reg  [  TAG_W-1:0] tag_reg;
      reg  [ DATA_W-1:0] re_reg;
      reg  [ DATA_W-1:0] im_reg;

      always @(posedge clk) begin
        if (!rst_n || flush) begin
          valid_reg <= 1'b0;
        end else begin
          valid_reg <= load;
        end
      end

      always @(posedge clk) begin
        if (!rst_n) begin
          first_reg <= 1'b0;
          last_reg  <= 1'b0;
          sat_reg   <= 1'b0;
          index_reg <= {INDEX_W{1'b0}};
          tag_reg   <= {TAG_W{1'b0}};
        end else if (load) begin
          first_reg <= last_first;
          last_reg  <= last_last;
          sat_reg   <= last_last & last_sat;
          index_reg <= last_first ? {INDEX_W{1'b0}} : index_reg + 1'b1;
          if (last_first) begin
            tag_reg <= head_tag;
          end
        end
      end

      // inverse frames went through with re and im swapped
      always @(posedge clk) begin
        if (load) begin
          re_reg <= INVERSE ? last_im : last_re;
          im_reg <= INVERSE ? last_re : last_im;
        end
      end

      assign out_valid[direction] = valid_reg;
      assign out_first[direction] = first_reg;
      assign out_last[direction] = last_reg;
      assign out_sat[direction] = sat_reg;
      assign out_index[direction*INDEX_W+:INDEX_W] = index_reg;
      assign out_re[direction*DATA_W+:DATA_W] = re_reg;
      assign out_im[direction*DATA_W+:DATA_W] = im_reg;
      assign out_tag[direction*TAG_W+:TAG_W] = tag_reg;
    end
  endgenerate

  assign out_leave = |out_valid;

  // fifo status for the checker, and the schedule past the last stage
  /* verilator lint_off UNUSEDSIGNAL */
  wire unused_status = head_valid | descriptor_ready | (|descriptor_level) | (|last_schedule);
  /* verilator lint_on UNUSEDSIGNAL */

  assign awake = (&pair_awake) & last_awake;
  assign busy = busy_reg || busy_tail_reg;
  assign m_forward_valid = out_valid[0];
  assign m_forward_first = out_first[0];
  assign m_forward_last = out_last[0];
  assign m_forward_sat = out_sat[0];
  assign m_forward_index = out_index[0+:INDEX_W];
  assign m_forward_re = out_re[0+:DATA_W];
  assign m_forward_im = out_im[0+:DATA_W];
  assign m_forward_tag = out_tag[0+:TAG_W];
  assign m_inverse_valid = out_valid[1];
  assign m_inverse_first = out_first[1];
  assign m_inverse_last = out_last[1];
  assign m_inverse_sat = out_sat[1];
  assign m_inverse_index = out_index[INDEX_W+:INDEX_W];
  assign m_inverse_re = out_re[DATA_W+:DATA_W];
  assign m_inverse_im = out_im[DATA_W+:DATA_W];
  assign m_inverse_tag = out_tag[TAG_W+:TAG_W];

endmodule
