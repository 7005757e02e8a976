// Directed test of the fault manager, alone and as a 4x4 mesh of fault managers.
module tb_fault_mgr;
  import tmw_pkg::*;

  localparam int unsigned LinkDelay = 3;  // bypass grant to the neighbour's stage 1
  localparam int unsigned OkDelay = 2;  // output register and link capture
  localparam int unsigned HopCycles = 4;
  localparam int unsigned Timeout = 12;
  localparam int unsigned UeThreshold = 4;
  localparam int unsigned WatchdogCycles = 20000;
  localparam int unsigned SingleTile = 5;  // (1,1): every port has a link

  localparam int unsigned North = 0;
  localparam int unsigned East = 1;
  localparam int unsigned South = 2;
  localparam int unsigned West = 3;

  logic clk;
  logic rst_n;
  int   cycle;
  int   errors;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  always @(posedge clk) cycle <= cycle + 1;

  initial begin
    repeat (WatchdogCycles) @(posedge clk);
    $fatal(1, "tb_fault_mgr: watchdog expired after %0d cycles", WatchdogCycles);
  end

  task automatic note_error(string msg);
    errors++;
    if (errors < 20) $error("%s (cycle %0d)", msg, cycle);
  endtask

  // Stimulus and checks run just after the falling edge, after the monitors
  task automatic tick(int unsigned n = 1);
    repeat (n) begin
      @(negedge clk);
      #1;
    end
  endtask

  // MESH GEOMETRY
  // Written here from the mesh definition, not taken from the package helpers.
  function automatic int neighbor_of(int tile, int dir);
    int x;
    int y;
    x = tile % MeshX;
    y = tile / MeshX;
    case (dir)
      North:   y++;
      East:    x++;
      South:   y--;
      default: x--;
    endcase
    if (x < 0 || x >= MeshX || y < 0 || y >= MeshY) return -1;
    return y * MeshX + x;
  endfunction

  function automatic int back_of(int dir);
    return (dir + 2) % NumDirs;
  endfunction

  function automatic int edge_dr(int tile, int dir);
    int hops;
    int at;
    hops = 0;
    at   = neighbor_of(tile, dir);
    while (at >= 0) begin
      hops++;
      at = neighbor_of(at, dir);
    end
    return hops;
  endfunction

  // CONTROLS
  logic [7:0] ue_threshold;
  logic [7:0] hb_timeout;
  logic       restore;
  logic       restore_q;

  always @(posedge clk) restore_q <= restore;

  // MESH OF FAULT MANAGERS
  cfg_msg_t     [NumDirs-1:0] m_cfg_in     [NumTiles];
  cfg_msg_t     [NumDirs-1:0] m_cfg_out    [NumTiles];
  logic         [NumDirs-1:0] m_cfg_sent   [NumTiles];
  logic         [NumDirs-1:0] m_word_ok    [NumTiles];
  logic         [NumDirs-1:0] m_credit_ok  [NumTiles];
  logic         [NumDirs-1:0] m_ue         [NumTiles];
  logic         [NumDirs-1:0] m_fatal      [NumTiles];
  logic         [NumDirs-1:0] m_vcs_empty  [NumTiles];
  logic         [NumDirs-1:0] m_kill_port  [NumTiles];
  logic         [NumDirs-1:0] m_nb_killed  [NumTiles];
  logic         [NumDirs-1:0] m_cut_word   [NumTiles];
  logic         [NumDirs-1:0] m_cut_credit [NumTiles];
  logic         [NumDirs-1:0] m_stall      [NumTiles];
  logic                       m_kill_router[NumTiles];
  router_ctrl_t               m_ctrl       [NumTiles];
  logic         [NumDirs-1:0] m_dead       [NumTiles];
  logic                       m_router_dead[NumTiles];
  dr_set_t                    m_dr         [NumTiles];
  dead_reason_e [NumDirs-1:0] m_reason     [NumTiles];
  logic                       m_epoch      [NumTiles];
  logic         [NumDirs-1:0] m_died       [NumTiles];

  for (genvar t = 0; t < NumTiles; t++) begin : g_tile
    always_comb begin
      m_ctrl[t] = '0;
      m_ctrl[t].ue_threshold = ue_threshold;
      m_ctrl[t].hb_timeout = hb_timeout;
      m_ctrl[t].age_threshold = 8'd64;
      m_ctrl[t].kill_port = m_kill_port[t];
      m_ctrl[t].neighbor_killed = m_nb_killed[t];
      m_ctrl[t].kill_router = m_kill_router[t];
      m_ctrl[t].restore = restore;
    end

    tmw_fault_mgr #(
      .Tile(tile_t'(t))
    ) u_fault_mgr (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .cfg_i          (m_cfg_in[t]),
      .word_ok_i      (m_word_ok[t]),
      .credit_ok_i    (m_credit_ok[t]),
      .uncorrectable_i(m_ue[t]),
      .fatal_i        (m_fatal[t]),
      .vcs_empty_i    (m_vcs_empty[t]),
      .ctrl_i         (m_ctrl[t]),
      .dead_o         (m_dead[t]),
      .router_dead_o  (m_router_dead[t]),
      .dr_o           (m_dr[t]),
      .cfg_o          (m_cfg_out[t]),
      .cfg_sent_i     (m_cfg_sent[t]),
      .reason_o       (m_reason[t]),
      .epoch_o        (m_epoch[t]),
      .port_died_o    (m_died[t])
    );

    // LINK MODEL
    // A granted config flit reaches the neighbour's fault manager three cycles
    // later, and words flow while the sending port is alive.
    for (genvar d = 0; d < NumDirs; d++) begin : g_dir
      localparam int Peer = neighbor_of(t, d);

      cfg_msg_t               pipe        [LinkDelay];
      logic     [OkDelay-1:0] word_pipe;
      logic     [OkDelay-1:0] credit_pipe;
      logic                   sending;

      assign m_cfg_sent[t][d] = m_cfg_out[t][d].valid && !m_stall[t][d];

      if (Peer < 0) begin : g_edge
        assign m_cfg_in[t][d] = '0;
        assign m_word_ok[t][d] = 1'b0;
        assign m_credit_ok[t][d] = 1'b0;
      end else begin : g_link
        assign sending = !m_dead[Peer][back_of(d)] && !m_router_dead[Peer];

        always @(posedge clk) begin
          pipe[0] <= '0;
          if (m_cfg_out[Peer][back_of(d)].valid && m_cfg_sent[Peer][back_of(d)]) begin
            pipe[0] <= m_cfg_out[Peer][back_of(d)];
          end
          for (int s = 1; s < LinkDelay; s++) pipe[s] <= pipe[s-1];
          word_pipe   <= {word_pipe[OkDelay-2:0], sending && !m_cut_word[t][d]};
          credit_pipe <= {credit_pipe[OkDelay-2:0], sending && !m_cut_credit[t][d]};
          if (!rst_n) begin
            for (int s = 0; s < LinkDelay; s++) pipe[s] <= '0;
            word_pipe   <= '1;
            credit_pipe <= '1;
          end
        end

        assign m_cfg_in[t][d] = pipe[LinkDelay-1];
        assign m_word_ok[t][d] = word_pipe[OkDelay-1];
        assign m_credit_ok[t][d] = credit_pipe[OkDelay-1];
      end
    end
  end

  // MESH REFERENCE
  logic         [NumDirs-1:0] link_down   [NumTiles];
  logic         [NumDirs-1:0] want_dead   [NumTiles];
  dead_reason_e [NumDirs-1:0] want_reason [NumTiles];
  int                         want_died   [NumTiles] [NumDirs];
  int                         seen_died   [NumTiles] [NumDirs];
  int                         last_change [NumTiles] [NumDirs];
  dr_set_t                    last_dr     [NumTiles];
  int                         first_death;
  int                         cfg_flits;
  int                         worst_hop;

  function automatic int expected_dr(int tile, int dir);
    int hops;
    int at;
    hops = 0;
    at   = tile;
    while (neighbor_of(
        at, dir
    ) >= 0 && !link_down[at][dir]) begin
      hops++;
      at = neighbor_of(at, dir);
    end
    return hops;
  endfunction

  // MESH MONITOR
  always @(negedge clk) begin
    if (rst_n) begin
      for (int t = 0; t < NumTiles; t++) begin
        for (int d = 0; d < NumDirs; d++) begin
          if (m_dr[t][d] > last_dr[t][d] && !restore_q) begin
            note_error($sformatf(
                       "tile %0d dir %0d: DR rose from %0d to %0d without a restore",
                       t,
                       d,
                       last_dr[t][d],
                       m_dr[t][d]
                       ));
          end
          if (m_dr[t][d] != last_dr[t][d]) last_change[t][d] = cycle;
          if (m_died[t][d]) begin
            seen_died[t][d]++;
            if (first_death < 0) first_death = cycle;
          end
          if (m_cfg_out[t][d].valid && m_cfg_sent[t][d]) begin
            cfg_flits++;
            if (neighbor_of(t, d) < 0)
              note_error($sformatf("tile %0d sent a config flit off the mesh", t));
            if (m_cfg_out[t][d].cfg.epoch != m_epoch[t]) begin
              note_error($sformatf("tile %0d dir %0d: config flit of the wrong epoch", t, d));
            end
          end
        end
        last_dr[t] = m_dr[t];
      end
    end
  end

  // MESH TASKS
  task automatic mesh_clear();
    for (int t = 0; t < NumTiles; t++) begin
      m_ue[t] = '0;
      m_fatal[t] = '0;
      m_vcs_empty[t] = '1;
      m_kill_port[t] = '0;
      m_nb_killed[t] = '0;
      m_cut_word[t] = '0;
      m_cut_credit[t] = '0;
      m_stall[t] = '0;
      m_kill_router[t] = 1'b0;
      link_down[t] = '0;
      want_dead[t] = '0;
      want_reason[t] = {NumDirs{DeadNone}};
      for (int d = 0; d < NumDirs; d++) begin
        want_died[t][d] = 0;
        seen_died[t][d] = 0;
        last_change[t][d] = -1;
        last_dr[t][d] = dr_t'(edge_dr(t, d));
      end
    end
    first_death = -1;
  endtask

  // Start of one fault event, for the hop timing check
  task automatic mark_event();
    for (int t = 0; t < NumTiles; t++) begin
      for (int d = 0; d < NumDirs; d++) last_change[t][d] = -1;
    end
    first_death = -1;
  endtask

  task automatic expect_dead(int tile, int dir, dead_reason_e reason);
    want_dead[tile][dir]   = 1'b1;
    want_reason[tile][dir] = reason;
    want_died[tile][dir]++;
  endtask

  task automatic map_link(int tile, int dir, logic down);
    link_down[tile][dir] = down;
    link_down[neighbor_of(tile, dir)][back_of(dir)] = down;
  endtask

  task automatic kill_link(int tile, int dir);
    int peer;
    peer = neighbor_of(tile, dir);
    m_kill_port[tile][dir] = 1'b1;
    m_kill_port[peer][back_of(dir)] = 1'b1;
    map_link(tile, dir, 1'b1);
    expect_dead(tile, dir, DeadKill);
    expect_dead(peer, back_of(dir), DeadKill);
  endtask

  task automatic kill_router(int tile);
    m_kill_router[tile] = 1'b1;
    for (int d = 0; d < NumDirs; d++) begin
      int peer;
      peer = neighbor_of(tile, d);
      if (peer >= 0) begin
        m_nb_killed[peer][back_of(d)] = 1'b1;
        map_link(tile, d, 1'b1);
        expect_dead(tile, d, DeadKill);
        expect_dead(peer, back_of(d), DeadNeighbor);
      end
    end
  endtask

  task automatic pulse_restore();
    restore = 1'b1;
    tick();
    restore = 1'b0;
    tick();
  endtask

  task automatic mesh_reset();
    rst_n   = 1'b0;
    restore = 1'b0;
    mesh_clear();
    tick(3);
    rst_n = 1'b1;
    tick();
  endtask

  task automatic check_mesh(string label, logic epoch);
    for (int t = 0; t < NumTiles; t++) begin
      if (m_epoch[t] !== epoch)
        note_error($sformatf("%s: tile %0d epoch %0d", label, t, m_epoch[t]));
      if (m_router_dead[t] !== m_kill_router[t]) begin
        note_error($sformatf("%s: tile %0d router dead %0b", label, t, m_router_dead[t]));
      end
      for (int d = 0; d < NumDirs; d++) begin
        if (m_dr[t][d] !== dr_t'(expected_dr(t, d))) begin
          note_error($sformatf(
                     "%s: tile %0d dir %0d DR %0d, expected %0d",
                     label,
                     t,
                     d,
                     m_dr[t][d],
                     expected_dr(
                         t, d
                     )
                     ));
        end
        if (m_dead[t][d] !== want_dead[t][d] || m_reason[t][d] !== want_reason[t][d]) begin
          note_error($sformatf(
                     "%s: tile %0d dir %0d dead %0b reason %s, expected %0b %s",
                     label,
                     t,
                     d,
                     m_dead[t][d],
                     m_reason[t][d].name(),
                     want_dead[t][d],
                     want_reason[t][d].name()
                     ));
        end
        if (seen_died[t][d] != want_died[t][d]) begin
          note_error($sformatf(
                     "%s: tile %0d dir %0d died %0d times, expected %0d",
                     label,
                     t,
                     d,
                     seen_died[t][d],
                     want_died[t][d]
                     ));
        end
        if (m_cfg_out[t][d].valid) begin
          note_error($sformatf("%s: tile %0d dir %0d config flit still pending", label, t, d));
        end
      end
    end
  endtask

  // Every register that moved must hold its final value within four cycles a hop
  // of the announcement, counted from the first dead port of the event.
  task automatic check_hop_timing(string label);
    if (first_death < 0) begin
      note_error($sformatf("%s: no port died", label));
      return;
    end
    for (int t = 0; t < NumTiles; t++) begin
      for (int d = 0; d < NumDirs; d++) begin
        int spent;
        if (last_change[t][d] < 0) continue;
        spent = last_change[t][d] - first_death;
        if (spent > int'(HopCycles) * int'(m_dr[t][d])) begin
          note_error(
              $sformatf(
              "%s: tile %0d dir %0d reached DR %0d after %0d cycles", label, t, d, m_dr[t][d], spent
              ));
        end
        if (m_dr[t][d] != 0 && (spent + int'(m_dr[t][d]) - 1) / int'(m_dr[t][d]) > worst_hop) begin
          worst_hop = (spent + int'(m_dr[t][d]) - 1) / int'(m_dr[t][d]);
        end
      end
    end
  endtask

  // Long enough for every flight and for one timeout at the far end
  localparam int unsigned Settle = HopCycles * (MeshX + MeshY) + Timeout + 2 * OkDelay + 8;

  task automatic mesh_tests();
    // Reset and quiet links
    mesh_reset();
    tick(3 * Timeout);
    check_mesh("reset", 1'b0);

    // Software kill of one link, both ends
    mark_event();
    kill_link(5, East);
    tick(Settle);
    check_mesh("kill link", 1'b0);
    check_hop_timing("kill link");

    // Restore while still killed: re-announced in the new epoch
    cfg_flits = 0;
    pulse_restore();
    tick(Settle);
    check_mesh("restore killed", 1'b1);
    if (cfg_flits == 0) note_error("restore killed: no config flit re-announced the dead link");

    // Kill cleared, one end not empty: the empty end revives and times out again
    m_kill_port[5][East] = 1'b0;
    m_kill_port[6][West] = 1'b0;
    m_vcs_empty[5][East] = 1'b0;
    pulse_restore();
    want_reason[6][West] = DeadTimeout;
    want_died[6][West]++;
    tick(Settle);
    check_mesh("restore one end", 1'b0);

    // Both ends empty: the link comes back
    m_vcs_empty[5][East] = 1'b1;
    pulse_restore();
    map_link(5, East, 1'b0);
    want_dead[5][East]   = 1'b0;
    want_dead[6][West]   = 1'b0;
    want_reason[5][East] = DeadNone;
    want_reason[6][West] = DeadNone;
    tick(Settle + 3 * Timeout);
    check_mesh("revived", 1'b1);

    // Two faults in one row announced in the same cycle
    mesh_reset();
    mark_event();
    kill_link(4, East);
    kill_link(6, East);
    tick(Settle);
    check_mesh("two in a row", 1'b0);
    check_hop_timing("two in a row");

    // Farther fault first, nearer one while its flit is in flight
    mesh_reset();
    kill_link(8, East);
    tick(HopCycles + 2);
    kill_link(9, East);
    tick(Settle);
    check_mesh("nearer fault later", 1'b0);

    // Killed router and its four neighbours
    mesh_reset();
    mark_event();
    kill_router(6);
    tick(Settle);
    check_mesh("kill router", 1'b0);
    check_hop_timing("kill router");

    // Killed router comes back after its kill is cleared
    m_kill_router[6] = 1'b0;
    for (int d = 0; d < NumDirs; d++) begin
      int peer;
      peer = neighbor_of(6, d);
      m_nb_killed[peer][back_of(d)] = 1'b0;
      map_link(6, d, 1'b0);
      want_dead[6][d] = 1'b0;
      want_reason[6][d] = DeadNone;
      want_dead[peer][back_of(d)] = 1'b0;
      want_reason[peer][back_of(d)] = DeadNone;
    end
    pulse_restore();
    tick(Settle + 3 * Timeout);
    check_mesh("router revived", 1'b1);

    // Fatal error at one end, heartbeat timeout at the other
    mesh_reset();
    m_fatal[9][East] = 1'b1;
    tick();
    m_fatal[9][East] = 1'b0;
    map_link(9, East, 1'b1);
    expect_dead(9, East, DeadFatal);
    expect_dead(10, West, DeadTimeout);
    tick(Settle);
    check_mesh("fatal", 1'b0);

    // Lost credit words: that end times out first, the other end follows
    mesh_reset();
    m_cut_credit[13][West] = 1'b1;
    map_link(13, West, 1'b1);
    expect_dead(13, West, DeadTimeout);
    expect_dead(12, East, DeadTimeout);
    tick(Settle + Timeout);
    check_mesh("credit loss", 1'b0);

    // Frozen forward words, the same from the other side
    mesh_reset();
    m_cut_word[3][North] = 1'b1;
    map_link(3, North, 1'b1);
    expect_dead(3, North, DeadTimeout);
    expect_dead(7, South, DeadTimeout);
    tick(Settle + Timeout);
    check_mesh("word loss", 1'b0);

    // Uncorrectable flits up to the threshold
    mesh_reset();
    for (int i = 0; i < int'(UeThreshold) - 1; i++) begin
      m_ue[10][North] = 1'b1;
      tick();
      m_ue[10][North] = 1'b0;
      tick(3);
    end
    tick(Settle);
    check_mesh("errors below threshold", 1'b0);
    m_ue[10][North] = 1'b1;
    tick();
    m_ue[10][North] = 1'b0;
    map_link(10, North, 1'b1);
    expect_dead(10, North, DeadUe);
    expect_dead(14, South, DeadTimeout);
    tick(Settle);
    check_mesh("errors at threshold", 1'b0);

    // Edge ports ignore every source
    mesh_reset();
    m_fatal[0][South] = 1'b1;
    m_fatal[0][West] = 1'b1;
    m_ue[0][South] = 1'b1;
    m_kill_port[0][West] = 1'b1;
    m_kill_port[15][North] = 1'b1;
    m_kill_port[15][East] = 1'b1;
    tick(UeThreshold + 2);
    m_fatal[0] = '0;
    m_ue[0] = '0;
    tick(3 * Timeout);
    check_mesh("edge ports", 1'b0);

    // A killed corner router keeps its edge ports alive
    kill_router(0);
    tick(Settle);
    check_mesh("corner router", 1'b0);

    // Restore with old-epoch flits still in flight
    mesh_reset();
    kill_link(1, North);
    tick(2);
    m_kill_port[1][North] = 1'b0;
    m_kill_port[5][South] = 1'b0;
    pulse_restore();
    map_link(1, North, 1'b0);
    want_dead[1][North]   = 1'b0;
    want_dead[5][South]   = 1'b0;
    want_reason[1][North] = DeadNone;
    want_reason[5][South] = DeadNone;
    tick(Settle + 3 * Timeout);
    check_mesh("restore in flight", 1'b1);
  endtask

  // SINGLE FAULT MANAGER
  cfg_msg_t     [NumDirs-1:0] s_cfg_in;
  cfg_msg_t     [NumDirs-1:0] s_cfg_out;
  logic         [NumDirs-1:0] s_cfg_sent;
  logic         [NumDirs-1:0] s_stall;
  logic         [NumDirs-1:0] s_word_ok;
  logic         [NumDirs-1:0] s_credit_ok;
  logic         [NumDirs-1:0] s_ue;
  logic         [NumDirs-1:0] s_fatal;
  logic         [NumDirs-1:0] s_vcs_empty;
  router_ctrl_t               s_ctrl;
  logic         [NumDirs-1:0] s_kill_port;
  logic         [NumDirs-1:0] s_nb_killed;
  logic                       s_kill_router;
  logic         [NumDirs-1:0] s_dead;
  logic                       s_router_dead;
  dr_set_t                    s_dr;
  dead_reason_e [NumDirs-1:0] s_reason;
  logic                       s_epoch;
  logic         [NumDirs-1:0] s_died;
  int                         s_died_count  [NumDirs];

  for (genvar d = 0; d < NumDirs; d++) begin : g_single_sent
    assign s_cfg_sent[d] = s_cfg_out[d].valid && !s_stall[d];
  end

  tmw_fault_mgr #(
    .Tile(tile_t'(SingleTile))
  ) u_single (
    .clk_i          (clk),
    .rst_ni         (rst_n),
    .cfg_i          (s_cfg_in),
    .word_ok_i      (s_word_ok),
    .credit_ok_i    (s_credit_ok),
    .uncorrectable_i(s_ue),
    .fatal_i        (s_fatal),
    .vcs_empty_i    (s_vcs_empty),
    .ctrl_i         (s_ctrl),
    .dead_o         (s_dead),
    .router_dead_o  (s_router_dead),
    .dr_o           (s_dr),
    .cfg_o          (s_cfg_out),
    .cfg_sent_i     (s_cfg_sent),
    .reason_o       (s_reason),
    .epoch_o        (s_epoch),
    .port_died_o    (s_died)
  );

  always @(negedge clk) begin
    if (rst_n) begin
      for (int d = 0; d < NumDirs; d++) if (s_died[d]) s_died_count[d]++;
    end
  end

  // SINGLE TASKS
  task automatic single_reset();
    rst_n = 1'b0;
    restore = 1'b0;
    s_cfg_in = '0;
    s_stall = '1;
    s_word_ok = '1;
    s_credit_ok = '1;
    s_ue = '0;
    s_fatal = '0;
    s_vcs_empty = '1;
    s_kill_port = '0;
    s_nb_killed = '0;
    s_kill_router = 1'b0;
    for (int d = 0; d < NumDirs; d++) s_died_count[d] = 0;
    tick(3);
    rst_n = 1'b1;
    tick();
  endtask

  always_comb begin
    s_ctrl = '0;
    s_ctrl.kill_port = s_kill_port;
    s_ctrl.neighbor_killed = s_nb_killed;
    s_ctrl.kill_router = s_kill_router;
    s_ctrl.ue_threshold = ue_threshold;
    s_ctrl.hb_timeout = hb_timeout;
    s_ctrl.restore = restore;
  end

  // Presents one config flit on a port for one cycle
  task automatic s_send(int dir, int count, logic epoch);
    s_cfg_in[dir].valid = 1'b1;
    s_cfg_in[dir].cfg.count = 3'(count);
    s_cfg_in[dir].cfg.epoch = epoch;
    tick();
    s_cfg_in[dir] = '0;
  endtask

  // Expected DRs as N E S W, pending counts as N E S W with 0 for none
  task automatic s_expect(string label, int dr_n, int dr_e, int dr_s, int dr_w, int cfg_n,
                          int cfg_e, int cfg_s, int cfg_w, logic [NumDirs-1:0] dead);
    int want_dr [NumDirs];
    int want_cfg[NumDirs];
    want_dr  = '{dr_n, dr_e, dr_s, dr_w};
    want_cfg = '{cfg_n, cfg_e, cfg_s, cfg_w};
    for (int d = 0; d < NumDirs; d++) begin
      if (int'(s_dr[d]) != want_dr[d]) begin
        note_error($sformatf("%s: DR[%0d] %0d, expected %0d", label, d, s_dr[d], want_dr[d]));
      end
      if (want_cfg[d] == 0 && s_cfg_out[d].valid) begin
        note_error($sformatf("%s: config flit pending on %0d", label, d));
      end
      if (want_cfg[d] != 0 && (!s_cfg_out[d].valid || int'(s_cfg_out[d].cfg.count) != want_cfg[d]
          || s_cfg_out[d].cfg.epoch != s_epoch)) begin
        note_error($sformatf(
                   "%s: pending on %0d valid %0b count %0d, expected count %0d",
                   label,
                   d,
                   s_cfg_out[d].valid,
                   s_cfg_out[d].cfg.count,
                   want_cfg[d]
                   ));
      end
    end
    if (s_dead !== dead) note_error($sformatf("%s: dead %b, expected %b", label, s_dead, dead));
  endtask

  task automatic s_expect_reason(string label, int dir, dead_reason_e reason, int deaths);
    if (s_reason[dir] !== reason || s_died_count[dir] != deaths) begin
      note_error($sformatf(
                 "%s: port %0d reason %s after %0d deaths, expected %s after %0d",
                 label,
                 dir,
                 s_reason[dir].name(),
                 s_died_count[dir],
                 reason.name(),
                 deaths
                 ));
    end
  endtask

  task automatic s_ack(int dir);
    s_stall[dir] = 1'b0;
    tick();
    s_stall[dir] = 1'b1;
  endtask

  // Timeout detector: one cycle short survives, the full count kills
  task automatic s_timeout(string label, logic credit_side);
    int dir;
    dir = credit_side ? East : North;
    single_reset();
    for (int i = 0; i < int'(Timeout) - 1; i++) begin
      if (credit_side) s_credit_ok[dir] = 1'b0;
      else s_word_ok[dir] = 1'b0;
      tick();
    end
    s_word_ok   = '1;
    s_credit_ok = '1;
    tick();
    s_expect({label, " short"}, 2, 2, 1, 1, 0, 0, 0, 0, 4'b0000);
    for (int i = 0; i < int'(Timeout); i++) begin
      if (s_dead[dir]) note_error($sformatf("%s: dead after %0d missed cycles", label, i));
      if (credit_side) s_credit_ok[dir] = 1'b0;
      else s_word_ok[dir] = 1'b0;
      tick();
    end
    if (!s_dead[dir]) note_error($sformatf("%s: alive after %0d missed cycles", label, Timeout));
    s_expect_reason(label, dir, DeadTimeout, 1);
  endtask

  task automatic single_tests();
    single_reset();
    s_expect("single reset", 2, 2, 1, 1, 0, 0, 0, 0, 4'b0000);

    // Merge by minimum on the east port
    s_send(East, 3, 1'b0);
    s_expect("larger count", 2, 2, 1, 1, 0, 0, 0, 0, 4'b0000);
    s_send(East, 2, 1'b0);
    s_expect("equal count", 2, 2, 1, 1, 0, 0, 0, 0, 4'b0000);
    s_send(East, 1, 1'b0);
    s_expect("smaller count", 2, 1, 1, 1, 0, 0, 0, 2, 4'b0000);
    s_send(East, 2, 1'b0);
    s_expect("farther fault dies out", 2, 1, 1, 1, 0, 0, 0, 2, 4'b0000);
    s_ack(West);
    s_expect("acked", 2, 1, 1, 1, 0, 0, 0, 0, 4'b0000);

    // Pending flag overwritten by a newer value before the grant
    s_send(North, 1, 1'b0);
    s_expect("north lowered", 1, 1, 1, 1, 0, 0, 2, 0, 4'b0000);
    s_fatal[North] = 1'b1;
    tick();
    s_fatal[North] = 1'b0;
    s_expect("north died", 0, 1, 1, 1, 0, 0, 1, 0, 4'b0001);
    s_expect_reason("north died", North, DeadFatal, 1);
    s_send(North, 0, 1'b0);
    s_expect("flit on a dead port", 0, 1, 1, 1, 0, 0, 1, 0, 4'b0001);
    s_ack(South);

    // Old-epoch flit and a flit in the restore cycle are dropped
    s_send(South, 0, 1'b1);
    s_expect("old epoch", 0, 1, 1, 1, 0, 0, 0, 0, 4'b0001);

    // Restore, north not empty: stays dead and is announced again
    s_vcs_empty[North] = 1'b0;
    restore = 1'b1;
    s_cfg_in[East] = '{valid: 1'b1, cfg: '{count: 3'd1, epoch: 1'b0}};
    tick();
    restore = 1'b0;
    s_cfg_in[East] = '0;
    if (s_epoch !== 1'b1) note_error("restore: epoch did not flip");
    s_expect("restore not empty", 0, 2, 1, 1, 0, 0, 1, 0, 4'b0001);
    s_expect_reason("restore not empty", North, DeadFatal, 1);
    s_send(East, 1, 1'b0);
    s_expect("previous epoch", 0, 2, 1, 1, 0, 0, 1, 0, 4'b0001);
    s_send(East, 1, 1'b1);
    s_expect("current epoch", 0, 1, 1, 1, 0, 0, 1, 2, 4'b0001);
    s_ack(South);

    // Restore with the VCs empty clears the latched fault and the stale flit
    s_vcs_empty[North] = 1'b1;
    pulse_restore();
    s_expect("revived", 2, 2, 1, 1, 0, 0, 0, 0, 4'b0000);
    s_expect_reason("revived", North, DeadNone, 1);

    // A kill that is still set survives the restore
    s_kill_port[West] = 1'b1;
    tick();
    s_expect("killed", 2, 2, 1, 0, 0, 1, 0, 0, 4'b1000);
    s_expect_reason("killed", West, DeadKill, 1);
    s_ack(East);
    pulse_restore();
    s_expect("kill kept", 2, 2, 1, 0, 0, 1, 0, 0, 4'b1000);
    s_expect_reason("kill kept", West, DeadKill, 1);

    // A port that dies drops the flit pending toward it
    s_nb_killed[East] = 1'b1;
    tick();
    s_expect("pending dropped", 2, 0, 1, 0, 0, 0, 0, 0, 4'b1010);
    s_expect_reason("neighbour killed", East, DeadNeighbor, 1);

    // Killed router: every port dead, silent, and it stays so over a restore
    s_kill_router = 1'b1;
    tick();
    s_expect("router killed", 0, 0, 0, 0, 0, 0, 0, 0, 4'b1111);
    if (!s_router_dead) note_error("router killed: router dead not reported");
    s_expect_reason("router killed north", North, DeadKill, 2);
    s_expect_reason("router killed east", East, DeadNeighbor, 1);
    pulse_restore();
    s_expect("router kill kept", 0, 0, 0, 0, 0, 0, 0, 0, 4'b1111);
    s_kill_port   = '0;
    s_nb_killed   = '0;
    s_kill_router = 1'b0;
    tick();
    s_expect("kill cleared", 0, 0, 0, 0, 0, 0, 0, 0, 4'b1111);
    if (!s_router_dead) note_error("kill cleared: router alive before the restore");
    pulse_restore();
    s_expect("router revived", 2, 2, 1, 1, 0, 0, 0, 0, 4'b0000);
    if (s_router_dead) note_error("router revived: still dead");

    // Fatal in the restore cycle is announced in the new epoch, a flit of the
    // epoch that ends is dropped
    restore = 1'b1;
    s_fatal[South] = 1'b1;
    s_cfg_in[East] = '{valid: 1'b1, cfg: '{count: 3'd1, epoch: s_epoch}};
    tick();
    restore = 1'b0;
    s_fatal[South] = 1'b0;
    s_cfg_in[East] = '0;
    s_expect("dies at restore", 2, 2, 0, 1, 1, 0, 0, 0, 4'b0100);
    s_ack(North);

    // Reason priority when sources meet
    single_reset();
    for (int i = 0; i < int'(UeThreshold) - 1; i++) begin
      s_ue[West] = 1'b1;
      tick();
    end
    s_fatal[West] = 1'b1;
    s_word_ok[East] = 1'b0;
    s_fatal[East] = 1'b1;
    s_kill_port[East] = 1'b1;
    tick();
    s_ue = '0;
    s_fatal = '0;
    s_expect_reason("fatal over error", West, DeadFatal, 1);
    s_expect_reason("kill over fatal", East, DeadKill, 1);

    // Uncorrectable count and its threshold
    single_reset();
    for (int i = 0; i < int'(UeThreshold) - 1; i++) begin
      s_ue[South] = 1'b1;
      tick();
      s_ue[South] = 1'b0;
      tick(2);
    end
    s_expect("below threshold", 2, 2, 1, 1, 0, 0, 0, 0, 4'b0000);
    s_ue[South] = 1'b1;
    tick();
    s_ue[South] = 1'b0;
    s_expect("threshold", 2, 2, 0, 1, 1, 0, 0, 0, 4'b0100);
    s_expect_reason("threshold", South, DeadUe, 1);

    // Counts restart at a restore
    single_reset();
    for (int i = 0; i < int'(UeThreshold) - 1; i++) begin
      s_ue[South] = 1'b1;
      tick();
    end
    s_ue[South] = 1'b0;
    pulse_restore();
    for (int i = 0; i < int'(UeThreshold) - 1; i++) begin
      s_ue[South] = 1'b1;
      tick();
    end
    s_ue[South] = 1'b0;
    s_expect("count restarted", 2, 2, 1, 1, 0, 0, 0, 0, 4'b0000);

    // Forward and backward heartbeat timeouts
    s_timeout("word timeout", 1'b0);
    s_timeout("credit timeout", 1'b1);

    // Zero threshold and zero timeout turn the detectors off
    single_reset();
    ue_threshold = '0;
    hb_timeout = '0;
    s_word_ok = '0;
    s_credit_ok = '0;
    s_ue = '1;
    tick(300);
    s_expect("detectors off", 2, 2, 1, 1, 0, 0, 0, 0, 4'b0000);
    ue_threshold = 8'(UeThreshold);
    hb_timeout   = 8'(Timeout);
  endtask

  initial begin
    errors = 0;
    cycle = 0;
    worst_hop = 0;
    cfg_flits = 0;
    ue_threshold = 8'(UeThreshold);
    hb_timeout = 8'(Timeout);
    mesh_clear();
    single_reset();
    single_tests();
    mesh_tests();
    $display("tb_fault_mgr: worst config hop %0d cycles, %0d cycles in all", worst_hop, cycle);
    if (errors == 0) $display("PASS tb_fault_mgr");
    else $error("tb_fault_mgr: %0d errors", errors);
    $finish;
  end

endmodule
