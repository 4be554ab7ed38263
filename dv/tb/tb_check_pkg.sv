package tb_check_pkg;

  // error accounting
  int errors = 0;
  int checks = 0;
  int reported = 0;
  int quiet_after = 40;

  function automatic void fail(string text);
    errors++;
    if (reported < quiet_after) begin
      reported++;
      $error("%s", text);
    end else if (reported == quiet_after) begin
      reported++;
      $error("further errors are counted but not printed");
    end
  endfunction

  function automatic void check(bit ok, string text);
    checks++;
    if (!ok) fail(text);
  endfunction

  // the last bracketed index of a hierarchical path, such as the lane or channel of a bound monitor
  function automatic int path_index(string path, int fallback = -1);
    int value;
    int scale;
    for (int i = path.len() - 1; i >= 0; i--) begin
      if (path[i] == "]") begin
        value = 0;
        scale = 1;
        for (int j = i - 1; j >= 0 && path[j] != "["; j--) begin
          value += (int'(path[j]) - 48) * scale;
          scale *= 10;
        end
        return value;
      end
    end
    return fallback;
  endfunction

endpackage
