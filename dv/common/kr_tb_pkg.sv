// ============================================================================
// kr_tb_pkg.sv : vector file helpers for the unit testbenches
// ============================================================================

package kr_tb_pkg;

  // Reads the next line of a vector file into values, one field per letter
  // of kinds: d for decimal, h for hex. Returns 0 at the end of the file.
  function automatic bit read_fields(input int fd, input string kinds, output int values[$]);
    int value;

    values = {};
    for (int field = 0; field < kinds.len(); field++) begin
      if (kinds[field] == "h") begin
        if ($fscanf(fd, "%h", value) != 1) return 1'b0;
      end else begin
        if ($fscanf(fd, "%d", value) != 1) return 1'b0;
      end
      values.push_back(value);
    end
    return 1'b1;
  endfunction

endpackage
