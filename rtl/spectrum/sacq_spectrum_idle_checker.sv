module sacq_spectrum_idle_checker #(
    parameter BANKS = 4,
    parameter WAKE_CYCLES = 4
) (
    clk,
    enable,
    rst_n,
    flush,
    sleep,
    bank_enable,
    s_valid,
    in_frame,
    write_valid,
    clear_bank,
    clear_code,
    bank_written,
    code_written,
    frame_start,
    start_pending,
    read_run,
    read_tail,
    array_valid,
    data_valid,
    select_valid,
    half_valid,
    product_valid,
    sum_valid,
    m_valid,
    m_first,
    m_last,
    m_re,
    m_im,
    m_tag,
    m_inverse,
    m_schedule,
    m_sat
);

  /* verilator lint_off UNUSEDPARAM */
  `include "sacq_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire clk;
  input wire enable;
  input wire rst_n;
  input wire flush;
  input wire sleep;
  input wire [BANKS-1:0] bank_enable;
  input wire s_valid;
  input wire in_frame;
  input wire write_valid;
  input wire [BANKS-1:0] clear_bank;
  input wire clear_code;
  input wire [BANKS-1:0] bank_written;
  input wire code_written;
  input wire frame_start;
  input wire start_pending;
  input wire read_run;
  input wire [1:0] read_tail;
  input wire array_valid;
  input wire data_valid;
  input wire select_valid;
  input wire half_valid;
  input wire product_valid;
  input wire sum_valid;
  input wire m_valid;
  input wire m_first;
  input wire m_last;
  input wire [DATA_W-1:0] m_re;
  input wire [DATA_W-1:0] m_im;
  input wire [TAG_W-1:0] m_tag;
  input wire m_inverse;
  input wire [SCHEDULE_W-1:0] m_schedule;
  input wire m_sat;

  // RAM sleep inputs at the last WAKE_CYCLES edges
  localparam integer SLEEP_W = BANKS + 1;

  wire [SLEEP_W-1:0] sleep_now = {sleep, {BANKS{sleep}} | ~bank_enable};

  sacq_idle_sleep_checker #(
      .WIDTH      (SLEEP_W),
      .WAKE_CYCLES(WAKE_CYCLES)
  ) u_sleep (
      .clk   (clk),
      .enable(enable),
      .rst_n (rst_n),
      .sleep (sleep_now)
  );

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // The spectrum unit's clock stops while enable is low, so every register
  // must hold at such an edge. A load flag stands for the data it loads.
  a_idle_flush :
  assert property (!enable |-> !flush)
  else $error("flush with the spectrum clock stopped");

  a_idle_input :
  assert property (!enable |-> !s_valid && !in_frame && !write_valid)
  else $error("spectrum input would be taken with its clock stopped");

  // a clear of a flag that is already low changes nothing
  a_idle_flags :
  assert property (!enable |-> (clear_bank & bank_written) == '0 && !(clear_code && code_written))
  else $error("written flag would be cleared with the spectrum clock stopped");

  // The code lane's export tail follows the read tail, so it is covered
  // with it.
  a_idle_read :
  assert property (!enable |-> !frame_start && !start_pending && !read_run && read_tail == '0)
  else $error("spectrum read walk would move with its clock stopped");

  a_idle_pipeline :
  assert property (!enable |-> !array_valid && !data_valid && !select_valid && !half_valid &&
      !product_valid && !sum_valid)
  else $error("spectrum pipeline would move with its clock stopped");

  // the output register returns to zero after every frame
  a_idle_output :
  assert property (!enable |-> {
    m_valid, m_first, m_last, m_re, m_im, m_tag, m_inverse, m_schedule, m_sat
  } == '0)
  else $error("spectrum output would change with its clock stopped");

endmodule

bind sacq_spectrum sacq_spectrum_idle_checker #(
    .BANKS(BANKS)
) u_spectrum_idle_checker (
    .clk          (spectrum_gate.CK),
    .enable       (spectrum_gate.E || spectrum_gate.SE),
    .rst_n        (rst_n),
    .flush        (flush),
    .sleep        (sleep),
    .bank_enable  (bank_enable),
    .s_valid      (s_valid),
    .in_frame     (in_frame_reg),
    .write_valid  (write_valid_reg),
    .clear_bank   (clear_bank),
    .clear_code   (clear_code),
    .bank_written (bank_written_reg),
    .code_written (code_written_reg),
    .frame_start  (frame_start),
    .start_pending(start_pending),
    .read_run     (read_run_reg),
    .read_tail    (read_tail_reg),
    .array_valid  (array_valid_reg),
    .data_valid   (data_valid_reg),
    .select_valid (select_valid_reg),
    .half_valid   (half_valid_reg),
    .product_valid(product_valid_reg),
    .sum_valid    (sum_valid_reg),
    .m_valid      (m_valid),
    .m_first      (m_first),
    .m_last       (m_last),
    .m_re         (m_re),
    .m_im         (m_im),
    .m_tag        (m_tag),
    .m_inverse    (m_inverse),
    .m_schedule   (m_schedule),
    .m_sat        (m_sat)
);
