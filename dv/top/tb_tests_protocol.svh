// PROTOCOL COUNTEREXAMPLES
// Directed forms of the model-checking counterexamples that the ports can produce. The
// default configuration makes tile 5 non-idempotent, so tile 6 stands in for an idempotent
// target.

// A resend of a read that already executed reaches a target whose outstanding table is full
// of reads held at the slave. The completions must still get through the filter, and the
// resend must then execute again.
task automatic protocol_filter_reexec();
  int src = 0;
  int dst = 6;
  int unsigned bus = ini_bytes(src);
  axi_txn first;
  axi_txn filler[$];
  watchdog_limit = fabric_cycle + 30_000;
  corrupt_hits = 0;
  corrupt_next_either(3, 0, 2, 1, 1, 1, 1'b1, 1'b1);
  first = make_txn(src, 1'b0, private_base(src, dst) + addr_t'('h300), PieceBytes / bus - 1,
                   log2_bytes(bus), BurstIncr, 2);
  issue(first);
  while (corrupt_hits == 0 && !first.done) @(posedge clk);
  slave_hold[dst] = 1'b1;
  for (int tile = 1; tile < NumTiles; tile++) begin
    for (int i = 0; i < 4; i++) begin
      int unsigned tile_bus = ini_bytes(tile);
      axi_txn t = make_txn(tile, 1'b0, private_base(tile, dst) + addr_t'(64 * i),
                           PieceBytes / tile_bus - 1, log2_bytes(tile_bus), BurstIncr, i);
      issue(t);
      filler.push_back(t);
    end
  end
  wait_fabric(int'(Cfg.limits.ni_timeout) + 300);
  slave_hold[dst] = 1'b0;
  wait_txn(first);
  foreach (filler[i]) wait_txn(filler[i]);
  if (corrupt_hits != 1) test_error("no response flit of the first read was corrupted");
  if (first.resp != RespOkay) test_error($sformatf("resent read ended %s", resp_name(first.resp)));
  drain(5000);
endtask

task automatic test_protocol();
  string name = "";
  void'($value$plusargs("case=%s", name));
  case (name)
    "filter_reexec_no_entry": protocol_filter_reexec();
    default: test_error($sformatf("no top-level form of protocol case '%s'", name));
  endcase
endtask
