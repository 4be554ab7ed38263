module sacq_trk_loop_seq (
    fe_gclk,
    fe_rst_n,
    ram_sleep,
    awake,
    grant_enable,
    grant,
    grant_channel,
    take_valid,
    take_kind,
    cordic_done,
    loaded,
    close,
    estimate,
    last_write,
    state,
    step,
    channel,
    write_issue,
    cross_wait,
    busy
);

  `include "sacq_trk_defs.vh"
  `include "sacq_trk_loop_defs.vh"

  localparam integer CHANNEL_W = TRK_CHANNEL_W;
  localparam integer WAKE_CYCLES = 4;
  localparam integer SETTLE_W = 3;
  localparam [SETTLE_W-1:0] SETTLED = WAKE_CYCLES[SETTLE_W-1:0];

  input wire fe_gclk;
  input wire fe_rst_n;
  input wire ram_sleep;
  input wire awake;
  output wire grant_enable;
  input wire grant;
  input wire [CHANNEL_W-1:0] grant_channel;
  input wire take_valid;
  input wire [REQ_KIND_W-1:0] take_kind;
  input wire cordic_done;
  input wire loaded;
  input wire close;
  input wire estimate;
  input wire last_write;
  output wire [STATE_CODE_W-1:0] state;
  output wire [STEP_COUNT_W-1:0] step;
  output wire [CHANNEL_W-1:0] channel;
  output wire write_issue;
  output wire cross_wait;
  output wire busy;

  reg  [STATE_CODE_W-1:0] state_reg;
  reg  [STEP_COUNT_W-1:0] step_reg;
  reg                     first_idle_reg;
  reg  [    SETTLE_W-1:0] settle_reg;
  reg  [   CHANNEL_W-1:0] channel_reg;

  // A request after an idle stretch waits WAKE_CYCLES clocked cycles of a
  // low sleep, because the RAM's wake-up shift register stops with the
  // engine's clock and may still show awake from before a sleep.
  wire                    ram_ready = awake && (first_idle_reg || settle_reg == SETTLED);

  assign grant_enable = (state_reg == ST_IDLE) && ram_ready;

  always @(posedge fe_gclk) begin
    if (!fe_rst_n) begin
      settle_reg <= {SETTLE_W{1'b0}};
    end else if (ram_sleep || (first_idle_reg && !grant)) begin
      settle_reg <= {SETTLE_W{1'b0}};
    end else if (settle_reg != SETTLED) begin
      settle_reg <= settle_reg + 1'b1;
    end
  end

  // state RAM steps
  wire ram_step = (state_reg == ST_SEED || state_reg == ST_WRITE);

  assign write_issue = ram_step && awake;

  // the frequency products need the previous prompt from the state RAM
  assign cross_wait  = (state_reg == ST_CROSS) && (step_reg == {STEP_COUNT_W{1'b0}}) && !loaded;

  // sequencer
  always @(posedge fe_gclk) begin
    if (!fe_rst_n) begin
      state_reg      <= ST_IDLE;
      step_reg       <= {STEP_COUNT_W{1'b0}};
      first_idle_reg <= 1'b0;
      channel_reg    <= {CHANNEL_W{1'b0}};
    end else begin
      first_idle_reg <= 1'b0;
      if (!ram_step || write_issue) begin
        step_reg <= step_reg + 1'b1;
      end
      case (state_reg)
        ST_IDLE: begin
          step_reg <= {STEP_COUNT_W{1'b0}};
          if (grant) begin
            state_reg   <= ST_TAKE;
            channel_reg <= grant_channel;
          end
        end
        ST_TAKE: begin
          step_reg <= {STEP_COUNT_W{1'b0}};
          if (!take_valid) begin
            state_reg      <= ST_IDLE;
            first_idle_reg <= 1'b1;
          end else if (take_kind == REQ_START) begin
            state_reg <= ST_SEED;
          end else if (take_kind == REQ_DUMP) begin
            state_reg <= ST_PLL;
          end else begin
            state_reg <= ST_FINISH;
          end
        end
        ST_SEED: begin
          if (last_write) begin
            state_reg <= ST_FINISH;
          end
        end
        ST_FINISH: begin
          state_reg      <= ST_IDLE;
          first_idle_reg <= 1'b1;
        end
        ST_PLL, ST_FLL, ST_EARLY, ST_LATE, ST_DIVIDE, ST_BLOCK: begin
          step_reg <= {{(STEP_COUNT_W - 1) {1'b0}}, 1'b1};
          if (cordic_done) begin
            step_reg <= {STEP_COUNT_W{1'b0}};
            case (state_reg)
              ST_PLL:   state_reg <= ST_CROSS;
              ST_FLL:   state_reg <= ST_EARLY;
              ST_EARLY: state_reg <= ST_LATE;
              ST_LATE:  state_reg <= ST_DIVIDE;
              ST_BLOCK: state_reg <= ST_UPDATE;
              default:  state_reg <= ST_PRODUCTS;
            endcase
          end
        end
        ST_CROSS: begin
          if (cross_wait) begin
            step_reg <= step_reg;
          end
          if (step_reg == 5'd5) begin
            state_reg <= ST_FLL;
            step_reg  <= {STEP_COUNT_W{1'b0}};
          end
        end
        ST_PRODUCTS: begin
          if (step_reg == 5'd18) begin
            state_reg <= close ? ST_BLOCK : ST_UPDATE;
            step_reg  <= {STEP_COUNT_W{1'b0}};
          end
        end
        ST_UPDATE: begin
          state_reg <= estimate ? ST_CN0 : ST_WRITE;
          step_reg  <= {STEP_COUNT_W{1'b0}};
        end
        ST_CN0: begin
          if (step_reg == 5'd10) begin
            state_reg <= ST_WRITE;
            step_reg  <= {STEP_COUNT_W{1'b0}};
          end
        end
        ST_WRITE: begin
          if (last_write) begin
            state_reg <= ST_RESULT;
          end
        end
        default: begin
          state_reg      <= ST_IDLE;
          first_idle_reg <= 1'b1;
        end
      endcase
    end
  end

  assign state   = state_reg;
  assign step    = step_reg;
  assign channel = channel_reg;
  assign busy    = (state_reg != ST_IDLE) || first_idle_reg;

endmodule
