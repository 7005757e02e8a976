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

  // Data bits that check bit b covers, for data words of up to MaxDataW bits
  localparam int unsigned MaxDataW = 1000;

  function automatic logic [MaxDataW-1:0] check_mask(int unsigned data_w, int unsigned b);
    logic [MaxDataW-1:0] mask = '0;
    for (int unsigned i = 0; i < data_w; i++) begin
      mask[i] = ((data_position(i) >> b) & 1) != 0;
    end
    return mask;
  endfunction

endpackage
