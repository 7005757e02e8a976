// PROGRESS
// +progress=N prints the fabric cycle every N cycles, so the memory of a run can be read
// against simulated time.
longint progress_every = 0;

initial void'($value$plusargs("progress=%d", progress_every));

always @(posedge clk) begin
  if (progress_every > 0 && fabric_cycle % progress_every == 0) begin
    $display("tb_top: cycle %0d, %0d open", fabric_cycle, sb.outstanding.size());
  end
end

// IDLE FABRIC
// The fabric runs with no traffic for +cycles, for memory measurements. Parts of the
// testbench can be switched off: the scoreboard, the link monitor, and the endpoints (held in
// reset).
task automatic test_idle();
  longint cycles = 5000;
  void'($value$plusargs("cycles=%d", cycles));
  watchdog_limit = fabric_cycle + cycles + 1000;
  if ($test$plusargs("no_sb")) sb_running = 1'b0;
  if ($test$plusargs("no_links")) link_monitor_on = 1'b0;
  if ($test$plusargs("ep_hold")) ep_rst_n = '0;
  wait_fabric(int'(cycles));
endtask

// LONG RANDOM TRAFFIC
// A few hundred transactions per master (+count) of every burst type, size and strobe density,
// a quarter of them critical, with INCR bursts up to 256 beats. Slave latency and the
// backpressure of both sides are drawn again every +phase fabric cycles. The test fails when
// some burst type, size, direction and criticality never went out.
task automatic test_random_long();
  traffic_t c = traffic_default();
  int unsigned count = 300;
  int unsigned phase = 1500;
  int unsigned max_size = 0;
  int missing_shapes = 0;
  bit traffic_done = 1'b0;
  string burst_names[3] = '{"FIXED", "INCR", "WRAP"};
  void'($value$plusargs("count=%d", count));
  void'($value$plusargs("phase=%d", phase));
  c.count = count;
  c.max_open = 16;
  c.max_len = 255;
  c.critical_pct = 25;
  c.strobe_mix = 1'b1;
  watchdog_limit = fabric_cycle + longint'(count) * 100 + 40_000;
  random_knobs();
  fork
    begin
      random_all(c, '1);
      traffic_done = 1'b1;
    end
    begin
      longint next = fabric_cycle + longint'(phase);
      while (!traffic_done) begin
        @(posedge clk);
        if (fabric_cycle >= next) begin
          random_knobs();
          next += longint'(phase);
        end
      end
    end
  join
  drain(30_000);

  for (int tile = 0; tile < NumTiles; tile++) begin
    if (log2_bytes(ini_bytes(tile)) > max_size) max_size = log2_bytes(ini_bytes(tile));
  end
  for (int burst = 0; burst < 3; burst++) begin
    for (int unsigned size = 0; size <= max_size; size++) begin
      $display("random_long: %s size %0d: %0d reads, %0d writes, %0d of them critical",
               burst_names[burst], size, issued_shape[burst][size][0][0]
               + issued_shape[burst][size][0][1], issued_shape[burst][size][1][0]
               + issued_shape[burst][size][1][1], issued_shape[burst][size][0][1]
               + issued_shape[burst][size][1][1]);
      for (int write = 0; write < 2; write++) begin
        for (int critical = 0; critical < 2; critical++) begin
          if (issued_shape[burst][size][write][critical] == 0) missing_shapes++;
        end
      end
    end
  end
  if (missing_shapes > 0) test_error($sformatf("%0d burst shapes never issued", missing_shapes));
  if (sb.resp_count[RespOkay] == 0 || sb.resp_count[RespDecErr] == 0) begin
    test_error("random traffic saw no OKAY or no DECERR response");
  end
endtask
