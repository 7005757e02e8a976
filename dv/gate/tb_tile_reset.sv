// Reset check of the tile netlist: from unknown register values, every control output is known after reset.
module tb_tile_reset;
  timeunit 1ns; timeprecision 1ps;

  import tmw_pkg::*;
  import tmw_axi_pkg::*;

  localparam int Tile = 0;
  localparam int ResetCycles = 4;
  localparam int EndpointResetCycles = 6;
  localparam int IdleCycles = 300;
  localparam int SecondResetCycles = 5;
  localparam int AfterCycles = 200;

  // CLOCKS, RESETS, DUT
  // Both resets fall at time 0, so that the asynchronous resets act before
  // the first edges. The endpoint clock is unrelated to the fabric clock.
  logic clk = 1'b0;
  logic ep_clk = 1'b0;
  logic rst_n = 1'b1;
  logic ep_rst_n = 1'b1;
  int   cycle = 0;
  int   errors = 0;
  bit   checking = 1'b0;

  always #5 clk = ~clk;
  always #3.7 ep_clk = ~ep_clk;

  ini64_req_t        ini64_req;
  ini64_rsp_t        ini64_rsp;
  ini128_req_t       ini128_req;
  ini128_rsp_t       ini128_rsp;
  ini256_req_t       ini256_req;
  ini256_rsp_t       ini256_rsp;
  tgt64_req_t        tgt64_req;
  tgt64_rsp_t        tgt64_rsp;
  tgt128_req_t       tgt128_req;
  tgt128_rsp_t       tgt128_rsp;
  tgt256_req_t       tgt256_req;
  tgt256_rsp_t       tgt256_rsp;
  flit_bus_t         local_in;
  logic [NumVcs-1:0] local_in_credit;
  flit_bus_t         local_out;
  logic [NumVcs-1:0] local_out_credit;
  dr_set_t           dr;
  logic              local_dead;
  ni_ctrl_t          ctrl;
  logic              restore;
  ni_events_t        ini_events;
  ni_events_t        tgt_events;

  tmw_tile #(
    .Cfg (TmwCfgDefault),
    .Tile(tile_t'(Tile))
  ) dut (
    .clk_i             (clk),
    .rst_ni            (rst_n),
    .instance_id_i     ('0),
    .ep_clk_i          (ep_clk),
    .ep_rst_ni         (ep_rst_n),
    .ini64_req_i       (ini64_req),
    .ini64_rsp_o       (ini64_rsp),
    .ini128_req_i      (ini128_req),
    .ini128_rsp_o      (ini128_rsp),
    .ini256_req_i      (ini256_req),
    .ini256_rsp_o      (ini256_rsp),
    .tgt64_req_o       (tgt64_req),
    .tgt64_rsp_i       (tgt64_rsp),
    .tgt128_req_o      (tgt128_req),
    .tgt128_rsp_i      (tgt128_rsp),
    .tgt256_req_o      (tgt256_req),
    .tgt256_rsp_i      (tgt256_rsp),
    .local_in_o        (local_in),
    .local_in_credit_i (local_in_credit),
    .local_out_i       (local_out),
    .local_out_credit_o(local_out_credit),
    .dr_i              (dr),
    .local_dead_i      (local_dead),
    .ini_ctrl_i        (ctrl),
    .tgt_ctrl_i        (ctrl),
    .restore_i         (restore),
    .ini_events_o      (ini_events),
    .tgt_events_o      (tgt_events)
  );

  // IDLE INPUTS
  // The endpoints and the router are idle, and the control inputs hold the
  // reset values of the register block.
  initial begin
    ini64_req = '0;
    ini128_req = '0;
    ini256_req = '0;
    tgt64_rsp = '0;
    tgt128_rsp = '0;
    tgt256_rsp = '0;
    local_in_credit = '0;
    local_out = '0;
    dr = '0;
    local_dead = 1'b0;
    restore = 1'b0;
    ctrl = '0;
    ctrl.timeout = TmwCfgDefault.limits.ni_timeout;
    ctrl.allowance = TmwCfgDefault.limits.answer_allowance;
    for (int q = 0; q < AxQosLevels; q++) ctrl.qos_map[q] = QosW'(q / (AxQosLevels / NumQos));
    ctrl.bucket_rate = TmwCfgDefault.limits.bucket_rate;
    ctrl.bucket_depth = TmwCfgDefault.limits.bucket_depth;
    ctrl.rd_limit = TmwCfgDefault.limits.rd_outstanding;
    ctrl.wr_limit = TmwCfgDefault.limits.wr_outstanding;
  end

  // OUTPUT CHECKS
  // Control outputs are the handshake bits, the local control word, the
  // credits and the event flags. Payloads carry data and are read only
  // beside their valid bit.
  function automatic void report_unknown(string name);
    errors++;
    if (errors <= 20) $display("ERROR: cycle %0d: %s holds an unknown value", cycle, name);
  endfunction

  // Every field of the events but the sequence number and address is a flag
  function automatic void check_events(string name, ni_events_t events);
    ni_events_t flags;
    flags = events;
    flags.seq = '0;
    flags.addr = '0;
    if ($isunknown(flags)) report_unknown({name, " flags"});
    else if (flags != '0 && $isunknown({events.seq, events.addr})) begin
      report_unknown({name, " seq or addr beside an event"});
    end
  endfunction

  function automatic void check_fabric();
    if ($isunknown(local_in.ctrl)) report_unknown("local_in_o.ctrl");
    if (local_in.ctrl.valid === 1'b1 && $isunknown(local_in.flit)) begin
      report_unknown("local_in_o.flit beside a valid control word");
    end
    if ($isunknown(local_out_credit)) report_unknown("local_out_credit_o");
    check_events("ini_events_o", ini_events);
    check_events("tgt_events_o", tgt_events);
  endfunction

`define TMW_CHECK_RSP(rsp, name) \
    if ($isunknown({rsp.aw_ready, rsp.w_ready, rsp.b_valid, rsp.ar_ready, rsp.r_valid})) \
      report_unknown({name, " handshake"}); \
    if (rsp.b_valid === 1'b1 && $isunknown(rsp.b)) report_unknown({name, ".b beside b_valid"}); \
    if (rsp.r_valid === 1'b1 && $isunknown(rsp.r)) report_unknown({name, ".r beside r_valid"});

`define TMW_CHECK_REQ(req, name) \
    if ($isunknown({req.aw_valid, req.w_valid, req.b_ready, req.ar_valid, req.r_ready})) \
      report_unknown({name, " handshake"}); \
    if (req.aw_valid === 1'b1 && $isunknown(req.aw)) report_unknown({name, ".aw beside aw_valid"}); \
    if (req.w_valid === 1'b1 && $isunknown(req.w)) report_unknown({name, ".w beside w_valid"}); \
    if (req.ar_valid === 1'b1 && $isunknown(req.ar)) report_unknown({name, ".ar beside ar_valid"});

  function automatic void check_endpoint();
    `TMW_CHECK_RSP(ini64_rsp, "ini64_rsp_o")
    `TMW_CHECK_RSP(ini128_rsp, "ini128_rsp_o")
    `TMW_CHECK_RSP(ini256_rsp, "ini256_rsp_o")
    `TMW_CHECK_REQ(tgt64_req, "tgt64_req_o")
    `TMW_CHECK_REQ(tgt128_req, "tgt128_req_o")
    `TMW_CHECK_REQ(tgt256_req, "tgt256_req_o")
  endfunction

`undef TMW_CHECK_RSP
`undef TMW_CHECK_REQ

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (checking) check_fabric();
  end

  always @(posedge ep_clk) begin
    if (checking) check_endpoint();
  end

  // SEQUENCE
  // The fabric reset is released first and the endpoint reset a little
  // later, as at power-up. A second endpoint reset comes while the fabric
  // runs.
  initial begin
    rst_n = 1'b0;
    ep_rst_n = 1'b0;
    fork
      begin
        repeat (ResetCycles) @(negedge clk);
        rst_n = 1'b1;
      end
      begin
        repeat (EndpointResetCycles) @(negedge ep_clk);
        ep_rst_n = 1'b1;
      end
    join
    #1 check_fabric();
    check_endpoint();
    checking = 1'b1;
    repeat (IdleCycles) @(negedge clk);

    ep_rst_n = 1'b0;
    repeat (SecondResetCycles) @(negedge ep_clk);
    ep_rst_n = 1'b1;
    repeat (AfterCycles) @(negedge clk);

    checking = 1'b0;
    if (errors != 0) $fatal(1, "tb_tile_reset: %0d errors", errors);
    $display("PASS tb_tile_reset (%0d fabric cycles checked)", IdleCycles + AfterCycles);
    $finish;
  end

endmodule
