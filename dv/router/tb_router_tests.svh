// Scenarios of the router testbench, chosen with +test=<name>.

  // TRAFFIC
  bit sprinkle_on = 1'b0;

  function automatic ref_dr_table_t current_world();
    ref_dr_table_t world = compute_dr('0);
    world[Tile] = ref_dr_t'(dr_expect);
    for (int d = 0; d < NumDirs; d++) begin
      if (link_exists[d]) world[next_tile(Tile, d)] = ref_dr_t'(mirror_dr[d]);
    end
    return world;
  endfunction

  function automatic bit input_live(int port);
    if (port == Local) return !dead_local_seen;
    return link_exists[port] && !dead_seen[port] && !dead_expect[port];
  endfunction

  // Queue count packets on every live input
  task automatic traffic(input ref_dr_table_t world, input int count, input int flits = 0);
    int id;
    for (int n = 0; n < count; n++) begin
      for (int q = 0; q < 5; q++) begin
        if (!input_live(q)) continue;
        make_packet(q, world, -1, flits, 1'b1, id);
        if (id > 0) queue_packet(id);
      end
    end
  endtask

  // Packets from one input that leave by one output
  task automatic stream(input ref_dr_table_t world, input int in_port, input int out_port, input int count,
                        input int flits, input int vc);
    int id;
    int made = 0;
    for (int attempt = 0; made < count && attempt < 50 * count; attempt++) begin
      make_packet(in_port, world, out_port, flits, 1'b1, id);
      if (id == 0) break;
      if (vc >= 0 && pkts[id].in_vc != vc) begin
        // Not wanted: take it back out of the books
        remove_order(pkts[id]);
        if (pkts[id].next_unreachable) exp_unreachable--;
        pkts.delete(id);
        continue;
      end
      queue_packet(id);
      made++;
    end
    if (made < count) fail($sformatf("found only %0d packets from %s to %s", made, dir_name(in_port), dir_name(out_port)));
  endtask

  function automatic void backpressure(bit on);
    for (int q = 0; q < 5; q++) begin
      recv_fast[q] = !on;
      recv_delay_max[q] = on ? $urandom_range(0, 8) : 0;
      recv_stall_pct[q] = on ? $urandom_range(0, 4) : 0;
      send_rate[q] = on ? $urandom_range(35, 100) : 100;
    end
  endfunction

  function automatic int random_link();
    int d;
    do d = $urandom_range(NumDirs - 1); while (!link_exists[d]);
    return d;
  endfunction

  // Single-bit errors on every word kind of the live links, one at a time
  task automatic sprinkle();
    int d;
    forever begin
      wait_cycles($urandom_range(5, 40));
      if (!sprinkle_on) continue;
      d = random_link();
      if (dead_seen[d] || dead_expect[d] || nbr_silent[d]) continue;
      wait_taken(d, "a single-bit error");
      case ($urandom_range(3))
        0: begin
          inj_ctrl_on_flit[d] = 0;
          inj_ctrl_bits[d] = 1;
        end
        1: begin
          inj_flit_kind[d] = 0;
          inj_flit_bits[d] = 1;
        end
        2: inj_credit_bits[d] = 1;
        default: inj_mirror_bits[d] = 1;
      endcase
    end
  endtask

  // Wait until an injection was taken by a word, or give up
  task automatic wait_taken(input int d, input string what);
    int waited = 0;
    while ((inj_ctrl_bits[d] > 0 || inj_flit_bits[d] > 0 || inj_credit_bits[d] > 0 || inj_mirror_bits[d] > 0
            || inj_skip_hb[d] || inj_credit_skip_hb[d] || inj_freeze[d] || inj_extra_credit[d] || inj_overrun[d])
           && waited < 4000) begin
      wait_cycles(1);
      waited++;
    end
    if (waited >= 4000) fail($sformatf("injection of %s on %s never found a word", what, dir_name(d)));
  endtask

  function automatic void check_vcs_empty(string when);
    for (int q = 0; q < 5; q++) begin
      if (q < NumDirs && !link_exists[q]) continue;
      if (!status.vcs_empty[q]) fail($sformatf("VCs of port %s not reported empty %s", dir_name(q), when));
    end
  endfunction

  // SCENARIOS
  task automatic test_random();
    ref_dr_table_t  world;
    ref_fault_map_t map;
    fork
      sprinkle();
    join_none
    for (int phase = 0; phase < 6; phase++) begin
      case (phase)
        0: world = compute_dr('0);
        1, 2, 3, 4: begin
          map = random_map(1 + phase % 2);
          world = compute_dr(map);
          $display("phase %0d: %s, router registers %s", phase, map_name(map), dr_text(dr_set_t'(world[Tile])));
        end
        default: begin
          // Mirrors that no fault map gives, to reach detours and verdicts at the next router
          world = compute_dr('0);
          for (int d = 0; d < NumDirs; d++) begin
            int n;
            n = next_tile(Tile, d);
            if (n < 0) continue;
            for (int k = 0; k < NumDirs; k++) world[n][k] = 2'($urandom_range(edge_hops(n, k)));
          end
          $display("phase %0d: random mirrors", phase);
        end
      endcase
      if (phase < 5) begin
        set_world(world, phase != 0);
        world = current_world();
      end else begin
        // Upstream routers that route with registers of their own choice, as after a change
        // in flight, so that packets also arrive with the verdict for this router
        set_world(world, 1'b1);
        world = current_world();
        for (int k = 0; k < NumDirs; k++) world[Tile][k] = 2'($urandom_range(edge_hops(Tile, k)));
      end
      backpressure(phase != 0);
      sprinkle_on = 1'b1;
      traffic(world, 120);
      drain(30000);
      sprinkle_on = 1'b0;
      wait_cycles(50);
    end
  endtask

  task automatic test_perf();
    ref_dr_table_t world = current_world();
    int            id;
    int            in_port, out_port;
    real           rate_in, rate_out;

    // Zero-load latency, one packet at a time from every input
    backpressure(1'b0);
    for (int n = 0; n < 40; n++) begin
      for (int q = 0; q < 5; q++) begin
        if (!input_live(q)) continue;
        make_packet(q, world, -1, 1, 1'b1, id);
        if (id == 0) continue;
        queue_packet(id);
        wait_cycles(12);
        if (!pkts[id].done) begin
          fail($sformatf("%s not out 12 cycles after it was sent", pkt_name(pkts[id])));
          continue;
        end
        if (q == Local && pkts[id].out_port != Local) lat_local_link.push_back(pkts[id].out_cycle - pkts[id].send_cycle);
        else if (q != Local && pkts[id].out_port != Local) lat_link_link.push_back(pkts[id].out_cycle - pkts[id].send_cycle);
        else if (q != Local) lat_link_local.push_back(pkts[id].out_cycle - pkts[id].send_cycle);
      end
    end
    report_latency("link to link (one hop)", lat_link_link, HopCycles);
    report_latency("local input to link", lat_local_link, SourceCycles);
    report_latency("link to local output", lat_link_local, HopCycles);

    // One VC of one input streams through a straight or turning path
    in_port = (Tile == 5) ? 3 : 0;
    out_port = 1;
    for (int q = 0; q < 5; q++) begin
      sent_count[q] = 0;
      recv_flits[q] = 0;
    end
    stream(world, in_port, out_port, 150, MaxFlits, 0);
    drain(5000);
    rate_in = real'(sent_count[in_port]) / real'(sent_last[in_port] - sent_first[in_port] + 1);
    rate_out = real'(recv_flits[out_port]) / real'(recv_last[out_port] - recv_first[out_port] + 1);
    $display("credit loop: %0d flits on VC 0 from %s to %s, %.3f accepted flits per cycle at the input, %.3f at the output (expected 1.0)",
             sent_count[in_port], dir_name(in_port), dir_name(out_port), rate_in, rate_out);
    if (sent_last[in_port] - sent_first[in_port] + 1 != sent_count[in_port]) begin
      fail($sformatf("one VC took %0d flits in %0d cycles, expected one a cycle", sent_count[in_port],
                     sent_last[in_port] - sent_first[in_port] + 1));
    end
  endtask

  function automatic void report_latency(string what, int values[$], int expected);
    int lo = 1000, hi = 0;
    if (values.size() == 0) begin
      fail($sformatf("no latency sample for %s", what));
      return;
    end
    foreach (values[i]) begin
      if (values[i] < lo) lo = values[i];
      if (values[i] > hi) hi = values[i];
    end
    $display("zero-load latency %s: %0d to %0d cycles over %0d packets (expected %0d)", what, lo, hi, values.size(),
             expected);
    if (lo != expected || hi != expected) fail($sformatf("zero-load latency %s is %0d to %0d cycles, expected %0d", what,
                                                         lo, hi, expected));
  endfunction

  // Single-bit errors on every kind of word of every link, with traffic flowing
  task automatic test_single();
    ref_dr_table_t world = current_world();
    backpressure(1'b1);
    traffic(world, 60);
    for (int d = 0; d < NumDirs; d++) begin
      if (!link_exists[d]) continue;
      send_rate[d] = 70;
      for (int kind = 0; kind < 7; kind++) begin
        case (kind)
          0: begin inj_ctrl_on_flit[d] = 1; inj_ctrl_bits[d] = 1; end
          1: begin inj_ctrl_on_flit[d] = 2; inj_ctrl_bits[d] = 1; end
          2: begin inj_ctrl_on_flit[d] = 0; inj_ctrl_bits[d] = 1; end
          3: begin inj_flit_kind[d] = 1; inj_flit_bits[d] = 1; end
          4: begin inj_flit_kind[d] = 2; inj_flit_bits[d] = 1; end
          5: inj_credit_bits[d] = 1;
          default: inj_mirror_bits[d] = 1;
        endcase
        wait_taken(d, "a single-bit error");
        wait_cycles($urandom_range(2, 6));
      end
    end
    drain(30000);
  endtask

  // Mirror words with double errors for a while: the router keeps the last good registers, so
  // every lookahead toward that port must still match the model
  task automatic test_mirror_double();
    ref_dr_table_t world;
    int            d = random_link();
    world = current_world();
    backpressure(1'b1);
    traffic(world, 60);
    wait_cycles(20);
    mirror_double_until[d] = cycle + 300;
    $display("cycle %0d: mirror words on %s carry double errors for 300 cycles", cycle, dir_name(d));
    drain(30000);
  endtask

  // Single-bit errors on two to four words of one port in the same cycle: each
  // must be counted, the extra ones one cycle after the other
  task automatic test_corrected_burst();
    int d;
    loaded_port(d, 60);
    for (int n = 0; n < 12; n++) begin
      bit [3:0] words;
      do words = 4'($urandom); while ($countones(words) < 2);
      wait_taken(d, "single-bit errors");
      // Control, credit and mirror errors land on the next word, a flit error on
      // the next flit, which under this load is mostly the same cycle
      if (words[0]) begin
        inj_ctrl_on_flit[d] = 0;
        inj_ctrl_bits[d] = 1;
      end
      if (words[1]) begin
        inj_flit_kind[d] = 0;
        inj_flit_bits[d] = 1;
      end
      if (words[2]) inj_credit_bits[d] = 1;
      if (words[3]) inj_mirror_bits[d] = 1;
      wait_taken(d, "single-bit errors");
      wait_cycles($urandom_range(1, 20));
    end
    drain(30000);
    if (multi_corrected_cycles == 0) fail("no cycle carried two corrected words on one port");
    $display("%0d cycles with several corrected words on %s", multi_corrected_cycles, dir_name(d));
  endtask

  // Three or four corrected words on one port in each of 40 cycles in a row,
  // longer than any buffer of single pulses would hold them
  task automatic test_corrected_storm();
    int d;
    int first_count;
    loaded_port(d, 60);
    first_count = multi_corrected_cycles;
    for (int n = 0; n < 40; n++) begin
      inj_ctrl_on_flit[d] = 0;
      inj_ctrl_bits[d] = 1;
      inj_credit_bits[d] = 1;
      inj_mirror_bits[d] = 1;
      if (n % 3 == 0) begin
        inj_flit_kind[d] = 0;
        inj_flit_bits[d] = 1;
      end
      wait_cycles(1);
    end
    wait_taken(d, "single-bit errors");
    drain(30000);
    if (multi_corrected_cycles - first_count < 40) begin
      fail($sformatf("only %0d cycles carried several corrected words on one port",
                     multi_corrected_cycles - first_count));
    end
    $display("%0d cycles with several corrected words on %s", multi_corrected_cycles - first_count,
             dir_name(d));
  endtask

  // Pick a live link that carries flits in, and start traffic toward every output
  task automatic loaded_port(output int d, input int count);
    ref_dr_table_t world = current_world();
    d = random_link();
    backpressure(1'b1);
    traffic(world, count);
    send_rate[d] = 60;
    wait_cycles(30);
  endtask

  task automatic test_poison();
    int d;
    loaded_port(d, 60);
    for (int n = 0; n < 3; n++) begin
      inj_flit_kind[d] = 2;
      inj_flit_bits[d] = 2;
      wait_taken(d, "a double error on a body flit");
      wait_cycles($urandom_range(5, 30));
    end
    drain(30000);
    if (dead_seen[d]) fail("port died below the uncorrectable threshold");
    $display("%0d body flits poisoned on %s", poison_ids.size(), dir_name(d));
  endtask

  task automatic test_ue_limit();
    int d;
    loaded_port(d, 60);
    for (int n = 0; n < int'(ctrl.ue_threshold); n++) begin
      inj_flit_kind[d] = 2;
      inj_flit_bits[d] = 2;
      inj_ue_last[d] = (n == int'(ctrl.ue_threshold) - 1);
      wait_taken(d, "a double error on a body flit");
      wait_cycles($urandom_range(5, 30));
    end
    drain(30000);
    if (!dead_seen[d]) fail($sformatf("port %s alive after %0d uncorrectable flits", dir_name(d), ctrl.ue_threshold));
  endtask

  task automatic test_swallow();
    int d;
    loaded_port(d, 60);
    for (int n = 0; n < 2; n++) begin
      inj_flit_kind[d] = 1;
      inj_flit_bits[d] = 2;
      wait_taken(d, "a double error on a head flit");
      wait_cycles($urandom_range(5, 30));
    end
    drain(30000);
    $display("%0d heads swallowed on %s", swallow_ids.size(), dir_name(d));
  endtask

  // Fatal faults on the words of one link, with packets open on it
  task automatic test_fatal(string kind);
    int d;
    loaded_port(d, 50);
    case (kind)
      "ctrl_double": begin
        inj_ctrl_on_flit[d] = 1;
        inj_ctrl_bits[d] = 2;
      end
      "ctrl_double_flit": begin
        inj_ctrl_on_flit[d] = 2;
        inj_ctrl_bits[d] = 2;
      end
      "credit_double": inj_credit_bits[d] = 2;
      "freeze": inj_freeze[d] = 1'b1;
      "hb_ctrl": begin
        inj_ctrl_on_flit[d] = 1;
        inj_skip_hb[d] = 1'b1;
      end
      "hb_credit": inj_credit_skip_hb[d] = 1'b1;
      default: fail($sformatf("unknown fatal kind %s", kind));
    endcase
    wait_taken(d, kind);
    $display("cycle %0d: %s injected on %s", fault_cycle[d], kind, dir_name(d));
    drain(30000);
    if (!dead_seen[d]) fail($sformatf("port %s alive after %s", dir_name(d), kind));

    check_vcs_empty("after the dead port's packets were drained");

    // The other ports go on working around the dead one
    traffic(current_world(), 30);
    drain(30000);
  endtask

  // A credit for a VC whose counter is full
  task automatic test_credit_over();
    ref_dr_table_t world = current_world();
    int d = random_link();
    backpressure(1'b1);
    traffic(world, 20);
    drain(20000);
    inj_extra_credit[d] = 1'b1;
    wait_taken(d, "an extra credit");
    wait_cycles(10);
    traffic(current_world(), 20);
    drain(20000);
    if (!dead_seen[d]) fail($sformatf("port %s alive after a credit beyond the depth", dir_name(d)));
  endtask

  // A flit into a full VC: the output it waits for is held without credits
  task automatic test_overrun();
    ref_dr_table_t world = current_world();
    int in_port = (Tile == 5) ? 3 : 0;
    int out_port = 1;
    backpressure(1'b0);
    recv_fast[out_port] = 1'b0;
    recv_stall_until[out_port] = cycle + 100000;
    stream(world, in_port, out_port, 8, MaxFlits, 0);
    wait_cycles(60);
    if (send_credit[in_port][0] != 0) fail($sformatf("VC 0 of %s still has %0d credits behind a blocked output",
                                                     dir_name(in_port), send_credit[in_port][0]));
    inj_overrun[in_port] = 1'b1;
    wait_taken(in_port, "a flit into a full VC");
    wait_cycles(20);
    recv_stall_until[out_port] = cycle;
    for (int i = 0; i < ret_due_cycle[out_port].size(); i++) ret_due_cycle[out_port][i] = cycle + 3 + i;
    drain(20000);
    if (!dead_seen[in_port]) fail($sformatf("port %s alive after a flit into a full VC", dir_name(in_port)));
  endtask

  // Software kill of one port, and of a neighbour, under traffic; then restores
  task automatic test_kill(bit neighbour);
    int d;
    loaded_port(d, 60);
    wait_cycles(20);
    reason_expect[d] = neighbour ? DeadNeighbor : DeadKill;
    fault_cycle[d] = cycle + 1;
    dead_expect[d] = 1'b1;
    send_hold[d] = 1'b1;
    @(negedge clk);
    #1;
    if (neighbour) ctrl.neighbor_killed[d] = 1'b1;
    else ctrl.kill_port[d] = 1'b1;
    drain(30000);
    if (!dead_seen[d]) fail($sformatf("port %s alive after its kill", dir_name(d)));

    // Restore with the kill held: the port is announced again in the new epoch
    pulse_restore();
    epoch_expect = ~epoch_expect;
    dr_expect = edge_set(Tile);
    dr_expect[d] = '0;
    dr_change_cycle = cycle + 1;
    expect_config(back_dir(d), 1, epoch_expect, restore_cycle);
    wait_cycles(20);
    if (!dead_seen[d]) fail($sformatf("port %s revived while its kill is held", dir_name(d)));

    // Clear the kill and restore: the port comes back and carries traffic again
    ctrl.kill_port[d] = 1'b0;
    ctrl.neighbor_killed[d] = 1'b0;
    wait_cycles(2);
    pulse_restore();
    epoch_expect = ~epoch_expect;
    dr_expect = edge_set(Tile);
    dr_change_cycle = cycle + 1;
    for (int k = 0; k < NumDirs; k++) if (link_exists[k]) mirror_dr[k] = edge_set(next_tile(Tile, k));
    wait_cycles(20);
    if (dead_seen[d] || status.dead[d]) fail($sformatf("port %s still dead after its kill was cleared", dir_name(d)));
    backpressure(1'b1);
    traffic(current_world(), 30);
    drain(30000);
  endtask

  task automatic test_kill_router();
    int d;
    loaded_port(d, 40);
    router_killed = 1'b1;
    for (int k = 0; k < NumDirs; k++) begin
      if (!link_exists[k]) continue;
      reason_expect[k] = DeadKill;
      fault_cycle[k] = cycle + 1;
      dead_expect[k] = 1'b1;
      send_hold[k] = 1'b1;
    end
    send_hold[Local] = 1'b1;
    @(negedge clk);
    #1;
    ctrl.kill_router = 1'b1;
    wait_cycles(DeadBound + 1);
    if (!local_dead) fail("local_dead_o low after the router was killed");
    if (!status.router_dead) fail("status router_dead low after the router was killed");
    drain(30000);
    for (int k = 0; k < NumDirs; k++) if (link_exists[k] && !dead_seen[k]) fail($sformatf("port %s alive in a killed router", dir_name(k)));
  endtask

  // Kill and restore of the router while its local VCs hold packets of the
  // tile, one of them cut, and while the tile still holds flits of the local
  // output. Every packet goes from the tile to the tile, and the tile holds
  // its credits of the local output from the kill on for a while, so the
  // router revives with tile flits still buffered. The restore comes as soon
  // as the link inputs are empty, as the register block gives it. The local
  // output is checked by its flit count, the credits of both directions by
  // the tile's counters.
  task automatic test_kill_router_restore();
    ref_dr_table_t world;
    int            id;
    int            held = 0;
    int            tile_owed = 0;
    int            full = 0;  // kills with a full VC of the tile whose packet is open
    local_loose = 1'b1;
    backpressure(1'b1);
    recv_delay_max[Local] = 24;
    for (int round = 0; round < 4; round++) begin
      int n;
      int dead_for;
      world = current_world();
      for (int k = 0; k < 60; k++) begin
        make_packet(Local, world, Local, 0, 1'b1, id, -1, Tile);
        if (id > 0) queue_packet(id);
      end
      // A packet of the tile half sent, with flits of the tile in the router.
      // In odd rounds the tile holds its local output credits until the VC
      // of that packet is full.
      wait_cycles($urandom_range(200, 50));
      if (round % 2 == 1) begin
        recv_stall_until[Local] = cycle + 3000;
        for (int v = 0; v < NumVcs; v++) begin
          foreach (local_ret_due[v][i]) local_ret_due[v][i] = recv_stall_until[Local];
        end
      end
      n = 0;
      while (n < 3000 && !(active_vc[Local] >= 0
                           && send_credit[Local][active_vc[Local]] < (round % 2 == 1 && n < 1500 ? 1
                                                                      : int'(VcDepth) - 1))) begin
        wait_cycles(1);
        n++;
        if (n == 1500 && round % 2 == 1) begin
          // No open packet filled its VC: the tile takes its flits again
          recv_stall_until[Local] = cycle;
          for (int v = 0; v < NumVcs; v++) begin
            foreach (local_ret_due[v][i]) local_ret_due[v][i] = cycle + 1 + i;
          end
        end
      end
      if (n == 3000) fail("no packet of the tile half sent");
      if (send_credit[Local][active_vc[Local]] == 0) full++;
      for (int k = 0; k < NumDirs; k++) begin
        if (!link_exists[k]) continue;
        reason_expect[k] = DeadKill;
        fault_cycle[k] = cycle + 1;
        dead_expect[k] = 1'b1;
        send_hold[k] = 1'b1;
      end
      send_hold[Local] = 1'b1;
      router_killed = 1'b1;
      @(negedge clk);
      #1;
      ctrl.kill_router = 1'b1;
      dead_for = $urandom_range(30, DeadBound + 3);
      recv_stall_until[Local] = cycle + dead_for + $urandom_range(30);
      for (int v = 0; v < NumVcs; v++) begin
        if (local_ret_due[v].size() > 0) tile_owed++;
        foreach (local_ret_due[v][i]) begin
          if (local_ret_due[v][i] < recv_stall_until[Local]) local_ret_due[v][i] = recv_stall_until[Local];
        end
      end
      wait_cycles(dead_for);
      if (!local_dead) fail("local_dead_o low after the router was killed");
      n = 0;
      while (n < 3000 && !link_inputs_empty()) begin
        wait_cycles(1);
        n++;
      end
      if (n == 3000) fail("link inputs of the killed router never empty");
      @(negedge clk);
      #1;
      ctrl.kill_router = 1'b0;
      router_killed = 1'b0;
      for (int k = 0; k < NumDirs; k++) send_hold[k] = 1'b0;
      pulse_restore();
      epoch_expect = ~epoch_expect;
      dr_expect = edge_set(Tile);
      dr_change_cycle = cycle + 1;
      wait_cycles(2);
      if (local_dead) fail("local_dead_o high after the restore");
      if (!status.vcs_empty[Local]) held++;
      send_hold[Local] = 1'b0;
      $display("round %0d: router dead %0d cycles, revived %s tile flits", round, dead_for,
               status.vcs_empty[Local] ? "without" : "with");
    end
    world = current_world();
    for (int k = 0; k < 30; k++) begin
      make_packet(Local, world, Local, 0, 1'b1, id, -1, Tile);
      if (id > 0) queue_packet(id);
    end
    drain(30000);
    if (held < 2) fail($sformatf("only %0d of 4 revivals with flits of the tile in the router", held));
    if (tile_owed < 2) fail($sformatf("only %0d kills with local output credits out", tile_owed));
    if (full < 2) fail($sformatf("only %0d kills with a full VC of the tile", full));
    $display("kill_router_restore: %0d revivals with tile flits in the router, %0d kills with a full VC",
             held, full);
  endtask

  function automatic bit link_inputs_empty();
    for (int d = 0; d < NumDirs; d++) if (link_exists[d] && !status.vcs_empty[d]) return 1'b0;
    return 1'b1;
  endfunction

  // Config flits: lower, equal, higher and old-epoch counts on every link
  task automatic test_config();
    int count;
    ref_dr_table_t world;
    fork
      begin
        backpressure(1'b1);
        traffic(current_world(), 30);
      end
    join_none
    for (int round = 0; round < 3; round++) begin
      for (int d = 0; d < NumDirs; d++) begin
        if (!link_exists[d]) continue;
        // Equal, higher and old-epoch counts change nothing and are not forwarded
        cfg_send_count[d].push_back(int'(dr_expect[d]));
        cfg_send_epoch[d].push_back(epoch_expect);
        cfg_send_count[d].push_back(int'(dr_expect[d]) + 1);
        cfg_send_epoch[d].push_back(epoch_expect);
        if (dr_expect[d] > 1) begin
          cfg_send_count[d].push_back(1);
          cfg_send_epoch[d].push_back(~epoch_expect);
        end
        wait_cycles(12);
        if (dr != dr_expect) fail($sformatf("registers changed by a count that is not lower on %s", dir_name(d)));
      end
      // A lower count with a double error in its flit code changes nothing
      for (int d = 0; d < NumDirs; d++) begin
        if (!link_exists[d] || dr_expect[d] <= 1 || round != 0) continue;
        inj_cfg_double[d] = 1'b1;
        cfg_send_count[d].push_back(1);
        cfg_send_epoch[d].push_back(epoch_expect);
        wait_cycles(12);
        if (dr != dr_expect) fail($sformatf("registers changed by a config flit with a double error on %s", dir_name(d)));
      end

      // Lower counts on a random set of links, then a restore
      world = current_world();
      for (int d = 0; d < NumDirs; d++) begin
        if (!link_exists[d] || dr_expect[d] <= 1 || $urandom_range(2) == 0) continue;
        count = $urandom_range(1, int'(dr_expect[d]) - 1);
        world[Tile][d] = 2'(count);
      end
      $display("round %0d: registers lowered to %s", round, dr_text(dr_set_t'(world[Tile])));
      set_world(world, 1'b0);
      drain(20000);
      set_world(compute_dr('0), 1'b1);
      if (dr != edge_set(Tile)) fail("registers not back to the edge distances after the restore");
      traffic(current_world(), 10);
    end
    drain(20000);
    if (cfg_samples > 0) begin
      $display("config flit hop: worst %0d cycles from the cause to the flit out, over %0d flits (bound %0d)",
               cfg_worst_hop, cfg_samples, HopCycles);
    end else begin
      $display("config flit hop: no flit forwarded, both opposite ports are edges");
    end
  endtask

  // A neighbour that never drives a good word after reset: only the timeout can find it
  task automatic test_timeout();
    int d = 0;
    while (d < NumDirs - 1 && !nbr_silent[d]) d++;
    if (!nbr_silent[d]) begin
      fail("no silent neighbour for the timeout test");
      return;
    end
    traffic(current_world(), 20);
    drain(20000);
    if (!dead_seen[d]) fail($sformatf("silent port %s never timed out", dir_name(d)));
    $display("silent port %s declared dead at cycle %0d after reset, timeout %0d", dir_name(d), dead_seen_cycle[d],
             ctrl.hb_timeout);
    if (dead_seen_cycle[d] > int'(ctrl.hb_timeout) + DeadBound) fail("timeout later than its setting");
  endtask

  // Heads held in an input VC while the output returns no credit. Each round lets the first six
  // flits through, which uses up the output VC's credits, and holds the next six in the input VC
  // until the credits come back, so VcDepth / flits heads wait for the whole hold.
  task automatic test_age();
    ref_dr_table_t world = current_world();
    int            in_port = (Tile == 5) ? 3 : 0;
    int            round_in[4];
    int            round_out[4];
    int            round_hold[4];
    int            round_flits[4];
    int            aged_before, young_before, want;

    // The short hold comes after a long one, so that slot ages left over from earlier packets
    // would show
    round_in = '{in_port, in_port, Local, in_port};
    round_out = '{1, 1, 1, Local};
    round_hold = '{2 * EpochCycles + 400, EpochCycles - 400, 2 * EpochCycles + 400, 3 * EpochCycles};
    round_flits = '{1, 2, 2, 3};
    backpressure(1'b0);
    for (int r = 0; r < 4; r++) begin
      aged_before = aged_heads;
      young_before = young_heads;
      recv_fast[round_out[r]] = 1'b0;
      recv_stall_until[round_out[r]] = cycle + round_hold[r];
      stream(world, round_in[r], round_out[r], 2 * VcDepth / round_flits[r], round_flits[r], 0);
      drain(round_hold[r] + 3000);
      recv_fast[round_out[r]] = 1'b1;
      want = VcDepth / round_flits[r];
      $display("age round %0d: %s to %s, output held %0d cycles, %0d heads held two epochs, %0d held over half of one",
               r, dir_name(round_in[r]), dir_name(round_out[r]), round_hold[r], aged_heads - aged_before,
               young_heads - young_before);
      if (round_hold[r] < EpochCycles) begin
        if (young_heads - young_before < want) fail($sformatf("age round %0d held %0d heads over half an epoch, expected %0d",
                                                               r, young_heads - young_before, want));
      end else if (aged_heads - aged_before < want) begin
        fail($sformatf("age round %0d held %0d heads for two epochs, expected %0d", r, aged_heads - aged_before, want));
      end
    end
  endtask

  // EARLY SWITCH
  // Heads that may switch early meet busy and free output VCs of both classes.
  // Then the case of DR-16: with link (2,1)-(2,2) dead, an Extended-XY packet
  // from (3,0) to (2,3) detours west through column 1 and turns back east at
  // (1,2). In class 0 it goes on, in class 1 it must leave with the verdict.
  // Last, the west link dies under a stream of class-1 packets.
  task automatic test_early();
    localparam int DeadSite = NumRouters + NumHLinks + 1 * tmw_pkg::MeshX + 2;
    ref_dr_table_t  world;
    ref_fault_map_t map;
    int             id;
    int             east_before;
    int             d;

    if (Tile != 5) begin
      fail("the early switch test is written for router (1,1)");
      return;
    end

    // Both choices
    world = current_world();
    backpressure(1'b1);
    for (int q = 0; q < 5; q++) begin
      if (q != int'(PortW) && input_live(q)) stream(world, q, int'(PortW), 25, 0, -1);
      if (q != int'(PortN) && input_live(q)) stream(world, q, int'(PortN), 25, 0, -1);
    end
    drain(30000);
    $display("early heads: %0d left in class 0, %0d in class 1", early_class[0], early_class[1]);
    if (early_class[0] == 0 || early_class[1] == 0) fail("early heads did not take both classes");

    // East move after an early switch
    map = add_fault('0, DeadSite);
    $display("fault map %s", map_name(map));
    // The whole map, since the detour starts two routers away
    world = compute_dr(map);
    set_world(world, 1'b1);
    backpressure(1'b0);
    east_before = exp_class_east;
    for (int cls = 0; cls < 2; cls++) begin
      make_packet(int'(PortS), world, int'(PortN), 3, 1'b1, id, tile_of(3, 0), tile_of(2, 3), 0,
                  cls);
      if (id == 0) begin
        fail($sformatf("no class-%0d packet from (3,0) to (2,3) through the router", cls));
        continue;
      end
      if (pkts[id].next_unreachable != cls) begin
        fail($sformatf("%s: the model gives verdict %0b at (1,2) in class %0d", pkt_name(pkts[id]),
                       pkts[id].next_unreachable, cls));
      end
      queue_packet(id);
      drain(2000);
    end
    if (exp_class_east != east_before + 1) fail("the class-1 east case was not made");

    // A link dies under class-1 traffic
    world = current_world();
    backpressure(1'b1);
    d = int'(PortW);
    stream(world, int'(PortE), d, 20, 0, int'(VcReq1));
    stream(world, int'(PortN), d, 20, 0, int'(VcRsp1));
    stream(world, int'(PortS), d, 20, 0, int'(VcRsp1));
    send_rate[d] = 60;
    wait_cycles(40);
    reason_expect[d] = DeadKill;
    fault_cycle[d] = cycle + 1;
    dead_expect[d] = 1'b1;
    send_hold[d] = 1'b1;
    @(negedge clk);
    #1;
    ctrl.kill_port[d] = 1'b1;
    drain(30000);
    if (!dead_seen[d]) fail($sformatf("port %s alive after its kill", dir_name(d)));
  endtask

  task automatic run_test(string name);
    case (name)
      "random":           test_random();
      "local_credits": begin
        local_credit_parallel = 1'b1;
        test_random();
      end
      "perf":             test_perf();
      "single":           test_single();
      "poison":           test_poison();
      "ue_limit":         test_ue_limit();
      "swallow":          test_swallow();
      "ctrl_double", "ctrl_double_flit", "credit_double", "freeze", "hb_ctrl", "hb_credit":
                          test_fatal(name);
      "credit_over":      test_credit_over();
      "overrun":          test_overrun();
      "kill":             test_kill(1'b0);
      "neighbor_kill":    test_kill(1'b1);
      "kill_router":      test_kill_router();
      "kill_router_restore": test_kill_router_restore();
      "config":           test_config();
      "timeout":          test_timeout();
      "mirror_double":    test_mirror_double();
      "corrected_burst":  test_corrected_burst();
      "corrected_storm":  test_corrected_storm();
      "age":              test_age();
      "early":            test_early();
      "local_kill_exact", "local_kill_late", "local_kill_offer", "local_kill_hold":
                          test_local_kill(name);
      default:            fail($sformatf("unknown test %s", name));
    endcase
  endtask
