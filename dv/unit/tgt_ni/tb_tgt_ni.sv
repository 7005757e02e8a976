// Target NI unit test: window filter, AXI master side and responses against an independent model.
module tb_tgt_ni #(
  parameter int unsigned TileIndex = 6,
  parameter string       TopName   = "tb_tgt_ni"
);
  import tmw_pkg::*;
  import tb_tgt_pkg::*;

  localparam tmw_cfg_t Cfg = TmwCfgDefault;
  localparam tile_t Tile = tile_t'(TileIndex);
  localparam bit NonIdempotent = Cfg.tgt_non_idempotent[TileIndex];
  localparam logic [InstW-1:0] Instance = 2'd2;
  localparam int DefaultLifetime = 1500;
  localparam longint WatchdogCycles = 400000;
  localparam int MaxErrors = 20;

  localparam int ExecQueued = 0;    // expected on the AXI port
  localparam int ExecSlave = 1;     // at the slave
  localparam int ExecReleased = 2;  // the slave answered, response not seen yet
  localparam int ExecDone = 3;
  localparam int ExecOffered = 4;   // last B or R beat on the bus, not taken yet

  // CLOCK, RESET AND DUT
  logic clk = 1'b0;
  logic rst_n;

  always #5 clk = ~clk;

  tmw_axi_pkg::tgt128_req_t axi_req;
  tmw_axi_pkg::tgt128_rsp_t axi_rsp;
  logic                     slave_reset;
  logic                     b_stray;  // flags of the crossing on the response on offer
  logic                     r_stray;
  flit_bus_t                inj;
  logic                     inj_ready;
  logic [1:0]               inj_credit;
  flit_bus_t                ej;
  logic [1:0]               ej_credit;
  dr_set_t                  dr;
  logic                     local_dead;
  ni_ctrl_t                 ctrl;
  ni_events_t               events;

  tmw_tgt_ni #(
    .Cfg (Cfg),
    .Tile(Tile)
  ) u_dut (
    .clk_i        (clk),
    .rst_ni       (rst_n),
    .instance_id_i(Instance),
    .axi_req_o    (axi_req),
    .axi_rsp_i    (axi_rsp),
    .b_stray_i    (b_stray),
    .r_stray_i    (r_stray),
    .slave_reset_i(slave_reset),
    .inj_o        (inj),
    .inj_ready_i  (inj_ready),
    .inj_credit_i (inj_credit),
    .ej_i         (ej),
    .ej_credit_o  (ej_credit),
    .dr_i         (dr),
    .local_dead_i (local_dead),
    .ctrl_i       (ctrl),
    .events_o     (events)
  );

  // BOOKKEEPING
  string  test_name;
  int     errors;
  longint cycle;
  logic [TickW-1:0] tick;

  // PIECES
  typedef struct {
    bit               write;
    logic [AddrW-1:0] addr;
    logic [7:0]       len;
    logic [2:0]       size;
    logic [1:0]       burst;
    logic             lock;
    logic [3:0]       cache;
    logic [2:0]       prot;
    logic [QosW-1:0]  qos;
    logic [IdW-1:0]   axi_id;
    logic [SlotW-1:0] tag;
    logic             critical;
    int               rows;
    logic [127:0]     data[4];
    logic [15:0]      strb[4];
  } piece_t;

  piece_t pieces[int];

  // MODEL STATE
  typedef struct {
    bit         written;
    int         seq;
    bit         pending;
    bit         write;
    logic [1:0] resp;
    int         exec;
  } tb_entry_t;

  typedef struct {
    int               src;
    int               seq;
    bit               write;
    bit               reexec;
    head_t            head;      // executed copy
    alg_e             alg;
    bit               parked;
    logic [TickW-1:0] parked_tick;
    alg_e             parked_alg;
    int               state;
    bit               hold;
    int               force_resp;  // -1: random
    logic [1:0]       resp;
    logic [127:0]     rdata[4];  // zero where no beat carries a byte
  } exec_t;

  typedef struct {
    head_t        head;
    int           rows;
    logic [1:0]   plan;   // copies expected, index alg_e
    logic [1:0]   seen;
    int           exec;
    logic [127:0] data[4];
    bit           may_drop;  // due when the local router died, the NI may drop it
  } exp_rsp_t;

  int        expected_seq[NumTiles];
  tb_entry_t window[NumTiles][WinSize];
  exec_t     execs[$];
  int        latest_exec[int];
  int        exp_ar[NumTiles][$];
  int        exp_aw[NumTiles][$];
  exp_rsp_t  exp_rsps[$];
  int        aw_count[int];
  bit        hold_next;
  int        force_resp_next;

  // Model event counts. m_stale counts every drop of a request copy for its
  // age or window entry, and m_late those of them that are normal operation
  // (a read whose entry never executed, a copy older than the window).
  int m_crc, m_stale, m_late, m_dup, m_nack, m_slverr, m_nonidem, m_unreach, m_unexpected;
  // DUT event counts
  int d_crc, d_stale, d_late, d_dup, d_nack, d_slverr, d_nonidem, d_unreach, d_unexpected;
  int m_answer_late;  // late drops for want of answer span, part of m_late
  int crc_pairs;     // cycles with two CRC drops
  int unexpected_pairs;
  bit strict_drops;  // late drops checked apart from stale drops

  // COPIES
  typedef struct {
    int     src;
    int     seq;
    head_t  head;
    alg_e   alg;
    bit     sync;           // seq holds the base
    bit     unreachable;
    int     poison;         // -1 none, 0 head, n data flit n
    bit     corrupt;
    bit     expire;         // the model takes it as expired
    bit     late;           // the model takes it as past the answer span
    int     vc;
    longint last_flit;
  } copy_t;

  copy_t copies[$];
  int    pending_copies[$];
  int    unprocessed[int];

  flit_bus_t ej_queue[2][$];
  longint    ej_queued[2];
  longint    ej_sent[2];
  longint    ej_returned[2];
  int        ej_credits[2];

  // REQUEST INJECTION
  int p_inject_idle;

  // SLAVE
  typedef struct {
    int                   exec;
    logic [SlaveIdW-1:0]  id;
    logic [7:0]           len;
    int                   beats;     // W beats taken or R beats given
    bit                   data_in;
    longint               ready_at;
    logic [1:0]           error;
    bit                   exokay;
  } txn_t;

  txn_t   wr_txns[$];
  txn_t   rd_txns[$];
  int     p_slave_ready;
  // Responses that match no request, offered ahead of the real ones, with or without the
  // flag that the crossing puts on them
  int                  rogue_b;
  int                  rogue_r;
  logic [SlaveIdW-1:0] rogue_id;
  bit                  rogue_flagged;
  int     max_latency;
  int     p_long_latency;
  bit     b_busy;
  int     b_exec;
  bit     r_busy;
  int     r_exec;

  // RESPONSE SINK
  int        p_sink_ready;
  bit        sink_block;
  flit_bus_t rsp_flits[$];
  int        rsp_order[$];  // key of every response packet, in the order it left
  longint    credit_due[$];
  int        sink_held;
  longint    sink_hold_until = 0;  // the router's VC keeps its flits until then
  bit        sink_dead_q;
  int        sink_tails = 0;       // cut packets closed by the router

  // AR LATENCY
  // Cycles from a read request on the link to its AR on the port
  longint ej_read_at[int];
  int     ar_latency_last;
  int     ar_latency_worst;
  int     ar_latency_checked;
  bit     ar_stalled;

  // MODEL AND CHECKS
  // The functions live in a class so that each one is compiled once.
  class tb_model_c;

    function void fail(string msg);
      errors++;
      $error("cycle %0d: %s", cycle, msg);
      if (errors >= MaxErrors) $fatal(1, "FAIL %s: too many errors", test_name);
    endfunction

    function int key_of(int src, int seq);
      return src * SeqMod + seq;
    endfunction

    function logic [AddrW-1:0] piece_addr(int src, int seq, int offset);
      logic [AddrW-1:0] a;
      a = '0;
      a[39:32] = 8'(TileIndex);
      a[29:26] = 4'(src);
      a[25:13] = 13'(seq);
      a[12:6] = 7'($urandom_range(127));
      a[5:0] = 6'(offset);
      return a;
    endfunction

    // Fills the data flits of a write: random bytes, strobes only on the lanes
    // of the beats, never below the start address
    function piece_t fill_data(piece_t p);
      geometry_t g;
      g = geometry(p.addr, p.len, p.size, p.burst);
      p.rows = g.rows;
      for (int f = 0; f < 4; f++) begin
        p.data[f] = {$urandom(), $urandom(), $urandom(), $urandom()};
        p.strb[f] = '0;
      end
      if (!p.write) return p;
      for (int n = 0; n < g.nbeats; n++) begin
        for (int l = g.lanes_lo[n]; l <= g.lanes_hi[n]; l++) begin
          if ($urandom_range(99) < 85) p.strb[g.flit[n]][l] = 1'b1;
        end
      end
      return p;
    endfunction

    function void define_piece(int src, int seq, bit write, logic [1:0] burst,
                                         logic [2:0] size, int len, int offset, bit critical);
      piece_t p;
      p.write = write;
      p.burst = burst;
      p.size = size;
      p.len = 8'(len);
      p.addr = piece_addr(src, seq, offset);
      p.lock = 1'b0;
      p.cache = 4'($urandom_range(15));
      p.prot = 3'($urandom_range(7));
      p.qos = QosW'($urandom_range(3));
      p.axi_id = IdW'($urandom_range(15));
      p.tag = SlotW'($urandom_range(31));
      p.critical = critical;
      p = fill_data(p);
      pieces[key_of(src, seq)] = p;
    endfunction

    function void random_piece(int src, int seq, bit write);
      int r;
      int bytes;
      int start;
      int aligned;
      int beats;
      logic [1:0] burst;
      logic [2:0] size;
      piece_t p;
      r = $urandom_range(99);
      burst = (r < 70) ? 2'b01 : (r < 85) ? 2'b00 : 2'b10;
      size = ($urandom_range(99) < 60) ? 3'd4 : 3'($urandom_range(3));
      bytes = 1 << size;
      start = $urandom_range(63);
      aligned = start - start % bytes;
      if (burst == 2'b01) begin
        beats = 1 + $urandom_range((64 - aligned) / bytes - 1);
      end else if (burst == 2'b00) begin
        beats = 1 + $urandom_range(3);
      end else begin
        do beats = 2 << $urandom_range(3); while (beats * bytes > 64);
        start = aligned;
      end
      define_piece(src, seq, write, burst, size, beats - 1, start, $urandom_range(99) < 30);
      p = pieces[key_of(src, seq)];
      p.lock = $urandom_range(99) < 10;
      pieces[key_of(src, seq)] = p;
    endfunction

    // ROUTES OF THE ANSWERS
    function tmw_ref_route_pkg::ref_step_t ref_route(int dst, alg_e alg);
      tmw_ref_route_pkg::ref_dr_t rdr;
      for (int p = 0; p < 4; p++) rdr[p] = dr[p];
      return tmw_ref_route_pkg::route_step(TileIndex % 4, TileIndex / 4, rdr, tmw_ref_route_pkg::RefL,
                                           dst % 4, dst / 4, tmw_ref_route_pkg::ref_alg_e'(alg),
                                           tmw_ref_route_pkg::RefStateInit);
    endfunction

    function logic [1:0] plan_of(int dst, bit dual, alg_e copy_alg);
      logic [1:0] ok;
      logic [1:0] plan;
      for (int a = 0; a < 2; a++) ok[a] = !ref_route(dst, alg_e'(a)).unreachable && !local_dead;
      plan = '0;
      if (dual) plan = ok;
      else if (ok[flip(copy_alg)]) plan[flip(copy_alg)] = 1'b1;
      else if (ok[copy_alg]) plan[copy_alg] = 1'b1;
      return plan;
    endfunction

    function void expect_rsp(head_t h, int rows, bit dual, int exec,
                                       logic [127:0] data[4]);
      exp_rsp_t r;
      r.head = h;
      r.rows = rows;
      r.plan = plan_of(int'(h.dst), dual, h.copy_alg);
      r.seen = '0;
      r.may_drop = 1'b0;
      r.exec = exec;
      r.data = data;
      exp_rsps.push_back(r);
      if (r.plan == '0) begin
        m_unreach++;
        if (exec >= 0) complete_exec(exec);
      end
    endfunction

    function void expect_answer(head_t req, alg_e alg, opcode_e opcode, logic [1:0] status,
                                          bit dual);
      logic [127:0] none[4];
      none = '{default: '0};
      expect_rsp(answer_head(req, opcode, status, req.send_tick, alg, 1'b0, Instance), 0, dual, -1,
                 none);
    endfunction

    function int make_copy(int src, int seq, bit attempt, int base, alg_e alg,
                                     logic [TickW-1:0] send_tick);
      copy_t  c;
      piece_t p;
      p = pieces[key_of(src, seq)];
      c.src = src;
      c.seq = seq;
      c.alg = alg;
      c.sync = 1'b0;
      c.unreachable = 1'b0;
      c.poison = -1;
      c.corrupt = 1'b0;
      c.expire = 1'b0;
      c.late = 1'b0;
      c.vc = src % 2;
      c.head = '0;
      c.head.dst = Tile;
      c.head.src = tile_t'(src);
      c.head.instance_id = Instance;
      c.head.opcode = p.write ? OpWrite : OpRead;
      c.head.qos = p.qos;
      c.head.tag = p.tag;
      c.head.seq = SeqW'(seq);
      c.head.base_offset = BaseW'(base);
      c.head.attempt = attempt;
      c.head.critical = p.critical;
      c.head.send_tick = send_tick;
      c.head.axi_id = p.axi_id;
      c.head.addr = p.addr;
      c.head.len = p.len;
      c.head.size = p.size;
      c.head.burst = p.burst;
      c.head.lock = p.lock;
      c.head.cache = p.cache;
      c.head.prot = p.prot;
      copies.push_back(c);
      return copies.size() - 1;
    endfunction

    // A sync names its base in seq and carries no piece
    function int make_sync(int src, int base, alg_e alg, logic [TickW-1:0] send_tick);
      copy_t c;
      c.src = src;
      c.seq = base;
      c.alg = alg;
      c.sync = 1'b1;
      c.unreachable = 1'b0;
      c.poison = -1;
      c.corrupt = 1'b0;
      c.expire = 1'b0;
      c.late = 1'b0;
      c.vc = src % 2;
      c.head = '0;
      c.head.dst = Tile;
      c.head.src = tile_t'(src);
      c.head.instance_id = Instance;
      c.head.opcode = OpSync;
      c.head.qos = QosW'($urandom_range(3));
      c.head.tag = SlotW'($urandom_range(31));
      c.head.seq = SeqW'(base);
      c.head.send_tick = send_tick;
      copies.push_back(c);
      return copies.size() - 1;
    endfunction

    // Builds the flits with the testbench CRC, queues them and runs the model
    function void send_copy(int id);
      copy_t      c;
      piece_t     p;
      logic [31:0] crc;
      flit_bus_t  f;
      flit_bus_t  flits[$];
      int         rows;
      int         key;
      c = copies[id];
      rows = 0;
      if (!c.sync) begin
        p = pieces[key_of(c.src, c.seq)];
        if (p.write) rows = p.rows;
      end

      crc = crc_bytes(32'hFFFF_FFFF, c.head, 16);
      for (int k = 0; k < rows; k++) begin
        crc = crc_bytes(crc, p.data[k], 16);
        crc = crc_bytes(crc, {112'h0, p.strb[k]}, 2);
      end

      f = '0;
      f.ctrl.valid = 1'b1;
      f.ctrl.vc = VcW'(c.vc);
      f.ctrl.ftype = (rows == 0) ? FlitHeadTail : FlitHead;
      f.ctrl.poison = c.poison == 0;
      f.ctrl.alg = c.alg;
      f.ctrl.out_port = PortL;
      f.ctrl.unreachable = c.unreachable;
      f.flit.payload = c.head;
      f.flit.check = ~crc;
      flits.push_back(f);
      for (int k = 0; k < rows; k++) begin
        f = '0;
        f.ctrl.valid = 1'b1;
        f.ctrl.vc = VcW'(c.vc);
        f.ctrl.ftype = (k == rows - 1) ? FlitTail : FlitBody;
        f.ctrl.poison = c.poison == k + 1;
        f.ctrl.alg = c.alg;
        f.ctrl.out_port = PortL;
        f.flit.payload = p.data[k];
        f.flit.check = {16'h0, p.strb[k]};
        flits.push_back(f);
      end
      if (c.corrupt) begin
        int which;
        int bit_index;
        which = $urandom_range(flits.size() - 1);
        bit_index = $urandom_range(127);
        flits[which].flit.payload[bit_index] = !flits[which].flit.payload[bit_index];
      end

      foreach (flits[i]) ej_queue[c.vc].push_back(flits[i]);
      ej_queued[c.vc] += longint'(flits.size());
      c.last_flit = ej_queued[c.vc];
      copies[id] = c;
      key = key_of(c.src, c.seq);
      if (!unprocessed.exists(key)) unprocessed[key] = 0;
      unprocessed[key]++;
      pending_copies.push_back(id);
      model_copy(id);
    endfunction

    // THE WINDOW TABLE MODEL
    // Written from the table of arriving request copies. The model runs when a
    // copy is queued. The stimulus keeps that order right: the slave answers
    // no execution while a copy of its sequence number waits in the NI, and no
    // copy is queued between the slave's answer and the response it causes.
    function void new_exec(copy_t c, bit reexec);
      exec_t e;
      piece_t p;
      p = pieces[key_of(c.src, c.seq)];
      e.src = c.src;
      e.seq = c.seq;
      e.write = p.write;
      e.reexec = reexec;
      e.head = c.head;
      e.alg = c.alg;
      e.parked = 1'b0;
      e.parked_tick = '0;
      e.parked_alg = AlgXy;
      e.state = ExecQueued;
      e.hold = hold_next;
      e.force_resp = force_resp_next;
      e.resp = RespOkay;
      e.rdata = '{default: '0};
      execs.push_back(e);
      latest_exec[key_of(c.src, c.seq)] = execs.size() - 1;
      if (p.write) exp_aw[c.src].push_back(execs.size() - 1);
      else exp_ar[c.src].push_back(execs.size() - 1);
      window[c.src][c.seq % WinSize] = '{written: 1'b1, seq: c.seq, pending: 1'b1, write: p.write,
                                         resp: RespOkay, exec: execs.size() - 1};
    endfunction

    // A base ahead of expected moves it and forgets every skipped entry,
    // which may still hold an execution of a whole sequence lap earlier
    function void apply_base(int src, int low);
      int skip;
      skip = seq_diff(low, expected_seq[src]);
      if (skip <= 0) return;
      for (int k = 0; k < skip && k < WinSize; k++) begin
        window[src][seq_add(expected_seq[src], k) % WinSize].written = 1'b0;
      end
      expected_seq[src] = low;
    endfunction

    function void model_copy(int id);
      copy_t     c;
      head_t     h;
      int        low;
      int        d;
      tb_entry_t e;
      c = copies[id];
      h = c.head;
      if (c.corrupt || c.poison == 0 || h.instance_id != Instance
          || (!c.unreachable && h.dst != Tile) || (c.sync && c.unreachable)) begin
        m_crc++;
        return;
      end
      if (c.expire || int'(TickW'(tick - h.send_tick)) >= int'(ctrl.timeout)) begin
        m_stale++;
        return;
      end
      if (c.sync) begin
        apply_base(c.src, c.seq);
        expect_answer(h, c.alg, OpSyncAck, RespOkay, 1'b0);
        return;
      end
      if (c.unreachable) begin
        expect_answer(h, c.alg, OpNack, NackUnreachable, 1'b0);
        m_nack++;
        m_unreach++;
        return;
      end

      low = seq_add(c.seq, -int'(h.base_offset));

      // A copy that would be next, unpoisoned, and has no answer span left
      // is dropped as late and applies nothing
      begin
        int floor_seq;
        floor_seq = (seq_diff(low, expected_seq[c.src]) > 0) ? low : expected_seq[c.src];
        if (c.seq == floor_seq && c.poison < 0 && (c.late || int'(TickW'(tick - h.send_tick))
            >= int'(ctrl.timeout) - int'(ctrl.allowance))) begin
          m_stale++;
          m_late++;
          m_answer_late++;
          return;
        end
      end

      apply_base(c.src, low);
      d = seq_diff(c.seq, expected_seq[c.src]);

      if (d == 0) begin
        if (c.poison > 0) begin
          expect_answer(h, c.alg, OpNack, NackLost, 1'b0);
          m_nack++;
        end else if (slave_reset) begin
          expect_answer(h, c.alg, (h.opcode == OpWrite) ? OpWriteRsp : OpReadRsp, RespSlvErr,
                        h.critical);
          window[c.src][c.seq % WinSize] = '{written: 1'b1, seq: c.seq, pending: 1'b0,
                                             write: h.opcode == OpWrite, resp: RespSlvErr, exec: -1};
          expected_seq[c.src] = seq_add(c.seq, 1);
          m_slverr++;
        end else begin
          new_exec(c, 1'b0);
          expected_seq[c.src] = seq_add(c.seq, 1);
        end
      end else if (d > 0) begin
        expect_answer(h, c.alg, OpNack, NackEarly, 1'b0);
        m_nack++;
      end else if (d >= -WinSize) begin
        e = window[c.src][c.seq % WinSize];
        if (!e.written || e.seq != c.seq) begin
          m_stale++;
          if (h.opcode != OpWrite) m_late++;
        end else if (!h.attempt) begin
          m_dup++;
        end else if (e.pending) begin
          execs[e.exec].parked = 1'b1;
          execs[e.exec].parked_tick = h.send_tick;
          execs[e.exec].parked_alg = c.alg;
        end else if (e.write) begin
          expect_answer(h, c.alg, OpWriteRsp, e.resp, h.critical);
        end else if (NonIdempotent || slave_reset) begin
          expect_answer(h, c.alg, OpReadRsp, RespSlvErr, h.critical);
          m_slverr++;
          if (NonIdempotent) m_nonidem++;
        end else begin
          new_exec(c, 1'b1);
        end
      end else begin
        m_stale++;
        m_late++;
      end
    endfunction

    // The slave's answer ends an execution: the response it causes is due
    function void release_exec(int x, logic [1:0] resp, bit nodata);
      exec_t  e;
      piece_t p;
      head_t  h;
      e = execs[x];
      p = pieces[key_of(e.src, e.seq)];
      e.state = ExecReleased;
      e.resp = resp;
      execs[x] = e;
      h = answer_head(e.head, e.write ? OpWriteRsp : OpReadRsp, resp,
                      e.parked ? e.parked_tick : e.head.send_tick, e.parked ? e.parked_alg : e.alg,
                      e.reexec && !e.write && !nodata, Instance);
      expect_rsp(h, (e.write || nodata) ? 0 : p.rows, e.parked || e.head.critical, x, e.rdata);
    endfunction

    // The first copy of its response shows that the NI has recorded the result
    function void complete_exec(int x);
      tb_entry_t w;
      if (execs[x].state == ExecDone) return;
      execs[x].state = ExecDone;
      w = window[execs[x].src][execs[x].seq % WinSize];
      if (w.written && w.seq == execs[x].seq && w.pending && w.exec == x) begin
        w.pending = 1'b0;
        w.resp = execs[x].resp;
        window[execs[x].src][execs[x].seq % WinSize] = w;
      end
    endfunction

    function bit may_send(int src, int seq);
      int key;
      key = key_of(src, seq);
      if (!latest_exec.exists(key)) return 1'b1;
      return execs[latest_exec[key]].state != ExecReleased
          && execs[latest_exec[key]].state != ExecOffered;
    endfunction

    function bit held(int x);
      int key;
      key = key_of(execs[x].src, execs[x].seq);
      return execs[x].hold || (unprocessed.exists(key) && unprocessed[key] > 0);
    endfunction

    function longint latency();
      if ($urandom_range(99) < p_long_latency) return cycle + 100 + longint'($urandom_range(200));
      return cycle + longint'($urandom_range(max_latency));
    endfunction

    function logic [1:0] draw_resp(int x);
      int r;
      if (execs[x].force_resp >= 0) return 2'(execs[x].force_resp);
      r = $urandom_range(99);
      if (execs[x].head.lock && r < 50) return RespExOkay;
      if (r < 4) return RespSlvErr;
      if (r < 7) return RespDecErr;
      return RespOkay;
    endfunction

    function void check_ax(tmw_axi_pkg::tgt128_ax_t ax, int x, string channel);
      head_t h;
      h = execs[x].head;
      if (ax.id != {h.src, h.axi_id} || ax.addr != h.addr || ax.len != h.len || ax.size != h.size
          || ax.burst != h.burst || ax.lock != h.lock || ax.cache != h.cache || ax.prot != h.prot
          || ax.qos != 4'(h.qos) || ax.user != h.critical) begin
        fail($sformatf("%s of source %0d seq %0d: attributes differ from the request", channel,
                       execs[x].src, execs[x].seq));
      end
    endfunction

    function int take_ax(tmw_axi_pkg::tgt128_ax_t ax, bit write);
      int src;
      int seq;
      int x;
      src = int'(ax.addr[29:26]);
      seq = int'(ax.addr[25:13]);
      if (write ? exp_aw[src].size() == 0 : exp_ar[src].size() == 0) begin
        fail($sformatf("%s for source %0d seq %0d that the model does not expect",
                       write ? "AW" : "AR", src, seq));
        return -1;
      end
      x = write ? exp_aw[src].pop_front() : exp_ar[src].pop_front();
      if (execs[x].seq != seq) begin
        fail($sformatf("%s of source %0d: seq %0d issued, model expects %0d", write ? "AW" : "AR",
                       src, seq, execs[x].seq));
      end
      check_ax(ax, x, write ? "AW" : "AR");
      if (write) begin
        if (!aw_count.exists(key_of(src, seq))) aw_count[key_of(src, seq)] = 0;
        aw_count[key_of(src, seq)]++;
        if (aw_count[key_of(src, seq)] > 1) fail($sformatf("write of source %0d seq %0d executed twice", src, seq));
      end
      execs[x].state = ExecSlave;
      return x;
    endfunction

    function txn_t check_w(txn_t t, tmw_axi_pkg::tgt128_w_t w);
      exec_t     e;
      piece_t    p;
      geometry_t g;
      int        n;
      logic [15:0] want_strb;
      e = execs[t.exec];
      p = pieces[key_of(e.src, e.seq)];
      g = geometry(p.addr, p.len, p.size, p.burst);
      n = t.beats;
      want_strb = '0;
      for (int l = g.lanes_lo[n]; l <= g.lanes_hi[n]; l++) want_strb[l] = p.strb[g.flit[n]][l];
      if (w.strb != want_strb) begin
        fail($sformatf("W beat %0d of source %0d seq %0d: strobes %h, expected %h", n, e.src, e.seq,
                       w.strb, want_strb));
      end
      for (int l = 0; l < 16; l++) begin
        if (want_strb[l] && w.data[8*l+:8] != p.data[g.flit[n]][8*l+:8]) begin
          fail($sformatf("W beat %0d of source %0d seq %0d: byte %0d differs", n, e.src, e.seq, l));
          break;
        end
      end
      if (w.last != (n == int'(t.len))) fail($sformatf("W beat %0d: WLAST %0b", n, w.last));
      t.beats++;
      if (w.last || t.beats == int'(t.len) + 1) begin
        t.data_in = 1'b1;
        t.ready_at = latency();
      end
      return t;
    endfunction

    // Read data of a beat goes into the window image the response must carry
    function void record_beat(int x, int n, logic [127:0] data);
      piece_t    p;
      geometry_t g;
      p = pieces[key_of(execs[x].src, execs[x].seq)];
      g = geometry(p.addr, p.len, p.size, p.burst);
      for (int l = g.lanes_lo[n]; l <= g.lanes_hi[n]; l++) begin
        execs[x].rdata[g.flit[n]][8*l+:8] = data[8*l+:8];
      end
    endfunction

    function int pick_txn(bit write);
      int   ready[$];
      txn_t list[$];
      list = write ? wr_txns : rd_txns;
      for (int i = 0; i < list.size(); i++) begin
        bit older_same_id;
        older_same_id = 1'b0;
        for (int j = 0; j < i; j++) if (list[j].id == list[i].id) older_same_id = 1'b1;
        if (older_same_id || held(list[i].exec) || cycle < list[i].ready_at) continue;
        if (write && !list[i].data_in) continue;
        ready.push_back(i);
      end
      if (ready.size() == 0) return -1;
      return ready[$urandom_range(ready.size() - 1)];
    endfunction

    function void check_packet();
      head_t       h;
      logic [31:0] crc;
      int          rows;
      alg_e        alg;
      bit          found;
      tmw_ref_route_pkg::ref_step_t step;
      h = rsp_flits[0].flit.payload;
      rows = rsp_flits.size() - 1;
      alg = rsp_flits[0].ctrl.alg;
      crc = crc_bytes(32'hFFFF_FFFF, h, 16);
      for (int k = 1; k <= rows; k++) crc = crc_bytes(crc, rsp_flits[k].flit.payload, 16);
      if (~crc != rsp_flits[0].flit.check) fail($sformatf("response to %0d seq %0d: CRC wrong", h.dst, h.seq));
      foreach (rsp_flits[k]) begin
        ctrl_t c;
        c = rsp_flits[k].ctrl;
        if (c.vc != VcRsp0 || c.alg != alg || c.poison || c.unreachable) begin
          fail($sformatf("response to %0d seq %0d: control of flit %0d wrong", h.dst, h.seq, k));
        end
        if (c.ftype != ((rows == 0) ? FlitHeadTail : (k == 0) ? FlitHead : (k == rows) ? FlitTail
                        : FlitBody)) begin
          fail($sformatf("response to %0d seq %0d: flit type of flit %0d", h.dst, h.seq, k));
        end
      end
      step = ref_route(int'(h.dst), alg);
      if (step.unreachable || port_e'(step.port) != rsp_flits[0].ctrl.out_port) begin
        fail($sformatf("response to %0d seq %0d on %0d: output port %0d, reference %0d", h.dst,
                       h.seq, alg, rsp_flits[0].ctrl.out_port, step.port));
      end

      found = 1'b0;
      foreach (exp_rsps[i]) begin
        if (exp_rsps[i].head == h && exp_rsps[i].rows == rows && exp_rsps[i].plan[alg]
            && !exp_rsps[i].seen[alg]) begin
          found = 1'b1;
          exp_rsps[i].seen[alg] = 1'b1;
          for (int k = 0; k < rows; k++) begin
            // Bytes that no beat carried must be zero, never stale or unknown
            if (rsp_flits[k+1].flit.payload !== exp_rsps[i].data[k]) begin
              fail($sformatf("read response to %0d seq %0d: data flit %0d is %h, expected %h", h.dst,
                             h.seq, k, rsp_flits[k+1].flit.payload, exp_rsps[i].data[k]));
            end
          end
          if (exp_rsps[i].exec >= 0) complete_exec(exp_rsps[i].exec);
          break;
        end
      end
      if (!found) begin
        fail($sformatf("unexpected response: to %0d seq %0d tag %0d opcode %0d status %0d tick %0d copy %0d attempt %0d rows %0d on %0d",
                       h.dst, h.seq, h.tag, h.opcode, h.status, h.send_tick, h.copy_alg, h.attempt,
                       rows, alg));
      end
    endfunction

    function bit quiet();
      int out;
      out = 0;
      foreach (exp_rsps[i]) if (exp_rsps[i].seen != exp_rsps[i].plan && !exp_rsps[i].may_drop) out++;
      for (int s = 0; s < NumTiles; s++) out += exp_ar[s].size() + exp_aw[s].size();
      return out == 0 && ej_queue[0].size() == 0 && ej_queue[1].size() == 0
          && pending_copies.size() == 0 && wr_txns.size() == 0 && rd_txns.size() == 0;
    endfunction

    function void check_count(string what, int got, int want);
      if (got != want) fail($sformatf("%s: model count %0d, scenario wants %0d", what, got, want));
    endfunction

    function void check_events();
      if (d_crc != m_crc) fail($sformatf("crc_drop events %0d, model %0d", d_crc, m_crc));
      if (strict_drops) begin
        if (d_stale != m_stale - m_late) fail($sformatf("stale_drop events %0d, model %0d", d_stale, m_stale - m_late));
        if (d_late != m_late) fail($sformatf("late_drop events %0d, model %0d", d_late, m_late));
      end else if (d_stale + d_late != m_stale) begin
        fail($sformatf("stale_drop and late_drop events %0d and %0d, model %0d together", d_stale, d_late, m_stale));
      end
      if (d_unexpected != m_unexpected) begin
        fail($sformatf("unexpected_rsp events %0d, model %0d", d_unexpected, m_unexpected));
      end
      if (d_dup != m_dup) fail($sformatf("dup_drop events %0d, model %0d", d_dup, m_dup));
      if (d_nack != m_nack) fail($sformatf("nack events %0d, model %0d", d_nack, m_nack));
      if (d_slverr != m_slverr) fail($sformatf("slverr events %0d, model %0d", d_slverr, m_slverr));
      if (d_nonidem != m_nonidem) fail($sformatf("non_idempotent events %0d, model %0d", d_nonidem, m_nonidem));
      if (d_unreach != m_unreach) fail($sformatf("unreachable events %0d, model %0d", d_unreach, m_unreach));
    endfunction

    // Shorthand for the directed steps: one copy queued now
    function int send(int src, int seq, bit attempt, int base, alg_e alg);
      int id;
      id = make_copy(src, seq, attempt, base, alg, tick);
      send_copy(id);
      return id;
    endfunction

    function int send_sync(int src, int base, alg_e alg);
      int id;
      id = make_sync(src, base, alg, tick);
      send_copy(id);
      return id;
    endfunction

  endclass

  tb_model_c tb;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (!rst_n) tick <= '0;
    else tick <= tick + 1'b1;
    if (cycle > WatchdogCycles) $fatal(1, "FAIL %s: watchdog at cycle %0d", test_name, cycle);
  end

  always @(posedge clk) begin
    flit_bus_t idle;
    int choice[$];
    int v;
    idle = '0;
    choice.delete();
    ej <= idle;
    if (!rst_n) begin
      for (int i = 0; i < 2; i++) begin
        ej_credits[i] = VcDepth;
        ej_returned[i] = ej_sent[i];
      end
    end else begin
      // The router counts its credits through a kill, and a dead router sends nothing
      for (int i = 0; i < 2; i++) begin
        if (ej_credit[i]) begin
          ej_credits[i]++;
          ej_returned[i]++;
          if (ej_credits[i] > VcDepth) tb.fail($sformatf("VC %0d: credit beyond the buffer", i));
        end
      end
      for (int i = 0; i < 2; i++) begin
        if (ej_queue[i].size() != 0 && ej_credits[i] > 0 && !local_dead) choice.push_back(i);
      end
      if (choice.size() != 0 && $urandom_range(99) >= p_inject_idle) begin
        v = choice[$urandom_range(choice.size() - 1)];
        ej <= ej_queue[v].pop_front();
        ej_credits[v]--;
        ej_sent[v]++;
      end
    end

    // Copies the NI has taken out of its buffer
    for (int i = pending_copies.size() - 1; i >= 0; i--) begin
      copy_t c;
      c = copies[pending_copies[i]];
      if (ej_returned[c.vc] >= c.last_flit) begin
        unprocessed[tb.key_of(c.src, c.seq)]--;
        pending_copies.delete(i);
      end
    end
  end

  always @(posedge clk) begin
    tmw_axi_pkg::tgt128_rsp_t next;
    logic b_flag;
    logic r_flag;
    next = axi_rsp;
    b_flag = b_stray;
    r_flag = r_stray;
    if (!rst_n) begin
      next = '0;
      b_flag = 1'b0;
      r_flag = 1'b0;
      wr_txns.delete();
      rd_txns.delete();
      b_busy = 1'b0;
      r_busy = 1'b0;
    end else if (slave_reset) begin
      // The slave forgets everything. A B or R beat already offered stays
      // offered until the NI takes it, as the crossing does.
      wr_txns.delete();
      rd_txns.delete();
      next.ar_ready = 1'b0;
      next.aw_ready = 1'b0;
      next.w_ready = 1'b0;
      if (axi_rsp.b_valid && axi_req.b_ready) begin
        next.b_valid = 1'b0;
        b_busy = 1'b0;
      end
      if (axi_rsp.r_valid && axi_req.r_ready) begin
        next.r_valid = 1'b0;
        r_busy = 1'b0;
      end
      if (!axi_req.b_ready || !axi_req.r_ready) tb.fail("B or R not taken during a slave reset");
    end else begin
      // Request channels
      if (axi_req.ar_valid && axi_rsp.ar_ready) begin
        txn_t t;
        t.exec = tb.take_ax(axi_req.ar, 1'b0);
        t.id = axi_req.ar.id;
        t.len = axi_req.ar.len;
        t.beats = 0;
        t.data_in = 1'b1;
        t.ready_at = tb.latency();
        t.error = '0;
        t.exokay = 1'b1;
        if (t.exec >= 0) rd_txns.push_back(t);
      end
      if (axi_req.aw_valid && axi_rsp.aw_ready) begin
        txn_t t;
        t.exec = tb.take_ax(axi_req.aw, 1'b1);
        t.id = axi_req.aw.id;
        t.len = axi_req.aw.len;
        t.beats = 0;
        t.data_in = 1'b0;
        t.ready_at = 0;
        t.error = '0;
        t.exokay = 1'b1;
        if (t.exec >= 0) wr_txns.push_back(t);
      end
      if (axi_req.w_valid && axi_rsp.w_ready) begin
        int i;
        for (i = 0; i < wr_txns.size(); i++) if (!wr_txns[i].data_in) break;
        if (i == wr_txns.size()) tb.fail("W beat without an AW waiting for data");
        else wr_txns[i] = tb.check_w(wr_txns[i], axi_req.w);
      end
      next.ar_ready = $urandom_range(99) < p_slave_ready;
      next.aw_ready = $urandom_range(99) < p_slave_ready;
      next.w_ready = $urandom_range(99) < p_slave_ready;

      // B
      if (axi_rsp.b_valid && axi_req.b_ready && b_exec < 0) begin
        m_unexpected++;
        b_busy = 1'b0;
        next.b_valid = 1'b0;
      end else if (axi_rsp.b_valid && axi_req.b_ready) begin
        int i;
        for (i = 0; i < wr_txns.size(); i++) if (wr_txns[i].exec == b_exec) break;
        tb.release_exec(b_exec, axi_rsp.b.resp, 1'b0);
        wr_txns.delete(i);
        b_busy = 1'b0;
        next.b_valid = 1'b0;
      end
      if (!b_busy && rogue_b > 0) begin
        rogue_b--;
        b_busy = 1'b1;
        b_exec = -1;
        b_flag = rogue_flagged;
        next.b_valid = 1'b1;
        next.b.id = rogue_id;
        next.b.resp = 2'($urandom_range(3));
      end else if (!b_busy && $urandom_range(99) < p_slave_ready) begin
        int i;
        i = tb.pick_txn(1'b1);
        if (i >= 0) begin
          b_busy = 1'b1;
          b_exec = wr_txns[i].exec;
          b_flag = 1'b0;
          next.b_valid = 1'b1;
          next.b.id = wr_txns[i].id;
          next.b.resp = tb.draw_resp(b_exec);
          execs[b_exec].state = ExecOffered;
        end
      end

      // R, one beat of any ready burst at a time
      if (axi_rsp.r_valid && axi_req.r_ready && r_exec < 0) begin
        m_unexpected++;
        r_busy = 1'b0;
        next.r_valid = 1'b0;
      end else if (axi_rsp.r_valid && axi_req.r_ready) begin
        int i;
        for (i = 0; i < rd_txns.size(); i++) if (rd_txns[i].exec == r_exec) break;
        tb.record_beat(r_exec, rd_txns[i].beats, axi_rsp.r.data);
        if (axi_rsp.r.resp[1] && rd_txns[i].error == '0) rd_txns[i].error = axi_rsp.r.resp;
        rd_txns[i].exokay = rd_txns[i].exokay && axi_rsp.r.resp == RespExOkay;
        rd_txns[i].beats++;
        if (axi_rsp.r.last) begin
          logic [1:0] resp;
          if (rd_txns[i].error != '0) resp = rd_txns[i].error;
          else if (rd_txns[i].exokay) resp = RespExOkay;
          else resp = RespOkay;
          tb.release_exec(r_exec, resp, 1'b0);
          rd_txns.delete(i);
        end
        r_busy = 1'b0;
        next.r_valid = 1'b0;
      end
      if (!r_busy && rogue_r > 0) begin
        rogue_r--;
        r_busy = 1'b1;
        r_exec = -1;
        r_flag = rogue_flagged;
        next.r_valid = 1'b1;
        next.r.id = rogue_id;
        next.r.data = {$urandom(), $urandom(), $urandom(), $urandom()};
        next.r.resp = 2'($urandom_range(3));
        next.r.last = 1'($urandom_range(1));
      end else if (!r_busy && $urandom_range(99) < p_slave_ready) begin
        int i;
        i = tb.pick_txn(1'b0);
        if (i >= 0) begin
          logic [1:0] resp;
          r_busy = 1'b1;
          r_exec = rd_txns[i].exec;
          r_flag = 1'b0;
          resp = tb.draw_resp(r_exec);
          // Errors on single beats, EXOKAY on all of them
          if (resp != RespExOkay && resp != RespOkay && $urandom_range(1) == 0) resp = RespOkay;
          next.r_valid = 1'b1;
          next.r.id = rd_txns[i].id;
          next.r.data = {$urandom(), $urandom(), $urandom(), $urandom()};
          next.r.resp = resp;
          next.r.last = rd_txns[i].beats == int'(rd_txns[i].len);
          if (next.r.last) execs[r_exec].state = ExecOffered;
        end
      end
    end
    axi_rsp <= next;
    b_stray <= b_flag;
    r_stray <= r_flag;
  end

  // The router's local VC takes a flit only while the router is alive. It
  // keeps its flits through a kill and returns a credit for each, and a kill
  // closes an open packet with a poisoned tail in the spare slot of the VC.
  always @(posedge clk) begin
    inj_credit <= 2'b00;
    if (!rst_n) begin
      rsp_flits.delete();
      credit_due.delete();
      sink_held = 0;
      sink_dead_q = 1'b0;
      inj_ready <= 1'b0;
    end else begin
      if (local_dead && !sink_dead_q && rsp_flits.size() != 0) begin
        credit_due.push_back(cycle + 1 + longint'($urandom_range(5)));
        sink_held++;
        sink_tails++;
        if (sink_held > VcDepth + 1) tb.fail("no slot left for the tail of a cut response packet");
      end
      if (local_dead) rsp_flits.delete();
      sink_dead_q = local_dead;
      if (inj.ctrl.valid && inj_ready && !local_dead) begin
        rsp_flits.push_back(inj);
        credit_due.push_back(cycle + 1 + longint'($urandom_range(5)));
        sink_held++;
        if (sink_held > VcDepth) tb.fail("response flit sent without a credit");
        if (is_tail(inj.ctrl.ftype)) begin
          head_t h;
          h = rsp_flits[0].flit.payload;
          rsp_order.push_back(tb.key_of(int'(h.dst), int'(h.seq)));
          tb.check_packet();
          rsp_flits.delete();
        end
      end
      if (credit_due.size() != 0 && credit_due[0] <= cycle && cycle >= sink_hold_until) begin
        void'(credit_due.pop_front());
        inj_credit <= 2'b01;
        sink_held--;
      end
      inj_ready <= !sink_block && $urandom_range(99) < p_sink_ready;
    end
  end

  // EVENTS
  always @(posedge clk) begin
    if (rst_n) begin
      d_crc += int'(events.crc_drop) + int'(events.second[NiCrcDrop]);
      d_stale += int'(events.stale_drop) + int'(events.second[NiStaleDrop]);
      d_late += int'(events.late_drop) + int'(events.second[NiLateDrop]);
      d_dup += int'(events.dup_drop) + int'(events.second[NiDupDrop]);
      d_nack += int'(events.nack) + int'(events.second[NiNack]);
      d_slverr += int'(events.slverr) + int'(events.second[NiSlverr]);
      d_nonidem += int'(events.non_idempotent) + int'(events.second[NiNonIdempotent]);
      d_unreach += int'(events.unreachable) + int'(events.second[NiUnreachable]);
      d_unexpected += int'(events.unexpected_rsp) + int'(events.second[NiUnexpectedRsp]);
      crc_pairs += int'(events.second[NiCrcDrop]);
      unexpected_pairs += int'(events.second[NiUnexpectedRsp]);
      if (events.timeout || events.resend || events.decerr) tb.fail("initiator event from the target NI");
      if (events.second[NiTimeout] || events.second[NiResend] || events.second[NiDecerr]) begin
        tb.fail("initiator event from the target NI");
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n && ej.ctrl.valid && is_head(ej.ctrl.ftype) && is_tail(ej.ctrl.ftype)) begin
      head_t h;
      h = ej.flit.payload;
      ej_read_at[tb.key_of(int'(h.src), int'(h.seq))] = cycle;
    end
    if (rst_n && axi_req.ar_valid && !ar_stalled) begin
      int key;
      key = tb.key_of(int'(axi_req.ar.addr[29:26]), int'(axi_req.ar.addr[25:13]));
      if (ej_read_at.exists(key)) begin
        ar_latency_checked++;
        ar_latency_last = int'(cycle - ej_read_at[key]);
        if (ar_latency_last > ar_latency_worst) ar_latency_worst = ar_latency_last;
        ej_read_at.delete(key);
      end
    end
    ar_stalled = axi_req.ar_valid && !axi_rsp.ar_ready;
  end

  // TEST STEPS
  // Steps run on the falling edge, after every clocked part of the
  // testbench has moved, so the model sees a settled state.
  task automatic wait_cycles(int n);
    repeat (n) @(negedge clk);
  endtask

  task automatic drain(int limit);
    int n;
    n = 0;
    while (!tb.quiet() && n < limit) begin
      @(negedge clk);
      n++;
    end
    wait_cycles(20);
    for (int v = 0; v < 2; v++) begin
      if (!local_dead && ej_queue[v].size() == 0 && ej_credits[v] != VcDepth) begin
        tb.fail($sformatf("VC %0d: %0d of %0d credits back when idle", v, ej_credits[v], VcDepth));
      end
    end
    if (!tb.quiet()) begin
      foreach (exp_rsps[i]) begin
        if (exp_rsps[i].seen != exp_rsps[i].plan && !exp_rsps[i].may_drop) begin
          tb.fail($sformatf("missing response to %0d seq %0d opcode %0d status %0d tick %0d (seen %b of %b)",
                         exp_rsps[i].head.dst, exp_rsps[i].head.seq, exp_rsps[i].head.opcode,
                         exp_rsps[i].head.status, exp_rsps[i].head.send_tick, exp_rsps[i].seen,
                         exp_rsps[i].plan));
        end
      end
      for (int s = 0; s < NumTiles; s++) begin
        if (exp_ar[s].size() + exp_aw[s].size() != 0) begin
          tb.fail($sformatf("source %0d: %0d AR and %0d AW never issued", s, exp_ar[s].size(),
                         exp_aw[s].size()));
        end
      end
      tb.fail($sformatf("not quiet after %0d cycles: %0d copies in the NI, %0d+%0d at the slave",
                     limit, pending_copies.size(), wr_txns.size(), rd_txns.size()));
    end
  endtask

  task automatic wait_processed();
    int n;
    n = 0;
    while ((pending_copies.size() != 0 || ej_queue[0].size() != 0 || ej_queue[1].size() != 0)
           && n < 5000) begin
      @(negedge clk);
      n++;
    end
    if (n == 5000) tb.fail("copies not taken by the NI");
  endtask

  task automatic wait_issued(int x);
    int n;
    n = 0;
    while (execs[x].state == ExecQueued && n < 5000) begin
      @(negedge clk);
      n++;
    end
    if (n == 5000) tb.fail($sformatf("execution %0d never issued", x));
  endtask

  task automatic wait_done(int x);
    int n;
    n = 0;
    while (execs[x].state != ExecDone && n < 20000) begin
      @(negedge clk);
      n++;
    end
    if (n == 20000) tb.fail($sformatf("execution %0d of seq %0d never answered", x, execs[x].seq));
  endtask

  `include "tb_tgt_tests.svh"

  // MAIN
  initial begin
    int seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("test=%s", test_name)) test_name = "basic";
    void'($urandom(seed));
    tb = new();
    errors = 0;
    cycle = 0;
    ar_latency_last = -1;
    rst_n = 1'b0;
    slave_reset = 1'b0;
    local_dead = 1'b0;
    hold_next = 1'b0;
    force_resp_next = -1;
    strict_drops = 1'b0;
    rogue_b = 0;
    rogue_r = 0;
    rogue_id = '0;
    rogue_flagged = 1'b0;
    p_inject_idle = 10;
    p_slave_ready = 75;
    max_latency = 30;
    p_long_latency = 0;
    p_sink_ready = 85;
    sink_block = 1'b0;
    for (int p = 0; p < NumDirs; p++) dr[p] = edge_distance(tile_coord(Tile), port_e'(p));
    ctrl = '0;
    ctrl.timeout = TimeoutW'(DefaultLifetime);
    for (int s = 0; s < NumTiles; s++) begin
      expected_seq[s] = 0;
      for (int i = 0; i < WinSize; i++) window[s][i] = '{default: 0};
    end
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    @(negedge clk);

    run_test(test_name);
    drain(100000);
    tb.check_events();
    $display("%s %s: %0d copies, %0d executions, %0d responses, AR latency %0d (%0d reads timed)",
             TopName, test_name, copies.size(), execs.size(), exp_rsps.size(), ar_latency_worst,
             ar_latency_checked);
    $display("  events crc %0d stale %0d late %0d (answer span %0d) dup %0d nack %0d slverr %0d non-idempotent %0d unreachable %0d",
             d_crc, d_stale, d_late, m_answer_late, d_dup, d_nack, d_slverr, d_nonidem, d_unreach);
    if (errors == 0) $display("PASS %s", TopName);
    else $display("FAIL %s: %0d errors", TopName, errors);
    $finish;
  end

endmodule
