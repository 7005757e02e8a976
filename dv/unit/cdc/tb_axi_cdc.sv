// AXI clock crossing of an initiator port and a target port, with resets of either side in mid-traffic.
module tb_axi_cdc;
  timeunit 1ps; timeprecision 1ps;

  import tmw_axi_pkg::*;

  localparam int unsigned EpPeriod = 1876;
  localparam int unsigned FabricPeriod = 2604;
  localparam int unsigned TrafficTime = 300_000_000;
  localparam int unsigned WatchdogTime = 800_000_000;
  localparam int unsigned GraceCycles = 8;  // endpoint cycles for a fabric reset to be seen

  // CLOCKS AND RESETS
  logic ep_clk = 1'b0;
  logic fab_clk = 1'b0;
  logic ep_rst_raw_n = 1'b1;
  logic fab_rst_raw_n = 1'b1;
  logic ep_rst_n;
  logic fab_rst_n;

  function automatic int half_period(int period);
    return period / 2 + $urandom_range(period / 32) - period / 64;
  endfunction

  initial begin
    tb_axi_util_pkg::seed_process("endpoint clock");
    forever #(half_period(EpPeriod)) ep_clk = ~ep_clk;
  end

  initial begin
    tb_axi_util_pkg::seed_process("fabric clock");
    #($urandom_range(FabricPeriod) + 1);
    forever #(half_period(FabricPeriod)) fab_clk = ~fab_clk;
  end

  tmw_rst_sync u_ep_rst_sync (
    .clk_i (ep_clk),
    .rst_ni(ep_rst_raw_n),
    .rst_no(ep_rst_n)
  );

  tmw_rst_sync u_fab_rst_sync (
    .clk_i (fab_clk),
    .rst_ni(fab_rst_raw_n),
    .rst_no(fab_rst_n)
  );

  // A fabric reset and the cycles after it, when open transactions may end in SLVERR
  logic far_fabric;
  logic any_reset;
  int   since_fabric_reset = 1000;

  always @(posedge ep_clk or negedge fab_rst_raw_n) begin
    if (!fab_rst_raw_n) since_fabric_reset <= 0;
    else if (since_fabric_reset < 1000) since_fabric_reset <= since_fabric_reset + 1;
  end

  assign far_fabric = !fab_rst_raw_n || since_fabric_reset < GraceCycles || u_ini_cdc.slv_down_o;
  assign any_reset = !fab_rst_raw_n || !ep_rst_raw_n;

  int errors = 0;

  // Edges of each clock inside a reset of the other side. The down flags follow a reset of the
  // other side after up to three edges, and the ports stop their handshakes at once.
  localparam int unsigned SyncEdges = 3;
  int fab_reset_edges = 0;  // endpoint clock edges in a fabric reset
  int ep_reset_edges = 0;   // fabric clock edges in an endpoint reset

  always @(posedge ep_clk) fab_reset_edges = fab_rst_raw_n ? 0 : fab_reset_edges + 1;
  always @(posedge fab_clk) ep_reset_edges = ep_rst_raw_n ? 0 : ep_reset_edges + 1;

  // Reset count when each tagged request was taken by the crossing, per port pair and channel
  int reset_count = 0;
  int tag_epoch[3][2][2048];
  int fabric_reset_count = 0;
  int tag_fabric_epoch[3][2][2048];
  longint last_reset_start = 0;

  always @(posedge any_reset) begin
    reset_count++;
    last_reset_start = $time;
  end

  always @(negedge fab_rst_raw_n) fabric_reset_count++;

  // A request taken while a reset is on, or until the other side has learnt of it, may be
  // cleared by that reset without an answer from the far side
  function automatic int taken_epoch();
    return (any_reset || $time - last_reset_start < 4 * FabricPeriod) ? -1 : reset_count;
  endfunction

  task automatic fail(string msg);
    errors++;
    if (errors <= 10) $error("tb_axi_cdc: %s", msg);
  endtask

  // INITIATOR PORT
  ini128_req_t ini_ep_req;
  ini128_rsp_t ini_ep_rsp;
  ini128_req_t ini_fab_req;
  ini128_rsp_t ini_fab_rsp;
  int          ini_completed;
  int          ini_master_errors;
  int          ini_slave_errors;
  int          ini_slave_open;

  tb_cdc_master #(
    .req_t    (ini128_req_t),
    .rsp_t    (ini128_rsp_t),
    .DataW    (128),
    .IdW      (4),
    .MaxLen   (15),
    .DataFirst(1'b0),
    .Channel  (0),
    .Name     ("initiator master")
  ) u_ini_master (
    .clk_i      (ep_clk),
    .rst_ni     (ep_rst_n),
    .pause_i    (1'b0),
    .far_reset_i(far_fabric),
    .req_o      (ini_ep_req),
    .rsp_i      (ini_ep_rsp),
    .completed_o(ini_completed),
    .errors_o   (ini_master_errors)
  );

  tmw_axi_cdc #(
    .Target(1'b0),
    .IdW   (4),
    .req_t (ini128_req_t),
    .rsp_t (ini128_rsp_t)
  ) u_ini_cdc (
    .slv_clk_i      (ep_clk),
    .slv_rst_ni     (ep_rst_n),
    .slv_req_i      (ini_ep_req),
    .slv_rsp_o      (ini_ep_rsp),
    .slv_aw_cont_i  (1'b0),
    .slv_ar_cont_i  (1'b0),
    .slv_down_o     (),
    .slv_far_reset_o(),
    .slv_open_o     (),
    .slv_b_stray_o  (),
    .slv_r_stray_o  (),
    .mst_clk_i      (fab_clk),
    .mst_rst_ni     (fab_rst_n),
    .mst_req_o      (ini_fab_req),
    .mst_rsp_i      (ini_fab_rsp),
    .mst_down_o     ()
  );

  // The fabric model drops whatever is open while the endpoint side is in reset, as the
  // initiator network interface does.
  tb_cdc_slave #(
    .req_t    (ini128_req_t),
    .rsp_t    (ini128_rsp_t),
    .DataW    (128),
    .IdW      (4),
    .CheckTags(1'b1),
    .Channel  (0),
    .Name     ("initiator fabric")
  ) u_ini_fabric (
    .clk_i      (fab_clk),
    .rst_ni     (fab_rst_n),
    .drop_i     (u_ini_cdc.mst_down_o),
    .open_o     (ini_slave_open),
    .req_i      (ini_fab_req),
    .rsp_o      (ini_fab_rsp),
    .errors_o   (ini_slave_errors)
  );

  // 256-BIT INITIATOR PORT THROUGH A DOWNSIZER
  // The downsizer cuts FIXED bursts of 32-byte beats into one piece per beat. A fabric reset
  // that falls between the pieces must end the whole burst, and no piece may reach the
  // fabric after the reset. Every piece carries the tag of its burst.
  ini256_req_t wide_ep_req;
  ini256_rsp_t wide_ep_rsp;
  ini128_req_t wide_mid_req;
  ini128_rsp_t wide_mid_rsp;
  ini128_req_t wide_fab_req;
  ini128_rsp_t wide_fab_rsp;
  logic        wide_aw_cont;
  logic        wide_ar_cont;
  logic        wide_open;
  logic        far_fabric_wide;
  int          wide_completed;
  int          wide_master_errors;
  int          wide_slave_errors;
  int          wide_slave_open;
  int          cut_pieces = 0;
  int          cut_locks_in_reset = 0;  // edges with a failed exclusive write offered in a fabric reset

  assign far_fabric_wide = !fab_rst_raw_n || since_fabric_reset < GraceCycles || u_wide_cdc.slv_down_o;

  tb_cdc_master #(
    .req_t     (ini256_req_t),
    .rsp_t     (ini256_rsp_t),
    .DataW     (256),
    .IdW       (4),
    .MaxLen    (15),
    .DataFirst (1'b0),
    .CutLockPct(10),
    .Base      (64'h4_0000),
    .Channel   (2),
    .Name      ("wide master")
  ) u_wide_master (
    .clk_i      (ep_clk),
    .rst_ni     (ep_rst_n),
    .pause_i    (1'b0),
    .far_reset_i(far_fabric_wide),
    .req_o      (wide_ep_req),
    .rsp_i      (wide_ep_rsp),
    .completed_o(wide_completed),
    .errors_o   (wide_master_errors)
  );

  tmw_axi_downsize #(
    .WideW       (256),
    .NarrowW     (128),
    .IdW         (4),
    .AwRegister  (1'b1),
    .wide_req_t  (ini256_req_t),
    .wide_rsp_t  (ini256_rsp_t),
    .narrow_req_t(ini128_req_t),
    .narrow_rsp_t(ini128_rsp_t)
  ) u_wide_down (
    .clk_i        (ep_clk),
    .rst_ni       (ep_rst_n),
    .wide_req_i   (wide_ep_req),
    .wide_rsp_o   (wide_ep_rsp),
    .narrow_req_o (wide_mid_req),
    .narrow_rsp_i (wide_mid_rsp),
    .aw_cont_o    (wide_aw_cont),
    .ar_cont_o    (wide_ar_cont),
    .narrow_open_i(wide_open)
  );

  tmw_axi_cdc #(
    .Target(1'b0),
    .IdW   (4),
    .req_t (ini128_req_t),
    .rsp_t (ini128_rsp_t)
  ) u_wide_cdc (
    .slv_clk_i      (ep_clk),
    .slv_rst_ni     (ep_rst_n),
    .slv_req_i      (wide_mid_req),
    .slv_rsp_o      (wide_mid_rsp),
    .slv_aw_cont_i  (wide_aw_cont),
    .slv_ar_cont_i  (wide_ar_cont),
    .slv_down_o     (),
    .slv_far_reset_o(),
    .slv_open_o     (wide_open),
    .slv_b_stray_o  (),
    .slv_r_stray_o  (),
    .mst_clk_i      (fab_clk),
    .mst_rst_ni     (fab_rst_n),
    .mst_req_o      (wide_fab_req),
    .mst_rsp_i      (wide_fab_rsp),
    .mst_down_o     ()
  );

  tb_cdc_slave #(
    .req_t     (ini128_req_t),
    .rsp_t     (ini128_rsp_t),
    .DataW     (128),
    .IdW       (4),
    .CheckEpoch(1'b1),
    .Channel   (2),
    .Name      ("wide fabric")
  ) u_wide_fabric (
    .clk_i   (fab_clk),
    .rst_ni  (fab_rst_n),
    .drop_i  (u_wide_cdc.mst_down_o),
    .open_o  (wide_slave_open),
    .req_i   (wide_fab_req),
    .rsp_o   (wide_fab_rsp),
    .errors_o(wide_slave_errors)
  );

  always @(posedge ep_clk) begin
    if (ep_rst_n && !fab_rst_raw_n && wide_ep_req.aw_valid && wide_ep_req.aw.lock) cut_locks_in_reset++;
    if (ep_rst_n && u_wide_cdc.g_initiator.flush_q
        && (wide_mid_req.aw_valid && wide_mid_rsp.aw_ready || wide_mid_req.ar_valid && wide_mid_rsp.ar_ready))
      cut_pieces++;
    if ($time > 30_000 && fab_reset_edges > SyncEdges && (wide_ep_rsp.aw_ready || wide_ep_rsp.ar_ready))
      fail("wide initiator port ready in the fabric reset");
  end

  // TARGET PORT
  tgt128_req_t tgt_fab_req;
  tgt128_rsp_t tgt_fab_rsp;
  tgt128_req_t tgt_ep_req;
  tgt128_rsp_t tgt_ep_rsp;
  int          tgt_completed;
  int          tgt_master_errors;
  int          tgt_slave_errors;
  int          tgt_slave_open;
  logic        tgt_b_stray;
  logic        tgt_r_stray;

  // The network interface model gives up its open requests while the slave is in reset
  tb_cdc_master #(
    .req_t    (tgt128_req_t),
    .rsp_t    (tgt128_rsp_t),
    .DataW    (128),
    .IdW      (8),
    .MaxLen   (3),
    .DataFirst(1'b1),
    .Pieces   (1'b1),
    .Channel  (1),
    .Name     ("target interface")
  ) u_tgt_master (
    .clk_i      (fab_clk),
    .rst_ni     (fab_rst_n),
    .pause_i    (u_tgt_cdc.slv_down_o),
    .far_reset_i(1'b0),
    .req_o      (tgt_fab_req),
    .rsp_i      (tgt_fab_rsp),
    .completed_o(tgt_completed),
    .errors_o   (tgt_master_errors)
  );

  tmw_axi_cdc #(
    .Target(1'b1),
    .IdW   (8),
    .req_t (tgt128_req_t),
    .rsp_t (tgt128_rsp_t)
  ) u_tgt_cdc (
    .slv_clk_i      (fab_clk),
    .slv_rst_ni     (fab_rst_n),
    .slv_req_i      (tgt_fab_req),
    .slv_rsp_o      (tgt_fab_rsp),
    .slv_aw_cont_i  (1'b0),
    .slv_ar_cont_i  (1'b0),
    .slv_down_o     (),
    .slv_far_reset_o(),
    .slv_open_o     (),
    .slv_b_stray_o  (tgt_b_stray),
    .slv_r_stray_o  (tgt_r_stray),
    .mst_clk_i      (ep_clk),
    .mst_rst_ni     (ep_rst_n),
    .mst_req_o      (tgt_ep_req),
    .mst_rsp_i      (tgt_ep_rsp),
    .mst_down_o     ()
  );

  tb_cdc_slave #(
    .req_t          (tgt128_req_t),
    .rsp_t          (tgt128_rsp_t),
    .DataW          (128),
    .IdW            (8),
    .CheckTags      (1'b1),
    .CheckDataAtHand(1'b1),
    .Channel        (1),
    .Name           ("target slave")
  ) u_tgt_slave (
    .clk_i      (ep_clk),
    .rst_ni     (ep_rst_n),
    .drop_i     (1'b0),
    .open_o     (tgt_slave_open),
    .req_i      (tgt_ep_req),
    .rsp_o      (tgt_ep_rsp),
    .errors_o   (tgt_slave_errors)
  );

  // Every response of this slave matches a request, so none reaches the target interface
  // flagged as matching none
  always @(posedge fab_clk) begin
    if (fab_rst_n && tgt_fab_rsp.b_valid && tgt_fab_req.b_ready && tgt_b_stray) begin
      fail($sformatf("B of ID %h flagged as matching no request", tgt_fab_rsp.b.id));
    end
    if (fab_rst_n && tgt_fab_rsp.r_valid && tgt_fab_req.r_ready && tgt_r_stray) begin
      fail($sformatf("R beat of ID %h flagged as matching no request", tgt_fab_rsp.r.id));
    end
  end

  // After a fabric reset the slave sees no new request while any older one is open
  bit drain_check = 1'b0;
  int drain_checks = 0;

  always @(posedge ep_clk) begin
    if (ep_rst_n) begin
      if (since_fabric_reset == GraceCycles) drain_check = 1'b1;
      if (drain_check && ((tgt_ep_req.aw_valid && tgt_ep_rsp.aw_ready)
                          || (tgt_ep_req.ar_valid && tgt_ep_rsp.ar_ready))) begin
        if (tgt_slave_open != 0) fail($sformatf("new request at the slave with %0d older ones open", tgt_slave_open));
        drain_check = 1'b0;
        drain_checks++;
      end
    end else begin
      drain_check = 1'b0;
    end
  end

  // Requests taken in the first cycle a port is ready again
  int   first_accepts = 0;
  logic ini_ready_seen = 1'b0;
  logic tgt_ready_seen = 1'b0;

  always @(posedge ep_clk) begin
    if (!ini_ready_seen && ini_ep_rsp.ar_ready && ini_ep_req.ar_valid) first_accepts++;
    ini_ready_seen <= ini_ep_rsp.ar_ready || (ini_ready_seen && ep_rst_n && !u_ini_cdc.slv_down_o);
  end

  always @(posedge fab_clk) begin
    if ($time > 30_000 && !fab_rst_n && (tgt_fab_rsp.aw_ready || tgt_fab_rsp.ar_ready || tgt_fab_rsp.w_ready))
      fail("target port ready in the fabric reset");
    if ($time > 30_000 && !fab_rst_n && (ini_fab_req.aw_valid || ini_fab_req.ar_valid || ini_fab_req.w_valid))
      fail("initiator fabric side valid in the fabric reset");
    if (!tgt_ready_seen && tgt_fab_rsp.ar_ready && tgt_fab_req.ar_valid) first_accepts++;
    tgt_ready_seen <= tgt_fab_rsp.ar_ready || (tgt_ready_seen && fab_rst_n && !u_tgt_cdc.slv_down_o);
  end

  // No port takes a transfer while the logic behind it is in reset
  bit tgt_ar_was_valid = 1'b0;
  bit tgt_aw_was_valid = 1'b0;

  always @(posedge ep_clk) begin
    if ($time > 30_000 && fab_reset_edges > SyncEdges && (ini_ep_rsp.aw_ready || ini_ep_rsp.ar_ready))
      fail("initiator port ready in the fabric reset");
    if ($time > 30_000 && fab_reset_edges > SyncEdges && ((tgt_ep_req.ar_valid && !tgt_ar_was_valid)
                                         || (tgt_ep_req.aw_valid && !tgt_aw_was_valid)))
      fail("new request at the target slave in the fabric reset");
    tgt_ar_was_valid = tgt_ep_req.ar_valid && !tgt_ep_rsp.ar_ready;
    tgt_aw_was_valid = tgt_ep_req.aw_valid && !tgt_ep_rsp.aw_ready;
  end

  // The target interface is told of an endpoint reset, and of no fabric reset
  int fab_since_ep_reset = 0;
  int fab_since_own_reset = 0;

  always @(negedge ep_rst_raw_n) fab_since_ep_reset = 0;
  always @(negedge fab_rst_raw_n) fab_since_own_reset = 0;

  always @(posedge fab_clk) begin
    fab_since_ep_reset  = ep_rst_raw_n ? fab_since_ep_reset + 1 : 0;
    fab_since_own_reset = fab_rst_raw_n ? fab_since_own_reset + 1 : 0;
    if ($time > 30_000 && ep_reset_edges > SyncEdges
        && (tgt_fab_rsp.aw_ready || tgt_fab_rsp.ar_ready || tgt_fab_rsp.w_ready))
      fail("target port ready in the endpoint reset");
    if ($time > 30_000 && ep_reset_edges > SyncEdges && fab_since_own_reset > 2 * SyncEdges
        && !u_tgt_cdc.slv_far_reset_o)
      fail("endpoint reset not flagged to the target interface");
    if (fab_since_ep_reset > 200 && fab_since_own_reset > 50 && u_tgt_cdc.slv_far_reset_o)
      fail("endpoint reset flagged to the target interface long after it ended");
  end

  always @(posedge ep_clk) begin
    if ($time > 30_000 && !ep_rst_n && (ini_ep_rsp.aw_ready || ini_ep_rsp.ar_ready || ini_ep_rsp.w_ready))
      fail("initiator port ready in its own reset");
    if ($time > 30_000 && !ep_rst_n && (tgt_ep_req.aw_valid || tgt_ep_req.ar_valid || tgt_ep_req.w_valid))
      fail("target port valid in its own reset");
  end

  // NO HANDSHAKE WHILE THE OTHER SIDE IS IN RESET
  // From the first edge of a reset of the other side until its release, no port takes a
  // request and the initiator fabric side takes no response. The target slave sees no new
  // request, though one offered before the reset may still be taken.
  logic ep_aw_shown;
  logic ep_ar_shown;

  always @(posedge ep_clk) begin
    ep_aw_shown <= tgt_ep_req.aw_valid && !tgt_ep_rsp.aw_ready;
    ep_ar_shown <= tgt_ep_req.ar_valid && !tgt_ep_rsp.ar_ready;
  end

  int ep_quiet_edges = 0;   // endpoint edges checked in a fabric reset
  int fab_quiet_edges = 0;  // fabric edges checked in an endpoint reset

  always @(posedge ep_clk) if (!fab_rst_raw_n) ep_quiet_edges++;
  always @(posedge fab_clk) if (!ep_rst_raw_n) fab_quiet_edges++;

  // verilog_format: off
  a_ini_port_quiet :
  assert property (@(posedge ep_clk) disable iff (!ep_rst_n) !fab_rst_raw_n |->
      !(ini_ep_req.aw_valid && ini_ep_rsp.aw_ready) && !(ini_ep_req.w_valid && ini_ep_rsp.w_ready)
      && !(ini_ep_req.ar_valid && ini_ep_rsp.ar_ready))
  else fail("initiator port took a request in the fabric reset");
  a_wide_port_quiet :
  assert property (@(posedge ep_clk) disable iff (!ep_rst_n) !fab_rst_raw_n |->
      !(wide_ep_req.aw_valid && wide_ep_rsp.aw_ready) && !(wide_ep_req.w_valid && wide_ep_rsp.w_ready)
      && !(wide_ep_req.ar_valid && wide_ep_rsp.ar_ready)
      && !(wide_mid_req.aw_valid && wide_mid_rsp.aw_ready) && !(wide_mid_req.w_valid && wide_mid_rsp.w_ready)
      && !(wide_mid_req.ar_valid && wide_mid_rsp.ar_ready))
  else fail("wide initiator port took a request in the fabric reset");
  a_tgt_slave_no_new_request :
  assert property (@(posedge ep_clk) disable iff (!ep_rst_n) !fab_rst_raw_n |->
      !(tgt_ep_req.aw_valid && tgt_ep_rsp.aw_ready && !ep_aw_shown)
      && !(tgt_ep_req.ar_valid && tgt_ep_rsp.ar_ready && !ep_ar_shown))
  else fail("target slave took a new request in the fabric reset");
  a_tgt_port_quiet :
  assert property (@(posedge fab_clk) disable iff (!fab_rst_n) !ep_rst_raw_n |->
      !(tgt_fab_req.aw_valid && tgt_fab_rsp.aw_ready) && !(tgt_fab_req.w_valid && tgt_fab_rsp.w_ready)
      && !(tgt_fab_req.ar_valid && tgt_fab_rsp.ar_ready))
  else fail("target port took a request in the endpoint reset");
  a_ini_fabric_no_response :
  assert property (@(posedge fab_clk) disable iff (!fab_rst_n) !ep_rst_raw_n |->
      !(ini_fab_rsp.b_valid && ini_fab_req.b_ready) && !(ini_fab_rsp.r_valid && ini_fab_req.r_ready)
      && !(wide_fab_rsp.b_valid && wide_fab_req.b_ready) && !(wide_fab_rsp.r_valid && wide_fab_req.r_ready))
  else fail("initiator fabric side took a response in the endpoint reset");
  // verilog_format: on

  // RESET GENERATORS
  bit resets_on = 1'b0;
  int ep_resets = 0;
  int fabric_resets = 0;

  // Each reset starts at a random phase of the other clock
  task automatic pulse(bit endpoint);
    int period = endpoint ? EpPeriod : FabricPeriod;
    int other_period = endpoint ? FabricPeriod : EpPeriod;
    int length;
    case ($urandom_range(2))
      0: length = 1 + $urandom_range(period - 1);
      1: length = period * (1 + $urandom_range(6));
      default: length = period * (10 + $urandom_range(200));
    endcase
    if (endpoint) @(posedge fab_clk);
    else @(posedge ep_clk);
    #(1 + $urandom_range(other_period - 2));
    if (endpoint) begin
      ep_rst_raw_n = 1'b0;
      ep_resets++;
      #(length);
      ep_rst_raw_n = 1'b1;
    end else begin
      fab_rst_raw_n = 1'b0;
      fabric_resets++;
      #(length);
      fab_rst_raw_n = 1'b1;
    end
  endtask

  initial begin
    tb_axi_util_pkg::seed_process("endpoint resets");
    wait (resets_on);
    while (resets_on) begin
      #($urandom_range(3000 * EpPeriod) + 17);
      if (resets_on) pulse(1'b1);
    end
  end

  initial begin
    tb_axi_util_pkg::seed_process("fabric resets");
    wait (resets_on);
    while (resets_on) begin
      #($urandom_range(3000 * FabricPeriod) + 23);
      if (resets_on) pulse(1'b0);
    end
  end

  // SEQUENCE
  initial begin
    tb_axi_util_pkg::seed_process("sequence");
    #(1);
    ep_rst_raw_n  = 1'b0;
    fab_rst_raw_n = 1'b0;
    #(20_000);
    ep_rst_raw_n = 1'b1;
    #($urandom_range(5000));
    fab_rst_raw_n = 1'b1;

    #(2_000_000);
    resets_on = 1'b1;
    #(TrafficTime);
    resets_on = 1'b0;
    wait (ep_rst_raw_n && fab_rst_raw_n);

    // Quiet end: the last transactions must all complete
    #(5_000_000);
    u_ini_master.generate_on = 1'b0;
    u_tgt_master.generate_on = 1'b0;
    u_wide_master.generate_on = 1'b0;
    wait (u_ini_master.open_txns.size() == 0 && u_tgt_master.open_txns.size() == 0
          && u_wide_master.open_txns.size() == 0);
    #(200 * FabricPeriod);
    if (ini_slave_open != 0 || tgt_slave_open != 0 || wide_slave_open != 0)
      fail("slaves still hold open requests");

    errors += ini_master_errors + ini_slave_errors + tgt_master_errors + tgt_slave_errors
        + wide_master_errors + wide_slave_errors;
    $display("tb_axi_cdc: %0d endpoint and %0d fabric resets", ep_resets, fabric_resets);
    $display("tb_axi_cdc: %0d endpoint edges in a fabric reset, %0d fabric edges in an endpoint reset",
             ep_quiet_edges, fab_quiet_edges);
    $display("tb_axi_cdc: initiator %0d completed, %0d with SLVERR, %0d given up by a reset",
             ini_completed, u_ini_master.slverr, u_ini_master.abandoned);
    $display("tb_axi_cdc: target %0d completed, %0d given up, %0d drain checks, %0d first-cycle accepts",
             tgt_completed, u_tgt_master.abandoned, drain_checks, first_accepts);
    $display("tb_axi_cdc: target %0d writes of 9 to 64 beats", u_tgt_master.long_writes);
    $display("tb_axi_cdc: wide initiator %0d completed, %0d with SLVERR, %0d pieces of cut bursts",
             wide_completed, u_wide_master.slverr, cut_pieces);
    $display("tb_axi_cdc: wide initiator %0d failed exclusive writes, %0d edges with one offered in a fabric reset",
             u_wide_master.cut_locks, cut_locks_in_reset);
    if (ep_resets < 20 || fabric_resets < 20) fail("too few resets");
    if (ini_completed < 5000 || tgt_completed < 5000) fail("too few transactions");
    if (u_ini_master.slverr == 0) fail("no transaction was completed with SLVERR by a fabric reset");
    if (drain_checks < 5) fail("too few requests after a fabric reset");
    if (u_tgt_master.long_writes < 100) fail("too few target writes longer than the W FIFO");
    if (wide_completed < 2000) fail("too few wide transactions");
    if (cut_pieces == 0) fail("no burst was cut between its pieces by a fabric reset");
    if (u_wide_master.cut_locks < 50) fail("too few failed exclusive writes");
    if (cut_locks_in_reset == 0) fail("no failed exclusive write was offered in a fabric reset");
    if (first_accepts < 10) fail("too few requests in the first cycle after a reset");
    if (ep_quiet_edges < 100 || fab_quiet_edges < 100) fail("too few edges checked in a reset of the other side");
    if (errors == 0) $display("PASS tb_axi_cdc");
    $finish;
  end

  initial begin
    #(WatchdogTime);
    $fatal(1, "tb_axi_cdc: watchdog expired at %0t", $time);
  end

endmodule
