// FAULT INJECTION
// A dead link has its forward and credit bundles forced to zero in both directions, an
// uncorrectable word that both ends declare fatal at once. A dead router has every link
// around it forced the same way. Link h of the routing model joins (x,y) and (x+1,y) with
// h = y*3 + x, link v joins (x,y) and (x,y+1) with v = y*4 + x.
logic [NumHLinks-1:0] kill_h = '0;
logic [NumVLinks-1:0] kill_v = '0;

// Forces on elements of the mesh's link arrays, which slang refuses (see the credit hold)
`pragma diagnostic push
`pragma diagnostic ignore="-Wbad-procedural-force"
for (genvar y = 0; y < tmw_pkg::MeshY; y++) begin : g_kill_row
  for (genvar x = 0; x < tmw_pkg::MeshX - 1; x++) begin : g_kill_h
    always @(kill_h[y*(tmw_pkg::MeshX-1)+x]) begin
      if (kill_h[y*(tmw_pkg::MeshX-1)+x]) begin
        force u_dut.u_mesh.fwd_east[y][x] = '0;
        force u_dut.u_mesh.bwd_east[y][x] = '0;
        force u_dut.u_mesh.fwd_west[y][x] = '0;
        force u_dut.u_mesh.bwd_west[y][x] = '0;
      end else begin
        release u_dut.u_mesh.fwd_east[y][x];
        release u_dut.u_mesh.bwd_east[y][x];
        release u_dut.u_mesh.fwd_west[y][x];
        release u_dut.u_mesh.bwd_west[y][x];
      end
    end
  end
end

for (genvar y = 0; y < tmw_pkg::MeshY - 1; y++) begin : g_kill_col
  for (genvar x = 0; x < tmw_pkg::MeshX; x++) begin : g_kill_v
    always @(kill_v[y*tmw_pkg::MeshX+x]) begin
      if (kill_v[y*tmw_pkg::MeshX+x]) begin
        force u_dut.u_mesh.fwd_north[y][x] = '0;
        force u_dut.u_mesh.bwd_north[y][x] = '0;
        force u_dut.u_mesh.fwd_south[y][x] = '0;
        force u_dut.u_mesh.bwd_south[y][x] = '0;
      end else begin
        release u_dut.u_mesh.fwd_north[y][x];
        release u_dut.u_mesh.bwd_north[y][x];
        release u_dut.u_mesh.fwd_south[y][x];
        release u_dut.u_mesh.bwd_south[y][x];
      end
    end
  end
end
`pragma diagnostic pop

// One corrupted flit: two payload bits of the next matching flit on one forward bundle are
// flipped for one cycle, a double error that poisons the flit and later fails the packet CRC.
// The request names the bundle by direction (0 east, 1 west, 2 north, 3 south) and [y][x],
// the message class, and whether only data flits (body or tail) count.
typedef struct packed {
  logic       armed;
  logic [1:0] dir;
  logic [1:0] y;
  logic [1:0] x;
  logic       other;      // a second bundle may take the hit instead
  logic [1:0] other_dir;
  logic [1:0] other_y;
  logic [1:0] other_x;
  logic       response;
  logic       data_only;
} corrupt_t;

corrupt_t corrupt_request = '0;
int       corrupt_hits = 0;

function automatic bit flit_matches(link_fwd_t fwd, bit response, bit data_only);
  link_ctrl_t control = link_ctrl_t'(fwd.ctrl[CtrlW-1:0]);
  if (!control.ctrl.valid || control.ctrl.vc[1] != response) return 1'b0;
  if (data_only && !(control.ctrl.ftype inside {FlitBody, FlitTail})) return 1'b0;
  return control.ctrl.ftype != FlitConfig;
endfunction

`define TB_CORRUPT_LINK(net, d, yy, xx) \
  link_fwd_t word_``net; \
  always @(negedge clk) begin \
    if (corrupt_request.armed && (corrupt_request.dir == d && corrupt_request.y == yy \
        && corrupt_request.x == xx || corrupt_request.other && corrupt_request.other_dir == d \
        && corrupt_request.other_y == yy && corrupt_request.other_x == xx) \
        && flit_matches(u_dut.u_mesh.net[yy][xx], corrupt_request.response, \
                        corrupt_request.data_only)) begin \
      word_``net = u_dut.u_mesh.net[yy][xx]; \
      word_``net.flit = word_``net.flit ^ FlitCodeW'(3); \
      corrupt_request.armed = 1'b0; \
      force u_dut.u_mesh.net[yy][xx].flit = word_``net.flit; \
      @(posedge clk); \
      #(FabricPeriod / 8); \
      release u_dut.u_mesh.net[yy][xx].flit; \
      corrupt_hits++; \
      $display("tb_top: flit corrupted on %s[%0d][%0d] at cycle %0d", `"net`", yy, xx, \
               fabric_cycle); \
    end \
  end

// Forces on members of link array elements, which slang refuses (see the credit hold)
`pragma diagnostic push
`pragma diagnostic ignore="-Wbad-procedural-force"
for (genvar y = 0; y < tmw_pkg::MeshY; y++) begin : g_corrupt_row
  for (genvar x = 0; x < tmw_pkg::MeshX - 1; x++) begin : g_corrupt_h
    `TB_CORRUPT_LINK(fwd_east, 0, y, x)
    `TB_CORRUPT_LINK(fwd_west, 1, y, x)
  end
end

for (genvar y = 0; y < tmw_pkg::MeshY - 1; y++) begin : g_corrupt_col
  for (genvar x = 0; x < tmw_pkg::MeshX; x++) begin : g_corrupt_v
    `TB_CORRUPT_LINK(fwd_north, 2, y, x)
    `TB_CORRUPT_LINK(fwd_south, 3, y, x)
  end
end
`pragma diagnostic pop

task automatic corrupt_next(int dir, int y, int x, bit response, bit data_only);
  corrupt_request = '{armed: 1'b1, dir: 2'(dir), y: 2'(y), x: 2'(x), other: 1'b0,
                      other_dir: 2'd0, other_y: 2'd0, other_x: 2'd0, response: response,
                      data_only: data_only};
endtask

// The same on whichever of two bundles carries a matching flit first
task automatic corrupt_next_either(int dir, int y, int x, int dir2, int y2, int x2, bit response,
                                   bit data_only);
  corrupt_request = '{armed: 1'b1, dir: 2'(dir), y: 2'(y), x: 2'(x), other: 1'b1,
                      other_dir: 2'(dir2), other_y: 2'(y2), other_x: 2'(x2),
                      response: response, data_only: data_only};
endtask

task automatic force_fault_map(ref_fault_map_t map);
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
  @(posedge clk);
  #(FabricPeriod / 4);
  faults_injected = 1'b1;
  kill_h = h;
  kill_v = v;
endtask

task automatic release_faults();
  @(posedge clk);
  #(FabricPeriod / 4);
  kill_h = '0;
  kill_v = '0;
endtask

// Live pairs have both routers alive and differ in source and destination
function automatic bit live_pair(ref_fault_map_t map, int src, int dst);
  return src != dst && !map.dead_router[src] && !map.dead_router[dst];
endfunction

// One 64-byte write and its read-back between every live pair under one fault map. A pair is
// delivered when both end in OKAY; the model gives the pairs that the protocol must deliver.
task automatic fault_map_run(ref_fault_map_t map, ref int live, ref int delivered,
                             ref int expected);
  axi_txn writes[$];
  axi_txn reads[$];
  int pair_src[$];
  int pair_dst[$];
  fabric_reset_pulse(20);
  force_fault_map(map);
  wait_fabric(4 * int'(Cfg.limits.hb_timeout) + 200);
  sb.fabric.set_map(map);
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
    if (sb.fabric.piece_outcome(pair_src[i], pair_dst[i], 1'b1, 1'b0) == 2'b01) expected++;
  end
  release_faults();
  sb.fabric.set_map('0);
endtask

function automatic int fault_site_first();
  int first = 0;
  void'($value$plusargs("first=%d", first));
  return first;
endfunction

function automatic int fault_site_count(int whole);
  int count = whole;
  void'($value$plusargs("maps=%d", count));
  return count;
endfunction

task automatic report_fraction(string what, int maps, int live, int delivered, int expected);
  $display("%s: %0d maps, %0d live pairs, %0d delivered (%.4f), model %0d (%.4f)", what, maps,
           live, delivered, live > 0 ? real'(delivered) / real'(live) : 0.0, expected,
           live > 0 ? real'(expected) / real'(live) : 0.0);
  if (delivered < expected) test_error($sformatf("%0d live pairs fewer delivered than the model",
                                                 expected - delivered));
endtask

// A FROZEN LINK
// The forward bundle from (1,0) to (2,0) is held at the codeword it carries while long
// writes stream over it. The heartbeat stops, so the receiver must declare the port dead at
// the second word, and the traffic must go on around the dead link.
bit        freeze_link = 1'b0;
link_fwd_t frozen_word;

// Forces on an element of a link array, which slang refuses (see the credit hold)
`pragma diagnostic push
`pragma diagnostic ignore="-Wbad-procedural-force"
always @(posedge freeze_link) begin
  faults_injected = 1'b1;
  @(negedge clk);
  frozen_word = u_dut.u_mesh.fwd_east[0][1];
  force u_dut.u_mesh.fwd_east[0][1] = frozen_word;
end

always @(negedge freeze_link) release u_dut.u_mesh.fwd_east[0][1];
`pragma diagnostic pop

task automatic test_fault_frozen();
  traffic_t c = traffic_default();
  watchdog_limit = fabric_cycle + 100_000;
  c.count = 30;
  c.max_len = 63;
  c.write_pct = 80;
  c.targets = 16'b0000_0000_0000_1100;
  traffic_stop = 1'b0;
  fork
    random_all(c, 16'b0000_0000_0000_0011);
  join_none
  wait_fabric(600);
  freeze_link = 1'b1;
  sb.fault_change(map_of(NumRouters + 1, -1));
  wait_fabric(200);
  check_frozen_ports();
  wait fork;
  drain(40_000);
  freeze_link = 1'b0;
endtask

// The receiver must have declared its west port dead for the missed heartbeat, a fatal
// control error, and the sender its east port once the receiver went silent.
task automatic check_frozen_ports();
  logic [31:0] status;
  logic [31:0] reason;
  logic error;
  u_apb.read(16'h1000 + 16'(16 * 2), status, error);
  u_apb.read(16'h1004 + 16'(16 * 2), reason, error);
  if (!status[3] || reason[14:12] != 3'd3) begin
    test_error($sformatf("DR-8: router 2 status %h reason %h, expected its W port dead for a fatal control error",
                         status, reason));
  end
  u_apb.read(16'h1000 + 16'(16 * 1), status, error);
  if (!status[1]) test_error($sformatf("DR-8: router 1 status %h, expected its E port dead", status));
endtask

// A LINK KILLED MID-PACKET
// Long writes stream over one link, which goes silent while a packet crosses it. The kill
// waits for a packet on either bundle of link (1,0)-(2,0) whose head crossed two cycles ago
// and whose tail has not, because a fixed cycle can fall after the last packet under another
// random stream. The receiver stores a head a cycle after it crosses and declares its port
// dead in the cycle after the first dead word, so a younger packet would not yet be open
// there. Only packets whose head was seen count.
task automatic kill_mid_packet(ref_fault_map_t map, int max_cycles);
  int open_east[NumVcs];  // cycles since the head, -1 outside a packet
  int open_west[NumVcs];
  int oldest = -1;
  longint deadline = fabric_cycle + longint'(max_cycles);
  link_ctrl_t east;
  link_ctrl_t west;
  foreach (open_east[v]) begin
    open_east[v] = -1;
    open_west[v] = -1;
  end
  while (fabric_cycle < deadline && oldest < 2) begin
    @(posedge clk);
    east = link_ctrl_t'(u_dut.u_mesh.fwd_east[0][1].ctrl[CtrlW-1:0]);
    west = link_ctrl_t'(u_dut.u_mesh.fwd_west[0][1].ctrl[CtrlW-1:0]);
    foreach (open_east[v]) begin
      if (open_east[v] >= 0) open_east[v]++;
      if (open_west[v] >= 0) open_west[v]++;
    end
    if (east.ctrl.valid && east.ctrl.ftype == FlitHead) open_east[east.ctrl.vc] = 0;
    if (east.ctrl.valid && east.ctrl.ftype == FlitTail) open_east[east.ctrl.vc] = -1;
    if (west.ctrl.valid && west.ctrl.ftype == FlitHead) open_west[west.ctrl.vc] = 0;
    if (west.ctrl.valid && west.ctrl.ftype == FlitTail) open_west[west.ctrl.vc] = -1;
    oldest = -1;
    foreach (open_east[v]) begin
      if (open_east[v] > oldest) oldest = open_east[v];
      if (open_west[v] > oldest) oldest = open_west[v];
    end
  end
  if (oldest < 2) begin
    test_error($sformatf("fault_link_mid: no packet open on link (1,0)-(2,0) within %0d cycles",
                         max_cycles));
  end
  $display("fault_link_mid: link killed at cycle %0d, %0d cycles after the head of an open packet",
           fabric_cycle, oldest);

  // The next word on the link is already the dead one
  #(FabricPeriod / 4);
  faults_injected = 1'b1;
  kill_h = map.dead_h;
  kill_v = map.dead_v;
endtask

task automatic test_fault_link_mid();
  traffic_t c = traffic_default();
  ref_fault_map_t map = map_of(NumRouters + 1, -1);  // link (1,0)-(2,0)
  watchdog_limit = fabric_cycle + 100_000;
  c.count = 30;
  c.max_len = 63;
  c.write_pct = 80;
  c.targets = 16'b0000_0000_0000_1100;
  traffic_stop = 1'b0;
  fork
    random_all(c, 16'b0000_0000_0000_0011);
  join_none
  wait_fabric(200);
  kill_mid_packet(map, 2000);
  sb.fault_change(map);
  wait fork;
  drain(40_000);
  release_faults();
endtask

// EVERY SINGLE FAULT
task automatic test_fault_single();
  int first = fault_site_first();
  int count = fault_site_count(NumFaults);
  int live = 0;
  int delivered = 0;
  int expected = 0;
  watchdog_limit = fabric_cycle + longint'(count) * 30_000;
  for (int site = first; site < first + count && site < NumFaults; site++) begin
    $display("fault_single: %s", site_name(site));
    fault_map_run(map_of(site, -1), live, delivered, expected);
  end
  report_fraction("fault_single", count, live, delivered, expected);
  drain(5000);
endtask

// TWO-FAULT MAPS
// Two different sites drawn from a fixed stream, so the same maps come back in every run.
task automatic test_fault_double();
  int first = fault_site_first();
  int count = fault_site_count(200);
  int live = 0;
  int delivered = 0;
  int expected = 0;
  watchdog_limit = fabric_cycle + longint'(count) * 30_000;
  for (int n = 0; n < first + count; n++) begin
    int a = (n * 7 + 3) % NumFaults;
    int b = (a + 1 + (n * 13 + n / 40) % (NumFaults - 1)) % NumFaults;
    if (n < first) continue;
    $display("fault_double: %s", map_name(map_of(a, b)));
    fault_map_run(map_of(a, b), live, delivered, expected);
  end
  report_fraction("fault_double", count, live, delivered, expected);
  drain(5000);
endtask

// SOFTWARE KILLS
localparam logic [15:0] RegLinkKillH = 16'h0020;
localparam logic [15:0] RegRouterKill = 16'h0028;

task automatic apb_write(logic [15:0] addr, logic [31:0] data);
  logic error;
  faults_injected = 1'b1;
  u_apb.write(addr, data, error);
  if (error) test_error($sformatf("APB write of %h to %h answered PSLVERR", data, addr));
endtask

// A router is killed with reads of its own tile outstanding at held slaves. Every one of
// them, and every read the tile starts afterwards, ends with exactly one SLVERR, and the rest
// of the mesh goes on around the dead router.
task automatic test_kill_router();
  int victim = 5;
  int unsigned bus = ini_bytes(victim);
  axi_txn held[$];
  sb_entry held_entry[$];
  axi_txn later[$];
  traffic_t c = traffic_default();
  watchdog_limit = fabric_cycle + 80_000;
  for (int i = 0; i < 24; i++) begin
    int dst = (i % 2 == 0) ? 6 : 9;
    axi_txn t = make_txn(victim, 1'b0, private_base(victim, dst) + addr_t'(64 * i),
                         PieceBytes / bus - 1, log2_bytes(bus), BurstIncr, i % 4);
    held.push_back(t);
  end
  slave_hold[6] = 1'b1;
  slave_hold[9] = 1'b1;
  foreach (held[i]) begin
    held_entry.push_back(sb.start(held[i]));
    ini_queue[victim].push_back(held[i]);
  end
  wait_fabric(300);
  apb_write(RegRouterKill, 32'(1) << victim);
  sb.fault_change(map_of(victim, -1));
  foreach (held_entry[i]) held_entry[i].allowed = AllowSlvErr;
  for (int i = 0; i < 8; i++) begin
    axi_txn t = make_txn(victim, 1'b0, private_base(victim, 2) + addr_t'(64 * i),
                         PieceBytes / bus - 1, log2_bytes(bus), BurstIncr, i % 4);
    issue(t);
    later.push_back(t);
  end
  foreach (held[i]) wait_txn(held[i]);
  foreach (later[i]) wait_txn(later[i]);
  slave_hold[6] = 1'b0;
  slave_hold[9] = 1'b0;
  foreach (held[i]) if (held[i].resp != RespSlvErr) test_error($sformatf("SR-5 %s ended %s",
      held[i].describe(), resp_name(held[i].resp)));
  c.count = 10;
  c.error_pct = 0;
  traffic_stop = 1'b0;
  random_all(c, ~(16'(1) << victim));
  drain(30_000);
endtask

// A link is killed by software under traffic that crosses it
task automatic test_kill_link();
  traffic_t c = traffic_default();
  ref_fault_map_t map = map_of(NumRouters + 1, -1);  // link (1,0)-(2,0)
  watchdog_limit = fabric_cycle + 100_000;
  c.count = 30;
  c.max_len = 63;
  c.write_pct = 70;
  c.targets = 16'b0000_0000_0000_1100;
  traffic_stop = 1'b0;
  fork
    random_all(c, 16'b0000_0000_0000_0011);
  join_none
  wait_fabric(600);
  apb_write(RegLinkKillH, 32'(1) << 1);
  sb.fault_change(map);
  wait fork;
  drain(40_000);
endtask

// A RANDOM LINK DIES UNDER RANDOM TRAFFIC
// Random bursts of every kind from every tile, 10 % critical, with slave latency and
// backpressure. A link drawn from the seed is forced dead while the traffic runs, so packets
// are cut on it in both directions. Every transaction must end once, as the model allows
// under either map, with correct data.
task automatic test_fault_random();
  traffic_t c = traffic_default();
  int unsigned count;
  int site = NumRouters + $urandom_range(NumLinks - 1);
  ref_fault_map_t map = map_of(site, -1);
  watchdog_limit = fabric_cycle + 100_000;
  c.count = 30;
  c.max_open = 12;
  if ($value$plusargs("count=%d", count)) c.count = count;
  random_knobs();
  traffic_stop = 1'b0;
  fork
    random_all(c, '1);
  join_none
  wait_fabric(200 + $urandom_range(200));
  $display("fault_random: %s dies at cycle %0d with %0d transactions open", site_name(site),
           fabric_cycle, sb.outstanding.size());
  force_fault_map(map);
  sb.fault_change(map);
  wait fork;
  drain(30_000);
  release_faults();
endtask
