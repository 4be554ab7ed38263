module sacq_detector_checker (
    clk,
    rst_n,
    flush,
    busy,
    s_valid,
    s_first,
    s_last,
    s_index,
    s_re,
    s_im,
    s_tag,
    frame_tag,
    take,
    power_valid,
    power_block0,
    power,
    buffer_rdata,
    final_cell,
    sum_base,
    cell_value,
    read_valid,
    read_half,
    write_valid,
    write_half,
    skid_valid,
    list_valid,
    list_value,
    m_row_valid,
    m_row_peak,
    m_row_lag,
    m_row_second,
    m_row_second_lag
);

  `include "sacq_defs.vh"

  input wire clk;
  input wire rst_n;
  input wire flush;
  input wire busy;
  input wire s_valid;
  input wire s_first;
  input wire s_last;
  input wire [FFT_LOG2-1:0] s_index;
  input wire [DATA_W-1:0] s_re;
  input wire [DATA_W-1:0] s_im;
  input wire [TAG_W-1:0] s_tag;
  input wire [TAG_W-1:0] frame_tag;
  input wire take;
  input wire power_valid;
  input wire power_block0;
  input wire [POWER_W-1:0] power;
  input wire [ROW_W-1:0] buffer_rdata;
  input wire final_cell;
  input wire [ROW_SUM_W-1:0] sum_base;
  input wire [ROW_W-1:0] cell_value;
  input wire read_valid;
  input wire read_half;
  input wire write_valid;
  input wire write_half;
  input wire [1:0] skid_valid;
  input wire list_valid;
  input wire [TOP_LIST*ROW_W-1:0] list_value;
  input wire m_row_valid;
  input wire [ROW_W-1:0] m_row_peak;
  input wire [FFT_LOG2-1:0] m_row_lag;
  input wire [ROW_W-1:0] m_row_second;
  input wire [FFT_LOG2-1:0] m_row_second_lag;

  localparam BLOCK_W = TAG_ROW_LSB - TAG_BLOCK_LSB;
  localparam integer LAST_INDEX = FFT_N - 1;

  // frame timing
  a_first_at_zero :
  assert property (@(posedge clk) disable iff (!rst_n) s_valid && s_first |-> s_index == 0)
  else $error("detector frame starts at index %0d", s_index);

  a_last_at_end :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_valid && s_last |-> s_index == FFT_LOG2'(LAST_INDEX))
  else $error("detector frame ends at index %0d", s_index);

  a_frame_contiguous :
  assert property (@(posedge clk) disable iff (!rst_n || flush) s_valid && !s_first |-> $past(
      s_valid
  ) && !$past(
      s_last
  ) && s_index == $past(
      s_index
  ) + 1'b1)
  else $error("detector frame has a gap or a jump at index %0d", s_index);

  a_frame_complete :
  assert property (@(posedge clk) disable iff (!rst_n || flush)
      s_valid && !s_last |=> s_valid && !s_first)
  else $error("detector frame stopped before its last sample");

  a_controls_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown({s_valid, flush}))
  else $error("detector input controls unknown");

  // block order within a row
  logic                   row_open;
  logic [    BLOCK_W-1:0] row_block;
  logic [ROW_INDEX_W-1:0] row_index;
  wire  [    BLOCK_W-1:0] tag_block = frame_tag[TAG_BLOCK_LSB+:BLOCK_W];
  wire  [ROW_INDEX_W-1:0] tag_row = frame_tag[TAG_ROW_LSB+:ROW_INDEX_W];
  wire                    frame_start = take && s_first;

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      row_open <= 1'b0;
    end else if (frame_start) begin
      row_open  <= !frame_tag[TAG_LAST_BLOCK];
      row_block <= tag_block;
      row_index <= tag_row;
    end
  end

  a_block_zero_opens :
  assert property (@(posedge clk) disable iff (!rst_n || flush)
      frame_start && tag_block == 0 |-> !row_open)
  else $error("detector row %0d starts before the previous row ended", tag_row);

  a_block_in_order :
  assert property (@(posedge clk) disable iff (!rst_n || flush)
      frame_start && tag_block != 0 |-> row_open && tag_block == row_block + 1'b1 && tag_row == row_index)
  else $error("detector block %0d of row %0d out of order", tag_block, tag_row);

  // row buffer
  a_cell_no_wrap :
  assert property (@(posedge clk) disable iff (!rst_n || flush)
      power_valid && !power_block0 |-> (ROW_W + 1)'(buffer_rdata) + (ROW_W + 1)'(power) < (1 << ROW_W))
  else $error("detector cell wraps");

  a_skid_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n || flush)
      !(write_valid && skid_valid[write_half] && read_valid && read_half == write_half))
  else $error("detector row buffer skid overflow");

  a_skid_drains :
  assert property (@(posedge clk) disable iff (!rst_n || flush) skid_valid[0] |=> !skid_valid[0])
  else $error("detector row buffer skid 0 held twice");

  a_skid_drains_1 :
  assert property (@(posedge clk) disable iff (!rst_n || flush) skid_valid[1] |=> !skid_valid[1])
  else $error("detector row buffer skid 1 held twice");

  // sum and list
  a_sum_no_wrap :
  assert property (@(posedge clk) disable iff (!rst_n || flush)
      final_cell |-> (ROW_SUM_W + 1)'(sum_base) + (ROW_SUM_W + 1)'(cell_value) < (ROW_SUM_W + 1)'(1) << ROW_SUM_W)
  else $error("detector row sum wraps");

  function automatic logic list_sorted(input logic [TOP_LIST*ROW_W-1:0] values);
    list_sorted = 1'b1;
    for (int entry = 1; entry < TOP_LIST; entry++) begin
      if (values[entry*ROW_W+:ROW_W] > values[(entry-1)*ROW_W+:ROW_W]) begin
        list_sorted = 1'b0;
      end
    end
  endfunction

  a_list_sorted :
  assert property (@(posedge clk) disable iff (!rst_n || flush) list_valid |-> list_sorted(
      list_value
  ))
  else $error("detector top list not sorted");

  // row result
  wire [FFT_LOG2-1:0] lag_distance = m_row_second_lag - m_row_lag;

  a_row_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) m_row_valid |=> !m_row_valid)
  else $error("detector row result longer than one cycle");

  a_second_outside :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_row_valid |-> 32'(lag_distance) > PEAK_EXCLUDE && 32'(lag_distance) < FFT_N - PEAK_EXCLUDE)
  else
    $error("detector second peak at lag %0d inside the window of %0d", m_row_second_lag, m_row_lag);

  a_second_below_peak :
  assert property (@(posedge clk) disable iff (!rst_n) m_row_valid |-> m_row_second <= m_row_peak)
  else $error("detector second peak above the peak");

  // Operands hold outside their transfers, the transform output outside an
  // inverse sample.
  localparam integer SAMPLE_INPUTS_W = 2 + FFT_LOG2 + 2 * DATA_W + TAG_W;

  wire [SAMPLE_INPUTS_W-1:0] sample_inputs = {s_first, s_last, s_index, s_re, s_im, s_tag};
  logic hold_armed;

  // An input that is not held fails in every idle cycle, so only the first
  // hold failure is printed.
  /* verilator lint_off PROCASSINIT */
  int unsigned hold_failures = 0;
  /* verilator lint_on PROCASSINIT */
  logic [SAMPLE_INPUTS_W-1:0] sample_inputs_past;

  always @(posedge clk) begin
    hold_armed         <= rst_n && !flush;
    sample_inputs_past <= sample_inputs;
  end

  a_hold_sample :
  assert property (@(posedge clk) disable iff (!rst_n || flush)
      hold_armed && !s_valid |-> sample_inputs === sample_inputs_past)
  else begin
    if (hold_failures == 0) begin
      $error("transform output moved without an inverse sample");
    end
    hold_failures++;
  end

  // flush
  a_flush_idle :
  assert property (@(posedge clk) disable iff (!rst_n) flush |=> !busy)
  else $error("detector busy after a flush");

  final begin
    if (hold_failures > 1) begin
      $display("%m: %0d input hold failures", hold_failures);
    end
  end

endmodule

bind sacq_detector sacq_detector_checker u_detector_checker (
    .clk             (clk),
    .rst_n           (rst_n),
    .flush           (flush),
    .busy            (busy),
    .s_valid         (s_valid),
    .s_first         (s_first),
    .s_last          (s_last),
    .s_index         (s_index),
    .s_re            (s_re),
    .s_im            (s_im),
    .s_tag           (s_tag),
    .frame_tag       (frame_tag),
    .take            (take),
    .power_valid     (power_valid_reg),
    .power_block0    (power_block0_reg),
    .power           (power_reg),
    .buffer_rdata    (buffer_rdata),
    .final_cell      (final_cell),
    .sum_base        (sum_base),
    .cell_value      (cell_reg),
    .read_valid      (buffer_read),
    .read_half       (in_index_reg[0]),
    .write_valid     (buffer_write),
    .write_half      (power_index_reg[0]),
    .skid_valid      (u_row_buffer.skid_valid_reg),
    .list_valid      (list_valid),
    .list_value      (list_value),
    .m_row_valid     (m_row_valid),
    .m_row_peak      (m_row_peak),
    .m_row_lag       (m_row_lag),
    .m_row_second    (m_row_second),
    .m_row_second_lag(m_row_second_lag)
);
