module formal_arb #(
    parameter BANKS = 2
) (
    input wire             clk,
    input wire             rst_n,
    input wire [BANKS-1:0] sleep,
    input wire             s_wr_valid,
    input wire [      3:0] s_wr_bank,
    input wire [      7:0] s_wr_addr,
    input wire [    127:0] s_wr_data,
    input wire             s_crs_valid,
    input wire [      3:0] s_crs_bank,
    input wire [      7:0] s_crs_addr,
    input wire             s_fin_valid,
    input wire [      3:0] s_fin_bank,
    input wire [      7:0] s_fin_addr
);

  // reset in the first cycle
  /* verilator lint_off PROCASSINIT */
  reg started = 1'b0;
  /* verilator lint_on PROCASSINIT */

  always @(posedge clk) begin
    started <= 1'b1;
  end

  always @(*) begin
    if (!started) begin
      assume (!rst_n);
    end
  end

  // A bank is put to sleep only when none of its users needs it, so sleep
  // never rises while the bank is requested.
  reg [BANKS-1:0] sleep_last;
  integer bank;

  always @(posedge clk) begin
    sleep_last <= sleep;
  end

  always @(*) begin
    for (bank = 0; bank < BANKS; bank = bank + 1) begin
      if (started && sleep[bank] && !sleep_last[bank]) begin
        assume (!(s_wr_valid && 32'(s_wr_bank) == bank));
        assume (!(s_crs_valid && 32'(s_crs_bank) == bank));
        assume (!(s_fin_valid && 32'(s_fin_bank) == bank));
      end
    end
  end

  // outputs are checked by the bound properties
  /* verilator lint_off UNUSEDSIGNAL */
  wire             s_wr_ready;
  wire             s_crs_ready;
  wire             s_crs_rvalid;
  wire [    127:0] s_crs_rdata;
  wire             s_fin_ready;
  wire             s_fin_rvalid;
  wire [    127:0] s_fin_rdata;
  /* verilator lint_on UNUSEDSIGNAL */

  sacq_arb #(
      .BANKS(BANKS)
  ) dut (
      .clk         (clk),
      .rst_n       (rst_n),
      .sleep       (sleep),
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
      .s_fin_rdata (s_fin_rdata)
  );

endmodule
