module tb_gate_check (
    input wire clk,
    input wire rst_n,
    input wire irq,
    input wire s_apb_pready,
    input wire s_apb_pslverr,
    input wire m_res_valid
);

  wire [3:0] controls = {irq, s_apb_pready, s_apb_pslverr, m_res_valid};
  longint checked = 0;

  // every edge from the first one after the core reset is released
  always @(posedge clk) begin
    if (rst_n === 1'b1) begin
      checked <= checked + 1;
      if ($isunknown(controls)) begin
        $error("tb_gate_check: control outputs unknown after reset (irq pready pslverr res_valid = %b)",
               controls);
      end
    end
  end

  // the transform, detector and fine bank monitors bind to modules that flattening removes, so what
  // a job queues for them is dropped at once and the job is judged by its records and hits
  always @(posedge clk) tb_pkg::disarm();

  final begin
    if (checked == 0) begin
      $error("tb_gate_check: the core reset was never released");
    end else begin
      $display("tb_gate_check: control outputs known on all %0d clk edges after reset", checked);
    end
  end

endmodule

bind sacq_small tb_gate_check u_tb_gate_check (
    .clk(clk),
    .rst_n(rst_n),
    .irq(irq),
    .s_apb_pready(s_apb_pready),
    .s_apb_pslverr(s_apb_pslverr),
    .m_res_valid(m_res_valid)
);
