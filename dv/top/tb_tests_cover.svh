// SECOND RESPONSE COPY WHOSE PATH IS LOST
// Tile 0 reads tile 6 as a critical transaction, so tile 6 answers on both algorithms, the
// Extended-XY copy first (west from (2,1)) and then the Extended-YX copy (south from (2,1)).
// Credits of the class 0 response VC on (2,1) west to (1,1) are withheld, and a write
// response from tile 6 to tile 5 waits in the local input of router (2,1) ahead of the read's
// XY copy, so that copy takes the last credit of the local input and the YX copy cannot
// start. Link (2,0)-(2,1) is then killed by software. The routing model must show that router
// (2,1) itself now rules the YX path to tile 0 out while the XY path stays. The target NI
// must drop the waiting copy as unreachable (one target unreachable event, none at an
// initiator). After a restore of that link the held link is killed, and the read must end
// with one OKAY and correct data from its resend.
localparam int EventUnreachable = 8;

// The slave has seen the request of a transaction still open
function automatic bit seen_at_slave(axi_txn t);
  foreach (sb.outstanding[i]) begin
    if (sb.outstanding[i].t == t) return sb.outstanding[i].first_exec_valid >= 0;
  end
  return 1'b0;
endfunction

task automatic test_resp_skip();
  int src = 0;
  int dst = 6;
  int unsigned bus = ini_bytes(src);
  ref_fault_map_t map = map_of(NumRouters + NumHLinks + 2, -1);  // link (2,0)-(2,1)
  ref_path_t yx_path;
  axi_txn setup;
  axi_txn blocker;
  axi_txn read;
  logic [31:0] tgt_before, tgt_after, ini_before, ini_after;
  watchdog_limit = fabric_cycle + 30_000;

  // Expected verdicts from the routing model
  yx_path = walk(compute_dr(map), dst, src, RefYx);
  if (yx_path.outcome != OutUnreachable || yx_path.hops != 0) begin
    test_error($sformatf("routing model: YX from %0d to %0d is not refused at its source under %s",
                         dst, src, map_name(map)));
  end
  if (!reachable(map, dst, src, RefXy)) begin
    test_error($sformatf("routing model: XY from %0d to %0d lost under %s", dst, src,
                         map_name(map)));
  end

  setup = make_txn(src, 1'b1, private_base(src, dst), PieceBytes / bus - 1, log2_bytes(bus),
                   BurstIncr, 0);
  issue(setup);
  wait_txn(setup);

  // Use up the credits of the held VC with responses from tile 6 to tile 5
  hold_prepare(DirWest, 1, 1, VcRsp0);
  wait_fabric(20);
  hold_start();
  while (hold_available() > 0) begin
    int unsigned bus5 = ini_bytes(5);
    bit write = hold_available() < 5;
    axi_txn t = make_txn(5, write, private_base(5, dst) + addr_t'(64 * hold_available()),
                         PieceBytes / bus5 - 1, log2_bytes(bus5), BurstIncr, 1);
    issue(t);
    wait_txn(t);
    wait_fabric(20);
  end
  $display("resp_skip: router (2,1) holds no credit of VC %0d west at cycle %0d", VcRsp0,
           fabric_cycle);

  blocker = make_txn(5, 1'b1, private_base(5, dst) + addr_t'('h800), PieceBytes / ini_bytes(5) - 1,
                     log2_bytes(ini_bytes(5)), BurstIncr, 2);
  issue(blocker);
  while (!seen_at_slave(blocker)) @(posedge clk);
  wait_fabric(40);

  apb_read(RegCntTgt + 4 * EventUnreachable, tgt_before);
  apb_read(RegCntIni + 4 * EventUnreachable, ini_before);
  read = make_txn(src, 1'b0, private_base(src, dst), PieceBytes / bus - 1, log2_bytes(bus),
                  BurstIncr, 1);
  read.user = 1'b1;
  issue(read);
  while (!seen_at_slave(read)) @(posedge clk);
  wait_fabric(60);
  if (read.done) test_error("the critical read ended while its response was held");

  apb_write(RegLinkKillV, 32'(1) << 2);
  sb.fault_change(map);
  wait_fabric(100);
  if (read.done) test_error("the critical read ended before the hold was released");
  apb_read(RegCntTgt + 4 * EventUnreachable, tgt_after);
  apb_read(RegCntIni + 4 * EventUnreachable, ini_after);
  $display("resp_skip: target unreachable %0d to %0d, initiator unreachable %0d to %0d",
           tgt_before, tgt_after, ini_before, ini_after);
  if (tgt_after - tgt_before != 1) begin
    test_error($sformatf("%0d response copies dropped as unreachable at targets, expected 1",
                         tgt_after - tgt_before));
  end
  if (ini_after != ini_before) begin
    test_error($sformatf("%0d unreachable events at initiators, expected none",
                         ini_after - ini_before));
  end

  // Bring (2,0)-(2,1) back, then free the held copies by killing the held link. An idle
  // credit word never carries a response VC here, so the withheld credits cannot be
  // refunded. The XY copy is drained with the link, and the read must end OKAY after its
  // timeout from a resend answered on Extended-YX.
  apb_write(RegLinkKillV, 32'h0);
  begin
    logic [31:0] status;
    logic [31:0] other;
    int attempts = 0;
    do begin
      sb.fault_change('0);
      apb_write(RegRestore, 32'h1);
      attempts++;
      wait_fabric(60);
      apb_read(router_reg(2, 0), status);
      apb_read(router_reg(6, 0), other);
    end while ((status[3:0] | other[3:0]) != '0 && attempts < 2);
    if ((status[3:0] | other[3:0]) != '0) test_error("(2,0)-(2,1) still dead after the restores");
  end
  if (read.done) test_error("the critical read ended while its XY copy was still held");
  apb_write(RegLinkKillH, 32'(1) << 4);
  sb.fault_change(map_of(NumRouters + 4, -1));  // link (1,1)-(2,1)
  wait_fabric(20);
  hold_mode = HoldOff;
  hold_tracking = 1'b0;

  wait_txn(read);
  wait_txn(blocker);
  if (read.resp != RespOkay) test_error($sformatf("%s ended %s", read.describe(),
                                                  resp_name(read.resp)));
  drain(5000);
endtask
