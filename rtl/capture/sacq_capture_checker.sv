module sacq_capture_checker #(
    parameter BANKS = 4,
    parameter MIN_BURST_WORDS = 20
) (
    input wire             clk,
    input wire             rst_n,
    input wire             fe_clk,
    input wire             fe_hold,
    input wire             core_hold,
    input wire             cap_start,
    input wire [      4:0] cap_len,
    input wire             cap_idle,
    input wire             cap_running,
    input wire [BANKS-1:0] cap_filled,
    input wire             cap_done,
    input wire             cap_overflow,
    input wire             cap_fe_reset,
    input wire [     63:0] cap_start_count,
    input wire             cap_count_valid,
    input wire             m_wr_valid,
    input wire             m_wr_ready,
    input wire [      3:0] m_wr_bank,
    input wire [      7:0] m_wr_addr,
    input wire [    127:0] m_wr_data,
    input wire             cap_req,
    input wire [      4:0] req_len,
    input wire             cap_ack,
    input wire             ack_seen,
    input wire             req_seen,
    input wire             fe_overflow,
    input wire [     63:0] fe_start_count,
    input wire             fe_word_valid,
    input wire [     31:0] fe_word,
    input wire             core_word_valid,
    input wire [     31:0] core_word,
    input wire             core_enable,
    input wire             fe_enable,
    input wire             force_core,
    input wire             force_fe,
    input wire             fifo_read,
    input wire             assembling,
    input wire             burst,
    input wire             received_all,
    input wire             take_sample,
    input wire             word_pending
);

  localparam [7:0] LAST_ADDR = 8'd255;

  // The disable condition of a property is taken at current values, so a
  // property using $past stays off for one more edge after a hold ends.
  logic fe_hold_past;
  logic core_hold_past;
  logic rst_n_past;

  always @(posedge fe_clk) begin
    fe_hold_past <= fe_hold;
  end

  always @(posedge clk) begin
    core_hold_past <= core_hold;
    rst_n_past <= rst_n;
  end

  wire fe_off = fe_hold || fe_hold_past !== 1'b0;
  wire core_off = core_hold || core_hold_past !== 1'b0;
  wire reset_off = !rst_n || rst_n_past !== 1'b1;

  // words read in the current burst
  int  burst_words;

  always @(posedge clk) begin
    if (!burst) begin
      burst_words <= 0;
    end else if (fifo_read) begin
      burst_words <= burst_words + 1;
    end
  end

  logic [BANKS-1:0] len_mask;
  always_comb begin
    for (int bank = 0; bank < BANKS; bank++) begin
      len_mask[bank] = (bank < int'(req_len));
    end
  end

  // verilog_format: off
  // start and handshake, core side
  a_start_len :
  assert property (@(posedge clk) disable iff (reset_off)
      cap_start && cap_idle |-> cap_len >= 5'd1 && 32'(cap_len) <= BANKS)
  else $error("capture started with length %0d", cap_len);

  a_idle_quiet :
  assert property (@(posedge clk) disable iff (reset_off) cap_idle |-> !cap_running && !cap_req)
  else $error("capture idle while running or requesting");

  a_hold_not_idle :
  assert property (@(posedge clk) disable iff (reset_off) core_hold |-> !cap_idle)
  else $error("capture idle while the crossing is held");

  a_req_rise_from_idle :
  assert property (@(posedge clk) disable iff (core_off) $rose(cap_req) |-> $past(cap_idle))
  else $error("cap_req raised before the last handshake closed");

  a_req_fall_after_ack :
  assert property (@(posedge clk) disable iff (core_off) $fell(cap_req) |-> $past(ack_seen))
  else $error("cap_req lowered before cap_ack was seen");

  a_req_dropped_after_end :
  assert property (@(posedge clk) disable iff (core_off)
      cap_req && !cap_running && ack_seen |=> !cap_req)
  else $error("cap_req still high after the capture ended and cap_ack was seen");

  a_len_stable :
  assert property (@(posedge clk) disable iff (core_off) cap_req && $past(cap_req) |-> $stable(req_len))
  else $error("capture length changed during the handshake");

  // handshake, front-end side
  a_ack_rise :
  assert property (@(posedge fe_clk) disable iff (fe_off) $rose(cap_ack) |-> $past(req_seen))
  else $error("cap_ack raised without a request");

  a_ack_fall :
  assert property (@(posedge fe_clk) disable iff (fe_off) $fell(cap_ack) |-> !$past(req_seen))
  else $error("cap_ack lowered while requested");

  a_start_count_stable :
  assert property (@(posedge fe_clk) disable iff (fe_off)
      cap_ack && $past(cap_ack) |-> $stable(fe_start_count))
  else $error("start count changed while cap_ack is high");

  a_write_in_handshake :
  assert property (@(posedge fe_clk) disable iff (fe_off) fe_word_valid |-> cap_ack && req_seen)
  else $error("fifo written outside the handshake");

  a_no_write_after_overflow :
  assert property (@(posedge fe_clk) disable iff (fe_off) fe_overflow |-> !fe_word_valid && cap_ack)
  else $error("fifo written after overflow");

  // bank writes
  a_write_valid_known :
  assert property (@(posedge clk) disable iff (reset_off) !$isunknown(m_wr_valid))
  else $error("bank write valid unknown");

  a_write_known :
  assert property (@(posedge clk) disable iff (reset_off)
      m_wr_valid |-> !$isunknown({m_wr_bank, m_wr_addr}))
  else $error("bank write address unknown");

  a_write_held :
  assert property (@(posedge clk) disable iff (reset_off)
      m_wr_valid && !m_wr_ready |=> m_wr_valid && $stable({m_wr_bank, m_wr_addr, m_wr_data}))
  else $error("bank write dropped or changed before ready");

  a_write_bank_range :
  assert property (@(posedge clk) disable iff (reset_off) m_wr_valid |-> 32'(m_wr_bank) < BANKS)
  else $error("bank write to bank %0d", m_wr_bank);

  a_last_word_padding :
  assert property (@(posedge clk) disable iff (reset_off)
      m_wr_valid && m_wr_addr == LAST_ADDR |-> m_wr_data[127:96] == 32'd0)
  else $error("last bank word has samples past 16,368");

  // Operands hold outside their transfers: the front-end word into the fifo,
  // the fifo word into the core half, and the bank write.
  a_fe_word_hold :
  assert property (@(posedge fe_clk) disable iff (fe_off) !fe_word_valid |-> fe_word === $past(fe_word))
  else $error("front-end fifo word moved without a write");

  a_core_word_hold :
  assert property (@(posedge clk) disable iff (core_off)
      !core_word_valid |-> core_word === $past(core_word))
  else $error("fifo output word moved while empty");

  a_write_hold :
  assert property (@(posedge clk) disable iff (reset_off)
      !m_wr_valid |-> {m_wr_bank, m_wr_addr, m_wr_data} === $past({m_wr_bank, m_wr_addr, m_wr_data}))
  else $error("bank write fields moved without a write");

  // results
  a_one_end :
  assert property (@(posedge clk) disable iff (reset_off) $onehot0({cap_done, cap_overflow, cap_fe_reset}))
  else $error("more than one capture end at once");

  a_done_pulse :
  assert property (@(posedge clk) disable iff (reset_off) cap_done |=> !cap_done)
  else $error("cap_done longer than one cycle");

  a_overflow_pulse :
  assert property (@(posedge clk) disable iff (reset_off) cap_overflow |=> !cap_overflow)
  else $error("cap_overflow longer than one cycle");

  a_fe_reset_pulse :
  assert property (@(posedge clk) disable iff (reset_off) cap_fe_reset |=> !cap_fe_reset)
  else $error("cap_fe_reset longer than one cycle");

  a_end_stops_running :
  assert property (@(posedge clk) disable iff (reset_off)
      cap_done || cap_overflow || cap_fe_reset |-> !cap_running && $past(cap_running))
  else $error("capture end without a running capture");

  a_done_filled :
  assert property (@(posedge clk) disable iff (reset_off) cap_done |-> (cap_filled & len_mask) == len_mask)
  else $error("capture done with banks not filled: %b", cap_filled);

  a_filled_while_running :
  assert property (@(posedge clk) disable iff (reset_off)
      (cap_filled & ~$past(cap_filled)) != '0 |-> $past(cap_running))
  else $error("bank filled with no capture running");

  a_count_stable :
  assert property (@(posedge clk) disable iff (reset_off)
      cap_count_valid && $past(cap_count_valid) |-> $stable(cap_start_count))
  else $error("start count changed while valid");

  // clock gating
  a_core_work_clocked :
  assert property (@(posedge clk) fifo_read || assembling || m_wr_valid || core_hold |-> core_enable)
  else $error("core datapath has work while its clock is stopped");

  a_fe_work_clocked :
  assert property (@(posedge fe_clk) take_sample || word_pending || fe_hold |-> fe_enable)
  else $error("front-end datapath has work while its clock is stopped");

  a_core_idle_stopped :
  assert property (@(posedge clk) disable iff (reset_off) cap_idle && !force_core |-> !core_enable)
  else $error("core datapath clocked while the capture is idle");

  a_fe_idle_stopped :
  assert property (@(posedge fe_clk) disable iff (fe_off)
      !cap_ack && !req_seen && !word_pending && !force_fe |-> !fe_enable)
  else $error("front-end datapath clocked while idle");

  a_burst_size :
  assert property (@(posedge clk) disable iff (core_off)
      $fell(burst) && cap_running && !received_all |-> burst_words >= MIN_BURST_WORDS)
  else $error("burst of %0d words, below %0d", $sampled(burst_words), MIN_BURST_WORDS);

  // verilog_format: on

endmodule

bind sacq_capture sacq_capture_checker #(
    .BANKS(BANKS)
) u_capture_checker (
    .clk            (clk),
    .rst_n          (rst_n),
    .fe_clk         (fe_clk),
    .fe_hold        (fe_hold),
    .core_hold      (core_hold),
    .cap_start      (cap_start),
    .cap_len        (cap_len),
    .cap_idle       (cap_idle),
    .cap_running    (cap_running),
    .cap_filled     (cap_filled),
    .cap_done       (cap_done),
    .cap_overflow   (cap_overflow),
    .cap_fe_reset   (cap_fe_reset),
    .cap_start_count(cap_start_count),
    .cap_count_valid(cap_count_valid),
    .m_wr_valid     (m_wr_valid),
    .m_wr_ready     (m_wr_ready),
    .m_wr_bank      (m_wr_bank),
    .m_wr_addr      (m_wr_addr),
    .m_wr_data      (m_wr_data),
    .cap_req        (cap_req),
    .req_len        (req_len),
    .cap_ack        (cap_ack),
    .ack_seen       (u_core.ack_seen),
    .req_seen       (u_fe.req_seen),
    .fe_overflow    (fe_overflow),
    .fe_start_count (fe_start_count),
    .fe_word_valid  (fe_word_valid),
    .fe_word        (fe_word),
    .core_word_valid(core_word_valid),
    .core_word      (core_word),
    .core_enable    (core_enable),
    .fe_enable      (fe_enable),
    .force_core     (force_core),
    .force_fe       (force_fe_seen),
    .fifo_read      (core_word_valid && core_word_ready),
    .assembling     (u_core.assembling),
    .burst          (u_core.burst_reg),
    .received_all   (u_core.received_all_reg),
    .take_sample    (u_fe.take_sample),
    .word_pending   (u_fe.word_valid_reg)
);
