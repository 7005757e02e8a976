// Link word codes, written from the code rule alone, for the router and mesh testbenches.
package tb_link_pkg;
  import tmw_pkg::*;

  localparam int MaxCodeW = 192;
  typedef logic [MaxCodeW-1:0] code_t;

  typedef struct packed {
    code_t data;
    logic  corrected;
    logic  uncorrectable;
  } decoded_t;

  // POSITION TABLE
  // Data bit i sits at the i-th position that is not a power of two, counted from 1.
  int  data_pos[MaxCodeW];
  int  pos_data[2*MaxCodeW];  // data bit at a position, -1 for check positions
  bit  table_ready = 1'b0;

  function automatic void build_table();
    int seen = 0;
    for (int p = 0; p < 2 * MaxCodeW; p++) pos_data[p] = -1;
    for (int p = 1; seen < MaxCodeW; p++) begin
      if ((p & (p - 1)) != 0) begin
        data_pos[seen] = p;
        pos_data[p] = seen;
        seen++;
      end
    end
    table_ready = 1'b1;
  endfunction

  function automatic int check_bits(int width);
    int r = 1;
    while ((1 << r) < width + r + 1) r++;
    return r;
  endfunction

  function automatic int code_width(int width);
    return width + check_bits(width) + 1;
  endfunction

  // The Hamming bits are the XOR of the positions of all set data bits
  function automatic int hamming_of(code_t data, int width);
    int h = 0;
    if (!table_ready) build_table();
    for (int i = 0; i < width; i++) if (data[i]) h ^= data_pos[i];
    return h;
  endfunction

  // ENCODE AND DECODE
  // Codeword = {~parity, ~hamming, data}, parity taken over data and hamming bits.
  function automatic code_t encode(code_t data, int width);
    int    r = check_bits(width);
    int    h = hamming_of(data, width);
    code_t code = '0;
    logic  parity = 1'b0;
    for (int i = 0; i < width; i++) begin
      code[i] = data[i];
      parity ^= data[i];
    end
    for (int b = 0; b < r; b++) begin
      code[width+b] = ~h[b];
      parity ^= h[b];
    end
    code[width+r] = ~parity;
    return code;
  endfunction

  function automatic decoded_t decode(code_t code, int width);
    int       r = check_bits(width);
    int       h_rx = 0;
    int       syndrome;
    logic     parity_error = 1'b0;
    logic     check;
    decoded_t result;
    result.data = '0;
    result.corrected = 1'b0;
    result.uncorrectable = 1'b0;
    for (int i = 0; i < width; i++) begin
      result.data[i] = code[i];
      parity_error ^= code[i];
    end
    for (int b = 0; b < r; b++) begin
      check = ~code[width+b];
      if (check) h_rx |= 1 << b;
      parity_error ^= check;
    end
    check = ~code[width+r];
    parity_error ^= check;
    syndrome = h_rx ^ hamming_of(result.data, width);
    if (!parity_error) begin
      result.uncorrectable = (syndrome != 0);
    end else if (syndrome == 0) begin
      result.corrected = 1'b1;
    end else if (syndrome <= width + r) begin
      result.corrected = 1'b1;
      if (pos_data[syndrome] >= 0) result.data[pos_data[syndrome]] ^= 1'b1;
    end else begin
      result.uncorrectable = 1'b1;
    end
    return result;
  endfunction

  // Flip n distinct random bits among the low width bits
  function automatic code_t flip_bits(code_t code, int width, int n);
    int    picked[$];
    int    bit_index;
    code_t result = code;
    while (picked.size() < n) begin
      bit_index = $urandom_range(width - 1);
      if (bit_index inside {picked}) continue;
      picked.push_back(bit_index);
      result[bit_index] ^= 1'b1;
    end
    return result;
  endfunction

  // WORD BUILDERS
  function automatic logic [CtrlCodeW-1:0] encode_ctrl(link_ctrl_t word);
    return CtrlCodeW'(encode(code_t'(word), CtrlW));
  endfunction

  function automatic logic [FlitCodeW-1:0] encode_flit(flit_t flit);
    return FlitCodeW'(encode(code_t'(flit), FlitW));
  endfunction

  function automatic link_bwd_t encode_credit(link_credit_t word);
    return CreditCodeW'(encode(code_t'(word), CreditWordW));
  endfunction

  function automatic link_mirror_t encode_mirror(dr_set_t dr);
    return MirrorCodeW'(encode(code_t'(dr), MirrorW));
  endfunction

  function automatic link_fwd_t encode_fwd(link_ctrl_t word, flit_t flit);
    link_fwd_t fwd;
    fwd.ctrl = encode_ctrl(word);
    fwd.flit = encode_flit(flit);
    return fwd;
  endfunction

  // MESH GEOMETRY
  // Kept apart from the design package so that an error there is not copied here.
  function automatic int tile_x(int tile);
    return tile % MeshX;
  endfunction

  function automatic int tile_y(int tile);
    return tile / MeshX;
  endfunction

  function automatic int next_tile(int tile, int dir);
    int x = tile_x(tile);
    int y = tile_y(tile);
    case (dir)
      0: y++;
      1: x++;
      2: y--;
      3: x--;
      default: return -1;
    endcase
    if (x < 0 || x >= int'(MeshX) || y < 0 || y >= int'(MeshY)) return -1;
    return y * MeshX + x;
  endfunction

  function automatic int back_dir(int dir);
    return (dir < 4) ? (dir + 2) % 4 : 4;
  endfunction

  function automatic int edge_hops(int tile, int dir);
    int hops = 0;
    int at = next_tile(tile, dir);
    while (at >= 0) begin
      hops++;
      at = next_tile(at, dir);
    end
    return hops;
  endfunction

  function automatic dr_set_t edge_set(int tile);
    dr_set_t dr;
    for (int d = 0; d < 4; d++) dr[d] = dr_t'(edge_hops(tile, d));
    return dr;
  endfunction

  function automatic string dir_name(int dir);
    case (dir)
      0: return "N";
      1: return "E";
      2: return "S";
      3: return "W";
      default: return "L";
    endcase
  endfunction

endpackage
