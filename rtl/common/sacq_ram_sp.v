module sacq_ram_sp #(
    parameter DEPTH = 16,
    parameter WIDTH = 32,
    parameter WAKE_CYCLES = 4,
    parameter ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  wire              clk,
    input  wire              ce,
    input  wire              we,
    input  wire [ADDR_W-1:0] addr,
    input  wire [ WIDTH-1:0] wdata,
    output wire [ WIDTH-1:0] rdata,
    input  wire              sleep,
    output wire              awake
);

  localparam BITS = DEPTH * WIDTH;
  localparam FLOP_BITS_MAX = 4096;
  localparam ADDR_W_EXPECTED = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam WIDE_DATA_W = 39;
  localparam TILE_ADDR_W = 8;
  localparam TILE_DATA_W = 32;

  // wake-up timer
  // A shift register of !sleep samples rather than a counter, so it settles
  // within WAKE_CYCLES clocks of a known sleep input and needs no reset.
  reg  [WAKE_CYCLES-1:0] wake_shift_reg;
  wire [WAKE_CYCLES-1:0] wake_shift_next;

  generate
    if (WAKE_CYCLES > 1) begin : g_wake_chain
      assign wake_shift_next = {wake_shift_reg[WAKE_CYCLES-2:0], ~sleep};
    end else begin : g_wake_single
      assign wake_shift_next = ~sleep;
    end
  endgenerate

  always @(posedge clk) begin
    wake_shift_reg <= wake_shift_next;
  end

  assign awake = &wake_shift_reg;

  // output register
  wire             read = ce & ~we;
  reg              read_pending_reg;
  reg  [WIDTH-1:0] rdata_reg;
  wire [WIDTH-1:0] array_rdata;

  always @(posedge clk) begin
    read_pending_reg <= read;
  end

  always @(posedge clk) begin
    if (read_pending_reg) begin
      rdata_reg <= array_rdata;
    end
  end

  assign rdata = rdata_reg;

  // The users hold every input outside its access, so a lone macro takes
  // them as they are. The inputs of a tile are forced to zero while the
  // held address selects another tile, so an idle tile's pins stay still.
  generate
    if (ADDR_W != ADDR_W_EXPECTED) begin : g_bad_addr_w

      // address width must follow the depth
      sacq_ram_sp_unsupported_shape u_unsupported ();
      assign array_rdata = {WIDTH{1'b0}};

    end else if (BITS <= FLOP_BITS_MAX) begin : g_flops

      reg [WIDTH-1:0] mem[0:DEPTH-1];
      reg [WIDTH-1:0] array_rdata_reg;

      always @(posedge clk) begin
        if (ce && we) begin
          mem[addr] <= wdata;
        end
      end

      always @(posedge clk) begin
        if (read) begin
          array_rdata_reg <= mem[addr];
        end
      end

      assign array_rdata = array_rdata_reg;

    end else if (DEPTH == 256 && WIDTH == 128) begin : g_256x128

      fakeram_256x128 u_macro (
          .clk    (clk),
          .ce_in  (ce),
          .we_in  (we),
          .addr_in(addr),
          .wd_in  (wdata),
          .rd_out (array_rdata)
      );

    end else if (DEPTH == 2048 && WIDTH == 32) begin : g_2048x32

      wire [WIDE_DATA_W-1:0] macro_wdata = {{(WIDE_DATA_W - WIDTH) {1'b0}}, wdata};
      /* verilator lint_off UNUSEDSIGNAL */
      wire [WIDE_DATA_W-1:0] macro_rdata;
      /* verilator lint_on UNUSEDSIGNAL */

      fakeram7_2048x39 u_macro (
          .clk    (clk),
          .ce_in  (ce),
          .we_in  (we),
          .addr_in(addr),
          .wd_in  (macro_wdata),
          .rd_out (macro_rdata)
      );

      assign array_rdata = macro_rdata[WIDTH-1:0];

    end else if (DEPTH == 1024 && (WIDTH == 32 || WIDTH == 28)) begin : g_1024x32

      // Four 256x32 tiles take less than half the area of one 2048x39 macro
      // with half of its rows left unused.
      localparam TILES = 4;
      localparam SELECT_W = ADDR_W - TILE_ADDR_W;

      wire [SELECT_W-1:0] tile_select = addr[ADDR_W-1:TILE_ADDR_W];
      wire [TILE_ADDR_W-1:0] tile_addr = addr[TILE_ADDR_W-1:0];
      wire [TILE_DATA_W-1:0] tile_wdata = {{(TILE_DATA_W - WIDTH) {1'b0}}, wdata};
      reg [SELECT_W-1:0] tile_select_reg;
      wire [TILE_DATA_W-1:0] tile_rdata[0:TILES-1];
      /* verilator lint_off UNUSEDSIGNAL */
      wire [TILE_DATA_W-1:0] selected_rdata;
      /* verilator lint_on UNUSEDSIGNAL */
      genvar tile;

      for (tile = 0; tile < TILES; tile = tile + 1) begin : g_tile
        localparam [SELECT_W-1:0] TILE_INDEX = tile;
        wire tile_selected = (tile_select == TILE_INDEX);

        fakeram7_256x32 u_macro (
            .clk    (clk),
            .ce_in  (ce & tile_selected),
            .we_in  (we & tile_selected),
            .addr_in(tile_addr & {TILE_ADDR_W{tile_selected}}),
            .wd_in  (tile_wdata & {TILE_DATA_W{tile_selected}}),
            .rd_out (tile_rdata[tile])
        );
      end

      always @(posedge clk) begin
        if (read) begin
          tile_select_reg <= tile_select;
        end
      end

      assign selected_rdata = tile_rdata[tile_select_reg];
      assign array_rdata = selected_rdata[WIDTH-1:0];

    end else if (DEPTH == 512 && WIDTH == 64) begin : g_512x64

      wire tile_select = addr[ADDR_W-1];
      wire [TILE_ADDR_W-1:0] tile_addr = addr[TILE_ADDR_W-1:0];
      reg tile_select_reg;
      wire [WIDTH-1:0] low_rdata;
      wire [WIDTH-1:0] high_rdata;

      fakeram_256x64 u_macro_low (
          .clk    (clk),
          .ce_in  (ce & ~tile_select),
          .we_in  (we & ~tile_select),
          .addr_in(tile_addr & {TILE_ADDR_W{~tile_select}}),
          .wd_in  (wdata & {WIDTH{~tile_select}}),
          .rd_out (low_rdata)
      );

      fakeram_256x64 u_macro_high (
          .clk    (clk),
          .ce_in  (ce & tile_select),
          .we_in  (we & tile_select),
          .addr_in(tile_addr & {TILE_ADDR_W{tile_select}}),
          .wd_in  (wdata & {WIDTH{tile_select}}),
          .rd_out (high_rdata)
      );

      always @(posedge clk) begin
        if (read) begin
          tile_select_reg <= tile_select;
        end
      end

      assign array_rdata = tile_select_reg ? high_rdata : low_rdata;

    end else if (DEPTH == 256 && WIDTH == 64) begin : g_256x64

      fakeram_256x64 u_macro (
          .clk    (clk),
          .ce_in  (ce),
          .we_in  (we),
          .addr_in(addr),
          .wd_in  (wdata),
          .rd_out (array_rdata)
      );

    end else if (DEPTH == 128 && WIDTH == 64) begin : g_128x64

      fakeram7_128x64 u_macro (
          .clk    (clk),
          .ce_in  (ce),
          .we_in  (we),
          .addr_in(addr),
          .wd_in  (wdata),
          .rd_out (array_rdata)
      );

    end else begin : g_unsupported

      // no macro for this shape, stop elaboration
      sacq_ram_sp_unsupported_shape u_unsupported ();
      assign array_rdata = {WIDTH{1'b0}};

    end
  endgenerate

endmodule
