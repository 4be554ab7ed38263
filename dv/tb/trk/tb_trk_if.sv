interface tb_trk_if;

  // clocks and resets
  logic clk = 1'b0;
  logic fe_clk = 1'b0;
  logic rst_n = 1'b1;
  logic fe_rst_n = 1'b1;

  // front end and pins
  logic [1:0] fe_sample = 2'b00;
  logic test_en = 1'b0;
  logic irq;

  // APB
  logic psel = 1'b0;
  logic penable = 1'b0;
  logic pwrite = 1'b0;
  logic [11:0] paddr = '0;
  logic [31:0] pwdata = '0;
  logic [3:0] pstrb = '0;
  logic [2:0] pprot = '0;
  logic [31:0] prdata;
  logic pready;
  logic pslverr;

  // hit port
  logic hit_valid = 1'b0;
  logic hit_ready;
  logic [7:0] hit_prn = '0;
  logic [7:0] hit_seq = '0;
  logic [13:0] hit_code_phase = '0;
  logic [15:0] hit_doppler = '0;
  logic [31:0] hit_peak = '0;
  logic [31:0] hit_noise = '0;
  logic [63:0] hit_start_count = '0;

  // clock control: clk runs while an access or hit is in flight, or while held free
  int clk_period = 2777;
  int clk_users = 0;
  bit clk_free = 1'b0;
  bit fe_run = 1'b1;
  longint clk_cycles = 0;
  longint fe_cycles = 0;

endinterface
