// LINK KILLED UNDER WESTBOUND CLASS 1 TRAFFIC
// The masters of (0,0) and (1,0) read from the targets of columns 2 and 3 above row 0. Their
// read responses return on Extended-YX, south along the target's column and then west along
// row 0, so they cross (3,0) to (2,0) in class 1 after their turn. The masters of (2,0) and
// (3,0) write to the targets of (0,0) and (1,0), west along the destination row, which the
// early switch may also carry in class 1. Link (1,0)-(2,0) dies right after a class 1 head has
// entered (2,0) with W as its output there, so that packet and the ones behind it need the
// dead link. Every transaction must end once, as the model allows under either map, with
// correct data and no hang. The model delivers every pair under this single fault.
localparam int WestLink = 1;  // horizontal link (1,0)-(2,0)
localparam int WestKillWait = 3000;

// Heads on bundle west[0][2], from (3,0) to (2,0), whose control word says that (2,0) leaves
// by W, counted by routing class before and after the kill
bit     west_count_on = 1'b0;
bit     west_killed = 1'b0;
int     west_heads[2][2];  // [after the kill][class]
int     west_early = 0;  // class 1 heads that entered the mesh at (3,0) itself
longint west_class1_cycle = -1;

always @(posedge clk) begin
  link_ctrl_t control;
  flit_t flit;
  head_t head;
  control = link_ctrl_t'(u_dut.u_mesh.fwd_west[0][2].ctrl[CtrlW-1:0]);
  flit = flit_t'(u_dut.u_mesh.fwd_west[0][2].flit[FlitW-1:0]);
  head = head_t'(flit.payload);
  if (west_count_on && control.ctrl.valid && control.ctrl.ftype inside {FlitHead, FlitHeadTail}
      && control.ctrl.out_port == PortW) begin
    west_heads[west_killed][control.ctrl.vc[0]]++;
    if (control.ctrl.vc[0]) begin
      if (control.ctrl.ftype == FlitHead) west_class1_cycle = fabric_cycle;
      if (int'(head.src) == tile_of(3, 0)) west_early++;
    end
  end
end

// SLVERR responses by target and direction, from the scoreboard's streams. The streams drop a
// transaction 4,000 cycles after its response, so early ones may be missing from the split.
task automatic report_slverr();
  int count[NumTiles][2];
  int found = 0;
  foreach (count[target]) count[target] = '{0, 0};
  foreach (sb.streams[key]) begin
    foreach (sb.streams[key][i]) begin
      sb_entry e = sb.streams[key][i];
      if (!e.t.done || e.t.resp != RespSlvErr || e.target < 0) continue;
      count[e.target][e.t.write]++;
      found++;
    end
  end
  $display("kill_westbound: %0d SLVERR responses, %0d of them still in the streams",
           sb.resp_count[RespSlvErr], found);
  foreach (count[target]) begin
    if (count[target][0] + count[target][1] == 0) continue;
    $display("kill_westbound: SLVERR at target %0d%s: %0d reads, %0d writes", target,
             non_idempotent(target) ? " (non-idempotent)" : "", count[target][0],
             count[target][1]);
  end
endtask

task automatic test_kill_westbound();
  traffic_t reads = traffic_default();
  traffic_t writes = traffic_default();
  ref_fault_map_t map = map_of(NumRouters + WestLink, -1);
  bit software = $test$plusargs("software");
  longint armed;
  longint seen;
  watchdog_limit = fabric_cycle + 150_000;
  reads.count = 40;
  reads.write_pct = 20;
  reads.max_len = 63;
  reads.targets = 16'b1100_1100_1100_0000;
  writes.count = 40;
  writes.write_pct = 80;
  writes.max_len = 63;
  writes.targets = 16'b0000_0000_0000_0011;

  // No slave error or unmapped region, so that every SLVERR comes from the fabric
  reads.error_pct = 0;
  reads.unmapped_pct = 0;
  writes.error_pct = 0;
  writes.unmapped_pct = 0;
  sb.settle_cycles = 300;
  west_heads = '{'{0, 0}, '{0, 0}};
  west_count_on = 1'b1;
  traffic_stop = 1'b0;
  fork
    random_all(reads, 16'b0000_0000_0000_0011);
    random_all(writes, 16'b0000_0000_0000_1100);
  join_none

  // Kill under a class 1 packet that needs the link
  wait_fabric(300);
  armed = fabric_cycle;
  while (west_class1_cycle < armed && fabric_cycle < armed + WestKillWait) @(posedge clk);
  seen = west_class1_cycle;
  if (seen < armed) begin
    test_error($sformatf("no class 1 head bound for %s within %0d cycles, no kill",
                         site_name(NumRouters + WestLink), WestKillWait));
  end else begin
    if (software) apb_write(RegLinkKillH, 32'(1) << WestLink);
    else force_fault_map(map);
    west_killed = 1'b1;
    sb.fault_change(map);
    $display("kill_westbound: %s killed %s at cycle %0d, %0d cycles after a class 1 head %s",
             site_name(NumRouters + WestLink), software ? "by software" : "by force",
             fabric_cycle, fabric_cycle - seen, "bound for it entered (2,0)");
    $display("kill_westbound: heads bound for it before the kill: class 0 %0d, class 1 %0d",
             west_heads[0][0], west_heads[0][1]);
  end

  wait fork;
  drain(40_000);
  west_count_on = 1'b0;
  $display("kill_westbound: heads routed to W at (2,0) after the kill: class 0 %0d, class 1 %0d",
           west_heads[1][0], west_heads[1][1]);
  $display("kill_westbound: class 1 heads from (3,0) itself (early switch): %0d", west_early);
  report_slverr();
  if (!software) release_faults();
endtask
