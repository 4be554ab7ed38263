module sacq_trk_loop_freq (
    fe_gclk,
    state,
    step,
    cross_wait,
    fll_wide_time,
    track,
    no_bits,
    pull,
    ip,
    qp,
    ipp,
    qpp,
    sum,
    alu_issue,
    alu_first,
    alu_negate,
    alu_a,
    alu_b,
    fll_x,
    fll_y,
    cordic_done,
    cordic_angle,
    phi,
    prompt_write,
    ipp_next,
    qpp_next
);

  `include "sacq_trk_defs.vh"
  `include "sacq_trk_loop_defs.vh"

  input wire fe_gclk;
  input wire [STATE_CODE_W-1:0] state;
  input wire [STEP_COUNT_W-1:0] step;
  input wire cross_wait;
  input wire [7:0] fll_wide_time;
  input wire track;
  input wire no_bits;
  input wire [COUNTER_W-1:0] pull;
  input wire [ACC_W-1:0] ip;
  input wire [ACC_W-1:0] qp;
  input wire [ACC_W-1:0] ipp;
  input wire [ACC_W-1:0] qpp;
  input wire [VALUE_W-1:0] sum;
  output reg alu_issue;
  output reg alu_first;
  output reg alu_negate;
  output reg [A_W-1:0] alu_a;
  output reg [B_W-1:0] alu_b;
  output wire [VALUE_W-1:0] fll_x;
  output wire [VALUE_W-1:0] fll_y;
  input wire cordic_done;
  input wire [ANGLE_W-1:0] cordic_angle;
  output wire [ANGLE_W-1:0] phi;
  output wire prompt_write;
  output wire [ACC_W-1:0] ipp_next;
  output wire [ACC_W-1:0] qpp_next;

  reg [VALUE_W-1:0] cross_reg;
  reg [VALUE_W-1:0] dot_reg;
  reg [ANGLE_W-1:0] phi_reg;

  function [A_W-1:0] prompt_a;
    input [ACC_W-1:0] value;
    begin
      prompt_a = {{(A_W - ACC_W) {value[ACC_W-1]}}, value};
    end
  endfunction

  // cross and dot products of the previous and the new prompt
  always @(*) begin
    alu_issue  = 1'b0;
    alu_first  = 1'b1;
    alu_negate = 1'b0;
    alu_a      = {A_W{1'b0}};
    alu_b      = {B_W{1'b0}};
    if (state == ST_CROSS) begin
      alu_issue = (step <= 5'd3) && !cross_wait;
      alu_first = !step[0];
      case (step[1:0])
        2'd0: begin
          alu_a = prompt_a(ipp);
          alu_b = qp;
        end
        2'd1: begin
          alu_a = prompt_a(qpp);
          alu_b = ip;
          alu_negate = 1'b1;
        end
        2'd2: begin
          alu_a = prompt_a(ipp);
          alu_b = ip;
        end
        default: begin
          alu_a = prompt_a(qpp);
          alu_b = qp;
        end
      endcase
    end
  end

  always @(posedge fe_gclk) begin
    if (state == ST_CROSS && step == 5'd3) begin
      cross_reg <= sum;
    end
    if (state == ST_CROSS && step == 5'd5) begin
      dot_reg <= sum;
    end
  end

  // vectoring operands: the whole turn early in pull-in for a start with
  // data bits, otherwise turned to a positive dot product
  wire wide = !track && !no_bits && (pull < {{(COUNTER_W - 8) {1'b0}}, fll_wide_time});
  wire dot_flip = dot_reg[VALUE_W-1] && !wide;

  assign fll_x = dot_flip ? -dot_reg : dot_reg;
  assign fll_y = dot_flip ? -cross_reg : cross_reg;

  // frequency angle
  always @(posedge fe_gclk) begin
    if (cordic_done && state == ST_FLL) begin
      phi_reg <= cordic_angle;
    end
  end

  assign phi = phi_reg;

  // this prompt becomes the previous one
  assign prompt_write = (state == ST_UPDATE);
  assign ipp_next = ip;
  assign qpp_next = qp;

endmodule
