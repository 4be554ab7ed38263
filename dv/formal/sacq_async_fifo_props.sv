module sacq_async_fifo_props #(
    parameter WIDTH  = 32,
    parameter ADDR_W = 5
) (
    input wire              wr_clk,
    input wire              wr_rst_n,
    input wire              s_valid,
    input wire              s_ready,
    input wire [ WIDTH-1:0] s_data,
    input wire [  ADDR_W:0] wr_bin,
    input wire [  ADDR_W:0] wr_gray,
    input wire [ WIDTH-1:0] stored      [0:(1<<ADDR_W)-1],
    input wire              rd_clk,
    input wire              rd_gclk,
    input wire              rd_rst_n,
    input wire              m_valid,
    input wire              m_ready,
    input wire [ WIDTH-1:0] m_data,
    input wire [  ADDR_W:0] rd_bin,
    input wire [  ADDR_W:0] wr_gray_first,
    input wire [  ADDR_W:0] wr_gray_seen,
    input wire [  ADDR_W:0] rd_gray_first,
    input wire [  ADDR_W:0] rd_gray_seen,
    input wire [  ADDR_W:0] rd_gray,
    input wire [  ADDR_W:0] rd_level
);

  localparam integer COUNT_W = ADDR_W + 2;
  localparam [COUNT_W-1:0] DEPTH_COUNT = 1 << ADDR_W;
  localparam integer WAIT_W = 3;

  // Each side samples the other side's counters directly. The checker is an
  // ideal observer, so this crossing needs no synchronizer.
`ifdef FORMAL
  // left undriven, the proof script makes it a free input
  /* verilator lint_off UNDRIVEN */
  wire watch;
  /* verilator lint_on UNDRIVEN */
`else
  reg [7:0] watch_lfsr;
  wire watch = watch_lfsr[0];

  always @(posedge wr_clk) begin
    if (!wr_rst_n) begin
      watch_lfsr <= 8'h3d;
    end else begin
      watch_lfsr <= {watch_lfsr[6:0], watch_lfsr[7] ^ watch_lfsr[5] ^ watch_lfsr[4] ^ watch_lfsr[3]};
    end
  end
`endif

  wire push = s_valid && s_ready;
  wire pop = m_valid && m_ready;

  // write side
  reg  [COUNT_W-1:0] pushed;
  reg                watch_toggle;
  reg  [COUNT_W-1:0] watch_index;
  reg  [  WIDTH-1:0] watched;
  reg  [   ADDR_W:0] wr_gray_last;
  reg  [ WAIT_W-1:0] wr_wait;

  // read side
  reg  [COUNT_W-1:0] popped;
  reg                ack_toggle;
  reg  [   ADDR_W:0] rd_gray_last;
  reg  [ WAIT_W-1:0] rd_wait;

  wire [COUNT_W-1:0] in_flight = pushed - popped;
  wire               tracking = watch_toggle != ack_toggle;
  wire               watched_out = tracking && pop && (popped == watch_index);
  wire [   ADDR_W:0] wr_gray_change = wr_gray ^ wr_gray_last;
  wire [   ADDR_W:0] rd_gray_change = rd_gray ^ rd_gray_last;

  always @(posedge wr_clk) begin
    if (!wr_rst_n) begin
      pushed       <= {COUNT_W{1'b0}};
      watch_toggle <= 1'b0;
      watch_index  <= {COUNT_W{1'b0}};
      watched      <= {WIDTH{1'b0}};
      wr_gray_last <= {(ADDR_W + 1) {1'b0}};
      wr_wait      <= {WAIT_W{1'b0}};
    end else begin
      pushed       <= pushed + {{(COUNT_W - 1) {1'b0}}, push};
      wr_gray_last <= wr_gray;
      if (push && watch && !tracking) begin
        watch_toggle <= !watch_toggle;
        watch_index  <= pushed;
        watched      <= s_data;
      end
      if (rd_rst_n && !s_ready && in_flight < DEPTH_COUNT) begin
        wr_wait <= wr_wait + 1'b1;
      end else begin
        wr_wait <= {WAIT_W{1'b0}};
      end
    end
  end

  always @(posedge rd_gclk) begin
    if (!rd_rst_n) begin
      popped       <= {COUNT_W{1'b0}};
      ack_toggle   <= 1'b0;
      rd_gray_last <= {(ADDR_W + 1) {1'b0}};
    end else begin
      popped       <= popped + {{(COUNT_W - 1) {1'b0}}, pop};
      rd_gray_last <= rd_gray;
      if (watched_out) begin
        ack_toggle <= !ack_toggle;
      end
    end
  end

  always @(posedge rd_clk) begin
    if (!rd_rst_n) begin
      rd_wait <= {WAIT_W{1'b0}};
    end else if (wr_rst_n && !m_valid && in_flight != {COUNT_W{1'b0}}) begin
      rd_wait <= rd_wait + 1'b1;
    end else begin
      rd_wait <= {WAIT_W{1'b0}};
    end
  end

  // order and content
  a_async_order :
  assert property (@(posedge rd_gclk) disable iff (!rd_rst_n || !wr_rst_n) !watched_out || m_data == watched);

  // pointers and the followed word's slot
  wire [ WIDTH-1:0] watched_slot = stored[watch_index[ADDR_W-1:0]];
  wire [COUNT_W-1:0] watched_ahead = watch_index - popped;

  a_async_wr_pointer :
  assert property (@(posedge wr_clk) disable iff (!wr_rst_n || !rd_rst_n) wr_bin == pushed[ADDR_W:0]);

  a_async_rd_pointer :
  assert property (@(posedge rd_clk) disable iff (!rd_rst_n || !wr_rst_n) rd_bin == popped[ADDR_W:0]);

  a_async_watched_inside :
  assert property (@(posedge rd_clk) disable iff (!rd_rst_n || !wr_rst_n) !tracking || watched_ahead < in_flight);

  a_async_watched_stored :
  assert property (@(posedge rd_clk) disable iff (!rd_rst_n || !wr_rst_n) !tracking || watched_slot == watched);

  // pointers on their way through the synchronizers
  function automatic [COUNT_W-1:0] from_gray(input [ADDR_W:0] gray);
    integer bit_index;
    from_gray = {COUNT_W{1'b0}};
    for (bit_index = ADDR_W; bit_index >= 0; bit_index = bit_index - 1) begin
      from_gray[bit_index] = ^(gray >> bit_index);
    end
  endfunction

  localparam [COUNT_W-1:0] POINTER_MASK = {1'b0, {(ADDR_W + 1) {1'b1}}};

  wire [COUNT_W-1:0] wr_first_ahead = (from_gray(wr_gray_first) - popped) & POINTER_MASK;
  wire [COUNT_W-1:0] wr_seen_ahead = (from_gray(wr_gray_seen) - popped) & POINTER_MASK;
  wire [COUNT_W-1:0] rd_first_behind = (pushed - from_gray(rd_gray_first)) & POINTER_MASK;
  wire [COUNT_W-1:0] rd_seen_behind = (pushed - from_gray(rd_gray_seen)) & POINTER_MASK;

  a_async_wr_sync_order :
  assert property (@(posedge rd_clk) disable iff (!rd_rst_n || !wr_rst_n)
      wr_seen_ahead <= wr_first_ahead && wr_first_ahead <= in_flight);

  a_async_rd_sync_order :
  assert property (@(posedge wr_clk) disable iff (!wr_rst_n || !rd_rst_n)
      in_flight <= rd_first_behind && rd_first_behind <= rd_seen_behind && rd_seen_behind <= DEPTH_COUNT);

  // never written when full, never read when empty
  a_async_no_overrun :
  assert property (@(posedge wr_clk) disable iff (!wr_rst_n || !rd_rst_n) !push || in_flight < DEPTH_COUNT);

  a_async_no_underrun :
  assert property (@(posedge rd_clk) disable iff (!rd_rst_n || !wr_rst_n)
      !m_valid || in_flight != {COUNT_W{1'b0}});

  a_async_level :
  assert property (@(posedge rd_clk) disable iff (!rd_rst_n || !wr_rst_n) {1'b0, rd_level} <= in_flight);

  // one pointer bit changes per clock
  a_async_wr_gray_step :
  assert property (@(posedge wr_clk) disable iff (!wr_rst_n) (wr_gray_change & (wr_gray_change - 1'b1)) == '0);

  a_async_rd_gray_step :
  assert property (@(posedge rd_gclk) disable iff (!rd_rst_n) (rd_gray_change & (rd_gray_change - 1'b1)) == '0);

  // progress: a word is offered, and space is seen, within a few clocks of the other side's update
  a_async_rd_progress :
  assert property (@(posedge rd_clk) disable iff (!rd_rst_n || !wr_rst_n) rd_wait <= 3'd3);

  a_async_wr_progress :
  assert property (@(posedge wr_clk) disable iff (!wr_rst_n || !rd_rst_n) wr_wait <= 3'd3);

`ifdef FORMAL
  // reachable
  c_async_full_order :
  cover property (@(posedge rd_gclk) disable iff (!rd_rst_n || !wr_rst_n) watched_out && in_flight == DEPTH_COUNT);
`endif

endmodule

bind sacq_async_fifo sacq_async_fifo_props #(
    .WIDTH (WIDTH),
    .ADDR_W(ADDR_W)
) u_async_fifo_props (
    .wr_clk  (wr_clk),
    .wr_rst_n(wr_rst_n),
    .s_valid (s_valid),
    .s_ready (s_ready),
    .s_data  (s_data),
    .wr_bin  (wr_bin_reg),
    .wr_gray (wr_gray_reg),
    .stored  (mem),
    .rd_clk  (rd_clk),
    .rd_gclk (rd_gclk),
    .rd_rst_n(rd_rst_n),
    .m_valid (m_valid),
    .m_ready (m_ready),
    .m_data  (m_data),
    .rd_bin  (rd_bin_reg),
    .wr_gray_first (u_wr_gray_sync.stage_reg[0]),
    .wr_gray_seen  (u_wr_gray_sync.stage_reg[1]),
    .rd_gray_first (u_rd_gray_sync.stage_reg[0]),
    .rd_gray_seen  (u_rd_gray_sync.stage_reg[1]),
    .rd_gray (rd_gray_reg),
    .rd_level(rd_level)
);
