// Top-level testbench: the whole fabric with a master and a slave model on every tile.
module tb_top;
  timeunit 1ps; timeprecision 1ps;

  import tmw_pkg::*;
  import tmw_axi_pkg::*;
  import tb_axi_pkg::*;
  import tmw_ref_route_pkg::*;
  import tmw_ref_noc_pkg::*;
  import tb_sb_pkg::*;

  localparam tmw_cfg_t Cfg = TmwCfgDefault;
  localparam int unsigned NumIni64 = at_least_one(count_width(Cfg.ini_width, Width64));
  localparam int unsigned NumIni128 = at_least_one(count_width(Cfg.ini_width, Width128));
  localparam int unsigned NumIni256 = at_least_one(count_width(Cfg.ini_width, Width256));
  localparam int unsigned NumTgt64 = at_least_one(count_width(Cfg.tgt_width, Width64));
  localparam int unsigned NumTgt128 = at_least_one(count_width(Cfg.tgt_width, Width128));
  localparam int unsigned NumTgt256 = at_least_one(count_width(Cfg.tgt_width, Width256));

  localparam int FabricPeriod = 2604;  // ps, 384 MHz
  localparam int EndpointPeriod = 1876;  // ps, 533 MHz

  // CLOCKS AND RESETS
  // The resets start high, so that the reset at time 0 is a falling edge. Verilator starts
  // every register at a random value, and only the edge clears the reset synchronizers
  // before the first clock.
  logic                clk = 1'b0;
  logic                rst_n = 1'b1;
  logic [NumTiles-1:0] ep_clk = '0;
  logic [NumTiles-1:0] ep_rst_n = '1;

  initial forever #(FabricPeriod / 2) clk = ~clk;

  // Endpoint clocks differ a little per tile, so no two tiles share edges.
  // +ep_period=N moves the base period from 1876 ps to N ps.
  for (genvar t = 0; t < NumTiles; t++) begin : g_ep_clk
    initial begin
      int base;
      int half;
      if (!$value$plusargs("ep_period=%d", base)) base = EndpointPeriod;
      half = (base - 16 + 2 * t) / 2;
      #(97 * t + 13);
      forever #(half) ep_clk[t] = ~ep_clk[t];
    end
  end

  always @(posedge clk) fabric_cycle <= fabric_cycle + 1;

  // DUT
  wire ini64_req_t  [ NumIni64-1:0] ini64_req;
  wire ini64_rsp_t  [ NumIni64-1:0] ini64_rsp;
  wire ini128_req_t [NumIni128-1:0] ini128_req;
  wire ini128_rsp_t [NumIni128-1:0] ini128_rsp;
  wire ini256_req_t [NumIni256-1:0] ini256_req;
  wire ini256_rsp_t [NumIni256-1:0] ini256_rsp;
  wire tgt64_req_t  [ NumTgt64-1:0] tgt64_req;
  wire tgt64_rsp_t  [ NumTgt64-1:0] tgt64_rsp;
  wire tgt128_req_t [NumTgt128-1:0] tgt128_req;
  wire tgt128_rsp_t [NumTgt128-1:0] tgt128_rsp;
  wire tgt256_req_t [NumTgt256-1:0] tgt256_req;
  wire tgt256_rsp_t [NumTgt256-1:0] tgt256_rsp;

  logic        psel;
  logic        penable;
  logic        pwrite;
  logic [15:0] paddr;
  logic [31:0] pwdata;
  logic [ 3:0] pstrb;
  logic [ 2:0] pprot;
  logic [31:0] prdata;
  logic        pready;
  logic        pslverr;
  logic        irq_fault;
  logic        irq_corr;

  // A test build lowers the confirmation cap of tile 0, so that the cap binds after a few pieces
  localparam int unsigned DefaultCap = (1 << (SeqW - 1)) - 1;
`ifdef TB_TOP_CAP
  localparam int unsigned TileZeroCap = `TB_TOP_CAP;
`else
  localparam int unsigned TileZeroCap = DefaultCap;
`endif
  localparam logic [NumTiles-1:0][SeqW-1:0] ConfirmCap = {
    {(NumTiles - 1) {SeqW'(DefaultCap)}}, SeqW'(TileZeroCap)
  };

  tmw_noc #(
      .Cfg       (Cfg),
      .ConfirmCap(ConfirmCap)
  ) u_dut (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .instance_id_i(InstW'(2)),
      .ep_clk_i     (ep_clk),
      .ep_rst_ni    (ep_rst_n),
      .ini64_req_i  (ini64_req),
      .ini64_rsp_o  (ini64_rsp),
      .ini128_req_i (ini128_req),
      .ini128_rsp_o (ini128_rsp),
      .ini256_req_i (ini256_req),
      .ini256_rsp_o (ini256_rsp),
      .tgt64_req_o  (tgt64_req),
      .tgt64_rsp_i  (tgt64_rsp),
      .tgt128_req_o (tgt128_req),
      .tgt128_rsp_i (tgt128_rsp),
      .tgt256_req_o (tgt256_req),
      .tgt256_rsp_i (tgt256_rsp),
      .psel_i       (psel),
      .penable_i    (penable),
      .pwrite_i     (pwrite),
      .paddr_i      (paddr),
      .pwdata_i     (pwdata),
      .pstrb_i      (pstrb),
      .pprot_i      (pprot),
      .prdata_o     (prdata),
      .pready_o     (pready),
      .pslverr_o    (pslverr),
      .irq_fault_o  (irq_fault),
      .irq_corr_o   (irq_corr)
  );

  tb_apb_master u_apb (
      .clk_i    (clk),
      .psel_o   (psel),
      .penable_o(penable),
      .pwrite_o (pwrite),
      .paddr_o  (paddr),
      .pwdata_o (pwdata),
      .pstrb_o  (pstrb),
      .pprot_o  (pprot),
      .prdata_i (prdata),
      .pready_i (pready),
      .pslverr_i(pslverr)
  );

  // MASTERS AND SLAVES
  for (genvar t = 0; t < NumTiles; t++) begin : g_tile
    localparam int unsigned IniIndex = group_index(Cfg.ini_width, t);
    localparam int unsigned TgtIndex = group_index(Cfg.tgt_width, t);

    if (Cfg.ini_width[t] == Width64) begin : g_ini
      tb_axi_master #(
          .req_t(ini64_req_t),
          .rsp_t(ini64_rsp_t),
          .DataW(64),
          .Tile (t)
      ) u_master (
          .clk_i (ep_clk[t]),
          .rst_ni(ep_rst_n[t]),
          .req_o (ini64_req[IniIndex]),
          .rsp_i (ini64_rsp[IniIndex])
      );
    end else if (Cfg.ini_width[t] == Width128) begin : g_ini
      tb_axi_master #(
          .req_t(ini128_req_t),
          .rsp_t(ini128_rsp_t),
          .DataW(128),
          .Tile (t)
      ) u_master (
          .clk_i (ep_clk[t]),
          .rst_ni(ep_rst_n[t]),
          .req_o (ini128_req[IniIndex]),
          .rsp_i (ini128_rsp[IniIndex])
      );
    end else begin : g_ini
      tb_axi_master #(
          .req_t(ini256_req_t),
          .rsp_t(ini256_rsp_t),
          .DataW(256),
          .Tile (t)
      ) u_master (
          .clk_i (ep_clk[t]),
          .rst_ni(ep_rst_n[t]),
          .req_o (ini256_req[IniIndex]),
          .rsp_i (ini256_rsp[IniIndex])
      );
    end

    if (Cfg.tgt_width[t] == Width64) begin : g_tgt
      tb_axi_slave #(
          .req_t(tgt64_req_t),
          .rsp_t(tgt64_rsp_t),
          .DataW(64),
          .Tile (t)
      ) u_slave (
          .clk_i (ep_clk[t]),
          .rst_ni(ep_rst_n[t]),
          .req_i (tgt64_req[TgtIndex]),
          .rsp_o (tgt64_rsp[TgtIndex])
      );
    end else if (Cfg.tgt_width[t] == Width128) begin : g_tgt
      tb_axi_slave #(
          .req_t(tgt128_req_t),
          .rsp_t(tgt128_rsp_t),
          .DataW(128),
          .Tile (t)
      ) u_slave (
          .clk_i (ep_clk[t]),
          .rst_ni(ep_rst_n[t]),
          .req_i (tgt128_req[TgtIndex]),
          .rsp_o (tgt128_rsp[TgtIndex])
      );
    end else begin : g_tgt
      tb_axi_slave #(
          .req_t(tgt256_req_t),
          .rsp_t(tgt256_rsp_t),
          .DataW(256),
          .Tile (t)
      ) u_slave (
          .clk_i (ep_clk[t]),
          .rst_ni(ep_rst_n[t]),
          .req_i (tgt256_req[TgtIndex]),
          .rsp_o (tgt256_rsp[TgtIndex])
      );
    end
  end

  // TEST AND ITS BUDGET
  // Every test sets its own cycle budget; running past it fails the test.
  longint watchdog_limit = 200_000;
  string  test_name = "smoke";

  // SCOREBOARD
  tb_scoreboard sb = new();
  bit           sb_running = 1'b0;

  // A hung transaction or a flood of errors ends the test at once, so a broken fabric fails
  // in seconds instead of running into the watchdog.
  always @(posedge clk) begin
    if (sb_running) begin
      sb.poll();
      if (fabric_cycle % 1024 == 0 && sb.hung() > 0) begin
        $error("%s: a transaction hung, test stopped", test_name);
        $display("scoreboard: %s", sb.summary());
        $finish;
      end
      if (sb.errors + bfm_errors > 200) begin
        $error("%s: more than 200 errors, test stopped", test_name);
        $display("scoreboard: %s", sb.summary());
        $finish;
      end
    end
  end

  // WATCHDOG
  always @(posedge clk) begin
    if (fabric_cycle > watchdog_limit) begin
      $error("%s: cycle watchdog expired after %0d fabric cycles", test_name, watchdog_limit);
      $display("scoreboard: %s", sb.summary());
      $finish;
    end
  end

  // LIBRARY
  `include "tb_top_lib.svh"
  `include "tb_top_links.svh"
  `include "tb_top_regs.svh"

  // TESTS
  `include "tb_tests_traffic.svh"
  `include "tb_tests_reset.svh"
  `include "tb_tests_fault.svh"
  `include "tb_tests_directed.svh"
  `include "tb_tests_protocol.svh"
  `include "tb_tests_review.svh"
  `include "tb_tests_regs.svh"
  `include "tb_tests_long.svh"
  `include "tb_tests_sweep.svh"
  `include "tb_tests_cover.svh"
  `include "tb_tests_stress.svh"
  `include "tb_tests_route.svh"
  `include "tb_tests_resend.svh"
  `include "tb_tests_e2e.svh"
  `include "tb_tests_conv.svh"
  `include "tb_tests_order.svh"
  `include "tb_tests_perf.svh"
  `include "tb_tests_probe.svh"
  `include "tb_tests_release.svh"
  `include "tb_tests_corner.svh"
  `include "tb_tests_local_kill.svh"
  `include "tb_tests_local_kill_rsp.svh"

  initial begin
    void'($value$plusargs("test=%s", test_name));
    void'($value$plusargs("seed=%d", test_seed));
    void'($urandom(test_seed));
    knobs_default();
    $display("tb_top: test %s seed %0d", test_name, test_seed);
    reset_all();
    sb_running = 1'b1;
    case (test_name)
      "smoke": test_smoke();
      "random": test_random();
      "excl": test_excl();
      "late_wdata": test_late_wdata();
      "latency": test_latency();
      "throughput": test_throughput();
      "read_stream": test_read_stream();
      "reset_fabric": test_reset_fabric();
      "reset_ep": test_reset_ep();
      "reset_slow_slave": test_reset_slow_slave();
      "hold_response": test_hold_response();
      "crit_corrupt": test_crit_corrupt();
      "lost_response": test_lost_response();
      "strobe_resend": test_strobe_resend();
      "reread_order": test_reread_order();
      "fault_link_mid": test_fault_link_mid();
      "fault_frozen": test_fault_frozen();
      "kill_router": test_kill_router();
      "kill_link": test_kill_link();
      "fault_single": test_fault_single();
      "fault_double": test_fault_double();
      "fault_random": test_fault_random();
      "protocol": test_protocol();
      "lifetime": test_lifetime();
      "square": test_square();
      "qos": test_qos();
      "restore": test_restore();
      "regs_lifetime": test_regs_lifetime();
      "restore_router": test_restore_router();
      "reset_first": test_reset_first();
      "idle": test_idle();
      "fault_sweep": test_fault_sweep();
      "random_long": test_random_long();
      "resp_skip": test_resp_skip();
      "copy_window": test_copy_left_behind(1'b0);
      "copy_behind": test_copy_left_behind(1'b1);
      "row_faults": test_row_faults();
      "stress": test_stress();
      "kill_westbound": test_kill_westbound();
      "resend": test_resend();
      "e2e": test_e2e();
      "excl_reset": test_excl_reset();
      "pair_order": test_pair_order();
      "release": test_release();
      "corner": test_corner();
      "local_kill": test_local_kill();
      "local_kill_rsp": test_local_kill_rsp();
      default: $error("tb_top: unknown test %s", test_name);
    endcase
    finish_test();
  end

endmodule
