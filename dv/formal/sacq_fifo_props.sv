module sacq_fifo_props #(
    parameter WIDTH   = 32,
    parameter DEPTH   = 4,
    parameter LEVEL_W = 3
) (
    input wire               clk,
    input wire               rst_n,
    input wire               flush,
    input wire               s_valid,
    input wire               s_ready,
    input wire [  WIDTH-1:0] s_data,
    input wire               m_valid,
    input wire               m_ready,
    input wire [  WIDTH-1:0] m_data,
    input wire [LEVEL_W-1:0] level
);

  localparam integer COUNT_W = LEVEL_W + 1;
  localparam integer DEPTH_VALUE = DEPTH;
  localparam [COUNT_W-1:0] DEPTH_COUNT = DEPTH_VALUE[COUNT_W-1:0];

  // choice of the word to follow
`ifdef FORMAL
  // left undriven, the proof script makes it a free input
  /* verilator lint_off UNDRIVEN */
  wire watch;
  /* verilator lint_on UNDRIVEN */
`else
  reg [7:0] watch_lfsr;
  wire watch = watch_lfsr[0];

  always @(posedge clk) begin
    if (!rst_n) begin
      watch_lfsr <= 8'h5b;
    end else begin
      watch_lfsr <= {watch_lfsr[6:0], watch_lfsr[7] ^ watch_lfsr[5] ^ watch_lfsr[4] ^ watch_lfsr[3]};
    end
  end
`endif

  wire push = s_valid && s_ready;
  wire pop = m_valid && m_ready;

  // words held, and one followed word with the count of words ahead of it
  reg [COUNT_W-1:0] held;
  reg               tracking;
  reg [COUNT_W-1:0] ahead;
  reg [  WIDTH-1:0] watched;

  wire              watched_out = tracking && pop && (ahead == {COUNT_W{1'b0}});

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      held     <= {COUNT_W{1'b0}};
      tracking <= 1'b0;
      ahead    <= {COUNT_W{1'b0}};
      watched  <= {WIDTH{1'b0}};
    end else begin
      held <= held + {{(COUNT_W - 1) {1'b0}}, push} - {{(COUNT_W - 1) {1'b0}}, pop};
      if (tracking) begin
        if (watched_out) begin
          tracking <= 1'b0;
        end else if (pop) begin
          ahead <= ahead - 1'b1;
        end
      end else if (push && watch) begin
        tracking <= 1'b1;
        ahead    <= held - {{(COUNT_W - 1) {1'b0}}, pop};
        watched  <= s_data;
      end
    end
  end

  // order and content
  a_fifo_order :
  assert property (@(posedge clk) disable iff (!rst_n || flush) !watched_out || m_data == watched);

  a_fifo_watched_inside :
  assert property (@(posedge clk) disable iff (!rst_n || flush) !tracking || ahead < held);

  // level and flags
  a_fifo_level :
  assert property (@(posedge clk) disable iff (!rst_n || flush) {1'b0, level} == held);

  a_fifo_ready :
  assert property (@(posedge clk) disable iff (!rst_n || flush) s_ready == (held < DEPTH_COUNT));

  a_fifo_valid :
  assert property (@(posedge clk) disable iff (!rst_n || flush) m_valid == (held != {COUNT_W{1'b0}}));

`ifdef FORMAL
  // reachable
  c_fifo_full_order :
  cover property (@(posedge clk) disable iff (!rst_n || flush) watched_out && held == DEPTH_COUNT);
`endif

endmodule

bind sacq_fifo sacq_fifo_props #(
    .WIDTH  (WIDTH),
    .DEPTH  (DEPTH),
    .LEVEL_W(LEVEL_W)
) u_fifo_props (
    .clk    (clk),
    .rst_n  (rst_n),
    .flush  (flush),
    .s_valid(s_valid),
    .s_ready(s_ready),
    .s_data (s_data),
    .m_valid(m_valid),
    .m_ready(m_ready),
    .m_data (m_data),
    .level  (level)
);
