// Width converters against a byte-level reference: every burst type, size, length and strobe,
// and exclusive pairs that pass, fail, or are cut.
module tb_width;
  timeunit 1ns; timeprecision 1ps;

  import tmw_axi_pkg::*;

  localparam int unsigned NumTxns = 10000;
  localparam int unsigned WatchdogCycles = 2_000_000;
  localparam int unsigned NumConfigs = 4;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int   cycles = 0;

  always #1 clk = ~clk;

  logic [NumConfigs-1:0] done;
  int master_errors[NumConfigs];
  int slave_errors[NumConfigs];
  int memory_errors = 0;

  // 64-BIT MASTER TO 128-BIT SLAVE
  ini64_req_t  up64_master_req;
  ini64_rsp_t  up64_master_rsp;
  ini128_req_t up64_slave_req;
  ini128_rsp_t up64_slave_rsp;

  tb_axi_master #(.req_t(ini64_req_t), .rsp_t(ini64_rsp_t), .DataW(64), .IdW(4), .NumIds(6),
                  .NumTxns(NumTxns), .SlaveW(128), .Name("up64 master")) u_up64_master (
    .clk_i(clk), .rst_ni(rst_n), .req_o(up64_master_req), .rsp_i(up64_master_rsp),
    .done_o(done[0]), .errors_o(master_errors[0]));

  tmw_axi_upsize #(
    .NarrowW     (64),
    .WideW       (128),
    .PackBytes   (64),
    .IdW         (4),
    .NumIdLanes  (16),
    .narrow_req_t(ini64_req_t),
    .narrow_rsp_t(ini64_rsp_t),
    .wide_req_t  (ini128_req_t),
    .wide_rsp_t  (ini128_rsp_t)
  ) u_up64 (
    .clk_i       (clk),
    .rst_ni      (rst_n),
    .narrow_req_i(up64_master_req),
    .narrow_rsp_o(up64_master_rsp),
    .wide_req_o  (up64_slave_req),
    .wide_rsp_i  (up64_slave_rsp)
  );

  tb_axi_mem_slave #(.req_t(ini128_req_t), .rsp_t(ini128_rsp_t), .DataW(128), .IdW(4),
                     .PackBytes(64), .Name("up64 slave")) u_up64_slave (
    .clk_i(clk), .rst_ni(rst_n), .req_i(up64_slave_req), .rsp_o(up64_slave_rsp),
    .errors_o(slave_errors[0]));

  // 128-BIT MASTER TO 256-BIT SLAVE
  tgt128_req_t up128_master_req;
  tgt128_rsp_t up128_master_rsp;
  tgt256_req_t up128_slave_req;
  tgt256_rsp_t up128_slave_rsp;

  tb_axi_master #(.req_t(tgt128_req_t), .rsp_t(tgt128_rsp_t), .DataW(128), .IdW(8), .NumIds(10),
                  .NumTxns(NumTxns), .SlaveW(256), .Name("up128 master")) u_up128_master (
    .clk_i(clk), .rst_ni(rst_n), .req_o(up128_master_req), .rsp_i(up128_master_rsp),
    .done_o(done[1]), .errors_o(master_errors[1]));

  tmw_axi_upsize #(
    .NarrowW     (128),
    .WideW       (256),
    .PackBytes   (64),
    .IdW         (8),
    .NumIdLanes  (8),
    .narrow_req_t(tgt128_req_t),
    .narrow_rsp_t(tgt128_rsp_t),
    .wide_req_t  (tgt256_req_t),
    .wide_rsp_t  (tgt256_rsp_t)
  ) u_up128 (
    .clk_i       (clk),
    .rst_ni      (rst_n),
    .narrow_req_i(up128_master_req),
    .narrow_rsp_o(up128_master_rsp),
    .wide_req_o  (up128_slave_req),
    .wide_rsp_i  (up128_slave_rsp)
  );

  tb_axi_mem_slave #(.req_t(tgt256_req_t), .rsp_t(tgt256_rsp_t), .DataW(256), .IdW(8),
                     .PackBytes(64), .Name("up128 slave")) u_up128_slave (
    .clk_i(clk), .rst_ni(rst_n), .req_i(up128_slave_req), .rsp_o(up128_slave_rsp),
    .errors_o(slave_errors[1]));

  // 256-BIT MASTER TO 128-BIT SLAVE
  ini256_req_t down256_master_req;
  ini256_rsp_t down256_master_rsp;
  ini128_req_t down256_slave_req;
  ini128_rsp_t down256_slave_rsp;

  tb_axi_master #(.req_t(ini256_req_t), .rsp_t(ini256_rsp_t), .DataW(256), .IdW(4), .NumIds(6),
                  .NumTxns(NumTxns), .SlaveW(128), .ZeroGroupBytes(16), .Name("down256 master")) u_down256_master (
    .clk_i(clk), .rst_ni(rst_n), .req_o(down256_master_req), .rsp_i(down256_master_rsp),
    .done_o(done[2]), .errors_o(master_errors[2]));

  tmw_axi_downsize #(
    .WideW       (256),
    .NarrowW     (128),
    .IdW         (4),
    .NumIdLanes  (4),
    .AwRegister  (1'b1),
    .wide_req_t  (ini256_req_t),
    .wide_rsp_t  (ini256_rsp_t),
    .narrow_req_t(ini128_req_t),
    .narrow_rsp_t(ini128_rsp_t)
  ) u_down256 (
    .clk_i        (clk),
    .rst_ni       (rst_n),
    .wide_req_i   (down256_master_req),
    .wide_rsp_o   (down256_master_rsp),
    .narrow_req_o (down256_slave_req),
    .narrow_rsp_i (down256_slave_rsp),
    .aw_cont_o    (),
    .ar_cont_o    (),
    .narrow_open_i(1'b1)
  );

  tb_axi_mem_slave #(.req_t(ini128_req_t), .rsp_t(ini128_rsp_t), .DataW(128), .IdW(4),
                     .Name("down256 slave")) u_down256_slave (
    .clk_i(clk), .rst_ni(rst_n), .req_i(down256_slave_req), .rsp_o(down256_slave_rsp),
    .errors_o(slave_errors[2]));

  // 128-BIT MASTER TO 64-BIT SLAVE
  tgt128_req_t down128_master_req;
  tgt128_rsp_t down128_master_rsp;
  tgt64_req_t  down128_slave_req;
  tgt64_rsp_t  down128_slave_rsp;

  tb_axi_master #(.req_t(tgt128_req_t), .rsp_t(tgt128_rsp_t), .DataW(128), .IdW(8), .NumIds(10),
                  .NumTxns(NumTxns), .SlaveW(64), .ZeroGroupBytes(8), .Name("down128 master")) u_down128_master (
    .clk_i(clk), .rst_ni(rst_n), .req_o(down128_master_req), .rsp_i(down128_master_rsp),
    .done_o(done[3]), .errors_o(master_errors[3]));

  tmw_axi_downsize #(
    .WideW       (128),
    .NarrowW     (64),
    .IdW         (8),
    .NumIdLanes  (8),
    .wide_req_t  (tgt128_req_t),
    .wide_rsp_t  (tgt128_rsp_t),
    .narrow_req_t(tgt64_req_t),
    .narrow_rsp_t(tgt64_rsp_t)
  ) u_down128 (
    .clk_i        (clk),
    .rst_ni       (rst_n),
    .wide_req_i   (down128_master_req),
    .wide_rsp_o   (down128_master_rsp),
    .narrow_req_o (down128_slave_req),
    .narrow_rsp_i (down128_slave_rsp),
    .aw_cont_o    (),
    .ar_cont_o    (),
    .narrow_open_i(1'b1)
  );

  tb_axi_mem_slave #(.req_t(tgt64_req_t), .rsp_t(tgt64_rsp_t), .DataW(64), .IdW(8),
                     .Name("down128 slave")) u_down128_slave (
    .clk_i(clk), .rst_ni(rst_n), .req_i(down128_slave_req), .rsp_o(down128_slave_rsp),
    .errors_o(slave_errors[3]));

  // FINAL MEMORY IMAGES
  function automatic int compare_images(string name, byte unsigned expected[longint unsigned],
                                        byte unsigned seen[longint unsigned]);
    int mismatches = 0;
    foreach (expected[a]) begin
      byte unsigned value = seen.exists(a) ? seen[a] : tb_axi_util_pkg::initial_byte(a);
      if (value != expected[a]) begin
        mismatches++;
        if (mismatches <= 5) $error("%s: byte %0h is %02h, expected %02h", name, a, value, expected[a]);
      end
    end
    foreach (seen[a]) begin
      if (!expected.exists(a) && seen[a] != tb_axi_util_pkg::initial_byte(a)) begin
        mismatches++;
        if (mismatches <= 5) $error("%s: byte %0h written, but no master wrote it", name, a);
      end
    end
    return mismatches;
  endfunction

  // Every exclusive burst kept whole reaches the slave with AxLOCK, and no other burst does.
  // Exclusive writes pass and fail at the slave as the reference monitor of the master says.
  function automatic int check_locks(string name, int whole, int split, int seen, bit splits,
                                     int passed, int failed, int cut_writes, int slave_passed,
                                     int slave_failed);
    int mismatches = 0;
    $display("tb_width: %s %0d exclusive bursts kept whole, %0d split", name, whole, split);
    $display("tb_width: %s %0d exclusive writes passed, %0d failed at the slave, %0d cut", name,
             passed, failed, cut_writes);
    if (seen != whole) begin
      mismatches++;
      $error("%s: slave saw %0d exclusive bursts, expected %0d", name, seen, whole);
    end
    if (slave_passed != passed || slave_failed != failed) begin
      mismatches++;
      $error("%s: slave passed %0d and failed %0d exclusive writes, expected %0d and %0d", name,
             slave_passed, slave_failed, passed, failed);
    end
    if (whole < 50 || passed < 20 || failed < 20 || (splits && (split < 20 || cut_writes < 10))) begin
      mismatches++;
      $error("%s: too few exclusive bursts", name);
    end
    return mismatches;
  endfunction

  // A wider slave sees the beats that packing gives
  function automatic int check_packing(string name, int packed_bursts, int expected, int seen);
    $display("tb_width: %s %0d bursts packed, %0d beats at the slave", name, packed_bursts, seen);
    if (seen != expected) begin
      $error("%s: slave saw %0d beats, expected %0d", name, seen, expected);
      return 1;
    end
    if (packed_bursts < 1000) begin
      $error("%s: too few packed bursts", name);
      return 1;
    end
    return 0;
  endfunction

  initial begin
    int errors;
    repeat (5) @(posedge clk);
    rst_n = 1'b1;
    wait (&done);
    repeat (20) @(posedge clk);
    memory_errors += compare_images("up64", u_up64_master.ref_mem, u_up64_slave.mem);
    memory_errors += compare_images("up128", u_up128_master.ref_mem, u_up128_slave.mem);
    memory_errors += compare_images("down256", u_down256_master.ref_mem, u_down256_slave.mem);
    memory_errors += compare_images("down128", u_down128_master.ref_mem, u_down128_slave.mem);
    memory_errors += check_locks("up64", u_up64_master.exclusive_whole,
                                 u_up64_master.exclusive_split, u_up64_slave.locked_seen, 1'b0,
                                 u_up64_master.exclusive_passed, u_up64_master.exclusive_failed,
                                 u_up64_master.exclusive_cut_writes, u_up64_slave.exclusive_passed,
                                 u_up64_slave.exclusive_failed);
    memory_errors += check_locks("up128", u_up128_master.exclusive_whole,
                                 u_up128_master.exclusive_split, u_up128_slave.locked_seen, 1'b0,
                                 u_up128_master.exclusive_passed, u_up128_master.exclusive_failed,
                                 u_up128_master.exclusive_cut_writes, u_up128_slave.exclusive_passed,
                                 u_up128_slave.exclusive_failed);
    memory_errors += check_locks("down256", u_down256_master.exclusive_whole,
                                 u_down256_master.exclusive_split, u_down256_slave.locked_seen, 1'b1,
                                 u_down256_master.exclusive_passed, u_down256_master.exclusive_failed,
                                 u_down256_master.exclusive_cut_writes, u_down256_slave.exclusive_passed,
                                 u_down256_slave.exclusive_failed);
    memory_errors += check_locks("down128", u_down128_master.exclusive_whole,
                                 u_down128_master.exclusive_split, u_down128_slave.locked_seen, 1'b1,
                                 u_down128_master.exclusive_passed, u_down128_master.exclusive_failed,
                                 u_down128_master.exclusive_cut_writes, u_down128_slave.exclusive_passed,
                                 u_down128_slave.exclusive_failed);
    memory_errors += check_packing("up64", u_up64_master.packed_bursts, u_up64_master.slave_beats,
                                   u_up64_slave.beats_seen);
    memory_errors += check_packing("up128", u_up128_master.packed_bursts, u_up128_master.slave_beats,
                                   u_up128_slave.beats_seen);
    errors = memory_errors;
    if (reset_checks < 3) begin
      errors++;
      $error("too few cycles checked in reset");
    end
    for (int c = 0; c < NumConfigs; c++) errors += master_errors[c] + slave_errors[c];
    $display("tb_width: %0d transactions per converter in %0d cycles, %0d errors", NumTxns, cycles,
             errors);
    if (errors == 0) $display("PASS tb_width");
    else $error("FAIL tb_width");
    $finish;
  end

  // No port takes a transfer while the converter is in reset. The first edge in reset is
  // left out, because a simulator may start with no reset edge and reset the flops there.
  int reset_edges = 0;
  int reset_checks = 0;

  always @(posedge clk) begin
    if (!rst_n) reset_edges++;
    if (!rst_n && reset_edges > 1) begin
      reset_checks++;
      if ({up64_master_rsp.aw_ready, up64_master_rsp.w_ready, up64_master_rsp.ar_ready,
           up64_slave_req.b_ready, up64_slave_req.r_ready} != '0) $error("up64: ready in reset");
      if ({up128_master_rsp.aw_ready, up128_master_rsp.w_ready, up128_master_rsp.ar_ready,
           up128_slave_req.b_ready, up128_slave_req.r_ready} != '0) $error("up128: ready in reset");
      if ({down256_master_rsp.aw_ready, down256_master_rsp.w_ready, down256_master_rsp.ar_ready,
           down256_slave_req.b_ready, down256_slave_req.r_ready} != '0) begin
        $error("down256: ready in reset");
      end
      if ({down128_master_rsp.aw_ready, down128_master_rsp.w_ready, down128_master_rsp.ar_ready,
           down128_slave_req.b_ready, down128_slave_req.r_ready} != '0) begin
        $error("down128: ready in reset");
      end
    end
  end

  always @(posedge clk) begin
    cycles++;
    if (cycles > WatchdogCycles) $fatal(1, "tb_width: watchdog expired, done %b", done);
  end

endmodule
