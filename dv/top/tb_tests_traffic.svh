// SMOKE
// One 64-byte write and its read-back from every initiator to every target, then one read
// and one write to an unmapped address from every initiator.
task automatic smoke_master(int tile);
  axi_txn writes[NumTiles];
  axi_txn reads[NumTiles];
  axi_txn stray[2];
  int unsigned bus = ini_bytes(tile);
  for (int target = 0; target < NumTiles; target++) begin
    writes[target] = make_txn(tile, 1'b1, private_base(tile, target) + 64 * tile,
                              PieceBytes / bus - 1, log2_bytes(bus), BurstIncr, target % 4);
    issue(writes[target]);
  end
  foreach (writes[target]) wait_txn(writes[target]);
  for (int target = 0; target < NumTiles; target++) begin
    reads[target] = make_txn(tile, 1'b0, private_base(tile, target) + 64 * tile,
                             PieceBytes / bus - 1, log2_bytes(bus), BurstIncr, target % 4);
    issue(reads[target]);
  end
  foreach (reads[target]) wait_txn(reads[target]);
  stray[0] = make_txn(tile, 1'b1, unmapped_addr() & ~addr_t'(4095), 1, 2, BurstIncr, 1);
  stray[1] = make_txn(tile, 1'b0, unmapped_addr() & ~addr_t'(4095), 3, 2, BurstIncr, 2);
  issue(stray[0]);
  issue(stray[1]);
  wait_txn(stray[0]);
  wait_txn(stray[1]);
endtask

task automatic test_smoke();
  watchdog_limit = fabric_cycle + 40_000;
  for (int tile = 0; tile < NumTiles; tile++) begin
    automatic int m = tile;
    fork
      smoke_master(m);
    join_none
  end
  wait fork;
  drain(5000);
  if (sb.completed != NumTiles * (2 * NumTiles + 2)) begin
    test_error($sformatf("%0d transactions completed, expected %0d", sb.completed,
                         NumTiles * (2 * NumTiles + 2)));
  end
endtask

// RANDOM TRAFFIC
task automatic test_random();
  traffic_t c = traffic_default();
  int unsigned count;
  if ($value$plusargs("count=%d", count)) c.count = count;
  watchdog_limit = fabric_cycle + 400_000;
  random_knobs();
  random_all(c, '1);
  drain(30_000);
  if (sb.resp_count[RespOkay] == 0 || sb.resp_count[RespDecErr] == 0) begin
    test_error("random traffic saw no OKAY or no DECERR response");
  end
endtask

// EXCLUSIVE PAIRS
// Two IDs of one initiator take turns on one memory target, so a monitor shared by both IDs
// would fail every write.
task automatic excl_pair(int tile, int target, int id_a, int id_b, bit spoil);
  int unsigned bus = ini_bytes(tile);
  int unsigned size = (bus < 8) ? log2_bytes(bus) : 3;
  addr_t addr_a = private_base(tile, target) + addr_t'('h0800);
  addr_t addr_b = private_base(tile, target) + addr_t'('h0840);
  axi_txn step[$];
  step.push_back(make_txn(tile, 1'b0, addr_a, 1, size, BurstIncr, id_a));
  step.push_back(make_txn(tile, 1'b0, addr_b, 1, size, BurstIncr, id_b));
  if (spoil) step.push_back(make_txn(tile, 1'b1, addr_a, 0, size, BurstIncr, id_b));
  step.push_back(make_txn(tile, 1'b1, addr_a, 1, size, BurstIncr, id_a));
  step.push_back(make_txn(tile, 1'b1, addr_b, 1, size, BurstIncr, id_b));
  foreach (step[i]) begin
    step[i].lock = !(spoil && i == 2);
    issue(step[i]);
    wait_txn(step[i]);
    wait_fabric(8);
  end
  foreach (step[i]) begin
    logic [1:0] want = (spoil && i == 3) ? RespOkay : (spoil && i == 2) ? RespOkay : RespExOkay;
    if (step[i].resp != want) begin
      test_error($sformatf("DR-10 %s: %s, expected %s", step[i].describe(),
                           resp_name(step[i].resp), resp_name(want)));
    end
  end
endtask

task automatic test_excl();
  watchdog_limit = fabric_cycle + 60_000;
  excl_pair(5, 4, 1, 2, 1'b0);
  excl_pair(0, 7, 3, 9, 1'b0);
  excl_pair(14, 8, 0, 15, 1'b0);
  excl_pair(10, 11, 6, 7, 1'b0);
  excl_pair(3, 0, 4, 5, 1'b0);
  excl_pair(6, 4, 1, 2, 1'b1);
  drain(5000);
endtask

// LATE WRITE DATA
// AW goes out, W is held past the NI timeout, and reads to the same target follow the AW.
task automatic late_wdata_case(int tile, int target, bit critical);
  int unsigned bus = ini_bytes(tile);
  axi_txn write = make_txn(tile, 1'b1, private_base(tile, target), PieceBytes / bus - 1,
                           log2_bytes(bus), BurstIncr, 2);
  axi_txn reads[4];
  axi_txn check;
  longint released;
  write.hold_wdata = 1'b1;
  write.user = critical;
  issue(write);
  while (!write.issued) @(posedge clk);
  foreach (reads[i]) begin
    reads[i] = make_txn(tile, 1'b0, private_base(tile, target) + addr_t'('h1000) + 64 * i,
                        PieceBytes / bus - 1, log2_bytes(bus), BurstIncr, i % 2);
    reads[i].user = critical;
    issue(reads[i]);
  end
  wait_fabric(int'(Cfg.limits.ni_timeout) + 500);
  released = fabric_cycle;
  write.wdata_released = 1'b1;
  foreach (reads[i]) begin
    wait_txn(reads[i]);
    if (reads[i].resp != RespOkay) test_error($sformatf("DR-6 %s ended %s", reads[i].describe(),
                                                        resp_name(reads[i].resp)));
    $display("late_wdata: tile %0d to %0d%s read %0d done %0d cycles after its AR%s", tile,
             target, critical ? " critical" : "", i, reads[i].done_cycle - reads[i].request_cycle,
             reads[i].done_cycle < released ? ", ahead of the write data" : ", after the write data");
  end
  wait_txn(write);
  if (write.resp != RespOkay) test_error($sformatf("DR-6 %s ended %s", write.describe(),
                                                   resp_name(write.resp)));
  check = make_txn(tile, 1'b0, write.addr, write.len, write.size, BurstIncr, 2);
  issue(check);
  wait_txn(check);
endtask

task automatic test_late_wdata();
  watchdog_limit = fabric_cycle + 40_000;
  late_wdata_case(1, 6, 1'b0);
  late_wdata_case(9, 4, 1'b0);
  late_wdata_case(13, 2, 1'b1);
  drain(5000);
endtask

// THROUGHPUT
// Every initiator keeps 64-byte reads and writes to uniform random targets in flight. A
// completed transaction counts six flits: a write carries five flits out and one back, a read
// one out and five back.
task automatic test_throughput();
  traffic_t c = traffic_default();
  int unsigned warmup = 3000;
  int unsigned window = 10000;
  int unsigned count_before;
  real accepted;
  void'($value$plusargs("warmup=%d", warmup));
  void'($value$plusargs("window=%d", window));
  watchdog_limit = fabric_cycle + longint'(warmup + window) + 60_000;
  c.count = 1 << 30;
  c.max_open = 40;
  c.full_pieces = 1'b1;
  c.critical_pct = 0;
  c.window = 1 << 16;
  traffic_stop = 1'b0;
  fork
    random_all(c, '1);
  join_none
  wait_fabric(warmup);
  count_before = sb.completed;
  wait_fabric(window);
  accepted = real'(sb.completed - count_before) * 6.0 / real'(NumTiles) / real'(window);
  $display("throughput: %0d transactions in %0d fabric cycles, %.3f flits per node per cycle, target 0.5%s",
           sb.completed - count_before, window, accepted, accepted < 0.5 ? ", MISSED" : "");
  if (accepted < 0.5) test_error("throughput target missed");
  traffic_stop = 1'b1;
  wait fork;
  drain(20_000);
endtask
