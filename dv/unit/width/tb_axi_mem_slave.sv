// AXI4 memory slave with random stalls, out-of-order responses across IDs, interleaved reads and
// an exclusive monitor per ID.
module tb_axi_mem_slave #(
  parameter type req_t = logic,
  parameter type rsp_t = logic,
  parameter int unsigned DataW = 64,
  parameter int unsigned IdW = 4,
  parameter int unsigned PackBytes = 0,  // modifiable INCR bursts that fit come in full beats
  parameter string Name = "slave"
) (
  input  logic clk_i,
  input  logic rst_ni,
  input  req_t req_i,
  output rsp_t rsp_o,
  output int   errors_o
);

  import tb_axi_util_pkg::*;

  localparam int unsigned Bytes = DataW / 8;
  localparam int unsigned MaxSize = $clog2(Bytes);

  typedef struct {
    logic [IdW-1:0]  id;
    longint unsigned addr;
    int              len;
    int              size;
    int              burst;
    bit              lock;
    int              beat;
    bit              exclusive_ok;  // exclusive write with its reservation held
    bit              full;          // modifiable INCR in full beats
  } burst_t;

  // EXCLUSIVE MONITOR
  // An exclusive read sets the reservation of its ID over the bytes of its beats. A write
  // clears every reservation that holds a byte it updates. An exclusive write passes, updates
  // memory and ends EXOKAY only with a reservation of its ID for the same address, size,
  // length and burst type when its first beat executes. Either way the reservation of its ID
  // is spent. A failed exclusive write updates nothing and ends OKAY.
  typedef struct {
    bit              valid;
    longint unsigned addr;
    int              len;
    int              size;
    int              burst;
    longint unsigned low;
    longint unsigned high;
  } reservation_t;

  reservation_t reservation[int];
  int exclusive_passed = 0;
  int exclusive_failed = 0;

  function automatic reservation_t reservation_of(burst_t b);
    reservation_t r;
    longint unsigned first;
    longint unsigned last;
    r = '{valid: 1'b1, addr: b.addr, len: b.len, size: b.size, burst: b.burst, low: '1, high: 0};
    for (int n = 0; n <= b.len; n++) begin
      beat_bytes(b.addr, b.size, b.len, b.burst, n, first, last);
      if (first < r.low) r.low = first;
      if (last > r.high) r.high = last;
    end
    return r;
  endfunction

  function automatic void write_byte(longint unsigned addr, byte unsigned value);
    mem[addr] = value;
    foreach (reservation[id]) begin
      if (addr >= reservation[id].low && addr <= reservation[id].high) reservation[id].valid = 1'b0;
    end
  endfunction

  byte unsigned mem[longint unsigned];

  function automatic byte unsigned mem_byte(longint unsigned addr);
    return mem.exists(addr) ? mem[addr] : initial_byte(addr);
  endfunction

  int errors = 0;
  int locked_seen = 0;
  int beats_seen = 0;  // W and R
  assign errors_o = errors;

  task automatic fail(string msg);
    errors++;
    if (errors <= 10) $error("%s: %s", Name, msg);
  endtask

  task automatic check_burst(string kind, burst_t b, logic [3:0] cache);
    if (PackBytes != 0 && cache[1] && b.burst == BurstIncr && !b.lock) begin
      longint unsigned first;
      longint unsigned last;
      beat_bytes(b.addr, b.size, b.len, b.burst, b.len, first, last);
      if (b.size != MaxSize && (last / Bytes - b.addr / Bytes + 1) * Bytes <= PackBytes)
        fail($sformatf("modifiable %s at %0h in beats of %0d bytes", kind, b.addr, 1 << b.size));
      if (b.size == MaxSize && (b.len + 1) * Bytes > PackBytes)
        fail($sformatf("modifiable %s at %0h of %0d full beats", kind, b.addr, b.len + 1));
    end
    if (b.size > MaxSize) fail($sformatf("%s size %0d wider than the port", kind, b.size));
    if (b.burst == BurstWrap) begin
      if (!(b.len inside {1, 3, 7, 15})) fail($sformatf("%s wrap of %0d beats", kind, b.len + 1));
      if (b.addr % (64'd1 << b.size) != 0) fail($sformatf("%s wrap start %0h unaligned", kind, b.addr));
    end
    if (b.burst == 3) fail($sformatf("%s reserved burst type", kind));
    if (crosses_page(b.addr, b.size, b.len, b.burst)) fail($sformatf("%s at %0h crosses 4 KB", kind, b.addr));
  endtask

  burst_t aw_queue[$];
  burst_t reads[$];
  logic [IdW-1:0] b_pending[$];
  logic [1:0]     b_pending_resp[$];
  int   read_pick;
  int   b_pick;

  initial begin
    rsp_o = '0;
  end

  // Oldest entry of a random ID, so that each ID keeps its order
  function automatic int pick_oldest_of_id(int count, logic [IdW-1:0] ids[$]);
    int start = $urandom_range(count - 1);
    for (int k = 0; k < count; k++) begin
      int i = (start + k) % count;
      bit older = 0;
      for (int j = 0; j < i; j++) if (ids[j] == ids[i]) older = 1;
      if (!older) return i;
    end
    return 0;
  endfunction

  bit seeded = 1'b0;

  always @(posedge clk_i) begin
    if (!seeded) begin
      seed_process(Name);
      seeded = 1'b1;
    end
    if (rst_ni) begin
      // The data of a packed write follows its address without a gap
      if (PackBytes != 0 && aw_queue.size() > 0 && aw_queue[0].full && !req_i.w_valid)
        fail($sformatf("gap in the data of the packed write at %0h", aw_queue[0].addr));

      // Write address
      if (req_i.aw_valid && rsp_o.aw_ready) begin
        burst_t b;
        b.id = req_i.aw.id;
        b.addr = req_i.aw.addr;
        b.len = req_i.aw.len;
        b.size = req_i.aw.size;
        b.burst = req_i.aw.burst;
        b.lock = req_i.aw.lock;
        b.beat = 0;
        b.exclusive_ok = 1'b0;
        b.full = req_i.aw.cache[1] && b.burst == BurstIncr && !b.lock && b.size == MaxSize;
        if (b.lock) locked_seen++;
        check_burst("write", b, req_i.aw.cache);
        aw_queue.push_back(b);
      end

      // Write data
      if (req_i.w_valid && rsp_o.w_ready) begin
        beats_seen++;
        if (aw_queue.size() == 0) begin
          fail("write data before its address");
        end else begin
          longint unsigned first;
          longint unsigned last;
          automatic logic [Bytes-1:0] lanes = '0;
          automatic burst_t b = aw_queue[0];
          if (b.lock && b.beat == 0) begin
            automatic reservation_t r = reservation_of(b);
            automatic int id = int'(b.id);
            b.exclusive_ok = reservation.exists(id) && reservation[id].valid
                && reservation[id].addr == r.addr && reservation[id].len == r.len
                && reservation[id].size == r.size && reservation[id].burst == r.burst;
            reservation[id].valid = 1'b0;
            aw_queue[0].exclusive_ok = b.exclusive_ok;
            if (b.exclusive_ok) exclusive_passed++;
            else exclusive_failed++;
          end
          beat_bytes(b.addr, b.size, b.len, b.burst, b.beat, first, last);
          for (longint unsigned a = first; a <= last; a++) begin
            lanes[a%Bytes] = 1'b1;
            if (req_i.w.strb[a%Bytes] && (!b.lock || b.exclusive_ok)) write_byte(a, req_i.w.data[8*(a%Bytes)+:8]);
          end
          if ((req_i.w.strb & ~lanes) != '0) fail($sformatf("strobes %h outside lanes %h", req_i.w.strb, lanes));
          if (req_i.w.last != (b.beat == b.len)) fail($sformatf("WLAST wrong on beat %0d of %0d", b.beat, b.len + 1));
          aw_queue[0].beat++;
          if (req_i.w.last) begin
            b_pending.push_back(b.id);
            b_pending_resp.push_back((b.lock && b.exclusive_ok) ? 2'b01 : 2'b00);
            void'(aw_queue.pop_front());
          end
        end
      end

      // Write response
      if (rsp_o.b_valid && req_i.b_ready) begin
        b_pending.delete(b_pick);
        b_pending_resp.delete(b_pick);
        rsp_o.b_valid <= 1'b0;
      end
      if ((!rsp_o.b_valid || req_i.b_ready)) begin
        automatic int count = b_pending.size() - ((rsp_o.b_valid && req_i.b_ready) ? 0 : 0);
        if (count > 0 && $urandom_range(2) == 0) begin
          b_pick = pick_oldest_of_id(count, b_pending);
          rsp_o.b_valid <= 1'b1;
          rsp_o.b.id <= b_pending[b_pick];
          rsp_o.b.resp <= b_pending_resp[b_pick];
        end else begin
          rsp_o.b_valid <= 1'b0;
        end
      end

      // Read address
      if (req_i.ar_valid && rsp_o.ar_ready) begin
        burst_t b;
        b.id = req_i.ar.id;
        b.addr = req_i.ar.addr;
        b.len = req_i.ar.len;
        b.size = req_i.ar.size;
        b.burst = req_i.ar.burst;
        b.lock = req_i.ar.lock;
        b.beat = 0;
        if (b.lock) begin
          locked_seen++;
          reservation[int'(b.id)] = reservation_of(b);
        end
        check_burst("read", b, req_i.ar.cache);
        reads.push_back(b);
      end

      // Read data, one beat of a random ID at a time
      if (rsp_o.r_valid && req_i.r_ready) begin
        beats_seen++;
        reads[read_pick].beat++;
        if (rsp_o.r.last) reads.delete(read_pick);
      end
      if (!rsp_o.r_valid || req_i.r_ready) begin
        if (reads.size() > 0 && $urandom_range(3) != 0) begin
          logic [IdW-1:0] ids[$];
          longint unsigned first;
          longint unsigned last;
          logic [DataW-1:0] data;
          burst_t b;
          ids.delete();
          foreach (reads[i]) ids.push_back(reads[i].id);
          read_pick = pick_oldest_of_id(reads.size(), ids);
          b = reads[read_pick];
          for (int k = 0; k < DataW / 32; k++) data[32*k+:32] = $urandom();
          beat_bytes(b.addr, b.size, b.len, b.burst, b.beat, first, last);
          for (longint unsigned a = first; a <= last; a++) data[8*(a%Bytes)+:8] = mem_byte(a);
          rsp_o.r_valid <= 1'b1;
          rsp_o.r.id <= b.id;
          rsp_o.r.data <= data;
          rsp_o.r.resp <= b.lock ? 2'b01 : 2'b00;
          rsp_o.r.last <= b.beat == b.len;
        end else begin
          rsp_o.r_valid <= 1'b0;
        end
      end

      rsp_o.aw_ready <= $urandom_range(3) != 0;
      rsp_o.w_ready  <= $urandom_range(4) != 0;
      rsp_o.ar_ready <= $urandom_range(3) != 0;
    end
  end

endmodule
