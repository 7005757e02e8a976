// Reset check of the mesh netlist: from unknown register values, every control output is known after reset.
module tb_mesh_reset #(
  parameter int MeshCols = tmw_pkg::MeshX,
  parameter int MeshRows = tmw_pkg::MeshY
);
  timeunit 1ns; timeprecision 1ps;

  import tmw_pkg::*;

  localparam int Tiles = MeshCols * MeshRows;
  localparam int ResetCycles = 4;
  localparam int CheckCycles = 300;

  // CLOCK, RESET, DUT
  // The reset falls at time 0, so that the asynchronous reset acts before
  // the first edge. Every register of the netlist starts unknown.
  logic clk = 1'b0;
  logic rst_n = 1'b1;
  int   cycle = 0;
  int   errors = 0;
  bit   checking = 1'b0;

  always #5 clk = ~clk;

  flit_bus_t      [Tiles-1:0]             local_in;
  logic           [Tiles-1:0][NumVcs-1:0] local_in_credit;
  flit_bus_t      [Tiles-1:0]             local_out;
  logic           [Tiles-1:0][NumVcs-1:0] local_out_credit;
  dr_set_t        [Tiles-1:0]             dr;
  logic           [Tiles-1:0]             local_dead;
  router_ctrl_t   [Tiles-1:0]             ctrl;
  router_status_t [Tiles-1:0]             status;
  router_events_t [Tiles-1:0]             events;

  tmw_mesh #(
    .Cfg     (TmwCfgDefault),
    .MeshCols(MeshCols),
    .MeshRows(MeshRows)
  ) dut (
    .clk_i             (clk),
    .rst_ni            (rst_n),
    .local_in_i        (local_in),
    .local_in_credit_o (local_in_credit),
    .local_out_o       (local_out),
    .local_out_credit_i(local_out_credit),
    .dr_o              (dr),
    .local_dead_o      (local_dead),
    .ctrl_i            (ctrl),
    .status_o          (status),
    .events_o          (events)
  );

  // IDLE TILES
  initial begin
    local_in = '0;
    local_out_credit = '0;
    for (int t = 0; t < Tiles; t++) begin
      ctrl[t] = '0;
      ctrl[t].ue_threshold = TmwCfgDefault.limits.ue_threshold;
      ctrl[t].hb_timeout = TmwCfgDefault.limits.hb_timeout;
      ctrl[t].age_threshold = TmwCfgDefault.limits.age_threshold;
    end
  end

  // Hops to the edge of this mesh from local port t, in the order N, E, S, W
  function automatic dr_set_t edge_hops(int t);
    int x = t % MeshCols;
    int y = t / MeshCols;
    dr_set_t hops;
    hops[0] = dr_t'(MeshRows - 1 - y);
    hops[1] = dr_t'(MeshCols - 1 - x);
    hops[2] = dr_t'(y);
    hops[3] = dr_t'(x);
    return hops;
  endfunction

  // OUTPUT CHECK
  // Control outputs are every output but the flit field of the local output,
  // which carries data and is read only beside a valid control word.
  function automatic void check_known();
    for (int t = 0; t < Tiles; t++) begin
      if ($isunknown(local_in_credit[t])) report_unknown(t, "local_in_credit_o");
      if ($isunknown(local_out[t].ctrl)) report_unknown(t, "local_out_o.ctrl");
      if (local_out[t].ctrl.valid === 1'b1 && $isunknown(local_out[t].flit)) begin
        report_unknown(t, "local_out_o.flit beside a valid control word");
      end
      if ($isunknown(dr[t])) report_unknown(t, "dr_o");
      if ($isunknown(local_dead[t])) report_unknown(t, "local_dead_o");
      if ($isunknown(status[t])) report_unknown(t, "status_o");
      if ($isunknown(events[t])) report_unknown(t, "events_o");
    end
  endfunction

  function automatic void report_unknown(int tile, string name);
    errors++;
    if (errors <= 20) begin
      $display("ERROR: cycle %0d: port %0d %s holds an unknown value", cycle, tile, name);
    end
  endfunction

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (checking) check_known();
  end

  // SEQUENCE
  // With no fault and no traffic, every link stays live on the heartbeats of
  // the routers alone, and the domain registers keep their reset values.
  initial begin
    rst_n = 1'b0;
    repeat (ResetCycles) @(negedge clk);
    rst_n = 1'b1;
    #1 check_known();
    checking = 1'b1;
    repeat (CheckCycles) @(negedge clk);
    checking = 1'b0;

    for (int t = 0; t < Tiles; t++) begin
      if (status[t].dead !== '0 || status[t].router_dead !== 1'b0 || local_dead[t] !== 1'b0) begin
        errors++;
        $display("ERROR: port %0d reports a dead port without a fault (dead %b)", t, status[t].dead);
      end
      if (dr[t] !== edge_hops(t)) begin
        errors++;
        $display("ERROR: port %0d domain registers %h, expected %h", t, dr[t], edge_hops(t));
      end
    end

    if (errors != 0) $fatal(1, "tb_mesh_reset: %0d errors", errors);
    $display("PASS tb_mesh_reset (%0dx%0d, %0d cycles checked)", MeshCols, MeshRows, CheckCycles);
    $finish;
  end

endmodule
