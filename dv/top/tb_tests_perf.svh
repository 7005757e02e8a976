// CLOCK EDGES AND AR HANDSHAKES
// The latency test places each read at a chosen phase of the clocks, so it learns the first
// rising edge and the period of every clock, and times the AR handshakes at both ports itself.
longint perf_fabric_first = -1;
longint perf_ep_first[NumTiles];
longint perf_ep_period[NumTiles];
longint perf_ini_ar_time[NumTiles];
longint perf_ini_ar_cycle[NumTiles];
longint perf_tgt_ar_time[NumTiles];
longint perf_tgt_ar_cycle[NumTiles];
bit     perf_tgt_armed[NumTiles];

initial begin
  @(posedge clk);
  perf_fabric_first = $time;
end

for (genvar t = 0; t < NumTiles; t++) begin : g_perf_probe
  initial begin
    perf_ep_first[t] = -1;
    perf_ep_period[t] = 0;
    perf_tgt_armed[t] = 1'b0;
    @(posedge ep_clk[t]);
    perf_ep_first[t] = $time;
    @(posedge ep_clk[t]);
    perf_ep_period[t] = $time - perf_ep_first[t];
  end

  // Both models drive with nonblocking assignments, so the values read here are those of the edge
  always @(posedge ep_clk[t]) begin
    if (g_tile[t].g_ini.u_master.req_o.ar_valid && g_tile[t].g_ini.u_master.rsp_i.ar_ready) begin
      perf_ini_ar_time[t] = $time;
      perf_ini_ar_cycle[t] = fabric_cycle;
    end
    if (perf_tgt_armed[t] && g_tile[t].g_tgt.u_slave.req_i.ar_valid) begin
      perf_tgt_armed[t] = 1'b0;
      perf_tgt_ar_time[t] = $time;
      perf_tgt_ar_cycle[t] = fabric_cycle;
    end
  end
end

function automatic longint perf_mod(longint value, longint base);
  longint r = value % base;
  return r < 0 ? r + base : r;
endfunction

// ZERO-LOAD LATENCY
// One read at a time. Every pair of the selected sources is measured over a grid of phase
// cells: the phase of the AR handshake against the fabric clock, and the phase of the target
// clock against the first fabric edge after the handshake. The fabric path between the two
// crossings is synchronous, so the second phase decides the crossing to the target for every
// hop count. A cell that the clock periods never reach within the search stays empty.
typedef struct {
  int     samples;
  int     cells;
  int     worst;
  int     best;
  real    worst_time;  // fabric periods
  longint worst_phase_src;
  longint worst_phase_dst;
} perf_pair_t;

function automatic int perf_hops(int src, int dst);
  int dx = (src % 4) - (dst % 4);
  int dy = (src / 4) - (dst / 4);
  return (dx < 0 ? -dx : dx) + (dy < 0 ? -dy : dy);
endfunction

function automatic int perf_limit(int hop_count);
  return 10 + 4 * hop_count;
endfunction

// Phase of the handshake at the fabric clock, and of the target clock at the next fabric edge
function automatic void perf_phases(int dst, longint handshake, output longint phase_src,
                                    output longint phase_dst);
  longint next_fabric;
  phase_src = perf_mod(handshake - perf_fabric_first, FabricPeriod);
  next_fabric = handshake - phase_src + FabricPeriod;
  phase_dst = perf_mod(next_fabric - perf_ep_first[dst], perf_ep_period[dst]);
endfunction

task automatic latency_pair(int src, int dst, int src_bins, int dst_bins, int search,
                            ref int lead, output perf_pair_t result);
  bit covered[] = new[src_bins * dst_bins];
  longint period = perf_ep_period[src];
  int h = perf_hops(src, dst);
  int unsigned bus = ini_bytes(src);
  result = '{samples: 0, cells: 0, worst: -1, best: 1 << 30, worst_time: 0.0,
             worst_phase_src: 0, worst_phase_dst: 0};
  forever begin
    longint now = $time;
    longint edge_next = perf_ep_first[src] + ((now - perf_ep_first[src]) / period + 1) * period;
    longint push = -1;
    longint phase_src, phase_dst;
    int cell_index;
    axi_txn t;
    sb_entry e;
    int cycles;
    real elapsed;

    // First edge ahead whose handshake lands in an empty cell
    for (int k = 0; k < search; k++) begin
      longint handshake = edge_next + longint'(k + lead) * period;
      perf_phases(dst, handshake, phase_src, phase_dst);
      cell_index = int'(phase_src * src_bins / FabricPeriod) * dst_bins
          + int'(phase_dst * dst_bins / perf_ep_period[dst]);
      if (!covered[cell_index]) begin
        push = edge_next + longint'(k) * period;
        break;
      end
    end
    if (push < 0) break;
    if (result.samples >= 2 * src_bins * dst_bins) begin
      test_error($sformatf("reads %0d to %0d keep missing their planned phase cells", src,
                           dst));
      break;
    end

    // Hand the read over just after the edge, clear of the race with the model's own processes
    #(push + 1 - $time);
    t = make_txn(src, 1'b0, private_base(src, dst) + 64, 0, log2_bytes(bus), BurstIncr, 1);
    perf_tgt_armed[dst] = 1'b1;
    e = sb.start(t);
    ini_queue[src].push_back(t);
    wait_txn(t);
    wait_fabric(2);
    if (e.first_exec_valid < 0 || perf_tgt_armed[dst]) begin
      test_error($sformatf("read %0d to %0d never reached the target", src, dst));
      perf_tgt_armed[dst] = 1'b0;
      break;
    end

    // The handshake may come one edge later than planned, so the cell is that of the handshake
    lead = int'((perf_ini_ar_time[src] - push) / period);
    perf_phases(dst, perf_ini_ar_time[src], phase_src, phase_dst);
    cell_index = int'(phase_src * src_bins / FabricPeriod) * dst_bins
        + int'(phase_dst * dst_bins / perf_ep_period[dst]);
    if (!covered[cell_index]) result.cells++;
    covered[cell_index] = 1'b1;
    cycles = int'(perf_tgt_ar_cycle[dst] - perf_ini_ar_cycle[src]);
    elapsed = real'(perf_tgt_ar_time[dst] - perf_ini_ar_time[src]) / real'(FabricPeriod);
    result.samples++;

    // The scoreboard reads the same handshakes through the bus models
    if (perf_ini_ar_cycle[src] != t.request_cycle || perf_tgt_ar_cycle[dst] != e.first_exec_valid)
    begin
      test_error($sformatf("read %0d to %0d timed at cycles %0d and %0d, the models saw %0d and %0d",
                           src, dst, perf_ini_ar_cycle[src], perf_tgt_ar_cycle[dst],
                           t.request_cycle, e.first_exec_valid));
    end
    if (t.resp != RespOkay) begin
      test_error($sformatf("read %0d to %0d ended %s", src, dst, resp_name(t.resp)));
    end
    if (cycles > perf_limit(h)) begin
      test_error($sformatf("read %0d to %0d, %0d hops, AR at %0d ps (phase %0d ps at the fabric clock, target clock %0d ps after the next fabric edge): %0d fabric cycles, limit %0d",
                           src, dst, h, perf_ini_ar_time[src], phase_src, phase_dst, cycles,
                           perf_limit(h)));
    end
    if (cycles > result.worst) begin
      result.worst = cycles;
      result.worst_phase_src = phase_src;
      result.worst_phase_dst = phase_dst;
    end
    if (cycles < result.best) result.best = cycles;
    if (elapsed > result.worst_time) result.worst_time = elapsed;

    // Let the response and every control word of the protocol leave the fabric
    wait_fabric(24);
  end
endtask

task automatic test_latency();
  int src_bins = 4;
  int dst_bins = 16;
  int search = 4000;
  int lead = 2;
  logic [NumTiles-1:0] sources = '1;
  int worst[7];
  real worst_time[7];
  string worst_pair[7];
  int pairs[7];
  int excess[3][3];  // worst cycles over the limit, by initiator and target width
  real excess_time[3][3];
  int samples = 0;
  bit missed = 1'b0;
  void'($value$plusargs("src_bins=%d", src_bins));
  void'($value$plusargs("dst_bins=%d", dst_bins));
  void'($value$plusargs("sources=%h", sources));
  watchdog_limit = fabric_cycle + 4_000_000;
  foreach (worst[h]) begin
    worst[h] = -1;
    worst_time[h] = 0.0;
    pairs[h] = 0;
  end
  foreach (excess[i, j]) begin
    excess[i][j] = -1000;
    excess_time[i][j] = -1000.0;
  end

  for (int src = 0; src < NumTiles; src++) begin
    if (!sources[src]) continue;
    for (int dst = 0; dst < NumTiles; dst++) begin
      perf_pair_t r;
      int h = perf_hops(src, dst);
      int ini_class = $clog2(ini_bytes(src)) - 3;
      int tgt_class = $clog2(tgt_bytes(dst)) - 3;
      latency_pair(src, dst, src_bins, dst_bins, search, lead, r);
      $display("latency: tile %0d (%0d-bit) to %0d (%0d-bit), %0d hops: %0d reads over %0d of %0d phase cells, %0d to %0d fabric cycles (worst at phases %0d / %0d ps), longest %.2f fabric periods, limit %0d%s",
               src, 8 * ini_bytes(src), dst, 8 * tgt_bytes(dst), h, r.samples, r.cells,
               src_bins * dst_bins, r.best, r.worst, r.worst_phase_src, r.worst_phase_dst,
               r.worst_time, perf_limit(h), r.worst > perf_limit(h) ? ", MISSED" : "");
      samples += r.samples;
      pairs[h]++;
      if (r.worst > worst[h]) begin
        worst[h] = r.worst;
        worst_pair[h] = $sformatf("%0d to %0d", src, dst);
      end
      if (r.worst_time > worst_time[h]) worst_time[h] = r.worst_time;
      if (r.samples == 0) continue;
      if (r.worst - perf_limit(h) > excess[ini_class][tgt_class]) begin
        excess[ini_class][tgt_class] = r.worst - perf_limit(h);
      end
      if (r.worst_time - perf_limit(h) > excess_time[ini_class][tgt_class]) begin
        excess_time[ini_class][tgt_class] = r.worst_time - real'(perf_limit(h));
      end
    end
  end

  $display("latency: %0d reads, %0d phase cells per pair", samples, src_bins * dst_bins);
  $display("latency: hops  pairs  worst  limit  longest  result  worst pair");
  for (int h = 0; h <= 6; h++) begin
    if (pairs[h] == 0) continue;
    $display("latency: %4d  %5d  %5d  %5d  %7.2f  %s  %s", h, pairs[h], worst[h], perf_limit(h),
             worst_time[h], worst[h] <= perf_limit(h) ? "met   " : "missed", worst_pair[h]);
    if (worst[h] > perf_limit(h)) missed = 1'b1;
  end
  $display("latency: initiator  target  worst over the limit  longest over the limit");
  foreach (excess[i, j]) begin
    if (excess[i][j] == -1000) continue;
    $display("latency: %6d-bit %4d-bit  %10d cycles  %15.2f periods", 64 << i, 64 << j,
             excess[i][j], excess_time[i][j]);
  end
  if (samples == 0) test_error("no read was measured");
  if (missed) test_error("zero-load latency target missed");
  drain(2000);
endtask

// ONE TILE'S READ STREAM
// Tile 5 keeps 64-byte reads to tile 6 in flight. The local output carries the five-flit
// responses, which limits the stream to one read every five cycles. The window opens at a
// completion well after the first response, once the slots have turned over, and spans so many
// reads that the endpoint clock edges at its two ends, which can move the count by one cycle,
// cannot decide the result.
// With +latency the slave at tile 6 answers every read after that many endpoint cycles, in
// order, and a lone read first gives the round trip of the stream in fabric cycles.
task automatic test_read_stream();
  int unsigned bus = ini_bytes(5);
  int unsigned skip = 100;
  int unsigned reads = 4000;
  int unsigned latency = 0;
  int unsigned ids = 4;
  int unsigned rate = 5;  // fabric cycles per read, the limit judged
  int unsigned max_open = 48;
  int unsigned limit_cycles;
  longint round_trip = -1;
  axi_txn stream[$];
  longint done_at[$];
  longint span;
  void'($value$plusargs("skip=%d", skip));
  void'($value$plusargs("reads=%d", reads));
  void'($value$plusargs("latency=%d", latency));
  void'($value$plusargs("ids=%d", ids));
  void'($value$plusargs("rate=%d", rate));
  void'($value$plusargs("open=%d", max_open));
  watchdog_limit = fabric_cycle + longint'(skip + reads) * 10 + 30_000;
  slave_min_latency[6] = latency;
  slave_max_latency[6] = latency;

  // Round trip of a lone read, AR handshake to RLAST at the master port
  if (latency > 0) begin
    axi_txn t = make_txn(5, 1'b0, private_base(5, 6) + addr_t'(64 * 255), PieceBytes / bus - 1,
                         log2_bytes(bus), BurstIncr, 0);
    issue(t);
    wait_txn(t);
    round_trip = t.done_cycle - t.request_cycle;
    $display("read_stream: slave latency %0d endpoint cycles, a lone read takes %0d fabric cycles from AR to RLAST",
             latency, round_trip);
    wait_fabric(50);
  end

  traffic_stop = 1'b0;
  fork
    begin
      int n = 0;
      while (!traffic_stop) begin
        axi_txn t;
        while (open_count(5) >= max_open && !traffic_stop) @(posedge ep_clk[5]);
        if (traffic_stop) break;
        t = make_txn(5, 1'b0, private_base(5, 6) + addr_t'(64 * (n % 256)), PieceBytes / bus - 1,
                     log2_bytes(bus), BurstIncr, n % ids);
        issue(t);
        stream.push_back(t);
        n++;
        @(posedge ep_clk[5]);
      end
    end
  join_none
  while (sb.completed < skip + reads + 1 + (latency > 0)) @(posedge clk);
  traffic_stop = 1'b1;
  wait fork;
  drain(10_000);

  // Completion cycles in order, whatever the order of the IDs
  foreach (stream[i]) begin
    if (stream[i].done && !stream[i].abandoned) done_at.push_back(stream[i].done_cycle);
  end
  done_at.sort();
  if (done_at.size() < skip + reads + 1) begin
    test_error($sformatf("%0d reads completed, %0d needed", done_at.size(),
                         skip + reads + 1));
  end else begin
    span = done_at[skip+reads] - done_at[skip];
    limit_cycles = rate * reads + 1;
    $display("read_stream: reads %0d to %0d completed in %0d fabric cycles, one read every %.4f cycles, limit one every %0d (%0d cycles with the one of the window ends)%s",
             skip, skip + reads, span, real'(span) / real'(reads), rate, limit_cycles,
             span > limit_cycles ? ", MISSED" : "");
    if (span > limit_cycles) begin
      test_error($sformatf("read stream below one read every %0d cycles", rate));
    end
  end
endtask
