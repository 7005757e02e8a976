// Models shared by the initiator NI and reorder unit testbenches: CRC, packets, AXI transactions.
package tb_ini_pkg;
  import tmw_pkg::*;

  // CRC
  // zlib CRC-32, one byte at a time, written apart from the RTL step
  function automatic logic [31:0] crc_byte(logic [31:0] crc, logic [7:0] data);
    logic [31:0] c;
    c = crc ^ {24'h0, data};
    for (int i = 0; i < 8; i++) c = c[0] ? ((c >> 1) ^ 32'hEDB8_8320) : (c >> 1);
    return c;
  endfunction

  function automatic logic [31:0] crc_bytes(logic [31:0] crc, logic [127:0] data, int count);
    logic [31:0] c = crc;
    for (int i = 0; i < count; i++) c = crc_byte(c, data[8*i+:8]);
    return c;
  endfunction

  // MEMORY CONTENTS
  function automatic logic [7:0] init_byte(logic [AddrW-1:0] addr);
    logic [31:0] x;
    x = addr[31:0] ^ {16'h5A3C, 8'h00, addr[39:32]};
    x = x * 32'h9E37_79B1;
    return x[31:24] ^ x[13:6];
  endfunction

  // PACKET
  class packet_c;
    head_t          head;
    logic [31:0]    check;
    logic [127:0]   data[$];
    logic [15:0]    strb[$];
    logic           poison[$];
    alg_e           alg;
    longint         due;
    longint         made;
    logic [TickW-1:0] made_tick;

    // CRC register over the head, the data and, for a write, the strobes
    function automatic logic [31:0] crc_value();
      logic [31:0] c;
      c = crc_bytes(32'hFFFF_FFFF, head, 16);
      foreach (data[i]) begin
        c = crc_bytes(c, data[i], 16);
        if (head.opcode == OpWrite) c = crc_bytes(c, {112'h0, strb[i]}, 2);
      end
      return ~c;
    endfunction

    function automatic void seal();
      check = crc_value();
    endfunction

    function automatic bit any_poison();
      foreach (poison[i]) if (poison[i]) return 1'b1;
      return 1'b0;
    endfunction

    function automatic packet_c copy();
      packet_c p = new();
      p.head = head;
      p.check = check;
      p.data = data;
      p.strb = strb;
      p.poison = poison;
      p.alg = alg;
      p.due = due;
      p.made = made;
      return p;
    endfunction
  endclass

  // AXI TRANSACTION
  class txn_c;
    int             serial;
    bit             write;
    logic [IdW-1:0] id;
    logic [AddrW-1:0] addr;
    logic [7:0]     len;
    logic [2:0]     size;
    logic [1:0]     burst;
    logic           lock;
    logic [3:0]     cache;
    logic [2:0]     prot;
    logic [3:0]     qos;
    logic           user;
    logic [127:0]   wdata[$];
    logic [15:0]    wstrb[$];
    logic [1:0]     exp_resp;
    bit             slverr_ok;   // the scenario may end it with SLVERR
    bit             mapped;
    tile_t          dst;
    int             beats_seen;
    int             exec_beats;
    int             copies;      // request copies the interface sent for it
    int             tag = -1;    // slot of its latest request copy
    head_t          piece_heads[$];  // first copy of every piece, in sequence order
    bit             completed;
    bit             abandoned;   // its master was reset before the response
    logic [1:0]     got_resp;
    longint         issued;
    longint         done_at;
    longint         w_hold_until;

    function automatic int bytes_per_beat();
      return 1 << size;
    endfunction

    function automatic logic [AddrW-1:0] beat_addr(int i);
      logic [AddrW-1:0] step;
      logic [AddrW-1:0] aligned;
      logic [AddrW-1:0] total;
      logic [AddrW-1:0] base;
      step = AddrW'(bytes_per_beat());
      aligned = addr & ~(step - 1);
      case (burst)
        2'b00: return addr;
        2'b10: begin
          total = step * (AddrW'(len) + 1);
          base = addr & ~(total - 1);
          return base + ((addr - base + AddrW'(i) * step) % total);
        end
        default: return (i == 0) ? addr : aligned + AddrW'(i) * step;
      endcase
    endfunction

    // Byte lanes of the 16-byte bus that beat i carries
    function automatic void lanes(int i, output int lo, output int hi);
      logic [AddrW-1:0] a;
      int step;
      step = bytes_per_beat();
      a = beat_addr(i);
      lo = int'(a[3:0]);
      hi = int'(a[3:0] & ~4'(step - 1)) + step - 1;
    endfunction

    function automatic logic [AddrW-1:0] low_addr();
      logic [AddrW-1:0] total;
      total = AddrW'(bytes_per_beat()) * (AddrW'(len) + 1);
      if (burst == 2'b10) return addr & ~(total - 1);
      return addr;
    endfunction

    // Last byte of the burst
    function automatic logic [AddrW-1:0] high_addr();
      logic [AddrW-1:0] total;
      logic [AddrW-1:0] step;
      step = AddrW'(bytes_per_beat());
      total = step * (AddrW'(len) + 1);
      if (burst == 2'b10) return (addr & ~(total - 1)) + total - 1;
      if (burst == 2'b00) return (addr & ~(step - 1)) + step - 1;
      return (addr & ~(step - 1)) + total - 1;
    endfunction

    // Pieces of 64 bytes the interface splits the burst into
    function automatic int pieces();
      if (burst == 2'b00) return (int'(len) + MaxDataFlits) / MaxDataFlits;
      if (burst == 2'b10) return (high_addr() - low_addr() < 64) ? 1 : int'((high_addr() - low_addr() + 1) >> 6)
          + int'(addr[5:0] != '0);
      return int'(high_addr() >> 6) - int'(low_addr() >> 6) + 1;
    endfunction

    function automatic string text();
      return $sformatf("%s#%0d id %0d addr %h len %0d size %0d burst %0d", write ? "W" : "R", serial,
                       id, addr, len, size, burst);
    endfunction
  endclass

endpackage
