// Byte-level AXI4 transactions and burst arithmetic shared by the bus-functional models.
package tb_axi_pkg;

  import tmw_pkg::NumTiles;
  import tmw_pkg::AddrW;
  import tmw_pkg::RespOkay;
  import tmw_pkg::RespExOkay;
  import tmw_pkg::RespSlvErr;
  import tmw_pkg::RespDecErr;

  typedef logic [AddrW-1:0] addr_t;

  localparam int unsigned BurstFixed = 0;
  localparam int unsigned BurstIncr = 1;
  localparam int unsigned BurstWrap = 2;

  // Slave offsets at or above this answer SLVERR and execute nothing
  localparam logic [31:0] SlaveErrorOffset = 32'hf000_0000;

  // TRANSACTION
  // Data holds one container of 2**size bytes a beat, container byte k lying at address
  // aligned(beat address) + k. Bytes below the start address of an unaligned beat are unused.
  class axi_txn;
    int unsigned  serial;
    int           tile;
    bit           write;
    int unsigned  id;
    addr_t        addr;
    int unsigned  len;
    int unsigned  size;
    int unsigned  burst;
    bit           lock;
    bit [3:0]     cache;
    bit [2:0]     prot;
    bit [3:0]     qos;
    bit           user;
    byte unsigned data[];
    bit           strb[];
    logic [1:0]   resp;       // B, or the worst R beat
    logic [1:0]   beat_resp[];
    bit           issued;
    bit           done;
    bit           abandoned;  // the master was reset before a response came
    int unsigned  beats_seen;
    longint       request_cycle;  // fabric cycle at the AW or AR handshake
    longint       done_cycle;
    longint       start_cycle;    // fabric cycle when the test handed it over
    bit           shared;         // region written by several masters
    bit           hold_wdata;     // W beats wait for release_wdata
    bit           wdata_released;
    int           tag;            // free for the test

    function new();
      serial = 0;
      tile = 0;
      write = 1'b0;
      id = 0;
      addr = '0;
      len = 0;
      size = 0;
      burst = BurstIncr;
      lock = 1'b0;
      cache = 4'b0011;
      prot = 3'b000;
      qos = 4'd0;
      user = 1'b0;
      resp = RespOkay;
      issued = 1'b0;
      done = 1'b0;
      abandoned = 1'b0;
      beats_seen = 0;
      request_cycle = 0;
      done_cycle = 0;
      start_cycle = 0;
      shared = 1'b0;
      hold_wdata = 1'b0;
      wdata_released = 1'b0;
      tag = 0;
    endfunction

    function int unsigned beat_bytes();
      return 1 << size;
    endfunction

    function void alloc();
      data = new[(len + 1) << size];
      strb = new[(len + 1) << size];
      beat_resp = new[len + 1];
      foreach (strb[i]) strb[i] = 1'b0;
      foreach (data[i]) data[i] = 8'h00;
    endfunction

    function string describe();
      return $sformatf("%s #%0d tile %0d id %0d addr %h len %0d size %0d burst %0d%s%s",
                       write ? "write" : "read", serial, tile, id, addr, len, size, burst,
                       lock ? " excl" : "", user ? " crit" : "");
    endfunction
  endclass

  // BURST ARITHMETIC
  function automatic addr_t aligned(addr_t a, int unsigned size);
    return (a >> size) << size;
  endfunction

  function automatic addr_t beat_addr(addr_t a, int unsigned len, int unsigned size,
                                      int unsigned burst, int unsigned beat);
    addr_t total;
    addr_t boundary;
    addr_t next;
    case (burst)
      BurstFixed: return a;
      BurstWrap: begin
        total = addr_t'(len + 1) << size;
        boundary = (a / total) * total;
        next = a + (addr_t'(beat) << size);
        if (next >= boundary + total) next -= total;
        return next;
      end
      default: begin
        if (beat == 0) return a;
        return aligned(a, size) + (addr_t'(beat) << size);
      end
    endcase
  endfunction

  // Byte k of the container of a beat is used when it lies at or above the beat address
  function automatic bit byte_used(addr_t a, int unsigned len, int unsigned size,
                                   int unsigned burst, int unsigned beat, int unsigned k);
    addr_t start = beat_addr(a, len, size, burst, beat);
    return aligned(start, size) + k >= start;
  endfunction

  function automatic addr_t byte_addr(axi_txn t, int unsigned index);
    int unsigned beat = index >> t.size;
    int unsigned k = index & ((1 << t.size) - 1);
    return aligned(beat_addr(t.addr, t.len, t.size, t.burst, beat), t.size) + k;
  endfunction

  function automatic bit txn_byte_used(axi_txn t, int unsigned index);
    int unsigned beat = index >> t.size;
    int unsigned k = index & ((1 << t.size) - 1);
    return byte_used(t.addr, t.len, t.size, t.burst, beat, k);
  endfunction

  // Lowest and one past the highest byte address that the burst touches
  function automatic void byte_span(axi_txn t, output addr_t lo, output addr_t hi);
    addr_t a;
    lo = '1;
    hi = '0;
    for (int unsigned beat = 0; beat <= t.len; beat++) begin
      a = beat_addr(t.addr, t.len, t.size, t.burst, beat);
      if (a < lo) lo = a;
      a = aligned(a, t.size) + (addr_t'(1) << t.size);
      if (a > hi) hi = a;
    end
  endfunction

  function automatic bit overlaps(axi_txn a, axi_txn b);
    addr_t alo, ahi, blo, bhi;
    byte_span(a, alo, ahi);
    byte_span(b, blo, bhi);
    return alo < bhi && blo < ahi;
  endfunction

  // AXI4 rules for a burst on a port of bus_bytes
  function automatic string illegal(axi_txn t, int unsigned bus_bytes);
    addr_t lo, hi;
    int unsigned total = (t.len + 1) << t.size;
    if ((1 << t.size) > bus_bytes) return "size above the bus width";
    if (t.burst == BurstFixed && t.len > 15) return "FIXED longer than 16";
    if (t.burst == BurstWrap) begin
      if (!(t.len inside {1, 3, 7, 15})) return "WRAP length";
      if (aligned(t.addr, t.size) != t.addr) return "WRAP unaligned";
    end
    if (t.burst == BurstIncr) begin
      byte_span(t, lo, hi);
      if ((lo >> 12) != ((hi - 1) >> 12)) return "INCR crosses 4 KB";
    end
    if (t.burst > BurstWrap) return "reserved burst";
    if (t.lock) begin
      if (t.len > 15) return "exclusive longer than 16";
      if (total > 128 || (total & (total - 1)) != 0) return "exclusive size";
      if (t.addr % total != 0) return "exclusive unaligned";
    end
    return "";
  endfunction

  // Deterministic initial memory content, so the model knows bytes nobody wrote
  function automatic byte unsigned init_byte(addr_t a);
    logic [7:0] v = 8'h5a;
    for (int i = 0; i < AddrW; i += 8) v ^= 8'(a >> i) + 8'(i * 29);
    return v;
  endfunction

  // SHARED QUEUES
  // Tests push transactions on a tile's queue and the master of that tile takes them in order.
  axi_txn ini_queue[NumTiles][$];

  // Every request a slave executed, in order of execution
  typedef struct {
    int          tile;
    bit          write;
    int unsigned slave_id;
    addr_t       addr;
    int unsigned len;
    int unsigned size;
    int unsigned burst;
    bit          lock;
    logic [1:0]  resp;
    longint      valid_cycle;  // fabric cycle when AW or AR first went valid
    longint      exec_cycle;
    byte unsigned bytes[$];    // written or returned bytes in beat order
    addr_t        where[$];    // their addresses
  } exec_t;

  exec_t exec_log[$];

  // AW and AR handshakes at each slave, per source tile (the upper bits of the slave ID)
  int unsigned slave_aw_taken[NumTiles][NumTiles];
  int unsigned slave_ar_taken[NumTiles][NumTiles];

  // Memory of every slave, byte by byte; bytes never written hold init_byte
  byte unsigned slave_mem[NumTiles][addr_t];

  // Fabric cycle count, advanced by the testbench
  longint fabric_cycle = 0;

  // Protocol errors seen by the bus-functional models
  int bfm_errors = 0;

  // Ready signals of the fabric must also stay low while an endpoint is in reset
  bit check_ready_in_reset = 1'b0;

  // Knobs of the models, per tile
  int unsigned master_ready_pct[NumTiles];  // B and R ready
  int unsigned master_valid_pct[NumTiles];  // W beats offered
  int unsigned slave_ready_pct[NumTiles];   // AW, W and AR ready
  int unsigned slave_valid_pct[NumTiles];   // B and R beats offered
  int unsigned slave_min_latency[NumTiles];
  int unsigned slave_max_latency[NumTiles];
  bit          slave_hold[NumTiles];        // execute nothing while set

  function automatic void knobs_default();
    for (int t = 0; t < NumTiles; t++) begin
      master_ready_pct[t] = 100;
      master_valid_pct[t] = 100;
      slave_ready_pct[t] = 100;
      slave_valid_pct[t] = 100;
      slave_min_latency[t] = 0;
      slave_max_latency[t] = 0;
      slave_hold[t] = 1'b0;
    end
  endfunction

  function automatic bit roll(int unsigned pct);
    return pct >= 100 || $urandom_range(99) < pct;
  endfunction

endpackage
