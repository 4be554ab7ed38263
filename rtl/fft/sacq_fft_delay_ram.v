module sacq_fft_delay_ram #(
    parameter DELAY = 256,
    parameter WIDTH = 32
) (
    input  wire             clk,
    input  wire             rst_n,
    input  wire             advance,
    input  wire [WIDTH-1:0] s_data,
    output wire [WIDTH-1:0] m_data,
    input  wire             sleep,
    output wire             awake
);

  // Two samples share one word, so the single-port RAM writes in even phases
  // and reads in odd phases. A word is read back two slots ahead of the write
  // pointer, which with the packing and the read latency gives exactly DELAY
  // cycles.
  localparam integer WORDS = DELAY / 2;
  localparam integer ADDR_W = $clog2(WORDS);
  localparam integer WORD_W = 2 * WIDTH;
  localparam [ADDR_W-1:0] READ_AHEAD = 2;

  reg               read_phase_reg;
  reg  [ADDR_W-1:0] slot_reg;
  reg  [ WIDTH-1:0] pack_reg;
  reg  [WORD_W-1:0] word_reg;
  reg  [ WIDTH-1:0] out_low_reg;
  reg  [ WIDTH-1:0] out_high_reg;
  wire [WORD_W-1:0] ram_rdata;

  // Phase and write pointer. A flush leaves them where they are, because the
  // delay does not depend on where the line starts, and so the RAM address
  // holds while the line is idle.
  always @(posedge clk) begin
    if (!rst_n) begin
      read_phase_reg <= 1'b0;
      slot_reg <= {ADDR_W{1'b0}};
    end else if (advance) begin
      read_phase_reg <= ~read_phase_reg;
      if (!read_phase_reg) begin
        slot_reg <= slot_reg + 1'b1;
      end
    end
  end

  // packing
  always @(posedge clk) begin
    if (advance) begin
      if (!read_phase_reg) begin
        pack_reg <= s_data;
      end else begin
        word_reg <= {s_data, pack_reg};
      end
    end
  end

  // the advance comes from registers that are random until the first reset
  // edge, so the RAM is kept idle in reset
  wire              ram_access = advance && rst_n;
  wire              access_write = ~read_phase_reg;
  wire [ADDR_W-1:0] access_addr = read_phase_reg ? slot_reg + READ_AHEAD : slot_reg;

  // Between accesses the RAM sees the inputs of its last access, and the
  // write data of its last write, so that its pins stay still. These copies
  // have no reset because reset must not move them either.
  reg               held_write_reg;
  reg  [ADDR_W-1:0] held_addr_reg;
  reg  [WORD_W-1:0] held_wdata_reg;

  always @(posedge clk) begin
    if (ram_access) begin
      held_write_reg <= access_write;
      held_addr_reg  <= access_addr;
    end
    if (ram_access && access_write) begin
      held_wdata_reg <= word_reg;
    end
  end

  wire              ram_write = ram_access ? access_write : held_write_reg;
  wire [ADDR_W-1:0] ram_addr = ram_access ? access_addr : held_addr_reg;
  wire [WORD_W-1:0] ram_wdata = (ram_access && access_write) ? word_reg : held_wdata_reg;

  sacq_ram_sp #(
      .DEPTH(WORDS),
      .WIDTH(WORD_W)
  ) u_ram (
      .clk  (clk),
      .ce   (ram_access),
      .we   (ram_write),
      .addr (ram_addr),
      .wdata(ram_wdata),
      .rdata(ram_rdata),
      .sleep(sleep),
      .awake(awake)
  );

  // unpacking
  always @(posedge clk) begin
    if (advance) begin
      if (read_phase_reg) begin
        out_low_reg  <= ram_rdata[WIDTH-1:0];
        out_high_reg <= ram_rdata[WORD_W-1:WIDTH];
      end else begin
        out_low_reg <= out_high_reg;
      end
    end
  end

  assign m_data = out_low_reg;

endmodule
