// SAME-ID WRITES ACROSS ENDPOINT RESETS
// Two masters stream writes of one ID each to tile 6 while its endpoint is reset several times.
// A write that reaches the target during a reset is answered SLVERR and never runs, and the
// next write of the same ID can run at the slave before that SLVERR has reached its master,
// which both masters make likely by taking B in one cycle of ten.
// Every master writes the same four locations again and again on purpose, so the memory image
// at the end shows the order in which the slave ran them.
bit probe_stop = 1'b0;
sb_entry probe_log[NumTiles][$];  // every write of a master, in order of acceptance

task automatic probe_same_id_master(int tile, bit critical);
  int unsigned bus = ini_bytes(tile);
  int unsigned sent = 0;
  while (!probe_stop) begin
    axi_txn t;
    int unsigned pieces = $urandom_range(3) == 0 ? 2 : 1;
    addr_t offset = addr_t'(PieceBytes * (sent % 4));
    while (open_count(tile) >= 8 && !probe_stop) wait_ep(tile, 1);
    if (probe_stop) break;
    t = make_txn(tile, 1'b1, private_base(tile, 6) + addr_t'('h4000) + offset,
                 pieces * PieceBytes / bus - 1, log2_bytes(bus), BurstIncr, 2);
    t.user = critical;
    issue(t);
    probe_log[tile].push_back(sb.outstanding[sb.outstanding.size()-1]);
    sent++;
    wait_ep(tile, 1 + $urandom_range(2));
  end
endtask

// Older writes that ended SLVERR with nothing run, and a younger write of the same ID that
// ran before that SLVERR reached the master
function automatic int probe_count_passed(string who, int tile);
  sb_entry log[$] = probe_log[tile];
  int count = 0;
  int okay = 0;
  int failed = 0;
  foreach (log[i]) begin
    if (log[i].t.resp == RespOkay) okay++;
    else failed++;
    if (log[i].t.resp != RespSlvErr || log[i].consumed != 0) continue;
    for (int k = i + 1; k < log.size(); k++) begin
      if (log[k].last_exec_cycle >= 0 && log[k].last_exec_cycle < log[i].t.done_cycle) begin
        count++;
        if (count <= 3) begin
          $display("probe: %s ended SLVERR at cycle %0d, its younger %s ran at cycle %0d",
                   log[i].t.describe(), log[i].t.done_cycle, log[k].t.describe(),
                   log[k].last_exec_cycle);
        end
        break;
      end
    end
  end
  $display("probe: %s: %0d writes, %0d OKAY, %0d other, %0d passed by a younger write", who,
           log.size(), okay, failed, count);
  return count;
endfunction

task automatic probe_ep_reset_same_id();
  int target = 6;
  int resets = 6;
  int passed;
  void'($value$plusargs("resets=%d", resets));
  watchdog_limit = fabric_cycle + 20_000 + 800 * resets;
  random_knobs();

  // Slow B acceptance keeps the SLVERR of a cut write from its master for a while
  master_ready_pct[3] = 10;
  master_ready_pct[9] = 10;
  probe_stop = 1'b0;
  fork
    probe_same_id_master(3, 1'b1);
    probe_same_id_master(9, 1'b0);
  join_none
  wait_fabric(300);

  repeat (resets) begin
    int cycles = 6 + $urandom_range(30);
    $display("probe: endpoint reset of tile %0d for %0d cycles at cycle %0d, %0d writes open to it",
             target, cycles, fabric_cycle, open_to(target, 1'b1, 1'b0));
    check_ready_in_reset = 1'b1;
    ep_reset_pulse(target, cycles);
    check_ready_in_reset = 1'b0;
    wait_fabric(250 + $urandom_range(250));
  end
  probe_stop = 1'b1;
  wait fork;
  drain(10_000);

  passed = probe_count_passed("tile 3, critical", 3) + probe_count_passed("tile 9", 9);
  $display("probe: the scoreboard let %0d writes be passed over by a younger write of their ID",
           sb.passed_over);
  if (passed == 0) test_error("no write ran ahead of an older write cut by the reset");
endtask
