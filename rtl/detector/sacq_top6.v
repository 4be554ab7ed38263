module sacq_top6 #(
    parameter ENTRIES = 6,
    parameter VALUE_W = 28,
    parameter INDEX_W = 11
) (
    input  wire                       clk,
    input  wire                       rst_n,
    input  wire                       flush,
    output wire                       busy,
    input  wire                       s_valid,
    input  wire                       s_first,
    input  wire                       s_last,
    input  wire [        VALUE_W-1:0] s_value,
    input  wire [        INDEX_W-1:0] s_index,
    output wire                       m_valid,
    output wire [ENTRIES*VALUE_W-1:0] m_value,
    output wire [ENTRIES*INDEX_W-1:0] m_index
);

  // Systolic sorted list, entry 0 largest. A token moves down one entry per
  // cycle. A fresh token takes an entry only when strictly larger, so equal
  // values keep arrival order. Once it has taken an entry it turns into a
  // shift token that carries the displaced entry down and always takes the
  // next one, which keeps ties among displaced entries in order too.

  // token into each entry, entry 0 fed from the input
  wire [        ENTRIES-1:0] token_valid;
  wire [        ENTRIES-1:0] token_first;
  wire [        ENTRIES-1:0] token_last;
  wire [        ENTRIES-1:0] token_shift;
  wire [        ENTRIES-1:0] token_held;
  wire [ENTRIES*VALUE_W-1:0] token_value;
  wire [ENTRIES*INDEX_W-1:0] token_index;

  assign token_valid[0] = s_valid;
  assign token_first[0] = s_first;
  assign token_last[0] = s_last;
  assign token_shift[0] = 1'b0;
  assign token_held[0] = 1'b1;
  assign token_value[VALUE_W-1:0] = s_value;
  assign token_index[INDEX_W-1:0] = s_index;

  reg [ENTRIES-1:0] entry_held_reg;
  reg [VALUE_W-1:0] entry_value_reg[0:ENTRIES-1];
  reg [INDEX_W-1:0] entry_index_reg[0:ENTRIES-1];
  reg [VALUE_W-1:0] final_value_reg[0:ENTRIES-1];
  reg [INDEX_W-1:0] final_index_reg[0:ENTRIES-1];
  reg [ENTRIES-1:1] pass_valid_reg;
  reg               done_reg;

  genvar entry;
  generate
    for (entry = 0; entry < ENTRIES; entry = entry + 1) begin : g_entry
      wire [VALUE_W-1:0] in_value = token_value[entry*VALUE_W+:VALUE_W];
      wire [INDEX_W-1:0] in_index = token_index[entry*INDEX_W+:INDEX_W];

      // a first token empties the entry
      wire               kept = entry_held_reg[entry] & ~token_first[entry];
      wire               take = token_shift[entry] | ~kept | (in_value > entry_value_reg[entry]);
      wire               new_held = take ? token_held[entry] : kept;
      wire [VALUE_W-1:0] new_value = take ? in_value : entry_value_reg[entry];
      wire [INDEX_W-1:0] new_index = take ? in_index : entry_index_reg[entry];

      always @(posedge clk) begin
        if (!rst_n || flush) begin
          entry_held_reg[entry] <= 1'b0;
        end else if (token_valid[entry]) begin
          entry_held_reg[entry] <= new_held;
        end
      end

      always @(posedge clk) begin
        if (token_valid[entry]) begin
          entry_value_reg[entry] <= new_value;
          entry_index_reg[entry] <= new_index;
        end
      end

      // list as it stands after the last token
      always @(posedge clk) begin
        if (token_valid[entry] && token_last[entry]) begin
          final_value_reg[entry] <= new_value;
          final_index_reg[entry] <= new_index;
        end
      end

      assign m_value[entry*VALUE_W+:VALUE_W] = final_value_reg[entry];
      assign m_index[entry*INDEX_W+:INDEX_W] = final_index_reg[entry];

      if (entry < ENTRIES - 1) begin : g_pass
        reg               pass_first_reg;
        reg               pass_last_reg;
        reg               pass_shift_reg;
        reg               pass_held_reg;
        reg [VALUE_W-1:0] pass_value_reg;
        reg [INDEX_W-1:0] pass_index_reg;

        always @(posedge clk) begin
          if (!rst_n || flush) begin
            pass_valid_reg[entry+1] <= 1'b0;
          end else begin
            pass_valid_reg[entry+1] <= token_valid[entry];
          end
        end

        // the displaced entry moves on, or the fresh token if it did not fit
        always @(posedge clk) begin
          if (token_valid[entry]) begin
            pass_first_reg <= token_first[entry];
            pass_last_reg  <= token_last[entry];
            pass_shift_reg <= token_shift[entry] | take;
            pass_held_reg  <= take ? kept : token_held[entry];
            pass_value_reg <= take ? entry_value_reg[entry] : in_value;
            pass_index_reg <= take ? entry_index_reg[entry] : in_index;
          end
        end

        assign token_valid[entry+1] = pass_valid_reg[entry+1];
        assign token_first[entry+1] = pass_first_reg;
        assign token_last[entry+1] = pass_last_reg;
        assign token_shift[entry+1] = pass_shift_reg;
        assign token_held[entry+1] = pass_held_reg;
        assign token_value[(entry+1)*VALUE_W+:VALUE_W] = pass_value_reg;
        assign token_index[(entry+1)*INDEX_W+:INDEX_W] = pass_index_reg;
      end
    end
  endgenerate

  // list complete once the last token has left the bottom entry
  always @(posedge clk) begin
    if (!rst_n || flush) begin
      done_reg <= 1'b0;
    end else begin
      done_reg <= token_valid[ENTRIES-1] & token_last[ENTRIES-1];
    end
  end

  assign m_valid = done_reg;
  assign busy    = |pass_valid_reg | done_reg;

endmodule
