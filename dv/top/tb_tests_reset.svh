// FABRIC RESET ALONE
// The fabric clock domain goes into reset under random traffic while every endpoint stays up.
// Transactions in flight may end in SLVERR, none may reach a slave after the reset has reached
// the target ports, and a read presented in the first cycle after the reset must be served.
task automatic fabric_reset_pulse(int cycles);
  @(posedge clk);
  #(FabricPeriod / 5);
  rst_n = 1'b0;
  sb.fabric_reset_begin();
  wait_fabric(cycles);
  #(FabricPeriod / 3);
  rst_n = 1'b1;
  sb.fabric_reset_end();
endtask

// Reads handed to their masters one fabric cycle before the reset ends, so they wait at the
// port through its last cycle and are presented in the first cycle after it. They must be
// served normally, because no port accepts a transfer while the logic behind it is in reset.
task automatic fabric_reset_pulse_first(int cycles, int pulse, ref axi_txn first[4]);
  @(posedge clk);
  #(FabricPeriod / 5);
  rst_n = 1'b0;
  sb.fabric_reset_begin();
  wait_fabric(cycles - 1);
  sb.reset_allow = 1'b0;
  foreach (first[i]) begin
    int tile = 4 * i + pulse;
    int unsigned bus = ini_bytes(tile);
    first[i] = make_txn(tile, 1'b0, private_base(tile, (5 * i + 3) % NumTiles) + addr_t'('h4000),
                        PieceBytes / bus - 1, log2_bytes(bus), BurstIncr, 5);
    issue(first[i]);
  end
  sb.reset_allow = 1'b1;
  wait_fabric(1);
  #(FabricPeriod / 3);
  rst_n = 1'b1;
  sb.fabric_reset_end();
endtask

task automatic test_reset_fabric();
  traffic_t c = traffic_default();
  axi_txn first[4];
  int unsigned count;
  int unsigned gap = 800;
  void'($value$plusargs("gap=%d", gap));
  c.count = 150;
  c.error_pct = 0;
  if ($value$plusargs("count=%d", count)) c.count = count;
  watchdog_limit = fabric_cycle + 300_000;
  random_knobs();
  traffic_stop = 1'b0;
  fork
    random_all(c, '1);
  join_none
  for (int pulse = 0; pulse < 2; pulse++) begin
    wait_fabric(gap + $urandom_range(gap / 2));
    $display("reset_fabric: fabric reset %0d at cycle %0d with %0d transactions open", pulse,
             fabric_cycle, sb.outstanding.size());
    fabric_reset_pulse_first(10 + $urandom_range(20), pulse, first);
    foreach (first[i]) begin
      wait_txn(first[i]);
      if (first[i].resp != RespOkay) begin
        test_error($sformatf("%s presented as the reset ended: %s", first[i].describe(),
                             resp_name(first[i].resp)));
      end
    end
  end
  wait fork;
  drain(30_000);
endtask

// ENDPOINT RESET ALONE
// One tile's endpoint domain, its master and its slave with it, goes into reset under traffic.
task automatic ep_reset_pulse(int tile, int cycles);
  @(posedge ep_clk[tile]);
  #(EndpointPeriod / 4);
  ep_rst_n[tile] = 1'b0;
  sb.ep_reset_begin(tile);
  wait_ep(tile, cycles);
  #(EndpointPeriod / 3);
  ep_rst_n[tile] = 1'b1;
  wait_ep(tile, 4);
  sb.ep_reset_end(tile);
endtask

task automatic test_reset_ep();
  traffic_t c = traffic_default();
  int victims[2] = '{5, 12};
  int unsigned count;
  int unsigned gap = 800;
  void'($value$plusargs("gap=%d", gap));
  c.count = 150;
  c.error_pct = 0;
  if ($value$plusargs("count=%d", count)) c.count = count;
  watchdog_limit = fabric_cycle + 300_000;
  check_ready_in_reset = 1'b1;
  random_knobs();
  traffic_stop = 1'b0;
  fork
    random_all(c, '1);
  join_none
  foreach (victims[i]) begin
    wait_fabric(gap + $urandom_range(gap / 2));
    $display("reset_ep: endpoint reset of tile %0d at cycle %0d with %0d transactions open",
             victims[i], fabric_cycle, sb.outstanding.size());
    ep_reset_pulse(victims[i], 20 + $urandom_range(20));
  end
  wait fork;
  drain(30_000);
endtask

// SLOW SLAVE ACROSS A FABRIC RESET
// The slave holds an old read for longer than the fabric reset lasts. After the reset the
// master reads another address with the same ID. The old data must be dropped at the target
// port, and the new read must reach the slave only after the old response was taken.
task automatic test_reset_slow_slave();
  int src = 6;
  int dst = 9;
  int unsigned bus = ini_bytes(src);
  addr_t old_addr = private_base(src, dst) + addr_t'('h0400);
  addr_t new_addr = private_base(src, dst) + addr_t'('h0800);
  axi_txn setup[2];
  axi_txn old_read;
  axi_txn new_read;
  sb_entry old_entry;
  sb_entry new_entry;
  watchdog_limit = fabric_cycle + 40_000;

  setup[0] = make_txn(src, 1'b1, old_addr, PieceBytes / bus - 1, log2_bytes(bus), BurstIncr, 3);
  setup[1] = make_txn(src, 1'b1, new_addr, PieceBytes / bus - 1, log2_bytes(bus), BurstIncr, 3);
  foreach (setup[i]) begin
    issue(setup[i]);
    wait_txn(setup[i]);
  end
  wait_fabric(20);

  slave_hold[dst] = 1'b1;
  old_read = make_txn(src, 1'b0, old_addr, PieceBytes / bus - 1, log2_bytes(bus), BurstIncr, 3);
  old_entry = sb.start(old_read);
  ini_queue[src].push_back(old_read);
  wait_fabric(300);
  if (old_entry.first_exec_valid >= 0) test_error("the held slave executed the old read");
  fabric_reset_pulse(40);
  $display("reset_slow_slave: fabric reset from cycle %0d to %0d", sb.fabric_cut, fabric_cycle);
  wait_txn(old_read);
  $display("reset_slow_slave: old read ended %s at cycle %0d", resp_name(old_read.resp),
           old_read.done_cycle);

  new_read = make_txn(src, 1'b0, new_addr, PieceBytes / bus - 1, log2_bytes(bus), BurstIncr, 3);
  new_entry = sb.start(new_read);
  ini_queue[src].push_back(new_read);
  wait_fabric(400);
  slave_hold[dst] = 1'b0;
  wait_txn(new_read);
  wait_fabric(10);
  $display("reset_slow_slave: new read handed over at cycle %0d, taken at %0d, ended %s at %0d",
           new_read.start_cycle, new_read.request_cycle, resp_name(new_read.resp),
           new_read.done_cycle);
  if (new_read.resp != RespOkay) test_error($sformatf("new read ended %s", resp_name(new_read.resp)));
  if (old_entry.executions == 0) test_error("the old read never reached the slave");
  if (new_entry.first_exec_valid >= 0 && new_entry.first_exec_valid <= old_entry.last_exec_cycle)
  begin
    test_error($sformatf("new read presented at cycle %0d, before the old response at %0d was drained",
                         new_entry.first_exec_valid, old_entry.last_exec_cycle));
  end
  drain(5000);
endtask

// EACH RESET ALONE WITH AN ACCESS IN ITS FIRST CYCLE
// Under 64-byte traffic from every tile. A fabric reset has reads presented to four initiator
// ports in its last and first cycles, which must be served, and no port may be dead after it.
// Then tile 6 alone is reset in its endpoint domain with transactions of its own outstanding
// and others on their way to its slave. Its master presents two reads and a write in the first
// endpoint cycle after the reset, and other tiles access its slave once the reset is over; all
// of these must end OKAY. Last, a second fabric reset has an APB write in its first cycle,
// which must take effect over the reset value.
bit apb_done;

// The transfer drives its setup phase at the last edge of the reset, so the block samples it in
// the first cycle after the reset.
task automatic fabric_reset_pulse_apb(int cycles, logic [15:0] addr, logic [31:0] value,
                                      output logic error);
  @(posedge clk);
  #(FabricPeriod / 5);
  rst_n = 1'b0;
  sb.fabric_reset_begin();
  wait_fabric(cycles - 1);
  apb_done = 1'b0;
  fork
    begin
      u_apb.write(addr, value, error);
      apb_done = 1'b1;
    end
  join_none
  wait_fabric(1);
  #(FabricPeriod / 3);
  rst_n = 1'b1;
  sb.fabric_reset_end();
  while (!apb_done) @(posedge clk);
endtask

task automatic test_reset_first();
  traffic_t c = traffic_default();
  int victim = 6;
  axi_txn first[4];
  axi_txn ep_first[$];
  axi_txn after[$];
  logic [31:0] value = $urandom;
  logic [31:0] seen;
  logic error;
  watchdog_limit = fabric_cycle + 60_000;
  random_knobs();
  c.count = 1 << 30;
  c.max_open = 8;
  c.full_pieces = 1'b1;
  traffic_stop = 1'b0;
  fork
    random_all(c, '1);
  join_none

  // Fabric reset alone
  wait_fabric(500 + $urandom_range(200));
  $display("reset_first: fabric reset at cycle %0d with %0d transactions open", fabric_cycle,
           sb.outstanding.size());
  fabric_reset_pulse_first(10 + $urandom_range(20), 1, first);
  wait_fabric(300);
  check_no_dead_ports();
  foreach (first[i]) begin
    wait_txn(first[i]);
    if (first[i].resp != RespOkay) begin
      test_error($sformatf("%s presented as the fabric reset ended: %s", first[i].describe(),
                           resp_name(first[i].resp)));
    end
  end

  // Endpoint reset of one tile alone
  wait_fabric(600);
  master_stop[victim] = 1'b1;
  while (ini_queue[victim].size() > 0) @(posedge clk);
  $display("reset_first: endpoint reset of tile %0d at cycle %0d with %0d of its transactions open",
           victim, fabric_cycle, open_count(victim));
  check_ready_in_reset = 1'b1;
  fork
    ep_reset_pulse(victim, 20 + $urandom_range(10));
  join_none
  while (ep_rst_n[victim]) @(posedge clk);
  begin
    int unsigned bus = ini_bytes(victim);
    ep_first.push_back(make_txn(victim, 1'b0, private_base(victim, 9) + addr_t'('h5000),
                                PieceBytes / bus - 1, log2_bytes(bus), BurstIncr, 6));
    ep_first.push_back(make_txn(victim, 1'b1, private_base(victim, 2) + addr_t'('h5000),
                                PieceBytes / bus - 1, log2_bytes(bus), BurstIncr, 6));
    ep_first.push_back(make_txn(victim, 1'b0, private_base(victim, victim) + addr_t'('h5000),
                                PieceBytes / bus - 1, log2_bytes(bus), BurstIncr, 7));
  end
  foreach (ep_first[i]) issue(ep_first[i]);
  while (!ep_rst_n[victim] || sb.ep_reset_allow[victim]) @(posedge clk);
  check_ready_in_reset = 1'b0;
  foreach (ep_first[i]) begin
    wait_txn(ep_first[i]);
    if (ep_first[i].resp != RespOkay || ep_first[i].abandoned) begin
      test_error($sformatf("%s presented as the endpoint reset ended: %s", ep_first[i].describe(),
                           ep_first[i].abandoned ? "abandoned" : resp_name(ep_first[i].resp)));
    end
  end
  for (int i = 0; i < 2; i++) begin
    int tile = (i == 0) ? 1 : 14;
    int unsigned bus = ini_bytes(tile);
    after.push_back(make_txn(tile, 1'b1, private_base(tile, victim) + addr_t'('h6000),
                             PieceBytes / bus - 1, log2_bytes(bus), BurstIncr, 9));
  end
  foreach (after[i]) issue(after[i]);
  foreach (after[i]) wait_txn(after[i]);
  for (int i = 0; i < 2; i++) begin
    axi_txn t = make_txn(after[i].tile, 1'b0, after[i].addr, after[i].len, after[i].size,
                         BurstIncr, 9);
    issue(t);
    after.push_back(t);
  end
  foreach (after[i]) begin
    wait_txn(after[i]);
    if (after[i].resp != RespOkay) begin
      test_error($sformatf("%s after the endpoint reset of its target: %s", after[i].describe(),
                           resp_name(after[i].resp)));
    end
  end

  // Fabric reset with a register write in its first cycle
  apb_write_check(ni_reg(3, 1), ~value);
  wait_fabric(200);
  $display("reset_first: fabric reset with an APB write at cycle %0d", fabric_cycle);
  fabric_reset_pulse_apb(10 + $urandom_range(20), ni_reg(3, 1), value, error);
  if (error) test_error("APB write in the first cycle after the fabric reset failed");
  apb_read(ni_reg(3, 1), seen);
  if (seen != value) begin
    test_error($sformatf("NI_QOS_MAP of tile 3 reads %h after a write of %h in the first cycle after the fabric reset",
                         seen, value));
  end
  apb_read(RegId, seen);
  if (seen != IdValue) test_error($sformatf("ID reads %h after the fabric reset", seen));
  apb_read(RegFaultCtrl, seen);
  if (seen != FaultCtrlReset) test_error($sformatf("FAULT_CTRL reads %h after the fabric reset", seen));

  traffic_stop = 1'b1;
  wait fork;
  drain(20_000);
endtask
