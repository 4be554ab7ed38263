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

  // a record waits for the result FIFO or the port
  bit record_waiting = 1'b0;

  // clock edge of the last APB transfer seen at the ports
  longint apb_transfer = -1;

  // gated units in the monitor's order, three a lane after the first four
  localparam int MAX_UNITS = 10;

  string unit_names[MAX_UNITS];
  int units = 0;

  // idle watch
  bit idle_watch = 1'b0;
  longint idle_cycles = 0;
  longint idle_enabled = 0;
  string idle_first = "";

  function automatic void clear_events();
    starts.delete();
    commits.delete();
  endfunction

  function automatic void clear_idle();
    idle_cycles = 0;
    idle_enabled = 0;
    idle_first = "";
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
    input logic apb_psel,
    input logic apb_penable,
    input logic apb_pready,

    input logic core_gate,
    input logic fe_gate,
    input logic resampler_gate,
    input logic fine_gate,
    input logic [LANES-1:0] transform_gate,
    input logic [LANES-1:0] spectrum_gate,
    input logic [LANES-1:0] detector_gate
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

  always @(posedge clk) begin
    cycle <= cycle + 1;

    if (rst_n && job_valid && job_ready) starts.push_back('{cycle, int'(job_seq)});
    if (rst_n && rec_valid && rec_ready)
      commits.push_back('{cycle, '{rec_word0, rec_word1, rec_word2, rec_word3}});
    record_waiting = rst_n && rec_valid && !rec_ready;
    if (apb_psel && apb_penable && apb_pready) apb_transfer = cycle;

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
  end

  always @(posedge fe_clk) begin
    if (idle_watch && fe_gate) begin
      if (idle_enabled == 0)
        idle_first = $sformatf("capture front-end side at window cycle %0d", idle_cycles);
      idle_enabled++;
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
    .apb_psel(s_apb_psel),
    .apb_penable(s_apb_penable),
    .apb_pready(s_apb_pready),
    .core_gate(top.capture.u_core_gate.E),
    .fe_gate(top.capture.u_fe_gate.E),
    .resampler_gate(top.resampler_gate.E),
    .fine_gate(top.fine_gate.E),
    .transform_gate({top.g_lane[1].transform_gate.E, top.g_lane[0].transform_gate.E}),
    .spectrum_gate({top.g_lane[1].spectrum_gate.E, top.g_lane[0].spectrum_gate.E}),
    .detector_gate({top.g_lane[1].detector_gate.E, top.g_lane[0].detector_gate.E})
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
    .apb_psel(s_apb_psel),
    .apb_penable(s_apb_penable),
    .apb_pready(s_apb_pready),
    .core_gate(top.capture.u_core_gate.E),
    .fe_gate(top.capture.u_fe_gate.E),
    .resampler_gate(top.resampler_gate.E),
    .fine_gate(top.fine_gate.E),
    .transform_gate(top.g_lane[0].transform_gate.E),
    .spectrum_gate(top.g_lane[0].spectrum_gate.E),
    .detector_gate(top.g_lane[0].detector_gate.E)
);
`endif
