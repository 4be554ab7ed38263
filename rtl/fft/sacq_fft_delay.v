module sacq_fft_delay #(
    parameter DELAY = 1,
    parameter WIDTH = 32
) (
    input  wire             clk,
    input  wire             rst_n,
    input  wire             advance,
    input  wire [WIDTH-1:0] s_data,
    output wire [WIDTH-1:0] m_data,
    input  wire             sleep,
    output wire             awake
);

  localparam integer RAM_MIN_DELAY = 256;

  generate
    if (DELAY >= RAM_MIN_DELAY) begin : g_ram

      sacq_fft_delay_ram #(
          .DELAY(DELAY),
          .WIDTH(WIDTH)
      ) u_line (
          .clk    (clk),
          .rst_n  (rst_n),
          .advance(advance),
          .s_data (s_data),
          .m_data (m_data),
          .sleep  (sleep),
          .awake  (awake)
      );

    end else begin : g_flops

      reg [DELAY*WIDTH-1:0] line_reg;

      if (DELAY > 1) begin : g_shift
        always @(posedge clk) begin
          if (advance) begin
            line_reg <= {line_reg[(DELAY-1)*WIDTH-1:0], s_data};
          end
        end
      end else begin : g_single
        always @(posedge clk) begin
          if (advance) begin
            line_reg <= s_data;
          end
        end
      end

      assign m_data = line_reg[DELAY*WIDTH-1-:WIDTH];
      assign awake  = 1'b1;

      // a flop line has no state to clear and nothing to put to sleep
      /* verilator lint_off UNUSEDSIGNAL */
      wire unused_controls = rst_n | sleep;
      /* verilator lint_on UNUSEDSIGNAL */

    end
  endgenerate

endmodule
