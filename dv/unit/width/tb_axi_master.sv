// AXI4 master with a byte-level reference memory and exclusive monitor: random bursts, checked responses.
module tb_axi_master #(
  parameter type req_t = logic,
  parameter type rsp_t = logic,
  parameter int unsigned DataW = 64,
  parameter int unsigned IdW = 4,
  parameter int unsigned NumIds = 6,
  parameter int unsigned NumTxns = 2000,
  parameter int unsigned MaxOutstanding = 24,
  parameter longint unsigned Base = 64'h1_0000,
  parameter longint unsigned Span = 64'h4000,
  parameter int unsigned SlaveW = DataW,  // data width at the converter's slave port
  parameter int unsigned PackBytes = 64,  // most bytes of a burst packed for a wider slave
  // Read data lanes in groups of this many bytes, each carried whole by one beat of the
  // narrower slave or not at all. A group that holds no byte of the beat must read zero.
  // 0 turns the check off.
  parameter int unsigned ZeroGroupBytes = 0,
  parameter string Name = "master"
) (
  input  logic clk_i,
  input  logic rst_ni,
  output req_t req_o,
  input  rsp_t rsp_i,
  output logic done_o,
  output int   errors_o
);

  import tb_axi_util_pkg::*;

  localparam int unsigned Bytes = DataW / 8;
  localparam int unsigned MaxSize = $clog2(Bytes);
  localparam int unsigned GroupBytes = (ZeroGroupBytes == 0) ? Bytes : ZeroGroupBytes;

  class txn_t;
    bit                   write;
    logic [IdW-1:0]       id;
    longint unsigned      addr;
    int                   len;
    int                   size;
    int                   burst;
    bit                   lock;
    logic [3:0]           cache;
    bit                   whole;     // the converter keeps it one burst, so it stays exclusive
    bit                   exclusive_ok;  // an exclusive write expected to succeed
    logic [DataW-1:0]     data[$];   // write data, or expected read data
    logic [Bytes-1:0]     strb[$];   // write strobes, or lanes to check
    int                   beat;
    longint unsigned      touched[$];
  endclass

  // REFERENCE MEMORY AND CONFLICTS
  byte unsigned ref_mem[longint unsigned];
  int           busy_write[longint unsigned];
  int           busy_read[longint unsigned];

  function automatic byte unsigned ref_byte(longint unsigned addr);
    return ref_mem.exists(addr) ? ref_mem[addr] : initial_byte(addr);
  endfunction

  int errors = 0;
  int completed = 0;
  int outstanding = 0;
  int exclusive_whole = 0;  // exclusive bursts the slave must see with AxLOCK
  int exclusive_split = 0;
  int exclusive_passed = 0;  // exclusive writes expected to succeed
  int exclusive_failed = 0;
  int exclusive_cut_writes = 0;
  int packed_bursts = 0;     // modifiable INCR bursts for a wider slave
  int slave_beats = 0;       // beats expected at a wider slave, W and R
  assign errors_o = errors;
  assign done_o = completed == NumTxns;

  task automatic fail(string msg);
    errors++;
    if (errors <= 10) $error("%s: %s", Name, msg);
  endtask

  // A burst reaches a narrower slave as one burst when its beats fit the slave's width, when
  // it is INCR and takes at most 256 slave beats, or when it is WRAP and either takes at most
  // 16 slave beats or starts at its wrap boundary. A FIXED burst of wider beats takes one
  // slave burst per beat.
  function automatic bit kept_whole(txn_t t);
    longint unsigned slave_bytes = SlaveW / 8;
    longint unsigned span = (64'd1 << t.size) * (t.len + 1);
    int beats = 0;
    if ((64'd1 << t.size) <= slave_bytes) return 1;
    for (int n = 0; n <= t.len; n++) begin
      longint unsigned first;
      longint unsigned last;
      beat_bytes(t.addr, t.size, t.len, t.burst, n, first, last);
      beats += int'(last / slave_bytes - first / slave_bytes) + 1;
    end
    case (t.burst)
      BurstFixed: return t.len == 0;
      BurstWrap: return beats <= 16 || t.addr % span == 0;
      default: return beats <= 256;
    endcase
  endfunction

  // EXCLUSIVE MONITOR OF THE REFERENCE
  // One reservation per ID, as AXI defines it: an exclusive read sets it, any write that
  // updates a byte of it clears it, and an exclusive write passes only with a reservation of
  // its own ID for the same address, size, length and burst type. A burst that the converter
  // cuts reaches the slave as normal accesses, or not at all for a write, so it neither sets,
  // uses nor clears a reservation. The model runs in issue order, which is the order at the
  // slave because overlapping bursts never run at once and an ID has one exclusive open.
  typedef struct {
    bit              valid;
    longint unsigned addr;
    int              size;
    int              len;
    int              burst;
    longint unsigned low;
    longint unsigned high;
  } reservation_t;

  reservation_t reservation[int];
  int           exclusive_open[int];
  txn_t         pair_reads[$];  // completed exclusive reads waiting for their write

  function automatic bit same_shape(reservation_t r, txn_t t);
    return r.valid && r.addr == t.addr && r.size == t.size && r.len == t.len && r.burst == t.burst;
  endfunction

  // Exclusive bursts follow the AXI rules: a power of two bytes up to 128, aligned to that
  // total, at most 16 beats
  function automatic void make_exclusive_shape(txn_t t);
    int beats_log;
    int choice = $urandom_range(2);
    t.size = $urandom_range(MaxSize);
    beats_log = $urandom_range(((7 - t.size) < 4) ? (7 - t.size) : 4);
    t.len = (1 << beats_log) - 1;
    t.burst = (choice == 0) ? BurstFixed : (choice == 1 && t.len > 0) ? BurstWrap : BurstIncr;
    t.addr = (t.addr >> (t.size + beats_log)) << (t.size + beats_log);
  endfunction

  // GENERATOR
  function automatic txn_t make_txn();
    txn_t t = new();
    int choice;
    t.write = $urandom_range(1);
    t.id = IdW'($urandom_range(NumIds - 1) * 3 + 1);
    t.size = $urandom_range(MaxSize);
    choice = $urandom_range(9);
    t.burst = (choice < 2) ? BurstFixed : (choice < 5) ? BurstWrap : BurstIncr;
    case (t.burst)
      BurstWrap: t.len = (2 << $urandom_range(3)) - 1;
      BurstFixed: t.len = $urandom_range(7);
      default: t.len = ($urandom_range(9) == 0) ? $urandom_range(255) : $urandom_range(15);
    endcase
    t.addr = Base + $urandom_range(int'(Span) - 1);
    // Wrapping bursts start aligned to their size
    if (t.burst == BurstWrap) t.addr = (t.addr >> t.size) << t.size;
    else if ($urandom_range(3) == 0) t.addr = (t.addr >> t.size) << t.size;
    while (crosses_page(t.addr, t.size, t.len, t.burst)) t.len = t.len / 2;
    t.lock = $urandom_range(9) == 0;
    t.cache = 4'($urandom());
    if (t.lock) make_exclusive_shape(t);
    fill_txn(t);
    return t;
  endfunction

  // A wider slave sees a modifiable INCR burst that is not exclusive in full beats of its own
  // width, from the one holding the first byte to the one holding the last, when those beats
  // span at most PackBytes. Other bursts keep their beats.
  function automatic int full_beats(txn_t t);
    longint unsigned slave_bytes = SlaveW / 8;
    longint unsigned first;
    longint unsigned last;
    beat_bytes(t.addr, t.size, t.len, t.burst, t.len, first, last);
    return int'(last / slave_bytes - t.addr / slave_bytes) + 1;
  endfunction

  function automatic bit packs(txn_t t);
    return SlaveW > DataW && t.cache[1] && t.burst == BurstIncr && !t.lock
        && full_beats(t) * (SlaveW / 8) <= PackBytes;
  endfunction

  function automatic int beats_at_slave(txn_t t);
    return packs(t) ? full_beats(t) : t.len + 1;
  endfunction

  function automatic void fill_txn(txn_t t);
    t.whole = kept_whole(t);
    t.beat = 0;
    t.touched.delete();
    for (int n = 0; n <= t.len; n++) begin
      longint unsigned first;
      longint unsigned last;
      beat_bytes(t.addr, t.size, t.len, t.burst, n, first, last);
      for (longint unsigned a = first; a <= last; a++) t.touched.push_back(a);
    end
  endfunction

  // The exclusive write of a pair, or a normal write that may spoil its reservation
  function automatic txn_t make_pair_write(txn_t read, bit spoiler);
    txn_t t = new();
    t.write = 1'b1;
    t.id = spoiler ? IdW'($urandom_range(NumIds - 1) * 3 + 1) : read.id;
    t.addr = read.addr;
    t.size = read.size;
    t.len = read.len;
    t.burst = read.burst;
    t.lock = !spoiler;
    t.cache = 4'($urandom());
    fill_txn(t);
    return t;
  endfunction

  function automatic bit conflicts(txn_t t);
    foreach (t.touched[i]) begin
      longint unsigned a = t.touched[i];
      if (busy_write.exists(a) && busy_write[a] > 0) return 1;
      if (t.write && busy_read.exists(a) && busy_read[a] > 0) return 1;
    end
    return 0;
  endfunction

  // Fills write data and applies it to the reference, or computes the expected read data
  function automatic void prepare(txn_t t);
    bit executes = 1'b1;  // the write updates memory
    if (t.lock && t.whole) begin
      if (t.write) begin
        t.exclusive_ok = reservation.exists(int'(t.id)) && same_shape(reservation[int'(t.id)], t);
        executes = t.exclusive_ok;
        reservation[int'(t.id)].valid = 1'b0;
      end else begin
        reservation_t r;
        r = '{valid: 1'b1, addr: t.addr, size: t.size, len: t.len, burst: t.burst,
              low: t.touched[0], high: t.touched[0]};
        foreach (t.touched[i]) begin
          if (t.touched[i] < r.low) r.low = t.touched[i];
          if (t.touched[i] > r.high) r.high = t.touched[i];
        end
        reservation[int'(t.id)] = r;
      end
    end else if (t.lock && t.write) begin
      executes = 1'b0;
    end
    for (int n = 0; n <= t.len; n++) begin
      longint unsigned first;
      longint unsigned last;
      logic [DataW-1:0] data;
      logic [Bytes-1:0] strb;
      bit silent;
      beat_bytes(t.addr, t.size, t.len, t.burst, n, first, last);
      for (int k = 0; k < DataW / 32; k++) data[32*k+:32] = $urandom();
      strb = '0;
      // Some write beats carry no strobe at all
      silent = t.write && $urandom_range(15) == 0;
      for (longint unsigned a = first; a <= last; a++) begin
        int lane = int'(a % Bytes);
        if (t.write) begin
          strb[lane] = !silent && $urandom_range(4) != 0;
          if (strb[lane] && executes) begin
            ref_mem[a] = data[8*lane+:8];
            foreach (reservation[id]) begin
              if (a >= reservation[id].low && a <= reservation[id].high) reservation[id].valid = 1'b0;
            end
          end
        end else begin
          strb[lane] = 1'b1;
          data[8*lane+:8] = ref_byte(a);
        end
      end
      t.data.push_back(data);
      t.strb.push_back(strb);
    end
    foreach (t.touched[i]) begin
      if (t.write) busy_write[t.touched[i]] = busy_write.exists(t.touched[i]) ? busy_write[t.touched[i]] + 1 : 1;
      else busy_read[t.touched[i]] = busy_read.exists(t.touched[i]) ? busy_read[t.touched[i]] + 1 : 1;
    end
  endfunction

  function automatic void release_txn(txn_t t);
    foreach (t.touched[i]) begin
      if (t.write) busy_write[t.touched[i]]--;
      else busy_read[t.touched[i]]--;
    end
    if (t.lock) exclusive_open[int'(t.id)]--;
    if (t.lock && !t.write && $urandom_range(9) < 7) pair_reads.push_back(t);
    completed++;
    outstanding--;
  endfunction

  // An exclusive read that reaches the slave whole ends EXOKAY, an exclusive write EXOKAY when
  // its reservation holds. Every other burst ends OKAY, a cut exclusive as a failed one.
  function automatic logic [1:0] expected_resp(txn_t t);
    if (!t.lock || !t.whole) return 2'b00;
    return (!t.write || t.exclusive_ok) ? 2'b01 : 2'b00;
  endfunction

  txn_t aw_queue[$];
  txn_t w_queue[$];
  txn_t ar_queue[$];
  txn_t b_expect[int][$];
  txn_t r_expect[int][$];
  int   issued = 0;

  initial begin
    txn_t t;
    seed_process({Name, " generator"});
    wait (rst_ni);
    while (issued < NumTxns) begin
      int pick = -1;
      @(posedge clk_i);
      if (outstanding >= MaxOutstanding || $urandom_range(3) == 0) continue;
      // The write of a pair follows its read, sometimes after a write to the same bytes
      if (pair_reads.size() > 0 && $urandom_range(2) != 0) begin
        pick = $urandom_range(pair_reads.size() - 1);
        t = make_pair_write(pair_reads[pick], $urandom_range(3) == 0);
      end else begin
        t = make_txn();
      end
      if (conflicts(t)) continue;
      if (t.lock && exclusive_open.exists(int'(t.id)) && exclusive_open[int'(t.id)] > 0) continue;
      if (pick >= 0 && t.lock) pair_reads.delete(pick);
      prepare(t);
      if (t.lock) exclusive_open[int'(t.id)] = exclusive_open.exists(int'(t.id)) ? exclusive_open[int'(t.id)] + 1 : 1;
      if (t.lock && t.whole) exclusive_whole++;
      if (t.lock && !t.whole) exclusive_split++;
      if (t.lock && t.write && t.whole) begin
        if (t.exclusive_ok) exclusive_passed++;
        else exclusive_failed++;
      end
      if (t.lock && t.write && !t.whole) exclusive_cut_writes++;
      if (packs(t)) packed_bursts++;
      slave_beats += beats_at_slave(t);
      outstanding++;
      issued++;
      if (t.write) aw_queue.push_back(t);
      else ar_queue.push_back(t);
    end
  end

  // DRIVERS
  txn_t aw_current;
  txn_t ar_current;

  initial begin
    req_o = '0;
  end

  bit driver_seeded = 1'b0;

  always @(posedge clk_i) begin
    if (!driver_seeded) begin
      seed_process({Name, " driver"});
      driver_seeded = 1'b1;
    end
    if (rst_ni) begin
      // Write address
      if (req_o.aw_valid && rsp_i.aw_ready) begin
        w_queue.push_back(aw_current);
        b_expect[int'(aw_current.id)].push_back(aw_current);
        req_o.aw_valid <= 1'b0;
      end
      if ((!req_o.aw_valid || rsp_i.aw_ready) && aw_queue.size() > 0 && $urandom_range(3) != 0) begin
        aw_current = aw_queue.pop_front();
        req_o.aw_valid <= 1'b1;
        req_o.aw.id <= aw_current.id;
        req_o.aw.addr <= aw_current.addr;
        req_o.aw.len <= 8'(aw_current.len);
        req_o.aw.size <= 3'(aw_current.size);
        req_o.aw.burst <= 2'(aw_current.burst);
        req_o.aw.lock <= aw_current.lock;
        req_o.aw.cache <= aw_current.cache;
        req_o.aw.prot <= 3'($urandom());
        req_o.aw.qos <= 4'($urandom());
        req_o.aw.user <= 1'($urandom());
      end

      // Write data, bursts in address order
      if (req_o.w_valid && rsp_i.w_ready) begin
        w_queue[0].beat++;
        if (req_o.w.last) void'(w_queue.pop_front());
      end
      if (!req_o.w_valid || rsp_i.w_ready) begin
        if (w_queue.size() > 0 && $urandom_range(4) != 0) begin
          automatic txn_t head = w_queue[0];
          req_o.w_valid <= 1'b1;
          req_o.w.data <= head.data[head.beat];
          req_o.w.strb <= head.strb[head.beat];
          req_o.w.last <= head.beat == head.len;
        end else begin
          req_o.w_valid <= 1'b0;
        end
      end

      // Read address
      if (req_o.ar_valid && rsp_i.ar_ready) begin
        r_expect[int'(ar_current.id)].push_back(ar_current);
        req_o.ar_valid <= 1'b0;
      end
      if ((!req_o.ar_valid || rsp_i.ar_ready) && ar_queue.size() > 0 && $urandom_range(3) != 0) begin
        ar_current = ar_queue.pop_front();
        req_o.ar_valid <= 1'b1;
        req_o.ar.id <= ar_current.id;
        req_o.ar.addr <= ar_current.addr;
        req_o.ar.len <= 8'(ar_current.len);
        req_o.ar.size <= 3'(ar_current.size);
        req_o.ar.burst <= 2'(ar_current.burst);
        req_o.ar.lock <= ar_current.lock;
        req_o.ar.cache <= ar_current.cache;
        req_o.ar.prot <= 3'($urandom());
        req_o.ar.qos <= 4'($urandom());
        req_o.ar.user <= 1'($urandom());
      end

      // Responses
      if (rsp_i.b_valid && req_o.b_ready) begin
        automatic int id = int'(rsp_i.b.id);
        if (!b_expect.exists(id) || b_expect[id].size() == 0) begin
          fail($sformatf("write response for ID %0d with no write outstanding", id));
        end else begin
          automatic txn_t t = b_expect[id].pop_front();
          if (t.beat != t.len + 1) fail($sformatf("write response for ID %0d before its data", id));
          if (rsp_i.b.resp != expected_resp(t)) begin
            fail($sformatf("write response %0d for ID %0d at %0h size %0d len %0d burst %0d lock %0d",
                           rsp_i.b.resp, id, t.addr, t.size, t.len, t.burst, t.lock));
          end
          release_txn(t);
        end
      end
      if (rsp_i.r_valid && req_o.r_ready) begin
        automatic int id = int'(rsp_i.r.id);
        if (!r_expect.exists(id) || r_expect[id].size() == 0) begin
          fail($sformatf("read data for ID %0d with no read outstanding", id));
        end else begin
          automatic txn_t t = r_expect[id][0];
          for (int lane = 0; lane < Bytes; lane++) begin
            if (t.strb[t.beat][lane] && rsp_i.r.data[8*lane+:8] !== t.data[t.beat][8*lane+:8]) begin
              fail($sformatf("read ID %0d at %0h size %0d len %0d burst %0d beat %0d lane %0d: %02h, expected %02h",
                             id, t.addr, t.size, t.len, t.burst, t.beat, lane,
                             rsp_i.r.data[8*lane+:8], t.data[t.beat][8*lane+:8]));
              break;
            end
          end
          for (int g = 0; ZeroGroupBytes != 0 && g < Bytes / GroupBytes; g++) begin
            if (t.strb[t.beat][g*GroupBytes+:GroupBytes] == '0
                && rsp_i.r.data[8*GroupBytes*g+:8*GroupBytes] !== '0) begin
              fail($sformatf("read ID %0d at %0h size %0d len %0d burst %0d beat %0d: lanes %0d to %0d carry no byte of the beat and read %h, expected zero",
                             id, t.addr, t.size, t.len, t.burst, t.beat, g * GroupBytes,
                             (g + 1) * GroupBytes - 1, rsp_i.r.data[8*GroupBytes*g+:8*GroupBytes]));
              break;
            end
          end
          if (rsp_i.r.resp != expected_resp(t)) begin
            fail($sformatf("read response %0d for ID %0d at %0h size %0d len %0d burst %0d lock %0d",
                           rsp_i.r.resp, id, t.addr, t.size, t.len, t.burst, t.lock));
          end
          if (rsp_i.r.last != (t.beat == t.len)) fail($sformatf("RLAST wrong on beat %0d of ID %0d", t.beat, id));
          t.beat++;
          if (rsp_i.r.last) begin
            void'(r_expect[id].pop_front());
            release_txn(t);
          end
        end
      end
      req_o.b_ready <= $urandom_range(3) != 0;
      req_o.r_ready <= $urandom_range(3) != 0;
    end
  end

endmodule
