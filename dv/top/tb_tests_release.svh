// REGISTERS
localparam logic [15:0] RegUncorrTotal = 16'h3014;
localparam logic [15:0] RegErrFirstSeq = 16'h3004;
localparam logic [15:0] RegCntPortDied = 16'h3110;  // CNT_ROUTER_PORT_DIED, code 4
localparam int EventUnexpectedRsp = 10;
localparam logic [31:0] IrqDead = 32'h0000_0002;
localparam logic [31:0] IrqSlave = 32'h0000_0040;

// PORT MONITORS
// Handshakes at the target ports and R beats at the initiator ports, recorded while
// release_watch is set. Each model's own ports are read, so every width has one form.
typedef struct {
  int          tile;
  bit          write;
  int unsigned id;
  addr_t       addr;
  int unsigned len;
  int unsigned size;
  int unsigned burst;
  longint      cycle;
} release_ax_t;

typedef struct {
  int          tile;
  bit          write;  // B, or an R beat
  int unsigned id;
  bit          last;
  longint      cycle;
} release_rsp_t;

typedef struct {
  int unsigned  id;
  logic [255:0] data;
  bit           last;
  longint       cycle;
} release_beat_t;

bit            release_watch = 1'b0;
release_ax_t   release_requests[$];
release_rsp_t  release_responses[$];
release_beat_t release_beats[NumTiles][$];

for (genvar t = 0; t < NumTiles; t++) begin : g_release_watch
  always @(posedge ep_clk[t]) begin
    if (release_watch) begin
      if (g_tile[t].g_tgt.u_slave.req_i.aw_valid && g_tile[t].g_tgt.u_slave.rsp_o.aw_ready) begin
        release_requests.push_back('{tile: t, write: 1'b1,
                                     id: int'(g_tile[t].g_tgt.u_slave.req_i.aw.id),
                                     addr: g_tile[t].g_tgt.u_slave.req_i.aw.addr,
                                     len: g_tile[t].g_tgt.u_slave.req_i.aw.len,
                                     size: g_tile[t].g_tgt.u_slave.req_i.aw.size,
                                     burst: g_tile[t].g_tgt.u_slave.req_i.aw.burst,
                                     cycle: fabric_cycle});
      end
      if (g_tile[t].g_tgt.u_slave.req_i.ar_valid && g_tile[t].g_tgt.u_slave.rsp_o.ar_ready) begin
        release_requests.push_back('{tile: t, write: 1'b0,
                                     id: int'(g_tile[t].g_tgt.u_slave.req_i.ar.id),
                                     addr: g_tile[t].g_tgt.u_slave.req_i.ar.addr,
                                     len: g_tile[t].g_tgt.u_slave.req_i.ar.len,
                                     size: g_tile[t].g_tgt.u_slave.req_i.ar.size,
                                     burst: g_tile[t].g_tgt.u_slave.req_i.ar.burst,
                                     cycle: fabric_cycle});
      end
      if (g_tile[t].g_tgt.u_slave.rsp_o.b_valid && g_tile[t].g_tgt.u_slave.req_i.b_ready) begin
        release_responses.push_back('{tile: t, write: 1'b1,
                                      id: int'(g_tile[t].g_tgt.u_slave.rsp_o.b.id), last: 1'b1,
                                      cycle: fabric_cycle});
      end
      if (g_tile[t].g_tgt.u_slave.rsp_o.r_valid && g_tile[t].g_tgt.u_slave.req_i.r_ready) begin
        release_responses.push_back('{tile: t, write: 1'b0,
                                      id: int'(g_tile[t].g_tgt.u_slave.rsp_o.r.id),
                                      last: g_tile[t].g_tgt.u_slave.rsp_o.r.last,
                                      cycle: fabric_cycle});
      end
      if (g_tile[t].g_ini.u_master.rsp_i.r_valid && g_tile[t].g_ini.u_master.req_o.r_ready) begin
        release_beats[t].push_back('{id: int'(g_tile[t].g_ini.u_master.rsp_i.r.id),
                                     data: 256'(g_tile[t].g_ini.u_master.rsp_i.r.data),
                                     last: g_tile[t].g_ini.u_master.rsp_i.r.last,
                                     cycle: fabric_cycle});
      end
    end
  end
end

function automatic int release_requests_from(int target, int src, bit write, longint since);
  int count = 0;
  foreach (release_requests[i]) begin
    if (release_requests[i].tile == target && release_requests[i].write == write
        && int'(release_requests[i].id >> tmw_pkg::IdW) == src
        && release_requests[i].cycle >= since) count++;
  end
  return count;
endfunction

function automatic int release_responses_taken(int target, bit write, int unsigned id,
                                               longint since);
  int count = 0;
  foreach (release_responses[i]) begin
    if (release_responses[i].tile == target && release_responses[i].write == write
        && release_responses[i].id == id && release_responses[i].last
        && release_responses[i].cycle >= since) count++;
  end
  return count;
endfunction

// HELPERS
task automatic release_wait_all(axi_txn txns[$], int max_cycles, string what);
  longint deadline = fabric_cycle + longint'(max_cycles);
  foreach (txns[i]) begin
    while (!txns[i].done && fabric_cycle < deadline) @(posedge clk);
    if (!txns[i].done) begin
      test_error($sformatf("%s: %s has no response after %0d cycles", what, txns[i].describe(),
                           max_cycles));
    end
  end
endtask

task automatic release_expect_okay(axi_txn txns[$], string what);
  foreach (txns[i]) begin
    if (txns[i].done && txns[i].resp != RespOkay) begin
      test_error($sformatf("%s: %s ended %s, expected OKAY", what, txns[i].describe(),
                           resp_name(txns[i].resp)));
    end
  end
endtask

// A write whose bytes are never zero, so that a lane left over from it cannot pass as zero
function automatic axi_txn release_write(int tile, addr_t addr, int unsigned len,
                                         int unsigned size, int unsigned burst, int unsigned id);
  axi_txn t = make_txn(tile, 1'b1, addr, len, size, burst, id);
  foreach (t.data[i]) t.data[i] = t.data[i] | 8'h01;
  return t;
endfunction

task automatic release_restore_wait_busy(string when);
  logic [31:0] restore;
  int reads = 0;
  do begin
    apb_read(RegRestore, restore);
    reads++;
  end while (restore[1] && reads < 40);
  if (!restore[1]) return;
  test_error($sformatf("%s: RESTORE.BUSY still set after %0d reads", when, reads));

  // Keep polling, so the checks after the restore see its end
  do begin
    apb_read(RegRestore, restore);
    reads++;
  end while (restore[1] && reads < 4000);
  if (restore[1]) test_error($sformatf("%s: RESTORE.BUSY still set after %0d reads", when, reads));
  else $display("%s: RESTORE.BUSY fell after %0d reads, at cycle %0d", when, reads, fabric_cycle);
endtask

// Dead-port bit and reason of both ends of a link site (port order N, E, S, W)
function automatic int release_end_port(int site, int which);
  if (site < NumRouters + NumHLinks) return which == 0 ? 1 : 3;
  return which == 0 ? 0 : 2;
endfunction

task automatic release_check_ends(string when, int site);
  for (int which = 0; which < 2; which++) begin
    int router = site_end(site, which);
    int port = release_end_port(site, which);
    logic [31:0] status;
    logic [31:0] reason;
    apb_read(router_reg(router, 0), status);
    apb_read(router_reg(router, 1), reason);
    if (status[port] || status[4] || reason[4*port+:3] != 3'd0) begin
      test_error($sformatf("%s: router %0d port %0d of %s dead %0d, reason %0d (status %h)",
                           when, router, port, site_name(site), status[port],
                           reason[4*port+:3], status));
    end
  end
endtask

task automatic release_check_all_alive(string when);
  for (int r = 0; r < NumTiles; r++) begin
    logic [31:0] status;
    apb_read(router_reg(r, 0), status);
    if (status[4:0] != '0) test_error($sformatf("%s: router %0d status %h", when, r, status));
  end
endtask

// RESTORE UNDER FULL LOAD
// 64-byte traffic from every master, every one backlogged, into slaves without latency. Six
// links are killed by register one after another, (1,2)-(2,2) first. Each kill is lowered 5 to
// 30 cycles later and the restore is written in the next APB transfer. Once BUSY falls, both
// ends must be alive with reason 0, every domain register back at its edge distance, and
// CNT_ROUTER_PORT_DIED up by two for the kill alone (one death at each end). IRQ_STATUS.DEAD is
// then cleared and must stay clear, with both ends alive, for 200 cycles.
task automatic release_restore_traffic();
  traffic_t c = traffic_default();
  int sites[6];
  logic [31:0] died_base;
  logic [31:0] died;
  logic [31:0] irq;
  logic error;
  watchdog_limit = fabric_cycle + 80_000;
  sb.settle_cycles = 300;
  c.count = 1 << 30;
  c.max_open = 40;
  c.full_pieces = 1'b1;
  c.critical_pct = 0;
  c.window = 1 << 16;

  // Links
  sites[0] = NumRouters + 7;
  for (int k = 1; k < 6; k++) begin
    bit again;
    do begin
      sites[k] = NumRouters + $urandom_range(NumLinks - 1);
      again = 1'b0;
      for (int j = 0; j < k; j++) again |= sites[j] == sites[k];
    end while (again);
  end

  traffic_stop = 1'b0;
  fork
    random_all(c, '1);
  join_none
  wait_fabric(800 + $urandom_range(200));

  for (int k = 0; k < 6; k++) begin
    int site = sites[k];
    int delay = 5 + $urandom_range(25);
    longint killed;
    longint restored;
    int extra = 0;
    bit alive;
    apb_read(RegCntPortDied, died_base);

    // Kill, then lower it and restore in the next transfer
    kill_by_register(site, 1'b1);
    killed = fabric_cycle;
    sb.fault_change(map_of(site, -1));
    wait_fabric(delay);
    sb.restore_allow = 1'b1;
    kill_by_register(site, 1'b0);
    sb.fault_change('0);
    apb_write(RegRestore, 32'h1);
    restored = fabric_cycle;
    release_restore_wait_busy("restore_traffic");
    $display("restore_traffic: %s killed at cycle %0d, lowered %0d cycles later, restored at %0d, BUSY clear at %0d",
             site_name(site), killed, delay, restored, fabric_cycle);

    // Once BUSY falls
    release_check_ends($sformatf("%s after BUSY fell", site_name(site)), site);
    check_domains($sformatf("%s after BUSY fell", site_name(site)), compute_dr('0));
    apb_read(RegCntPortDied, died);
    if (died != died_base + 32'd2) begin
      test_error($sformatf("%s: CNT_ROUTER_PORT_DIED rose by %0d for one link kill, expected 2",
                           site_name(site), died - died_base));
    end
    sb.restore_allow = 1'b0;

    // No revival failure later
    u_apb.write(RegIrqStatus, IrqDead, error);
    wait_fabric(200);
    apb_read(RegIrqStatus, irq);
    if ((irq & IrqDead) != 0) begin
      test_error($sformatf("%s: IRQ_STATUS.DEAD set again within 200 cycles of the restore (%h)",
                           site_name(site), irq));
    end
    release_check_ends($sformatf("%s 200 cycles after the restore", site_name(site)), site);
    apb_read(RegCntPortDied, died);
    if (died != died_base + 32'd2) begin
      test_error($sformatf("%s: CNT_ROUTER_PORT_DIED rose by %0d 200 cycles after the restore, expected 2",
                           site_name(site), died - died_base));
    end

    // A failed revival is cleared with more restores, so that every link starts from a
    // fabric without faults
    do begin
      alive = 1'b1;
      for (int r = 0; r < NumTiles; r++) begin
        logic [31:0] status;
        apb_read(router_reg(r, 0), status);
        if (status[4:0] != '0) alive = 1'b0;
      end
      if (!alive) begin
        sb.restore_allow = 1'b1;
        sb.fault_change('0);
        apb_write(RegRestore, 32'h1);
        extra++;
        wait_fabric(60);
        sb.restore_allow = 1'b0;
      end
    end while (!alive && extra < 4);
    if (extra > 0) begin
      $display("restore_traffic: %s needed %0d more restores to come back, alive %0d",
               site_name(site), extra, alive);
    end
    wait_fabric(200 + $urandom_range(200));
  end

  traffic_stop = 1'b1;
  wait fork;
  drain(20_000);
  release_check_all_alive("restore_traffic at the end");
endtask

// A LINK DIES AS A RESTORE TAKES EFFECT
// Traffic as in the restore case, with 8 open per master. Link (1,2)-(2,2) is killed by register
// and lowered 5 to 30 cycles later, and START is written. In the cycle in which the restore
// pulse reaches the routers, every bundle of a second link drawn from the seed is forced to
// zero, so both of its ends die in the cycle before the fault managers act on the pulse, which
// the test checks. Once BUSY falls the restored link must be alive at both ends with reason 0.
// After the heartbeat timeout the broken link must be dead at both ends with one reason, and
// every domain register must match the model with that link as the only fault. The force is
// then released, and restores must bring every port back.

task automatic release_force_site(int site, bit on);
  @(posedge clk);
  #(FabricPeriod / 4);
  if (site < NumRouters + NumHLinks) kill_h[site-NumRouters] = on;
  else kill_v[site-NumRouters-NumHLinks] = on;
endtask

task automatic release_restore_dying();
  traffic_t c = traffic_default();
  int restored = NumRouters + 7;
  int broken;
  int delay = 5 + $urandom_range(25);
  longint pulse_cycle = -1;
  int ends[2];
  int ports[2];
  int extra = 0;
  bit alive;
  watchdog_limit = fabric_cycle + 40_000;
  sb.settle_cycles = 300;
  c.count = 1 << 30;
  c.max_open = 8;
  c.full_pieces = 1'b1;
  c.critical_pct = 0;
  c.window = 1 << 16;

  do broken = NumRouters + $urandom_range(NumLinks - 1); while (broken == restored);
  for (int which = 0; which < 2; which++) begin
    ends[which] = site_end(broken, which);
    ports[which] = release_end_port(broken, which);
  end

  traffic_stop = 1'b0;
  fork
    random_all(c, '1);
  join_none
  wait_fabric(800 + $urandom_range(200));

  // Kill, lower, and restore with the second link forced at the pulse
  kill_by_register(restored, 1'b1);
  sb.fault_change(map_of(restored, -1));
  wait_fabric(delay);
  sb.restore_allow = 1'b1;
  kill_by_register(restored, 1'b0);
  sb.fault_change(map_of(broken, -1));
  fork
    begin
      @(posedge u_dut.u_regs.restore_o);
      pulse_cycle = fabric_cycle;
      if (broken < NumRouters + NumHLinks) kill_h[broken-NumRouters] = 1'b1;
      else kill_v[broken-NumRouters-NumHLinks] = 1'b1;
      #(FabricPeriod / 4);
      if (!u_dut.u_regs.restore_o) test_error("restore_dying: the force missed the pulse cycle");
      for (int which = 0; which < 2; which++) begin
        if (u_dut.router_status[ends[which]].dead[ports[which]]) begin
          test_error($sformatf("restore_dying: router %0d port %0d of %s dead before the pulse cycle ended",
                               ends[which], ports[which], site_name(broken)));
        end
      end
      @(posedge clk);
      #(FabricPeriod / 4);
      for (int which = 0; which < 2; which++) begin
        if (!u_dut.router_status[ends[which]].dead[ports[which]]) begin
          test_error($sformatf("restore_dying: router %0d port %0d of %s not dead in the cycle the restore takes effect",
                               ends[which], ports[which], site_name(broken)));
        end
      end
    end
  join_none
  apb_write(RegRestore, 32'h1);
  release_restore_wait_busy("restore_dying");
  if (pulse_cycle < 0) test_error("restore_dying: no restore pulse reached the routers");
  $display("restore_dying: %s killed and lowered %0d cycles later, %s forced at the pulse in cycle %0d, BUSY clear at %0d",
           site_name(restored), delay, site_name(broken), pulse_cycle, fabric_cycle);
  release_check_ends($sformatf("%s after BUSY fell", site_name(restored)), restored);

  // The broken link settles dead at both ends
  wait_fabric(4 * int'(Cfg.limits.hb_timeout) + 200);
  begin
    logic [31:0] status[2];
    logic [31:0] reason[2];
    for (int which = 0; which < 2; which++) begin
      apb_read(router_reg(ends[which], 0), status[which]);
      apb_read(router_reg(ends[which], 1), reason[which]);
      if (!status[which][ports[which]] || reason[which][4*ports[which]+:3] == 3'd0) begin
        test_error($sformatf("restore_dying: router %0d port %0d of the forced %s alive (status %h, reason %h)",
                             ends[which], ports[which], site_name(broken), status[which], reason[which]));
      end
    end
    if (reason[0][4*ports[0]+:3] != reason[1][4*ports[1]+:3]) begin
      test_error($sformatf("restore_dying: the ends of %s died with reasons %0d and %0d", site_name(broken),
                           reason[0][4*ports[0]+:3], reason[1][4*ports[1]+:3]));
    end
  end
  release_check_ends($sformatf("%s with %s dead", site_name(restored), site_name(broken)), restored);
  check_domains($sformatf("%s dead", site_name(broken)), compute_dr(map_of(broken, -1)));
  sb.restore_allow = 1'b0;

  // Release and restore until every port is back
  release_force_site(broken, 1'b0);
  sb.fault_change('0);
  do begin
    sb.restore_allow = 1'b1;
    apb_write(RegRestore, 32'h1);
    release_restore_wait_busy("restore_dying after the release");
    sb.restore_allow = 1'b0;
    alive = 1'b1;
    for (int r = 0; r < NumTiles; r++) begin
      logic [31:0] status;
      apb_read(router_reg(r, 0), status);
      if (status[4:0] != '0) alive = 1'b0;
    end
    extra++;
  end while (!alive && extra < 4);
  if (!alive) test_error($sformatf("restore_dying: ports still dead after %0d restores", extra));
  check_domains("restore_dying at the end", compute_dr('0));

  traffic_stop = 1'b1;
  wait fork;
  drain(20_000);
  release_check_all_alive("restore_dying at the end");
endtask

// ROUTER KILLED UNDER ITS OWN RESPONSE
// Tile 3 reads 2 KB from tile 8 in one burst, with link (2,2)-(2,3) and routers (1,0) and (3,3)
// already killed. Router (3,0) is killed by register while a response packet of that read
// passes its local output, every kill is lowered two cycles later and a restore follows after
// 270 cycles. From the restore write on, tile 3 reads tile 8 again with the ID of the cut read
// and sends a critical write. The cut packet must not be joined to the responses after the
// restore: at the local output every packet from then on begins with its own head, and every
// transaction ends once, with correct data or one error response, without a hang or an
// assertion.
//
// The response packets of the read reach the local output at a steady spacing. The register
// write reaches the router's control input four cycles after the transfer starts, so the
// transfer is started from the spacing of the two heads before the cut packet to land two
// cycles after its head (+cut_packet, default the third, and +cut_offset). The monitor checks
// that it came inside the packet, and the test fails if the stimulus missed it.
localparam int CutTile = 3;
localparam int CutSource = 8;

bit          cut_watch = 1'b0;
int          cut_heads = 0;        // response heads from the source to the tile
longint      cut_head_at[$];       // their cycles
int          cut_vc = -1;          // VC of the latest of them
bit          cut_open[NumVcs];     // a packet on the VC has had its head and no tail yet
longint      cut_kill_cycle = -1;  // first cycle the router sees its kill
bit          cut_hit = 1'b0;       // the kill came inside a response packet of the read
bit          cut_restored = 1'b0;  // the restore has been written
bit          cut_after[NumVcs];    // a packet begun after the restore is open on the VC
int          cut_data[NumVcs];     // its data flits so far
int          cut_format_errors = 0;
string       cut_trace[$];         // flits from the kill on

// From the restore on, every packet at the local output must begin with its own head and carry
// at most four data flits, whatever was cut at the kill
function automatic void cut_check_format(ctrl_t control);
  int vc = int'(control.vc);
  string problem = "";
  case (control.ftype)
    FlitHead, FlitHeadTail: begin
      if (cut_after[vc]) problem = "a head inside an open packet";
      cut_after[vc] = control.ftype == FlitHead;
      cut_data[vc] = 0;
    end
    default: begin
      if (!cut_after[vc]) problem = "a data flit without a head";
      cut_data[vc]++;
      if (cut_data[vc] > MaxDataFlits) problem = "a packet of more than four data flits";
      if (control.ftype == FlitTail) cut_after[vc] = 1'b0;
    end
  endcase
  if (problem != "") begin
    cut_format_errors++;
    if (cut_format_errors <= 5) begin
      test_error($sformatf("local_cut: %s on VC %0d of the local output of router %0d at cycle %0d, after the restore",
                           problem, vc, CutTile, fabric_cycle));
    end
  end
endfunction

always @(posedge clk) begin
  ctrl_t control;
  head_t head;
  if (cut_watch) begin
    control = u_dut.u_mesh.local_out_o[CutTile].ctrl;
    head = head_t'(u_dut.u_mesh.local_out_o[CutTile].flit.payload);
    if (cut_kill_cycle < 0 && u_dut.u_mesh.ctrl_i[CutTile].kill_router) begin
      cut_kill_cycle = fabric_cycle;
      cut_hit = cut_vc >= 0 && cut_open[cut_vc];
    end
    if (control.valid && control.ftype != FlitConfig) begin
      if (cut_kill_cycle >= 0 && cut_trace.size() < 60) begin
        cut_trace.push_back($sformatf("cycle %0d VC %0d type %0d poison %0d%s", fabric_cycle,
                                      control.vc, control.ftype, control.poison,
                                      control.ftype inside {FlitHead, FlitHeadTail}
                                      ? $sformatf(" head %0d to %0d opcode %0d seq %0d tag %0d",
                                                  head.src, head.dst, head.opcode, head.seq, head.tag)
                                      : ""));
      end
      if (cut_restored) cut_check_format(control);
      case (control.ftype)
        FlitHead: begin
          cut_open[control.vc] = 1'b1;
          if (head.opcode == OpReadRsp && int'(head.src) == CutSource
              && int'(head.dst) == CutTile) begin
            cut_head_at.push_back(fabric_cycle);
            cut_heads++;
            cut_vc = int'(control.vc);
          end
        end
        FlitTail, FlitHeadTail: cut_open[control.vc] = 1'b0;
        default: ;
      endcase
    end
  end
end

task automatic release_local_cut();
  int link_site = NumRouters + NumHLinks + 10;
  int unsigned bus = ini_bytes(CutTile);
  addr_t base = private_base(CutTile, CutSource) + 'h1000;
  ref_fault_map_t map;
  axi_txn fill[$];
  axi_txn long_read;
  axi_txn after[$];
  axi_txn critical;
  axi_txn check;
  bit alive;
  int restores = 0;
  longint restored;
  longint period;
  int packet = 3;  // response packet of the read that is cut
  int offset = 2;  // cycles from its head to the kill
  void'($value$plusargs("cut_packet=%d", packet));
  void'($value$plusargs("cut_offset=%d", offset));
  watchdog_limit = fabric_cycle + 40_000;
  sb.settle_cycles = 300;

  // Data for the reads
  for (int k = 0; k < 8; k++) begin
    axi_txn t = release_write(CutTile, base + addr_t'(256 * k), 256 / bus - 1, log2_bytes(bus),
                              BurstIncr, 1);
    issue(t);
    fill.push_back(t);
  end
  release_wait_all(fill, 5000, "local_cut, fill");

  // Faults before the cut
  kill_by_register(link_site, 1'b1);
  kill_by_register(1, 1'b1);
  kill_by_register(15, 1'b1);
  map = add_fault(add_fault(map_of(link_site, -1), 1), 15);
  sb.fault_change(map);
  wait_fabric(300);

  // Kill inside a response packet
  foreach (cut_open[vc]) begin
    cut_open[vc] = 1'b0;
    cut_after[vc] = 1'b0;
  end
  cut_watch = 1'b1;
  long_read = make_txn(CutTile, 1'b0, base, 2048 / bus - 1, log2_bytes(bus), BurstIncr, 2);
  issue(long_read);
  while (cut_heads < packet - 1 && fabric_cycle < long_read.start_cycle + 3000) @(posedge clk);
  if (cut_heads < packet - 1) begin
    test_error($sformatf("local_cut: the read sent no %0d response packets to the local output",
                         packet - 1));
  end else begin
    period = cut_head_at[packet-2] - cut_head_at[packet-3];
    while (fabric_cycle < cut_head_at[packet-2] + period + offset - 4) @(posedge clk);
  end
  kill_by_register(CutTile, 1'b1);
  sb.fault_change(add_fault(map, CutTile));

  // Every kill lowered two cycles later, the restore 270 cycles after
  wait_fabric(2);
  $display("local_cut: router %0d killed at cycle %0d, %0d response heads seen, inside a packet %0d",
           CutTile, cut_kill_cycle, cut_heads, cut_hit);
  if (!cut_hit) test_error("local_cut: the kill did not reach the router inside a response packet");
  stress_kill_router = '0;
  stress_kill_v = '0;
  apb_write(RegRouterKill, 32'h0);
  apb_write(RegLinkKillV, 32'h0);
  wait_fabric(270);
  sb.restore_allow = 1'b1;
  sb.fault_change('0);
  apb_write(RegRestore, 32'h1);
  restored = fabric_cycle;
  cut_restored = 1'b1;

  // New reads and a critical write of tile 3, from the restore on. Every second read is
  // critical, so that response copies come back on both classes, the class of the cut packet
  // among them.
  for (int k = 0; k < 8; k++) begin
    axi_txn t = make_txn(CutTile, 1'b0, base + addr_t'(64 * k), PieceBytes / bus - 1,
                         log2_bytes(bus), BurstIncr, 2);
    t.user = k % 2;
    issue(t);
    after.push_back(t);
  end
  critical = release_write(CutTile, base + 'h1000, PieceBytes / bus - 1, log2_bytes(bus),
                           BurstIncr, 4);
  critical.user = 1'b1;
  issue(critical);
  after.push_back(critical);

  // Every port alive, with more restores if a port still held flits
  do begin
    if (restores > 0) begin
      sb.fault_change('0);
      apb_write(RegRestore, 32'h1);
    end
    restores++;
    release_restore_wait_busy("local_cut");
    alive = 1'b1;
    for (int r = 0; r < NumTiles; r++) begin
      logic [31:0] status;
      apb_read(router_reg(r, 0), status);
      if (status[4:0] != '0) alive = 1'b0;
    end
  end while (!alive && restores < 3);
  sb.restore_allow = 1'b0;
  $display("local_cut: restore at cycle %0d, every port alive %0d after %0d restores at cycle %0d",
           restored, alive, restores, fabric_cycle);
  if (!alive) test_error($sformatf("local_cut: dead ports remain after %0d restores", restores));
  release_wait_all(after, 4000, "local_cut, after the restore");

  // Once every port is alive the model expects OKAY
  after.delete();
  for (int k = 0; k < 4; k++) begin
    axi_txn t = make_txn(CutTile, 1'b0, base + addr_t'(64 * k), PieceBytes / bus - 1,
                         log2_bytes(bus), BurstIncr, 3);
    issue(t);
    after.push_back(t);
  end
  check = make_txn(CutTile, 1'b0, critical.addr, critical.len, critical.size, BurstIncr, 4);
  issue(check);
  after.push_back(check);
  after.push_back(make_txn(CutTile, 1'b0, base, 2048 / bus - 1, log2_bytes(bus), BurstIncr, 3));
  issue(after[after.size()-1]);
  release_wait_all(after, 4000, "local_cut, once alive");
  release_expect_okay(after, "local_cut, once alive");
  wait_txn(long_read);
  $display("local_cut: the cut read ended %s at cycle %0d", resp_name(long_read.resp),
           long_read.done_cycle);
  cut_watch = 1'b0;
  foreach (cut_trace[i]) $display("local_cut: local output, %s", cut_trace[i]);
  drain(6000);
endtask

// ZERO LANES OF A 256-BIT READ
// Every byte of a read beat that the read does not carry must be zero at the initiator port,
// whatever an earlier transaction left there or the slave drove on its other lanes. Each
// narrow read follows a full-width read of the same lanes with bytes that are never zero.
// Both addresses of the case lie in mapped targets: 0x9_0000_0018 in target 9 (128 bits) and
// 0x0_0000_1580 in target 0 (64 bits).
task automatic release_check_lanes(axi_txn t, logic [31:0] allowed, string what);
  if (release_beats[t.tile].size() != t.len + 1) begin
    test_error($sformatf("%s: %0d R beats seen at tile %0d for %s", what,
                         release_beats[t.tile].size(), t.tile, t.describe()));
    return;
  end
  foreach (release_beats[t.tile][beat]) begin
    logic [255:0] data = release_beats[t.tile][beat].data;
    for (int lane = 0; lane < 32; lane++) begin
      if (allowed[lane] || data[lane*8+:8] == 8'h00) continue;
      test_error($sformatf("%s: beat %0d of %s holds %h on lane %0d, expected zero", what, beat,
                           t.describe(), data[lane*8+:8], lane));
    end
    $display("wide_read_lanes: %s beat %0d data %h", what, beat, data);
  end
endtask

task automatic release_wide_read_lanes();
  axi_txn fill;
  axi_txn wide;
  axi_txn narrow;
  axi_txn first;
  axi_txn second;
  watchdog_limit = fabric_cycle + 20_000;

  // Tile 12, four bytes at 0x9_0000_0018
  fill = release_write(12, 40'h9_0000_0000, 0, 5, BurstIncr, 1);
  issue(fill);
  wait_txn(fill);
  wide = make_txn(12, 1'b0, 40'h9_0000_0000, 0, 5, BurstIncr, 1);
  issue(wide);
  wait_txn(wide);
  release_beats[12].delete();
  narrow = make_txn(12, 1'b0, 40'h9_0000_0018, 0, 2, BurstIncr, 1);
  issue(narrow);
  wait_txn(narrow);
  wait_fabric(4);
  release_check_lanes(narrow, 32'h0f00_0000, "tile 12, 4 bytes at 0x9_0000_0018");

  // Tile 13, 64 bytes at 0x0_0000_1580, then one byte at 0x0_0000_15bf
  fill = release_write(13, 40'h0_0000_1580, 1, 5, BurstIncr, 2);
  issue(fill);
  wait_txn(fill);
  first = make_txn(13, 1'b0, 40'h0_0000_1580, 1, 5, BurstIncr, 2);
  issue(first);
  wait_txn(first);
  release_beats[13].delete();
  second = make_txn(13, 1'b0, 40'h0_0000_15bf, 0, 5, BurstIncr, 2);
  issue(second);
  wait_txn(second);
  wait_fabric(4);
  release_check_lanes(second, 32'h8000_0000, "tile 13, one byte at 0x0_0000_15bf");
  drain(2000);
endtask

// WRAP INSIDE ONE 64-BYTE WINDOW
// Tile 1 (64 bits) writes and reads two 2-byte beats at 0x2_0000_0792 with WRAP, whose
// container is 0x790 to 0x793. The burst lies inside one 64-byte window, so the slave at tile 2
// must see it as one WRAP request on each channel, with the same address and bytes.
task automatic release_wrap_window();
  addr_t start = 40'h2_0000_0792;
  axi_txn write;
  axi_txn read;
  watchdog_limit = fabric_cycle + 20_000;
  release_requests.delete();
  write = release_write(1, start, 1, 1, BurstWrap, 3);
  issue(write);
  wait_txn(write);
  read = make_txn(1, 1'b0, start, 1, 1, BurstWrap, 3);
  issue(read);
  wait_txn(read);
  wait_fabric(10);
  if (write.resp != RespOkay || read.resp != RespOkay) begin
    test_error($sformatf("wrap_window: write %s, read %s, expected OKAY", resp_name(write.resp),
                         resp_name(read.resp)));
  end
  for (int channel = 0; channel < 2; channel++) begin
    bit is_write = channel == 0;
    int seen = 0;
    foreach (release_requests[i]) begin
      release_ax_t r = release_requests[i];
      if (r.tile != 2 || r.write != is_write || int'(r.id >> tmw_pkg::IdW) != 1) continue;
      seen++;
      $display("wrap_window: %s at tile 2: addr %h len %0d size %0d burst %0d", is_write ? "AW" : "AR",
               r.addr, r.len, r.size, r.burst);
      if (r.burst != BurstWrap || r.addr != start || ((r.len + 1) << r.size) != 4) begin
        test_error($sformatf("wrap_window: %s at tile 2 has addr %h len %0d size %0d burst %0d, expected one WRAP of 4 bytes at %h",
                             is_write ? "AW" : "AR", r.addr, r.len, r.size, r.burst, start));
      end
    end
    if (seen != 1) begin
      test_error($sformatf("wrap_window: %0d %s requests of tile 1 at tile 2, expected one", seen,
                           is_write ? "AW" : "AR"));
    end
  end
  drain(2000);
endtask

// RESPONSES THAT MATCH NO REQUEST
// The slave of one target port sends a B, or one R beat with RLAST, while nothing is owed to
// it. The port must take it, drop it and count it once in CNT_TGT_UNEXPECTED_RSP, with
// IRQ_STATUS.SLAVE, one more UNCORR_TOTAL and a first-error record of the target NI (code 10,
// the AXI ID in ERR_FIRST_SEQ). The target must then go on serving requests, also after a
// fabric reset and when the response arrives in the drain that follows a reset.
task automatic release_send_stray(int target, bit read_beat, int unsigned id);
  case (target)
    0: if (read_beat) g_tile[0].g_tgt.u_slave.send_stray_r(id, RespOkay);
       else g_tile[0].g_tgt.u_slave.send_stray_b(id, RespOkay);
    4: if (read_beat) g_tile[4].g_tgt.u_slave.send_stray_r(id, RespOkay);
       else g_tile[4].g_tgt.u_slave.send_stray_b(id, RespOkay);
    5: if (read_beat) g_tile[5].g_tgt.u_slave.send_stray_r(id, RespOkay);
       else g_tile[5].g_tgt.u_slave.send_stray_b(id, RespOkay);
    default: test_error($sformatf("no unexpected response is built for target %0d", target));
  endcase
endtask

function automatic int unsigned release_slave_queued(int target);
  case (target)
    0: return g_tile[0].g_tgt.u_slave.responses_queued();
    4: return g_tile[4].g_tgt.u_slave.responses_queued();
    5: return g_tile[5].g_tgt.u_slave.responses_queued();
    default: return 0;
  endcase
endfunction

// Sends one unexpected response, waits until the port has taken it and checks what it counts
task automatic release_stray_once(int target, bit read_beat, int unsigned id, bit check_record,
                                  string what);
  logic [31:0] count_base;
  logic [31:0] total_base;
  logic [31:0] value;
  logic error;
  longint since;
  if (release_slave_queued(target) != 0) begin
    test_error($sformatf("%s: the slave of tile %0d still owes %0d responses", what, target,
                         release_slave_queued(target)));
  end
  if (check_record) begin
    clear_first_error();
    u_apb.write(RegIrqStatus, 32'h0000_01ff, error);
  end
  apb_read(RegCntTgt + 16'(4 * EventUnexpectedRsp), count_base);
  apb_read(RegUncorrTotal, total_base);

  since = fabric_cycle;
  release_send_stray(target, read_beat, id);
  while (release_responses_taken(target, !read_beat, id, since) == 0
         && fabric_cycle < since + 400) @(posedge clk);
  if (release_responses_taken(target, !read_beat, id, since) == 0) begin
    test_error($sformatf("%s: the unexpected %s with ID %h was not taken at tile %0d within 400 cycles",
                         what, read_beat ? "R beat" : "B", id, target));
    return;
  end
  $display("%s: unexpected %s with ID %h taken at tile %0d at cycle %0d", what,
           read_beat ? "R beat" : "B", id, target, fabric_cycle);
  wait_fabric(10);

  apb_read(RegCntTgt + 16'(4 * EventUnexpectedRsp), value);
  if (value != count_base + 1) begin
    test_error($sformatf("%s: CNT_TGT_UNEXPECTED_RSP went from %0d to %0d, expected one more",
                         what, count_base, value));
  end
  apb_read(RegUncorrTotal, value);
  if (value != total_base + 1) begin
    test_error($sformatf("%s: UNCORR_TOTAL went from %0d to %0d, expected one more", what,
                         total_base, value));
  end
  apb_read(RegIrqStatus, value);
  if ((value & IrqSlave) == 0) test_error($sformatf("%s: IRQ_STATUS %h without SLAVE", what, value));
  if (!check_record) return;
  apb_read(RegErrFirst, value);
  if (!value[0] || value[9:8] != 2'd2 || int'(value[15:12]) != target || value[27:24] != 4'd10)
  begin
    test_error($sformatf("%s: ERR_FIRST %h, expected a record of the target NI of tile %0d with code 10",
                         what, value, target));
  end
  apb_read(RegErrFirstSeq, value);
  if (value[12:0] != 13'(id)) begin
    test_error($sformatf("%s: ERR_FIRST_SEQ %h, expected the ID %h", what, value, id));
  end
endtask

// Tiles 6 and 7 read back 8 bytes each, tiles 8 and 9 write 8 bytes, all at once
task automatic release_four_to(int target, addr_t offset, string what);
  axi_txn txns[$];
  longint since = fabric_cycle;
  for (int tile = 6; tile <= 9; tile++) begin
    addr_t addr = private_base(tile, target) + offset;
    axi_txn t = (tile < 8) ? make_txn(tile, 1'b0, addr, 0, 3, BurstIncr, 4)
                           : release_write(tile, addr, 0, 3, BurstIncr, 4);
    issue(t);
    txns.push_back(t);
  end
  release_wait_all(txns, 3000, what);
  release_expect_okay(txns, what);
  foreach (txns[i]) begin
    if (release_requests_from(target, txns[i].tile, txns[i].write, since) != 1) begin
      test_error($sformatf("%s: %s reached the slave of tile %0d %0d times, expected once", what,
                           txns[i].describe(), target,
                           release_requests_from(target, txns[i].tile, txns[i].write, since)));
    end
  end
endtask

task automatic release_preload(int target, addr_t offset);
  axi_txn txns[$];
  for (int tile = 6; tile <= 7; tile++) begin
    axi_txn t = release_write(tile, private_base(tile, target) + offset, 0, 3, BurstIncr, 4);
    issue(t);
    txns.push_back(t);
  end
  release_wait_all(txns, 3000, "preload");
  release_expect_okay(txns, "preload");
endtask

task automatic release_stray_reset(int target, bit read_beat);
  int unsigned id = 'h37;
  int cycles = 2 + $urandom_range(18);
  watchdog_limit = fabric_cycle + 30_000;
  release_preload(target, 'h100);
  wait_fabric(50);
  release_stray_once(target, read_beat, id, 1'b1, "stray_reset");
  wait_fabric(20 + $urandom_range(50));
  $display("stray_reset: fabric reset for %0d cycles at cycle %0d", cycles, fabric_cycle);
  fabric_reset_pulse(cycles);
  wait_fabric(100);
  release_four_to(target, 'h100, "stray_reset, after the reset");
  drain(3000);
endtask

// The first response comes after a reset with nothing owed, as after power-up, the second in
// the drain of a reset that left a write held at the slave. The target must wait for the
// held write's own response and only then present the new requests.
task automatic release_stray_drain(int target, bit read_beat);
  int unsigned id = 'h37;
  axi_txn old_write;
  axi_txn fresh[$];
  sb_entry old_entry;
  sb_entry fresh_entry[$];
  longint since;
  watchdog_limit = fabric_cycle + 40_000;
  release_preload(target, 'h100);
  wait_fabric(50);

  // Reset with nothing owed
  fabric_reset_pulse(2 + $urandom_range(18));
  wait_fabric(10);
  release_stray_once(target, read_beat, id, 1'b1, "stray_drain, idle reset");
  wait_fabric(100);
  release_four_to(target, 'h100, "stray_drain, after the idle reset");
  wait_fabric(100);

  // Reset with a write held at the slave
  slave_hold[target] = 1'b1;
  since = fabric_cycle;
  old_write = release_write(6, private_base(6, target) + 'h200, 0, 3, BurstIncr, 5);
  old_entry = sb.start(old_write);
  ini_queue[6].push_back(old_write);
  while (release_requests_from(target, 6, 1'b1, since) == 0 && fabric_cycle < since + 1000) begin
    @(posedge clk);
  end
  if (release_requests_from(target, 6, 1'b1, since) == 0) begin
    test_error("stray_drain: the held write never reached the slave");
  end
  wait_fabric(20);
  fabric_reset_pulse(2 + $urandom_range(18));
  since = fabric_cycle;
  wait_fabric(10);
  release_stray_once(target, read_beat, id, 1'b0, "stray_drain, held write");

  fresh.push_back(release_write(6, private_base(6, target) + 'h240, 0, 3, BurstIncr, 5));
  fresh.push_back(make_txn(7, 1'b0, private_base(7, target) + 'h100, 0, 3, BurstIncr, 4));
  foreach (fresh[i]) begin
    fresh_entry.push_back(sb.start(fresh[i]));
    ini_queue[fresh[i].tile].push_back(fresh[i]);
  end
  wait_fabric(300);
  foreach (fresh[i]) begin
    if (release_requests_from(target, fresh[i].tile, fresh[i].write, since) != 0) begin
      test_error($sformatf("stray_drain: %s reached the slave while the held write was still owed",
                           fresh[i].describe()));
    end
  end
  slave_hold[target] = 1'b0;
  wait_txn(old_write);
  release_wait_all(fresh, 3000, "stray_drain, after the held write");
  release_expect_okay(fresh, "stray_drain, after the held write");
  wait_fabric(10);
  $display("stray_drain: held write ended %s, executed at cycle %0d", resp_name(old_write.resp),
           old_entry.last_exec_cycle);
  foreach (fresh[i]) begin
    if (fresh_entry[i].first_exec_valid >= 0 && old_entry.last_exec_cycle >= 0
        && fresh_entry[i].first_exec_valid <= old_entry.last_exec_cycle) begin
      test_error($sformatf("stray_drain: %s presented at cycle %0d, before the held write ran at %0d",
                           fresh[i].describe(), fresh_entry[i].first_exec_valid,
                           old_entry.last_exec_cycle));
    end
  end
  drain(3000);
endtask

// One unexpected response with ID 0xe7, then four ordinary reads of the target
task automatic release_stray_reads(int target, bit read_beat);
  int sources[4] = '{2, 6, 9, 13};
  axi_txn reads[$];
  logic [31:0] count_base;
  logic [31:0] value;
  watchdog_limit = fabric_cycle + 20_000;
  apb_read(RegCntTgt + 16'(4 * EventUnexpectedRsp), count_base);
  release_stray_once(target, read_beat, 'he7, 1'b1, "stray_reads");
  foreach (sources[i]) begin
    int unsigned bus = ini_bytes(sources[i]);
    axi_txn t = make_txn(sources[i], 1'b0, private_base(sources[i], target) + 'h300,
                         PieceBytes / bus - 1, log2_bytes(bus), BurstIncr, 1);
    issue(t);
    reads.push_back(t);
  end
  release_wait_all(reads, 3000, "stray_reads");
  release_expect_okay(reads, "stray_reads");
  wait_fabric(10);
  apb_read(RegCntTgt + 16'(4 * EventUnexpectedRsp), value);
  if (value != count_base + 1) begin
    test_error($sformatf("stray_reads: CNT_TGT_UNEXPECTED_RSP went from %0d to %0d over one unexpected response and four reads",
                         count_base, value));
  end
  drain(3000);
endtask

task automatic test_release();
  string name = "restore_traffic";
  string channel = "b";
  int target = 5;
  void'($value$plusargs("case=%s", name));
  void'($value$plusargs("channel=%s", channel));
  void'($value$plusargs("target=%d", target));
  release_watch = 1'b1;
  case (name)
    "restore_traffic": release_restore_traffic();
    "restore_dying": release_restore_dying();
    "local_cut": release_local_cut();
    "wide_read_lanes": release_wide_read_lanes();
    "wrap_window": release_wrap_window();
    "stray_reset": release_stray_reset(target, channel == "r");
    "stray_drain": release_stray_drain(target, channel == "r");
    "stray_reads": release_stray_reads(target, channel == "r");
    default: test_error($sformatf("unknown release case %s", name));
  endcase
endtask
