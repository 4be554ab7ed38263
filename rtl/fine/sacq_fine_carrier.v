module sacq_fine_carrier #(
    parameter ROWS = 3,
    parameter PARALLEL = 4,
    parameter PHASE_W = 32,
    parameter DOPPLER_W = 16,
    parameter MIX_W = 4
) (
    input  wire                           clk,
    input  wire                           rst_n,
    input  wire                           flush,
    input  wire                           load,
    input  wire [            PHASE_W-1:0] if_step,
    input  wire [          DOPPLER_W-1:0] doppler,
    input  wire                           advance,
    input  wire [         PARALLEL*2-1:0] group,
    output wire [ROWS*PARALLEL*MIX_W-1:0] i_pos,
    output wire [ROWS*PARALLEL*MIX_W-1:0] i_neg,
    output wire [ROWS*PARALLEL*MIX_W-1:0] q_pos,
    output wire [ROWS*PARALLEL*MIX_W-1:0] q_neg
);

  // 65,600 NCO units per 250 Hz, taken as 2^16 + 2^6
  localparam STEP_SHIFT_HIGH = 16;
  localparam STEP_SHIFT_LOW = 6;
  localparam [PHASE_W-1:0] ROW_STEP = (1 << STEP_SHIFT_HIGH) + (1 << STEP_SHIFT_LOW);
  localparam Q_W = 3;
  localparam SETUP_STAGES = 2;

  // center step, then one step per row, then the multiples of each row step
  wire [PHASE_W-1:0] doppler_high = {doppler, {STEP_SHIFT_HIGH{1'b0}}};
  wire [PHASE_W-1:0] doppler_low = {
    {(PHASE_W - DOPPLER_W - STEP_SHIFT_LOW) {doppler[DOPPLER_W-1]}}, doppler, {STEP_SHIFT_LOW{1'b0}}
  };

  reg [PHASE_W-1:0] center_step_reg;
  reg [SETUP_STAGES-1:0] setup_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      setup_reg <= {SETUP_STAGES{1'b0}};
    end else begin
      setup_reg <= {setup_reg[SETUP_STAGES-2:0], load};
    end
  end

  always @(posedge clk) begin
    if (load) begin
      center_step_reg <= if_step + doppler_high + doppler_low;
    end
  end

  genvar row;
  genvar k;
  generate
    for (row = 0; row < ROWS; row = row + 1) begin : g_row
      reg [PHASE_W-1:0] step_reg;
      reg [PHASE_W-1:0] phase_reg;
      wire [PARALLEL*PHASE_W-1:0] multiples;

      // row step, rows below the center step down
      always @(posedge clk) begin
        if (setup_reg[0]) begin
          if (row < (ROWS - 1) / 2) begin
            step_reg <= center_step_reg - ROW_STEP * ((ROWS - 1) / 2 - row);
          end else begin
            step_reg <= center_step_reg + ROW_STEP * (row - (ROWS - 1) / 2);
          end
        end
      end

      assign multiples[PHASE_W-1:0] = step_reg;

      for (k = 2; k <= PARALLEL; k = k + 1) begin : g_multiple
        localparam [PHASE_W-1:0] FACTOR = k;

        reg [PHASE_W-1:0] multiple_reg;

        always @(posedge clk) begin
          if (setup_reg[1]) begin
            multiple_reg <= step_reg * FACTOR;
          end
        end

        assign multiples[(k-1)*PHASE_W+:PHASE_W] = multiple_reg;
      end

      // phase of the group's first sample, from sample 0
      always @(posedge clk) begin
        if (load) begin
          phase_reg <= {PHASE_W{1'b0}};
        end else if (advance) begin
          phase_reg <= phase_reg + multiples[(PARALLEL-1)*PHASE_W+:PHASE_W];
        end
      end

      // mixed samples (v COS, -v SIN)
      for (k = 0; k < PARALLEL; k = k + 1) begin : g_sample
        localparam integer LANE = row * PARALLEL + k;

        reg  [  MIX_W-1:0] i_reg;
        reg  [  MIX_W-1:0] q_reg;
        // only the top bits select the table entry
        /* verilator lint_off UNUSEDSIGNAL */
        wire [PHASE_W-1:0] phase;
        /* verilator lint_on UNUSEDSIGNAL */
        wire [    Q_W-1:0] q = phase[PHASE_W-1:PHASE_W-Q_W];
        wire [        1:0] sample = group[2*k+:2];

        if (k == 0) begin : g_first
          assign phase = phase_reg;
        end else begin : g_later
          assign phase = phase_reg + multiples[(k-1)*PHASE_W+:PHASE_W];
        end

        // a flush keeps the cell operands as they are
        always @(posedge clk) begin
          if (advance && !flush) begin
            i_reg <= mix(sample, cos_entry(q), 1'b0);
            q_reg <= mix(sample, sin_entry(q), 1'b1);
          end
        end

        assign i_pos[LANE*MIX_W+:MIX_W] = i_reg;
        assign i_neg[LANE*MIX_W+:MIX_W] = -i_reg;
        assign q_pos[LANE*MIX_W+:MIX_W] = q_reg;
        assign q_neg[LANE*MIX_W+:MIX_W] = -q_reg;
      end
    end
  endgenerate

  // carrier tables as {negative, magnitude 2}
  function [1:0] cos_entry;
    input [Q_W-1:0] q;
    begin
      case (q)
        3'd0: cos_entry = 2'b01;
        3'd1: cos_entry = 2'b00;
        3'd2: cos_entry = 2'b10;
        3'd3: cos_entry = 2'b11;
        3'd4: cos_entry = 2'b11;
        3'd5: cos_entry = 2'b10;
        3'd6: cos_entry = 2'b00;
        default: cos_entry = 2'b01;
      endcase
    end
  endfunction

  function [1:0] sin_entry;
    input [Q_W-1:0] q;
    begin
      case (q)
        3'd0: sin_entry = 2'b00;
        3'd1: sin_entry = 2'b01;
        3'd2: sin_entry = 2'b01;
        3'd3: sin_entry = 2'b00;
        3'd4: sin_entry = 2'b10;
        3'd5: sin_entry = 2'b11;
        3'd6: sin_entry = 2'b11;
        default: sin_entry = 2'b10;
      endcase
    end
  endfunction

  // sample bit 1 is the sign, bit 0 selects magnitude 3
  function [MIX_W-1:0] mix;
    input [1:0] value;
    input [1:0] entry;
    input invert;
    reg [MIX_W-1:0] magnitude;
    begin
      magnitude = entry[0] ? {1'b0, value[0], 1'b1, 1'b0} : {2'b00, value[0], 1'b1};
      mix = (value[1] ^ entry[1] ^ invert) ? -magnitude : magnitude;
    end
  endfunction

endmodule
