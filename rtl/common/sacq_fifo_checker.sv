module sacq_fifo_checker #(
    parameter WIDTH = 32,
    parameter DEPTH = 4,
    parameter LEVEL_W = 3,
    parameter EXACT_LEVEL = 1
) (
    input wire               wr_clk,
    input wire               wr_rst_n,
    input wire               s_valid,
    input wire               s_ready,
    input wire [  WIDTH-1:0] s_data,
    input wire               rd_clk,
    input wire               rd_rst_n,
    input wire               flush,
    input wire               m_valid,
    input wire               m_ready,
    input wire [  WIDTH-1:0] m_data,
    input wire [LEVEL_W-1:0] level
);

  // reference model
  // A write-side reset or a flush empties the model. The read side may stay
  // in reset after the write side has started, because both pointers start
  // at zero, but it must never enter reset while the write side runs with
  // words pushed. With two clocks the read side sees words late, so its level
  // is only bounded by the model.
  logic        [WIDTH-1:0] model_queue        [$];
  int unsigned             pushes_since_reset;
  logic                    rd_was_running;
  logic        [WIDTH-1:0] expected_data;

  task automatic model_pop;
    if (!rd_rst_n) begin
      if (rd_was_running && wr_rst_n && pushes_since_reset != 0) begin
        $error("fifo read side reset while the write side holds words");
      end
    end else if (EXACT_LEVEL == 0 && 32'(level) > model_queue.size()) begin
      $error("fifo level %0d above the %0d words written", level, model_queue.size());
    end else if (m_valid && model_queue.size() == 0) begin
      $error("fifo offers a word while empty");
    end else if (m_valid && m_ready) begin
      expected_data = model_queue.pop_front();
      if (m_data !== expected_data) begin
        $error("fifo data out of order: got %h, expected %h", m_data, expected_data);
      end
    end
    rd_was_running = rd_rst_n;
  endtask

  task automatic model_push;
    if (!wr_rst_n) begin
      model_queue.delete();
      pushes_since_reset = 0;
    end else if (s_valid && s_ready) begin
      if (model_queue.size() >= DEPTH) begin
        $error("fifo accepted a word while full");
      end
      model_queue.push_back(s_data);
      pushes_since_reset++;
    end
  endtask

  task automatic model_flush;
    if (flush) begin
      model_queue.delete();
      pushes_since_reset = 0;
    end
  endtask

  generate
    if (EXACT_LEVEL) begin : g_one_clock
      int unsigned model_size;

      always @(posedge wr_clk) begin
        model_pop();
        model_push();
        model_flush();
        model_size <= model_queue.size();
      end

      a_level_exact :
      assert property (@(posedge rd_clk) disable iff (!rd_rst_n || flush) 32'(level) == model_size)
      else $error("fifo level %0d, model holds %0d", level, model_size);
    end else begin : g_two_clocks
      always @(posedge rd_clk) begin
        model_pop();
      end
      always @(posedge wr_clk) begin
        model_push();
      end
    end
  endgenerate

  // verilog_format: off
  // write side
  a_s_valid_known :
  assert property (@(posedge wr_clk) disable iff (!wr_rst_n) !$isunknown(s_valid))
  else $error("fifo s_valid unknown");

  a_s_ready_held_low :
  assert property (@(posedge wr_clk) !wr_rst_n || flush |-> !s_ready)
  else $error("fifo ready while in reset or flush");

  // read side
  a_m_valid_known :
  assert property (@(posedge rd_clk) disable iff (!rd_rst_n) !$isunknown(m_valid))
  else $error("fifo m_valid unknown");

  a_m_valid_held :
  assert property (@(posedge rd_clk) disable iff (!rd_rst_n || flush)
      !flush && m_valid && !m_ready |=> m_valid && $stable(m_data))
  else $error("fifo dropped or changed an offered word");

  // level
  a_level_range :
  assert property (@(posedge rd_clk) disable iff (!rd_rst_n) 32'(level) <= DEPTH)
  else $error("fifo level %0d above depth", level);

  a_level_matches_valid :
  assert property (@(posedge rd_clk) disable iff (!rd_rst_n) m_valid == (level != 0))
  else $error("fifo level and m_valid disagree");

  // verilog_format: on

endmodule

bind sacq_fifo sacq_fifo_checker #(
    .WIDTH      (WIDTH),
    .DEPTH      (DEPTH),
    .LEVEL_W    (LEVEL_W),
    .EXACT_LEVEL(1)
) u_fifo_checker (
    .wr_clk  (clk),
    .wr_rst_n(rst_n),
    .s_valid (s_valid),
    .s_ready (s_ready),
    .s_data  (s_data),
    .rd_clk  (clk),
    .rd_rst_n(rst_n),
    .flush   (flush),
    .m_valid (m_valid),
    .m_ready (m_ready),
    .m_data  (m_data),
    .level   (level)
);

bind sacq_async_fifo sacq_fifo_checker #(
    .WIDTH      (WIDTH),
    .DEPTH      (1 << ADDR_W),
    .LEVEL_W    (ADDR_W + 1),
    .EXACT_LEVEL(0)
) u_fifo_checker (
    .wr_clk  (wr_clk),
    .wr_rst_n(wr_rst_n),
    .s_valid (s_valid),
    .s_ready (s_ready),
    .s_data  (s_data),
    .rd_clk  (rd_clk),
    .rd_rst_n(rd_rst_n),
    .flush   (1'b0),
    .m_valid (m_valid),
    .m_ready (m_ready),
    .m_data  (m_data),
    .level   (rd_level)
);
