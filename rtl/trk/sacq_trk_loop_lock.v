module sacq_trk_loop_lock (
    fe_gclk,
    state,
    step,
    lock_cfg,
    lock_time,
    pull_in_cfg,
    ip,
    qp,
    sum,
    ld,
    lp,
    track,
    pull,
    lock_count,
    loss_count,
    alu_issue,
    alu_first,
    alu_negate,
    alu_shift,
    alu_a,
    alu_b,
    ld_write,
    ld_next,
    lp_write,
    lp_next,
    lock_write,
    pull_next,
    lock_count_next,
    loss_count_next,
    track_next,
    nbp,
    ok,
    lost
);

  `include "sacq_trk_defs.vh"
  `include "sacq_trk_loop_defs.vh"

  localparam integer LD_SCALED_W = LD_W + 8;

  input wire fe_gclk;
  input wire [STATE_CODE_W-1:0] state;
  input wire [STEP_COUNT_W-1:0] step;
  input wire [TRK_DATA_W-1:0] lock_cfg;
  input wire [TRK_DATA_W-1:0] lock_time;
  input wire [TRK_DATA_W-1:0] pull_in_cfg;
  input wire [ACC_W-1:0] ip;
  input wire [ACC_W-1:0] qp;
  input wire [SUM_W-1:0] sum;
  input wire [LD_W-1:0] ld;
  input wire [LD_W-1:0] lp;
  input wire track;
  input wire [COUNTER_W-1:0] pull;
  input wire [COUNTER_W-1:0] lock_count;
  input wire [COUNTER_W-1:0] loss_count;
  output reg alu_issue;
  output reg alu_first;
  output reg alu_negate;
  output reg [SHIFT_W-1:0] alu_shift;
  output reg [A_W-1:0] alu_a;
  output reg [B_W-1:0] alu_b;
  output wire ld_write;
  output wire [LD_W-1:0] ld_next;
  output wire lp_write;
  output wire [LD_W-1:0] lp_next;
  output wire lock_write;
  output wire [COUNTER_W-1:0] pull_next;
  output wire [COUNTER_W-1:0] lock_count_next;
  output wire [COUNTER_W-1:0] loss_count_next;
  output wire track_next;
  output wire [NBP_W-1:0] nbp;
  output wire ok;
  output wire lost;

  // the register bits above the fields carry nothing for the loop
  /* verilator lint_off UNUSEDSIGNAL */
  wire [11:0] unused_config = lock_cfg[31:20];
  /* verilator lint_on UNUSEDSIGNAL */
  wire [ 7:0] lock_threshold = lock_cfg[7:0];
  wire [ 7:0] loss_threshold = lock_cfg[15:8];
  wire [ 3:0] lock_shift = lock_cfg[19:16];

  function [A_W-1:0] prompt_a;
    input [ACC_W-1:0] value;
    begin
      prompt_a = {{(A_W - ACC_W) {value[ACC_W-1]}}, value};
    end
  endfunction

  // narrowband powers and the two threshold products
  always @(*) begin
    alu_issue  = 1'b0;
    alu_first  = 1'b1;
    alu_negate = 1'b0;
    alu_shift  = {SHIFT_W{1'b0}};
    alu_a      = {A_W{1'b0}};
    alu_b      = {B_W{1'b0}};
    if (state == ST_PRODUCTS) begin
      case (step)
        5'd7, 5'd9: begin
          alu_issue = 1'b1;
          alu_a = prompt_a(ip);
          alu_b = ip;
        end
        5'd8, 5'd10: begin
          alu_issue = 1'b1;
          alu_first = 1'b0;
          alu_negate = (step == 5'd8);
          alu_a = prompt_a(qp);
          alu_b = qp;
        end
        5'd13, 5'd15: begin
          alu_issue = 1'b1;
          alu_a = {{(A_W - 16) {1'b0}}, lp[15:0]};
          alu_b = {{(B_W - 8) {1'b0}}, (step == 5'd13) ? lock_threshold : loss_threshold};
        end
        5'd14, 5'd16: begin
          alu_issue = 1'b1;
          alu_first = 1'b0;
          alu_shift = 5'd16;
          alu_a = {lp[LD_W-1], lp[LD_W-1:16]};
          alu_b = {{(B_W - 8) {1'b0}}, (step == 5'd14) ? lock_threshold : loss_threshold};
        end
        default: begin
          alu_issue = 1'b0;
        end
      endcase
    end
  end

  // lock filters
  wire signed [SUM_W-1:0] sum_signed = sum;
  wire signed [SUM_W-1:0] ld_wide = {{(SUM_W - LD_W) {ld[LD_W-1]}}, ld};
  wire signed [SUM_W-1:0] lp_wide = {{(SUM_W - LD_W) {lp[LD_W-1]}}, lp};
  // a filter step lies between the old value and the new power, so its high bits are not read
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [SUM_W-1:0] ld_step = (sum_signed - ld_wide) >>> lock_shift;
  wire signed [SUM_W-1:0] lp_step = (sum_signed - lp_wide) >>> lock_shift;
  /* verilator lint_on UNUSEDSIGNAL */
  wire signed [SUM_W-1:0] ld_scaled = {{(SUM_W - LD_SCALED_W) {ld[LD_W-1]}}, ld, 8'd0};
  reg ok_reg;
  reg bad_reg;
  reg [NBP_W-1:0] nbp_reg;

  assign ld_write = (state == ST_PRODUCTS) && (step == 5'd10);
  assign ld_next  = ld + ld_step[LD_W-1:0];
  assign lp_write = (state == ST_PRODUCTS) && (step == 5'd12);
  assign lp_next  = lp + lp_step[LD_W-1:0];

  always @(posedge fe_gclk) begin
    if (state == ST_PRODUCTS) begin
      case (step)
        5'd12: nbp_reg <= sum[NBP_W-1:0];
        5'd16: ok_reg <= (ld_scaled >= sum_signed);
        5'd18: bad_reg <= (ld_scaled < sum_signed);
        default: begin
        end
      endcase
    end
  end

  // lock counters and mode
  wire lost_next;
  reg  lost_reg;

  sacq_trk_loop_update u_update (
      .lock_time      (lock_time),
      .pull_in_cfg    (pull_in_cfg),
      .ok             (ok_reg),
      .bad            (bad_reg),
      .track          (track),
      .pull           (pull),
      .lock_count     (lock_count),
      .loss_count     (loss_count),
      .pull_next      (pull_next),
      .lock_count_next(lock_count_next),
      .loss_count_next(loss_count_next),
      .track_next     (track_next),
      .lost           (lost_next)
  );

  assign lock_write = (state == ST_UPDATE);

  always @(posedge fe_gclk) begin
    if (state == ST_UPDATE) begin
      lost_reg <= lost_next;
    end
  end

  assign nbp  = nbp_reg;
  assign ok   = ok_reg;
  assign lost = lost_reg;

endmodule
