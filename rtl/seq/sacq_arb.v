module sacq_arb #(
    parameter BANKS = 4
) (
    input wire clk,
    input wire rst_n,

    input  wire [BANKS-1:0] sleep,

    input  wire         s_wr_valid,
    output wire         s_wr_ready,
    input  wire [  3:0] s_wr_bank,
    input  wire [  7:0] s_wr_addr,
    input  wire [127:0] s_wr_data,

    input  wire         s_crs_valid,
    output wire         s_crs_ready,
    input  wire [  3:0] s_crs_bank,
    input  wire [  7:0] s_crs_addr,
    output wire         s_crs_rvalid,
    output wire [127:0] s_crs_rdata,

    input  wire         s_fin_valid,
    output wire         s_fin_ready,
    input  wire [  3:0] s_fin_bank,
    input  wire [  7:0] s_fin_addr,
    output wire         s_fin_rvalid,
    output wire [127:0] s_fin_rdata
);

  `include "sacq_defs.vh"

  localparam integer BANK_SEL_W = 4;
  localparam integer BANK_SEL_N = 16;

  wire [BANKS-1:0] awake;

  wire [BANK_SEL_N-1:0] awake_any;

  generate
    if (BANKS < BANK_SEL_N) begin : g_awake_pad
      assign awake_any = {{(BANK_SEL_N - BANKS) {1'b0}}, awake};
    end else begin : g_awake_full
      assign awake_any = awake;
    end
  endgenerate

  // grants, writer first, then coarse, then fine
  wire wr_bank_ok = awake_any[s_wr_bank];
  wire crs_bank_ok = awake_any[s_crs_bank];
  wire fin_bank_ok = awake_any[s_fin_bank];

  wire wr_grant = s_wr_valid && wr_bank_ok;
  wire crs_grant = s_crs_valid && crs_bank_ok && !(wr_grant && (s_wr_bank == s_crs_bank));
  wire fin_grant = s_fin_valid && fin_bank_ok
      && !(wr_grant && (s_wr_bank == s_fin_bank))
      && !(crs_grant && (s_crs_bank == s_fin_bank));

  assign s_wr_ready  = wr_grant;
  assign s_crs_ready = crs_grant;
  assign s_fin_ready = fin_grant;

  // bank access registers
  // Each bank has its own registers, loaded only with its own grant, so the
  // inputs of an idle bank hold while the other banks are accessed.
  wire [BANK_WORD_W-1:0] rdata[0:BANKS-1];

  // bank accesses, presented to each bank's access registers
  wire [BANKS-1:0] bank_access;
  wire [BANKS-1:0] bank_write;
  wire [BANK_ADDR_W-1:0] bank_addr[0:BANKS-1];

  genvar bank;
  generate
    for (bank = 0; bank < BANKS; bank = bank + 1) begin : g_bank
      wire wr_hit = rst_n && wr_grant && (s_wr_bank == bank);
      wire crs_hit = rst_n && crs_grant && (s_crs_bank == bank);
      wire fin_hit = rst_n && fin_grant && (s_fin_bank == bank);

      assign bank_access[bank] = wr_hit || crs_hit || fin_hit;
      assign bank_write[bank]  = wr_hit;
      assign bank_addr[bank]   = wr_hit ? s_wr_addr : crs_hit ? s_crs_addr : s_fin_addr;

      // only the row buffer reads the registered RAM pins
      /* verilator lint_off PINCONNECTEMPTY */
      sacq_ram_access #(
          .DEPTH(BANK_WORDS),
          .WIDTH(BANK_WORD_W)
      ) ram (
          .clk      (clk),
          .clear    (!rst_n),
          .access   (bank_access[bank]),
          .write    (bank_write[bank]),
          .addr     (bank_addr[bank]),
          .wdata    (s_wr_data),
          .rdata    (rdata[bank]),
          .ram_ce   (),
          .ram_we   (),
          .ram_addr (),
          .ram_wdata(),
          .sleep    (sleep[bank]),
          .awake    (awake[bank])
      );
      /* verilator lint_on PINCONNECTEMPTY */
    end
  endgenerate

  // read return, three cycles after the grant
  reg     [BANK_READ_LATENCY:0] crs_pending_reg;
  reg     [BANK_READ_LATENCY:0] fin_pending_reg;
  reg     [     BANK_SEL_W-1:0] crs_bank_reg    [0:BANK_READ_LATENCY];
  reg     [     BANK_SEL_W-1:0] fin_bank_reg    [0:BANK_READ_LATENCY];

  integer                       stage;
  always @(posedge clk) begin
    if (!rst_n) begin
      crs_pending_reg <= {(BANK_READ_LATENCY + 1) {1'b0}};
      fin_pending_reg <= {(BANK_READ_LATENCY + 1) {1'b0}};
      for (stage = 0; stage <= BANK_READ_LATENCY; stage = stage + 1) begin
        crs_bank_reg[stage] <= {BANK_SEL_W{1'b0}};
        fin_bank_reg[stage] <= {BANK_SEL_W{1'b0}};
      end
    end else begin
      crs_pending_reg <= {crs_pending_reg[BANK_READ_LATENCY-1:0], crs_grant};
      fin_pending_reg <= {fin_pending_reg[BANK_READ_LATENCY-1:0], fin_grant};
      crs_bank_reg[0] <= s_crs_bank;
      fin_bank_reg[0] <= s_fin_bank;
      for (stage = 1; stage <= BANK_READ_LATENCY; stage = stage + 1) begin
        crs_bank_reg[stage] <= crs_bank_reg[stage-1];
        fin_bank_reg[stage] <= fin_bank_reg[stage-1];
      end
    end
  end

  wire [BANK_SEL_W-1:0] crs_return_bank = crs_bank_reg[BANK_READ_LATENCY];
  wire [BANK_SEL_W-1:0] fin_return_bank = fin_bank_reg[BANK_READ_LATENCY];

  assign s_crs_rvalid = crs_pending_reg[BANK_READ_LATENCY];
  assign s_fin_rvalid = fin_pending_reg[BANK_READ_LATENCY];

  // return mux
  reg [BANK_WORD_W-1:0] crs_rdata_mux;
  reg [BANK_WORD_W-1:0] fin_rdata_mux;

  integer source;
  always @(*) begin
    crs_rdata_mux = {BANK_WORD_W{1'b0}};
    fin_rdata_mux = {BANK_WORD_W{1'b0}};
    for (source = 0; source < BANKS; source = source + 1) begin
      if (crs_return_bank == source[BANK_SEL_W-1:0]) begin
        crs_rdata_mux = crs_rdata_mux | rdata[source];
      end
      if (fin_return_bank == source[BANK_SEL_W-1:0]) begin
        fin_rdata_mux = fin_rdata_mux | rdata[source];
      end
    end
  end

  // Each read port keeps its last returned word, because a bank's read
  // register also serves the other reader, so read data moves only with a
  // return.
  reg [BANK_WORD_W-1:0] crs_held_reg;
  reg [BANK_WORD_W-1:0] fin_held_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      crs_held_reg <= {BANK_WORD_W{1'b0}};
      fin_held_reg <= {BANK_WORD_W{1'b0}};
    end else begin
      if (s_crs_rvalid) begin
        crs_held_reg <= crs_rdata_mux;
      end
      if (s_fin_rvalid) begin
        fin_held_reg <= fin_rdata_mux;
      end
    end
  end

  assign s_crs_rdata = s_crs_rvalid ? crs_rdata_mux : crs_held_reg;
  assign s_fin_rdata = s_fin_rvalid ? fin_rdata_mux : fin_held_reg;

endmodule
