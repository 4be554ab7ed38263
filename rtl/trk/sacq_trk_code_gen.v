module sacq_trk_code_gen (
    input  wire       clk,
    input  wire       load,
    input  wire [9:0] g2_initial,
    input  wire       advance,
    output wire       late,
    output wire       prompt,
    output wire       early
);

  `include "sacq_trk_defs.vh"

  // stage 1 is bit G2_W-1 and stage 10 is bit 0, which gives the chip
  localparam [G2_W-1:0] G1_TAPS = 10'b00_1000_0001;
  localparam [G2_W-1:0] G2_TAPS = 10'b01_1001_0111;
  localparam [G2_W-1:0] G1_INITIAL = {G2_W{1'b1}};

  function [G2_W-1:0] shift_forward;
    input [G2_W-1:0] state;
    input [G2_W-1:0] taps;
    begin
      shift_forward = {^(state & taps), state[G2_W-1:1]};
    end
  endfunction

  // stage 10 of the state one shift before
  function chip_before;
    input [G2_W-1:0] state;
    input [G2_W-2:0] upper_taps;
    begin
      chip_before = state[G2_W-1] ^ (^(state[G2_W-2:0] & upper_taps));
    end
  endfunction

  // The registers run one chip ahead of the prompt, so their output is the
  // early chip. A load takes chip -1 from the backward step and chip 0 from
  // the initial states.
  reg [G2_W-1:0] g1_reg;
  reg [G2_W-1:0] g2_reg;
  reg            late_reg;
  reg            prompt_reg;

  always @(posedge clk) begin
    if (load) begin
      g1_reg     <= shift_forward(G1_INITIAL, G1_TAPS);
      g2_reg     <= shift_forward(g2_initial, G2_TAPS);
      late_reg   <= chip_before(G1_INITIAL, G1_TAPS[G2_W-1:1]) ^
          chip_before(g2_initial, G2_TAPS[G2_W-1:1]);
      prompt_reg <= G1_INITIAL[0] ^ g2_initial[0];
    end else if (advance) begin
      g1_reg     <= shift_forward(g1_reg, G1_TAPS);
      g2_reg     <= shift_forward(g2_reg, G2_TAPS);
      late_reg   <= prompt_reg;
      prompt_reg <= early;
    end
  end

  assign early  = g1_reg[0] ^ g2_reg[0];
  assign late   = late_reg;
  assign prompt = prompt_reg;

endmodule
