module formal_code_ram #(
    parameter CODE_SLOTS = 2
) (
    input wire        clk,
    input wire        rst_n,
    input wire        sleep,
    input wire        s_rs_valid,
    input wire [ 5:0] s_rs_slot,
    input wire [ 4:0] s_rs_word,
    input wire        s_fin_valid,
    input wire [ 5:0] s_fin_slot,
    input wire [ 4:0] s_fin_word,
    input wire        s_apb_valid,
    input wire        s_apb_write,
    input wire [ 5:0] s_apb_slot,
    input wire [ 4:0] s_apb_word,
    input wire [31:0] s_apb_wdata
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

  // slots in range, as the register block checks them
  always @(*) begin
    assume (32'(s_rs_slot) < CODE_SLOTS);
    assume (32'(s_fin_slot) < CODE_SLOTS);
    assume (32'(s_apb_slot) < CODE_SLOTS);
  end

  // The RAM is put to sleep only when no user needs it, so sleep never rises
  // while it is requested.
  reg sleep_last;

  always @(posedge clk) begin
    sleep_last <= sleep;
  end

  always @(*) begin
    if (started && sleep && !sleep_last) begin
      assume (!s_rs_valid && !s_fin_valid && !s_apb_valid);
    end
  end

  // outputs are checked by the bound properties
  /* verilator lint_off UNUSEDSIGNAL */
  wire        s_rs_ready;
  wire        s_rs_rvalid;
  wire [31:0] s_rs_rdata;
  wire        s_fin_ready;
  wire        s_fin_rvalid;
  wire [31:0] s_fin_rdata;
  wire        s_apb_ready;
  wire        s_apb_rvalid;
  wire [31:0] s_apb_rdata;
  /* verilator lint_on UNUSEDSIGNAL */

  sacq_code_ram #(
      .CODE_SLOTS(CODE_SLOTS)
  ) dut (
      .clk         (clk),
      .rst_n       (rst_n),
      .sleep       (sleep),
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
      .s_apb_rdata (s_apb_rdata)
  );

endmodule
