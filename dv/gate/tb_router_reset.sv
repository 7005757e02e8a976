// Reset check of the router netlist: from unknown register values, every control output is known after reset.
module tb_router_reset;
  timeunit 1ns; timeprecision 1ps;

  import tmw_pkg::*;
  import tb_link_pkg::*;

  localparam int Tile = 0;
  localparam int ResetCycles = 4;
  localparam int LiveCycles = 200;
  localparam int SilentCycles = 200;

  // CLOCK, RESET, DUT
  // The reset falls at time 0, so that the asynchronous reset acts before
  // the first edge. Every register of the netlist starts unknown.
  logic clk = 1'b0;
  logic rst_n = 1'b1;
  int   cycle = 0;
  int   errors = 0;
  bit   checking = 1'b0;
  bit   silent = 1'b0;

  always #5 clk = ~clk;

  link_fwd_t      [NumDirs-1:0] fwd_in;
  link_fwd_t      [NumDirs-1:0] fwd_out;
  link_bwd_t      [NumDirs-1:0] bwd_in;
  link_bwd_t      [NumDirs-1:0] bwd_out;
  link_mirror_t   [NumDirs-1:0] mirror_in;
  link_mirror_t   [NumDirs-1:0] mirror_out;
  flit_bus_t                    local_in;
  logic           [ NumVcs-1:0] local_in_credit;
  flit_bus_t                    local_out;
  logic           [ NumVcs-1:0] local_out_credit;
  dr_set_t                      dr;
  logic                         local_dead;
  logic           [NumDirs-1:0] vcs_empty;
  logic           [NumDirs-1:0] neighbor_vcs_empty;
  router_ctrl_t                 ctrl;
  router_status_t               status;
  router_events_t               events;

  tmw_router #(
    .Cfg (TmwCfgDefault),
    .Tile(tile_t'(Tile))
  ) dut (
    .clk_i             (clk),
    .rst_ni            (rst_n),
    .fwd_i             (fwd_in),
    .fwd_o             (fwd_out),
    .bwd_i             (bwd_in),
    .bwd_o             (bwd_out),
    .mirror_i          (mirror_in),
    .mirror_o          (mirror_out),
    .local_in_i        (local_in),
    .local_in_credit_o (local_in_credit),
    .local_out_o       (local_out),
    .local_out_credit_i(local_out_credit),
    .dr_o              (dr),
    .local_dead_o      (local_dead),
    .vcs_empty_o       (vcs_empty),
    .neighbor_vcs_empty_i(neighbor_vcs_empty),
    .ctrl_i            (ctrl),
    .status_o          (status),
    .events_o          (events)
  );

  // NEIGHBOURS
  // Live neighbours send idle words with toggling heartbeats, from reset on.
  // Silent ones and the mesh edge send all-zero words.
  bit heartbeat = 1'b0;

  function automatic void drive_neighbours();
    link_ctrl_t   word;
    link_credit_t credit;

    for (int d = 0; d < NumDirs; d++) begin
      if (next_tile(Tile, d) < 0 || silent) begin
        fwd_in[d] = '0;
        bwd_in[d] = '0;
        mirror_in[d] = '0;
      end else begin
        word = '0;
        word.heartbeat = heartbeat;
        credit = '0;
        credit.heartbeat = heartbeat;
        fwd_in[d] = encode_fwd(word, '0);
        bwd_in[d] = encode_credit(credit);
        mirror_in[d] = encode_mirror(edge_set(next_tile(Tile, d)));
      end
    end
    heartbeat = ~heartbeat;
  endfunction

  always @(negedge clk) drive_neighbours();

  initial begin
    drive_neighbours();
    local_in = '0;
    local_out_credit = '0;
    neighbor_vcs_empty = '1;
    ctrl = '0;
    ctrl.ue_threshold = TmwCfgDefault.limits.ue_threshold;
    ctrl.hb_timeout = TmwCfgDefault.limits.hb_timeout;
    ctrl.age_threshold = TmwCfgDefault.limits.age_threshold;
  end

  // OUTPUT CHECK
  // Control outputs are every output but the flit fields, which carry data
  // and are read only beside a valid control word.
  function automatic void check_known();
    for (int d = 0; d < NumDirs; d++) begin
      if ($isunknown(fwd_out[d].ctrl)) report_unknown($sformatf("fwd_o[%0d].ctrl", d));
      if ($isunknown(bwd_out[d])) report_unknown($sformatf("bwd_o[%0d]", d));
      if ($isunknown(mirror_out[d])) report_unknown($sformatf("mirror_o[%0d]", d));
    end
    if ($isunknown(local_in_credit)) report_unknown("local_in_credit_o");
    if ($isunknown(local_out.ctrl)) report_unknown("local_out_o.ctrl");
    if (local_out.ctrl.valid === 1'b1 && $isunknown(local_out.flit)) begin
      report_unknown("local_out_o.flit beside a valid control word");
    end
    if ($isunknown(dr)) report_unknown("dr_o");
    if ($isunknown(local_dead)) report_unknown("local_dead_o");
    if ($isunknown(vcs_empty)) report_unknown("vcs_empty_o");
    if ($isunknown(status)) report_unknown("status_o");
    if ($isunknown(events)) report_unknown("events_o");
  endfunction

  function automatic void report_unknown(string name);
    errors++;
    if (errors <= 20) $display("ERROR: cycle %0d: %s holds an unknown value", cycle, name);
  endfunction

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (checking) check_known();
  end

  // SEQUENCE
  initial begin
    rst_n = 1'b0;
    repeat (ResetCycles) @(negedge clk);
    rst_n = 1'b1;
    #1 check_known();
    checking = 1'b1;
    repeat (LiveCycles) @(negedge clk);

    if (status.dead != '0) begin
      errors++;
      $display("ERROR: a port is dead with live neighbours (dead %b)", status.dead);
    end
    if (vcs_empty !== '1) begin
      errors++;
      $display("ERROR: ports of the idle router not empty (vcs_empty_o %b)", vcs_empty);
    end

    // Silence the neighbours, so that the live ports die by heartbeat timeout
    // and the fault manager runs under the same check.
    silent = 1'b1;
    repeat (SilentCycles) @(negedge clk);
    for (int d = 0; d < NumDirs; d++) begin
      if (next_tile(Tile, d) >= 0 && status.dead[d] !== 1'b1) begin
        errors++;
        $display("ERROR: port %s still live %0d cycles after its neighbour fell silent",
                 dir_name(d), SilentCycles);
      end
    end

    checking = 1'b0;
    if (errors != 0) $fatal(1, "tb_router_reset: %0d errors", errors);
    $display("PASS tb_router_reset (%0d cycles checked)", LiveCycles + SilentCycles);
    $finish;
  end

endmodule
