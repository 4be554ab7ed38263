module sacq_trk_bridge (
    input  wire        clk,
    input  wire        rst_n,
    input  wire        arst_n,
    input  wire        fe_clk,
    input  wire        fe_rst_n,
    input  wire        fe_arst_n,
    input  wire        s_apb_psel,
    input  wire        s_apb_penable,
    input  wire        s_apb_pwrite,
    input  wire [11:0] s_apb_paddr,
    input  wire [31:0] s_apb_pwdata,
    input  wire [ 3:0] s_apb_pstrb,
    output wire [31:0] s_apb_prdata,
    output wire        s_apb_pready,
    output wire        s_apb_pslverr,
    input  wire        s_hit_valid,
    output wire        s_hit_ready,
    input  wire [ 7:0] s_hit_prn,
    input  wire [ 7:0] s_hit_seq,
    input  wire [13:0] s_hit_code_phase,
    input  wire [15:0] s_hit_doppler,
    input  wire [63:0] s_hit_start_count,
    output wire        reg_req,
    output wire        reg_write,
    output wire [11:0] reg_addr,
    output wire [31:0] reg_wdata,
    output wire        reg_strb_ok,
    input  wire        reg_resp,
    input  wire [31:0] reg_rdata,
    input  wire        reg_slverr,
    output wire        hit_valid,
    input  wire        hit_take,
    output wire [ 7:0] hit_prn,
    output wire [ 7:0] hit_seq,
    output wire [13:0] hit_code_phase,
    output wire [15:0] hit_doppler,
    output wire [63:0] hit_start_count
);

  `include "sacq_trk_defs.vh"

  // Accesses alternate between two request and acknowledge pairs (lanes), so
  // that the next access can start while the last lane still returns to zero.
  localparam integer LANES = 2;

  localparam [1:0] APB_IDLE = 2'd0;
  localparam [1:0] APB_WAIT = 2'd1;
  localparam [1:0] APB_BUSY = 2'd2;
  localparam [1:0] APB_DONE = 2'd3;

  // resets across the crossing
  wire fe_reset_bus_n;
  wire bus_reset_fe_n;
  wire fe_hold;
  wire fe_hold_seen;
  wire bus_hold;
  wire hit_hold;

  sacq_reset_sync #(
      .STAGES(2)
  ) u_fe_reset_bus (
      .clk   (clk),
      .arst_n(fe_arst_n),
      .rst_n (fe_reset_bus_n)
  );

  sacq_reset_sync #(
      .STAGES(2)
  ) u_bus_reset_fe (
      .clk   (fe_clk),
      .arst_n(arst_n),
      .rst_n (bus_reset_fe_n)
  );

  // Both terms assert asynchronously, so the bus half cannot miss a hold. The
  // hit crossing stays held until it has seen this level low, which means the
  // front-end half has taken at least one reset edge.
  assign fe_hold = !(fe_rst_n && bus_reset_fe_n);

  sacq_sync #(
      .WIDTH      (1),
      .STAGES     (2),
      .RESET_VALUE(1'b1)
  ) u_fe_hold_sync (
      .clk  (clk),
      .rst_n(rst_n && fe_reset_bus_n),
      .d    (fe_hold),
      .q    (fe_hold_seen)
  );

  wire fe_in_reset = !fe_reset_bus_n;
  assign bus_hold = !(rst_n && fe_reset_bus_n);
  assign hit_hold = bus_hold || fe_hold_seen;

  // bus half, apb
  reg  [           1:0] apb_state_reg;
  reg  [     LANES-1:0] req_reg;
  reg                   bus_lane_reg;
  reg                   write_hold_reg;
  reg  [TRK_ADDR_W-1:0] addr_hold_reg;
  reg  [TRK_DATA_W-1:0] wdata_hold_reg;
  reg                   strb_ok_hold_reg;
  reg  [TRK_DATA_W-1:0] prdata_reg;
  reg                   pslverr_reg;
  wire [     LANES-1:0] ack_seen;
  wire [     LANES-1:0] req_out;

  // front-end half, apb
  reg  [     LANES-1:0] ack_reg;
  reg                   fe_lane_reg;
  reg                   pending_reg;
  reg  [TRK_DATA_W-1:0] rdata_hold_reg;
  reg                   slverr_hold_reg;
  wire [     LANES-1:0] req_seen;
  wire [     LANES-1:0] ack_out;

  sacq_sync #(
      .WIDTH      (LANES),
      .STAGES     (2),
      .RESET_VALUE({LANES{1'b0}})
  ) u_ack_sync (
      .clk  (clk),
      .rst_n(!bus_hold),
      .d    (ack_out),
      .q    (ack_seen)
  );

  sacq_sync #(
      .WIDTH      (LANES),
      .STAGES     (2),
      .RESET_VALUE({LANES{1'b0}})
  ) u_req_sync (
      .clk  (fe_clk),
      .rst_n(fe_rst_n),
      .d    (req_out),
      .q    (req_seen)
  );

  // Each half drops its levels as soon as a reset asserts, and the level stays
  // low until the register behind it has been cleared. Neither half then sees a
  // stale request or acknowledge, and neither waits for the other after a reset.
  assign req_out = req_reg & {LANES{!bus_hold}};

  wire access = s_apb_psel && s_apb_penable;
  wire lane_free = !bus_hold && !req_reg[bus_lane_reg] && !ack_seen[bus_lane_reg];
  wire raise = lane_free && !fe_in_reset &&
      (((apb_state_reg == APB_IDLE) && access) || (apb_state_reg == APB_WAIT));
  wire answered = (apb_state_reg == APB_BUSY) && ack_seen[bus_lane_reg];

  // Every access ends at once while the front end is seen in reset, one just
  // starting as well as one already waiting or answered.
  wire refused = rst_n && fe_in_reset && access;

  always @(posedge clk) begin
    if (!rst_n) begin
      apb_state_reg <= APB_IDLE;
    end else if (refused) begin
      apb_state_reg <= APB_IDLE;
    end else begin
      case (apb_state_reg)
        APB_IDLE: begin
          if (access) begin
            apb_state_reg <= raise ? APB_BUSY : APB_WAIT;
          end
        end
        APB_WAIT: begin
          if (raise) begin
            apb_state_reg <= APB_BUSY;
          end
        end
        APB_BUSY: begin
          if (answered) begin
            apb_state_reg <= APB_DONE;
          end
        end
        default: apb_state_reg <= APB_IDLE;
      endcase
    end
  end

  always @(posedge clk) begin
    if (bus_hold) begin
      req_reg      <= {LANES{1'b0}};
      bus_lane_reg <= 1'b0;
    end else begin
      if (raise) begin
        req_reg[bus_lane_reg] <= 1'b1;
      end
      if (answered) begin
        req_reg[bus_lane_reg] <= 1'b0;
        bus_lane_reg          <= !bus_lane_reg;
      end
    end
  end

  always @(posedge clk) begin
    if (raise) begin
      write_hold_reg   <= s_apb_pwrite;
      addr_hold_reg    <= s_apb_paddr;
      wdata_hold_reg   <= s_apb_pwdata;
      strb_ok_hold_reg <= (s_apb_pstrb == 4'hF);
    end
  end

  // the front end holds its answer while the acknowledge is high
  always @(posedge clk) begin
    if (answered) begin
      prdata_reg  <= rdata_hold_reg;
      pslverr_reg <= slverr_hold_reg;
    end
  end

  wire done = rst_n && (apb_state_reg == APB_DONE);

  assign s_apb_pready  = done || refused;
  assign s_apb_pslverr = (done && pslverr_reg) || refused;
  assign s_apb_prdata  = (done && !refused) ? prdata_reg : {TRK_DATA_W{1'b0}};

  // front-end half: one register access per lane, in lane order
  wire fe_live = !fe_hold;
  integer lane;

  assign ack_out = ack_reg & {LANES{fe_live}};

  assign reg_req = fe_live && !pending_reg && req_seen[fe_lane_reg] && !ack_reg[fe_lane_reg];

  always @(posedge fe_clk) begin
    if (fe_hold) begin
      ack_reg     <= {LANES{1'b0}};
      fe_lane_reg <= 1'b0;
      pending_reg <= 1'b0;
    end else begin
      pending_reg <= reg_req;
      if (pending_reg && reg_resp) begin
        ack_reg[fe_lane_reg] <= 1'b1;
        fe_lane_reg          <= !fe_lane_reg;
      end
      for (lane = 0; lane < LANES; lane = lane + 1) begin
        if (!req_seen[lane]) begin
          ack_reg[lane] <= 1'b0;
        end
      end
    end
  end

  always @(posedge fe_clk) begin
    if (fe_live && pending_reg && reg_resp) begin
      rdata_hold_reg  <= reg_rdata;
      slverr_hold_reg <= reg_slverr;
    end
  end

  assign reg_write   = write_hold_reg;
  assign reg_addr    = addr_hold_reg;
  assign reg_wdata   = wdata_hold_reg;
  assign reg_strb_ok = strb_ok_hold_reg;

  // bus half, hits
  reg                         hit_req_reg;
  reg                         hit_ready_reg;
  reg  [           PRN_W-1:0] prn_hold_reg;
  reg  [           SEQ_W-1:0] seq_hold_reg;
  reg  [CODE_PHASE_W_HIT-1:0] code_phase_hold_reg;
  reg  [       DOPPLER_W-1:0] doppler_hold_reg;
  reg  [         COUNT_W-1:0] start_count_hold_reg;
  wire                        hit_ack_seen;

  // front-end half, hits
  reg                         hit_valid_reg;
  reg                         hit_ack_reg;
  wire                        hit_req_seen;

  sacq_sync #(
      .WIDTH      (1),
      .STAGES     (2),
      .RESET_VALUE(1'b0)
  ) u_hit_ack_sync (
      .clk  (clk),
      .rst_n(!hit_hold),
      .d    (hit_ack_reg),
      .q    (hit_ack_seen)
  );

  sacq_sync #(
      .WIDTH      (1),
      .STAGES     (2),
      .RESET_VALUE(1'b0)
  ) u_hit_req_sync (
      .clk  (fe_clk),
      .rst_n(!fe_hold),
      .d    (hit_req_reg),
      .q    (hit_req_seen)
  );

  // the acknowledge is still seen high in the ready cycle, so the hit is not taken twice
  wire hit_raise = s_hit_valid && !hit_hold && !hit_req_reg && !hit_ack_seen;
  wire hit_answered = hit_req_reg && hit_ack_seen;

  always @(posedge clk) begin
    if (hit_hold) begin
      hit_req_reg   <= 1'b0;
      hit_ready_reg <= 1'b0;
    end else begin
      hit_req_reg   <= hit_raise || (hit_req_reg && !hit_ack_seen);
      hit_ready_reg <= hit_answered;
    end
  end

  always @(posedge clk) begin
    if (hit_raise) begin
      prn_hold_reg         <= s_hit_prn;
      seq_hold_reg         <= s_hit_seq;
      code_phase_hold_reg  <= s_hit_code_phase;
      doppler_hold_reg     <= s_hit_doppler;
      start_count_hold_reg <= s_hit_start_count;
    end
  end

  assign s_hit_ready = hit_ready_reg && rst_n && !fe_in_reset;

  // A hit that the handoff has not taken is withdrawn while the bus half is in
  // reset, because the bus half may offer another one once it is released.
  wire hit_copied = hit_valid_reg && hit_take;
  wire hit_load = hit_req_seen && !hit_ack_reg && !hit_valid_reg;

  always @(posedge fe_clk) begin
    if (fe_hold) begin
      hit_valid_reg <= 1'b0;
      hit_ack_reg   <= 1'b0;
    end else begin
      hit_valid_reg <= hit_load || (hit_valid_reg && !hit_take);
      hit_ack_reg   <= hit_req_seen && (hit_ack_reg || hit_copied);
    end
  end

  // The held fields are copied into the front-end half as the hit is raised
  // there, so that only plain register paths cross and the handoff's
  // arithmetic starts from front-end registers.
  reg [ 7:0] hit_prn_reg;
  reg [ 7:0] hit_seq_reg;
  reg [13:0] hit_code_phase_reg;
  reg [15:0] hit_doppler_reg;
  reg [63:0] hit_start_count_reg;

  always @(posedge fe_clk) begin
    if (hit_load) begin
      hit_prn_reg         <= prn_hold_reg;
      hit_seq_reg         <= seq_hold_reg;
      hit_code_phase_reg  <= code_phase_hold_reg;
      hit_doppler_reg     <= doppler_hold_reg;
      hit_start_count_reg <= start_count_hold_reg;
    end
  end

  assign hit_valid       = hit_valid_reg;
  assign hit_prn         = hit_prn_reg;
  assign hit_seq         = hit_seq_reg;
  assign hit_code_phase  = hit_code_phase_reg;
  assign hit_doppler     = hit_doppler_reg;
  assign hit_start_count = hit_start_count_reg;

endmodule
