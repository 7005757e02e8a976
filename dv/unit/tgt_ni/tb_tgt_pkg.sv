// Models of the target NI testbench: CRC, piece geometry, headers and the window table.
package tb_tgt_pkg;
  import tmw_pkg::*;

  localparam int WinSize = 32;
  localparam int SeqMod = 1 << SeqW;

  // CRC
  // zlib CRC-32 one byte at a time, apart from the RTL step
  function automatic logic [31:0] crc_byte(logic [31:0] crc, logic [7:0] data);
    /*verilator no_inline_task*/
    logic [31:0] c;
    c = crc ^ {24'h0, data};
    for (int i = 0; i < 8; i++) c = c[0] ? ((c >> 1) ^ 32'hEDB8_8320) : (c >> 1);
    return c;
  endfunction

  function automatic logic [31:0] crc_bytes(logic [31:0] crc, logic [127:0] data, int count);
    /*verilator no_inline_task*/
    logic [31:0] c = crc;
    for (int i = 0; i < count; i++) c = crc_byte(c, data[8*i+:8]);
    return c;
  endfunction

  // PIECE GEOMETRY
  // Written from the packet rules: beat n of an INCR or WRAP piece sits at
  // its address in the 64-byte window, data flits carry the rows in the
  // order the burst first visits them, and a FIXED piece has a flit a beat.
  typedef struct {
    int nbeats;
    int offset[64];   // window byte address of each beat
    int lanes_lo[64]; // first and last byte lane the beat carries
    int lanes_hi[64];
    int flit[64];     // data flit of each beat
    int rows;         // data flits
    int row_of_flit[4];
  } geometry_t;

  function automatic geometry_t geometry(logic [AddrW-1:0] addr, logic [7:0] len, logic [2:0] size,
                                         logic [1:0] burst);
    /*verilator no_inline_task*/
    geometry_t g;
    int bytes;
    int start;
    int aligned;
    int wrap_base;
    int total;
    bytes = 1 << size;
    start = int'(addr[5:0]);
    aligned = start - (start % bytes);
    total = (int'(len) + 1) * bytes;
    wrap_base = (total > 0) ? start - (start % total) : 0;
    g.nbeats = int'(len) + 1;
    g.rows = 0;
    for (int n = 0; n < g.nbeats; n++) begin
      int a;
      int row;
      int found;
      if (burst == 2'b00) a = start;
      else if (burst == 2'b10) a = wrap_base + ((start - wrap_base + n * bytes) % total);
      else a = (n == 0) ? start : aligned + n * bytes;
      g.offset[n] = a;
      // An unaligned beat carries the bytes from its address to the end of
      // its AxSIZE container
      g.lanes_lo[n] = a % 16;
      g.lanes_hi[n] = (a % 16) - ((a % 16) % bytes) + bytes - 1;
      if (burst == 2'b00) begin
        g.flit[n] = n;
        g.row_of_flit[n] = 0;
        g.rows = n + 1;
      end else begin
        row = a / 16;
        found = -1;
        for (int f = 0; f < g.rows; f++) if (g.row_of_flit[f] == row) found = f;
        if (found < 0) begin
          g.row_of_flit[g.rows] = row;
          found = g.rows;
          g.rows++;
        end
        g.flit[n] = found;
      end
    end
    return g;
  endfunction

  // HEADERS
  // The answer to a request copy swaps the tiles and keeps the piece fields
  function automatic head_t answer_head(head_t req, opcode_e opcode, logic [1:0] status,
                                        logic [TickW-1:0] tick, alg_e copy_alg, logic attempt,
                                        logic [InstW-1:0] instance_id);
    /*verilator no_inline_task*/
    head_t h;
    h = req;
    h.spare = '0;
    h.src = req.dst;
    h.dst = req.src;
    h.instance_id = instance_id;
    h.opcode = opcode;
    h.status = status;
    h.base_offset = '0;
    h.attempt = attempt;
    h.send_tick = tick;
    h.copy_alg = copy_alg;
    return h;
  endfunction

  function automatic alg_e flip(alg_e a);
    /*verilator no_inline_task*/
    return (a == AlgXy) ? AlgYx : AlgXy;
  endfunction

  // Signed distance of two sequence numbers
  function automatic int seq_diff(int a, int b);
    /*verilator no_inline_task*/
    int d;
    d = (a - b) % SeqMod;
    if (d < 0) d += SeqMod;
    if (d >= SeqMod / 2) d -= SeqMod;
    return d;
  endfunction

  function automatic int seq_add(int a, int b);
    /*verilator no_inline_task*/
    int s;
    s = (a + b) % SeqMod;
    if (s < 0) s += SeqMod;
    return s;
  endfunction

endpackage
