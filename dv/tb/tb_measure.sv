package tb_measure_pkg;

  import "DPI-C" function real tb_job_fine_mean(
    input  int     job,
    output longint noise
  );

  // job starts and record commits, in order
  typedef struct {
    longint cycle;
    int seq;
  } start_t;

  typedef struct {
    longint cycle;
    int unsigned word[4];
  } commit_t;

  start_t starts[$];
  commit_t commits[$];

  // gated units in the monitor's order, three a lane after the first four
  localparam int MAX_UNITS = 10;

  string unit_names[MAX_UNITS];
  int units = 0;

  // idle watch
  bit idle_watch = 1'b0;
  longint idle_cycles = 0;
  longint idle_enabled = 0;
  string idle_first = "";

  // job window
  bit window = 1'b0;
  longint window_cycles = 0;
  longint enabled[MAX_UNITS];
  longint valid[MAX_UNITS];
  longint used[MAX_UNITS];

  function automatic void clear_events();
    starts.delete();
    commits.delete();
  endfunction

  function automatic void clear_idle();
    idle_cycles = 0;
    idle_enabled = 0;
    idle_first = "";
  endfunction

  function automatic void clear_window();
    window_cycles = 0;
    for (int i = 0; i < MAX_UNITS; i++) begin
      enabled[i] = 0;
      valid[i] = 0;
      used[i] = 0;
    end
  endfunction

endpackage

module tb_measure #(
    parameter int LANES = 1
) (
    input logic clk,
    input logic rst_n,
    input logic fe_clk,

    input logic job_valid,
    input logic job_ready,
    input logic [7:0] job_seq,
    input logic rec_valid,
    input logic rec_ready,
    input logic [31:0] rec_word0,
    input logic [31:0] rec_word1,
    input logic [31:0] rec_word2,
    input logic [31:0] rec_word3,

    input logic core_gate,
    input logic fe_gate,
    input logic resampler_gate,
    input logic fine_gate,
    input logic [LANES-1:0] transform_gate,
    input logic [LANES-1:0] spectrum_gate,
    input logic [LANES-1:0] detector_gate,

    input logic core_enable,
    input logic core_valid,
    input logic fe_enable,
    input logic fe_valid,
    input logic resampler_busy,
    input logic resampler_cmd_valid,
    input logic resampler_start,
    input logic fine_busy,
    input logic fine_cmd_valid,
    input logic [LANES-1:0] transform_busy,
    input logic [LANES-1:0] transform_in_valid,
    input logic [LANES-1:0] transform_out_valid,
    input logic [LANES-1:0] transform_out_inverse,
    input logic [LANES-1:0] spectrum_busy,
    input logic [LANES-1:0] spectrum_start,
    input logic [LANES-1:0] spectrum_clear,
    input logic [LANES-1:0] detector_busy
);

  import tb_measure_pkg::*;

  longint cycle = 0;

  initial begin
    unit_names[0] = "capture core side";
    unit_names[1] = "capture front-end side";
    unit_names[2] = "resampler";
    unit_names[3] = "fine bank";
    for (int lane = 0; lane < LANES; lane++) begin
      unit_names[4+3*lane] = $sformatf("lane %0d transform", lane);
      unit_names[5+3*lane] = $sformatf("lane %0d spectrum", lane);
      unit_names[6+3*lane] = $sformatf("lane %0d detector", lane);
    end
    units = 4 + 3 * LANES;
    $display("tb: measurement monitor %m, %0d gated units", units);
  end

  // clock enables at the gates, in unit order
  logic [MAX_UNITS-1:0] gates;

  always_comb begin
    gates = '0;
    gates[0] = core_gate;
    gates[1] = fe_gate;
    gates[2] = resampler_gate;
    gates[3] = fine_gate;
    for (int lane = 0; lane < LANES; lane++) begin
      gates[4+3*lane] = transform_gate[lane];
      gates[5+3*lane] = spectrum_gate[lane];
      gates[6+3*lane] = detector_gate[lane];
    end
  end

  // data-valid cycles, and the same without the transform frames a unit ignores
  logic [MAX_UNITS-1:0] unit_enable;
  logic [MAX_UNITS-1:0] unit_valid;
  logic [MAX_UNITS-1:0] unit_used;

  always_comb begin
    unit_enable = gates;
    unit_enable[0] = core_enable;
    unit_valid = '0;
    unit_valid[0] = core_valid;
    unit_valid[2] = resampler_busy || resampler_cmd_valid || resampler_start;
    unit_valid[3] = fine_busy || fine_cmd_valid;
    for (int lane = 0; lane < LANES; lane++) begin
      unit_valid[4+3*lane] = transform_busy[lane] || transform_in_valid[lane];
      unit_valid[5+3*lane] = spectrum_busy[lane] || transform_out_valid[lane] ||
          spectrum_start[lane] || spectrum_clear[lane];
      unit_valid[6+3*lane] = detector_busy[lane] || transform_out_valid[lane];
    end
    unit_used = unit_valid;
    for (int lane = 0; lane < LANES; lane++) begin
      unit_used[5+3*lane] = spectrum_busy[lane] ||
          (transform_out_valid[lane] && !transform_out_inverse[lane]) ||
          spectrum_start[lane] || spectrum_clear[lane];
      unit_used[6+3*lane] = detector_busy[lane] ||
          (transform_out_valid[lane] && transform_out_inverse[lane]);
    end
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;

    if (rst_n && job_valid && job_ready) starts.push_back('{cycle, int'(job_seq)});
    if (rst_n && rec_valid && rec_ready)
      commits.push_back('{cycle, '{rec_word0, rec_word1, rec_word2, rec_word3}});

    if (idle_watch) begin
      idle_cycles++;
      if (gates != '0) begin
        if (idle_enabled == 0) begin
          idle_first = "";
          for (int i = 0; i < units; i++)
            if (gates[i]) idle_first = {idle_first, idle_first == "" ? "" : ", ", unit_names[i]};
          idle_first = $sformatf("%s at window cycle %0d", idle_first, idle_cycles);
        end
        idle_enabled++;
      end
    end

    // the front-end half is counted in its own clock below
    if (window) begin
      window_cycles++;
      for (int i = 0; i < units; i++) begin
        if (i == 1) continue;
        enabled[i] += longint'(unit_enable[i]);
        valid[i] += longint'(unit_valid[i]);
        used[i] += longint'(unit_used[i]);
      end
    end
  end

  always @(posedge fe_clk) begin
    if (idle_watch && fe_gate) begin
      if (idle_enabled == 0)
        idle_first = $sformatf("capture front-end side at window cycle %0d", idle_cycles);
      idle_enabled++;
    end
    if (window) begin
      enabled[1] += longint'(fe_enable);
      valid[1] += longint'(fe_valid);
      used[1] += longint'(fe_valid);
    end
  end

endmodule

`ifdef SACQ_LARGE
bind sacq_large tb_measure #(
    .LANES(2)
) u_tb_measure (
    .clk(clk),
    .rst_n(rst_n),
    .fe_clk(fe_clk),
    .job_valid(top.seq.s_job_valid),
    .job_ready(top.seq.s_job_ready),
    .job_seq(top.seq.s_job_seq),
    .rec_valid(top.regs.s_rec_valid),
    .rec_ready(top.regs.s_rec_ready),
    .rec_word0(top.seq.m_rec_word0),
    .rec_word1(top.seq.m_rec_word1),
    .rec_word2(top.seq.m_rec_word2),
    .rec_word3(top.seq.m_rec_word3),
    .core_gate(top.capture.u_core_gate.E),
    .fe_gate(top.capture.u_fe_gate.E),
    .resampler_gate(top.resampler_gate.E),
    .fine_gate(top.fine_gate.E),
    .transform_gate({top.g_lane[1].transform_gate.E, top.g_lane[0].transform_gate.E}),
    .spectrum_gate({top.g_lane[1].spectrum_gate.E, top.g_lane[0].spectrum_gate.E}),
    .detector_gate({top.g_lane[1].detector_gate.E, top.g_lane[0].detector_gate.E}),
    .core_enable(top.capture.core_enable),
    .core_valid(top.capture.core_valid),
    .fe_enable(top.capture.fe_enable),
    .fe_valid(top.capture.fe_valid),
    .resampler_busy(top.resampler.busy),
    .resampler_cmd_valid(top.resampler.s_cmd_valid),
    .resampler_start(top.resampler.frame_start),
    .fine_busy(top.fine.busy),
    .fine_cmd_valid(top.fine.s_cmd_valid),
    .transform_busy({top.g_lane[1].fft.busy, top.g_lane[0].fft.busy}),
    .transform_in_valid({top.g_lane[1].fft.s_valid, top.g_lane[0].fft.s_valid}),
    .transform_out_valid({
      top.g_lane[1].fft.m_forward_valid || top.g_lane[1].fft.m_inverse_valid,
      top.g_lane[0].fft.m_forward_valid || top.g_lane[0].fft.m_inverse_valid
    }),
    .transform_out_inverse({top.g_lane[1].fft.m_inverse_valid, top.g_lane[0].fft.m_inverse_valid}),
    .spectrum_busy({top.g_lane[1].spectrum.busy, top.g_lane[0].spectrum.busy}),
    .spectrum_start({
      top.g_lane[1].spectrum.frame_start && top.g_lane[1].spectrum.frame_active,
      top.g_lane[0].spectrum.frame_start && top.g_lane[0].spectrum.frame_active
    }),
    .spectrum_clear({
      |top.g_lane[1].spectrum.clear_bank || top.g_lane[1].spectrum.clear_code,
      |top.g_lane[0].spectrum.clear_bank || top.g_lane[0].spectrum.clear_code
    }),
    .detector_busy({top.g_lane[1].detector.busy, top.g_lane[0].detector.busy})
);
`else
bind sacq_small tb_measure #(
    .LANES(1)
) u_tb_measure (
    .clk(clk),
    .rst_n(rst_n),
    .fe_clk(fe_clk),
    .job_valid(top.seq.s_job_valid),
    .job_ready(top.seq.s_job_ready),
    .job_seq(top.seq.s_job_seq),
    .rec_valid(top.regs.s_rec_valid),
    .rec_ready(top.regs.s_rec_ready),
    .rec_word0(top.seq.m_rec_word0),
    .rec_word1(top.seq.m_rec_word1),
    .rec_word2(top.seq.m_rec_word2),
    .rec_word3(top.seq.m_rec_word3),
    .core_gate(top.capture.u_core_gate.E),
    .fe_gate(top.capture.u_fe_gate.E),
    .resampler_gate(top.resampler_gate.E),
    .fine_gate(top.fine_gate.E),
    .transform_gate(top.g_lane[0].transform_gate.E),
    .spectrum_gate(top.g_lane[0].spectrum_gate.E),
    .detector_gate(top.g_lane[0].detector_gate.E),
    .core_enable(top.capture.core_enable),
    .core_valid(top.capture.core_valid),
    .fe_enable(top.capture.fe_enable),
    .fe_valid(top.capture.fe_valid),
    .resampler_busy(top.resampler.busy),
    .resampler_cmd_valid(top.resampler.s_cmd_valid),
    .resampler_start(top.resampler.frame_start),
    .fine_busy(top.fine.busy),
    .fine_cmd_valid(top.fine.s_cmd_valid),
    .transform_busy(top.g_lane[0].fft.busy),
    .transform_in_valid(top.g_lane[0].fft.s_valid),
    .transform_out_valid(top.g_lane[0].fft.m_forward_valid || top.g_lane[0].fft.m_inverse_valid),
    .transform_out_inverse(top.g_lane[0].fft.m_inverse_valid),
    .spectrum_busy(top.g_lane[0].spectrum.busy),
    .spectrum_start(top.g_lane[0].spectrum.frame_start && top.g_lane[0].spectrum.frame_active),
    .spectrum_clear(|top.g_lane[0].spectrum.clear_bank || top.g_lane[0].spectrum.clear_code),
    .detector_busy(top.g_lane[0].detector.busy)
);
`endif
