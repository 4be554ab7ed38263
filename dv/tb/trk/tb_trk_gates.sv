// The block as the testbench sees it in a netlist run. The flat netlist keeps none of the units
// that the monitors bind to, so the RTL top, renamed sacq_trk_rtl, runs beside the netlist
// (renamed sacq_trk_netlist) from the same pins, and its monitors tell the model in which
// front-end cycle each access, hit and unit event happened. Every output is the netlist's.
module sacq_trk (
    input  wire        clk,
    input  wire        rst_n,
    input  wire        fe_clk,
    input  wire        fe_rst_n,
    input  wire [ 1:0] fe_sample,
    input  wire        test_en,
    output wire        irq,
    input  wire        s_apb_psel,
    input  wire        s_apb_penable,
    input  wire        s_apb_pwrite,
    input  wire [11:0] s_apb_paddr,
    input  wire [31:0] s_apb_pwdata,
    input  wire [ 3:0] s_apb_pstrb,
    input  wire [ 2:0] s_apb_pprot,
    output wire [31:0] s_apb_prdata,
    output wire        s_apb_pready,
    output wire        s_apb_pslverr,
    input  wire        s_hit_valid,
    output wire        s_hit_ready,
    input  wire [ 7:0] s_hit_prn,
    input  wire [ 7:0] s_hit_seq,
    input  wire [13:0] s_hit_code_phase,
    input  wire [15:0] s_hit_doppler,
    input  wire [31:0] s_hit_peak,
    input  wire [31:0] s_hit_noise,
    input  wire [63:0] s_hit_start_count
);

  import tb_trk_pkg::fail;

  sacq_trk_netlist u_netlist (
      .clk              (clk),
      .rst_n            (rst_n),
      .fe_clk           (fe_clk),
      .fe_rst_n         (fe_rst_n),
      .fe_sample        (fe_sample),
      .test_en          (test_en),
      .irq              (irq),
      .s_apb_psel       (s_apb_psel),
      .s_apb_penable    (s_apb_penable),
      .s_apb_pwrite     (s_apb_pwrite),
      .s_apb_paddr      (s_apb_paddr),
      .s_apb_pwdata     (s_apb_pwdata),
      .s_apb_pstrb      (s_apb_pstrb),
      .s_apb_pprot      (s_apb_pprot),
      .s_apb_prdata     (s_apb_prdata),
      .s_apb_pready     (s_apb_pready),
      .s_apb_pslverr    (s_apb_pslverr),
      .s_hit_valid      (s_hit_valid),
      .s_hit_ready      (s_hit_ready),
      .s_hit_prn        (s_hit_prn),
      .s_hit_seq        (s_hit_seq),
      .s_hit_code_phase (s_hit_code_phase),
      .s_hit_doppler    (s_hit_doppler),
      .s_hit_peak       (s_hit_peak),
      .s_hit_noise      (s_hit_noise),
      .s_hit_start_count(s_hit_start_count)
  );

  wire        reference_irq;
  wire [31:0] reference_prdata;
  wire        reference_pready;
  wire        reference_pslverr;
  wire        reference_hit_ready;

  sacq_trk_rtl u_reference (
      .clk              (clk),
      .rst_n            (rst_n),
      .fe_clk           (fe_clk),
      .fe_rst_n         (fe_rst_n),
      .fe_sample        (fe_sample),
      .test_en          (test_en),
      .irq              (reference_irq),
      .s_apb_psel       (s_apb_psel),
      .s_apb_penable    (s_apb_penable),
      .s_apb_pwrite     (s_apb_pwrite),
      .s_apb_paddr      (s_apb_paddr),
      .s_apb_pwdata     (s_apb_pwdata),
      .s_apb_pstrb      (s_apb_pstrb),
      .s_apb_pprot      (s_apb_pprot),
      .s_apb_prdata     (reference_prdata),
      .s_apb_pready     (reference_pready),
      .s_apb_pslverr    (reference_pslverr),
      .s_hit_valid      (s_hit_valid),
      .s_hit_ready      (reference_hit_ready),
      .s_hit_prn        (s_hit_prn),
      .s_hit_seq        (s_hit_seq),
      .s_hit_code_phase (s_hit_code_phase),
      .s_hit_doppler    (s_hit_doppler),
      .s_hit_peak       (s_hit_peak),
      .s_hit_noise      (s_hit_noise),
      .s_hit_start_count(s_hit_start_count)
  );

  wire [2:0] bus_controls = {s_apb_pready, s_apb_pslverr, s_hit_ready};
  wire [2:0] reference_bus_controls = {reference_pready, reference_pslverr, reference_hit_ready};
  longint bus_cycles = 0;
  longint fe_cycles = 0;
  longint compared = 0;
  longint different = 0;

  // bus side, in the middle of each clk cycle after the bus reset is released
  always @(negedge clk) begin
    if (rst_n === 1'b1) begin
      bus_cycles++;
      if ($isunknown(bus_controls))
        fail($sformatf("tb_trk_gates: pready pslverr hit_ready %b unknown after reset", bus_controls));
      if (!$isunknown(reference_bus_controls)) begin
        compared++;
        if (bus_controls !== reference_bus_controls) begin
          different++;
          fail($sformatf("tb_trk_gates: pready pslverr hit_ready %b in the netlist, %b in the RTL", bus_controls,
                         reference_bus_controls));
        end
      end
      if (reference_pready === 1'b1 && !$isunknown(reference_prdata)) begin
        compared++;
        if (s_apb_prdata !== reference_prdata) begin
          different++;
          fail($sformatf("tb_trk_gates: PRDATA 0x%08h in the netlist, 0x%08h in the RTL", s_apb_prdata,
                         reference_prdata));
        end
      end
    end
  end

  // front-end side, in the middle of each fe_clk cycle after the front-end reset is released
  always @(negedge fe_clk) begin
    if (fe_rst_n === 1'b1) begin
      fe_cycles++;
      if ($isunknown(irq)) fail("tb_trk_gates: irq unknown after reset");
      if (!$isunknown(reference_irq)) begin
        compared++;
        if (irq !== reference_irq) begin
          different++;
          fail($sformatf("tb_trk_gates: irq %b in the netlist, %b in the RTL", irq, reference_irq));
        end
      end
    end
  end

  final begin
    if (bus_cycles == 0 || fe_cycles == 0) begin
      fail("tb_trk_gates: a reset was never released");
    end else begin
      $display("tb_trk_gates: control outputs known in all %0d clk and %0d fe_clk cycles after reset, %0d outputs compared with the RTL, %0d different",
               bus_cycles, fe_cycles, compared, different);
    end
  end

endmodule
