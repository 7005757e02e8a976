// FAULT INJECTION
// Faults are forced on the link nets of the mesh. A dead router is modelled by silencing
// every link that leaves it, a dead link by silencing both of its directions.
bit links_named = 1'b0;

task automatic force_fault_map(ref_fault_map_t map);
  test_error("the link nets of the mesh have no published names yet, so no fault is forced");
endtask

task automatic release_faults();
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

// A LINK KILLED MID-PACKET
// Long writes stream over one link, which goes silent while a packet crosses it.
task automatic test_fault_link_mid();
  traffic_t c = traffic_default();
  ref_fault_map_t map = map_of(NumRouters + 1, -1);  // link (1,0)-(2,0)
  watchdog_limit = fabric_cycle + 100_000;
  c.count = 60;
  c.max_len = 63;
  c.write_pct = 80;
  c.targets = 16'b0000_0000_0000_1100;
  traffic_stop = 1'b0;
  fork
    random_all(c, 16'b0000_0000_0000_0011);
  join_none
  wait_fabric(1500);
  force_fault_map(map);
  sb.fabric.set_map(map);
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
