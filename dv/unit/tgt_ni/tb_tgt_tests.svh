// Scenarios of the target NI unit test, included into tb_tgt_ni.

localparam logic [1:0] TbFixed = 2'b00;
localparam logic [1:0] TbIncr = 2'b01;
localparam logic [1:0] TbWrap = 2'b10;
localparam int RspQueueDepth = 4;  // response queue of the target NI (Target NI note)
localparam int CplBacklog = 4;     // finished reads that make a completion wait in W

task automatic negedges(int n);
  repeat (n) @(negedge clk);
endtask

function automatic int exec_of(int src, int seq);
  return latest_exec[tb.key_of(src, seq)];
endfunction

// Flits pushed straight onto a VC with no model behind them
function automatic void raw_flit(int vc, flit_bus_t f);
  ej_queue[vc].push_back(f);
  ej_queued[vc]++;
endfunction

// BASIC: one of each piece shape at idle, AR one cycle after the request
task automatic test_basic();
  int s;
  s = 3;
  p_inject_idle = 0;
  p_slave_ready = 100;
  tb.define_piece(s, 0, 1'b0, TbIncr, 3'd4, 3, 0, 1'b0);
  void'(tb.send(s, 0, 1'b0, 0, AlgXy));
  drain(2000);
  if (ar_latency_last != 1) tb.fail($sformatf("AR %0d cycles after the read request at idle", ar_latency_last));

  tb.define_piece(s, 1, 1'b1, TbIncr, 3'd4, 1, 16, 1'b0);
  void'(tb.send(s, 1, 1'b0, 0, AlgXy));
  tb.define_piece(s, 2, 1'b0, TbIncr, 3'd4, 1, 32, 1'b1);       // critical, both paths
  void'(tb.send(s, 2, 1'b0, 0, AlgYx));
  tb.define_piece(s, 3, 1'b0, TbIncr, 3'd2, 13, 4, 1'b0);       // narrow beats merged in rows
  void'(tb.send(s, 3, 1'b0, 0, AlgXy));
  tb.define_piece(s, 4, 1'b1, TbFixed, 3'd3, 2, 8, 1'b0);
  void'(tb.send(s, 4, 1'b0, 0, AlgXy));
  tb.define_piece(s, 5, 1'b0, TbWrap, 3'd4, 3, 32, 1'b0);
  void'(tb.send(s, 5, 1'b0, 0, AlgXy));
  tb.define_piece(s, 6, 1'b0, TbWrap, 3'd2, 7, 8, 1'b0);        // comes back to its first row
  void'(tb.send(s, 6, 1'b0, 0, AlgYx));
  tb.define_piece(s, 7, 1'b1, TbIncr, 3'd0, 20, 5, 1'b0);
  void'(tb.send(s, 7, 1'b0, 0, AlgXy));
  tb.define_piece(s, 8, 1'b1, TbWrap, 3'd3, 7, 16, 1'b1);
  void'(tb.send(s, 8, 1'b0, 0, AlgXy));
  tb.define_piece(s, 9, 1'b0, TbFixed, 3'd1, 3, 6, 1'b0);
  void'(tb.send(s, 9, 1'b0, 0, AlgXy));
  drain(5000);
  tb.check_count("executions", execs.size(), 10);
endtask

// WINDOW: each row of the arriving copy table on one source
task automatic test_window();
  int s;
  int id;
  int x41;
  int x73;
  s = 2;
  tb.define_piece(s, 0, 1'b1, TbIncr, 3'd4, 3, 0, 1'b1);
  void'(tb.send(s, 0, 1'b0, 0, AlgXy));
  drain(3000);
  void'(tb.send(s, 0, 1'b0, 0, AlgYx));                        // second copy
  tb.check_count("second copy dropped", m_dup, 1);

  tb.define_piece(s, 1, 1'b0, TbIncr, 3'd4, 0, 0, 1'b0);
  tb.define_piece(s, 2, 1'b1, TbIncr, 3'd4, 0, 48, 1'b0);
  void'(tb.send(s, 2, 1'b0, 1, AlgXy));                        // early
  tb.check_count("early NACK", m_nack, 1);
  void'(tb.send(s, 1, 1'b0, 0, AlgXy));
  void'(tb.send(s, 2, 1'b0, 1, AlgXy));                        // sent again, now next
  drain(3000);
  tb.check_count("executions", execs.size(), 3);

  tb.define_piece(s, 3, 1'b1, TbIncr, 3'd4, 2, 0, 1'b0);
  id = tb.make_copy(s, 3, 1'b0, 0, AlgXy, tick);
  copies[id].poison = 2;                                    // next, poisoned
  tb.send_copy(id);
  tb.check_count("NACK lost", m_nack, 2);
  void'(tb.send(s, 3, 1'b1, 0, AlgYx));                        // clean resend executes
  drain(3000);
  tb.check_count("executions", execs.size(), 4);

  id = tb.make_copy(s, 0, 1'b1, 4, AlgXy, tick);
  copies[id].poison = 3;                                    // poisoned, executed: the cache answers
  tb.send_copy(id);
  drain(3000);
  tb.check_count("no NACK for an executed sequence number", m_nack, 2);

  tb.define_piece(s, 4, 1'b0, TbIncr, 3'd4, 0, 16, 1'b0);
  id = tb.make_copy(s, 4, 1'b0, 0, AlgXy, tick);
  copies[id].corrupt = 1'b1;
  tb.send_copy(id);
  id = tb.make_copy(s, 4, 1'b0, 0, AlgXy, tick);
  copies[id].head.instance_id = Instance ^ 2'd1;
  tb.send_copy(id);
  id = tb.make_copy(s, 4, 1'b0, 0, AlgXy, tick);
  copies[id].head.dst = Tile ^ tile_t'(1);
  tb.send_copy(id);
  id = tb.make_copy(s, 4, 1'b0, 0, AlgXy, tick);
  copies[id].poison = 0;
  tb.send_copy(id);
  tb.check_count("CRC drops", m_crc, 4);
  void'(tb.make_copy(s, 4, 1'b0, 0, AlgXy, tick - TickW'(ctrl.timeout) - 16'd7));
  tb.send_copy(copies.size() - 1);
  tb.define_piece(s, SeqMod - 36, 1'b0, TbIncr, 3'd4, 0, 0, 1'b0);
  void'(tb.send(s, SeqMod - 36, 1'b1, 0, AlgXy));              // older than the window
  tb.check_count("stale drops", m_stale, 2);

  tb.define_piece(s, 10, 1'b0, TbIncr, 3'd4, 0, 0, 1'b0);
  void'(tb.send(s, 10, 1'b0, 2, AlgXy));                       // base moves expected to 8, early
  tb.check_count("early after the base", m_nack, 3);
  tb.define_piece(s, 5, 1'b1, TbIncr, 3'd4, 0, 0, 1'b0);
  void'(tb.send(s, 5, 1'b1, 0, AlgXy));                        // skipped, never executed
  tb.check_count("window entry not executed", m_stale, 3);
  tb.define_piece(s, 8, 1'b1, TbIncr, 3'd4, 1, 0, 1'b0);
  tb.define_piece(s, 9, 1'b0, TbIncr, 3'd3, 5, 8, 1'b0);
  void'(tb.send(s, 8, 1'b0, 0, AlgXy));
  void'(tb.send(s, 9, 1'b0, 1, AlgYx));
  void'(tb.send(s, 10, 1'b0, 2, AlgXy));
  drain(3000);
  tb.check_count("executions", execs.size(), 7);

  // Boundaries of the window and of the lifetime. Expected moves to 40 with
  // seq 8 still in its entry, so a resend of 8 sits on the oldest window
  // position. At idle a single-flit copy queued now is checked by F one tick
  // later.
  p_inject_idle = 0;
  tb.define_piece(s, 42, 1'b0, TbIncr, 3'd4, 0, 0, 1'b0);
  void'(tb.send(s, 42, 1'b0, 2, AlgXy));                    // early, moves expected to 40
  void'(tb.send(s, 8, 1'b1, 0, AlgXy));                     // d = -32: answered from the cache
  tb.define_piece(s, 7, 1'b1, TbIncr, 3'd4, 0, 0, 1'b0);
  void'(tb.send(s, 7, 1'b1, 0, AlgXy));                     // d = -33: stale
  wait_processed();
  tb.check_count("window floor", m_stale, 4);
  tb.define_piece(s, 40, 1'b0, TbIncr, 3'd4, 0, 0, 1'b0);
  tb.define_piece(s, 41, 1'b0, TbIncr, 3'd4, 0, 0, 1'b0);
  void'(tb.make_copy(s, 40, 1'b0, 0, AlgXy, tick + 16'd2 - TickW'(ctrl.timeout)));
  tb.send_copy(copies.size() - 1);                          // one tick short of the lifetime
  wait_processed();
  void'(tb.make_copy(s, 41, 1'b0, 0, AlgXy, tick + 16'd1 - TickW'(ctrl.timeout)));
  copies[copies.size() - 1].expire = 1'b1;                  // exactly the lifetime
  tb.send_copy(copies.size() - 1);
  wait_processed();
  drain(3000);
  tb.check_count("lifetime edge", m_stale, 5);
  tb.check_count("executions", execs.size(), 8);
  p_inject_idle = 10;

  // A data flit outside a packet, a packet with five data flits, and a head
  // that arrives inside a packet
  begin
    flit_bus_t f;
    f = '0;
    f.ctrl.valid = 1'b1;
    f.ctrl.vc = VcReq1;
    f.ctrl.ftype = FlitBody;
    raw_flit(1, f);
    f.ctrl.ftype = FlitHead;
    f.flit.payload = copies[0].head;
    raw_flit(1, f);
    f.ctrl.ftype = FlitBody;
    repeat (5) raw_flit(1, f);
    f.ctrl.ftype = FlitTail;
    raw_flit(1, f);
    f.ctrl.ftype = FlitHead;                                // a head that cuts an open packet
    raw_flit(1, f);
    f.ctrl.ftype = FlitBody;
    raw_flit(1, f);
    f.ctrl.ftype = FlitHeadTail;
    raw_flit(1, f);
    m_crc += 4;
    drain(3000);
  end

  // A copy ejected on its way for lack of a route gets NACK unreachable
  tb.define_piece(5, 0, 1'b1, TbIncr, 3'd4, 0, 0, 1'b0);
  id = tb.make_copy(5, 0, 1'b0, 0, AlgYx, tick);
  copies[id].head.dst = tile_t'(0);
  copies[id].unreachable = 1'b1;
  tb.send_copy(id);
  drain(3000);
  tb.check_count("unreachable", m_unreach, 1);

  // A pending entry taken over by a newer sequence number keeps its new owner
  tb.define_piece(s, 41, 1'b1, TbIncr, 3'd4, 0, 0, 1'b0);
  tb.define_piece(s, 73, 1'b1, TbIncr, 3'd4, 1, 0, 1'b0);
  hold_next = 1'b1;
  void'(tb.send(s, 41, 1'b0, 0, AlgXy));
  x41 = exec_of(s, 41);
  void'(tb.send(s, 73, 1'b0, 0, AlgXy));                    // same entry as 41
  x73 = exec_of(s, 73);
  hold_next = 1'b0;
  wait_issued(x73);
  negedges(50);
  execs[x41].hold = 1'b0;
  wait_done(x41);
  void'(tb.send(s, 73, 1'b1, 0, AlgYx));                    // must find 73 pending
  wait_processed();
  negedges(20);
  if (!execs[x73].parked) tb.fail("resend of 73 not parked");
  execs[x73].hold = 1'b0;
  drain(3000);
endtask

// DR-4: resends while the slave still holds the answer
task automatic test_dr4();
  int s;
  int x;
  s = 4;
  ctrl.timeout = TimeoutW'(300);
  for (int seq = 0; seq < 2; seq++) begin
    tb.define_piece(s, seq, 1'b1, TbIncr, 3'd4, 3, 0, 1'b0);
    hold_next = 1'b1;
    force_resp_next = (seq == 0) ? int'(RespOkay) : int'(RespSlvErr);
    void'(tb.send(s, seq, 1'b0, 0, AlgXy));
    hold_next = 1'b0;
    force_resp_next = -1;
    x = exec_of(s, seq);
    wait_issued(x);
    negedges(400);                                          // past the timeout
    void'(tb.send(s, seq, 1'b1, 0, AlgYx));
    wait_processed();
    negedges(100);
    if (!execs[x].parked) tb.fail($sformatf("resend of write %0d not parked", seq));
    execs[x].hold = 1'b0;
    wait_done(x);
    negedges(20);
    void'(tb.send(s, seq, 1'b1, 0, AlgXy));                    // answered from the cache
    drain(3000);
    if (aw_count[tb.key_of(s, seq)] != 1) tb.fail($sformatf("write %0d executed %0d times", seq, aw_count[tb.key_of(s, seq)]));
  end

  tb.define_piece(s, 2, 1'b0, TbIncr, 3'd4, 3, 0, 1'b0);
  hold_next = 1'b1;
  void'(tb.send(s, 2, 1'b0, 0, AlgXy));
  hold_next = 1'b0;
  x = exec_of(s, 2);
  wait_issued(x);
  negedges(400);
  void'(tb.send(s, 2, 1'b1, 0, AlgYx));
  wait_processed();
  negedges(100);
  if (!execs[x].parked) tb.fail("resend of the read not parked");
  execs[x].hold = 1'b0;
  wait_done(x);
  negedges(20);
  void'(tb.send(s, 2, 1'b1, 0, AlgXy));                        // executed again, or refused
  drain(3000);
  tb.check_count("executions", execs.size(), NonIdempotent ? 3 : 4);
  tb.check_count("non-idempotent refusals", m_nonidem, NonIdempotent ? 1 : 0);
endtask

// A copy held at the head of F must still expire
task automatic test_stall_expiry();
  int lifetime;
  int seq;
  lifetime = 400;
  ctrl.timeout = TimeoutW'(lifetime);
  sink_block = 1'b1;

  // NACKs fill the response path until W holds one; the DUT is only looked
  // into to end this loop
  seq = 1;
  while (!(u_dut.u_filter.w_valid_q && u_dut.u_filter.w_hold) && seq < 30) begin
    tb.define_piece(2, seq, 1'b0, TbIncr, 3'd4, 0, 0, 1'b0);
    void'(tb.send(2, seq, 1'b0, seq, AlgXy));                  // early, each one a NACK
    wait_processed();
    negedges(20);
    seq++;
  end
  if (seq == 30) tb.fail("W never held");

  tb.define_piece(3, 0, 1'b0, TbIncr, 3'd4, 0, 0, 1'b0);
  void'(tb.make_copy(3, 0, 1'b0, 0, AlgXy, tick - TickW'(lifetime - 60)));
  copies[copies.size() - 1].expire = 1'b1;
  tb.send_copy(copies.size() - 1);
  negedges(300);
  if (d_stale != 1) tb.fail("the copy at the head of F did not expire while F stalled");
  sink_block = 1'b0;
  drain(5000);
endtask

// Slave reset: every request at the slave and every one that arrives is answered SLVERR
task automatic test_slave_reset();
  int xs[$];
  int x;
  for (int seq = 0; seq < 3; seq++) begin
    tb.define_piece(6, seq, seq != 1, TbIncr, 3'd4, 2, 0, seq == 2);
    tb.define_piece(7, seq, seq == 1, TbIncr, 3'd3, 5, 8, 1'b0);
  end
  hold_next = 1'b1;
  for (int seq = 0; seq < 3; seq++) begin
    void'(tb.send(6, seq, 1'b0, 0, AlgXy));
    xs.push_back(exec_of(6, seq));
    void'(tb.send(7, seq, 1'b0, 0, AlgYx));
    xs.push_back(exec_of(7, seq));
  end
  hold_next = 1'b0;
  foreach (xs[i]) wait_issued(xs[i]);
  negedges(50);

  // The reset comes while the B of the first write is on the bus
  execs[xs[0]].hold = 1'b0;
  while (execs[xs[0]].state != ExecOffered) negedges(1);
  slave_reset = 1'b1;
  foreach (xs[i]) begin
    tb.release_exec(xs[i], RespSlvErr, 1'b1);
    m_slverr++;
  end
  negedges(10);
  tb.define_piece(6, 3, 1'b1, TbIncr, 3'd4, 0, 0, 1'b0);
  tb.define_piece(7, 3, 1'b0, TbIncr, 3'd4, 0, 0, 1'b1);
  void'(tb.send(6, 3, 1'b0, 0, AlgXy));                        // arrives during the reset
  void'(tb.send(7, 3, 1'b0, 0, AlgXy));
  wait_processed();
  foreach (xs[i]) wait_done(xs[i]);
  negedges(20);
  void'(tb.send(6, 0, 1'b1, 0, AlgXy));                        // resend of a write answered SLVERR
  wait_processed();
  negedges(20);
  tb.define_piece(6, 4, 1'b0, TbIncr, 3'd4, 3, 0, 1'b0);
  tb.define_piece(7, 4, 1'b1, TbIncr, 3'd4, 3, 0, 1'b0);
  p_inject_idle = 0;
  slave_reset = 1'b0;
  void'(tb.send(6, 4, 1'b0, 0, AlgXy));                        // first cycle after the reset
  void'(tb.send(7, 4, 1'b0, 0, AlgXy));
  drain(5000);
  tb.check_count("executions", execs.size(), 8);

  // A one-cycle slave reset in the cycle after an allocation, when the table
  // takes the entry: the request never leaves, and its entry must still end
  // in SLVERR. The DUT's allocation strobe is looked at only to time the
  // reset.
  tb.define_piece(9, 0, 1'b0, TbIncr, 3'd4, 3, 0, 1'b1);
  void'(tb.send(9, 0, 1'b0, 0, AlgXy));
  x = exec_of(9, 0);
  while (!u_dut.alloc) negedges(1);
  negedges(1);
  slave_reset = 1'b1;
  void'(exp_ar[9].pop_front());
  tb.release_exec(x, RespSlvErr, 1'b1);
  m_slverr++;
  negedges(1);
  slave_reset = 1'b0;
  drain(5000);
  tb.check_count("executions", execs.size(), 9);
endtask

// Local router dead: nothing is injected, a cut packet is thrown away
task automatic test_local_dead();
  int s;
  int x;
  flit_bus_t f;
  s = 8;
  p_inject_idle = 0;
  tb.define_piece(s, 0, 1'b1, TbIncr, 3'd4, 3, 0, 1'b0);
  hold_next = 1'b1;
  void'(tb.send(s, 0, 1'b0, 0, AlgXy));
  hold_next = 1'b0;
  x = exec_of(s, 0);
  wait_issued(x);
  negedges(50);

  // Head and one data flit of a packet, then the router dies
  f = '0;
  f.ctrl.valid = 1'b1;
  f.ctrl.vc = VcReq0;
  f.ctrl.ftype = FlitHead;
  f.flit.payload = '1;
  raw_flit(0, f);
  f.ctrl.ftype = FlitBody;
  raw_flit(0, f);
  negedges(5);
  local_dead = 1'b1;
  m_crc++;                                                  // the cut packet
  negedges(5);
  execs[x].hold = 1'b0;                                     // its response has no way out
  negedges(200);
  local_dead = 1'b0;
  negedges(5);
  void'(tb.send(s, 0, 1'b1, 0, AlgYx));                        // resend: answered from the cache
  tb.define_piece(s, 1, 1'b0, TbIncr, 3'd4, 3, 0, 1'b1);
  void'(tb.send(s, 1, 1'b0, 0, AlgXy));
  drain(5000);
  tb.check_count("responses dropped", m_unreach, 1);
endtask

// Response paths with dead links around the target
task automatic test_route();
  int next_seq[NumTiles];
  for (int t = 0; t < NumTiles; t++) next_seq[t] = 0;
  for (int map = 0; map < 4; map++) begin
    for (int p = 0; p < NumDirs; p++) dr[p] = edge_distance(tile_coord(Tile), port_e'(p));
    if (map == 1) dr[PortE] = '0;
    if (map == 2) dr[PortN] = '0;
    if (map == 3) dr = '0;
    for (int src = 0; src < NumTiles; src += 3) begin
      for (int a = 0; a < 2; a++) begin
        int seq;
        seq = next_seq[src];
        next_seq[src]++;
        tb.define_piece(src, seq, a == 1, TbIncr, 3'd4, 1, 0, src % 2 == 0);
        void'(tb.send(src, seq, 1'b0, 0, alg_e'(a)));
        tb.define_piece(src, seq + 2, 1'b0, TbIncr, 3'd4, 0, 0, 1'b0);
        void'(tb.send(src, seq + 2, 1'b0, 1, alg_e'(a)));    // early: a NACK
      end
      drain(3000);
    end
  end
  for (int p = 0; p < NumDirs; p++) dr[p] = edge_distance(tile_coord(Tile), port_e'(p));
endtask

// NARROW: bytes of a read response that no beat carries are zero. Each
// narrow or unaligned read follows a full 64-byte read that leaves data in
// the assembly rows it reuses, and the slave drives every lane of a beat.
typedef struct {
  logic [1:0] burst;
  logic [2:0] size;
  int         len;
  int         offset;
} shape_t;

task automatic test_narrow();
  int     s;
  int     seq;
  shape_t shapes[$];
  s = 9;
  seq = 0;
  shapes = '{
      '{TbIncr, 3'd0, 2, 13},   // bytes 13 to 15 of the first row
      '{TbIncr, 3'd1, 4, 7},    // unaligned halfword start
      '{TbIncr, 3'd2, 5, 30},   // unaligned word start, into the next row
      '{TbIncr, 3'd3, 1, 52},   // unaligned doubleword start in the last row
      '{TbIncr, 3'd4, 1, 40},   // full-width beats from the middle of a row
      '{TbIncr, 3'd2, 0, 20},   // one narrow beat
      '{TbIncr, 3'd0, 39, 17},  // byte beats over three rows
      '{TbFixed, 3'd2, 3, 6},   // the same unaligned lanes four times
      '{TbFixed, 3'd0, 1, 33},
      '{TbFixed, 3'd4, 2, 0},
      '{TbWrap, 3'd2, 7, 12},   // comes back to its first row
      '{TbWrap, 3'd3, 1, 8},    // both beats in one row
      '{TbWrap, 3'd1, 15, 6}
  };
  foreach (shapes[i]) begin
    for (int critical = 0; critical < 2; critical++) begin
      tb.define_piece(s, seq, 1'b0, TbIncr, 3'd4, 3, 0, 1'b0);
      void'(tb.send(s, seq, 1'b0, 0, AlgXy));
      drain(3000);
      seq++;
      tb.define_piece(s, seq, 1'b0, shapes[i].burst, shapes[i].size, shapes[i].len,
                      shapes[i].offset, critical == 1);
      void'(tb.send(s, seq, 1'b0, 0, AlgYx));
      drain(3000);
      seq++;
    end
  end
  tb.check_count("executions", execs.size(), 4 * shapes.size());
endtask

// RANDOM: traffic of several sources with every kind of copy
task automatic test_random();
  int count;
  int sources[$];
  int next_seq[NumTiles];
  int oldest[NumTiles];
  sources = '{0, 1, 2, 5, 6, 9, 12, 15};
  if (!$value$plusargs("copies=%d", count)) count = 2500;
  p_long_latency = 5;
  max_latency = 40;
  p_slave_ready = 70;
  p_sink_ready = 80;
  for (int s = 0; s < NumTiles; s++) begin
    next_seq[s] = 0;
    oldest[s] = 0;
  end

  for (int n = 0; n < count; n++) begin
    int src;
    int seq;
    int r;
    int id;
    int base;
    alg_e alg;
    @(negedge clk);
    while (ej_queue[0].size() + ej_queue[1].size() > 16) @(negedge clk);
    src = sources[$urandom_range(sources.size() - 1)];
    r = $urandom_range(99);
    alg = alg_e'(1'($urandom_range(1)));
    // New pieces wait while many sent ones are early, as the initiator's
    // early re-sends would hold it back
    if (r < 40 && next_seq[src] - expected_seq[src] > 6 && expected_seq[src] >= oldest[src]) r = 50;
    if (r < 40 || next_seq[src] == oldest[src]) begin
      // New piece, with its second copy when critical
      seq = next_seq[src];
      next_seq[src]++;
      if (!pieces.exists(tb.key_of(src, seq))) tb.random_piece(src, seq, 1'($urandom_range(1)));
      base = seq - oldest[src];
      void'(tb.send(src, seq, 1'b0, base, alg));
      if (pieces[tb.key_of(src, seq)].critical) void'(tb.send(src, seq, 1'b0, base, flip(alg)));
      if (next_seq[src] - oldest[src] > 24) oldest[src]++;
      continue;
    end
    if (r < 55) begin
      // The initiator sends its oldest open piece again, as after an early NACK
      seq = (expected_seq[src] > oldest[src]) ? expected_seq[src] : oldest[src];
      if (seq >= next_seq[src] || !tb.may_send(src, seq)) continue;
      void'(tb.send(src, seq, 1'b0, seq - oldest[src], alg));
      continue;
    end
    seq = oldest[src] + $urandom_range(next_seq[src] - oldest[src] - 1);
    base = seq - oldest[src];
    if (r < 84 && !tb.may_send(src, seq)) continue;
    if (r < 67) begin
      void'(tb.send(src, seq, 1'b1, base, alg));               // resend
    end else if (r < 71) begin
      void'(tb.send(src, seq, 1'b0, base, alg));               // another first-attempt copy
    end else if (r < 75) begin
      id = tb.make_copy(src, seq, 1'($urandom_range(1)), base, alg, tick);
      copies[id].poison = pieces[tb.key_of(src, seq)].write ? 1 + $urandom_range(pieces[tb.key_of(src, seq)].rows - 1) : 0;
      tb.send_copy(id);
    end else if (r < 78) begin
      id = tb.make_copy(src, seq, 1'($urandom_range(1)), base, alg, tick);
      case ($urandom_range(2))
        0: copies[id].corrupt = 1'b1;
        1: copies[id].head.instance_id = Instance ^ 2'd1;
        default: copies[id].head.dst = Tile ^ tile_t'(1 + $urandom_range(14));
      endcase
      tb.send_copy(id);
    end else if (r < 80) begin
      id = tb.make_copy(src, seq, 1'($urandom_range(1)), base, alg,
                     tick - TickW'(ctrl.timeout) - TickW'($urandom_range(500)));
      tb.send_copy(id);
    end else if (r < 82) begin
      id = tb.make_copy(src, seq, 1'($urandom_range(1)), base, alg, tick);
      copies[id].unreachable = 1'b1;
      copies[id].head.dst = Tile ^ tile_t'(1 + $urandom_range(14));
      tb.send_copy(id);
    end else if (r < 84) begin
      seq = seq_add(oldest[src], -40 - $urandom_range(200));
      if (!pieces.exists(tb.key_of(src, seq))) tb.random_piece(src, seq, 1'($urandom_range(1)));
      if (tb.may_send(src, seq)) void'(tb.send(src, seq, 1'b1, 0, alg));
    end else if (r < 90) begin
      // Early copy of a sequence number not drawn yet
      seq = next_seq[src] + 1 + $urandom_range(2);
      if (!pieces.exists(tb.key_of(src, seq))) tb.random_piece(src, seq, 1'($urandom_range(1)));
      if (seq - oldest[src] < 32) void'(tb.send(src, seq, 1'b0, seq - oldest[src], alg));
    end else if (r < 94) begin
      // The initiator gives up on its oldest open piece, often one not executed
      if (expected_seq[src] >= oldest[src] && expected_seq[src] < next_seq[src]) begin
        oldest[src] = expected_seq[src] + 1;
      end else if (oldest[src] < next_seq[src]) begin
        oldest[src]++;
      end
    end else if (r < 95) begin
      // A first send lost on its way, given up on later
      seq = next_seq[src];
      next_seq[src]++;
      if (!pieces.exists(tb.key_of(src, seq))) tb.random_piece(src, seq, 1'($urandom_range(1)));
    end else if (r < 97) begin
      // A sync naming the oldest open sequence number, as under the cap
      void'(tb.send_sync(src, oldest[src], alg));
    end else begin
      negedges($urandom_range(20));
    end
  end
  drain(200000);
endtask

// PROTOCOL CASES
// Directed forms of the target side of the model counterexamples

function automatic void set_axi_id(int src, int seq, int axi_id);
  piece_t p;
  p = pieces[tb.key_of(src, seq)];
  p.axi_id = IdW'(axi_id);
  pieces[tb.key_of(src, seq)] = p;
endfunction

// A write held at the slave for a whole sequence lap completes after a newer
// write of the same sequence number has taken its window entry. The late
// completion must leave the newer entry pending, so the newer write's resend
// is parked and answered with its own status.
task automatic test_completion_after_lap();
  int s;
  int x0;
  int x1;
  int id_held;
  s = 0;
  id_held = 5;
  p_slave_ready = 100;
  max_latency = 4;
  tb.define_piece(s, 0, 1'b1, TbIncr, 3'd4, 0, 0, 1'b0);
  set_axi_id(s, 0, id_held);
  hold_next = 1'b1;
  force_resp_next = int'(RespSlvErr);
  void'(tb.send(s, 0, 1'b0, 0, AlgXy));
  hold_next = 1'b0;
  force_resp_next = -1;
  x0 = exec_of(s, 0);
  wait_issued(x0);

  for (int seq = 1; seq < SeqMod; seq++) begin
    tb.define_piece(s, seq, 1'b1, TbIncr, 3'd4, 0, 16 * (seq % 4), 1'b0);
    set_axi_id(s, seq, id_held + 1);
    void'(tb.send(s, seq, 1'b0, 0, alg_e'(seq % 2)));
    while (ej_queue[0].size() + ej_queue[1].size() > 8) @(negedge clk);
  end
  wait_processed();

  // The same sequence number again, one lap later
  tb.define_piece(s, 0, 1'b1, TbIncr, 3'd4, 1, 0, 1'b0);
  set_axi_id(s, 0, id_held);
  aw_count.delete(tb.key_of(s, 0));
  hold_next = 1'b1;
  force_resp_next = int'(RespOkay);
  void'(tb.send(s, 0, 1'b0, 0, AlgXy));
  hold_next = 1'b0;
  force_resp_next = -1;
  x1 = exec_of(s, 0);
  wait_issued(x1);
  void'(tb.send(s, 0, 1'b1, 0, AlgYx));                        // resend: parked
  wait_processed();
  negedges(20);
  if (!execs[x1].parked) tb.fail("resend of the second write not parked");

  execs[x0].hold = 1'b0;
  wait_done(x0);
  negedges(20);
  void'(tb.send(s, 0, 1'b1, 0, AlgXy));                        // still pending: parked again
  wait_processed();
  negedges(20);
  execs[x1].hold = 1'b0;
  wait_done(x1);
  negedges(20);
  void'(tb.send(s, 0, 1'b1, 0, AlgYx));                        // cache answer with OKAY
  drain(5000);
  tb.check_count("executions", execs.size(), SeqMod + 1);
endtask

// A sync applies its base like a request, executes nothing and is answered
// with an acknowledge that echoes its seq and send_tick. A sync whose base
// lies behind changes nothing.
task automatic test_sync();
  int s;
  int id;
  int base;
  s = 3;
  tb.define_piece(s, 0, 1'b1, TbIncr, 3'd4, 3, 0, 1'b0);
  tb.define_piece(s, 1, 1'b0, TbIncr, 3'd4, 3, 0, 1'b0);
  void'(tb.send(s, 0, 1'b0, 0, AlgXy));
  void'(tb.send(s, 1, 1'b0, 0, AlgXy));
  drain(3000);

  // Dropped syncs: foreign instance, ejected here as unreachable, expired
  id = tb.make_sync(s, 100, AlgXy, tick);
  copies[id].head.instance_id = Instance ^ 2'd1;
  tb.send_copy(id);
  id = tb.make_sync(s, 100, AlgYx, tick);
  copies[id].unreachable = 1'b1;
  copies[id].head.dst = Tile ^ tile_t'(3);
  tb.send_copy(id);
  id = tb.make_sync(s, 100, AlgXy, tick - TickW'(ctrl.timeout) - 16'd3);
  tb.send_copy(id);
  drain(3000);
  tb.check_count("dropped syncs", m_crc + m_stale, 3);

  // Every entry of the window is skipped; the copies of the new base execute
  base = 4005;
  void'(tb.send_sync(s, base, AlgXy));
  tb.define_piece(s, base, 1'b1, TbIncr, 3'd4, 3, 0, 1'b0);
  tb.define_piece(s, base + 1, 1'b0, TbIncr, 3'd2, 3, 4, 1'b0);
  void'(tb.send(s, base, 1'b0, 0, AlgYx));
  void'(tb.send(s, base + 1, 1'b0, 1, AlgXy));
  drain(3000);
  tb.check_count("executions after the sync", execs.size(), 4);

  // Behind expected: no change, the cached write answers its resend
  void'(tb.send_sync(s, base - 2, AlgYx));
  void'(tb.send_sync(s, base + 1, AlgXy));
  void'(tb.send(s, base, 1'b1, 0, AlgXy));
  tb.define_piece(s, base + 2, 1'b1, TbIncr, 3'd4, 0, 0, 1'b0);
  void'(tb.send(s, base + 2, 1'b0, 0, AlgXy));
  drain(3000);
  tb.check_count("executions after a late sync", execs.size(), 5);

  // Two more syncs take expected a lap past sequence number 0, whose entry
  // still holds the first write. Its bit was cleared by the first sync, so a
  // resend of 0 finds no execution and is dropped, never answered from the
  // cache.
  void'(tb.send_sync(s, 6100, AlgXy));
  void'(tb.send_sync(s, SeqMod + 3, AlgYx));
  void'(tb.send(s, 0, 1'b1, 3, AlgXy));
  drain(3000);
  tb.check_count("resend of a sequence number a lap back", m_stale, 2);
  tb.check_count("sync acknowledges and answers", exp_rsps.size(), 11);
endtask

// With every outstanding entry held at the slave, a read resend that may be
// executed again waits in F while completions still pass it and free entries
task automatic test_reexec_no_entry();
  int held[$];
  int x;
  tb.define_piece(0, 0, 1'b0, TbIncr, 3'd4, 3, 0, 1'b0);
  void'(tb.send(0, 0, 1'b0, 0, AlgXy));
  drain(3000);

  hold_next = 1'b1;
  for (int i = 0; i < 32; i++) begin
    int src;
    int seq;
    src = 1 + i % 8;
    seq = i / 8;
    tb.define_piece(src, seq, 1'b0, TbIncr, 3'd4, 0, 16 * (i % 4), 1'b0);
    void'(tb.send(src, seq, 1'b0, 0, AlgXy));
    held.push_back(exec_of(src, seq));
  end
  hold_next = 1'b0;
  foreach (held[i]) wait_issued(held[i]);

  void'(tb.send(0, 0, 1'b1, 0, AlgYx));                        // resend of the done read
  tb.define_piece(0, 1, 1'b1, TbIncr, 3'd4, 0, 0, 1'b0);
  void'(tb.send(0, 1, 1'b0, 0, AlgXy));                        // behind it, needs an entry too
  negedges(200);
  tb.check_count("executions while the table is full", execs.size(), NonIdempotent ? 34 : 35);
  if (!NonIdempotent && execs[exec_of(0, 0)].state != ExecQueued) tb.fail("resend issued without an entry");
  foreach (held[i]) begin
    execs[held[i]].hold = 1'b0;
    wait_done(held[i]);
  end
  drain(5000);
  tb.check_count("executions", execs.size(), NonIdempotent ? 34 : 35);
endtask

// A repeat overtakes the original first copy of a read: the repeat executes
// as next, and the late original (attempt 0) is dropped without a NACK
task automatic test_repeat_overtakes();
  int s;
  s = 1;
  tb.define_piece(s, 0, 1'b0, TbIncr, 3'd4, 3, 0, 1'b0);
  tb.define_piece(s, 1, 1'b0, TbIncr, 3'd4, 3, 0, 1'b0);
  set_axi_id(s, 1, int'(pieces[tb.key_of(s, 0)].axi_id));
  void'(tb.make_copy(s, 1, 1'b0, 1, AlgXy, tick));           // R1's first copy, held
  void'(tb.send(s, 0, 1'b0, 0, AlgXy));
  drain(3000);
  void'(tb.send(s, 0, 1'b1, 0, AlgYx));                        // resend of R0
  drain(3000);
  void'(tb.send(s, 1, 1'b1, 0, AlgYx));                        // repeat of R1 arrives first
  drain(3000);
  tb.send_copy(copies.size() - 3);                          // then the original
  drain(3000);
  tb.check_count("original dropped as a duplicate", m_dup, 1);
  tb.check_count("no NACK", m_nack, 0);
  tb.check_count("executions", execs.size(), NonIdempotent ? 2 : 3);
endtask

// A read given up after its repeat was ejected as unreachable: a later base
// skips it, and its late resend finds an entry that never executed
task automatic test_repeat_give_up();
  int s;
  int id;
  s = 2;
  tb.define_piece(s, 0, 1'b0, TbIncr, 3'd4, 3, 0, 1'b0);
  tb.define_piece(s, 1, 1'b0, TbIncr, 3'd4, 3, 0, 1'b0);
  tb.define_piece(s, 2, 1'b0, TbIncr, 3'd4, 3, 0, 1'b0);
  void'(tb.send(s, 0, 1'b0, 0, AlgXy));
  drain(3000);
  void'(tb.send(s, 0, 1'b1, 0, AlgYx));                        // R0 executed again
  drain(3000);
  id = tb.make_copy(s, 1, 1'b1, 0, AlgXy, tick);               // R1's repeat, ejected here
  copies[id].unreachable = 1'b1;
  copies[id].head.dst = Tile ^ tile_t'(5);
  tb.send_copy(id);
  drain(3000);
  void'(tb.send(s, 2, 1'b0, 0, AlgXy));                        // base moves past R1
  drain(3000);
  void'(tb.send(s, 1, 1'b1, 0, AlgYx));                        // R1's late resend
  drain(3000);
  tb.check_count("late resend dropped", m_stale, 1);
  tb.check_count("no SLVERR", m_slverr, NonIdempotent ? 1 : 0);
  tb.check_count("executions", execs.size(), NonIdempotent ? 2 : 3);
endtask

// Late drops: a read whose window entry never executed and a copy older than
// the window are counted apart from the stale drops, which keep the expired
// copies and the write whose entry never executed
task automatic test_late_drop();
  int s;
  int id;
  s = 6;
  strict_drops = 1'b1;
  tb.define_piece(s, 0, 1'b0, TbIncr, 3'd4, 0, 0, 1'b0);
  void'(tb.send(s, 0, 1'b0, 0, AlgXy));
  drain(3000);
  tb.define_piece(s, 10, 1'b0, TbIncr, 3'd4, 0, 0, 1'b0);
  void'(tb.send(s, 10, 1'b0, 2, AlgXy));                       // base moves expected to 8, early
  tb.define_piece(s, 5, 1'b0, TbIncr, 3'd4, 0, 0, 1'b0);
  void'(tb.send(s, 5, 1'b1, 0, AlgXy));                        // read skipped, never executed
  tb.define_piece(s, 6, 1'b1, TbIncr, 3'd4, 0, 0, 1'b0);
  void'(tb.send(s, 6, 1'b1, 0, AlgYx));                        // write skipped, never executed
  tb.define_piece(s, SeqMod - 40, 1'b0, TbIncr, 3'd4, 0, 0, 1'b0);
  void'(tb.send(s, SeqMod - 40, 1'b0, 0, AlgXy));              // older than the window
  tb.define_piece(s, 8, 1'b0, TbIncr, 3'd4, 0, 0, 1'b0);
  id = tb.make_copy(s, 8, 1'b0, 0, AlgXy, tick - TickW'(ctrl.timeout) - 16'd3);
  tb.send_copy(id);                                            // expired
  drain(3000);
  tb.check_count("drops for age or window", m_stale, 4);
  tb.check_count("late drops", m_late, 2);
  tb.check_count("executions", execs.size(), 1);
endtask

// CRC drops by stage F and by the request buffers in the same cycles: bad
// single-flit packets on one VC and flits outside a packet on the other
task automatic test_crc_pairs();
  int s;
  int id;
  flit_bus_t f;
  s = 2;
  p_inject_idle = 0;
  f = '0;
  f.ctrl.valid = 1'b1;
  f.ctrl.vc = VcReq1;
  f.ctrl.ftype = FlitBody;
  for (int n = 0; n < 60; n++) begin
    tb.define_piece(s, n, 1'b0, TbIncr, 3'd4, 0, 0, 1'b0);
    id = tb.make_copy(s, n, 1'b0, 0, AlgXy, tick);
    copies[id].corrupt = 1'b1;
    tb.send_copy(id);
    raw_flit(1, f);
  end
  m_crc += 60;
  drain(5000);
  tb.check_count("CRC drops", m_crc, 120);
  if (crc_pairs < 16) tb.fail($sformatf("only %0d cycles carried two CRC drops", crc_pairs));
  $display("%0d cycles with two CRC drops", crc_pairs);
endtask

// Slave responses that match no request: R beats and B alone and in the
// same cycles, while a read waits at the slave in the first outstanding
// entry, then around new requests. They are dropped and counted, and every
// real response keeps its data.
task automatic test_unexpected_rsp();
  int s;
  int x;
  s = 4;
  p_slave_ready = 100;
  rogue_id = {tile_t'(15), IdW'(15)};
  tb.define_piece(s, 0, 1'b0, TbIncr, 3'd4, 3, 0, 1'b0);
  hold_next = 1'b1;
  void'(tb.send(s, 0, 1'b0, 0, AlgXy));
  x = exec_of(s, 0);
  hold_next = 1'b0;
  wait_issued(x);
  rogue_r = 20;
  negedges(40);
  rogue_b = 20;
  negedges(40);
  rogue_b = 30;
  rogue_r = 30;
  negedges(60);
  execs[x].hold = 1'b0;
  wait_done(x);
  tb.define_piece(s, 1, 1'b1, TbIncr, 3'd4, 3, 0, 1'b0);
  tb.define_piece(s, 2, 1'b0, TbIncr, 3'd4, 3, 0, 1'b0);
  tb.define_piece(s, 3, 1'b0, TbFixed, 3'd4, 3, 0, 1'b0);
  void'(tb.send(s, 1, 1'b0, 0, AlgXy));
  void'(tb.send(s, 2, 1'b0, 0, AlgXy));
  rogue_b = 10;
  rogue_r = 10;
  void'(tb.send(s, 3, 1'b0, 0, AlgYx));
  drain(5000);
  tb.check_count("unexpected responses", m_unexpected, 120);
  tb.check_count("executions", execs.size(), 4);
  if (unexpected_pairs < 16) begin
    tb.fail($sformatf("only %0d cycles carried an unexpected B and R together", unexpected_pairs));
  end
endtask

// Responses that the crossing flags as matching no request, with the ID of a
// write and a read of this NI that wait at the slave, and then of a write and
// a read that wait in the NI's own queues. Each is counted and dropped, and
// none completes the requests of its ID, which end later with their own
// responses and data.
task automatic test_flagged_rsp();
  int s;
  int x[4];
  logic [IdW-1:0] id;
  s = 9;
  id = IdW'(6);
  p_slave_ready = 100;
  rogue_flagged = 1'b1;
  rogue_id = {tile_t'(s), id};
  for (int seq = 0; seq < 4; seq++) begin
    tb.define_piece(s, seq, seq % 2 == 0, TbIncr, 3'd4, 3, 0, 1'b0);
    pieces[tb.key_of(s, seq)].axi_id = id;
  end

  // At the slave
  hold_next = 1'b1;
  void'(tb.send(s, 0, 1'b0, 0, AlgXy));
  x[0] = exec_of(s, 0);
  void'(tb.send(s, 1, 1'b0, 0, AlgXy));
  x[1] = exec_of(s, 1);
  hold_next = 1'b0;
  wait_issued(x[0]);
  wait_issued(x[1]);
  rogue_b = 15;
  rogue_r = 15;
  negedges(80);
  if (execs[x[0]].state == ExecDone || execs[x[1]].state == ExecDone) begin
    tb.fail("a request held at the slave ended before the slave answered it");
  end
  execs[x[0]].hold = 1'b0;
  execs[x[1]].hold = 1'b0;
  wait_done(x[0]);
  wait_done(x[1]);

  // In the NI's queues, while the slave takes no request
  p_slave_ready = 0;
  void'(tb.send(s, 2, 1'b0, 0, AlgYx));
  x[2] = exec_of(s, 2);
  void'(tb.send(s, 3, 1'b0, 0, AlgYx));
  x[3] = exec_of(s, 3);
  negedges(30);
  rogue_b = 15;
  rogue_r = 15;
  negedges(80);
  if (execs[x[2]].state != ExecQueued || execs[x[3]].state != ExecQueued) begin
    tb.fail("a request left the NI while the slave took none");
  end
  p_slave_ready = 100;
  wait_done(x[2]);
  wait_done(x[3]);
  drain(5000);
  tb.check_count("unexpected responses", m_unexpected, 60);
  tb.check_count("executions", execs.size(), 4);
endtask

// AGE WRAP: a read waits at the head of F for AR room while the slave takes
// no AR for longer than a whole tick period. The slave comes back while the
// copy's tick would look young again, so a copy still held then would be
// issued. It must leave the NI once expired and never reach the AR port.
task automatic test_age_wrap();
  int lifetime;
  int held;
  longint sent_at;
  longint dropped_at;
  lifetime = 400;
  ctrl.timeout = TimeoutW'(lifetime);
  negedges(2);
  p_slave_ready = 0;

  // Four reads fill the AR queue
  for (int seq = 0; seq < 4; seq++) begin
    tb.define_piece(2, seq, 1'b0, TbIncr, 3'd4, 0, 0, 1'b0);
    void'(tb.send(2, seq, 1'b0, 0, AlgXy));
  end
  wait_processed();
  negedges(5);

  tb.define_piece(2, 4, 1'b0, TbIncr, 3'd4, 0, 0, 1'b0);
  held = tb.make_copy(2, 4, 1'b0, 0, AlgXy, tick);
  copies[held].expire = 1'b1;
  tb.send_copy(held);
  sent_at = cycle;
  dropped_at = -1;

  // The slave returns 100 cycles into the second tick period of the copy
  while (cycle < sent_at + (longint'(1) << TickW) + 100) begin
    negedges(1);
    if (dropped_at < 0 && d_stale == 1) dropped_at = cycle;
  end
  if (dropped_at < 0) tb.fail("the held copy never left the NI");
  else if (dropped_at - sent_at > lifetime + 20) begin
    tb.fail($sformatf("the held copy left the NI %0d cycles after it was sent, lifetime %0d",
                      dropped_at - sent_at, lifetime));
  end
  p_slave_ready = 75;
  drain(5000);
  tb.check_count("executions", execs.size(), 4);
  tb.check_count("expired copy dropped", m_stale, 1);
endtask

// ANSWER ALLOWANCE: copies at ages just inside and just past the answer span
// (lifetime less allowance), reads and writes, first copies and resends,
// critical second copies, a parked resend, a poisoned and an early copy.
// At idle a single-flit read queued now is checked by F one tick later, so
// its age at F is exact; a write is taken a few ticks after it is queued,
// and its ages keep a margin of 20 inside and 5 past the span.
task automatic answer_read(int s, int seq, bit attempt, int base, alg_e alg, int age, bit late);
  int id;
  id = tb.make_copy(s, seq, attempt, base, alg, tick - TickW'(age));
  copies[id].late = late;
  tb.send_copy(id);
  wait_processed();
endtask

task automatic test_allowance();
  int s;
  int span;
  int x;
  int id;
  s = 4;
  strict_drops = 1'b1;
  p_inject_idle = 0;
  ctrl.timeout = TimeoutW'(600);
  ctrl.allowance = TimeoutW'(200);
  span = 400;
  negedges(5);

  // A read just inside executes; one just past is dropped and its resend
  // executes as a first copy, also at a non-idempotent target
  tb.define_piece(s, 0, 1'b0, TbIncr, 3'd4, 3, 0, 1'b0);
  answer_read(s, 0, 1'b0, 0, AlgXy, span - 2, 1'b0);
  drain(3000);
  tb.check_count("read inside the span", execs.size(), 1);
  tb.define_piece(s, 1, 1'b0, TbIncr, 3'd4, 3, 0, 1'b0);
  answer_read(s, 1, 1'b0, 0, AlgXy, span - 1, 1'b1);
  drain(3000);
  tb.check_count("read past the span", execs.size(), 1);
  tb.check_count("late drops", m_answer_late, 1);
  answer_read(s, 1, 1'b1, 0, AlgYx, 0, 1'b0);
  drain(3000);
  tb.check_count("resend after a late drop", execs.size(), 2);
  tb.check_count("no SLVERR", m_slverr, 0);

  // A write past the span, its resend inside, and a late resend after that
  // finds the sequence number recorded and is answered from the cache
  tb.define_piece(s, 2, 1'b1, TbIncr, 3'd4, 3, 0, 1'b0);
  void'(tb.make_copy(s, 2, 1'b0, 0, AlgXy, tick - TickW'(span + 5)));
  tb.send_copy(copies.size() - 1);
  drain(3000);
  tb.check_count("write past the span", execs.size(), 2);
  void'(tb.make_copy(s, 2, 1'b1, 0, AlgYx, tick - TickW'(span - 20)));
  tb.send_copy(copies.size() - 1);
  drain(3000);
  tb.check_count("write resend inside the span", execs.size(), 3);
  void'(tb.make_copy(s, 2, 1'b1, 0, AlgXy, tick - TickW'(span + 5)));
  tb.send_copy(copies.size() - 1);
  drain(3000);
  tb.check_count("late resend of a recorded write", execs.size(), 3);
  tb.define_piece(s, 3, 1'b1, TbIncr, 3'd4, 3, 0, 1'b0);
  void'(tb.make_copy(s, 3, 1'b0, 0, AlgXy, tick - TickW'(span - 20)));
  tb.send_copy(copies.size() - 1);
  drain(3000);
  tb.check_count("write inside the span", execs.size(), 4);
  tb.check_count("late drops", m_answer_late, 2);

  // Critical read: the first copy is late, the second is in time and next.
  // Then a critical read whose second copy is late finds it recorded.
  tb.define_piece(s, 4, 1'b0, TbIncr, 3'd4, 3, 0, 1'b1);
  answer_read(s, 4, 1'b0, 0, AlgXy, span - 1, 1'b1);
  answer_read(s, 4, 1'b0, 0, AlgYx, span - 2, 1'b0);
  drain(3000);
  tb.check_count("critical read, second copy executes", execs.size(), 5);
  tb.define_piece(s, 5, 1'b0, TbIncr, 3'd4, 3, 0, 1'b1);
  answer_read(s, 5, 1'b0, 0, AlgXy, span - 2, 1'b0);
  answer_read(s, 5, 1'b0, 0, AlgYx, span + 50, 1'b0);
  drain(3000);
  tb.check_count("critical read, late second copy", execs.size(), 6);
  tb.check_count("duplicates", m_dup, 1);

  // A late resend while the execution waits at the slave is parked
  tb.define_piece(s, 6, 1'b0, TbIncr, 3'd4, 3, 0, 1'b0);
  hold_next = 1'b1;
  answer_read(s, 6, 1'b0, 0, AlgXy, 0, 1'b0);
  hold_next = 1'b0;
  x = exec_of(s, 6);
  wait_issued(x);
  answer_read(s, 6, 1'b1, 0, AlgYx, span + 50, 1'b0);
  negedges(20);
  if (!execs[x].parked) tb.fail("late resend of a pending read not parked");
  execs[x].hold = 1'b0;
  drain(3000);
  tb.check_count("parked late resend", execs.size(), 7);

  // A late poisoned write gets NACK lost, and a late early read NACK early
  tb.define_piece(s, 7, 1'b1, TbIncr, 3'd4, 2, 0, 1'b0);
  id = tb.make_copy(s, 7, 1'b0, 0, AlgXy, tick - TickW'(span + 5));
  copies[id].poison = 2;
  tb.send_copy(id);
  drain(3000);
  tb.check_count("NACKs", m_nack, 1);
  tb.define_piece(s, 9, 1'b0, TbIncr, 3'd4, 0, 0, 1'b0);
  answer_read(s, 9, 1'b0, 2, AlgXy, span + 50, 1'b0);           // base 7, expected stays
  drain(3000);
  tb.check_count("NACKs", m_nack, 2);
  void'(tb.make_copy(s, 7, 1'b1, 0, AlgYx, tick - TickW'(span - 20)));
  tb.send_copy(copies.size() - 1);
  tb.define_piece(s, 8, 1'b0, TbIncr, 3'd4, 3, 0, 1'b0);
  answer_read(s, 8, 1'b0, 1, AlgXy, 0, 1'b0);
  answer_read(s, 9, 1'b0, 1, AlgXy, 0, 1'b0);
  drain(3000);
  tb.check_count("after the NACKs", execs.size(), 10);
  tb.check_count("late drops", m_answer_late, 3);

  // A read whose first copy and resend are both late never executes. The
  // source gives up, and a later base skips it.
  tb.define_piece(s, 10, 1'b0, TbIncr, 3'd4, 3, 0, 1'b0);
  answer_read(s, 10, 1'b0, 0, AlgXy, span - 1, 1'b1);
  answer_read(s, 10, 1'b1, 0, AlgYx, span + 100, 1'b0);
  tb.define_piece(s, 11, 1'b1, TbIncr, 3'd4, 1, 0, 1'b0);
  void'(tb.send(s, 11, 1'b0, 0, AlgXy));
  drain(3000);
  tb.check_count("late first copy and resend", execs.size(), 11);
  tb.check_count("late drops", m_answer_late, 5);

  // A late resend of an executed read is judged by its entry: executed
  // again at an idempotent target, refused at a non-idempotent one
  answer_read(s, 0, 1'b1, 0, AlgYx, span + 50, 1'b0);
  drain(3000);
  tb.check_count("late resend of a done read", execs.size(), NonIdempotent ? 11 : 12);
  tb.check_count("non-idempotent refusals", m_nonidem, NonIdempotent ? 1 : 0);

  // A late copy of the next sequence number while the slave is in reset is
  // dropped, so nothing is recorded and its resend executes after the reset
  tb.define_piece(s, 12, 1'b1, TbIncr, 3'd4, 1, 0, 1'b0);
  slave_reset = 1'b1;
  negedges(5);
  void'(tb.make_copy(s, 12, 1'b0, 0, AlgXy, tick - TickW'(span + 5)));
  tb.send_copy(copies.size() - 1);
  wait_processed();
  negedges(20);
  slave_reset = 1'b0;
  negedges(5);
  void'(tb.send(s, 12, 1'b1, 0, AlgYx));
  drain(3000);
  tb.check_count("late copy during a slave reset", execs.size(), NonIdempotent ? 12 : 13);
  tb.check_count("late drops", m_answer_late, 6);
  tb.check_count("SLVERR", m_slverr, NonIdempotent ? 1 : 0);
endtask

// Both request buffers hold part of a packet when the local router dies:
// two CRC drops in one cycle, both counted
task automatic test_flush_pair();
  flit_bus_t f;
  p_inject_idle = 0;
  for (int v = 0; v < 2; v++) begin
    f = '0;
    f.ctrl.valid = 1'b1;
    f.ctrl.vc = VcW'(v);
    f.ctrl.ftype = FlitHead;
    f.flit.payload = '1;
    raw_flit(v, f);
    f.ctrl.ftype = FlitBody;
    raw_flit(v, f);
  end
  wait_processed();
  negedges(5);
  local_dead = 1'b1;
  m_crc += 2;
  negedges(20);
  tb.check_count("CRC drops of the flush", d_crc, 2);
  local_dead = 1'b0;
  negedges(5);
  tb.define_piece(3, 0, 1'b1, TbIncr, 3'd4, 2, 0, 1'b0);
  tb.define_piece(4, 0, 1'b0, TbIncr, 3'd4, 3, 0, 1'b0);
  void'(tb.send(3, 0, 1'b0, 0, AlgXy));
  void'(tb.send(4, 0, 1'b0, 0, AlgYx));
  drain(3000);
  tb.check_count("executions", execs.size(), 2);
endtask

// While the router takes no response, completions fill the response queue,
// and later reads of one source must still reach the slave until four
// finished reads wait behind the full queue (Target NI note, Completions)
task automatic test_rsp_queue_full();
  int issued;
  p_slave_ready = 100;
  max_latency = 0;
  sink_block = 1'b1;
  for (int i = 0; i < 20; i++) begin
    tb.define_piece(3, i, 1'b0, TbIncr, 3'd4, 3, 0, 1'b0);
    void'(tb.send(3, i, 1'b0, 0, AlgXy));
    negedges(20);
  end
  negedges(100);
  issued = 0;
  foreach (execs[x]) if (execs[x].state != ExecQueued) issued++;
  $display("rsp_queue_full: %0d reads issued while no response leaves", issued);
  if (issued < RspQueueDepth + CplBacklog)
    tb.fail($sformatf("%0d reads issued while no response leaves, at least %0d expected", issued,
                      RspQueueDepth + CplBacklog));

  sink_block = 1'b0;
  drain(5000);
  tb.check_count("executions", execs.size(), 20);
endtask

// Completions leave oldest first. Reads of source 1 are held at the slave
// while reads of source 3 are answered at once and wait for the response
// queue, because the router takes no response. Once released, the older
// reads of source 1 must leave together, with no read of source 3 between.
task automatic test_cpl_order();
  int first_old;
  int last_old;
  int young_between;
  p_slave_ready = 100;
  max_latency = 0;
  sink_block = 1'b1;
  for (int i = 0; i < 10; i++) begin
    tb.define_piece(2, i, 1'b0, TbIncr, 3'd4, 3, 0, 1'b0);
    void'(tb.send(2, i, 1'b0, 0, AlgXy));
  end
  negedges(100);
  hold_next = 1'b1;
  for (int i = 0; i < 5; i++) begin
    tb.define_piece(1, i, 1'b0, TbIncr, 3'd4, 3, 0, 1'b0);
    void'(tb.send(1, i, 1'b0, 0, AlgXy));
  end
  hold_next = 1'b0;
  negedges(100);
  sink_block = 1'b0;
  negedges(300);

  sink_block = 1'b1;
  for (int i = 0; i < 10; i++) begin
    tb.define_piece(3, i, 1'b0, TbIncr, 3'd4, 3, 0, 1'b0);
    pieces[tb.key_of(3, i)].axi_id = '0;                      // answered in order
    void'(tb.send(3, i, 1'b0, 0, AlgXy));
  end
  negedges(100);
  for (int i = 0; i < 5; i++) execs[exec_of(1, i)].hold = 1'b0;
  negedges(100);
  rsp_order.delete();
  sink_block = 1'b0;
  drain(5000);
  tb.check_count("executions", execs.size(), 25);

  first_old = -1;
  last_old = -1;
  foreach (rsp_order[k]) begin
    if (rsp_order[k] / SeqMod == 1) begin
      if (first_old < 0) first_old = k;
      last_old = k;
    end
  end
  young_between = 0;
  for (int k = first_old + 1; k < last_old; k++) if (rsp_order[k] / SeqMod == 3) young_between++;
  if (first_old < 0) tb.fail("no response of source 1 left");
  tb.check_count("younger responses between those of source 1", young_between, 0);
endtask

function automatic bit answered(int last);
  for (int i = execs.size() - last; i < execs.size(); i++) begin
    if (execs[i].state != ExecReleased && execs[i].state != ExecDone) return 1'b0;
  end
  return 1'b1;
endfunction

// The local router dies while its VC still holds responses of the NI and
// comes back before it has sent them all, as a router that drains slowly
// does. Every other kill lands inside a response packet. The NI sends only
// into places the router has free, also after giving up the place of the
// tail that closes a cut packet, and every credit comes back. Responses that were
// due at a kill may be dropped, each with one unreachable event.
task automatic test_local_revive();
  int seq[2];
  int kills;
  int held;      // revivals with responses of the NI still in the router's VC
  int dropped;
  int full;      // kills with the router's VC full and a response packet open in it
  seq = '{0, 0};
  full = 0;
  kills = 0;
  held = 0;
  dropped = 0;
  p_inject_idle = 0;
  max_latency = 8;
  for (int round = 0; round < 12; round++) begin
    int src;
    int n;
    int dead_for;
    bit in_packet;
    src = round % 2;
    in_packet = round % 2 == 1;
    // Every fourth round holds the router's VC until it is full inside a packet
    if (round % 4 == 3) sink_hold_until = cycle + 2000;
    for (int k = 0; k < 3; k++) begin
      tb.define_piece(src, seq[src], 1'b0, TbIncr, 3'd4, 3, 0, 1'b0);
      void'(tb.send(src, seq[src], 1'b0, seq[src], AlgXy));
      seq[src]++;
    end
    wait_processed();
    // Every answer of the round is due before the kill
    n = 0;
    while (n < 2000 && !(sink_held > (round % 4 == 3 ? int'(VcDepth) - 1 : 0)
                         && (rsp_flits.size() != 0) == in_packet && answered(3))) begin
      @(negedge clk);
      n++;
    end
    if (n == 2000) begin
      drain(5000);
      continue;
    end
    if (sink_held == VcDepth && rsp_flits.size() != 0) full++;
    foreach (exp_rsps[i]) if (exp_rsps[i].seen != exp_rsps[i].plan) exp_rsps[i].may_drop = 1'b1;
    dead_for = $urandom_range(30, 3);
    sink_hold_until = cycle + dead_for + $urandom_range(20);
    local_dead = 1'b1;
    kills++;
    negedges(dead_for);
    local_dead = 1'b0;
    if (sink_held > 0) held++;
    drain(5000);
  end
  // The last hold of the router's VC can outlast the drain
  for (int n = 0; n < 3000 && sink_held != 0; n++) @(negedge clk);
  negedges(4);
  // A response whose tail was on offer at the kill is lost without an event
  foreach (exp_rsps[i]) if (exp_rsps[i].may_drop && exp_rsps[i].seen != exp_rsps[i].plan) dropped++;
  if (d_unreach > dropped || d_unreach < dropped - sink_tails) begin
    tb.fail($sformatf("%0d unreachable events for %0d responses dropped, %0d of them cut", d_unreach, dropped,
                      sink_tails));
  end
  m_unreach = d_unreach;
  $display("local_revive: %0d kills, %0d of them with the VC full, %0d revivals with responses still in the router, %0d cut packets closed, %0d responses dropped",
           kills, full, held, sink_tails, dropped);
  if (full < 2) tb.fail($sformatf("only %0d kills with the router's VC full inside a packet", full));
  if (held < 8) tb.fail($sformatf("only %0d of %0d revivals found responses in the router", held, kills));
  if (sink_tails < 3) tb.fail($sformatf("only %0d response packets cut in %0d kills", sink_tails, kills));
  if (sink_held != 0) tb.fail($sformatf("%0d response flits left in the router at the end", sink_held));
  if (u_dut.u_resp.credit_q != VcDepth) begin
    tb.fail($sformatf("the NI holds %0d of %0d credits at the end", u_dut.u_resp.credit_q, VcDepth));
  end
endtask

task automatic run_test(string name);
  case (name)
    "basic":        test_basic();
    "window":       test_window();
    "dr4":          test_dr4();
    "stall_expiry": test_stall_expiry();
    "age_wrap":     test_age_wrap();
    "slave_reset":  test_slave_reset();
    "local_dead":   test_local_dead();
    "local_revive": test_local_revive();
    "route":        test_route();
    "narrow":       test_narrow();
    "completion_after_lap": test_completion_after_lap();
    "sync":         test_sync();
    "reexec_no_entry": test_reexec_no_entry();
    "repeat_overtakes": test_repeat_overtakes();
    "repeat_give_up": test_repeat_give_up();
    "late_drop":    test_late_drop();
    "crc_pairs":    test_crc_pairs();
    "unexpected_rsp": test_unexpected_rsp();
    "flagged_rsp":  test_flagged_rsp();
    "random":       test_random();
    "allowance":    test_allowance();
    "flush_pair":   test_flush_pair();
    "rsp_queue_full": test_rsp_queue_full();
    "cpl_order":    test_cpl_order();
    default:        tb.fail($sformatf("unknown test %s", name));
  endcase
endtask
