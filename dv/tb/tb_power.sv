package tb_power_pkg;

  import tb_pkg::FIFO_WORDS_PER_MS;
  import tb_pkg::FIFO_WORD_SAMPLES;
  import tb_pkg::BANK_WORDS;
  import tb_pkg::BANK_WORD_SAMPLES;

  // the detector's row result follows the row's last sample by this many cycles
  localparam int ROW_RESULT_DELAY = 13;

  // gated units, in the order and with the names of tb_measure
  localparam int MAX_UNITS = tb_measure_pkg::MAX_UNITS;

  // crossing FIFO words, counted by the monitor in sacq_async_fifo
  int fifo_monitors = 0;
  longint fifo_reads = 0;
  longint fifo_writes = 0;
  longint fifo_refused = 0;

  // job window
  bit window = 1'b0;
  longint window_cycles = 0;
  longint enabled[MAX_UNITS];
  longint valid[MAX_UNITS];
  longint valid_gated[MAX_UNITS];

  // front-end edges, numbered as the testbench numbers them
  longint fe_first_write = -1;
  longint fe_last_write = -1;
  longint fe_window_writes = 0;

  // transform latency seen at the ports
  longint latency_low = 0;
  longint latency_high = 0;

  function automatic void clear_window();
    window_cycles = 0;
    fe_first_write = -1;
    fe_last_write = -1;
    fe_window_writes = 0;
    latency_low = 0;
    latency_high = 0;
    for (int i = 0; i < MAX_UNITS; i++) begin
      enabled[i] = 0;
      valid[i] = 0;
      valid_gated[i] = 0;
    end
  endfunction

  // crossing words that complete bank words 0 to k of a capture, counted over the banks
  function automatic longint words_through(longint k);
    longint bank;
    longint addr;
    bank = k / longint'(BANK_WORDS);
    addr = k % longint'(BANK_WORDS);
    if (addr == BANK_WORDS - 1) return (bank + 1) * FIFO_WORDS_PER_MS;
    return bank * FIFO_WORDS_PER_MS + (addr + 1) * (BANK_WORD_SAMPLES / FIFO_WORD_SAMPLES);
  endfunction

endpackage

module tb_power_fifo (
    input logic wr_clk,
    input logic s_valid,
    input logic s_ready,
    input logic rd_gclk,
    input logic m_valid,
    input logic m_ready
);

  initial tb_power_pkg::fifo_monitors++;

  always @(posedge wr_clk) begin
    if (s_valid === 1'b1 && s_ready === 1'b1) tb_power_pkg::fifo_writes++;
    if (s_valid === 1'b1 && s_ready !== 1'b1) tb_power_pkg::fifo_refused++;
  end

  always @(posedge rd_gclk) begin
    if (m_valid === 1'b1 && m_ready === 1'b1) tb_power_pkg::fifo_reads++;
  end

endmodule

bind sacq_async_fifo tb_power_fifo u_tb_power_fifo (
    .wr_clk (wr_clk),
    .s_valid(s_valid),
    .s_ready(s_ready),
    .rd_gclk(rd_gclk),
    .m_valid(m_valid),
    .m_ready(m_ready)
);

// Data-valid cycles of every gated unit, taken from its data ports alone. The
// inputs are sampled at the clock edge, and the cycle is counted at the
// falling edge, after the FIFO monitor has counted the words of that edge.
module tb_power #(
    parameter int LANES = 1
) (
    input logic clk,
    input logic rst_n,
    input logic fe_clk,
    input logic fe_rst_n,

    input logic core_gate,
    input logic fe_gate,
    input logic resampler_gate,
    input logic fine_gate,
    input logic [LANES-1:0] transform_gate,
    input logic [LANES-1:0] spectrum_gate,
    input logic [LANES-1:0] detector_gate,

    input logic cap_idle,
    input logic wr_valid,
    input logic wr_ready,

    input logic rs_flush,
    input logic rs_snap_valid,
    input logic rs_snap_ready,
    input logic rs_snap_rvalid,
    input logic rs_code_valid,
    input logic rs_code_ready,
    input logic rs_code_rvalid,
    input logic rs_frame_start,
    input logic rs_out_valid,
    input logic rs_out_last,

    input logic fine_flush,
    input logic fine_cmd_valid,
    input logic fine_cmd_ready,
    input logic [4:0] fine_cmd_m,
    input logic fine_snap_valid,
    input logic fine_snap_ready,
    input logic [7:0] fine_snap_addr,
    input logic fine_snap_rvalid,
    input logic fine_code_valid,
    input logic fine_code_ready,
    input logic fine_code_rvalid,
    input logic fine_res_valid,
    input logic fine_res_ready,

    input logic [LANES-1:0] fft_flush,
    input logic [LANES-1:0] fft_in_valid,
    input logic [LANES-1:0] fft_in_first,
    input logic [LANES-1:0] fft_out_valid,
    input logic [LANES-1:0] fft_out_first,
    input logic [LANES-1:0] fft_out_inverse,
    input logic [LANES-1:0] sp_flush,
    input logic [LANES-1:0] sp_start,
    input logic [LANES-1:0] sp_out_valid,
    input logic [LANES-1:0] sp_out_last,
    input logic [LANES-1:0] det_flush
);

  import tb_pkg::FFT_LATENCY;
  import tb_pkg::SAMPLES_PER_MS;
  import tb_pkg::BANK_WORDS;
  import tb_pkg::BANK_WORD_SAMPLES;
  import tb_pkg::BANK_LAST_WORD_SAMPLES;
  import tb_pkg::FINE_PARALLEL;
  import tb_power_pkg::*;

  localparam int UNITS = 4 + 3 * LANES;

  longint cycle = 0;

  // inputs of the last edge
  logic reset;
  logic [MAX_UNITS-1:0] gates;
  logic wrote;
  logic rs_cut, rs_snap_req, rs_snap_back, rs_code_req, rs_code_back, rs_start, rs_end;
  logic fine_cut, fine_cmd, fine_snap_req, fine_snap_back, fine_code_req, fine_code_back;
  logic fine_done;
  logic [4:0] fine_m;
  int fine_words;
  logic [LANES-1:0] fft_cut, fft_in, fft_in_frame, fft_out_frame, forward_out, inverse_out;
  logic [LANES-1:0] sp_cut, sp_begin, sp_end, det_cut;
  logic idle;

  // fine bank snapshot reads in flight, by address
  int fine_addrs[$];

  always @(posedge clk) begin
    reset = !rst_n;
    gates = '0;
    gates[0] = core_gate;
    gates[2] = resampler_gate;
    gates[3] = fine_gate;
    for (int lane = 0; lane < LANES; lane++) begin
      gates[4+3*lane] = transform_gate[lane];
      gates[5+3*lane] = spectrum_gate[lane];
      gates[6+3*lane] = detector_gate[lane];
    end
    idle = cap_idle;
    wrote = wr_valid && wr_ready;
    rs_cut = rs_flush;
    rs_snap_req = rs_snap_valid && rs_snap_ready;
    rs_snap_back = rs_snap_rvalid;
    rs_code_req = rs_code_valid && rs_code_ready;
    rs_code_back = rs_code_rvalid;
    rs_start = rs_frame_start;
    rs_end = rs_out_valid && rs_out_last;
    fine_cut = fine_flush;
    fine_cmd = fine_cmd_valid && fine_cmd_ready;
    fine_m = fine_cmd_m;
    fine_snap_req = fine_snap_valid && fine_snap_ready;
    fine_snap_back = fine_snap_rvalid;
    fine_code_req = fine_code_valid && fine_code_ready;
    fine_code_back = fine_code_rvalid;
    fine_done = fine_res_valid && fine_res_ready;
    if (reset || fine_cut) fine_addrs.delete();
    else if (fine_snap_req) fine_addrs.push_back(int'(fine_snap_addr));
    fine_words = 0;
    if (fine_snap_back && fine_addrs.size() > 0)
      fine_words = fine_addrs.pop_front() == BANK_WORDS - 1 ? BANK_LAST_WORD_SAMPLES :
          BANK_WORD_SAMPLES;
    fft_cut = fft_flush;
    fft_in = fft_in_valid;
    fft_in_frame = fft_in_valid & fft_in_first;
    fft_out_frame = fft_out_valid & fft_out_first;
    forward_out = fft_out_valid & ~fft_out_inverse;
    inverse_out = fft_out_valid & fft_out_inverse;
    sp_cut = sp_flush;
    sp_begin = sp_start;
    sp_end = sp_out_valid & sp_out_last;
    det_cut = det_flush;
  end

  // unit state
  longint seen_reads = 0;
  longint capture_words = 0;
  longint capture_bank_words = 0;

  int rs_snap_open = 0;
  int rs_code_open = 0;
  int rs_frames = 0;

  int fine_open = 0;
  longint fine_goal = 0;
  longint fine_used = 0;
  longint fine_credit = 0;
  int fine_snap_open = 0;
  int fine_code_open = 0;

  bit fft_live[LANES];
  longint fft_entry[LANES];
  longint fft_firsts[LANES][$];

  int sp_frames[LANES];
  bit det_live[LANES];
  longint det_entry[LANES];

  initial begin
    for (int lane = 0; lane < LANES; lane++) begin
      fft_live[lane] = 1'b0;
      sp_frames[lane] = 0;
      det_live[lane] = 1'b0;
    end
  end

  // a read port is busy from an accepted request to its read data
  function automatic bit port_busy(inout int open, input logic request, input logic back,
                                   input bit cut);
    bit busy;
    busy = open > 0 || request || back;
    open += int'(request) - int'(back);
    if (open < 0 || cut) open = 0;
    return busy;
  endfunction

  logic [MAX_UNITS-1:0] data;
  bit inverse_busy[LANES];

  always @(negedge clk) begin
    longint reads;
    bit in_flight;
    bit snap_busy;
    bit code_busy;
    data = '0;

    // capture core side: crossing words read, and a complete bank word on its way to the bank
    reads = fifo_reads - seen_reads;
    seen_reads = fifo_reads;
    in_flight = capture_words >= words_through(capture_bank_words);
    data[0] = reads > 0 || wrote || (!idle && in_flight);
    capture_words += reads;
    capture_bank_words += longint'(wrote);
    if (idle || reset) begin
      capture_words = 0;
      capture_bank_words = 0;
    end

    // resampler: reads in flight and frames from their start to their last sample
    snap_busy = port_busy(rs_snap_open, rs_snap_req, rs_snap_back, reset || rs_cut);
    code_busy = port_busy(rs_code_open, rs_code_req, rs_code_back, reset || rs_cut);
    if (rs_start) rs_frames++;
    data[2] = snap_busy || code_busy || rs_frames > 0;
    if (rs_end && rs_frames > 0) rs_frames--;
    if (reset || rs_cut) rs_frames = 0;

    // fine bank: reads in flight, up to FINE_PARALLEL samples accumulated a cycle, then the
    // dumps to each command's result; a command is accepted while the one before still drains
    snap_busy = port_busy(fine_snap_open, fine_snap_req, fine_snap_back, reset || fine_cut);
    code_busy = port_busy(fine_code_open, fine_code_req, fine_code_back, reset || fine_cut);
    if (fine_cmd) begin
      fine_open++;
      fine_goal += longint'(fine_m) * SAMPLES_PER_MS;
    end
    fine_credit += longint'(fine_words);
    data[3] = snap_busy || code_busy;
    if (fine_open > 0) begin
      if (fine_credit > 0 && fine_used < fine_goal) begin
        longint take;
        take = FINE_PARALLEL;
        if (take > fine_credit) take = fine_credit;
        if (take > fine_goal - fine_used) take = fine_goal - fine_used;
        data[3] = 1'b1;
        fine_credit -= take;
        fine_used += take;
      end else if (fine_used >= fine_goal) data[3] = 1'b1;
      if (fine_done) fine_open--;
    end
    if (reset || fine_cut || fine_open == 0) begin
      fine_open = 0;
      fine_goal = 0;
      fine_used = 0;
      fine_credit = 0;
    end

    for (int lane = 0; lane < LANES; lane++) begin
      // transform: a sample anywhere from its entry to its exit
      if (fft_in[lane]) begin
        fft_live[lane]  = 1'b1;
        fft_entry[lane] = cycle;
      end
      if (fft_in_frame[lane]) fft_firsts[lane].push_back(cycle);
      if (fft_out_frame[lane] && fft_firsts[lane].size() > 0) begin
        longint latency;
        latency = cycle - fft_firsts[lane].pop_front();
        if (window) begin
          if (latency_low == 0 || latency < latency_low) latency_low = latency;
          if (latency > latency_high) latency_high = latency;
        end
      end
      data[4+3*lane] = fft_live[lane] && cycle - fft_entry[lane] <= FFT_LATENCY;
      if (reset || fft_cut[lane]) begin
        fft_live[lane] = 1'b0;
        fft_firsts[lane].delete();
      end

      // spectrum: inverse frames from their start to their last product
      if (sp_begin[lane]) sp_frames[lane]++;
      inverse_busy[lane] = sp_frames[lane] > 0;
      if (sp_end[lane] && sp_frames[lane] > 0) sp_frames[lane]--;
      if (reset || sp_cut[lane]) sp_frames[lane] = 0;

      // detector: inverse samples through its pipeline and row-end search
      if (inverse_out[lane]) begin
        det_live[lane]  = 1'b1;
        det_entry[lane] = cycle;
      end
      data[6+3*lane] = det_live[lane] && cycle - det_entry[lane] <= ROW_RESULT_DELAY;
      if (reset || det_cut[lane]) det_live[lane] = 1'b0;
    end

    // spectrum: forward samples written; lane 0 also reads the code spectrum for lane 1
    for (int lane = 0; lane < LANES; lane++) begin
      data[5+3*lane] = forward_out[lane] || inverse_busy[lane];
      if (lane == 0)
        for (int other = 1; other < LANES; other++) data[5] = data[5] || inverse_busy[other];
    end

    if (window) begin
      window_cycles++;
      for (int i = 0; i < UNITS; i++) begin
        if (i == 1) continue;
        enabled[i] += longint'(gates[i]);
        valid[i] += longint'(data[i]);
        valid_gated[i] += longint'(data[i] && !gates[i]);
      end
    end
    cycle++;
  end

  // front-end half: enabled edges, and the edges of the crossing writes
  longint fe_edge = 0;
  longint seen_fe_writes = 0;
  logic fe_gate_sampled;
  longint fe_edge_sampled;

  always @(posedge fe_clk or negedge fe_rst_n) begin
    if (!fe_rst_n) fe_edge <= 0;
    else fe_edge <= fe_edge + 1;
  end

  always @(posedge fe_clk) begin
    fe_gate_sampled = fe_gate;
    fe_edge_sampled = fe_edge;
  end

  always @(negedge fe_clk) begin
    longint writes;
    writes = fifo_writes - seen_fe_writes;
    seen_fe_writes = fifo_writes;
    if (window) begin
      enabled[1] += longint'(fe_gate_sampled);
      if (writes > 0) begin
        if (fe_first_write < 0) fe_first_write = fe_edge_sampled;
        fe_last_write = fe_edge_sampled;
        fe_window_writes += writes;
      end
    end
  end

endmodule

`ifdef SACQ_LARGE
bind sacq_large tb_power #(
    .LANES(2)
) u_tb_power (
    .clk(clk),
    .rst_n(rst_n),
    .fe_clk(fe_clk),
    .fe_rst_n(fe_rst_n),
    .core_gate(top.capture.u_core_gate.E),
    .fe_gate(top.capture.u_fe_gate.E),
    .resampler_gate(top.resampler_gate.E),
    .fine_gate(top.fine_gate.E),
    .transform_gate({top.g_lane[1].transform_gate.E, top.g_lane[0].transform_gate.E}),
    .spectrum_gate({top.g_lane[1].spectrum_gate.E, top.g_lane[0].spectrum_gate.E}),
    .detector_gate({top.g_lane[1].detector_gate.E, top.g_lane[0].detector_gate.E}),
    .cap_idle(top.capture.cap_idle),
    .wr_valid(top.capture.m_wr_valid),
    .wr_ready(top.capture.m_wr_ready),
    .rs_flush(top.resampler.flush),
    .rs_snap_valid(top.resampler.m_snap_valid),
    .rs_snap_ready(top.resampler.m_snap_ready),
    .rs_snap_rvalid(top.resampler.s_snap_rvalid),
    .rs_code_valid(top.resampler.m_code_valid),
    .rs_code_ready(top.resampler.m_code_ready),
    .rs_code_rvalid(top.resampler.s_code_rvalid),
    .rs_frame_start(top.resampler.frame_start),
    .rs_out_valid(top.resampler.m_valid),
    .rs_out_last(top.resampler.m_last),
    .fine_flush(top.fine.flush),
    .fine_cmd_valid(top.fine.s_cmd_valid),
    .fine_cmd_ready(top.fine.s_cmd_ready),
    .fine_cmd_m(top.fine.s_cmd_m),
    .fine_snap_valid(top.fine.m_snap_valid),
    .fine_snap_ready(top.fine.m_snap_ready),
    .fine_snap_addr(top.fine.m_snap_addr),
    .fine_snap_rvalid(top.fine.s_snap_rvalid),
    .fine_code_valid(top.fine.m_code_valid),
    .fine_code_ready(top.fine.m_code_ready),
    .fine_code_rvalid(top.fine.s_code_rvalid),
    .fine_res_valid(top.fine.m_res_valid),
    .fine_res_ready(top.fine.m_res_ready),
    .fft_flush({top.g_lane[1].fft.flush, top.g_lane[0].fft.flush}),
    .fft_in_valid({top.g_lane[1].fft.s_valid, top.g_lane[0].fft.s_valid}),
    .fft_in_first({top.g_lane[1].fft.s_first, top.g_lane[0].fft.s_first}),
    .fft_out_valid({
      top.g_lane[1].fft.m_forward_valid || top.g_lane[1].fft.m_inverse_valid,
      top.g_lane[0].fft.m_forward_valid || top.g_lane[0].fft.m_inverse_valid
    }),
    .fft_out_first({
      top.g_lane[1].fft.m_forward_valid ? top.g_lane[1].fft.m_forward_first : top.g_lane[1].fft.m_inverse_first,
      top.g_lane[0].fft.m_forward_valid ? top.g_lane[0].fft.m_forward_first : top.g_lane[0].fft.m_inverse_first
    }),
    .fft_out_inverse({top.g_lane[1].fft.m_inverse_valid, top.g_lane[0].fft.m_inverse_valid}),
    .sp_flush({top.g_lane[1].spectrum.flush, top.g_lane[0].spectrum.flush}),
    .sp_start({
      top.g_lane[1].spectrum.frame_start && top.g_lane[1].spectrum.frame_active,
      top.g_lane[0].spectrum.frame_start && top.g_lane[0].spectrum.frame_active
    }),
    .sp_out_valid({top.g_lane[1].spectrum.m_valid, top.g_lane[0].spectrum.m_valid}),
    .sp_out_last({top.g_lane[1].spectrum.m_last, top.g_lane[0].spectrum.m_last}),
    .det_flush({top.g_lane[1].detector.flush, top.g_lane[0].detector.flush})
);
`else
bind sacq_small tb_power #(
    .LANES(1)
) u_tb_power (
    .clk(clk),
    .rst_n(rst_n),
    .fe_clk(fe_clk),
    .fe_rst_n(fe_rst_n),
    .core_gate(top.capture.u_core_gate.E),
    .fe_gate(top.capture.u_fe_gate.E),
    .resampler_gate(top.resampler_gate.E),
    .fine_gate(top.fine_gate.E),
    .transform_gate(top.g_lane[0].transform_gate.E),
    .spectrum_gate(top.g_lane[0].spectrum_gate.E),
    .detector_gate(top.g_lane[0].detector_gate.E),
    .cap_idle(top.capture.cap_idle),
    .wr_valid(top.capture.m_wr_valid),
    .wr_ready(top.capture.m_wr_ready),
    .rs_flush(top.resampler.flush),
    .rs_snap_valid(top.resampler.m_snap_valid),
    .rs_snap_ready(top.resampler.m_snap_ready),
    .rs_snap_rvalid(top.resampler.s_snap_rvalid),
    .rs_code_valid(top.resampler.m_code_valid),
    .rs_code_ready(top.resampler.m_code_ready),
    .rs_code_rvalid(top.resampler.s_code_rvalid),
    .rs_frame_start(top.resampler.frame_start),
    .rs_out_valid(top.resampler.m_valid),
    .rs_out_last(top.resampler.m_last),
    .fine_flush(top.fine.flush),
    .fine_cmd_valid(top.fine.s_cmd_valid),
    .fine_cmd_ready(top.fine.s_cmd_ready),
    .fine_cmd_m(top.fine.s_cmd_m),
    .fine_snap_valid(top.fine.m_snap_valid),
    .fine_snap_ready(top.fine.m_snap_ready),
    .fine_snap_addr(top.fine.m_snap_addr),
    .fine_snap_rvalid(top.fine.s_snap_rvalid),
    .fine_code_valid(top.fine.m_code_valid),
    .fine_code_ready(top.fine.m_code_ready),
    .fine_code_rvalid(top.fine.s_code_rvalid),
    .fine_res_valid(top.fine.m_res_valid),
    .fine_res_ready(top.fine.m_res_ready),
    .fft_flush(top.g_lane[0].fft.flush),
    .fft_in_valid(top.g_lane[0].fft.s_valid),
    .fft_in_first(top.g_lane[0].fft.s_first),
    .fft_out_valid(top.g_lane[0].fft.m_forward_valid || top.g_lane[0].fft.m_inverse_valid),
    .fft_out_first(top.g_lane[0].fft.m_forward_valid ? top.g_lane[0].fft.m_forward_first : top.g_lane[0].fft.m_inverse_first),
    .fft_out_inverse(top.g_lane[0].fft.m_inverse_valid),
    .sp_flush(top.g_lane[0].spectrum.flush),
    .sp_start(top.g_lane[0].spectrum.frame_start && top.g_lane[0].spectrum.frame_active),
    .sp_out_valid(top.g_lane[0].spectrum.m_valid),
    .sp_out_last(top.g_lane[0].spectrum.m_last),
    .det_flush(top.g_lane[0].detector.flush)
);
`endif
