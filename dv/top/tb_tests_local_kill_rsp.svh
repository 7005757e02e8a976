// LIMITS
// A piece fails at the latest when the age of its latest send reaches the lifetime, and it ends
// at its second failure. A copy that gets an early NACK is no failure and is sent again once its
// sequence number is the oldest open one to its target (End-to-end protocol note, Sending and
// failures). A burst therefore ends within two lifetimes of its request, or of the end of the
// last of the older bursts of its master to the same target, whichever is later. The margin
// covers the crossing, the wait of a 256-byte burst behind five others of its master and the
// release of its beats. It is below one lifetime, so a third timeout never fits inside it.
localparam int LocalKillRspMargin = 400;
localparam int LocalKillBursts = 6;    // 256-byte bursts per master, reads and writes of the tile
localparam int LocalKillCrossing = 4;  // 256-byte writes per master across the router
localparam addr_t LocalKillStream = addr_t'(32'h0004_0000);
localparam addr_t LocalKillLines = addr_t'(32'h0006_0000);

// LOCAL PORT CREDITS
// Flits held on each side of the local port of every router, per VC, counted from the flits and
// credits that cross it. Both sides count through a kill and a revival. The local input takes a
// flit only while the router is alive, and the credit of a buffered flit comes back when it
// leaves, also while the router is dead. A kill closes a packet of the tile that is open in a
// local input VC with a tail of the router, which takes a place and returns a credit like a
// flit. When the VC was full, the tile owes that place and keeps the next credit. The local
// output drives no flit while the router is dead, and a flit that it drops never reaches the
// NIs, which return a credit for every flit that does.
bit     local_kill_watch = 1'b0;
int     local_kill_in_held[NumTiles][NumVcs];   // in the router's local input VCs, tails included
bit     local_kill_in_open[NumTiles][NumVcs];   // the last flit taken left a packet open
int     local_kill_in_owed[NumTiles][NumVcs];   // place given up for a tail in a full VC
int     local_kill_tails[NumTiles][NumVcs];     // tails of the router for cut packets of the tile
int     local_kill_out_held[NumTiles][NumVcs];  // delivered to the NIs, not yet credited
bit     local_kill_dead[NumTiles];
longint local_kill_died_at[NumTiles];
longint local_kill_revived_at[NumTiles];
int     local_kill_in_at_death[NumTiles][NumVcs];
int     local_kill_out_at_death[NumTiles][NumVcs];
int     local_kill_in_at_revival[NumTiles][NumVcs];
int     local_kill_credit_errors = 0;
int     local_kill_fullest[NumTiles][NumVcs];   // most flits seen in a local input VC

function automatic void local_kill_credit_error(string msg);
  local_kill_credit_errors++;
  if (local_kill_credit_errors <= 10) test_error($sformatf("cycle %0d: %s", fabric_cycle, msg));
endfunction

function automatic string local_kill_vcs(int counts[NumVcs]);
  return $sformatf("req0 %0d req1 %0d rsp0 %0d rsp1 %0d", counts[VcReq0], counts[VcReq1],
                   counts[VcRsp0], counts[VcRsp1]);
endfunction

always @(posedge clk) begin
  if (local_kill_watch) begin
    for (int tile = 0; tile < NumTiles; tile++) begin
      ctrl_t into;
      ctrl_t out;
      bit dead;
      bit was_dead;
      into = u_dut.u_mesh.local_in_i[tile].ctrl;
      out = u_dut.u_mesh.local_out_o[tile].ctrl;
      dead = u_dut.u_mesh.local_dead_o[tile];
      was_dead = local_kill_dead[tile];

      // Death and revival
      if (dead && !was_dead) begin
        local_kill_died_at[tile] = fabric_cycle;
        local_kill_out_at_death[tile] = local_kill_out_held[tile];
      end
      if (!dead && was_dead) begin
        local_kill_revived_at[tile] = fabric_cycle;
        local_kill_in_at_revival[tile] = local_kill_in_held[tile];
      end
      local_kill_dead[tile] = dead;

      // Credits
      for (int vc = 0; vc < NumVcs; vc++) begin
        if (u_dut.u_mesh.local_in_credit_o[tile][vc]) begin
          local_kill_in_held[tile][vc]--;
          if (local_kill_in_owed[tile][vc] > 0) local_kill_in_owed[tile][vc]--;
        end
        if (u_dut.u_mesh.local_out_credit_i[tile][vc]) local_kill_out_held[tile][vc]--;
      end

      // Flits
      if (into.valid && !dead) begin
        local_kill_in_held[tile][into.vc]++;
        local_kill_in_open[tile][into.vc] = !is_tail(into.ftype);
      end
      // The output register may still hold the flit granted before the kill in the first dead
      // cycle, as a link output does (Router note, Dead ports). It reaches the NIs and is
      // credited like any other.
      if (out.valid && out.ftype != FlitConfig) begin
        if (dead && was_dead) begin
          local_kill_credit_error($sformatf("router %0d drives a flit of VC %0d on its local output while killed",
                                            tile, out.vc));
        end
        local_kill_out_held[tile][out.vc]++;
      end

      // Tails of the kill
      if (dead && !was_dead) begin
        for (int vc = 0; vc < NumVcs; vc++) begin
          if (!local_kill_in_open[tile][vc]) continue;
          local_kill_in_held[tile][vc]++;
          local_kill_tails[tile][vc]++;
          if (local_kill_in_held[tile][vc] > int'(VcDepth)) begin
            local_kill_in_owed[tile][vc] = local_kill_in_held[tile][vc] - int'(VcDepth);
          end
          local_kill_in_open[tile][vc] = 1'b0;
        end
        local_kill_in_at_death[tile] = local_kill_in_held[tile];
      end

      for (int vc = 0; vc < NumVcs; vc++) begin
        if (local_kill_in_held[tile][vc] > local_kill_fullest[tile][vc]) begin
          local_kill_fullest[tile][vc] = local_kill_in_held[tile][vc];
        end
        if (local_kill_in_held[tile][vc] > int'(VcDepth) + local_kill_in_owed[tile][vc]) begin
          local_kill_credit_error($sformatf("tile %0d has %0d flits and tails in local input VC %0d of its router, which gives %0d places and %0d owed",
                                            tile, local_kill_in_held[tile][vc], vc, VcDepth,
                                            local_kill_in_owed[tile][vc]));
        end
        if (local_kill_in_held[tile][vc] < 0) begin
          local_kill_credit_error($sformatf("router %0d returned a credit of local input VC %0d for no flit or tail",
                                            tile, vc));
        end
        if (local_kill_out_held[tile][vc] > int'(VcDepth)) begin
          local_kill_credit_error($sformatf("router %0d has %0d flits of local output VC %0d at the NIs, beyond its %0d credits",
                                            tile, local_kill_out_held[tile][vc], vc, VcDepth));
        end
        if (local_kill_out_held[tile][vc] < 0) begin
          local_kill_credit_error($sformatf("the NIs of tile %0d returned a credit of local output VC %0d for no flit",
                                            tile, vc));
        end
        // Keep the counts in range, so that one fault is reported once
        if (local_kill_in_held[tile][vc] < 0) local_kill_in_held[tile][vc] = 0;
        if (local_kill_out_held[tile][vc] < 0) local_kill_out_held[tile][vc] = 0;
      end
    end
  end
end

// An idle fabric has every credit back
task automatic local_kill_check_credits(string when);
  for (int tile = 0; tile < NumTiles; tile++) begin
    bit clear = 1'b1;
    for (int vc = 0; vc < NumVcs; vc++) begin
      clear &= local_kill_in_held[tile][vc] == 0 && local_kill_out_held[tile][vc] == 0;
    end
    if (!clear) begin
      test_error($sformatf("%s: local port of router %0d holds uncredited flits, input %s, output %s",
                           when, tile, local_kill_vcs(local_kill_in_held[tile]),
                           local_kill_vcs(local_kill_out_held[tile])));
    end
  end
endtask

// TRAFFIC
// Four kinds of bursts meet at the victim's router. Other tiles read its target, so that its
// target NI streams responses into the local input. Two tiles write its target and the victim
// reads two tiles, so that flits stream out of the local output to both NIs, and the requests
// of those reads enter the local input as well. Writes between other tiles cross the router
// and leave by the port that the responses to the readers take, so that the local input VCs
// back up.
typedef enum int {
  LocalKillReadFrom = 0,  // other tiles read the victim's target
  LocalKillWriteTo  = 1,  // other tiles write the victim's target
  LocalKillReadBy   = 2,  // the victim reads other tiles
  LocalKillThrough  = 3   // writes that cross the victim's router
} local_kill_role_e;

localparam int LocalKillRoles = 4;

typedef struct {
  int exit_port;
  int readers[$];
  int writers[$];
  int sources[$];       // targets of the victim's reads
  int through_from[$];
  int through_to[$];
} local_kill_plan_t;

typedef struct {
  axi_txn           t;
  local_kill_role_e role;
  int               kill;  // kill whose window holds it
} local_kill_txn_t;

local_kill_txn_t local_kill_window[$];
axi_txn          local_kill_overdue[$];  // open past its deadline, for the log at the end

// Ports by which a packet from src to dst enters and leaves router at on a fabric without
// faults, -1 when its path does not pass there
function automatic void local_kill_ports(int src, int dst, ref_alg_e alg, int at,
                                         output int entry, output int leave);
  ref_path_t path = walk(compute_dr('0), src, dst, alg);
  entry = -1;
  leave = -1;
  if (path.outcome != OutDelivered) return;
  for (int hop = 0; hop < int'(path.hops); hop++) begin
    if (int'(path.router[hop]) != at) continue;
    entry = int'(path.in_port[hop]);
    leave = int'(path.port[hop]);
  end
endfunction

function automatic int local_kill_pick(int candidates[$], bit [NumTiles-1:0] used);
  int free[$];
  foreach (candidates[i]) if (!used[candidates[i]]) free.push_back(candidates[i]);
  if (free.size() == 0) return -1;
  return free[$urandom_range(free.size() - 1)];
endfunction

// The exit port is the one that crossing writes reach from the most input ports, so that the
// dead router discards the flits of its local input slowly. Every master has one role, so
// that none of them sends more than 24 pieces to one target. A response takes Extended-YX when
// its read went on Extended-XY.
function automatic void local_kill_roles(int victim, ref local_kill_plan_t plan);
  int readers[4][$];
  int requested[$];  // tiles that the victim's reads reach through the exit port
  int crossing_from[4][5][$];
  int crossing_to[4][5][$];
  int entries[4];
  int best = 0;
  int exits[$];
  int near[$];
  int others[$];
  bit [NumTiles-1:0] used = NumTiles'(1) << victim;

  // Paths through the router
  for (int tile = 0; tile < NumTiles; tile++) begin
    int entry;
    int leave;
    if (tile == victim) continue;
    local_kill_ports(victim, tile, RefYx, victim, entry, leave);
    readers[leave].push_back(tile);
  end

  for (int src = 0; src < NumTiles; src++) begin
    for (int dst = 0; dst < NumTiles; dst++) begin
      int entry;
      int leave;
      if (src == victim || dst == victim || src == dst) continue;
      local_kill_ports(src, dst, RefXy, victim, entry, leave);
      if (entry < 0 || leave < 0 || leave > 3) continue;
      crossing_from[leave][entry].push_back(src);
      crossing_to[leave][entry].push_back(dst);
    end
  end

  // Exit port
  for (int port = 0; port < 4; port++) begin
    entries[port] = 0;
    for (int entry = 0; entry < 4; entry++) entries[port] += crossing_from[port][entry].size() > 0;
    if (readers[port].size() >= 2 && entries[port] > best) best = entries[port];
  end
  for (int port = 0; port < 4; port++) begin
    if (readers[port].size() >= 2 && entries[port] == best && best > 0) exits.push_back(port);
  end
  plan.exit_port = exits[$urandom_range(exits.size() - 1)];
  void'($value$plusargs("exit_port=%d", plan.exit_port));
  for (int tile = 0; tile < NumTiles; tile++) begin
    int entry;
    int leave;
    if (tile == victim) continue;
    local_kill_ports(victim, tile, RefXy, victim, entry, leave);
    if (leave == plan.exit_port) requested.push_back(tile);
  end

  // Two readers and a writer whose responses leave by the exit port, and one crossing write
  // from each input port
  for (int k = 0; k < 3; k++) begin
    int tile = local_kill_pick(readers[plan.exit_port], used);
    if (tile < 0) break;
    if (k < 2) plan.readers.push_back(tile);
    else plan.writers.push_back(tile);
    used[tile] = 1'b1;
  end
  for (int entry = 0; entry < 4; entry++) begin
    int choices[$];
    foreach (crossing_from[plan.exit_port][entry][i]) begin
      if (!used[crossing_from[plan.exit_port][entry][i]]) choices.push_back(i);
    end
    if (choices.size() == 0) continue;
    begin
      int pick = choices[$urandom_range(choices.size() - 1)];
      plan.through_from.push_back(crossing_from[plan.exit_port][entry][pick]);
      plan.through_to.push_back(crossing_to[plan.exit_port][entry][pick]);
      used[crossing_from[plan.exit_port][entry][pick]] = 1'b1;
    end
  end

  // A second writer and the sources, a neighbour first where one is left
  for (int dir = 0; dir < 4; dir++) begin
    int other = neighbour(victim, ref_port_e'(dir));
    if (other >= 0) near.push_back(other);
  end
  for (int tile = 0; tile < NumTiles; tile++) if (tile != victim) others.push_back(tile);
  while (plan.readers.size() < 2) begin
    int reader = local_kill_pick(others, used);
    plan.readers.push_back(reader);
    used[reader] = 1'b1;
  end
  while (plan.writers.size() < 2) begin
    int writer = local_kill_pick(near, used);
    if (writer < 0) writer = local_kill_pick(others, used);
    plan.writers.push_back(writer);
    used[writer] = 1'b1;
  end
  begin
    int first = local_kill_pick(requested, '0);
    if (first < 0) first = near[$urandom_range(near.size() - 1)];
    plan.sources.push_back(first);
  end
  begin
    int second;
    do second = others[$urandom_range(others.size() - 1)];
    while (second == plan.sources[0]);
    plan.sources.push_back(second);
  end
endfunction

// A 256-byte INCR burst in one 256-byte slot of the master's window, with full beats or with
// 8-byte beats, as a 64-bit master sends it
function automatic axi_txn local_kill_burst(int tile, int target, bit write, int slot, int id,
                                            bit critical);
  int unsigned bus = ini_bytes(tile);
  int unsigned size = (bus > 8 && $urandom_range(1) == 1) ? 3 : log2_bytes(bus);
  int unsigned len = 256 / (1 << size) - 1;
  addr_t addr = private_base(tile, target) + LocalKillStream + addr_t'(256 * slot);
  axi_txn t = write ? release_write(tile, addr, len, size, BurstIncr, id)
                    : make_txn(tile, 1'b0, addr, len, size, BurstIncr, id);
  t.user = critical;
  return t;
endfunction

// The bursts of one kill, handed over at once. Each master takes IDs 0 to 5 or 8 to 13 per
// role and kill, so that a second response to a burst finds no burst of its ID open. ID 7 is
// left for the lines after the restore.
task automatic local_kill_stream(int victim, int kill, bit critical, local_kill_plan_t plan);
  local_kill_txn_t entries[$];
  int bank = 8 * (kill % 2);
  for (int k = 0; k < LocalKillBursts; k++) begin
    foreach (plan.readers[i]) begin
      entries.push_back('{t: local_kill_burst(plan.readers[i], victim, 1'b0, 16 * kill + k,
                                               bank + k, critical),
                          role: LocalKillReadFrom, kill: kill});
    end
    foreach (plan.writers[i]) begin
      entries.push_back('{t: local_kill_burst(plan.writers[i], victim, 1'b1, 16 * kill + k,
                                               bank + k, critical),
                          role: LocalKillWriteTo, kill: kill});
    end
    foreach (plan.sources[i]) begin
      entries.push_back('{t: local_kill_burst(victim, plan.sources[i], 1'b0, 16 * kill + k,
                                               8 * i + k, critical),
                          role: LocalKillReadBy, kill: kill});
    end
    foreach (plan.through_from[i]) begin
      if (k >= LocalKillCrossing) break;
      entries.push_back('{t: local_kill_burst(plan.through_from[i], plan.through_to[i], 1'b1,
                                               16 * kill + k, bank + k, critical),
                          role: LocalKillThrough, kill: kill});
    end
  end
  foreach (entries[i]) begin
    issue(entries[i].t);
    local_kill_window.push_back(entries[i]);
  end
endtask

string local_kill_names[LocalKillRoles] = '{"reads of the victim's target",
                                            "writes to the victim's target",
                                            "reads by the victim", "writes across its router"};

// Every kind of burst must still be open when the kill is written, or the stimulus missed its
// point
task automatic local_kill_check_open(int kill, string what);
  int open[LocalKillRoles] = '{default: 0};
  string text = "";
  foreach (local_kill_window[i]) begin
    axi_txn t = local_kill_window[i].t;
    if (local_kill_window[i].kill == kill && t.issued && !t.done) open[local_kill_window[i].role]++;
  end
  for (int role = 0; role < LocalKillRoles; role++) begin
    text = {text, $sformatf("%s%0d %s", role == 0 ? "" : ", ", open[role],
                            local_kill_names[role])};
    if (open[role] == 0) test_error($sformatf("%s: no %s open at the kill", what,
                                             local_kill_names[role]));
  end
  $display("%s: open at the kill: %s", what, text);
endtask

// KILL AND RESTORE
// The kill is written 25 to 140 cycles after the stream was handed over, its bit is lowered 5
// to 30 cycles later and START follows in the next transfer. With +aim the kill waits, inside
// the same window, until request VC 0 or response VC 0 of the local input holds five flits.
// Once BUSY falls every router must be alive with reason 0, and CNT_ROUTER_PORT_DIED must have
// risen by the ports of the router and the facing ports of its neighbours alone.
task automatic local_kill_restore(int victim, int kill, longint handed, int deaths, bit aim,
                                  ref logic [31:0] died_base);
  int offset = 25 + $urandom_range(115);
  int delay = 5 + $urandom_range(25);
  string what = $sformatf("local_kill_rsp: kill %0d of router %0d", kill, victim);
  logic [31:0] died;
  longint killed;
  longint start;
  longint fell;
  bit stuck;
  void'($value$plusargs("kill_offset=%d", offset));
  void'($value$plusargs("kill_delay=%d", delay));

  while (fabric_cycle < handed + longint'(offset)) @(posedge clk);
  while (aim && fabric_cycle < handed + 140 && local_kill_in_held[victim][VcReq0] < 5
         && local_kill_in_held[victim][VcRsp0] < 5) begin
    @(posedge clk);
  end
  killed = fabric_cycle;
  kill_by_register(victim, 1'b1);
  sb.fault_change(map_of(victim, -1));
  local_kill_check_open(kill, what);
  while (fabric_cycle < killed + longint'(delay)) @(posedge clk);

  sb.restore_allow = 1'b1;
  kill_by_register(victim, 1'b0);
  sb.fault_change('0);
  apb_write(RegRestore, 32'h1);
  start = fabric_cycle;
  $display("%s: stream handed over at cycle %0d, ROUTER_KILL write at %0d (%0d cycles in), lowered %0d cycles after it, START at %0d",
           what, handed, killed, killed - handed, delay, start);
  corner_wait_busy(what, start, fell, stuck);
  sb.restore_allow = 1'b0;
  $display("%s: local port dead from cycle %0d, input held %s with tails (tails so far %s, at most %s held), the NIs held %s uncredited",
           what, local_kill_died_at[victim], local_kill_vcs(local_kill_in_at_death[victim]),
           local_kill_vcs(local_kill_tails[victim]), local_kill_vcs(local_kill_fullest[victim]),
           local_kill_vcs(local_kill_out_at_death[victim]));
  if (local_kill_revived_at[victim] > local_kill_died_at[victim]) begin
    $display("%s: local port alive again at cycle %0d with %s in the local input", what,
             local_kill_revived_at[victim], local_kill_vcs(local_kill_in_at_revival[victim]));
  end else begin
    test_error($sformatf("%s: the local port of the router is still dead after the restore",
                         what));
  end

  corner_check_status($sformatf("%s, once BUSY fell", what), '0);
  apb_read(RegCntPortDied, died);
  if (died != died_base + 32'(deaths)) begin
    test_error($sformatf("%s: CNT_ROUTER_PORT_DIED rose by %0d, expected %0d for the kill", what,
                         died - died_base, deaths));
  end
  died_base += 32'(deaths);
endtask

// Deadline of every burst of the kill windows, from the ends of the older bursts of its master
// to its target, or from their own deadlines while they are open. The window holds the bursts
// in the order in which they were handed over.
function automatic void local_kill_deadlines(longint bound, ref longint deadline[$]);
  longint latest[int];
  deadline.delete();
  foreach (local_kill_window[i]) begin
    axi_txn t = local_kill_window[i].t;
    int pair = t.tile * NumTiles + target_of(t.addr);
    longint start = t.issued ? t.request_cycle : t.start_cycle;
    longint finish;
    if (latest.exists(pair) && latest[pair] > start) start = latest[pair];
    deadline.push_back(start + bound);
    finish = t.done ? t.done_cycle : start + bound;
    if (!latest.exists(pair) || finish > latest[pair]) latest[pair] = finish;
  end
endfunction

// Every burst of the kills ends once, with OKAY and correct data or with SLVERR, by its deadline
task automatic local_kill_wait_window();
  longint bound = 2 * longint'(Cfg.limits.ni_timeout) + LocalKillRspMargin;
  longint deadline[$];
  int failed = 0;
  int okay[LocalKillRoles] = '{default: 0};
  int slverr[LocalKillRoles] = '{default: 0};
  longint longest[LocalKillRoles] = '{default: 0};
  bit waiting;
  do begin
    waiting = 1'b0;
    local_kill_deadlines(bound, deadline);
    foreach (local_kill_window[i]) begin
      if (!local_kill_window[i].t.done && fabric_cycle <= deadline[i]) waiting = 1'b1;
    end
    if (waiting) wait_fabric(4);
  end while (waiting);

  local_kill_deadlines(bound, deadline);
  foreach (local_kill_window[i]) begin
    axi_txn t = local_kill_window[i].t;
    int role = local_kill_window[i].role;
    string problem = "";
    if (!t.done) begin
      problem = $sformatf("has no response at cycle %0d, its deadline", deadline[i]);
    end else if (t.abandoned) begin
      problem = "was abandoned";
    end else if (t.done_cycle > deadline[i]) begin
      problem = $sformatf("ended at cycle %0d, %0d cycles after its request, past its deadline %0d",
                          t.done_cycle, t.done_cycle - t.request_cycle, deadline[i]);
    end else if (t.resp != RespOkay && t.resp != RespSlvErr) begin
      problem = $sformatf("ended %s", resp_name(t.resp));
    end
    if (t.done && !t.abandoned) begin
      if (t.resp == RespOkay) okay[role]++;
      if (t.resp == RespSlvErr) slverr[role]++;
      if (t.done_cycle - t.request_cycle > longest[role]) begin
        longest[role] = t.done_cycle - t.request_cycle;
      end
    end
    if (problem == "") continue;
    if (!t.done) local_kill_overdue.push_back(t);
    failed++;
    if (failed <= 10) begin
      test_error($sformatf("kill %0d: %s, one of the %s (handed over at cycle %0d, taken at %0d), %s",
                           local_kill_window[i].kill, t.describe(), local_kill_names[role],
                           t.start_cycle, t.request_cycle, problem));
    end
  end
  for (int role = 0; role < LocalKillRoles; role++) begin
    $display("local_kill_rsp: kill window, %s: OKAY %0d, SLVERR %0d, longest %0d cycles from request to response",
             local_kill_names[role], okay[role], slverr[role], longest[role]);
  end
  if (failed > 0) $display("local_kill_rsp: %0d bursts of the kill window failed", failed);
  local_kill_window.delete();
endtask

// 64-byte lines written and read back between the victim and each neighbour, both ways, and
// from the victim to its own target
task automatic local_kill_lines(int victim, int round);
  int sources[$];
  int targets[$];
  for (int dir = 0; dir < 4; dir++) begin
    int other = neighbour(victim, ref_port_e'(dir));
    if (other < 0) continue;
    sources.push_back(other);
    targets.push_back(victim);
    sources.push_back(victim);
    targets.push_back(other);
  end
  sources.push_back(victim);
  targets.push_back(victim);
  corner_pieces(sources, targets, LocalKillLines + addr_t'('h1000 * round),
                $sformatf("local_kill_rsp: lines after restore %0d", round));
endtask

task automatic test_local_kill_rsp();
  string shape = "once";
  int victim = 5;
  int rounds = 1;
  bit critical = 1'b0;
  bit aim = 1'b0;
  local_kill_plan_t plan;
  corner_port_t ports[$];
  logic [31:0] died_base;
  logic [31:0] died;
  int kills = 0;
  void'($value$plusargs("case=%s", shape));
  void'($value$plusargs("tile=%d", victim));
  void'($value$plusargs("rounds=%d", rounds));
  critical = $test$plusargs("critical");
  aim = $test$plusargs("aim");
  if (!(shape inside {"once", "twice"})) begin
    test_error($sformatf("unknown local_kill_rsp case %s", shape));
    return;
  end
  watchdog_limit = fabric_cycle + 20_000 + 12_000 * rounds;
  sb.settle_cycles = 300;
  for (int t = 0; t < NumTiles; t++) begin
    slave_min_latency[t] = 0;
    slave_max_latency[t] = 3;
  end
  corner_site_ports(victim, ports);
  local_kill_roles(victim, plan);
  $display("local_kill_rsp: router %0d, %s, %0d rounds%s, readers of its target %p, writers %p, its reads from %p, writes across it from %p to %p, leaving by port %0d",
           victim, shape, rounds, critical ? ", critical bursts" : "", plan.readers, plan.writers,
           plan.sources, plan.through_from, plan.through_to, plan.exit_port);
  local_kill_watch = 1'b1;
  apb_read(RegCntPortDied, died_base);

  for (int round = 0; round < rounds; round++) begin
    for (int again = 0; again < (shape == "twice" ? 2 : 1); again++) begin
      longint handed = fabric_cycle;
      local_kill_stream(victim, kills, critical, plan);
      local_kill_restore(victim, kills, handed, ports.size(), aim, died_base);
      kills++;
    end
    local_kill_lines(victim, round);
    local_kill_wait_window();

    // A failed round leaves the fabric in no state to judge the next one
    if (test_errors > 0) break;
  end

  drain(20_000);
  foreach (local_kill_overdue[i]) begin
    axi_txn t = local_kill_overdue[i];
    $display("local_kill_rsp: %s, overdue, ended %s at cycle %0d, %0d cycles after its request",
             t.describe(), t.done ? resp_name(t.resp) : "never", t.done_cycle,
             t.done_cycle - t.request_cycle);
  end
  corner_show_counters("local_kill_rsp at the end");
  apb_read(RegCntPortDied, died);
  if (died != died_base) begin
    test_error($sformatf("CNT_ROUTER_PORT_DIED rose by %0d after the last restore", died - died_base));
  end
  corner_check_status("local_kill_rsp at the end", '0);
  local_kill_check_credits("local_kill_rsp at the end");
  local_kill_watch = 1'b0;
endtask
