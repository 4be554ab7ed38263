module formal_trk_bridge #(
    parameter NARROW = 0,
    parameter APB = 1,
    parameter HITS = 1
) (
    input wire         clk,
    input wire         arst_n,
    input wire         fe_clk,
    input wire         fe_arst_n,
    input wire         apb_psel,
    input wire         apb_penable,
    input wire         apb_pwrite,
    input wire [ 11:0] apb_paddr,
    input wire [ 31:0] apb_pwdata,
    input wire [  3:0] apb_pstrb,
    input wire         hit_offer,
    input wire [109:0] hit_fields,
    input wire         take_enable,
    input wire [ 31:0] rdata,
    input wire         slverr
);

  // resets, each released through its own synchronizer as in the block
  wire rst_n;
  wire fe_rst_n;

  sacq_reset_sync bus_reset (
      .clk   (clk),
      .arst_n(arst_n),
      .rst_n (rst_n)
  );

  sacq_reset_sync fe_reset (
      .clk   (fe_clk),
      .arst_n(fe_arst_n),
      .rst_n (fe_rst_n)
  );

  // APB and HITS choose the traffic. With NARROW set, the proof drives only the end bits of each address,
  // data word and hit field, and holds the others at zero. The bridge copies
  // these bits without looking at them.
  localparam [11:0] ADDR_KEPT = 12'h801;
  localparam [31:0] WORD_KEPT = 32'h8000_0001;
  localparam [109:0] HIT_KEPT = {8'h81, 8'h81, 14'h2001, 16'h8001, 64'h8000_0000_0000_0001};

  // Both reset pins are low at the start and may fall again at any time.
  /* verilator lint_off PROCASSINIT */
  reg started = 1'b0;
  /* verilator lint_on PROCASSINIT */

  always @(posedge clk) begin
    started <= 1'b1;
  end

  // A reset pin, once low, stays low until each clock has risen twice.
  reg       bus_reset_low;
  reg       fe_reset_low;
  reg [1:0] bus_reset_clk_edges;
  reg [1:0] bus_reset_fe_edges;
  reg [1:0] fe_reset_clk_edges;
  reg [1:0] fe_reset_fe_edges;

  always @(posedge clk or negedge arst_n) begin
    if (!arst_n) begin
      bus_reset_low <= 1'b1;
    end else begin
      bus_reset_low <= 1'b0;
    end
  end

  always @(posedge clk or negedge fe_arst_n) begin
    if (!fe_arst_n) begin
      fe_reset_low <= 1'b1;
    end else begin
      fe_reset_low <= 1'b0;
    end
  end

  always @(posedge clk) begin
    bus_reset_clk_edges <= arst_n ? 2'd0 : bus_reset_clk_edges + {1'b0, bus_reset_clk_edges != 2'd2};
    fe_reset_clk_edges  <= fe_arst_n ? 2'd0 : fe_reset_clk_edges + {1'b0, fe_reset_clk_edges != 2'd2};
  end

  always @(posedge fe_clk) begin
    bus_reset_fe_edges <= arst_n ? 2'd0 : bus_reset_fe_edges + {1'b0, bus_reset_fe_edges != 2'd2};
    fe_reset_fe_edges  <= fe_arst_n ? 2'd0 : fe_reset_fe_edges + {1'b0, fe_reset_fe_edges != 2'd2};
  end

`ifdef FORMAL
  always @(*) begin
    if (!started) begin
      assume (!arst_n && !fe_arst_n && bus_reset_clk_edges == 2'd0 && bus_reset_fe_edges == 2'd0 &&
              fe_reset_clk_edges == 2'd0 && fe_reset_fe_edges == 2'd0);
    end
    if (bus_reset_low && (bus_reset_clk_edges != 2'd2 || bus_reset_fe_edges != 2'd2)) begin
      assume (!arst_n);
    end
    if (fe_reset_low && (fe_reset_clk_edges != 2'd2 || fe_reset_fe_edges != 2'd2)) begin
      assume (!fe_arst_n);
    end
    if (APB == 0) begin
      assume (!apb_psel);
    end
    if (HITS == 0) begin
      assume (!hit_offer);
    end
    if (NARROW != 0) begin
      assume ((apb_paddr & ~ADDR_KEPT) == 12'd0 && (apb_pwdata & ~WORD_KEPT) == 32'd0 &&
              (rdata & ~WORD_KEPT) == 32'd0 && (hit_fields & ~HIT_KEPT) == 110'd0);
    end
  end
`endif

  // APB master and hit source, registered on clk so that they change only
  // at its edges, and held by the protocol while waiting
  reg          psel_reg;
  reg          penable_reg;
  reg          pwrite_reg;
  reg  [ 11:0] paddr_reg;
  reg  [ 31:0] pwdata_reg;
  reg  [  3:0] pstrb_reg;
  reg          hit_valid_reg;
  reg  [109:0] hit_fields_reg;

  wire         pready;
  wire         hit_ready;
  wire         waiting = psel_reg && penable_reg && !pready;
  wire         setup = psel_reg && !penable_reg;
  wire         hit_waiting = hit_valid_reg && !hit_ready;

`ifdef FORMAL
  always @(*) begin
    if (!started || !rst_n) begin
      assume (!apb_psel && !hit_offer);
    end else begin
      if (waiting || setup) begin
        assume (apb_psel && apb_penable && apb_pwrite == pwrite_reg && apb_paddr == paddr_reg &&
                apb_pwdata == pwdata_reg && apb_pstrb == pstrb_reg);
      end else begin
        assume (!apb_penable);
      end
      if (hit_waiting) begin
        assume (hit_offer && hit_fields == hit_fields_reg);
      end
    end
  end
`endif

  always @(posedge clk) begin
    psel_reg       <= apb_psel;
    penable_reg    <= apb_penable;
    pwrite_reg     <= apb_pwrite;
    paddr_reg      <= apb_paddr;
    pwdata_reg     <= apb_pwdata;
    pstrb_reg      <= apb_pstrb;
    hit_valid_reg  <= hit_offer;
    hit_fields_reg <= hit_fields;
  end

  // register block: answers every request in the next cycle; handoff: takes
  // a hit whenever its enable is high
  reg         reg_resp_reg;
  reg  [31:0] rdata_reg;
  reg         slverr_reg;
  reg         take_enable_reg;
  wire        reg_req;

  always @(posedge fe_clk) begin
    reg_resp_reg    <= fe_rst_n && reg_req;
    rdata_reg       <= rdata;
    slverr_reg      <= slverr;
    take_enable_reg <= take_enable;
  end

  // outputs are checked by the bound properties
  /* verilator lint_off UNUSEDSIGNAL */
  wire [31:0] prdata;
  wire        pslverr;
  wire        reg_write;
  wire [11:0] reg_addr;
  wire [31:0] reg_wdata;
  wire        reg_strb_ok;
  wire        hit_valid;
  wire [ 7:0] hit_prn;
  wire [ 7:0] hit_seq;
  wire [13:0] hit_code_phase;
  wire [15:0] hit_doppler;
  wire [63:0] hit_start_count;
  /* verilator lint_on UNUSEDSIGNAL */

  sacq_trk_bridge dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .arst_n           (arst_n),
      .fe_clk           (fe_clk),
      .fe_rst_n         (fe_rst_n),
      .fe_arst_n        (fe_arst_n),
      .s_apb_psel       (psel_reg),
      .s_apb_penable    (penable_reg),
      .s_apb_pwrite     (pwrite_reg),
      .s_apb_paddr      (paddr_reg),
      .s_apb_pwdata     (pwdata_reg),
      .s_apb_pstrb      (pstrb_reg),
      .s_apb_prdata     (prdata),
      .s_apb_pready     (pready),
      .s_apb_pslverr    (pslverr),
      .s_hit_valid      (hit_valid_reg),
      .s_hit_ready      (hit_ready),
      .s_hit_prn        (hit_fields_reg[109:102]),
      .s_hit_seq        (hit_fields_reg[101:94]),
      .s_hit_code_phase (hit_fields_reg[93:80]),
      .s_hit_doppler    (hit_fields_reg[79:64]),
      .s_hit_start_count(hit_fields_reg[63:0]),
      .reg_req          (reg_req),
      .reg_write        (reg_write),
      .reg_addr         (reg_addr),
      .reg_wdata        (reg_wdata),
      .reg_strb_ok      (reg_strb_ok),
      .reg_resp         (reg_resp_reg),
      .reg_rdata        (rdata_reg),
      .reg_slverr       (slverr_reg),
      .hit_valid        (hit_valid),
      .hit_take         (hit_valid && take_enable_reg),
      .hit_prn          (hit_prn),
      .hit_seq          (hit_seq),
      .hit_code_phase   (hit_code_phase),
      .hit_doppler      (hit_doppler),
      .hit_start_count  (hit_start_count)
  );

endmodule
