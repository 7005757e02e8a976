// Early switch flag and class-1 east verdict of every input unit against the routing model.
module tb_route_early;
  import tmw_pkg::*;
  import tmw_ref_route_pkg::*;
  import tb_route_conv_pkg::*;

  localparam tmw_cfg_t Cfg = TmwCfgDefault;
  localparam int MaxPrinted = 20;
  localparam int WaitCycles = 8;
  localparam int WatchdogCycles = 2_000_000;

  // CLOCK, RESET AND WATCHDOG
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int   cycles = 0;

  initial forever #5 clk = ~clk;

  always @(posedge clk) begin
    cycles <= cycles + 1;
    if (cycles > WatchdogCycles) $fatal(1, "watchdog: no end after %0d cycles", WatchdogCycles);
  end

  // LINK CODE
  // The extended Hamming code of the interface note: data bit i sits at the i-th codeword
  // position that is not a power of two, and the codeword is {~parity, ~hamming, data}.
  function automatic logic [FlitCodeW-1:0] secded_encode(logic [FlitW-1:0] data,
                                                        int unsigned width);
    int unsigned hamming_bits = secded_check_bits(width) - 1;
    int unsigned position = 1;
    logic [15:0] hamming = '0;
    logic parity = 1'b0;
    logic [FlitCodeW-1:0] code = '0;
    for (int unsigned index = 0; index < width; index++) begin
      do position++; while ((position & (position - 1)) == 0);
      if (data[index]) hamming ^= 16'(position);
    end
    for (int unsigned index = 0; index < width; index++) parity ^= data[index];
    for (int unsigned bit_index = 0; bit_index < hamming_bits; bit_index++) begin
      parity ^= hamming[bit_index];
    end
    for (int unsigned index = 0; index < width; index++) code[index] = data[index];
    for (int unsigned bit_index = 0; bit_index < hamming_bits; bit_index++) begin
      code[width+bit_index] = ~hamming[bit_index];
    end
    code[width+hamming_bits] = ~parity;
    return code;
  endfunction

  // DUTS
  // One input unit on every port of every tile that has one. A head enters with the output
  // port of this router in its control word, so the unit computes the early flag of the hop to
  // the neighbour and that neighbour's lookahead route from the neighbour's mirrored
  // registers. Link ports get a control word with a toggled heartbeat in every cycle.
  flit_bus_t                send         [NumRouters][NumPorts];  // head to send, or idle
  link_fwd_t                fwd          [NumRouters][NumPorts];
  dr_set_t   [NumDirs-1:0]  neighbour_dr [NumRouters][NumPorts];
  vc_front_t [ NumVcs-1:0]  front        [NumRouters][NumPorts];
  logic                     grant        [NumRouters][NumPorts];
  logic      [    VcW-1:0]  grant_vc     [NumRouters][NumPorts];
  logic      [ NumVcs-1:0]  out_class    [NumRouters][NumPorts];
  flit_bus_t                xbar         [NumRouters][NumPorts];
  logic                     bad_word     [NumRouters][NumPorts];
  int                       bad_words = 0;

  // Written out, so that it stays a constant function for the generate loop
  // Idle words by heartbeat, encoded once, because the encoder is slow in a simulation that
  // runs it for every link port in every cycle
  logic [CtrlCodeW-1:0] idle_ctrl_code[2];
  logic [FlitCodeW-1:0] idle_flit_code;

  initial begin
    for (int beat = 0; beat < 2; beat++) begin
      link_ctrl_t control = '0;
      control.heartbeat = beat[0];
      idle_ctrl_code[beat] = CtrlCodeW'(secded_encode(FlitW'(control), CtrlW));
    end
    idle_flit_code = secded_encode('0, FlitW);
  end

  function automatic bit has_port(int tile, int port);
    int x = tile % tmw_ref_route_pkg::MeshX;
    int y = tile / tmw_ref_route_pkg::MeshX;
    case (port)
      int'(PortN): return y < tmw_ref_route_pkg::MeshY - 1;
      int'(PortE): return x < tmw_ref_route_pkg::MeshX - 1;
      int'(PortS): return y > 0;
      int'(PortW): return x > 0;
      default: return 1'b1;
    endcase
  endfunction

  for (genvar t = 0; t < NumRouters; t++) begin : g_tile
    for (genvar p = 0; p < NumPorts; p++) begin : g_port
      if (has_port(t, p)) begin : g_unit
        localparam bit IsLink = p != int'(PortL);
        link_bwd_t             bwd;
        logic     [NumVcs-1:0] local_credit;
        cfg_msg_t              cfg;
        logic     [       7:0] flags;
        logic                  heartbeat = 1'b0;

        // Output register of the upstream router, which launches the word the test sets up
        // between two rising edges
        always @(posedge clk or negedge rst_n) begin
          link_ctrl_t control;
          control.ctrl = send[t][p].ctrl;
          control.heartbeat = rst_n && !heartbeat;
          if (rst_n && control.ctrl.valid) begin
            fwd[t][p].ctrl <= CtrlCodeW'(secded_encode(FlitW'(control), CtrlW));
            fwd[t][p].flit <= secded_encode(send[t][p].flit, FlitW);
          end else begin
            fwd[t][p].ctrl <= idle_ctrl_code[control.heartbeat];
            fwd[t][p].flit <= idle_flit_code;
          end
          heartbeat <= control.heartbeat;
        end

        assign bad_word[t][p] = rst_n && (flags[3] || flags[4] || flags[5] || flags[6]);

        tmw_input_unit #(
          .Cfg     (Cfg),
          .LinkPort(IsLink),
          .Port    (port_e'(p)),
          .Tile    (tile_t'(t))
        ) u_input (
          .clk_i           (clk),
          .rst_ni          (rst_n),
          .fwd_i           (IsLink ? fwd[t][p] : '0),
          .bwd_o           (bwd),
          .local_i         (IsLink ? flit_bus_t'('0) : send[t][p]),
          .local_credit_o  (local_credit),
          .neighbor_dr_i   (neighbour_dr[t][p]),
          .front_o         (front[t][p]),
          .grant_i         (grant[t][p]),
          .grant_vc_i      (grant_vc[t][p]),
          .vc_grant_i      (grant[t][p] ? NumVcs'(1) << grant_vc[t][p] : '0),
          .out_class_i     (out_class[t][p]),
          .xbar_o          (xbar[t][p]),
          .cfg_o           (cfg),
          .dead_i          (1'b0),
          .age_pulse_i     (1'b0),
          .word_ok_o       (flags[0]),
          .ctrl_corrected_o(flags[1]),
          .flit_corrected_o(flags[2]),
          .uncorrectable_o (flags[3]),
          .hb_missed_o     (flags[4]),
          .fatal_o         (flags[5]),
          .head_swallowed_o(flags[6]),
          .vcs_empty_o     (flags[7])
        );
      end
    end
  end

  // Any error flag of an input unit means the stimulus itself was wrong
  always @(posedge clk) begin
    for (int t = 0; t < NumRouters; t++) begin
      for (int p = 0; p < NumPorts; p++) begin
        if (has_port(t, p) && bad_word[t][p] === 1'b1) bad_words++;
      end
    end
  end

  // Registers of the neighbour that a map may give, at most the distance to the mesh edge
  function automatic ref_dr_t edge_dr(int tile);
    ref_dr_t dr;
    dr[RefN] = 2'(tmw_ref_route_pkg::MeshY - 1 - y_of(tile));
    dr[RefE] = 2'(tmw_ref_route_pkg::MeshX - 1 - x_of(tile));
    dr[RefS] = 2'(y_of(tile));
    dr[RefW] = 2'(x_of(tile));
    return dr;
  endfunction

  // A head that reaches the neighbour in the approach phase, along the primary axis toward
  // the destination line, is one that paths produce, so the neighbour's route is defined
  function automatic bit approach_hop(int tile, ref_port_e port, int dst, ref_alg_e alg);
    if (alg == RefXy) begin
      if (x_of(tile) == x_of(dst)) return 1'b0;
      return port == ((x_of(dst) > x_of(tile)) ? RefE : RefW);
    end
    if (y_of(tile) == y_of(dst)) return 1'b0;
    return port == ((y_of(dst) > y_of(tile)) ? RefN : RefS);
  endfunction

  // CHECKS
  int errors = 0;
  int vectors = 0;
  int early_set = 0;
  int routes = 0;
  int east_verdicts = 0;

  function automatic void fail(string text);
    errors++;
    if (errors <= MaxPrinted) $display("MISMATCH %s", text);
  endfunction

  task automatic wait_cycle();
    @(negedge clk);
  endtask

  // One head through the input on side in_side of tile: front flag first, then the lookahead
  // word that leaves on the crossbar after a grant with the given output class
  task automatic one_head(int tile, int in_side, ref_port_e port, ref_dr_t dr, int dst,
                          ref_alg_e alg, logic [VcW-1:0] vc, bit chosen);
    int next = neighbour(tile, port);
    int side = in_side;
    bit cls_out = tmw_ref_route_pkg::class_after(vc[0], ref_port_e'(in_side), port);
    bit rule = early_allowed(x_of(next), y_of(next), dr, port, x_of(dst), y_of(dst), alg,
                             EarlyRule);
    // On an early hop a request takes class 1 by the parity of its pair, a response either class
    bit request = vc[1] == 1'b0;
    bit parity = ^{tile_t'(tile), tile_t'(dst)};
    bit cls_fixed = cls_out || (request && rule && parity);
    bit expected_early = rule && !cls_out && !request;
    ref_step_t expected;
    ref_step_t plain;
    ref_port_e arrival;
    head_t head = '0;
    string tag;
    int waited;

    tag = $sformatf("router %s in %s out %s vc %0d dst %s alg %s | neighbour %s %s",
                    tile_name(tile), port_name(ref_port_e'(in_side)), port_name(port), vc,
                    tile_name(dst),
                    alg_name(alg), tile_name(next),
                    $sformatf("dr N%0d E%0d S%0d W%0d", dr[RefN], dr[RefE], dr[RefS], dr[RefW]));
    head.dst = tile_t'(dst);
    head.src = tile_t'(tile);
    for (int dir = 0; dir < NumDirs; dir++) begin
      ref_dr_t other = edge_dr(neighbour(tile, ref_port_e'(dir)) < 0 ? tile :
                               neighbour(tile, ref_port_e'(dir)));
      neighbour_dr[tile][side][dir] = (dir == int'(port)) ? dr_set_t'(dr) : dr_set_t'(other);
    end
    out_class[tile][side] = '0;
    out_class[tile][side][vc] = chosen;
    send[tile][side] = '0;
    send[tile][side].ctrl.valid = 1'b1;
    send[tile][side].ctrl.vc = vc;
    send[tile][side].ctrl.ftype = FlitHeadTail;
    send[tile][side].ctrl.alg = (alg == RefXy) ? AlgXy : AlgYx;
    send[tile][side].ctrl.out_port = to_port(port);
    send[tile][side].ctrl.route_state = RouteStateInit;
    send[tile][side].flit.payload = PayloadW'(head);
    wait_cycle();
    send[tile][side] = '0;
    vectors++;

    // Front of the VC
    waited = 0;
    while (front[tile][side][vc].valid !== 1'b1 && waited < WaitCycles) begin
      wait_cycle();
      waited++;
    end
    if (front[tile][side][vc].valid !== 1'b1) begin
      fail($sformatf("%s: no front after %0d cycles", tag, WaitCycles));
      return;
    end
    if (front[tile][side][vc].out_port !== to_port(port) ||
        front[tile][side][vc].out_vc !== {vc[1], cls_fixed} ||
        front[tile][side][vc].early !== expected_early) begin
      fail($sformatf("%s: front out %0d vc %0d early %b, expected out %s vc %0d early %b", tag,
                     front[tile][side][vc].out_port, front[tile][side][vc].out_vc,
                     front[tile][side][vc].early, port_name(port), {vc[1], cls_fixed},
                     expected_early));
    end
    if (expected_early) early_set++;

    // Lookahead word after the grant
    grant[tile][side] = 1'b1;
    grant_vc[tile][side] = vc;
    wait_cycle();
    grant[tile][side] = 1'b0;
    waited = 0;
    while (xbar[tile][side].ctrl.valid !== 1'b1 && waited < WaitCycles) begin
      wait_cycle();
      waited++;
    end
    if (xbar[tile][side].ctrl.valid !== 1'b1) begin
      fail($sformatf("%s: no crossbar word after the grant", tag));
      return;
    end
    if (approach_hop(tile, port, dst, alg)) begin
      arrival = tmw_ref_route_pkg::opposite(port);
      expected = route_step_class(x_of(next), y_of(next), dr, arrival, x_of(dst), y_of(dst), alg,
                                  RefStateInit, cls_out || chosen);
      plain = route_step(x_of(next), y_of(next), dr, arrival, x_of(dst), y_of(dst), alg,
                         RefStateInit);
      routes++;
      if (expected.unreachable && !plain.unreachable) east_verdicts++;
      if (xbar[tile][side].ctrl.unreachable !== expected.unreachable ||
          xbar[tile][side].ctrl.out_port !== to_port(expected.port)) begin
        fail($sformatf("%s class %0d: lookahead %s%0d, expected %s", tag, cls_out || chosen,
                       xbar[tile][side].ctrl.unreachable ? "unreachable, port " : "port ",
                       xbar[tile][side].ctrl.out_port,
                       expected.unreachable ? "unreachable" : port_name(expected.port)));
      end
    end
    wait_cycle();
  endtask

  // Every hop out of one input, every destination and algorithm, both message classes, both
  // classes on arrival and every register set of the neighbour within the mesh edges. No
  // route leaves by its input side, and class 1 never moves east, so a class 1 head neither
  // leaves east nor arrives on the W side.
  task automatic run_input(int tile, int in_side);
    for (int dir = 0; dir < NumDirs; dir++) begin
      ref_port_e port = ref_port_e'(dir);
      int next = neighbour(tile, port);
      ref_dr_t limit;
      if (next < 0 || dir == in_side) continue;
      limit = edge_dr(next);
      for (int dst = 0; dst < NumRouters; dst++) begin
        for (int alg = 0; alg < 2; alg++) begin
          for (int vc = 0; vc < NumVcs; vc++) begin
            bit cls_out = tmw_ref_route_pkg::class_after(vc[0], ref_port_e'(in_side), port);
            if (vc[0] && (in_side == int'(RefW))) continue;
            if (cls_out && port == RefE) continue;
            for (int code = 0; code < 256; code++) begin
              ref_dr_t dr = ref_dr_t'(code);
              bit chosen;
              if (dr[RefN] > limit[RefN] || dr[RefE] > limit[RefE] || dr[RefS] > limit[RefS] ||
                  dr[RefW] > limit[RefW]) continue;
              chosen = cls_out || (early_allowed(x_of(next), y_of(next), dr, port, x_of(dst),
                                                 y_of(dst), ref_alg_e'(alg), EarlyRule)
                                   && (vc[1] == 1'b0 ? ^{tile_t'(tile), tile_t'(dst)}
                                                     : $urandom_range(1) == 1));
              one_head(tile, in_side, port, dr, dst, ref_alg_e'(alg), VcW'(vc), chosen);
            end
          end
        end
      end
    end
  endtask

  // MAIN
  int seed = 1;

  initial begin
    void'($value$plusargs("seed=%d", seed));
    void'($urandom(seed));
    for (int tile = 0; tile < NumRouters; tile++) begin
      for (int side = 0; side < NumPorts; side++) begin
        send[tile][side] = '0;
        grant[tile][side] = 1'b0;
        grant_vc[tile][side] = '0;
        out_class[tile][side] = '0;
        for (int dir = 0; dir < NumDirs; dir++) neighbour_dr[tile][side][dir] = '0;
      end
    end
    repeat (4) wait_cycle();
    rst_n = 1'b1;
    repeat (4) wait_cycle();

    for (int tile = 0; tile < NumRouters; tile++) begin
      for (int side = 0; side < NumPorts; side++) begin
        automatic int t = tile;
        automatic int p = side;
        if (!has_port(t, p)) continue;
        fork
          run_input(t, p);
        join_none
      end
    end
    wait fork;

    $display("%0d heads, %0d with the early flag expected, %0d lookahead routes compared, %s",
             vectors, early_set, routes,
             $sformatf("%0d of them class-1 east verdicts", east_verdicts));
    $display("%0d cycles with an error flag of an input unit", bad_words);
    if (bad_words != 0) fail($sformatf("%0d cycles with an input unit error flag", bad_words));
    if (early_set == 0 || east_verdicts == 0) fail("no early hop or no east verdict was driven");
    if (errors != 0) $error("input units differ from the routing model in %0d heads", errors);
    else $display("PASS tb_route_early");
    $finish;
  end

endmodule
