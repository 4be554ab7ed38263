module sacq_resampler_checker (
    clk,
    rst_n,
    flush,
    busy,
    active,
    s_cmd_valid,
    s_cmd_ready,
    s_cmd_code,
    s_cmd_slot,
    s_cmd_block,
    s_cmd_step_a,
    s_cmd_step_b,
    frame_ready,
    frame_start,
    frame_tag_a,
    frame_tag_b,
    frame_schedule,
    m_valid,
    m_first,
    m_last,
    m_re_a,
    m_im_a,
    m_re_b,
    m_im_b,
    m_tag_a,
    m_tag_b,
    m_schedule,
    m_snap_valid,
    m_snap_ready,
    m_snap_bank,
    m_snap_addr,
    s_snap_rvalid,
    s_snap_rdata,
    m_code_valid,
    m_code_ready,
    m_code_slot,
    m_code_word,
    s_code_rvalid,
    s_code_rdata,
    init,
    run,
    last_output,
    word_cross,
    buffer_push,
    buffer_ready,
    buffer_pop,
    buffer_valid,
    reserved,
    outstanding,
    pair_valid,
    pair_code
);

  parameter LANES = 1;
  parameter COUNT_W = 4;

  `include "sacq_defs.vh"

  localparam integer BANK_INDEX_W = 4;
  localparam integer CODE_ADDR_W = $clog2(CODE_WORDS_PER_SLOT);
  localparam integer OUTPUT_LIMIT = 48;
  localparam integer BUFFER_WORDS = 8;

  input wire clk;
  input wire rst_n;
  input wire flush;
  input wire busy;
  input wire active;
  input wire s_cmd_valid;
  input wire s_cmd_ready;
  input wire s_cmd_code;
  input wire [CODE_SLOT_W-1:0] s_cmd_slot;
  input wire [BANK_INDEX_W-1:0] s_cmd_block;
  input wire [NCO_W-1:0] s_cmd_step_a;
  input wire [NCO_W-1:0] s_cmd_step_b;
  input wire frame_ready;
  input wire frame_start;
  input wire [TAG_W-1:0] frame_tag_a;
  input wire [TAG_W-1:0] frame_tag_b;
  input wire [SCHEDULE_W-1:0] frame_schedule;
  input wire m_valid;
  input wire m_first;
  input wire m_last;
  input wire [DATA_W-1:0] m_re_a;
  input wire [DATA_W-1:0] m_im_a;
  input wire [DATA_W-1:0] m_re_b;
  input wire [DATA_W-1:0] m_im_b;
  input wire [TAG_W-1:0] m_tag_a;
  input wire [TAG_W-1:0] m_tag_b;
  input wire [SCHEDULE_W-1:0] m_schedule;
  input wire m_snap_valid;
  input wire m_snap_ready;
  input wire [BANK_INDEX_W-1:0] m_snap_bank;
  input wire [BANK_ADDR_W-1:0] m_snap_addr;
  input wire s_snap_rvalid;
  input wire [BANK_WORD_W-1:0] s_snap_rdata;
  input wire m_code_valid;
  input wire m_code_ready;
  input wire [CODE_SLOT_W-1:0] m_code_slot;
  input wire [CODE_ADDR_W-1:0] m_code_word;
  input wire s_code_rvalid;
  input wire [CODE_WORD_W-1:0] s_code_rdata;
  input wire init;
  input wire run;
  input wire last_output;
  input wire word_cross;
  input wire buffer_push;
  input wire buffer_ready;
  input wire buffer_pop;
  input wire buffer_valid;
  input wire [COUNT_W-1:0] reserved;
  input wire [COUNT_W-1:0] outstanding;
  input wire pair_valid;
  input wire pair_code;

  function automatic bit in_range(input logic [DATA_W-1:0] value);
    return int'($signed(value)) >= -OUTPUT_LIMIT && int'($signed(value)) <= OUTPUT_LIMIT;
  endfunction

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n || flush);

  // command handshake
  a_cmd_held :
  assert property (s_cmd_valid && !s_cmd_ready |=> s_cmd_valid && $stable(
      {s_cmd_code, s_cmd_slot, s_cmd_block, s_cmd_step_a, s_cmd_step_b}
  ))
  else $error("command changed or withdrawn before it was accepted");

  // read requests
  a_snap_held :
  assert property (m_snap_valid && !m_snap_ready |=> m_snap_valid && $stable(
      {m_snap_bank, m_snap_addr}
  ))
  else $error("snapshot read request changed before its grant");

  a_code_held :
  assert property (m_code_valid && !m_code_ready |=> m_code_valid && $stable(
      {m_code_slot, m_code_word}
  ))
  else $error("code read request changed before its grant");

  a_one_port :
  assert property (!(m_snap_valid && m_code_valid))
  else $error("snapshot and code reads requested together");

  a_one_return :
  assert property (!(s_snap_rvalid && s_code_rvalid))
  else $error("snapshot and code read data returned together");

  // buffer accounting
  a_return_expected :
  assert property ((s_snap_rvalid || s_code_rvalid) |-> outstanding != '0)
  else $error("read data returned with no read in flight");

  a_buffer_room :
  assert property (buffer_push |-> buffer_ready)
  else $error("word buffer overflow");

  a_buffer_word :
  assert property (buffer_pop |-> buffer_valid)
  else $error("word buffer read while empty");

  a_reserved_limit :
  assert property (32'(reserved) <= BUFFER_WORDS)
  else $error("more words reserved than the buffer holds");

  // frame issue
  a_start_ready :
  assert property (frame_start |-> frame_ready)
  else $error("frame started while frame_ready was low");

  a_init_free :
  assert property (init |-> !run || last_output)
  else $error("frame started over a running frame");

  a_one_pop :
  assert property (!(init && run && word_cross))
  else $error("two buffer pops in one cycle");

  a_start_latency :
  assert property (frame_start |-> ##RESAMPLER_LATENCY m_first)
  else $error("first sample not at RESAMPLER_LATENCY after the start");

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

  // operands held while idle
  // The checker runs on the gated clock, so a value is compared with the one
  // seen at the previous clocked edge.
  a_cmd_steady :
  assert property (!s_cmd_valid |-> $stable(
      {s_cmd_code, s_cmd_slot, s_cmd_block, s_cmd_step_a, s_cmd_step_b}
  ))
  else $error("command inputs changed with no command offered");

  a_frame_descriptor_steady :
  assert property (!frame_start |-> $stable({frame_tag_a, frame_tag_b, frame_schedule}))
  else $error("frame descriptor inputs changed without a start");

  // The bank arbiter and the code RAM hold each port's read data between
  // returns.
  a_snap_data_steady :
  assert property (!s_snap_rvalid |-> $stable(s_snap_rdata))
  else $error("snapshot read data moved with no return");

  a_code_data_steady :
  assert property (!s_code_rvalid |-> $stable(s_code_rdata))
  else $error("code read data moved with no return");

  a_samples_held :
  assert property (!m_valid |-> $stable({m_re_a, m_im_a, m_re_b, m_im_b}))
  else $error("sample outputs changed outside a frame");

  a_lane_b_held :
  assert property (m_valid && $past(pair_valid && pair_code) |-> $stable({m_re_b, m_im_b}))
  else $error("lane B samples changed during a code frame");

  a_descriptor_held :
  assert property (!(m_valid && m_first) |-> $stable({m_tag_a, m_tag_b, m_schedule}))
  else $error("descriptor outputs changed outside a first sample");

  // An address moves on to the next word with each grant, and holds from
  // there until the next request.
  a_snap_address_held :
  assert property (!m_snap_valid && !$past(m_snap_valid && m_snap_ready) |-> $stable(
      {m_snap_bank, m_snap_addr}
  ))
  else $error("snapshot read address moved between requests");

  a_code_address_held :
  assert property (!m_code_valid && !$past(m_code_valid && m_code_ready) |-> $stable(
      {m_code_slot, m_code_word}
  ))
  else $error("code read address moved between requests");

  a_range :
  assert property (m_valid |-> in_range(
      m_re_a
  ) && in_range(
      m_im_a
  ) && in_range(
      m_re_b
  ) && in_range(
      m_im_b
  ))
  else $error("resampled sample outside -48 to 48");

  a_single_lane :
  assert property (LANES > 1 || {m_re_b, m_im_b, m_tag_b} == '0)
  else $error("lane B output in a one-lane build");

  a_busy :
  assert property (!busy |-> !m_valid && !m_snap_valid && !m_code_valid && !active)
  else $error("activity while busy is low");

endmodule

bind sacq_resampler sacq_resampler_checker #(
    .LANES  (LANES),
    .COUNT_W(COUNT_W)
) u_resampler_checker (
    .clk           (clk),
    .rst_n         (rst_n),
    .flush         (flush),
    .busy          (busy),
    .active        (active),
    .s_cmd_valid   (s_cmd_valid),
    .s_cmd_ready   (s_cmd_ready),
    .s_cmd_code    (s_cmd_code),
    .s_cmd_slot    (s_cmd_slot),
    .s_cmd_block   (s_cmd_block),
    .s_cmd_step_a  (s_cmd_step_a),
    .s_cmd_step_b  (s_cmd_step_b),
    .frame_ready   (frame_ready),
    .frame_start   (frame_start),
    .frame_tag_a   (frame_tag_a),
    .frame_tag_b   (frame_tag_b),
    .frame_schedule(frame_schedule),
    .m_valid       (m_valid),
    .m_first       (m_first),
    .m_last        (m_last),
    .m_re_a        (m_re_a),
    .m_im_a        (m_im_a),
    .m_re_b        (m_re_b),
    .m_im_b        (m_im_b),
    .m_tag_a       (m_tag_a),
    .m_tag_b       (m_tag_b),
    .m_schedule    (m_schedule),
    .m_snap_valid  (m_snap_valid),
    .m_snap_ready  (m_snap_ready),
    .m_snap_bank   (m_snap_bank),
    .m_snap_addr   (m_snap_addr),
    .s_snap_rvalid (s_snap_rvalid),
    .s_snap_rdata  (s_snap_rdata),
    .m_code_valid  (m_code_valid),
    .m_code_ready  (m_code_ready),
    .m_code_slot   (m_code_slot),
    .m_code_word   (m_code_word),
    .s_code_rvalid (s_code_rvalid),
    .s_code_rdata  (s_code_rdata),
    .init          (init),
    .run           (run_reg),
    .last_output   (last_output),
    .word_cross    (word_cross),
    .buffer_push   (buffer_push),
    .buffer_ready  (buffer_ready),
    .buffer_pop    (buffer_pop),
    .buffer_valid  (buffer_valid),
    .reserved      (reserved_reg),
    .outstanding   (outstanding_reg),
    .pair_valid    (pair_valid_reg),
    .pair_code     (pair_code_reg)
);
