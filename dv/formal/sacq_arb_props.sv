module sacq_arb_props #(
    parameter BANKS  = 4,
    parameter ADDR_W = 8,
    parameter WORD_W = 128
) (
    input wire              clk,
    input wire              rst_n,
    input wire [ BANKS-1:0] awake,
    input wire              s_wr_valid,
    input wire              s_wr_ready,
    input wire [       3:0] s_wr_bank,
    input wire [       7:0] s_wr_addr,
    input wire [     127:0] s_wr_data,
    input wire              s_crs_valid,
    input wire              s_crs_ready,
    input wire [       3:0] s_crs_bank,
    input wire [       7:0] s_crs_addr,
    input wire              s_crs_rvalid,
    input wire [     127:0] s_crs_rdata,
    input wire              s_fin_valid,
    input wire              s_fin_ready,
    input wire [       3:0] s_fin_bank,
    input wire [       7:0] s_fin_addr,
    input wire              s_fin_rvalid,
    input wire [     127:0] s_fin_rdata,
    input wire [ BANKS-1:0] bank_access,
    input wire [ BANKS-1:0] bank_write,
    input wire [ADDR_W-1:0] bank_addr   [0:BANKS-1],
    input wire [WORD_W-1:0] bank_rdata  [0:BANKS-1]
);

  localparam integer RETURN = 3;

  function automatic bit bank_open(input [3:0] select, input [BANKS-1:0] awake_banks);
    logic [15:0] padded;
    padded = '0;
    padded[BANKS-1:0] = awake_banks;
    bank_open = (32'(select) < BANKS) && padded[select];
  endfunction

  // grants
  wire wr_grant = s_wr_valid && s_wr_ready;
  wire crs_grant = s_crs_valid && s_crs_ready;
  wire fin_grant = s_fin_valid && s_fin_ready;

  // one owner per bank and cycle
  a_arb_wr_crs_exclusive :
  assert property (@(posedge clk) disable iff (!rst_n) !(wr_grant && crs_grant && s_wr_bank == s_crs_bank));

  a_arb_wr_fin_exclusive :
  assert property (@(posedge clk) disable iff (!rst_n) !(wr_grant && fin_grant && s_wr_bank == s_fin_bank));

  a_arb_crs_fin_exclusive :
  assert property (@(posedge clk) disable iff (!rst_n) !(crs_grant && fin_grant && s_crs_bank == s_fin_bank));

  // writer first, then coarse, then fine, and every request to a free awake bank is granted
  a_arb_wr_grant :
  assert property (@(posedge clk) disable iff (!rst_n) s_wr_ready == (s_wr_valid && bank_open(
      s_wr_bank, awake
  )));

  a_arb_crs_grant :
  assert property (@(posedge clk) disable iff (!rst_n) s_crs_ready == (s_crs_valid && bank_open(
      s_crs_bank, awake
  ) && !(wr_grant && s_wr_bank == s_crs_bank)));

  a_arb_fin_grant :
  assert property (@(posedge clk) disable iff (!rst_n) s_fin_ready == (s_fin_valid && bank_open(
      s_fin_bank, awake
  ) && !(wr_grant && s_wr_bank == s_fin_bank) && !(crs_grant && s_crs_bank == s_fin_bank)));

  // Each grant presents its access to its bank's access registers in the
  // same cycle, with its address, and the capture's data as the write data.
  // The properties of sacq_ram_access_props, bound into every bank's
  // sacq_ram_access, take it from there to the RAM pins in the next cycle,
  // only while the bank is awake.
  reg [BANKS-1:0] expected_access;
  reg [BANKS-1:0] expected_write;
  reg [BANKS-1:0][ADDR_W-1:0] expected_addr;
  integer bank;

  always @(*) begin
    for (bank = 0; bank < BANKS; bank = bank + 1) begin
      expected_access[bank] = (wr_grant && 32'(s_wr_bank) == bank) ||
          (crs_grant && 32'(s_crs_bank) == bank) || (fin_grant && 32'(s_fin_bank) == bank);
      expected_write[bank] = wr_grant && 32'(s_wr_bank) == bank;
      if (wr_grant && 32'(s_wr_bank) == bank) begin
        expected_addr[bank] = s_wr_addr[ADDR_W-1:0];
      end else if (crs_grant && 32'(s_crs_bank) == bank) begin
        expected_addr[bank] = s_crs_addr[ADDR_W-1:0];
      end else begin
        expected_addr[bank] = s_fin_addr[ADDR_W-1:0];
      end
    end
  end

  a_arb_bank_access :
  assert property (@(posedge clk) disable iff (!rst_n)
      bank_access == expected_access && bank_write == expected_write);

  genvar access_bank;
  generate
    for (access_bank = 0; access_bank < BANKS; access_bank = access_bank + 1) begin : g_access
      a_arb_bank_addr :
      assert property (@(posedge clk) disable iff (!rst_n)
          !bank_access[access_bank] || bank_addr[access_bank] == expected_addr[access_bank]);
    end
  endgenerate

  // each granted read returns once, RETURN cycles later, from its own bank
  reg [RETURN-1:0] crs_granted;
  reg [RETURN-1:0] fin_granted;
  reg [RETURN-1:0][3:0] crs_bank_delay;
  reg [RETURN-1:0][3:0] fin_bank_delay;
  integer          stage;

  always @(posedge clk) begin
    if (!rst_n) begin
      crs_granted <= {RETURN{1'b0}};
      fin_granted <= {RETURN{1'b0}};
      for (stage = 0; stage < RETURN; stage = stage + 1) begin
        crs_bank_delay[stage] <= 4'd0;
        fin_bank_delay[stage] <= 4'd0;
      end
    end else begin
      crs_granted <= {crs_granted[RETURN-2:0], crs_grant};
      fin_granted <= {fin_granted[RETURN-2:0], fin_grant};
      crs_bank_delay[0] <= s_crs_bank;
      fin_bank_delay[0] <= s_fin_bank;
      for (stage = 1; stage < RETURN; stage = stage + 1) begin
        crs_bank_delay[stage] <= crs_bank_delay[stage-1];
        fin_bank_delay[stage] <= fin_bank_delay[stage-1];
      end
    end
  end

  // only the bits that select one of BANKS are used
  /* verilator lint_off UNUSEDSIGNAL */
  wire [3:0] crs_return_bank = crs_bank_delay[RETURN-1];
  wire [3:0] fin_return_bank = fin_bank_delay[RETURN-1];
  /* verilator lint_on UNUSEDSIGNAL */

  a_arb_crs_return :
  assert property (@(posedge clk) disable iff (!rst_n) s_crs_rvalid == crs_granted[RETURN-1]);

  a_arb_fin_return :
  assert property (@(posedge clk) disable iff (!rst_n) s_fin_rvalid == fin_granted[RETURN-1]);

  a_arb_crs_route :
  assert property (@(posedge clk) disable iff (!rst_n)
      !s_crs_rvalid || s_crs_rdata[WORD_W-1:0] === bank_rdata[crs_return_bank[$clog2(BANKS)-1:0]]);

  a_arb_fin_route :
  assert property (@(posedge clk) disable iff (!rst_n)
      !s_fin_rvalid || s_fin_rdata[WORD_W-1:0] === bank_rdata[fin_return_bank[$clog2(BANKS)-1:0]]);

  // read data against one followed location, from the first write that reaches it
`ifndef SACQ_FORMAL_CUT_RAM
  reg  [3:0] watch_bank;
  reg  [7:0] watch_addr;

`ifdef FORMAL
  // left undriven, the proof script makes them free inputs, taken once in reset
  /* verilator lint_off UNDRIVEN */
  wire [3:0] watch_bank_free;
  wire [7:0] watch_addr_free;
  /* verilator lint_on UNDRIVEN */

  always @(posedge clk) begin
    if (!rst_n) begin
      watch_bank <= watch_bank_free;
      watch_addr <= watch_addr_free;
    end
  end
`else
  reg        watch_chosen;

  always @(posedge clk) begin
    if (!rst_n) begin
      watch_chosen <= 1'b0;
      watch_bank   <= 4'd0;
      watch_addr   <= 8'd0;
    end else if (wr_grant && !watch_chosen) begin
      watch_chosen <= 1'b1;
      watch_bank   <= s_wr_bank;
      watch_addr   <= s_wr_addr;
    end
  end
`endif

  wire               watched_write = wr_grant && s_wr_bank == watch_bank && s_wr_addr == watch_addr;
  reg                shadow_valid;
  reg  [WORD_W-1:0]  shadow;
  reg  [RETURN-1:0]  crs_check;
  reg  [RETURN-1:0]  fin_check;
  reg  [RETURN-1:0][WORD_W-1:0] crs_expected;
  reg  [RETURN-1:0][WORD_W-1:0] fin_expected;

  always @(posedge clk) begin
    if (!rst_n) begin
      shadow_valid <= 1'b0;
      shadow       <= {WORD_W{1'b0}};
      crs_check    <= {RETURN{1'b0}};
      fin_check    <= {RETURN{1'b0}};
      for (stage = 0; stage < RETURN; stage = stage + 1) begin
        crs_expected[stage] <= {WORD_W{1'b0}};
        fin_expected[stage] <= {WORD_W{1'b0}};
      end
    end else begin
      if (watched_write) begin
        shadow_valid <= 1'b1;
        shadow       <= s_wr_data[WORD_W-1:0];
      end
      crs_check <= {crs_check[RETURN-2:0],
                    crs_grant && shadow_valid && s_crs_bank == watch_bank && s_crs_addr == watch_addr};
      fin_check <= {fin_check[RETURN-2:0],
                    fin_grant && shadow_valid && s_fin_bank == watch_bank && s_fin_addr == watch_addr};
      crs_expected[0] <= shadow;
      fin_expected[0] <= shadow;
      for (stage = 1; stage < RETURN; stage = stage + 1) begin
        crs_expected[stage] <= crs_expected[stage-1];
        fin_expected[stage] <= fin_expected[stage-1];
      end
    end
  end

  a_arb_crs_data :
  assert property (@(posedge clk) disable iff (!rst_n)
      !crs_check[RETURN-1] || s_crs_rdata[WORD_W-1:0] == crs_expected[RETURN-1]);

  a_arb_fin_data :
  assert property (@(posedge clk) disable iff (!rst_n)
      !fin_check[RETURN-1] || s_fin_rdata[WORD_W-1:0] == fin_expected[RETURN-1]);

`ifdef FORMAL
  // reachable within the bound
  c_arb_crs_data :
  cover property (@(posedge clk) disable iff (!rst_n) crs_check[RETURN-1]);

  c_arb_fin_data :
  cover property (@(posedge clk) disable iff (!rst_n) fin_check[RETURN-1]);
`endif
`endif

endmodule

bind sacq_arb sacq_arb_props #(
    .BANKS (BANKS),
    .ADDR_W(BANK_ADDR_W),
    .WORD_W(BANK_WORD_W)
) u_arb_props (
    .clk         (clk),
    .rst_n       (rst_n),
    .awake       (awake),
    .s_wr_valid  (s_wr_valid),
    .s_wr_ready  (s_wr_ready),
    .s_wr_bank   (s_wr_bank),
    .s_wr_addr   (s_wr_addr),
    .s_wr_data   (s_wr_data),
    .s_crs_valid (s_crs_valid),
    .s_crs_ready (s_crs_ready),
    .s_crs_bank  (s_crs_bank),
    .s_crs_addr  (s_crs_addr),
    .s_crs_rvalid(s_crs_rvalid),
    .s_crs_rdata (s_crs_rdata),
    .s_fin_valid (s_fin_valid),
    .s_fin_ready (s_fin_ready),
    .s_fin_bank  (s_fin_bank),
    .s_fin_addr  (s_fin_addr),
    .s_fin_rvalid(s_fin_rvalid),
    .s_fin_rdata (s_fin_rdata),
    .bank_access (bank_access),
    .bank_write  (bank_write),
    .bank_addr   (bank_addr),
    .bank_rdata  (rdata)
);
