// SLAVE HOLDS THE RESPONSE PAST THE TIMEOUT
// The slave stops for the NI timeout plus 500 cycles with a write, an error-region write and
// a read of a non-idempotent target outstanding. The resends find their entries pending and
// are parked, so each transaction ends once, with the slave's own response, and executes once.
task automatic test_hold_response();
  int src = 2;
  int dst = 5;
  int unsigned bus = ini_bytes(src);
  axi_txn step[3];
  watchdog_limit = fabric_cycle + 30_000;
  step[0] = make_txn(src, 1'b1, private_base(src, dst) + addr_t'('h100), PieceBytes / bus - 1,
                     log2_bytes(bus), BurstIncr, 1);
  step[1] = make_txn(src, 1'b1, error_base(src, dst), 0, log2_bytes(bus), BurstIncr, 2);
  step[2] = make_txn(src, 1'b0, private_base(src, dst) + addr_t'('h200), PieceBytes / bus - 1,
                     log2_bytes(bus), BurstIncr, 3);
  slave_hold[dst] = 1'b1;
  foreach (step[i]) issue(step[i]);
  wait_fabric(int'(Cfg.limits.ni_timeout) + 500);
  foreach (step[i]) begin
    if (step[i].done) test_error($sformatf("DR-4 %s ended %s while the slave held it",
                                           step[i].describe(), resp_name(step[i].resp)));
  end
  slave_hold[dst] = 1'b0;
  foreach (step[i]) wait_txn(step[i]);
  drain(5000);
endtask

// ONE CORRUPTED RESPONSE COPY OF A CRITICAL READ
// Tile 0 reads tile 6 critically. The copy on Extended-YX runs south over (2,1)-(2,0), where
// one of its data flits is corrupted. The master must get the other copy's data. Three rounds
// stay below the uncorrectable-flit threshold of four, so the port must stay alive.
task automatic test_crit_corrupt();
  int src = 0;
  int dst = 6;
  int unsigned bus = ini_bytes(src);
  axi_txn setup;
  axi_txn read;
  watchdog_limit = fabric_cycle + 30_000;
  setup = make_txn(src, 1'b1, private_base(src, dst), PieceBytes / bus - 1, log2_bytes(bus),
                   BurstIncr, 0);
  issue(setup);
  wait_txn(setup);
  for (int round = 0; round < 3; round++) begin
    corrupt_hits = 0;
    corrupt_next(3, 0, 2, 1'b1, 1'b1);
    read = make_txn(src, 1'b0, private_base(src, dst), PieceBytes / bus - 1, log2_bytes(bus),
                    BurstIncr, round);
    read.user = 1'b1;
    issue(read);
    wait_txn(read);
    if (corrupt_hits != 1) test_error("DR-11: no response flit was corrupted on (2,1)-(2,0)");
    if (read.resp != RespOkay) test_error($sformatf("DR-11 %s ended %s", read.describe(),
                                                    resp_name(read.resp)));
    wait_fabric(100);
  end
  corrupt_request.armed = 1'b0;
  drain(5000);
endtask

// ONE LOST RESPONSE, THEN MORE TRAFFIC TO THE SAME TARGET
// Responses from tile 6 to tile 0 leave router (2,1) south on Extended-YX or west on
// Extended-XY, depending on the algorithm of the request and on the health bits that an
// earlier timeout set. One write response and one read response are corrupted on whichever
// of the two they take. The write is resent and answered from the response cache, the read
// is executed again, and sixty more transactions to the same target keep flowing meanwhile.
task automatic lost_response_case(bit write);
  int src = 0;
  int dst = 6;
  int unsigned bus = ini_bytes(src);
  axi_txn first;
  axi_txn more[$];
  corrupt_hits = 0;
  corrupt_next_either(3, 0, 2, 1, 1, 1, 1'b1, write ? 1'b0 : 1'b1);
  first = make_txn(src, write, private_base(src, dst) + addr_t'('h400), PieceBytes / bus - 1,
                   log2_bytes(bus), BurstIncr, 1);
  issue(first);
  wait_fabric(50);
  for (int i = 0; i < 60; i++) begin
    axi_txn t = make_txn(src, i % 2 == 0, private_base(src, dst) + addr_t'('h800 + 64 * i),
                         PieceBytes / bus - 1, log2_bytes(bus), BurstIncr, 2 + i % 3);
    issue(t);
    more.push_back(t);
  end
  wait_txn(first);
  foreach (more[i]) wait_txn(more[i]);
  if (corrupt_hits != 1) begin
    test_error($sformatf("DR-2: no %s response flit was corrupted leaving (2,1)",
                         write ? "write" : "read"));
  end
  if (first.resp != RespOkay) test_error($sformatf("DR-2 %s ended %s", first.describe(),
                                                   resp_name(first.resp)));
endtask

// A read of a non-idempotent target whose response is lost must not execute twice: its
// resend is answered SLVERR.
task automatic lost_response_non_idempotent();
  int src = 0;
  int dst = 5;
  int unsigned bus = ini_bytes(src);
  axi_txn read;
  sb_entry e;
  corrupt_hits = 0;
  corrupt_next_either(3, 0, 1, 1, 1, 0, 1'b1, 1'b1);
  read = make_txn(src, 1'b0, private_base(src, dst) + addr_t'('h400), PieceBytes / bus - 1,
                  log2_bytes(bus), BurstIncr, 1);
  e = sb.start(read);
  e.allowed = AllowSlvErr;
  ini_queue[src].push_back(read);
  wait_txn(read);
  if (corrupt_hits != 1) test_error("no response flit was corrupted leaving (1,1)");
endtask

task automatic test_lost_response();
  watchdog_limit = fabric_cycle + 40_000;
  lost_response_case(1'b1);
  lost_response_case(1'b0);
  lost_response_non_idempotent();
  drain(5000);
endtask

// RESEND OF A PARTIAL-STROBE WRITE
// A write with sparse strobes from tile 0 to tile 6 loses a data flit on (1,0)-(2,0), so the
// target answers NACK and the write is resent from the retention buffer. The bytes whose
// strobes were off must stay as they were, which the memory image at the end checks.
// Narrow and lost-response forms: the window is first written in full, then a narrow
// unaligned write with sparse strobes loses a data flit and is resent, and a sparse full-width
// write loses its response, so its resend is answered from the response cache. The bytes
// outside the strobes must keep the first write's data and every write executes once.
task automatic strobe_resend_narrow();
  int src = 0;
  int dst = 6;
  int unsigned bus = ini_bytes(src);
  addr_t where = private_base(src, dst) + addr_t'('h900);
  axi_txn fill;
  axi_txn narrow;
  axi_txn sparse;
  axi_txn read;
  fill = make_txn(src, 1'b1, where, PieceBytes / bus - 1, log2_bytes(bus), BurstIncr, 4);
  issue(fill);
  wait_txn(fill);

  corrupt_hits = 0;
  corrupt_next(0, 0, 1, 1'b0, 1'b1);
  narrow = make_txn(src, 1'b1, where + 3, 12, 2, BurstIncr, 4);
  fill_random(narrow, 50);
  issue(narrow);
  wait_txn(narrow);
  if (corrupt_hits != 1) test_error("DR-13: no data flit of the narrow write was corrupted on (1,0)-(2,0)");
  if (narrow.resp != RespOkay) test_error($sformatf("DR-13 %s ended %s", narrow.describe(),
                                                    resp_name(narrow.resp)));

  corrupt_hits = 0;
  corrupt_next_either(3, 0, 2, 1, 1, 1, 1'b1, 1'b0);
  sparse = make_txn(src, 1'b1, where, PieceBytes / bus - 1, log2_bytes(bus), BurstIncr, 4);
  fill_random(sparse, 25);
  issue(sparse);
  wait_txn(sparse);
  if (corrupt_hits != 1) test_error("DR-13: the response of the sparse write was not corrupted");
  if (sparse.resp != RespOkay) test_error($sformatf("DR-13 %s ended %s", sparse.describe(),
                                                    resp_name(sparse.resp)));
  read = make_txn(src, 1'b0, where, PieceBytes / bus - 1, log2_bytes(bus), BurstIncr, 4);
  issue(read);
  wait_txn(read);
endtask

task automatic test_strobe_resend();
  int src = 0;
  int dst = 6;
  int unsigned bus = ini_bytes(src);
  axi_txn write;
  axi_txn read;
  string variant = "";
  watchdog_limit = fabric_cycle + 30_000;
  if ($value$plusargs("variant=%s", variant) && variant == "narrow") begin
    strobe_resend_narrow();
    drain(5000);
    return;
  end
  for (int round = 0; round < 3; round++) begin
    corrupt_hits = 0;
    corrupt_next(0, 0, 1, 1'b0, 1'b1);
    write = make_txn(src, 1'b1, private_base(src, dst) + addr_t'('h600), PieceBytes / bus - 1,
                     log2_bytes(bus), BurstIncr, round);
    fill_random(write, 30);
    issue(write);
    wait_txn(write);
    if (corrupt_hits != 1) test_error("DR-13: no request flit was corrupted on (1,0)-(2,0)");
    if (write.resp != RespOkay) test_error($sformatf("DR-13 %s ended %s", write.describe(),
                                                     resp_name(write.resp)));
    read = make_txn(src, 1'b0, write.addr, write.len, write.size, BurstIncr, round);
    issue(read);
    wait_txn(read);
  end
  drain(5000);
endtask

// SAME-ID READS ACROSS A RE-EXECUTION
// Tile 0 reads one shared location of tile 6 twice with one ID. The first response is lost,
// tile 1 then writes the location, and the resend of the first read executes again and
// returns the new value. The second read must then not return the old value.
task automatic test_reread_order();
  int src = 0;
  int dst = 6;
  addr_t where = shared_base(dst) + addr_t'('h80);
  axi_txn first;
  axi_txn second;
  axi_txn writer;
  byte unsigned old_value[8];
  byte unsigned new_value[8];
  bit first_new;
  bit second_old;
  watchdog_limit = fabric_cycle + 30_000;
  foreach (old_value[i]) old_value[i] = init_byte(where + addr_t'(i));
  corrupt_hits = 0;
  corrupt_next(3, 0, 2, 1'b1, 1'b1);
  first = make_txn(src, 1'b0, where, 0, 3, BurstIncr, 7);
  second = make_txn(src, 1'b0, where, 0, 3, BurstIncr, 7);
  first.shared = 1'b1;
  second.shared = 1'b1;
  issue(first);
  issue(second);
  wait_fabric(300);
  writer = make_txn(1, 1'b1, where, 0, 3, BurstIncr, 0);
  writer.shared = 1'b1;
  foreach (new_value[i]) begin
    do writer.data[i] = 8'($urandom); while (writer.data[i] == old_value[i]);
    new_value[i] = writer.data[i];
  end
  issue(writer);
  wait_txn(first);
  wait_txn(second);
  if (corrupt_hits != 1) test_error("SR-2: no response flit was corrupted on (2,1)-(2,0)");
  first_new = 1'b1;
  second_old = 1'b1;
  foreach (new_value[i]) begin
    first_new &= first.data[i] == new_value[i];
    second_old &= second.data[i] == old_value[i];
  end
  $display("reread_order: first read %s, second read %s", first_new ? "new" : "old",
           second_old ? "old" : "new");
  if (first_new && second_old) test_error("SR-2: same-ID read order went backwards");
  drain(5000);
endtask
