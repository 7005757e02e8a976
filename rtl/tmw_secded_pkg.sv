// Position table of the extended Hamming codes used on every link word.
package tmw_secded_pkg;

  function automatic int unsigned hamming_bits(int unsigned data_w);
    int unsigned r = 1;
    while ((1 << r) < data_w + r + 1) r++;
    return r;
  endfunction

  // Codeword position of data bit i: the i-th position that is not a power of two
  function automatic int unsigned data_position(int unsigned i);
    int unsigned pos = 0;
    int unsigned seen = 0;
    for (int unsigned p = 1; p < 1024; p++) begin
      if ((p & (p - 1)) != 0) begin
        if (seen == i) begin
          pos = p;
          break;
        end
        seen++;
      end
    end
    return pos;
  endfunction

endpackage
