module sacq_code_ram_props #(
    parameter ADDR_W = 10
) (
    input wire              clk,
    input wire              rst_n,
    input wire              awake,
    input wire              s_rs_valid,
    input wire              s_rs_ready,
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [       5:0] s_rs_slot,
    input wire [       4:0] s_rs_word,
    input wire              s_rs_rvalid,
    input wire [      31:0] s_rs_rdata,
    input wire              s_fin_valid,
    input wire              s_fin_ready,
    input wire [       5:0] s_fin_slot,
    input wire [       4:0] s_fin_word,
    input wire              s_fin_rvalid,
    input wire [      31:0] s_fin_rdata,
    input wire              s_apb_valid,
    input wire              s_apb_ready,
    input wire              s_apb_write,
    input wire [       5:0] s_apb_slot,
    input wire [       4:0] s_apb_word,
    input wire [      31:0] s_apb_wdata,
    /* verilator lint_on UNUSEDSIGNAL */
    input wire              s_apb_rvalid,
    input wire [      31:0] s_apb_rdata,
    input wire              ram_access,
    input wire              ram_write,
    input wire [ADDR_W-1:0] ram_addr,
    input wire [      31:0] ram_wdata
);

  localparam integer RETURN = 3;
  localparam integer SLOT_W = ADDR_W - 5;

  wire              rs_grant = s_rs_valid && s_rs_ready;
  wire              fin_grant = s_fin_valid && s_fin_ready;
  wire              apb_grant = s_apb_valid && s_apb_ready;
  wire [ADDR_W-1:0] rs_addr = {s_rs_slot[SLOT_W-1:0], s_rs_word};
  wire [ADDR_W-1:0] fin_addr = {s_fin_slot[SLOT_W-1:0], s_fin_word};
  wire [ADDR_W-1:0] apb_addr = {s_apb_slot[SLOT_W-1:0], s_apb_word};

  // priority: resampler, fine bank, then software, and only while awake
  a_code_rs_grant :
  assert property (@(posedge clk) disable iff (!rst_n) s_rs_ready == (s_rs_valid && awake));

  a_code_fin_grant :
  assert property (@(posedge clk) disable iff (!rst_n) s_fin_ready == (s_fin_valid && awake && !s_rs_valid));

  a_code_apb_grant :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_apb_ready == (s_apb_valid && awake && !s_rs_valid && !s_fin_valid));

  // one access per cycle
  a_code_one_grant :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(rs_grant && fin_grant) && !(rs_grant && apb_grant) && !(fin_grant && apb_grant));

  // The granted access goes to the access registers in the same cycle. The
  // properties of sacq_ram_access_props, bound into the RAM's
  // sacq_ram_access, take it from there to the RAM pins in the next cycle,
  // only while the RAM is awake.
  wire [ADDR_W-1:0] expected_addr = rs_grant ? rs_addr : fin_grant ? fin_addr : apb_addr;

  a_code_ram_access :
  assert property (@(posedge clk) disable iff (!rst_n)
      ram_access == (rs_grant || fin_grant || apb_grant) &&
      (!ram_access || ram_write == (apb_grant && s_apb_write)));

  a_code_ram_addr :
  assert property (@(posedge clk) disable iff (!rst_n) !ram_access || ram_addr == expected_addr);

  a_code_ram_wdata :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(ram_access && ram_write) || ram_wdata == s_apb_wdata);

  // each read returns once, RETURN cycles after its grant
  reg [RETURN-1:0] rs_granted;
  reg [RETURN-1:0] fin_granted;
  reg [RETURN-1:0] apb_granted;

  always @(posedge clk) begin
    if (!rst_n) begin
      rs_granted  <= {RETURN{1'b0}};
      fin_granted <= {RETURN{1'b0}};
      apb_granted <= {RETURN{1'b0}};
    end else begin
      rs_granted  <= {rs_granted[RETURN-2:0], rs_grant};
      fin_granted <= {fin_granted[RETURN-2:0], fin_grant};
      apb_granted <= {apb_granted[RETURN-2:0], apb_grant && !s_apb_write};
    end
  end

  a_code_rs_return :
  assert property (@(posedge clk) disable iff (!rst_n) s_rs_rvalid == rs_granted[RETURN-1]);

  a_code_fin_return :
  assert property (@(posedge clk) disable iff (!rst_n) s_fin_rvalid == fin_granted[RETURN-1]);

  a_code_apb_return :
  assert property (@(posedge clk) disable iff (!rst_n) s_apb_rvalid == apb_granted[RETURN-1]);

  // read data against one followed word, from its first software write
`ifndef SACQ_FORMAL_CUT_RAM
  reg [ADDR_W-1:0] watch_addr;

`ifdef FORMAL
  // left undriven, the proof script makes it a free input, taken once in reset
  /* verilator lint_off UNDRIVEN */
  wire [ADDR_W-1:0] watch_addr_free;
  /* verilator lint_on UNDRIVEN */

  always @(posedge clk) begin
    if (!rst_n) begin
      watch_addr <= watch_addr_free;
    end
  end
`else
  reg watch_chosen;

  always @(posedge clk) begin
    if (!rst_n) begin
      watch_chosen <= 1'b0;
      watch_addr   <= {ADDR_W{1'b0}};
    end else if (apb_grant && s_apb_write && !watch_chosen) begin
      watch_chosen <= 1'b1;
      watch_addr   <= apb_addr;
    end
  end
`endif

  reg                   shadow_valid;
  reg  [          31:0] shadow;
  reg  [    RETURN-1:0] rs_check;
  reg  [    RETURN-1:0] fin_check;
  reg  [    RETURN-1:0] apb_check;
  reg  [RETURN*32-1:0]  expected_data;

  always @(posedge clk) begin
    if (!rst_n) begin
      shadow_valid  <= 1'b0;
      shadow        <= 32'd0;
      rs_check      <= {RETURN{1'b0}};
      fin_check     <= {RETURN{1'b0}};
      apb_check     <= {RETURN{1'b0}};
      expected_data <= {(RETURN * 32) {1'b0}};
    end else begin
      if (apb_grant && s_apb_write && apb_addr == watch_addr) begin
        shadow_valid <= 1'b1;
        shadow       <= s_apb_wdata;
      end
      rs_check  <= {rs_check[RETURN-2:0], rs_grant && shadow_valid && rs_addr == watch_addr};
      fin_check <= {fin_check[RETURN-2:0], fin_grant && shadow_valid && fin_addr == watch_addr};
      apb_check <= {apb_check[RETURN-2:0],
                    apb_grant && !s_apb_write && shadow_valid && apb_addr == watch_addr};
      expected_data <= {expected_data[(RETURN-1)*32-1:0], shadow};
    end
  end

  wire [31:0] returned_expected = expected_data[RETURN*32-1-:32];

  a_code_rs_data :
  assert property (@(posedge clk) disable iff (!rst_n) !rs_check[RETURN-1] || s_rs_rdata == returned_expected);

  a_code_fin_data :
  assert property (@(posedge clk) disable iff (!rst_n) !fin_check[RETURN-1] || s_fin_rdata == returned_expected);

  a_code_apb_data :
  assert property (@(posedge clk) disable iff (!rst_n) !apb_check[RETURN-1] || s_apb_rdata == returned_expected);

`ifdef FORMAL
  // reachable within the bound
  c_code_rs_data :
  cover property (@(posedge clk) disable iff (!rst_n) rs_check[RETURN-1]);

  c_code_fin_data :
  cover property (@(posedge clk) disable iff (!rst_n) fin_check[RETURN-1]);

  c_code_apb_data :
  cover property (@(posedge clk) disable iff (!rst_n) apb_check[RETURN-1]);
`endif
`endif

endmodule

bind sacq_code_ram sacq_code_ram_props #(
    .ADDR_W(ADDR_W)
) u_code_ram_props (
    .clk         (clk),
    .rst_n       (rst_n),
    .awake       (awake),
    .s_rs_valid  (s_rs_valid),
    .s_rs_ready  (s_rs_ready),
    .s_rs_slot   (s_rs_slot),
    .s_rs_word   (s_rs_word),
    .s_rs_rvalid (s_rs_rvalid),
    .s_rs_rdata  (s_rs_rdata),
    .s_fin_valid (s_fin_valid),
    .s_fin_ready (s_fin_ready),
    .s_fin_slot  (s_fin_slot),
    .s_fin_word  (s_fin_word),
    .s_fin_rvalid(s_fin_rvalid),
    .s_fin_rdata (s_fin_rdata),
    .s_apb_valid (s_apb_valid),
    .s_apb_ready (s_apb_ready),
    .s_apb_write (s_apb_write),
    .s_apb_slot  (s_apb_slot),
    .s_apb_word  (s_apb_word),
    .s_apb_wdata (s_apb_wdata),
    .s_apb_rvalid(s_apb_rvalid),
    .s_apb_rdata (s_apb_rdata),
    .ram_access  (access),
    .ram_write   (write),
    .ram_addr    (grant_addr),
    .ram_wdata   (s_apb_wdata)
);
