module sacq_trk_bit_fifo_checker (
    input wire             fe_clk,
    input wire             fe_rst_n,
    input wire [     11:0] push_valid,
    input wire [     11:0] push_bit,
    input wire [12*16-1:0] push_index,
    input wire             pop,
    input wire [      5:0] threshold,
    input wire [     31:0] head,
    input wire [      5:0] level,
    input wire             empty,
    input wire             level_event,
    input wire [      3:0] dropped
);

  localparam int DEPTH = 32;
  localparam int CHANNELS = 12;

  // reference queue: pop first, then each channel's entry in channel order
  logic [31:0] model[$];
  int model_dropped;
  int model_pushed;
  int model_level_after;

  always_comb begin
    int size;
    size = model.size();
    if (pop && size > 0) begin
      size--;
    end
    model_pushed  = 0;
    model_dropped = 0;
    for (int channel = 0; channel < CHANNELS; channel++) begin
      if (push_valid[channel]) begin
        if (size < DEPTH) begin
          size++;
          model_pushed++;
        end else begin
          model_dropped++;
        end
      end
    end
    model_level_after = size;
  end

  always @(posedge fe_clk) begin
    if (!fe_rst_n) begin
      model.delete();
    end else begin
      if (pop && model.size() > 0) begin
        void'(model.pop_front());
      end
      for (int channel = 0; channel < CHANNELS; channel++) begin
        if (push_valid[channel] && model.size() < DEPTH) begin
          model.push_back({push_index[channel*16+:16], 11'd0, push_bit[channel], 4'(channel)});
        end
      end
    end
  end

  logic [31:0] model_head;
  int model_size;

  always_comb begin
    model_size = model.size();
    model_head = (model_size > 0) ? model[0] : 32'd0;
  end

  // verilog_format: off
  a_level :
  assert property (@(posedge fe_clk) disable iff (!fe_rst_n) int'(level) == model_size)
  else $error("bit fifo level %0d, expected %0d", level, model_size);

  a_empty :
  assert property (@(posedge fe_clk) disable iff (!fe_rst_n) empty == (model_size == 0))
  else $error("bit fifo empty flag wrong");

  a_head :
  assert property (@(posedge fe_clk) disable iff (!fe_rst_n) head == model_head)
  else $error("bit fifo head %h, expected %h", head, model_head);

  a_dropped :
  assert property (@(posedge fe_clk) disable iff (!fe_rst_n) int'(dropped) == model_dropped)
  else $error("bit fifo dropped %0d, expected %0d", dropped, model_dropped);

  a_level_event :
  assert property (@(posedge fe_clk) disable iff (!fe_rst_n)
      level_event == (model_pushed > 0 && model_level_after >= int'(threshold)))
  else $error("bit fifo level event wrong");

  a_level_bound :
  assert property (@(posedge fe_clk) disable iff (!fe_rst_n) level <= 6'(DEPTH))
  else $error("bit fifo level %0d above its depth", level);
  // verilog_format: on

endmodule

bind sacq_trk_bit_fifo sacq_trk_bit_fifo_checker u_bit_fifo_checker (
    .fe_clk     (fe_clk),
    .fe_rst_n   (fe_rst_n),
    .push_valid (push_valid),
    .push_bit   (push_bit),
    .push_index (push_index),
    .pop        (pop),
    .threshold  (threshold),
    .head       (head),
    .level      (level),
    .empty      (empty),
    .level_event(level_event),
    .dropped    (dropped)
);
