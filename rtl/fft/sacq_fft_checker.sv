module sacq_fft_checker #(
    parameter LATENCY = 2095,
    parameter FRAME   = 2048,
    parameter TAG_W   = 19,
    parameter INDEX_W = 11,
    parameter DATA_W  = 16
) (
    input wire               clk,
    input wire               rst_n,
    input wire               flush,
    input wire               sleep,
    input wire               awake,
    input wire               busy,
    input wire               s_valid,
    input wire               s_first,
    input wire [  TAG_W-1:0] s_tag,
    input wire               s_inverse,
    input wire [ DATA_W-1:0] in_re,
    input wire [ DATA_W-1:0] in_im,
    input wire               m_valid,
    input wire               m_first,
    input wire               m_last,
    input wire [INDEX_W-1:0] m_index,
    input wire [ DATA_W-1:0] m_re,
    input wire [ DATA_W-1:0] m_im,
    input wire [  TAG_W-1:0] m_tag,
    input wire               m_inverse,
    input wire               m_sat,
    input wire               descriptor_ready
);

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
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(m_valid))
  else $error("fft m_valid unknown");

  a_m_fields_known :
  assert property (@(posedge clk) disable iff (!rst_n) m_valid |-> !$isunknown(
      {m_first, m_last, m_index, m_re, m_im, m_tag, m_inverse, m_sat}
  ))
  else $error("fft output fields unknown while m_valid");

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
  else $error("fft m_tag or m_inverse changed inside a frame");

  a_sat_with_last :
  assert property (@(posedge clk) disable iff (!rst_n) m_sat |-> m_valid && m_last)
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

endmodule

bind sacq_fft sacq_fft_checker #(
    .LATENCY(FFT_LATENCY),
    .FRAME  (FFT_N),
    .TAG_W  (TAG_W),
    .INDEX_W(FFT_LOG2),
    .DATA_W (DATA_W)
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
    .in_re           (in_re_reg),
    .in_im           (in_im_reg),
    .m_valid         (m_valid),
    .m_first         (m_first),
    .m_last          (m_last),
    .m_index         (m_index),
    .m_re            (m_re),
    .m_im            (m_im),
    .m_tag           (m_tag),
    .m_inverse       (m_inverse),
    .m_sat           (m_sat),
    .descriptor_ready(descriptor_ready)
);
