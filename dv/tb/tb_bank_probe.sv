module tb_bank_probe;

  int bank;

  initial begin
    string path;
    path = $sformatf("%m");
    bank = tb_pkg::path_bank(path);
    tb_pkg::probe_paths.push_back(path);
    tb_pkg::probe_banks.push_back(bank);
    forever begin
      @(tb_pkg::probe_epoch);
      case (tb_pkg::probe_request)
        tb_pkg::PROBE_READ: begin
          for (int addr = 0; addr < 256; addr++) begin
            tb_pkg::tb_capture_word(bank, addr, longint'(fakeram_256x128.mem[addr][63:0]),
                                    longint'(fakeram_256x128.mem[addr][127:64]));
          end
        end
        tb_pkg::PROBE_WRITE: begin
          if (bank < tb_pkg::probe_write_banks) begin
            for (int addr = 0; addr < 256; addr++) begin
              fakeram_256x128.mem[addr] = {
                tb_pkg::tb_snapshot_word(bank, addr, 1), tb_pkg::tb_snapshot_word(bank, addr, 0)
              };
            end
          end
        end
        default: ;
      endcase
      tb_pkg::probe_served++;
    end
  end

endmodule

bind fakeram_256x128 tb_bank_probe u_tb_bank_probe ();
