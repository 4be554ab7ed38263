module sacq_fft_checker #(
    parameter LATENCY = 2095,
    parameter FRAME = 2048,
    parameter TAG_W = 19,
    parameter INDEX_W = 11,
    parameter DATA_W = 16,
    parameter SCHEDULE_W = 11
) (
    input wire                  clk,
    input wire                  rst_n,
    input wire                  flush,
    input wire                  sleep,
    input wire                  awake,
    input wire                  busy,
    input wire                  s_valid,
    input wire                  s_first,
    input wire [     TAG_W-1:0] s_tag,
    input wire                  s_inverse,
    input wire [    DATA_W-1:0] s_re,
    input wire [    DATA_W-1:0] s_im,
    input wire [SCHEDULE_W-1:0] s_schedule,
    input wire [    DATA_W-1:0] in_re,
    input wire [    DATA_W-1:0] in_im,
    input wire                  m_forward_valid,
    input wire                  m_forward_first,
    input wire                  m_forward_last,
    input wire [   INDEX_W-1:0] m_forward_index,
    input wire [    DATA_W-1:0] m_forward_re,
    input wire [    DATA_W-1:0] m_forward_im,
    input wire [     TAG_W-1:0] m_forward_tag,
    input wire                  m_forward_sat,
    input wire                  m_inverse_valid,
    input wire                  m_inverse_first,
    input wire                  m_inverse_last,
    input wire [   INDEX_W-1:0] m_inverse_index,
    input wire [    DATA_W-1:0] m_inverse_re,
    input wire [    DATA_W-1:0] m_inverse_im,
    input wire [     TAG_W-1:0] m_inverse_tag,
    input wire                  m_inverse_sat,
    input wire                  descriptor_ready
);

  // Both sets seen as one output, the set telling the direction. The
  // pipeline delivers frames in order, so one queue serves both.
  wire               m_valid = m_forward_valid || m_inverse_valid;
  wire               m_inverse = m_inverse_valid;
  wire               m_first = m_inverse_valid ? m_inverse_first : m_forward_first;
  wire               m_last = m_inverse_valid ? m_inverse_last : m_forward_last;
  wire [INDEX_W-1:0] m_index = m_inverse_valid ? m_inverse_index : m_forward_index;
  wire [ DATA_W-1:0] m_re = m_inverse_valid ? m_inverse_re : m_forward_re;
  wire [ DATA_W-1:0] m_im = m_inverse_valid ? m_inverse_im : m_forward_im;
  wire [  TAG_W-1:0] m_tag = m_inverse_valid ? m_inverse_tag : m_forward_tag;
  wire               m_sat = m_inverse_valid ? m_inverse_sat : m_forward_sat;

  typedef struct {
    logic [TAG_W-1:0] tag;
    logic             inverse;
    longint           entry;
  } frame_t;

  frame_t frames       [$];
  longint cycle;
  int     in_position;
  int     out_position;

  task automatic check_head(input frame_t head);
    if (cycle != head.entry + LATENCY) begin
      $error("fft output frame after %0d cycles, expected %0d", cycle - head.entry, LATENCY);
    end
    if (m_tag !== head.tag || m_inverse !== head.inverse) begin
      $error("fft output frame tag %h inverse %b, expected %h %b", m_tag, m_inverse, head.tag,
             head.inverse);
    end
  endtask

  // Frame bookkeeping. A flush drops every frame, including one being
  // entered or delivered in the same cycle.
  always @(posedge clk) begin
    if (!rst_n || flush) begin
      frames.delete();
      in_position  <= 0;
      out_position <= 0;
    end else begin
      if (s_valid) begin
        if (in_position == 0 && !s_first) begin
          $error("fft input sample outside a frame");
        end
        if (in_position != 0 && s_first) begin
          $error("fft input frame restarted at sample %0d", in_position);
        end
        if (s_first) begin
          frames.push_back('{tag: s_tag, inverse: s_inverse, entry: cycle});
        end
        in_position <= (in_position + 1) % FRAME;
      end else if (in_position != 0) begin
        $error("fft input frame broken at sample %0d", in_position);
        in_position <= 0;
      end

      if (frames.size() > 0 && cycle == frames[0].entry + LATENCY) begin
        if (!(m_valid && m_first)) begin
          $error("fft output frame missing %0d cycles after its input", LATENCY);
        end
      end

      if (m_valid) begin
        if (m_first) begin
          if (out_position != 0) begin
            $error("fft output frame restarted at sample %0d", out_position);
          end
          if (frames.size() == 0) begin
            $error("fft output frame without an input frame");
          end else begin
            check_head(frames.pop_front());
          end
        end else if (out_position == 0) begin
          $error("fft output sample outside a frame");
        end
        if (int'(m_index) != (m_first ? 0 : out_position)) begin
          $error("fft m_index %0d at output sample %0d", m_index, out_position);
        end
        if (m_last != (int'(m_index) == FRAME - 1)) begin
          $error("fft m_last %b at m_index %0d", m_last, m_index);
        end
        out_position <= m_last ? 0 : (m_first ? 1 : out_position + 1);
      end else if (out_position != 0) begin
        $error("fft output frame broken at sample %0d", out_position);
        out_position <= 0;
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      cycle <= 0;
    end else begin
      cycle <= cycle + 1;
    end
  end

  // outputs known while valid
  a_m_valid_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {m_forward_valid, m_inverse_valid}
  ))
  else $error("fft output valid unknown");

  a_one_direction :
  assert property (@(posedge clk) disable iff (!rst_n) !(m_forward_valid && m_inverse_valid))
  else $error("fft forward and inverse outputs valid together");

  a_m_fields_known :
  assert property (@(posedge clk) disable iff (!rst_n) m_valid |-> !$isunknown(
      {m_first, m_last, m_index, m_re, m_im, m_tag, m_sat}
  ))
  else $error("fft output fields unknown while valid");

  a_busy_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(busy))
  else $error("fft busy unknown");

  // Disable iff reads the current value of flush, which a one-cycle flush has
  // already dropped when a consequent is checked, so flush is sampled in the
  // antecedents instead.

  // descriptor held through the output frame
  a_descriptor_held :
  assert property (@(posedge clk) disable iff (!rst_n) !flush && m_valid && !m_last |=> $stable(
      {m_tag, m_inverse}
  ))
  else $error("fft m_tag or the direction changed inside a frame");

  a_sat_with_last :
  assert property (@(posedge clk) disable iff (!rst_n) m_valid && m_sat |-> m_last)
  else $error("fft m_sat outside m_last");

  // descriptor queue never refuses a frame
  a_descriptor_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      !flush && s_valid && s_first |-> descriptor_ready)
  else $error("fft descriptor queue full at a frame start");

  // busy covers every valid sample
  a_busy_output :
  assert property (@(posedge clk) disable iff (!rst_n) m_valid |-> busy)
  else $error("fft m_valid while not busy");

  a_busy_after_input :
  assert property (@(posedge clk) disable iff (!rst_n) !flush && s_valid |=> busy)
  else $error("fft not busy after an input sample");

  a_flush_idle :
  assert property (@(posedge clk) disable iff (!rst_n) flush |=> !busy && !m_valid)
  else $error("fft still busy after flush");

  // the input register loads only with an accepted sample
  a_input_held :
  assert property (@(posedge clk) disable iff (!rst_n) !$past(
      s_valid && !flush
  ) |-> $stable(
      {in_re, in_im}
  ))
  else $error("fft input register changed without an input sample");

  // the delay line RAMs must be awake while a frame is inside
  a_awake_in_use :
  assert property (@(posedge clk) disable iff (!rst_n)
      !flush && (s_valid || busy) |-> awake && !sleep)
  else $error("fft used while its RAMs are not awake");

  // Operands hold outside their transfers: the input outside an input
  // sample, and each output set outside its own samples.
  localparam integer INPUT_W = 2 + 2 * DATA_W + TAG_W + SCHEDULE_W;
  localparam integer OUTPUT_W = 3 + INDEX_W + 2 * DATA_W + TAG_W;

  wire [INPUT_W-1:0] input_fields = {s_first, s_re, s_im, s_tag, s_inverse, s_schedule};
  wire [OUTPUT_W-1:0] forward_fields = {
    m_forward_first,
    m_forward_last,
    m_forward_index,
    m_forward_re,
    m_forward_im,
    m_forward_tag,
    m_forward_sat
  };
  wire [OUTPUT_W-1:0] inverse_fields = {
    m_inverse_first,
    m_inverse_last,
    m_inverse_index,
    m_inverse_re,
    m_inverse_im,
    m_inverse_tag,
    m_inverse_sat
  };

  logic hold_armed;
  logic [INPUT_W-1:0] input_fields_past;
  logic [OUTPUT_W-1:0] forward_fields_past;
  logic [OUTPUT_W-1:0] inverse_fields_past;

  // An operand that is not held fails in every idle cycle, so only the first
  // failure of each property is printed.
  /* verilator lint_off PROCASSINIT */
  int unsigned input_failures = 0;
  int unsigned forward_failures = 0;
  int unsigned inverse_failures = 0;
  /* verilator lint_on PROCASSINIT */

  always @(posedge clk) begin
    hold_armed          <= rst_n && !flush;
    input_fields_past   <= input_fields;
    forward_fields_past <= forward_fields;
    inverse_fields_past <= inverse_fields;
  end

  a_hold_input :
  assert property (@(posedge clk) disable iff (!rst_n || flush)
      hold_armed && !s_valid |-> input_fields === input_fields_past)
  else begin
    if (input_failures == 0) begin
      $error("fft input moved without an input sample");
    end
    input_failures++;
  end

  a_hold_forward :
  assert property (@(posedge clk) disable iff (!rst_n || flush)
      hold_armed && !m_forward_valid |-> forward_fields === forward_fields_past)
  else begin
    if (forward_failures == 0) begin
      $error("fft forward output moved without a forward sample");
    end
    forward_failures++;
  end

  a_hold_inverse :
  assert property (@(posedge clk) disable iff (!rst_n || flush)
      hold_armed && !m_inverse_valid |-> inverse_fields === inverse_fields_past)
  else begin
    if (inverse_failures == 0) begin
      $error("fft inverse output moved without an inverse sample");
    end
    inverse_failures++;
  end

  final begin
    if (input_failures + forward_failures + inverse_failures > 1) begin
      $display("%m: %0d input, %0d forward and %0d inverse hold failures", input_failures,
               forward_failures, inverse_failures);
    end
  end

endmodule

bind sacq_fft sacq_fft_checker #(
    .LATENCY   (FFT_LATENCY),
    .FRAME     (FFT_N),
    .TAG_W     (TAG_W),
    .INDEX_W   (FFT_LOG2),
    .DATA_W    (DATA_W),
    .SCHEDULE_W(SCHEDULE_W)
) u_fft_checker (
    .clk             (clk),
    .rst_n           (rst_n),
    .flush           (flush),
    .sleep           (sleep),
    .awake           (awake),
    .busy            (busy),
    .s_valid         (s_valid),
    .s_first         (s_first),
    .s_tag           (s_tag),
    .s_inverse       (s_inverse),
    .s_re            (s_re),
    .s_im            (s_im),
    .s_schedule      (s_schedule),
    .in_re           (in_re_reg),
    .in_im           (in_im_reg),
    .m_forward_valid (m_forward_valid),
    .m_forward_first (m_forward_first),
    .m_forward_last  (m_forward_last),
    .m_forward_index (m_forward_index),
    .m_forward_re    (m_forward_re),
    .m_forward_im    (m_forward_im),
    .m_forward_tag   (m_forward_tag),
    .m_forward_sat   (m_forward_sat),
    .m_inverse_valid (m_inverse_valid),
    .m_inverse_first (m_inverse_first),
    .m_inverse_last  (m_inverse_last),
    .m_inverse_index (m_inverse_index),
    .m_inverse_re    (m_inverse_re),
    .m_inverse_im    (m_inverse_im),
    .m_inverse_tag   (m_inverse_tag),
    .m_inverse_sat   (m_inverse_sat),
    .descriptor_ready(descriptor_ready)
);
