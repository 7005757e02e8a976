// EARLY RE-SEND AFTER A RESTORE
// Tile 0 reads tile 6 twice with different IDs, R0 and then R1, both on Extended-XY. Both
// first copies are swallowed on (0,0)-(1,0), so both time out and set the Extended-XY health
// bit. R0's resend on Extended-YX is swallowed on (1,1)-(2,1), and R1's resend, which passes,
// reaches tile 6 before R0 has run there and is NACKed early. A restore then clears the
// health bits. R0 times out a second time, which sets the Extended-YX health bit, and ends
// with SLVERR. R1's early copy is then due. It must leave on the preferred algorithm,
// Extended-XY, and R1 must end OKAY after one execution. On Extended-YX the copy is swallowed
// once more, its timeout is R1's second failure, and R1 ends with SLVERR although Extended-XY
// is healthy.

// First head of a request copy of tile 0 leaving its router after a given cycle, or -1. The
// first hop tells the algorithm: east on Extended-XY, north on Extended-YX.
function automatic int leaving_zero(int dst, int seq, int attempt, longint after);
  foreach (link_heads[i]) begin
    head_t h = link_heads[i].head;
    if (link_heads[i].cycle <= after || link_heads[i].y != 0 || link_heads[i].x != 0) continue;
    if (!(link_heads[i].dir inside {DirEast, DirNorth})) continue;
    if (h.src != 0 || int'(h.dst) != dst || h.opcode != OpRead || int'(h.attempt) != attempt) continue;
    if (seq >= 0 && int'(h.seq) != seq) continue;
    return i;
  end
  return -1;
endfunction

task automatic resend_early_after_restore();
  int src = 0;
  int dst = 6;
  int unsigned bus = ini_bytes(src);
  int unsigned timeout = int'(Cfg.limits.ni_timeout);
  axi_txn r0;
  axi_txn r1;
  int first0, first1, resend1, nack1, early1;  // indices of link_heads
  int seq0, seq1;
  int resends_yx, copies_xy;
  longint restored;
  int unsigned reads_before;
  watchdog_limit = fabric_cycle + 6 * timeout + 4000;
  // The uncorrectable threshold is zero (detector off), so no port dies of the swallowed heads
  apb_write_check(RegFaultCtrl, FaultCtrlReset & 32'hFFFF_FF00);
  watch_bundle(DirEast, 0, 0, 1'b1);
  watch_bundle(DirNorth, 0, 0, 1'b1);
  watch_bundle(DirEast, 1, 1, 1'b1);
  watch_bundle(DirSouth, 0, 0, 1'b1);
  wait_fabric(20);
  reads_before = slave_ar_taken[dst][src];

  // Both first copies vanish, then R0's resend
  swallow_left[DirEast][0][0] = 2;
  swallow_left[DirEast][1][1] = 1;
  r0 = make_txn(src, 1'b0, private_base(src, dst) + addr_t'('h400), PieceBytes / bus - 1,
                log2_bytes(bus), BurstIncr, 1);
  expect_slverr(r0);
  wait_fabric(60);
  r1 = make_txn(src, 1'b0, private_base(src, dst) + addr_t'('h440), PieceBytes / bus - 1,
                log2_bytes(bus), BurstIncr, 2);
  issue(r1);

  // R1's resend passes and is NACKed early, then the restore. The next copy on Extended-YX is
  // swallowed again.
  first0 = -1;
  first1 = -1;
  resend1 = -1;
  nack1 = -1;
  while (nack1 < 0 && fabric_cycle < watchdog_limit && !r0.done) begin
    @(posedge clk);
    first0 = leaving_zero(dst, -1, 0, r0.start_cycle);
    seq0 = first0 >= 0 ? int'(link_heads[first0].head.seq) : -1;
    seq1 = (seq0 + 1) % (1 << SeqW);
    resend1 = leaving_zero(dst, seq1, 1, 0);
    foreach (link_heads[i]) begin
      head_t h = link_heads[i].head;
      if (h.src == dst && h.dst == src && h.opcode == OpNack && int'(h.seq) == seq1
          && h.status == 2'(NackEarly)) nack1 = i;
    end
  end
  if (nack1 < 0) begin
    test_error("R1's resend was not NACKed early before R0 ended");
    return;
  end
  if (swallow_left[DirEast][1][1] != 0) test_error("R0's resend was not swallowed");
  swallow_left[DirEast][1][1] = 1;
  apb_write(RegRestore, 32'h1);
  restored = fabric_cycle;

  wait_txn(r0);
  wait_txn(r1);
  wait_fabric(100);

  // The sequence of events
  first1 = leaving_zero(dst, seq1, 0, 0);
  early1 = resend1 >= 0 ? leaving_zero(dst, seq1, 1, link_heads[resend1].cycle) : -1;
  resends_yx = count_on(DirNorth, 0, 0, src, dst, OpRead, seq1, 1, 0, fabric_cycle);
  copies_xy = count_on(DirEast, 0, 0, src, dst, OpRead, seq1, 1, 0, fabric_cycle);
  $display("resend_early_after_restore: R0 seq %0d left at %0d and ended %s at %0d; R1 seq %0d left at %0d, resent at %0d, NACKed early at %0d, restore at %0d",
           seq0, first0 >= 0 ? link_heads[first0].cycle : -1, resp_name(r0.resp), r0.done_cycle, seq1,
           first1 >= 0 ? link_heads[first1].cycle : -1, resend1 >= 0 ? link_heads[resend1].cycle : -1,
           link_heads[nack1].cycle, restored);
  $display("resend_early_after_restore: R1's early copy left at %0d on %s, R1 ended %s at %0d after %0d executions at tile 6",
           early1 >= 0 ? link_heads[early1].cycle : -1,
           early1 < 0 ? "no path" : link_heads[early1].dir == DirEast ? "Extended-XY" : "Extended-YX",
           resp_name(r1.resp), r1.done_cycle, slave_ar_taken[dst][src] - reads_before);
  if (first0 < 0 || first1 < 0) test_error("the first copies of R0 and R1 were not seen leaving tile 0");
  if (swallow_left[DirEast][0][0] != 0) test_error("the first copies were not both swallowed");
  if (resend1 < 0 || link_heads[resend1].dir != DirNorth) test_error("R1's resend did not leave on Extended-YX");
  if (r0.resp != RespSlvErr) test_error($sformatf("R0 ended %s, SLVERR expected", resp_name(r0.resp)));
  if (r1.resp != RespOkay) test_error($sformatf("R1 ended %s, OKAY expected", resp_name(r1.resp)));
  if (early1 < 0) test_error("R1's early copy was not seen leaving tile 0 again");
  else if (link_heads[early1].dir != DirEast) test_error("R1's early copy left on Extended-YX");
  if (resends_yx != 1 || copies_xy != 1) begin
    test_error($sformatf("R1 sent %0d copies with attempt 1 on Extended-YX and %0d on Extended-XY, one each expected",
                         resends_yx, copies_xy));
  end
  if (slave_ar_taken[dst][src] - reads_before != 1) begin
    test_error($sformatf("tile 6 ran %0d reads of tile 0, R1 once expected", slave_ar_taken[dst][src] - reads_before));
  end
  swallow_left[DirEast][1][1] = 0;
  drain(3000);
endtask

task automatic test_resend();
  string name = "";
  void'($value$plusargs("case=%s", name));
  case (name)
    "early_after_restore": resend_early_after_restore();
    default: test_error($sformatf("no resend case '%s'", name));
  endcase
endtask
