interface tb_if;

  // clocks and resets
  logic clk = 1'b0;
  logic fe_clk = 1'b0;
  logic rst_n = 1'b1;
  logic fe_rst_n = 1'b1;

  // front end and pins
  logic [1:0] fe_sample = 2'b00;
  logic test_en = 1'b0;
  logic abort = 1'b0;
  logic irq;

  // APB
  logic psel = 1'b0;
  logic penable = 1'b0;
  logic pwrite = 1'b0;
  logic [13:0] paddr = '0;
  logic [31:0] pwdata = '0;
  logic [3:0] pstrb = '0;
  logic [2:0] pprot = '0;
  logic [31:0] prdata;
  logic pready;
  logic pslverr;

  // result port
  logic res_valid;
  logic res_ready = 1'b0;
  logic [7:0] res_prn;
  logic [7:0] res_seq;
  logic [13:0] res_code_phase;
  logic [15:0] res_doppler;
  logic [31:0] res_peak;
  logic [31:0] res_noise;
  logic [63:0] res_start_count;

  // testbench state shared with the drivers
  longint cycle = 0;
  int clk_period = 2777;
  bit fe_fast = 1'b0;
  longint fe_count = 0;
  longint stream_base = -1;
  int ready_percent = 70;

endinterface
