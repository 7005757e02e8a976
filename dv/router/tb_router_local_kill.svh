  // TILE SIDE OF THE LOCAL PORT ACROSS A KILL
  // The tile counts one credit a flit on every VC and keeps counting while the router is dead.
  // At the kill it gives up the place of the tail that closes its open packet (observe). Under
  // TileLate it sees local_dead_o one cycle late, as the NIs do behind their offer register, so
  // it offers a flit in the first dead cycle and sends nothing in the cycle of the revival. The
  // router refuses that flit, and the tile gets its credit back at once.
  typedef enum int {TileExact, TileLate} tile_rule_e;

  tile_rule_e      tile_rule = TileExact;
  bit              offer_while_dead = 1'b0;  // the tile offers flits while local_dead_o is high
  bit              hold_across = 1'b0;  // local output flits stay in the tile across the revival
  bit              tile_dead = 1'b0;
  int              kill_cycle = -1;
  int              revive_cycle = -1;
  int              hold_until = 0;  // no local output credit goes back before this cycle
  int              tile_taken[NumVcs];  // flits the router took
  int              tile_credits[NumVcs];  // credit pulses of the router
  int              tile_excess[NumVcs];  // credits that would have taken the count above six
  int              tile_refused[NumVcs];  // flits offered while dead
  int              tails_made[NumVcs];  // tails the router made for cut packets of the tile
  flit_bus_t       late_offer;  // flit a late tile has on offer when the router dies
  int              flits_left[NumVcs];  // seen at an output
  int              flits_drained[NumVcs];  // credit with no flit out, met by a drained event
  bit [NumVcs-1:0] credit_before;  // credit pulses of the previous cycle
  int              local_ids[$];  // local packets that may still show flits
  int              seen_plain[int];  // flits of a local packet seen, without a tail the router made
  bit              seen_made_tail[int];
  int              revivals = 0;
  int              revivals_buffered = 0;  // revivals with tile flits still in the router
  int              kills_open_full = 0;  // kills with a full local VC ending in an open packet
  int              revivals_holding = 0;  // revivals with local output flits still in the tile
  int              kills_full = 0;  // kills with a local input VC full or nearly so
  int              kills_open = 0;  // kills that cut a packet of the tile
  int              last_open[NumVcs];  // id of the local packet whose tail the tile has not sent, or -1

  localparam int LocalVcs[3] = '{0, 2, 3};  // VcReq0 of the initiator NI, VcRsp0 and VcRsp1 of the target NI
  localparam int HoldMost = VcDepth - 1;  // local output flits a holding tile keeps while the router is dead

  // TILE MODEL, EVERY CYCLE
  function automatic flit_bus_t offer_dead();
    int        choices[$];
    int        v;
    packet     p;
    flit_bus_t bus = '0;
    for (int k = 0; k < NumVcs; k++) if (send_q[Local][k].size() > 0) choices.push_back(k);
    if (choices.size() == 0 || $urandom_range(3) == 0) return bus;
    v = choices[$urandom_range(choices.size() - 1)];
    p = pkts[send_q[Local][v][0]];
    bus = p.flits[$urandom_range(p.flits.size() - 1)];
    tile_refused[v]++;
    return bus;
  endfunction

  function automatic void local_kill_drive();
    flit_bus_t bus;
    packet     p;
    int        index;

    // Credits of the local input
    for (int v = 0; v < NumVcs; v++) begin
      if (send_credit[Local][v] + local_credit_due[v] > int'(VcDepth)) begin
        fail($sformatf("credit beyond the depth on local VC %0d: the tile holds %0d, %0d more arrive (revival at cycle %0d)",
                       v, send_credit[Local][v], local_credit_due[v], revive_cycle));
        tile_excess[v] += send_credit[Local][v] + local_credit_due[v] - VcDepth;
        send_credit[Local][v] = VcDepth;
      end else begin
        send_credit[Local][v] += local_credit_due[v];
      end
      local_credit_due[v] = 0;
    end

    // Flit of the local input
    if (tile_rule == TileLate && local_dead && cycle == kill_cycle) begin
      local_in = late_offer;
      if (late_offer.ctrl.valid) tile_refused[late_offer.ctrl.vc]++;
    end else if (local_dead) begin
      local_in = offer_while_dead ? offer_dead() : '0;
    end else if (tile_rule == TileLate && cycle == revive_cycle) begin
      local_in = '0;
    end else begin
      bus = next_flit(Local, p, index);
      if (p != null) begin
        flit_taken(Local, p, index);
        tile_taken[p.in_vc]++;
        if (index == 0) begin
          local_ids.push_back(p.id);
          seen_plain[p.id] = 0;
          seen_made_tail[p.id] = 1'b0;
        end
        last_open[p.in_vc] = is_tail(bus.ctrl.ftype) ? -1 : p.id;
      end
      local_in = bus;
    end
    if (tile_rule == TileLate) late_offer = next_offer();

    // Credits of the local output, several VCs in one cycle. While the router is dead a holding
    // tile frees its VCs down to HoldMost flits. The router grants nothing to its local output
    // without a credit, also while it is dead, so with every credit held the link ports could
    // not empty for the restore.
    local_out_credit = '0;
    for (int v = 0; v < NumVcs; v++) begin
      if (local_ret_due[v].size() > 0
          && (local_ret_due[v][0] <= cycle && cycle >= hold_until
              || hold_across && tile_dead && local_ret_due[v].size() > HoldMost)) begin
        void'(local_ret_due[v].pop_front());
        local_out_credit[v] = 1'b1;
        recv_occ[Local][v]--;
      end
    end
  endfunction

  // Next flit of the tile, as it would be offered in the following cycle
  function automatic flit_bus_t next_offer();
    int v = pick_vc(Local);
    packet p;
    if (v < 0) return '0;
    p = pkts[send_q[Local][v][0]];
    return p.flits[p.sent];
  endfunction

  // A credit pulse in cycle c marks a grant in c - 1, so its flit shows on an output in c + 1,
  // or a drained event does. A tail that the router made for a cut packet of the tile returns
  // its credit like the tile's own flits.
  function automatic void local_kill_observe();
    int seen_now[NumVcs];
    int tails_now[NumVcs];
    int unmatched = 0;
    int drained_now = 0;
    int plain;
    packet p;

    // Flits of the local input out in this cycle
    for (int v = 0; v < NumVcs; v++) begin
      seen_now[v] = 0;
      tails_now[v] = 0;
    end
    for (int i = local_ids.size() - 1; i >= 0; i--) begin
      p = pkts[local_ids[i]];
      plain = (p.received < p.sent) ? p.received : p.sent;
      if (plain > seen_plain[p.id]) seen_now[p.in_vc] += plain - seen_plain[p.id];
      seen_plain[p.id] = plain;
      if (p.cut && p.received > p.sent && !seen_made_tail[p.id]) begin
        seen_made_tail[p.id] = 1'b1;
        tails_now[p.in_vc]++;
      end
      if (p.done) local_ids.delete(i);
    end
    for (int q = 0; q < NumPorts; q++) drained_now += int'(events.drained[q]);
    for (int v = 0; v < NumVcs; v++) begin
      seen_now[v] += tails_now[v];
      flits_left[v] += seen_now[v];
      if (seen_now[v] > 1) fail($sformatf("%0d flits of local VC %0d out in one cycle", seen_now[v], v));
      if (seen_now[v] > 0 && !credit_before[v]) begin
        fail($sformatf("a flit of local VC %0d is out with no credit in the cycle before", v));
      end
      if (credit_before[v] && seen_now[v] == 0) begin
        unmatched++;
        flits_drained[v]++;
      end
    end
    if (unmatched > drained_now) begin
      fail($sformatf("%0d local credits in the cycle before with no flit out, %0d drained events", unmatched,
                     drained_now));
    end
    for (int v = 0; v < NumVcs; v++) begin
      credit_before[v] = local_in_credit[v];
      tile_credits[v] += int'(local_in_credit[v]);
    end

    // Kill and revival
    if (local_dead && !tile_dead) begin
      bit full = 1'b0;
      bit open_full = 1'b0;
      bit open = 1'b0;
      tile_dead = 1'b1;
      kill_cycle = cycle;
      $display("cycle %0d: router dead, local input VC 0: %0d in, VC 2: %0d in, VC 3: %0d in, open packets %0d %0d %0d",
               cycle, local_buffered(0), local_buffered(2), local_buffered(3), last_open[0] >= 0,
               last_open[2] >= 0, last_open[3] >= 0);
      foreach (LocalVcs[k]) begin
        if (local_buffered(LocalVcs[k]) >= VcDepth - 1) full = 1'b1;
        if (local_buffered(LocalVcs[k]) == VcDepth && last_open[LocalVcs[k]] >= 0) open_full = 1'b1;
      end
      // Every open packet of the tile gets one tail, which takes a place of its own
      for (int v = 0; v < NumVcs; v++) begin
        if (last_open[v] < 0) continue;
        open = 1'b1;
        tails_made[v]++;
        last_open[v] = -1;
      end
      kills_full += full;
      kills_open_full += open_full;
      kills_open += open;
      foreach (pkts[id]) if (pkts[id].sent > 0 && !pkts[id].done) pkts[id].may_drain = 1'b1;
    end
    if (!local_dead && tile_dead) begin
      tile_dead = 1'b0;
      revive_cycle = cycle;
      // The NI closes and drops a packet cut at the local output
      for (int v = 0; v < NumVcs; v++) open_id[Local][v] = -1;
      // Nothing is taken in this cycle yet, and the credits of the cycle before are matched
      revival_check();
    end
  endfunction

  // Flits of the tile and tails made for it that a local input VC holds
  function automatic int local_buffered(int v);
    return tile_taken[v] + tails_made[v] - flits_left[v] - flits_drained[v];
  endfunction

  // The tile's count must equal the free places of each local input VC: six less the flits and
  // tails the router took and neither sent out nor discarded. A tail in a full VC takes the
  // spare entry, and the tile then owes that place (a count of -1).
  function automatic void check_local_credits(string when);
    int buffered;
    for (int v = 0; v < NumVcs; v++) begin
      buffered = local_buffered(v);
      if (buffered < 0 || buffered > VcDepth + 1) fail($sformatf("%0d flits of local VC %0d in the router %s", buffered, v, when));
      if (send_credit[Local][v] != VcDepth - buffered) begin
        fail($sformatf("%s: the tile holds %0d credits of local VC %0d with %0d flits still in the router, expected %0d",
                       when, send_credit[Local][v], v, buffered, VcDepth - buffered));
      end
    end
  endfunction

  function automatic void revival_check();
    int    buffered;
    int    any = 0;
    int    held = 0;
    string text = "";
    revivals++;
    for (int v = 0; v < NumVcs; v++) begin
      buffered = local_buffered(v);
      any += buffered;
      held += recv_occ[Local][v];
      text = {text, $sformatf(" VC %0d: %0d in, %0d credits;", v, buffered, send_credit[Local][v])};
    end
    if (any > 0) revivals_buffered++;
    if (held > 0) revivals_holding++;
    $display("cycle %0d: revival %0d, killed at %0d, local input%s %0d local output flits held by the tile", cycle,
             revivals, kill_cycle, text, held);
    check_local_credits($sformatf("at the revival in cycle %0d", revive_cycle));
  endfunction

  // STIMULUS
  task automatic queue_local(int vc, int count);
    ref_dr_table_t world = compute_dr('0);
    int            id;
    int            made = 0;
    for (int attempt = 0; made < count && attempt < 100 * count; attempt++) begin
      // Mostly reads of one flit, some 64-byte writes
      make_packet(Local, world, -1, ($urandom_range(9) < 6) ? 1 : MaxFlits, 1'b1, id, -1, -1, -1, vc % 2);
      if (id == 0) continue;
      if (pkts[id].in_vc != vc) begin
        remove_order(pkts[id]);
        if (pkts[id].next_unreachable) exp_unreachable--;
        pkts.delete(id);
        continue;
      end
      queue_packet(id);
      made++;
    end
    if (made < count) fail($sformatf("found only %0d local packets on VC %0d", made, vc));
  endtask

  function automatic bit links_empty();
    for (int d = 0; d < NumDirs; d++) if (link_exists[d] && !status.vcs_empty[d]) return 1'b0;
    return 1'b1;
  endfunction

  function automatic int local_returns_due();
    int due = 0;
    for (int v = 0; v < NumVcs; v++) due += local_ret_due[v].size();
    return due;
  endfunction

  // Free the local output in the tile from a given cycle on, one flit a cycle per VC
  function automatic void release_local_output(int from);
    hold_until = from;
    recv_stall_until[Local] = 0;
    for (int v = 0; v < NumVcs; v++) for (int i = 0; i < local_ret_due[v].size(); i++) local_ret_due[v][i] = from + i;
  endfunction

  // Software kills the router, clears the kill and writes START. The pulse waits, as the
  // register block does, until every link port to revive shows its VCs empty.
  task automatic kill_and_revive(int kill_cycles, int start_delay);
    int waited = 0;
    router_killed = 1'b1;
    for (int d = 0; d < NumDirs; d++) begin
      if (!link_exists[d]) continue;
      reason_expect[d] = DeadKill;
      fault_cycle[d] = cycle + 1;
      dead_expect[d] = 1'b1;
      send_hold[d] = 1'b1;
    end
    @(negedge clk);
    #1;
    ctrl.kill_router = 1'b1;
    wait_cycles(1);
    if (!tile_dead) fail("local_dead_o low in the cycle after the kill");
    // The tile has its next packets ready at the revival, and offers them meanwhile if it may
    foreach (LocalVcs[k]) if (send_q[Local][LocalVcs[k]].size() < 4) queue_local(LocalVcs[k], hold_across ? 2 : 6);
    wait_cycles(kill_cycles - 1);
    ctrl.kill_router = 1'b0;
    router_killed = 1'b0;
    wait_cycles(start_delay);
    // Without a hold the tile has freed its local output before the revival
    while (!hold_across && local_returns_due() > 0 && waited < 200) begin
      wait_cycles(1);
      waited++;
    end
    if (!links_empty()) begin
      while (!links_empty() && waited < 5000) begin
        wait_cycles(1);
        waited++;
      end
      if (waited >= 5000) fail("link ports of the killed router never empty");
      wait_cycles(3);
    end
    pulse_restore();
    epoch_expect = ~epoch_expect;
    dr_expect = edge_set(Tile);
    dr_change_cycle = cycle + 1;
    waited = 0;
    while (tile_dead && waited < 20) begin
      wait_cycles(1);
      waited++;
    end
    if (tile_dead) fail("local_dead_o still high 20 cycles after the restore");
  endtask

  task automatic test_local_kill(string name);
    int rounds = 10;
    int link_load;
    bit quick;
    int d;
    int id;

    case (name)
      "local_kill_late":    tile_rule = TileLate;
      "local_kill_offer":   offer_while_dead = 1'b1;
      "local_kill_hold":    hold_across = 1'b1;
      default:              tile_rule = TileExact;
    endcase
    local_kill_on = 1'b1;
    for (int v = 0; v < NumVcs; v++) last_open[v] = -1;
    $display("tile rule %s, offers while dead %0b, holds the local output across the revival %0b", tile_rule.name(),
             offer_while_dead, hold_across);

    for (int round = 0; round < rounds; round++) begin
      // Slow link outputs, so the local input VCs fill
      for (int q = 0; q < NumDirs; q++) begin
        recv_fast[q] = 1'b0;
        recv_delay_max[q] = $urandom_range(4, 16);
        recv_stall_pct[q] = $urandom_range(5, 25);
        send_rate[q] = $urandom_range(40, 100);
      end
      send_rate[Local] = 100;
      recv_fast[Local] = 1'b1;
      // With the local output held, the local input waits for the revival, so that only the
      // local output is judged
      if (!hold_across) foreach (LocalVcs[k]) if (send_q[Local][LocalVcs[k]].size() < 4) queue_local(LocalVcs[k], 8);

      // Every third round the kill is as short as software can make it, with a local VC full
      // and nothing on the links, so the pulse follows the START at once
      quick = round % 3 == 0 && !hold_across;

      // Cut packets on the links in most other rounds
      link_load = quick ? 0 : $urandom_range(3);
      if (link_load > 0) begin
        for (int q = 0; q < NumDirs; q++) begin
          if (!link_exists[q]) continue;
          for (int n = $urandom_range(1, 4); n > 0; n--) begin
            make_packet(q, compute_dr('0), -1, 0, 1'b1, id);
            if (id > 0) queue_packet(id);
          end
        end
      end
      if (hold_across) begin
        recv_fast[Local] = 1'b0;
        recv_delay_max[Local] = 0;
        recv_stall_pct[Local] = 0;
        recv_stall_until[Local] = cycle + 100000;
        d = random_link();
        stream(compute_dr('0), d, Local, 3, MaxFlits, -1);
      end

      wait_cycles($urandom_range(25, 140));
      if (hold_across) local_input_empty(2000);
      if (quick) begin
        // The link outputs return no credit until the kill, so the local VCs fill
        for (int q = 0; q < NumDirs; q++) recv_stall_until[q] = cycle + 100000;
        local_vc_full(500);
      end
      kill_and_revive(quick ? 2 : $urandom_range(2, 16), quick ? 1 : $urandom_range(1, 4));
      for (int q = 0; q < NumDirs; q++) recv_stall_until[q] = 0;

      // After the revival the tile injects at once, and the local output is held for a while
      // under a burst from the links, so an extra router credit would overrun the tile
      if (hold_across) begin
        release_local_output(cycle + $urandom_range(20, 60));
      end else begin
        recv_fast[Local] = 1'b0;
        recv_delay_max[Local] = 0;
        recv_stall_pct[Local] = 0;
        recv_stall_until[Local] = cycle + $urandom_range(20, 60);
      end
      for (int n = 0; n < 2; n++) begin
        d = random_link();
        stream(compute_dr('0), d, Local, 3, MaxFlits, -1);
      end
      wait_cycles($urandom_range(40, 120));
    end

    // Let everything leave
    backpressure(1'b0);
    release_local_output(cycle);
    drain_local_kill(20000);
    check_local_credits("at the end");
    close_books();

    $display("local kill: %0d revivals, %0d kills with a local VC full or nearly, %0d kills that cut a packet of the tile, %0d of them in a full VC, %0d revivals with tile flits still in the router, %0d with local output flits held by the tile",
             revivals, kills_full, kills_open, kills_open_full, revivals_buffered, revivals_holding);
    for (int v = 0; v < NumVcs; v++) begin
      $display("local VC %0d: %0d flits taken, %0d tails made, %0d out, %0d drained, %0d credits, %0d beyond six, %0d offered while dead",
               v, tile_taken[v], tails_made[v], flits_left[v], flits_drained[v], tile_credits[v], tile_excess[v],
               tile_refused[v]);
    end
    if (revivals != rounds) fail($sformatf("%0d revivals in %0d rounds", revivals, rounds));
    if (!hold_across && kills_full < 3) fail($sformatf("only %0d kills found a local VC full", kills_full));
    if ((offer_while_dead || tile_rule == TileLate) && tile_refused[0] + tile_refused[2] + tile_refused[3] == 0) fail("no flit offered while dead");
    if (hold_across && revivals_holding == 0) fail("the tile held no local output flit at a revival");
  endtask

  task automatic local_vc_full(int limit);
    int waited = 0;
    bit full = 1'b0;
    while (!full && waited < limit) begin
      foreach (LocalVcs[k]) begin
        if (send_credit[Local][LocalVcs[k]] == 0) full = 1'b1;
        if (send_q[Local][LocalVcs[k]].size() < 4) queue_local(LocalVcs[k], 4);
      end
      if (!full) wait_cycles(1);
      waited++;
    end
    if (!full) fail($sformatf("no local VC full after %0d cycles", limit));
  endtask

  task automatic local_input_empty(int limit);
    int waited = 0;
    int busy;
    do begin
      busy = 0;
      for (int v = 0; v < NumVcs; v++) busy += send_q[Local][v].size() + VcDepth - send_credit[Local][v];
      if (busy > 0) wait_cycles(1);
      waited++;
    end while (busy > 0 && waited < limit);
    if (busy > 0) fail("the local input did not empty before the kill");
  endtask

  // Wait until the queues are empty and nothing has moved for a while
  task automatic drain_local_kill(int limit);
    int busy;
    int waited = 0;
    do begin
      wait_cycles(10);
      waited += 10;
      busy = local_returns_due();
      for (int q = 0; q < 5; q++) for (int v = 0; v < NumVcs; v++) busy += send_q[q][v].size();
      for (int q = 0; q < NumDirs; q++) if (!nbr_silent[q]) busy += ret_due_cycle[q].size();
    end while (busy > 0 && waited < limit);
    if (busy > 0) fail($sformatf("%0d flits or credits still waiting after %0d cycles", busy, limit));
    wait_cycles(100);
  endtask

  // Every flit taken toward an output left by it or was drained there. Packets caught by a kill
  // may end early, and the others must be complete, which final_checks sees to.
  function automatic void close_books();
    int taken, left, drained;
    for (int q = 0; q < 5; q++) begin
      if (q < NumDirs && !link_exists[q]) continue;
      taken = 0;
      left = 0;
      foreach (pkts[id]) begin
        packet p;
        p = pkts[id];
        if (p.out_port != q || p.dropped || p.swallowed) continue;
        taken += p.cut ? p.sent + 1 : p.sent;
        left += p.received;
      end
      drained = ev_drained[q] - drained_base[q];
      $display("output %s: %0d flits taken toward it, %0d out, %0d drained", dir_name(q), taken, left, drained);
      if (left + drained != taken) begin
        fail($sformatf("output %s: %0d flits taken toward it, %0d out and %0d drained", dir_name(q), taken, left, drained));
      end
      drained_base[q] = ev_drained[q];
    end
    foreach (pkts[id]) if (pkts[id].may_drain && !pkts[id].done) pkts[id].settled = 1'b1;
    for (int v = 0; v < NumVcs; v++) begin
      if (tile_credits[v] != tile_taken[v] + tails_made[v]) begin
        fail($sformatf("local VC %0d: %0d flits taken, %0d tails made, %0d credits returned", v, tile_taken[v],
                       tails_made[v], tile_credits[v]));
      end
      if (flits_left[v] + flits_drained[v] != tile_taken[v] + tails_made[v]) begin
        fail($sformatf("local VC %0d: %0d flits taken, %0d tails made, %0d out and %0d drained", v, tile_taken[v],
                       tails_made[v], flits_left[v], flits_drained[v]));
      end
    end
  endfunction
