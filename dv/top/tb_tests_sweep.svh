// FAULT SWEEP UNDER TRAFFIC
// Each map of the sweep enumeration in the routing model runs on a freshly reset fabric. Every
// master issues random reads and writes, critical ones among them, to random targets. The
// faults of the map are forced while a multi-flit packet is crossing one of their links, both
// in one cycle or the second one later, as the enumeration says. The traffic goes on through
// detection, announcement and rerouting and is drained, and then every live pair writes and
// reads back one piece, which gives the delivered fraction against the model.
typedef struct {
  int maps;
  int failed;
  int started;
  int completed;
  int resp[4];
  int corrupted;
  int duplicated;
  int unmatched;
  int extra;
  int missing;
  int wrong_resp;
  int live;
  int delivered;
  int expected;
} sweep_tally_t;

typedef struct {
  int started;
  int completed;
  int resp[4];
  int corrupted;
  int duplicated;
  int unmatched;
  int extra;
  int missing;
  int wrong_resp;
  int errors;
} sweep_marks_t;

function automatic sweep_marks_t sweep_marks();
  sweep_marks_t m;
  m.started = sb.started;
  m.completed = sb.completed;
  foreach (m.resp[i]) m.resp[i] = sb.resp_count[i];
  m.corrupted = sb.corrupted;
  m.duplicated = sb.duplicated;
  m.unmatched = sb.unmatched;
  m.extra = bfm_errors;
  m.missing = sb.missing;
  m.wrong_resp = sb.wrong_resp;
  m.errors = sb.errors + test_errors + bfm_errors;
  return m;
endfunction

// A head of a multi-flit packet crossed a bundle of the site at the last fabric edge
function automatic bit site_busy(int site);
  int x;
  int y;
  int link;
  if (site < 0) return 1'b0;
  if (site < NumRouters) begin
    x = x_of(site);
    y = y_of(site);
    if (x < tmw_pkg::MeshX - 1 && (head_crossed[DirEast][y][x] || head_crossed[DirWest][y][x]))
      return 1'b1;
    if (x > 0 && (head_crossed[DirEast][y][x-1] || head_crossed[DirWest][y][x-1])) return 1'b1;
    if (y < tmw_pkg::MeshY - 1 && (head_crossed[DirNorth][y][x] || head_crossed[DirSouth][y][x]))
      return 1'b1;
    if (y > 0 && (head_crossed[DirNorth][y-1][x] || head_crossed[DirSouth][y-1][x])) return 1'b1;
    return 1'b0;
  end
  if (site < NumRouters + NumHLinks) begin
    link = site - NumRouters;
    x = link % (tmw_pkg::MeshX - 1);
    y = link / (tmw_pkg::MeshX - 1);
    return head_crossed[DirEast][y][x] || head_crossed[DirWest][y][x];
  end
  link = site - NumRouters - NumHLinks;
  x = link % tmw_pkg::MeshX;
  y = link / tmw_pkg::MeshX;
  return head_crossed[DirNorth][y][x] || head_crossed[DirSouth][y][x];
endfunction

// Waits for a packet on either site, at most max_cycles; returns whether one came
task automatic wait_site_busy(int site_a, int site_b, int max_cycles, output bit busy);
  busy = 1'b0;
  repeat (max_cycles) begin
    @(negedge clk);
    if (site_busy(site_a) || site_busy(site_b)) begin
      busy = 1'b1;
      return;
    end
  end
endtask

// Forces the map at once, half a fabric cycle after the edge that carried the head
task automatic sweep_inject(input ref_fault_map_t map);
  logic [NumHLinks-1:0] h = map.dead_h;
  logic [NumVLinks-1:0] v = map.dead_v;
  for (int r = 0; r < NumRouters; r++) begin
    int x = x_of(r);
    int y = y_of(r);
    if (!map.dead_router[r]) continue;
    if (x < tmw_pkg::MeshX - 1) h[y*(tmw_pkg::MeshX-1)+x] = 1'b1;
    if (x > 0) h[y*(tmw_pkg::MeshX-1)+x-1] = 1'b1;
    if (y < tmw_pkg::MeshY - 1) v[y*tmw_pkg::MeshX+x] = 1'b1;
    if (y > 0) v[(y-1)*tmw_pkg::MeshX+x] = 1'b1;
  end
  faults_injected = 1'b1;
  kill_h = h;
  kill_v = v;
  sb.fault_change(map);
endtask

// One piece written and read back between every live pair
task automatic sweep_live_pairs(input ref_fault_map_t map, output int live, output int delivered,
                                output int expected);
  axi_txn writes[$];
  axi_txn reads[$];
  int pair_src[$];
  int pair_dst[$];
  live = 0;
  delivered = 0;
  expected = 0;
  for (int src = 0; src < NumTiles; src++) begin
    for (int dst = 0; dst < NumTiles; dst++) begin
      int unsigned bus = ini_bytes(src);
      axi_txn w;
      if (!live_pair(map, src, dst)) continue;
      w = make_txn(src, 1'b1, private_base(src, dst) + addr_t'('h0200), PieceBytes / bus - 1,
                   log2_bytes(bus), BurstIncr, dst % 4);
      issue(w);
      writes.push_back(w);
      pair_src.push_back(src);
      pair_dst.push_back(dst);
    end
  end
  foreach (writes[i]) wait_txn(writes[i]);
  foreach (writes[i]) begin
    axi_txn r = make_txn(pair_src[i], 1'b0, writes[i].addr, writes[i].len, writes[i].size,
                         BurstIncr, pair_dst[i] % 4);
    issue(r);
    reads.push_back(r);
  end
  foreach (reads[i]) wait_txn(reads[i]);
  foreach (writes[i]) begin
    live++;
    if (writes[i].resp == RespOkay && reads[i].resp == RespOkay) delivered++;
    if (sb.fabric.piece_outcome(pair_src[i], pair_dst[i], 1'b1, 1'b0) == 2'b01
        && sb.fabric.piece_outcome(pair_src[i], pair_dst[i], 1'b0, 1'b0) == 2'b01) begin
      expected++;
    end
  end
endtask

task automatic sweep_map_run(int n, traffic_t c, ref sweep_tally_t total);
  ref_sweep_t entry = sweep_entry(n);
  ref_fault_map_t map = sweep_map(n);
  int site_a = int'(entry.site_a);
  int site_b = (entry.site_b == 8'hff) ? -1 : int'(entry.site_b);
  bit busy_a;
  bit busy_b = 1'b1;
  longint cycle_a;
  longint cycle_b;
  int open_a;
  int live;
  int delivered;
  int expected;
  sweep_marks_t start_marks;
  sweep_marks_t end_marks;
  string kind = (site_b < 0) ? "single" : entry.apart ? "apart" : "same cycle";
  string verdict;
  bit map_failed;

  // Fresh fabric, and a draw of its own for every map, so a map reruns alone
  kill_h = '0;
  kill_v = '0;
  wait_fabric(2);
  fabric_reset_pulse(20);
  sb.fabric.set_map('0);
  wait_fabric(40);
  void'($urandom(test_seed * 1000 + n));
  random_knobs();
  start_marks = sweep_marks();
  $display("sweep map %0d: %s (%s) from cycle %0d", n, map_name(map), kind, fabric_cycle);

  traffic_stop = 1'b0;
  fork
    random_all(c, '1);
  join_none
  wait_fabric(100 + $urandom_range(200));

  if (site_b < 0 || !entry.apart) begin
    wait_site_busy(site_a, site_b, 400, busy_a);
    cycle_a = fabric_cycle;
    open_a = sb.outstanding.size();
    sweep_inject(map);
    cycle_b = cycle_a;
  end else begin
    wait_site_busy(site_a, -1, 400, busy_a);
    cycle_a = fabric_cycle;
    open_a = sb.outstanding.size();
    sweep_inject(map_of(site_a, -1));
    wait_fabric(50 + $urandom_range(400));
    wait_site_busy(site_b, -1, 400, busy_b);
    cycle_b = fabric_cycle;
    sweep_inject(map);
  end
  $display("sweep map %0d: faults at cycles %0d and %0d with %0d transactions open%s", n,
           cycle_a, cycle_b, open_a, (busy_a && busy_b) ? ", each under a packet"
           : ", one without a packet on its links within 400 cycles");

  wait fork;
  drain(20_000);
  sweep_live_pairs(map, live, delivered, expected);
  wait_fabric(2);
  end_marks = sweep_marks();

  // Report of the map
  map_failed = end_marks.errors > start_marks.errors || delivered < expected;
  verdict = map_failed ? "FAILED" : "passed";
  $display("%s", $sformatf({"sweep map %0d %s: transactions %0d completed %0d okay %0d exokay %0d slverr %0d ",
            "decerr %0d corrupted %0d duplicated %0d unmatched %0d extra %0d missing %0d ",
            "outside_model %0d live %0d delivered %0d model %0d"}, n, verdict,
           end_marks.started - start_marks.started, end_marks.completed - start_marks.completed,
           end_marks.resp[0] - start_marks.resp[0], end_marks.resp[1] - start_marks.resp[1],
           end_marks.resp[2] - start_marks.resp[2], end_marks.resp[3] - start_marks.resp[3],
           end_marks.corrupted - start_marks.corrupted,
           end_marks.duplicated - start_marks.duplicated,
           end_marks.unmatched - start_marks.unmatched, end_marks.extra - start_marks.extra,
           end_marks.missing - start_marks.missing,
           end_marks.wrong_resp - start_marks.wrong_resp, live, delivered, expected));
  if (delivered < expected) begin
    test_error($sformatf("sweep map %0d (%s): %0d live pairs delivered, the model %0d", n,
                         map_name(map), delivered, expected));
  end

  total.maps++;
  total.failed += map_failed;
  total.started += end_marks.started - start_marks.started;
  total.completed += end_marks.completed - start_marks.completed;
  foreach (total.resp[i]) total.resp[i] += end_marks.resp[i] - start_marks.resp[i];
  total.corrupted += end_marks.corrupted - start_marks.corrupted;
  total.duplicated += end_marks.duplicated - start_marks.duplicated;
  total.unmatched += end_marks.unmatched - start_marks.unmatched;
  total.extra += end_marks.extra - start_marks.extra;
  total.missing += end_marks.missing - start_marks.missing;
  total.wrong_resp += end_marks.wrong_resp - start_marks.wrong_resp;
  total.live += live;
  total.delivered += delivered;
  total.expected += expected;
endtask

// REPEAT ON A BROKEN PATH
// Directed form of a read that ended in SLVERR in the sweep (map 4). Tile 2 reads target 12 on
// Extended-XY in four FIXED pieces with one ID. Router (0,1) dies as the first response, on
// Extended-YX, enters column 0, so that response is lost. From then on Extended-XY no longer
// reaches tile 12, Extended-YX does, and responses return on Extended-XY. A lost piece times
// out, which sets the Extended-XY health bit, and its resend on Extended-YX executes again, so
// the younger pieces are repeated. They must take the preferred algorithm, Extended-YX, and
// the read must end OKAY with correct data. Fewer than five executions mean that no piece executed again and the case was missed.
task automatic sweep_repeat_path();
  int src = 2;
  int dst = 12;
  int dead_router = 4;
  axi_txn read;
  int unsigned ar_before;
  int unsigned executions;
  longint deadline;
  bit seen = 1'b0;
  watchdog_limit = fabric_cycle + 12_000;
  ar_before = slave_ar_taken[dst][src];
  read = make_txn(src, 1'b0, private_base(src, dst) + addr_t'('h981), 13, 0, BurstFixed, 3);
  issue(read);

  // Kill the router under the first response
  deadline = fabric_cycle + 2000;
  while (!seen && fabric_cycle < deadline) begin
    link_ctrl_t control;
    head_t head;
    @(negedge clk);
    control = link_ctrl_t'(u_dut.u_mesh.fwd_south[2][0].ctrl[CtrlW-1:0]);
    head = head_t'(u_dut.u_mesh.fwd_south[2][0].flit[PayloadW-1:0]);
    seen = control.ctrl.valid && control.ctrl.ftype inside {FlitHead, FlitHeadTail}
        && head.opcode == OpReadRsp && int'(head.src) == dst && int'(head.dst) == src;
  end
  if (!seen) begin
    test_error("no response of the read entered column 0 on Extended-YX");
    return;
  end
  $display("repeat_path: router %s killed at cycle %0d under the first response", tile_name(dead_router),
           fabric_cycle);
  sweep_inject(map_of(dead_router, -1));

  wait_txn(read);
  executions = slave_ar_taken[dst][src] - ar_before;
  $display("repeat_path: read ended %s at cycle %0d after %0d executions at the slave",
           resp_name(read.resp), read.done_cycle, executions);
  if (executions < 5) test_error($sformatf("no piece executed again (%0d executions)", executions));
  if (read.resp != RespOkay) test_error($sformatf("read ended %s", resp_name(read.resp)));
  drain(3000);
endtask

// +first and +maps select entries of the enumeration, +count the transactions per master
task automatic test_fault_sweep();
  traffic_t c = traffic_default();
  sweep_tally_t total;
  int first = fault_site_first();
  int count = fault_site_count(SweepMaps);
  int unsigned per_master = 24;
  string directed;
  if ($value$plusargs("case=%s", directed)) begin
    if (directed == "repeat_path") sweep_repeat_path();
    else test_error({"unknown case ", directed});
    return;
  end
  void'($value$plusargs("count=%d", per_master));
  c.count = per_master;
  c.max_open = 8;
  c.critical_pct = 25;
  c.no_self = 1'b1;
  total = '{default: 0};
  sb.settle_cycles = 300;
  watchdog_limit = fabric_cycle + longint'(count) * 12_000;
  $display("fault_sweep: entries %0d to %0d of the enumeration from seed %h", first,
           first + count - 1, SweepSeed);
  for (int n = first; n < first + count && n < SweepMaps; n++) sweep_map_run(n, c, total);
  kill_h = '0;
  kill_v = '0;
  $display("%s", $sformatf({"fault_sweep total: %0d maps, %0d failed, %0d transactions, %0d completed (OKAY %0d, ",
            "EXOKAY %0d, SLVERR %0d, DECERR %0d), corrupted %0d, duplicated %0d, unmatched %0d, ",
            "extra responses %0d, missing %0d, response outside the model %0d"}, total.maps,
           total.failed, total.started, total.completed, total.resp[0], total.resp[1],
           total.resp[2], total.resp[3], total.corrupted, total.duplicated, total.unmatched,
           total.extra, total.missing, total.wrong_resp));
  report_fraction("fault_sweep", total.maps, total.live, total.delivered, total.expected);
endtask

// TRACE
// +trace_src and +trace_dst print every head between the two tiles, both ways, on every link
// of the mesh, and every AR and AW that the slave of either tile takes from the other one.
int trace_src = -1;
int trace_dst = -1;

initial begin
  void'($value$plusargs("trace_src=%d", trace_src));
  void'($value$plusargs("trace_dst=%d", trace_dst));
end

function automatic bit trace_pair(int src, int dst);
  return trace_src >= 0 && (src == trace_src && dst == trace_dst
                            || src == trace_dst && dst == trace_src);
endfunction

function automatic void trace_head(int dir, int y, int x, link_ctrl_t control, flit_t flit);
  head_t head = head_t'(flit.payload);
  if (!control.ctrl.valid || !(control.ctrl.ftype inside {FlitHead, FlitHeadTail})) return;
  if (!trace_pair(int'(head.src), int'(head.dst))) return;
  $display("%s", $sformatf({"trace %0d: %s vc %0d %s%s%s %s %0d to %0d tag %0d seq %0d attempt %0d ",
            "status %0d critical %0d copy %s tick %0d id %0d addr %h len %0d"}, fabric_cycle,
           bundle_name(dir, y, x), control.ctrl.vc, control.ctrl.alg.name(),
           control.ctrl.unreachable ? " unreachable" : "", control.ctrl.poison ? " poisoned" : "",
           head.opcode.name(), head.src, head.dst, head.tag, head.seq, head.attempt, head.status,
           head.critical, head.copy_alg.name(), head.send_tick, head.axi_id, head.addr, head.len));
endfunction

for (genvar y = 0; y < tmw_pkg::MeshY; y++) begin : g_trace_row
  for (genvar x = 0; x < tmw_pkg::MeshX - 1; x++) begin : g_trace_h
    always @(posedge clk) begin
      if (trace_src >= 0) begin
        trace_head(DirEast, y, x, link_ctrl_t'(u_dut.u_mesh.fwd_east[y][x].ctrl[CtrlW-1:0]),
                   flit_t'(u_dut.u_mesh.fwd_east[y][x].flit[FlitW-1:0]));
        trace_head(DirWest, y, x, link_ctrl_t'(u_dut.u_mesh.fwd_west[y][x].ctrl[CtrlW-1:0]),
                   flit_t'(u_dut.u_mesh.fwd_west[y][x].flit[FlitW-1:0]));
      end
    end
  end
end

for (genvar y = 0; y < tmw_pkg::MeshY - 1; y++) begin : g_trace_col
  for (genvar x = 0; x < tmw_pkg::MeshX; x++) begin : g_trace_v
    always @(posedge clk) begin
      if (trace_src >= 0) begin
        trace_head(DirNorth, y, x, link_ctrl_t'(u_dut.u_mesh.fwd_north[y][x].ctrl[CtrlW-1:0]),
                   flit_t'(u_dut.u_mesh.fwd_north[y][x].flit[FlitW-1:0]));
        trace_head(DirSouth, y, x, link_ctrl_t'(u_dut.u_mesh.fwd_south[y][x].ctrl[CtrlW-1:0]),
                   flit_t'(u_dut.u_mesh.fwd_south[y][x].flit[FlitW-1:0]));
      end
    end
  end
end

// Executions at the two slaves, from the handshake counts of the slave models
int unsigned trace_ar_seen[2];
int unsigned trace_aw_seen[2];

always @(posedge clk) begin
  if (trace_src >= 0) begin
    for (int side = 0; side < 2; side++) begin
      int target;
      int source;
      target = side ? trace_src : trace_dst;
      source = side ? trace_dst : trace_src;
      if (slave_ar_taken[target][source] != trace_ar_seen[side]) begin
        $display("trace %0d: slave %0d took AR %0d from tile %0d", fabric_cycle, target,
                 slave_ar_taken[target][source], source);
        trace_ar_seen[side] = slave_ar_taken[target][source];
      end
      if (slave_aw_taken[target][source] != trace_aw_seen[side]) begin
        $display("trace %0d: slave %0d took AW %0d from tile %0d", fabric_cycle, target,
                 slave_aw_taken[target][source], source);
        trace_aw_seen[side] = slave_aw_taken[target][source];
      end
    end
  end
end
