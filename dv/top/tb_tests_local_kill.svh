// LOCAL PORT
// Places of each router's local input VCs taken by its tile, counted at the mesh ports from the
// Router note (Local port). A flit is taken while the router is not dead, and every credit
// pulse frees one place. A kill closes every packet of the tile that is open in a VC with a tail
// of the router, which takes a place of its own and returns a credit like a flit. The tile owes
// that place when the VC was full, and keeps the next credit. A count above the depth plus the
// place owed is a flit sent into a full VC, and a count below zero a credit for no flit.
localparam int LocalKillDepth = 6;  // credits of each local input VC at reset

bit     local_watch = 1'b0;
int     local_held[NumTiles][NumVcs];
bit     local_open[NumTiles][NumVcs];   // the last flit taken left a packet open
int     local_owed[NumTiles][NumVcs];   // place given up for a tail in a full VC
int     local_tails[NumTiles][NumVcs];  // tails of the router for cut packets of the tile
bit     local_was_dead[NumTiles];
int     local_port_errors = 0;
int     local_victim = -1;
longint local_kill_seen = -1;      // first cycle with the kill at the router
longint local_dead_rose = -1;
longint local_dead_fell = -1;
longint local_pulse = -1;          // restore pulse at the routers
int     local_held_at_kill[NumVcs];
int     local_held_at_revival[NumVcs];
int     local_sent_after_revival = 0;  // tile flits taken in the 20 cycles after the revival
string  local_trace[$];                // local port of the victim from the kill on
bit     local_fill_on = 1'b0;
int     local_fill_peak = 0;           // most flits of the victim in local input VC 0
int     local_fill_full = 0;           // cycles with VC 0 full

function automatic void local_port_error(string msg);
  local_port_errors++;
  if (local_port_errors <= 10) test_error(msg);
endfunction

always @(posedge clk) begin
  ctrl_t control;
  bit dead;
  int held;
  if (local_watch) begin
    for (int t = 0; t < NumTiles; t++) begin
      control = u_dut.u_mesh.local_in_i[t].ctrl;
      dead = u_dut.u_mesh.local_dead_o[t];
      for (int v = 0; v < NumVcs; v++) begin
        if (u_dut.u_mesh.local_in_credit_o[t][v]) begin
          local_held[t][v]--;
          if (local_owed[t][v] > 0) local_owed[t][v]--;
        end
      end
      if (control.valid && !dead) begin
        local_held[t][control.vc]++;
        local_open[t][control.vc] = !is_tail(control.ftype);
      end

      // Tails of the kill
      if (dead && !local_was_dead[t]) begin
        for (int v = 0; v < NumVcs; v++) begin
          if (!local_open[t][v]) continue;
          local_held[t][v]++;
          local_tails[t][v]++;
          if (local_held[t][v] > LocalKillDepth) local_owed[t][v] = local_held[t][v] - LocalKillDepth;
          local_open[t][v] = 1'b0;
        end
      end
      local_was_dead[t] = dead;

      for (int v = 0; v < NumVcs; v++) begin
        if (local_held[t][v] > LocalKillDepth + local_owed[t][v]) begin
          local_port_error($sformatf("cycle %0d: tile %0d has %0d flits and tails in local input VC %0d of its router, which gives %0d places and %0d owed",
                                     fabric_cycle, t, local_held[t][v], v, LocalKillDepth, local_owed[t][v]));
        end else if (local_held[t][v] < 0) begin
          local_port_error($sformatf("cycle %0d: router %0d returned a credit of local input VC %0d with no flit or tail of the tile held",
                                     fabric_cycle, t, v));
          local_held[t][v] = 0;
        end
      end
    end

    // Fill, kill and revival of the victim
    if (local_fill_on) begin
      held = local_held[local_victim][0];
      if (held > local_fill_peak) local_fill_peak = held;
      if (held == LocalKillDepth) local_fill_full++;
    end
    if (local_victim >= 0) begin
      dead = u_dut.u_mesh.local_dead_o[local_victim];
      if (local_kill_seen < 0 && u_dut.u_mesh.ctrl_i[local_victim].kill_router) begin
        local_kill_seen = fabric_cycle;
      end
      if (local_dead_rose < 0 && dead) begin
        local_dead_rose = fabric_cycle;
        foreach (local_held_at_kill[v]) local_held_at_kill[v] = local_held[local_victim][v];
      end
      if (local_dead_rose >= 0 && local_dead_fell < 0 && !dead) begin
        local_dead_fell = fabric_cycle;
        foreach (local_held_at_revival[v]) local_held_at_revival[v] = local_held[local_victim][v];
      end
      if (local_dead_fell >= 0 && fabric_cycle < local_dead_fell + 20
          && u_dut.u_mesh.local_in_i[local_victim].ctrl.valid) local_sent_after_revival++;
      if (local_kill_seen >= 0 && (local_dead_fell < 0 || fabric_cycle < local_dead_fell + 20))
      begin
        control = u_dut.u_mesh.local_in_i[local_victim].ctrl;
        local_trace.push_back($sformatf("cycle %0d dead %0d in %s credits %b held %p",
                                        fabric_cycle, dead,
                                        control.valid ? $sformatf("VC %0d", control.vc) : "-",
                                        u_dut.u_mesh.local_in_credit_o[local_victim],
                                        local_held[local_victim]));
      end
      if (local_pulse < 0 && local_kill_seen >= 0
          && u_dut.u_mesh.ctrl_i[local_victim].restore) local_pulse = fabric_cycle;
    end
  end
end

// REGISTER WRITES BY CYCLE
// The writes of the kill are driven here, not by the APB model, because the model leaves an
// idle cycle after every transfer and the case needs START in the transfer right behind the
// lowered kill.
task automatic local_apb_setup(logic [15:0] addr, logic [31:0] data);
  u_apb.psel_o <= 1'b1;
  u_apb.penable_o <= 1'b0;
  u_apb.pwrite_o <= 1'b1;
  u_apb.paddr_o <= addr;
  u_apb.pwdata_o <= data;
  u_apb.pstrb_o <= 4'hf;
endtask

task automatic local_apb_end(logic [15:0] addr);
  if (!pready || pslverr) begin
    test_error($sformatf("write of %h at cycle %0d: PREADY %0d, PSLVERR %0d", addr, fabric_cycle,
                         pready, pslverr));
  end
endtask

// Kill at edge 0, lowered at edge `lowered`, START two edges later
task automatic local_kill_writes(int victim, int lowered, output longint kill_at,
                                 output longint start_at);
  faults_injected = 1'b1;
  @(posedge clk);
  kill_at = fabric_cycle;
  local_apb_setup(RegRouterKill, 32'(1) << victim);
  @(posedge clk);
  u_apb.penable_o <= 1'b1;
  @(posedge clk);
  local_apb_end(RegRouterKill);
  u_apb.psel_o <= 1'b0;
  u_apb.penable_o <= 1'b0;
  repeat (lowered - 2) @(posedge clk);

  local_apb_setup(RegRouterKill, 32'h0);
  @(posedge clk);
  u_apb.penable_o <= 1'b1;
  @(posedge clk);
  local_apb_end(RegRouterKill);
  start_at = fabric_cycle;
  local_apb_setup(RegRestore, 32'h1);
  @(posedge clk);
  u_apb.penable_o <= 1'b1;
  @(posedge clk);
  local_apb_end(RegRestore);
  u_apb.psel_o <= 1'b0;
  u_apb.penable_o <= 1'b0;
  u_apb.pwrite_o <= 1'b0;
endtask

// TRANSACTIONS
function automatic axi_txn local_burst(int tile, bit write, addr_t addr, int unsigned len,
                                       int unsigned id, bit critical);
  axi_txn t = write ? release_write(tile, addr, len, 3, BurstIncr, id)
                    : make_txn(tile, 1'b0, addr, len, 3, BurstIncr, id);
  t.user = critical;
  return t;
endfunction

// Waits for every transaction and checks that it ended within the bound of its request. Only
// the first few failures of a call are printed.
task automatic local_wait(axi_txn txns[$], longint bound, string what, output longint worst);
  int failed = 0;
  worst = 0;
  foreach (txns[i]) begin
    axi_txn t = txns[i];
    string problem = "";
    while (!t.done && fabric_cycle < t.start_cycle + bound) @(posedge clk);
    while (!t.done && t.issued && fabric_cycle < t.request_cycle + bound) @(posedge clk);
    if (!t.done) begin
      problem = $sformatf("no response %0d cycles after its %s at cycle %0d", bound,
                          t.issued ? "request" : "hand-over",
                          t.issued ? t.request_cycle : t.start_cycle);
    end else if (t.abandoned) begin
      problem = "abandoned";
    end else begin
      if (t.done_cycle - t.request_cycle > worst) worst = t.done_cycle - t.request_cycle;
      if (t.done_cycle - t.request_cycle > bound) begin
        problem = $sformatf("ended %0d cycles after its request at cycle %0d, beyond %0d",
                            t.done_cycle - t.request_cycle, t.request_cycle, bound);
      end
    end
    if (problem == "") continue;
    failed++;
    if (failed <= 4) test_error($sformatf("%s: %s %s", what, t.describe(), problem));
  end
  if (failed > 4) begin
    test_error($sformatf("%s: %0d of %0d transactions failed the bound", what, failed,
                         txns.size()));
  end
endtask

// FILL OF THE LOCAL INPUT
// The slave of the victim takes no request while the victim writes 32 lines to its own target,
// so that the writes back up into the router's local input VC 0. An NI that counts its credits
// right fills that VC to exactly its depth. Writes are used because the ports of some widths
// hold more single-flit reads than the 32 slots of the NI.
task automatic local_fill(int victim, addr_t offset, longint bound, string what);
  axi_txn writes[$];
  longint worst;
  longint since;
  slave_ready_pct[victim] = 0;
  local_fill_peak = 0;
  local_fill_full = 0;
  local_fill_on = 1'b1;
  for (int k = 0; k < 32; k++) begin
    writes.push_back(local_burst(victim, 1'b1, private_base(victim, victim) + offset
                                 + addr_t'(64 * k), 7, k % 16, 1'b0));
  end
  foreach (writes[i]) issue(writes[i]);
  since = fabric_cycle;
  while (local_fill_full < 30 && fabric_cycle < since + 400) @(posedge clk);
  local_fill_on = 1'b0;
  slave_ready_pct[victim] = 100;
  $display("%s: local input VC 0 of router %0d held at most %0d flits of the tile, full for %0d cycles",
           what, victim, local_fill_peak, local_fill_full);
  if (local_fill_peak != LocalKillDepth) begin
    test_error($sformatf("%s: with its own slave stalled, tile %0d filled local input VC 0 of its router to %0d flits, expected %0d",
                         what, victim, local_fill_peak, LocalKillDepth));
  end
  local_wait(writes, bound, what, worst);
  release_expect_okay(writes, what);
endtask

// ROUTER OF THE TILE KILLED AND RESTORED UNDER ITS OWN INJECTION
// Tile T (+tile) reads six 256-byte bursts (INCR, AxSIZE 3, AxLEN 31) from its own target and
// then six from a neighbour drawn from the seed (+neighbour), and the neighbour writes six of
// the same shape to T. Slaves answer after 0 to 3 endpoint cycles with every ready high. 25 to
// 140 cycles into the stream (+kill_after) ROUTER_KILL bit T is written to one, 11 cycles later
// to zero, and RESTORE.START follows in the next transfer. +critical makes every transaction of
// T critical.
//
// A piece fails at most twice (Interface, Responses) and a timeout is taken up to 33 cycles
// after the lifetime (Initiator NI note, Recovery), so each transaction must end within two
// such timeouts of its request. The margin is the testbench's allowance for a read piece that
// waits for a free slot behind the rest of the stream and for the port crossings.
localparam int LocalKillLate = 33;
localparam int LocalKillMargin = 400;

task automatic local_kill(int victim, bit critical);
  int kill_after = 25 + $urandom_range(115);
  int partner;
  int sides[$];
  int unsigned bus = ini_bytes(victim);
  corner_port_t ports[$];
  axi_txn stream[$];
  axi_txn writes[$];
  axi_txn reads[$];
  logic [31:0] lifetime;
  logic [31:0] died_base;
  logic [31:0] value;
  logic error;
  longint bound;
  longint handed;
  longint kill_at;
  longint start_at;
  longint fell;
  longint worst;
  longint stream_worst = 0;
  bit stuck;
  int open_at_kill = 0;

  for (int dir = 0; dir < 4; dir++) begin
    int other = neighbour(victim, ref_port_e'(dir));
    if (other >= 0) sides.push_back(other);
  end
  partner = sides[$urandom_range(sides.size() - 1)];
  void'($value$plusargs("neighbour=%d", partner));
  void'($value$plusargs("kill_after=%d", kill_after));
  watchdog_limit = fabric_cycle + 30_000;
  for (int t = 0; t < NumTiles; t++) begin
    slave_min_latency[t] = 0;
    slave_max_latency[t] = 3;
  end
  apb_read(RegLifetime, lifetime);
  bound = 2 * (longint'(lifetime[10:0]) + LocalKillLate) + LocalKillMargin;
  corner_site_ports(victim, ports);
  apb_read(RegCntPortDied, died_base);
  foreach (local_held[t, v]) begin
    local_held[t][v] = 0;
    local_open[t][v] = 1'b0;
    local_owed[t][v] = 0;
    local_tails[t][v] = 0;
  end
  foreach (local_was_dead[t]) local_was_dead[t] = 1'b0;
  local_victim = victim;
  local_watch = 1'b1;
  $display("local_kill: tile %0d (%0d-bit initiator), neighbour %0d, kill %0d cycles into the stream, critical %0d, bound %0d cycles",
           victim, 8 * bus, partner, kill_after, critical, bound);

  local_fill(victim, 'h4000, bound, "local_kill, fill before the kill");
  drain(3000);

  // Stream, then kill, lower and restore
  for (int k = 0; k < 12; k++) begin
    int dst = k < 6 ? victim : partner;
    stream.push_back(local_burst(victim, 1'b0, private_base(victim, dst) + addr_t'(256 * (k % 6)),
                                 31, k, critical));
  end
  for (int k = 0; k < 6; k++) begin
    stream.push_back(local_burst(partner, 1'b1, private_base(partner, victim) + addr_t'(256 * k),
                                 31, k, 1'b0));
  end
  handed = fabric_cycle;
  foreach (stream[i]) issue(stream[i]);
  while (fabric_cycle < handed + kill_after) @(posedge clk);
  sb.fault_change(map_of(victim, -1));
  foreach (stream[i]) if (!stream[i].done) open_at_kill++;
  local_kill_writes(victim, 11, kill_at, start_at);
  sb.restore_allow = 1'b1;
  sb.fault_change('0);
  corner_wait_busy("local_kill", start_at, fell, stuck);
  $display("local_kill: stream handed over at cycle %0d, kill written at %0d with %0d of %0d transactions open, at the router from %0d, lowered at %0d, START at %0d",
           handed, kill_at, open_at_kill, stream.size(), local_kill_seen, kill_at + 11, start_at);
  $display("local_kill: router %0d dead from cycle %0d to %0d, restore pulse %0d, BUSY clear at %0d",
           victim, local_dead_rose, local_dead_fell, local_pulse, fell);
  $display("local_kill: places of local input VCs 0 to 3 taken when it died %p (tails of the router %p), at the revival %p, %0d flits taken in the 20 cycles after",
           local_held_at_kill, local_tails[victim], local_held_at_revival, local_sent_after_revival);
  foreach (local_trace[i]) $display("local_kill: local port, %s", local_trace[i]);
  if (open_at_kill == 0) test_error("local_kill: the stream had ended before the kill");
  if (local_dead_rose < 0 || local_dead_fell < 0) begin
    test_error($sformatf("local_kill: router %0d did not die and revive (dead from %0d to %0d)",
                         victim, local_dead_rose, local_dead_fell));
  end
  sb.restore_allow = 1'b0;
  fork
    local_wait(stream, bound, "local_kill, stream", stream_worst);
  join_none

  // Once BUSY fell
  if (!stuck) corner_check_status("local_kill, once BUSY fell", '0);
  apb_read(RegCntPortDied, value);
  if (value != died_base + 32'(ports.size())) begin
    test_error($sformatf("local_kill: CNT_ROUTER_PORT_DIED rose by %0d, expected %0d for router %0d",
                         value - died_base, ports.size(), victim));
  end
  u_apb.write(RegIrqStatus, IrqDead, error);
  local_fill(victim, 'h6000, bound, "local_kill, fill after the restore");

  // Lines after the restore
  for (int k = 0; k < 2; k++) begin
    addr_t line = addr_t'('h2000 + 64 * k);
    writes.push_back(local_burst(victim, 1'b1, private_base(victim, victim) + line, 7, 8 + k,
                                 critical));
    writes.push_back(local_burst(victim, 1'b1, private_base(victim, partner) + line, 7, 10 + k,
                                 critical));
    writes.push_back(local_burst(partner, 1'b1, private_base(partner, victim) + line, 7, 8 + k,
                                 1'b0));
  end
  foreach (writes[i]) issue(writes[i]);
  local_wait(writes, bound, "local_kill, writes after the restore", worst);
  foreach (writes[i]) begin
    reads.push_back(local_burst(writes[i].tile, 1'b0, writes[i].addr, 7, 12 + i % 4,
                                writes[i].user));
  end
  foreach (reads[i]) issue(reads[i]);
  local_wait(reads, bound, "local_kill, reads after the restore", worst);
  release_expect_okay(writes, "local_kill, after the restore");
  release_expect_okay(reads, "local_kill, after the restore");

  // The stream, within two timeouts
  wait fork;
  begin
    int count[4] = '{0, 0, 0, 0};
    foreach (stream[i]) begin
      axi_txn t = stream[i];
      if (!t.done) continue;
      count[t.resp]++;
      $display("local_kill: %s ended %s at cycle %0d, %0d cycles after its request", t.describe(),
               resp_name(t.resp), t.done_cycle, t.done_cycle - t.request_cycle);
    end
    $display("local_kill: stream ended OKAY %0d, SLVERR %0d, others %0d, the latest %0d cycles after its request",
             count[RespOkay], count[RespSlvErr], count[RespExOkay] + count[RespDecErr],
             stream_worst);
  end

  // Quiet fabric
  drain(6000);
  wait_fabric(50);
  foreach (local_held[t, v]) begin
    if (local_held[t][v] != 0) begin
      test_error($sformatf("local_kill: at the end tile %0d still has %0d flits or tails without credit in local input VC %0d",
                           t, local_held[t][v], v));
    end
  end
  corner_check_status("local_kill at the end", '0);
  apb_read(RegCntPortDied, value);
  if (value != died_base + 32'(ports.size())) begin
    test_error($sformatf("local_kill at the end: CNT_ROUTER_PORT_DIED rose by %0d, expected %0d",
                         value - died_base, ports.size()));
  end
  apb_read(RegIrqStatus, value);
  if ((value & IrqDead) != 0) begin
    test_error($sformatf("local_kill at the end: IRQ_STATUS.DEAD set again after the restore (%h)",
                         value));
  end
  local_watch = 1'b0;
endtask

task automatic test_local_kill();
  int victim = 5;
  void'($value$plusargs("tile=%d", victim));
  local_kill(victim, $test$plusargs("critical"));
endtask
