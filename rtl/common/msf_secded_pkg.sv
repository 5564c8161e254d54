// SECDED code helpers

package msf_secded_pkg;

  // Codeword position of data bit j, skipping the power-of-two check positions
  function automatic int unsigned secded_pos(input int unsigned j);
    int unsigned count;
    count = 0;
    for (int unsigned pos = 3; pos < 2 * j + 8; pos++) begin
      if ((pos & (pos - 1)) != 0) begin
        if (count == j) return pos;
        count++;
      end
    end
    return 0;
  endfunction

endpackage
