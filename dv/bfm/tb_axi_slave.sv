// AXI4 slave model with a sparse byte memory that answers one target port.
module tb_axi_slave #(
    parameter type         req_t = logic,
    parameter type         rsp_t = logic,
    parameter int unsigned DataW = 64,
    parameter int unsigned Tile  = 0
) (
    input  logic clk_i,
    input  logic rst_ni,
    input  req_t req_i,
    output rsp_t rsp_o
);
  import tb_axi_pkg::*;
  import tmw_pkg::NumTiles;
  import tmw_pkg::RespOkay;
  import tmw_pkg::RespExOkay;
  import tmw_pkg::RespSlvErr;

  localparam int unsigned DataBytes = DataW / 8;
  localparam int unsigned NumSlaveIds = 1 << tmw_pkg::SlaveIdW;

  typedef struct {
    int unsigned id;
    addr_t       addr;
    int unsigned len;
    int unsigned size;
    int unsigned burst;
    bit          lock;
    longint      valid_cycle;
    longint      due;  // local cycle from which it may execute
  } ax_t;

  typedef struct {
    logic [DataW-1:0]     data;
    logic [DataBytes-1:0] strb;
    logic                 last;
  } wbeat_t;

  typedef struct {
    int unsigned id;
    logic [1:0]  resp;
  } b_t;

  typedef struct {
    int unsigned      id;
    logic [DataW-1:0] data;
    logic [1:0]       resp;
    logic             last;
  } rbeat_t;

  typedef struct {
    bit    valid;
    addr_t lo;
    addr_t hi;
  } reservation_t;

  ax_t          aw_q[$];
  ax_t          ar_q[$];
  wbeat_t       w_q[$];
  b_t           b_q[$];
  rbeat_t       r_q[$];
  reservation_t reservation[NumSlaveIds];
  longint       cycle = 0;
  longint       aw_first = -1;
  longint       ar_first = -1;
  int           errors = 0;
  int unsigned  writes_done = 0;
  int unsigned  reads_done = 0;
  bit           b_busy;
  bit           r_busy;
  int           w_owed = 0;  // W beats of accepted AWs not yet taken

  function automatic void fail(string msg);
    errors++;
    bfm_errors++;
    if (errors <= 20) $error("tb_axi_slave tile %0d: %s", Tile, msg);
  endfunction

  // RESET SYNCHRONIZER
  logic [1:0] rst_sync;
  logic       rst_n;
  bit         reset_clocked = 1'b0;  // a clock edge has passed in reset

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) rst_sync <= 2'b00;
    else rst_sync <= {rst_sync[0], 1'b1};
  end
  assign rst_n = rst_sync[1];

  always @(posedge clk_i) begin
    if (!rst_ni) reset_clocked <= 1'b1;
  end

  // A reset of the slave loses every request it has not executed, but not the memory
  always @(negedge rst_n) begin
    aw_q.delete();
    ar_q.delete();
    w_q.delete();
    b_q.delete();
    r_q.delete();
    foreach (reservation[i]) reservation[i].valid = 1'b0;
    aw_first = -1;
    ar_first = -1;
    w_owed = 0;
  end

  function automatic longint draw_latency();
    int unsigned lo = slave_min_latency[Tile];
    int unsigned hi = slave_max_latency[Tile];
    if (hi <= lo) return lo;
    return lo + $urandom_range(hi - lo);
  endfunction

  function automatic bit in_error_region(addr_t a);
    return a[31:0] >= SlaveErrorOffset;
  endfunction

  function automatic void span_of(ax_t ax, output addr_t lo, output addr_t hi);
    axi_txn t = new();
    t.addr = ax.addr;
    t.len = ax.len;
    t.size = ax.size;
    t.burst = ax.burst;
    byte_span(t, lo, hi);
  endfunction

  function automatic void clear_reservations(addr_t lo, addr_t hi);
    foreach (reservation[i]) begin
      if (reservation[i].valid && reservation[i].lo < hi && lo < reservation[i].hi) begin
        reservation[i].valid = 1'b0;
      end
    end
  endfunction

  // WRITE EXECUTION
  function automatic void execute_write(ax_t ax);
    exec_t  rec;
    addr_t  lo, hi;
    bit     write_it = 1'b1;
    int unsigned nb = 1 << ax.size;
    rec.tile = Tile;
    rec.write = 1'b1;
    rec.slave_id = ax.id;
    rec.addr = ax.addr;
    rec.len = ax.len;
    rec.size = ax.size;
    rec.burst = ax.burst;
    rec.lock = ax.lock;
    rec.valid_cycle = ax.valid_cycle;
    rec.exec_cycle = fabric_cycle;
    rec.resp = RespOkay;
    span_of(ax, lo, hi);
    if (nb > DataBytes) fail($sformatf("AW size %0d above the port width", ax.size));
    if (in_error_region(ax.addr)) begin
      rec.resp = RespSlvErr;
      write_it = 1'b0;
    end else if (ax.lock) begin
      if (reservation[ax.id].valid && reservation[ax.id].lo == lo && reservation[ax.id].hi == hi)
      begin
        rec.resp = RespExOkay;
      end else begin
        write_it = 1'b0;
      end
    end
    for (int unsigned beat = 0; beat <= ax.len; beat++) begin
      wbeat_t w = w_q.pop_front();
      addr_t start = beat_addr(ax.addr, ax.len, ax.size, ax.burst, beat);
      addr_t base = aligned(start, ax.size);
      if (w.last != (beat == ax.len)) begin
        fail($sformatf("WLAST %0d on beat %0d of a %0d-beat write at %h", w.last, beat,
                       ax.len + 1, ax.addr));
      end
      for (int unsigned lane = 0; lane < DataBytes; lane++) begin
        addr_t a = base + addr_t'((lane + DataBytes - int'(base % DataBytes)) % DataBytes);
        bit inside_beat = (lane >= base % DataBytes) && (lane < base % DataBytes + nb)
            && a >= start;
        if (w.strb[lane] && !inside_beat) begin
          fail($sformatf("strobe on lane %0d outside beat %0d of the write at %h", lane, beat,
                         ax.addr));
        end
        if (w.strb[lane] && inside_beat) begin
          rec.bytes.push_back(w.data[lane*8+:8]);
          rec.where.push_back(a);
          if (write_it) slave_mem[Tile][a] = w.data[lane*8+:8];
        end
      end
    end
    if (write_it) clear_reservations(lo, hi);
    if (ax.lock && write_it) reservation[ax.id].valid = 1'b0;
    exec_log.push_back(rec);
    b_q.push_back('{id: ax.id, resp: rec.resp});
    writes_done++;
  endfunction

  // READ EXECUTION
  function automatic void execute_read(ax_t ax);
    exec_t rec;
    addr_t lo, hi;
    int unsigned nb = 1 << ax.size;
    logic [1:0] resp = RespOkay;
    rec.tile = Tile;
    rec.write = 1'b0;
    rec.slave_id = ax.id;
    rec.addr = ax.addr;
    rec.len = ax.len;
    rec.size = ax.size;
    rec.burst = ax.burst;
    rec.lock = ax.lock;
    rec.valid_cycle = ax.valid_cycle;
    rec.exec_cycle = fabric_cycle;
    span_of(ax, lo, hi);
    if (nb > DataBytes) fail($sformatf("AR size %0d above the port width", ax.size));
    if (in_error_region(ax.addr)) begin
      resp = RespSlvErr;
    end else if (ax.lock) begin
      reservation[ax.id] = '{valid: 1'b1, lo: lo, hi: hi};
      resp = RespExOkay;
    end
    rec.resp = resp;
    for (int unsigned beat = 0; beat <= ax.len; beat++) begin
      rbeat_t r;
      addr_t start = beat_addr(ax.addr, ax.len, ax.size, ax.burst, beat);
      addr_t base = aligned(start, ax.size);
      r.id = ax.id;
      r.resp = resp;
      r.last = (beat == ax.len);
      for (int unsigned lane = 0; lane < DataBytes; lane++) r.data[lane*8+:8] = 8'($urandom);
      for (int unsigned k = 0; k < nb && k < DataBytes; k++) begin
        addr_t a = base + k;
        byte unsigned value = slave_mem[Tile].exists(a) ? slave_mem[Tile][a] : init_byte(a);
        r.data[int'(a % DataBytes)*8+:8] = value;
        if (a >= start) begin
          rec.bytes.push_back(value);
          rec.where.push_back(a);
        end
      end
      r_q.push_back(r);
    end
    exec_log.push_back(rec);
    reads_done++;
  endfunction

  // CHANNELS
  always @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      rsp_o <= '0;
    end else begin
      cycle++;

      // A request is one piece, and W follows its AW without a gap
      if (w_owed > 0 && !req_i.w_valid) fail($sformatf("W gap with %0d beats owed", w_owed));
      if (req_i.aw_valid && ((int'(req_i.aw.len) + 1) << req_i.aw.size) > tmw_pkg::PieceBytes) begin
        fail($sformatf("AW of %0d bytes at %h", (int'(req_i.aw.len) + 1) << req_i.aw.size,
                       req_i.aw.addr));
      end
      if (req_i.ar_valid && ((int'(req_i.ar.len) + 1) << req_i.ar.size) > tmw_pkg::PieceBytes) begin
        fail($sformatf("AR of %0d bytes at %h", (int'(req_i.ar.len) + 1) << req_i.ar.size,
                       req_i.ar.addr));
      end
      if (req_i.aw_valid && rsp_o.aw_ready) w_owed += int'(req_i.aw.len) + 1;
      if (req_i.w_valid && rsp_o.w_ready) w_owed--;

      // AW
      if (req_i.aw_valid && aw_first < 0) aw_first = fabric_cycle;
      if (req_i.aw_valid && rsp_o.aw_ready) begin
        slave_aw_taken[Tile][int'(req_i.aw.id) >> tmw_pkg::IdW]++;
        aw_q.push_back('{id: int'(req_i.aw.id), addr: req_i.aw.addr, len: req_i.aw.len,
                         size: req_i.aw.size, burst: req_i.aw.burst, lock: req_i.aw.lock,
                         valid_cycle: aw_first, due: cycle + draw_latency()});
        aw_first = -1;
      end
      rsp_o.aw_ready <= roll(slave_ready_pct[Tile]);

      // W
      if (req_i.w_valid && rsp_o.w_ready) begin
        w_q.push_back('{data: req_i.w.data, strb: req_i.w.strb, last: req_i.w.last});
      end
      rsp_o.w_ready <= roll(slave_ready_pct[Tile]);

      // AR
      if (req_i.ar_valid && ar_first < 0) ar_first = fabric_cycle;
      if (req_i.ar_valid && rsp_o.ar_ready) begin
        slave_ar_taken[Tile][int'(req_i.ar.id) >> tmw_pkg::IdW]++;
        ar_q.push_back('{id: int'(req_i.ar.id), addr: req_i.ar.addr, len: req_i.ar.len,
                         size: req_i.ar.size, burst: req_i.ar.burst, lock: req_i.ar.lock,
                         valid_cycle: ar_first, due: cycle + draw_latency()});
        ar_first = -1;
      end
      rsp_o.ar_ready <= roll(slave_ready_pct[Tile]);

      // Execution in arrival order
      if (!slave_hold[Tile] && aw_q.size() > 0 && aw_q[0].due <= cycle
          && w_q.size() > aw_q[0].len) begin
        execute_write(aw_q.pop_front());
      end
      if (!slave_hold[Tile] && ar_q.size() > 0 && ar_q[0].due <= cycle && r_q.size() < 64) begin
        execute_read(ar_q.pop_front());
      end

      // B
      b_busy = rsp_o.b_valid;
      if (b_busy && req_i.b_ready) begin
        void'(b_q.pop_front());
        b_busy = 1'b0;
        rsp_o.b_valid <= 1'b0;
      end
      if (!b_busy && b_q.size() > 0 && roll(slave_valid_pct[Tile])) begin
        rsp_o.b.id <= $bits(rsp_o.b.id)'(b_q[0].id);
        rsp_o.b.resp <= b_q[0].resp;
        rsp_o.b_valid <= 1'b1;
      end

      // R
      r_busy = rsp_o.r_valid;
      if (r_busy && req_i.r_ready) begin
        void'(r_q.pop_front());
        r_busy = 1'b0;
        rsp_o.r_valid <= 1'b0;
      end
      if (!r_busy && r_q.size() > 0 && roll(slave_valid_pct[Tile])) begin
        rsp_o.r.id <= $bits(rsp_o.r.id)'(r_q[0].id);
        rsp_o.r.data <= r_q[0].data;
        rsp_o.r.resp <= r_q[0].resp;
        rsp_o.r.last <= r_q[0].last;
        rsp_o.r_valid <= 1'b1;
      end
    end
  end

  // UNEXPECTED RESPONSES
  // A test can make the slave break the protocol with one B, or one R beat with RLAST, that
  // answers no request. It is queued behind the responses already owed and leaves no record of
  // an execution.
  function automatic void send_stray_b(int unsigned id, logic [1:0] resp);
    b_q.push_back('{id: id, resp: resp});
  endfunction

  function automatic void send_stray_r(int unsigned id, logic [1:0] resp);
    rbeat_t r;
    r.id = id;
    r.resp = resp;
    r.last = 1'b1;
    for (int unsigned lane = 0; lane < DataBytes; lane++) r.data[lane*8+:8] = 8'($urandom);
    r_q.push_back(r);
  endfunction

  function automatic int unsigned responses_queued();
    return b_q.size() + r_q.size();
  endfunction

  // HANDSHAKE RULES
  assert property (@(posedge clk_i) disable iff (!rst_n)
                   req_i.aw_valid && !rsp_o.aw_ready |=> req_i.aw_valid && $stable(req_i.aw))
  else fail("AW changed before it was taken");
  assert property (@(posedge clk_i) disable iff (!rst_n)
                   req_i.w_valid && !rsp_o.w_ready |=> req_i.w_valid && $stable(req_i.w))
  else fail("W changed before it was taken");
  assert property (@(posedge clk_i) disable iff (!rst_n)
                   req_i.ar_valid && !rsp_o.ar_ready |=> req_i.ar_valid && $stable(req_i.ar))
  else fail("AR changed before it was taken");

  // AXI wants the valids low in reset. The fabric also holds its ready signals low, which only
  // the reset tests check, because AXI itself allows any value there. As in the master model,
  // the rules start at the second clock edge of the first reset, by which the first edge has
  // cleared the fabric's registers on a simulator without unknown values.
  assert property (@(posedge clk_i) !rst_sync[0] && reset_clocked |-> !req_i.aw_valid
                   && !req_i.w_valid && !req_i.ar_valid)
  else fail($sformatf("request valid while the endpoint is in reset (AW %b W %b AR %b)",
                      req_i.aw_valid, req_i.w_valid, req_i.ar_valid));

  assert property (@(posedge clk_i) !rst_sync[0] && reset_clocked && check_ready_in_reset
                   |-> !req_i.b_ready && !req_i.r_ready)
  else fail($sformatf("ready while the endpoint is in reset (B %b R %b)", req_i.b_ready,
                      req_i.r_ready));

endmodule
