module sacq_trk_bit_fifo_props (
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
    input wire [      3:0] dropped,
    input wire [      4:0] wr_ptr,
    input wire [      4:0] rd_ptr,
    input wire [32*21-1:0] entries
);

  localparam integer CHANNELS = 12;
  localparam integer DEPTH = 32;
  localparam integer HELD_W = 7;
  localparam integer STORED_W = 21;
  localparam [HELD_W-1:0] DEPTH_HELD = 7'd32;

  // choice of the entry to follow
`ifdef FORMAL
  // left undriven, the proof script makes them free inputs
  /* verilator lint_off UNDRIVEN */
  wire       watch;
  wire [3:0] watch_channel_free;
  /* verilator lint_on UNDRIVEN */
`else
  reg  [7:0] watch_lfsr;
  wire       watch = watch_lfsr[0] && watch_lfsr[3];
  wire [3:0] watch_channel_free = watch_lfsr[7:4];

  always @(posedge fe_clk) begin
    if (!fe_rst_n) begin
      watch_lfsr <= 8'h5b;
    end else begin
      watch_lfsr <= {
        watch_lfsr[6:0], watch_lfsr[7] ^ watch_lfsr[5] ^ watch_lfsr[4] ^ watch_lfsr[3]
      };
    end
  end
`endif

  // entries held, by the rule: pop first, then channels in order while space lasts
  reg     [         HELD_W-1:0] held;
  wire                          popped = pop && (held != {HELD_W{1'b0}});
  wire    [         HELD_W-1:0] space = DEPTH_HELD - held + {{(HELD_W - 1) {1'b0}}, popped};

  reg     [       CHANNELS-1:0] taken;
  reg     [         HELD_W-1:0] offered_total;
  reg     [         HELD_W-1:0] taken_total;
  reg     [HELD_W*CHANNELS-1:0] taken_before;
  integer                       channel;

  always @(*) begin
    offered_total = {HELD_W{1'b0}};
    taken_total   = {HELD_W{1'b0}};
    for (channel = 0; channel < CHANNELS; channel = channel + 1) begin
      taken_before[channel*HELD_W+:HELD_W] = taken_total;
      taken[channel] = push_valid[channel] && (offered_total < space);
      offered_total = offered_total + {{(HELD_W - 1) {1'b0}}, push_valid[channel]};
      taken_total = taken_total + {{(HELD_W - 1) {1'b0}}, taken[channel]};
    end
  end

  wire [HELD_W-1:0] held_next = held - {{(HELD_W - 1) {1'b0}}, popped} + taken_total;

  function [31:0] entry_word;
    input [3:0] source;
    input value;
    input [15:0] index;
    begin
      entry_word = {index, 11'd0, value, source};
    end
  endfunction

  // one followed entry, with the count of entries ahead of it; the buses are
  // padded to sixteen channels so that every choice indexes a defined bit
  wire [         15:0] taken_padded = {4'd0, taken};
  wire [         15:0] bit_padded = {4'd0, push_bit};
  wire [    16*16-1:0] index_padded = {64'd0, push_index};
  wire [16*HELD_W-1:0] before_padded = {{(4 * HELD_W) {1'b0}}, taken_before};
  wire                 chosen = watch && taken_padded[watch_channel_free];

  reg                  tracking;
  reg  [   HELD_W-1:0] ahead;
  reg  [         31:0] watched;

  wire                 watched_head = tracking && (ahead == {HELD_W{1'b0}});

  always @(posedge fe_clk) begin
    if (!fe_rst_n) begin
      held     <= {HELD_W{1'b0}};
      tracking <= 1'b0;
      ahead    <= {HELD_W{1'b0}};
      watched  <= 32'd0;
    end else begin
      held <= held_next;
      if (tracking) begin
        if (watched_head && popped) begin
          tracking <= 1'b0;
        end else if (popped) begin
          ahead <= ahead - 1'b1;
        end
      end else if (chosen) begin
        tracking <= 1'b1;
        ahead    <= held - {{(HELD_W - 1) {1'b0}}, popped} + before_padded[watch_channel_free*HELD_W+:HELD_W];
        watched <= entry_word(
            watch_channel_free,
            bit_padded[watch_channel_free],
            index_padded[watch_channel_free*16+:16]
        );
      end
    end
  end

  // slot of the followed entry, for the proof's lemma
  wire [4:0] watched_slot = rd_ptr + ahead[4:0];
  wire [STORED_W-1:0] watched_stored = entries[watched_slot*STORED_W+:STORED_W];

  // order, content and the full rule
  a_bit_fifo_order :
  assert property (@(posedge fe_clk) disable iff (!fe_rst_n) !watched_head || (!empty && head == watched));

  a_bit_fifo_inside :
  assert property (@(posedge fe_clk) disable iff (!fe_rst_n) !tracking || ahead < held);

  a_bit_fifo_level :
  assert property (@(posedge fe_clk) disable iff (!fe_rst_n) {1'b0, level} == held);

  a_bit_fifo_empty :
  assert property (@(posedge fe_clk) disable iff (!fe_rst_n) empty == (held == {HELD_W{1'b0}}) && (!empty || head == 32'd0));

  a_bit_fifo_dropped :
  assert property (@(posedge fe_clk) disable iff (!fe_rst_n) {3'd0, dropped} == offered_total - taken_total);

  a_bit_fifo_level_event :
  assert property (@(posedge fe_clk) disable iff (!fe_rst_n)
      level_event == (taken_total != {HELD_W{1'b0}} && held_next >= {1'b0, threshold}));

  // lemmas that make the order property inductive
  a_bit_fifo_bound :
  assert property (@(posedge fe_clk) disable iff (!fe_rst_n) held <= DEPTH_HELD);

  a_bit_fifo_pointers :
  assert property (@(posedge fe_clk) disable iff (!fe_rst_n) wr_ptr - rd_ptr == held[4:0]);

  a_bit_fifo_stored :
  assert property (@(posedge fe_clk) disable iff (!fe_rst_n)
      !tracking || (watched[15:5] == 11'd0 && {watched[31:16], watched[4:0]} == watched_stored));

`ifndef FORMAL
  // the same rules as concurrent properties
  wire full_now = level == 6'd32;

  s_bit_fifo_order :
  assert property (@(posedge fe_clk) disable iff (!fe_rst_n) watched_head |-> !empty && head == watched);

  s_bit_fifo_next :
  assert property (@(posedge fe_clk) disable iff (!fe_rst_n)
      watched_head && pop && ahead == {HELD_W{1'b0}} |=> !tracking || $past(
      chosen
  ));

  s_bit_fifo_level :
  assert property (@(posedge fe_clk) disable iff (!fe_rst_n) fe_rst_n |=> level == $past(
      level
  ) - 6'($past(
      popped
  )) + 6'($past(
      taken_total
  )));

  s_bit_fifo_full_drop :
  assert property (@(posedge fe_clk) disable iff (!fe_rst_n)
      full_now && !pop |-> dropped == 4'($countones(
      push_valid
  )) ##1 level == 6'd32);

  s_bit_fifo_pop_first :
  assert property (@(posedge fe_clk) disable iff (!fe_rst_n)
      full_now && pop && push_valid != 12'd0 |-> dropped == 4'($countones(
      push_valid
  ) - 1) ##1 level == 6'd32);

  s_bit_fifo_level_event :
  assert property (@(posedge fe_clk) disable iff (!fe_rst_n)
      level_event |-> taken_total != {HELD_W{1'b0}} && held_next >= {1'b0, threshold});
`endif

`ifdef FORMAL
  // reachable
  c_bit_fifo_full_order :
  cover property (@(posedge fe_clk) disable iff (!fe_rst_n) watched_head && popped && held == DEPTH_HELD && dropped != 4'd0);
`endif

endmodule

bind sacq_trk_bit_fifo sacq_trk_bit_fifo_props u_bit_fifo_props (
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
    .dropped    (dropped),
    .wr_ptr     (wr_ptr_reg),
    .rd_ptr     (rd_ptr_reg),
    .entries    (entries)
);
