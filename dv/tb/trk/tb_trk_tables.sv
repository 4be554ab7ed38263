`timescale 1ps / 1ps

module tb_trk_tables;

  import tb_check_pkg::*;

  import "DPI-C" function int tb_trk_log_entry(input int index);
  import "DPI-C" function int tb_trk_cn0_entry(input int index);

  logic [5:0] log_index = '0;
  logic [17:0] log_value;
  logic [7:0] cn0_index = '0;
  logic [15:0] cn0_value;

  sacq_trk_log_table log_table (
      .index(log_index),
      .value(log_value)
  );

  sacq_trk_cn0_table cn0_table (
      .index(cn0_index),
      .value(cn0_value)
  );

  // every entry of both constant tables against the model's own tables
  initial begin
    for (int i = 0; i < 64; i++) begin
      log_index = 6'(i);
      #10;
      check(int'(log_value) == tb_trk_log_entry(i), $sformatf(
            "log table entry %0d: %0d, model %0d", i, log_value, tb_trk_log_entry(i)));
    end
    for (int i = 0; i < 256; i++) begin
      cn0_index = 8'(i);
      #10;
      check(int'($signed(cn0_value)) == tb_trk_cn0_entry(i), $sformatf(
            "C/N0 bias table entry %0d: %0d, model %0d", i, $signed(cn0_value), tb_trk_cn0_entry(i)));
    end
    $display("tb_trk_tables: %s: %0d checks, %0d errors", errors == 0 ? "PASSED" : "FAILED", checks, errors);
    if (errors != 0) $fatal(1, "tb_trk_tables: failed with %0d errors", errors);
    $finish;
  end

endmodule
