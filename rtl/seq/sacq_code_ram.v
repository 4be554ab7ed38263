module sacq_code_ram #(
    parameter CODE_SLOTS = 32
) (
    input wire clk,
    input wire rst_n,

    input  wire sleep,

    input  wire        s_rs_valid,
    output wire        s_rs_ready,
    input  wire [ 5:0] s_rs_slot,
    input  wire [ 4:0] s_rs_word,
    output wire        s_rs_rvalid,
    output wire [31:0] s_rs_rdata,

    input  wire        s_fin_valid,
    output wire        s_fin_ready,
    input  wire [ 5:0] s_fin_slot,
    input  wire [ 4:0] s_fin_word,
    output wire        s_fin_rvalid,
    output wire [31:0] s_fin_rdata,

    input  wire        s_apb_valid,
    output wire        s_apb_ready,
    input  wire        s_apb_write,
    input  wire [ 5:0] s_apb_slot,
    input  wire [ 4:0] s_apb_word,
    input  wire [31:0] s_apb_wdata,
    output wire        s_apb_rvalid,
    output wire [31:0] s_apb_rdata
);

  `include "sacq_defs.vh"

  localparam integer SLOT_W = $clog2(CODE_SLOTS);
  localparam integer WORD_SEL_W = 5;
  localparam integer ADDR_W = SLOT_W + WORD_SEL_W;
  localparam integer DEPTH = CODE_SLOTS * CODE_WORDS_PER_SLOT;

  wire awake;

  // the slot fields are six bits in both builds, the small build uses five
  /* verilator lint_off UNUSEDSIGNAL */
  wire [5:0] unused_slots = {s_rs_slot[5], s_fin_slot[5], s_apb_slot[5], 3'b000};
  /* verilator lint_on UNUSEDSIGNAL */

  // resampler first, then fine bank, then software
  wire rs_grant = s_rs_valid && awake;
  wire fin_grant = s_fin_valid && awake && !rs_grant;
  wire apb_grant = s_apb_valid && awake && !rs_grant && !s_fin_valid;

  assign s_rs_ready  = rs_grant;
  assign s_fin_ready = fin_grant;
  assign s_apb_ready = apb_grant;

  // access registers
  wire                   grant = rs_grant || fin_grant || apb_grant;
  wire                   write = apb_grant && s_apb_write;
  reg  [     ADDR_W-1:0] grant_addr;
  wire [CODE_WORD_W-1:0] rdata;

  always @(*) begin
    if (rs_grant) begin
      grant_addr = {s_rs_slot[SLOT_W-1:0], s_rs_word};
    end else if (fin_grant) begin
      grant_addr = {s_fin_slot[SLOT_W-1:0], s_fin_word};
    end else begin
      grant_addr = {s_apb_slot[SLOT_W-1:0], s_apb_word};
    end
  end

  wire access = rst_n && grant;

  // only the row buffer reads the registered RAM pins
  /* verilator lint_off PINCONNECTEMPTY */
  sacq_ram_access #(
      .DEPTH(DEPTH),
      .WIDTH(CODE_WORD_W)
  ) ram (
      .clk      (clk),
      .clear    (!rst_n),
      .access   (access),
      .write    (write),
      .addr     (grant_addr),
      .wdata    (s_apb_wdata),
      .rdata    (rdata),
      .ram_ce   (),
      .ram_we   (),
      .ram_addr (),
      .ram_wdata(),
      .sleep    (sleep),
      .awake    (awake)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // read return, three cycles after the grant
  localparam integer RETURN_STAGES = BANK_READ_LATENCY + 1;

  reg [RETURN_STAGES-1:0] rs_pending_reg;
  reg [RETURN_STAGES-1:0] fin_pending_reg;
  reg [RETURN_STAGES-1:0] apb_pending_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      rs_pending_reg  <= {RETURN_STAGES{1'b0}};
      fin_pending_reg <= {RETURN_STAGES{1'b0}};
      apb_pending_reg <= {RETURN_STAGES{1'b0}};
    end else begin
      rs_pending_reg  <= {rs_pending_reg[RETURN_STAGES-2:0], rs_grant};
      fin_pending_reg <= {fin_pending_reg[RETURN_STAGES-2:0], fin_grant};
      apb_pending_reg <= {apb_pending_reg[RETURN_STAGES-2:0], apb_grant && !s_apb_write};
    end
  end

  assign s_rs_rvalid  = rs_pending_reg[RETURN_STAGES-1];
  assign s_fin_rvalid = fin_pending_reg[RETURN_STAGES-1];
  assign s_apb_rvalid = apb_pending_reg[RETURN_STAGES-1];

  // Each read port keeps its last returned word, so its read data moves only
  // with a return.
  reg [CODE_WORD_W-1:0] rs_held_reg;
  reg [CODE_WORD_W-1:0] fin_held_reg;
  reg [CODE_WORD_W-1:0] apb_held_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      rs_held_reg  <= {CODE_WORD_W{1'b0}};
      fin_held_reg <= {CODE_WORD_W{1'b0}};
      apb_held_reg <= {CODE_WORD_W{1'b0}};
    end else begin
      if (s_rs_rvalid) begin
        rs_held_reg <= rdata;
      end
      if (s_fin_rvalid) begin
        fin_held_reg <= rdata;
      end
      if (s_apb_rvalid) begin
        apb_held_reg <= rdata;
      end
    end
  end

  assign s_rs_rdata  = s_rs_rvalid ? rdata : rs_held_reg;
  assign s_fin_rdata = s_fin_rvalid ? rdata : fin_held_reg;
  assign s_apb_rdata = s_apb_rvalid ? rdata : apb_held_reg;

endmodule
