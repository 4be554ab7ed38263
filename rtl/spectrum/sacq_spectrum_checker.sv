module sacq_spectrum_checker (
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
    bank_written,
    code_written,
    frame_start,
    frame_active,
    frame_block,
    frame_rotation,
    frame_prod_shift,
    frame_tag,
    frame_schedule,
    export_code,
    s_code_re,
    s_code_im,
    code_taken,
    m_valid,
    m_first,
    m_last,
    m_re,
    m_im,
    m_tag,
    m_inverse,
    m_schedule,
    m_sat,
    begin_read,
    read_run,
    read_last,
    signal_read,
    read_block,
    write_valid,
    write_code,
    write_block
);

  parameter BANKS = 4;
  parameter HAS_CODE = 1;

  `include "sacq_defs.vh"

  localparam integer TYPE_W = 2;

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
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [TAG_W-1:0] s_tag;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [BANKS-1:0] bank_written;
  input wire code_written;
  input wire frame_start;
  input wire frame_active;
  input wire [BLOCK_INDEX_W-1:0] frame_block;
  input wire [BIN_ROTATION_W-1:0] frame_rotation;
  input wire [SHIFT_W-1:0] frame_prod_shift;
  input wire [TAG_W-1:0] frame_tag;
  input wire [SCHEDULE_W-1:0] frame_schedule;
  input wire export_code;
  input wire [DATA_W-1:0] s_code_re;
  input wire [DATA_W-1:0] s_code_im;
  input wire code_taken;
  input wire m_valid;
  input wire m_first;
  input wire m_last;
  input wire [DATA_W-1:0] m_re;
  input wire [DATA_W-1:0] m_im;
  input wire [TAG_W-1:0] m_tag;
  input wire m_inverse;
  input wire [SCHEDULE_W-1:0] m_schedule;
  input wire m_sat;
  input wire begin_read;
  input wire read_run;
  input wire read_last;
  input wire signal_read;
  input wire [BLOCK_INDEX_W-1:0] read_block;
  input wire write_valid;
  input wire write_code;
  input wire [BLOCK_INDEX_W-1:0] write_block;

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n || flush);

  wire [TYPE_W-1:0] input_type = s_tag[TAG_TYPE_LSB+:TYPE_W];
  wire [BLOCK_INDEX_W-1:0] input_block = s_tag[TAG_BLOCK_LSB+:BLOCK_INDEX_W];
  /* verilator lint_off UNUSEDSIGNAL */
  wire [BANKS-1:0] block_flags = bank_written >> frame_block;
  /* verilator lint_on UNUSEDSIGNAL */
  wire block_written = block_flags[0];

  // forward frames
  a_signal_bank :
  assert property (s_valid && s_first && input_type == FRAME_SIGNAL |->
      32'(input_block) < BANKS)
  else $error("forward frame for a signal bank that does not exist");

  // single-port memories
  a_bank_port :
  assert property (!(write_valid && !write_code && signal_read && write_block == read_block))
  else $error("signal bank read and written in one cycle");

  a_code_port :
  assert property (HAS_CODE == 0 || !(write_valid && write_code && read_run))
  else $error("code spectrum read and written in one cycle");

  // inverse frame issue
  a_bank_ready :
  assert property (frame_start && frame_active |-> block_written)
  else $error("inverse frame started on a bank that is not written");

  a_code_ready :
  assert property (frame_start && HAS_CODE != 0 |-> code_written)
  else $error("inverse frame started before the code spectrum was written");

  a_begin_free :
  assert property (begin_read |-> !read_run || read_last)
  else $error("inverse frame started over a running frame");

  a_start_latency :
  assert property (frame_start && frame_active |-> ##SPECTRUM_LATENCY m_first)
  else $error("first sample not at SPECTRUM_LATENCY after the start");

  // output frame shape
  int unsigned position;

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      position <= 0;
    end else if (m_valid) begin
      position <= m_last ? 0 : position + 1;
    end
  end

  a_first_position :
  assert property (m_valid |-> (m_first == (position == 0)))
  else $error("m_first not on the first sample of a frame");

  a_last_position :
  assert property (m_valid |-> (m_last == (position == FFT_N - 1)))
  else $error("m_last not on sample 2047 of a frame");

  a_no_gap :
  assert property (m_valid && !m_last |=> m_valid)
  else $error("gap inside an output frame");

  a_marks_valid :
  assert property ((m_first || m_last) |-> m_valid)
  else $error("frame mark without m_valid");

  // outputs zero outside a frame
  a_idle_zero :
  assert property (!m_valid |-> ({m_re, m_im} == '0))
  else $error("sample outputs not zero outside a frame");

  a_inverse_mark :
  assert property (m_inverse == m_valid)
  else $error("m_inverse not on every sample of a frame");

  a_descriptor_zero :
  assert property (!m_valid |-> ({m_tag, m_schedule} == '0))
  else $error("descriptor outputs not zero outside a frame");

  a_descriptor_stable :
  assert property (m_valid && !m_first |-> $stable({m_tag, m_schedule}))
  else $error("descriptor changed inside a frame");

  a_sat_last :
  assert property (m_sat |-> m_last)
  else $error("m_sat outside the last sample");

  a_busy :
  assert property (!busy |-> !m_valid && !read_run)
  else $error("activity while busy is low");

  // Operands hold outside their transfers: the transform output outside a
  // forward sample, the frame fields outside a start, and on lane 1 the
  // code spectrum outside the cycle that registers it.
  localparam integer SAMPLE_INPUTS_W = 2 + FFT_LOG2 + 2 * DATA_W + TAG_W;
  localparam integer FRAME_INPUTS_W = 2 + BLOCK_INDEX_W + BIN_ROTATION_W + SHIFT_W + TAG_W + SCHEDULE_W;

  wire [SAMPLE_INPUTS_W-1:0] sample_inputs = {s_first, s_last, s_index, s_re, s_im, s_tag};
  wire [FRAME_INPUTS_W-1:0] frame_inputs = {frame_active, export_code, frame_block, frame_rotation,
      frame_prod_shift, frame_tag, frame_schedule};
  wire [2*DATA_W-1:0] code_inputs = {s_code_re, s_code_im};

  logic hold_armed;

  // An input that is not held fails in every idle cycle, so only the first
  // failure of each property is printed.
  /* verilator lint_off PROCASSINIT */
  int unsigned sample_failures = 0;
  int unsigned frame_failures = 0;
  int unsigned code_failures = 0;
  /* verilator lint_on PROCASSINIT */
  logic [SAMPLE_INPUTS_W-1:0] sample_inputs_past;
  logic [FRAME_INPUTS_W-1:0] frame_inputs_past;
  logic [2*DATA_W-1:0] code_inputs_past;

  always @(posedge clk) begin
    hold_armed         <= rst_n && !flush;
    sample_inputs_past <= sample_inputs;
    frame_inputs_past  <= frame_inputs;
    code_inputs_past   <= code_inputs;
  end

  a_hold_sample :
  assert property (hold_armed && !s_valid |-> sample_inputs === sample_inputs_past)
  else begin
    if (sample_failures == 0) begin
      $error("transform output moved without a forward sample");
    end
    sample_failures++;
  end

  a_hold_frame :
  assert property (hold_armed && !frame_start |-> frame_inputs === frame_inputs_past)
  else begin
    if (frame_failures == 0) begin
      $error("frame fields moved without a start");
    end
    frame_failures++;
  end

  a_hold_code :
  assert property (hold_armed && HAS_CODE == 0 && !code_taken |-> code_inputs === code_inputs_past)
  else begin
    if (code_failures == 0) begin
      $error("code spectrum input moved outside its read");
    end
    code_failures++;
  end

  final begin
    if (sample_failures + frame_failures + code_failures > 1) begin
      $display("%m: %0d sample, %0d frame and %0d code hold failures", sample_failures,
               frame_failures, code_failures);
    end
  end

endmodule

bind sacq_spectrum sacq_spectrum_checker #(
    .BANKS   (BANKS),
    .HAS_CODE(HAS_CODE)
) u_spectrum_checker (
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
    .bank_written    (bank_written),
    .code_written    (code_written),
    .frame_start     (frame_start),
    .frame_active    (frame_active),
    .frame_block     (frame_block),
    .frame_rotation  (frame_rotation),
    .frame_prod_shift(frame_prod_shift),
    .frame_tag       (frame_tag),
    .frame_schedule  (frame_schedule),
    .export_code     (export_code),
    .s_code_re       (s_code_re),
    .s_code_im       (s_code_im),
    .code_taken      (data_valid_reg),
    .m_valid         (m_valid),
    .m_first         (m_first),
    .m_last          (m_last),
    .m_re            (m_re),
    .m_im            (m_im),
    .m_tag           (m_tag),
    .m_inverse       (m_inverse),
    .m_schedule      (m_schedule),
    .m_sat           (m_sat),
    .begin_read      (begin_read),
    .read_run        (read_run_reg),
    .read_last       (read_last),
    .signal_read     (signal_read),
    .read_block      (read_block_reg),
    .write_valid     (write_valid_reg),
    .write_code      (write_code_reg),
    .write_block     (write_block_reg)
);
