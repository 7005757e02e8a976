// Burst address arithmetic shared by the width converters.
package tmw_conv_pkg;

  // A burst never crosses a 4 KB page, so only the page offset moves
  localparam int unsigned PageW = 12;
  typedef logic [PageW-1:0] page_addr_t;

  localparam logic [1:0] BurstFixed = 2'b00;
  localparam logic [1:0] BurstIncr = 2'b01;
  localparam logic [1:0] BurstWrap = 2'b10;

  localparam logic [1:0] RespOkay = 2'b00;
  localparam logic [1:0] RespExOkay = 2'b01;

  // Byte span of a wrapping burst minus one. A wrapping length is one less than a power of
  // two, so the span is taken by shifting in ones, without an adder on the address path.
  function automatic page_addr_t wrap_mask(logic [7:0] len, logic [2:0] size);
    return (page_addr_t'(len) << size) | ((page_addr_t'(1) << size) - page_addr_t'(1));
  endfunction

  // Address of the next beat when the burst is walked in steps of 2**step_size bytes
  function automatic page_addr_t next_addr(page_addr_t addr, logic [2:0] step_size,
                                           logic [1:0] burst, page_addr_t mask);
    page_addr_t step;
    page_addr_t aligned;
    step = page_addr_t'(1) << step_size;
    aligned = addr & ~(step - page_addr_t'(1));
    case (burst)
      BurstFixed: return addr;
      BurstWrap:  return (addr & ~mask) | ((aligned + step) & mask);
      default:    return aligned + step;
    endcase
  endfunction

  // Worst of two responses: an error wins, exclusive okay only if both are
  function automatic logic [1:0] merge_resp(logic [1:0] first, logic [1:0] second);
    if (first[1] || second[1]) begin
      return (first > second) ? first : second;
    end
    return (first == RespExOkay && second == RespExOkay) ? RespExOkay : RespOkay;
  endfunction

endpackage
