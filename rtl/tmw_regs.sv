// APB4 register block of the fabric: control, kill and restore, router status, NI settings.
module tmw_regs
  import tmw_pkg::*;
  import tmw_regs_pkg::*;
#(
  parameter tmw_pkg::tmw_cfg_t Cfg = tmw_pkg::TmwCfgDefault
) (
  input  logic                          clk_i,
  input  logic                          rst_ni,
  input  logic           [   InstW-1:0] instance_id_i,
  input  logic                          psel_i,
  input  logic                          penable_i,
  input  logic                          pwrite_i,
  input  logic           [        15:0] paddr_i,
  input  logic           [        31:0] pwdata_i,
  input  logic           [         3:0] pstrb_i,
  /* verilator lint_off UNUSEDSIGNAL */
  input  logic           [         2:0] pprot_i,          // every attribute is accepted
  /* verilator lint_on UNUSEDSIGNAL */
  output logic           [        31:0] prdata_o,
  output logic                          pready_o,
  output logic                          pslverr_o,
  output router_ctrl_t   [NumTiles-1:0] router_ctrl_o,
  input  router_status_t [NumTiles-1:0] router_status_i,
  input  router_events_t [NumTiles-1:0] router_events_i,
  output ni_ctrl_t       [NumTiles-1:0] ni_ctrl_o,
  output logic                          restore_o,
  input  ni_events_t     [NumTiles-1:0] ini_events_i,
  input  ni_events_t     [NumTiles-1:0] tgt_events_i,
  output logic                          irq_fault_o,
  output logic                          irq_corr_o
);

  // MESH CONSTANTS
  localparam int unsigned NumLinksH = MeshY * (MeshX - 1);  // (x,y) to (x+1,y), bit y*(MeshX-1)+x
  localparam int unsigned NumLinksV = (MeshY - 1) * MeshX;  // (x,y) to (x,y+1), bit y*MeshX+x

  // Restores are spaced by the longest config flight: four cycles a hop over
  // the longest line of the mesh, and one hop more for the pulse register and
  // a bypass grant taken one cycle late.
  localparam int unsigned HopCycles = 4;
  localparam int unsigned MaxLine = (Cfg.mesh_x > Cfg.mesh_y) ? Cfg.mesh_x : Cfg.mesh_y;
  localparam int unsigned RestoreBusyCycles = HopCycles * (MaxLine - 1) + HopCycles;
  localparam int unsigned BusyW = $clog2(RestoreBusyCycles + 1);

  if (Cfg.mesh_x != MeshX || Cfg.mesh_y != MeshY || NumTiles > MaxUnits
      || NumLinksH > ApbDataW || NumLinksV > ApbDataW) begin : g_bad_cfg
    $error("register block supports the %0dx%0d mesh of the package only", MeshX, MeshY);
  end
  if (Cfg.limits.answer_allowance >= Cfg.limits.ni_timeout) begin : g_bad_allowance
    $error("the answer allowance must be below the lifetime");
  end

  // The lifetime and the allowance are the fabric's, so the per-tile copy
  // leaves them at zero and the outputs take them from LIFETIME
  function automatic ni_ctrl_t ni_reset();
    ni_ctrl_t value;
    value.timeout = '0;
    value.allowance = '0;
    value.force_critical = 1'b0;
    // AxQOS 0-3 to level 0 up to AxQOS 12-15 to level 3
    for (int q = 0; q < AxQosLevels; q++) value.qos_map[q] = QosW'(q / (AxQosLevels / NumQos));
    value.bucket_rate = Cfg.limits.bucket_rate;
    value.bucket_depth = Cfg.limits.bucket_depth;
    value.rd_limit = Cfg.limits.rd_outstanding;
    value.wr_limit = Cfg.limits.wr_outstanding;
    return value;
  endfunction

  localparam ni_ctrl_t NiReset = ni_reset();

  // APB SETUP PHASE
  // The address is decoded and read data is taken in the setup phase, so
  // the access phase completes in its first cycle from registers alone. An
  // access phase whose setup fell in the reset synchronizer's cycles is taken
  // as a late setup and answered one cycle later.
  logic                     setup;
  logic    [    BlockW-1:0] block;
  offset_t                  offset;
  logic                     aligned;
  logic                     unit_hit;
  logic    [UnitIndexW-1:0] unit_index;
  logic    [  UnitRegW-1:0] unit_reg;
  logic                     hit;
  word_t                    read_word;
  logic                     err_hit;
  word_t                    err_data;

  assign block = paddr_i[ApbAddrW-1-:BlockW];
  assign offset = paddr_i[ApbAddrW-BlockW-1:2];
  assign aligned = paddr_i[1:0] == 2'b00;
  assign unit_index = offset[UnitRegW+:UnitIndexW];
  assign unit_reg = offset[UnitRegW-1:0];
  assign unit_hit = offset[OffsetW-1:UnitRegW+UnitIndexW] == '0 && int'(unit_index) < NumTiles;

  // ACCESS PHASE STATE
  logic                           access_q;
  logic                           write_q;
  logic                           hit_q;
  word_addr_t                     addr_q;
  word_t                          wdata_q;
  strb_t                          strb_q;
  word_t                          rdata_q;
  logic                           restore_req_q;
  logic                           lifetime_bad_q;
  logic                           err_write_q;
  // The error manager takes its strobe from a copy of strb_q, so that the
  // sums of its totals do not wait for the buffer tree of every strobe merge
  // of the block. Without dont_touch synthesis joins the two equal registers.
  (* dont_touch = "true" *) strb_t err_strb_q;

  assign setup = psel_i && (!penable_i || !access_q);

  // REGISTERS
  logic           [          7:0] ue_threshold_q;
  logic           [          7:0] hb_timeout_q;
  logic           [          7:0] age_threshold_q;
  logic           [ TimeoutW-1:0] lifetime_q;
  logic           [ TimeoutW-1:0] allowance_q;
  logic           [NumLinksH-1:0] kill_h_q;
  logic           [NumLinksV-1:0] kill_v_q;
  logic           [ NumTiles-1:0] kill_router_q;
  // Only the per-tile fields of ni_q are read
  /* verilator lint_off UNUSEDSIGNAL */
  ni_ctrl_t       [ NumTiles-1:0] ni_q;
  /* verilator lint_on UNUSEDSIGNAL */
  router_status_t [ NumTiles-1:0] status_q;
  logic                           restore_q;
  logic                           restore_wait_q;   // START taken, the pulse waits for drains
  logic                           restore_ready_q;  // every link a restore revives is empty
  logic           [    BusyW-1:0] busy_count_q;
  logic                           busy;

  assign busy = restore_wait_q || busy_count_q != '0;

  // LIFETIME CHECK
  // The write is judged in its setup phase, on the value it would leave
  word_t lifetime_word;
  /* verilator lint_off UNUSEDSIGNAL */
  word_t lifetime_next;  // only its two fields are compared
  /* verilator lint_on UNUSEDSIGNAL */
  logic  lifetime_legal;

  always_comb begin
    lifetime_word = '0;
    lifetime_word[LifetimeLsb+:TimeoutW] = lifetime_q;
    lifetime_word[AllowanceLsb+:TimeoutW] = allowance_q;
  end

  assign lifetime_next = apply_strobe(lifetime_word, pwdata_i, pstrb_i);
  assign lifetime_legal =
      lifetime_next[AllowanceLsb+:TimeoutW] < lifetime_next[LifetimeLsb+:TimeoutW];

  // READ MUX
  function automatic word_t router_word(router_status_t status, logic [UnitRegW-1:0] register);
    word_t word = '0;
    case (register)
      RegRouterStatus: begin
        word[3:0] = status.dead;
        word[4] = status.router_dead;
        word[5] = status.epoch;
        word[12:8] = status.vcs_empty;
      end
      RegRouterReason: begin
        for (int d = 0; d < NumDirs; d++) word[4*d+:3] = status.reason[d];
      end
      RegRouterDomain: begin
        for (int d = 0; d < NumDirs; d++) word[4*d+:DrW] = status.dr[d];
      end
      default: word = '0;
    endcase
    return word;
  endfunction

  // The lifetime fields of a tile are not in its registers
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic word_t ni_word(ni_ctrl_t ni, logic [UnitRegW-1:0] register);
    word_t word = '0;
    case (register)
      RegNiCtrl: word[16] = ni.force_critical;
      RegNiQosMap: word = ni.qos_map;
      RegNiBucket: word[15:0] = {ni.bucket_depth, ni.bucket_rate};
      RegNiLimits: begin
        word[5:0]  = ni.rd_limit;
        word[13:8] = ni.wr_limit;
      end
      default: word = '0;
    endcase
    return word;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  always_comb begin
    hit = 1'b0;
    read_word = '0;
    case (block)
      BlockGlobal: begin
        hit = 1'b1;
        case (offset)
          OffId: read_word = IdValue;
          OffVersion: read_word = {8'(Cfg.mesh_y), 8'(Cfg.mesh_x), VersionMajor, VersionMinor};
          OffInstance: read_word = word_t'(instance_id_i);
          OffFaultCtrl: read_word = {8'h00, age_threshold_q, hb_timeout_q, ue_threshold_q};
          OffRestore: read_word = word_t'({busy, 1'b0});
          OffLifetime: read_word = lifetime_word;
          OffLinkKillH: read_word = word_t'(kill_h_q);
          OffLinkKillV: read_word = word_t'(kill_v_q);
          OffRouterKill: read_word = word_t'(kill_router_q);
          default: hit = 1'b0;
        endcase
      end
      BlockRouter: begin
        hit = unit_hit && unit_reg inside {RegRouterStatus, RegRouterReason, RegRouterDomain};
        read_word = router_word(status_q[unit_index], unit_reg);
      end
      BlockNi: begin
        hit = unit_hit;
        read_word = ni_word(ni_q[unit_index], unit_reg);
      end
      BlockErr: begin
        hit = err_hit;
        read_word = err_data;
      end
      default: hit = 1'b0;
    endcase
    hit = hit && aligned;
    if (!hit) read_word = '0;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      access_q <= 1'b0;
      write_q <= 1'b0;
      hit_q <= 1'b0;
      addr_q <= '0;
      wdata_q <= '0;
      strb_q <= '0;
      err_strb_q <= '0;
      rdata_q <= '0;
      restore_req_q <= 1'b0;
      lifetime_bad_q <= 1'b0;
      err_write_q <= 1'b0;
    end else begin
      access_q <= setup;
      if (setup) begin
        write_q <= pwrite_i;
        hit_q <= hit;
        addr_q <= paddr_i[ApbAddrW-1:2];
        wdata_q <= pwdata_i;
        strb_q <= pstrb_i;
        err_strb_q <= pstrb_i;
        rdata_q <= pwrite_i ? '0 : read_word;
        restore_req_q <= pwrite_i && hit && block == BlockGlobal && offset == OffRestore
            && pstrb_i[0] && pwdata_i[0];
        lifetime_bad_q <= pwrite_i && hit && block == BlockGlobal && offset == OffLifetime
            && !lifetime_legal;
        err_write_q <= pwrite_i && hit && block == BlockErr;
      end
    end
  end

  // APB ACCESS PHASE
  // A restore is refused when BUSY is set in the access phase, and a
  // LIFETIME write whose allowance would not stay below its lifetime is
  // refused whatever the state. The response is PSLVERR and the write has
  // no effect.
  logic                     refuse;
  logic                     write;
  logic    [    BlockW-1:0] write_block;
  offset_t                  write_offset;
  logic    [UnitIndexW-1:0] write_index;
  logic    [  UnitRegW-1:0] write_reg;

  assign refuse = (restore_req_q && busy) || lifetime_bad_q;
  assign write = access_q && write_q && hit_q && !refuse;
  assign write_block = addr_q[WordAddrW-1-:BlockW];
  assign write_offset = addr_q[OffsetW-1:0];
  assign write_index = write_offset[UnitRegW+:UnitIndexW];
  assign write_reg = write_offset[UnitRegW-1:0];

  assign pready_o = access_q;
  assign pslverr_o = access_q && (!hit_q || refuse);
  assign prdata_o = rdata_q;

  // GLOBAL CONTROL
  logic  write_global;
  word_t merged;

  assign write_global = write && write_block == BlockGlobal;

  always_comb begin
    case (write_offset)
      OffFaultCtrl: merged = {8'h00, age_threshold_q, hb_timeout_q, ue_threshold_q};
      OffLifetime: merged = lifetime_word;
      OffLinkKillH: merged = word_t'(kill_h_q);
      OffLinkKillV: merged = word_t'(kill_v_q);
      default: merged = word_t'(kill_router_q);
    endcase
    merged = apply_strobe(merged, wdata_q, strb_q);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ue_threshold_q <= Cfg.limits.ue_threshold;
      hb_timeout_q <= Cfg.limits.hb_timeout;
      age_threshold_q <= Cfg.limits.age_threshold;
      lifetime_q <= Cfg.limits.ni_timeout;
      allowance_q <= Cfg.limits.answer_allowance;
      kill_h_q <= '0;
      kill_v_q <= '0;
      kill_router_q <= '0;
    end else if (write_global) begin
      case (write_offset)
        OffFaultCtrl: {age_threshold_q, hb_timeout_q, ue_threshold_q} <= merged[23:0];
        OffLifetime: begin
          lifetime_q <= merged[LifetimeLsb+:TimeoutW];
          allowance_q <= merged[AllowanceLsb+:TimeoutW];
        end
        OffLinkKillH: kill_h_q <= merged[NumLinksH-1:0];
        OffLinkKillV: kill_v_q <= merged[NumLinksV-1:0];
        OffRouterKill: kill_router_q <= merged[NumTiles-1:0];
        default: ;
      endcase
    end
  end

  // RESTORE
  // The pulse waits until both ends of every link that it revives hold no
  // flit, because a fault manager revives a port only then. A port is
  // revived when it is dead and no kill bit reaches it. The status is two
  // cycles old, and each fault manager checks its own flags again at the
  // pulse.
  logic                             restore_start;
  logic                             restore_go;
  logic [NumTiles-1:0][NumDirs-1:0] link_waits;

  for (genvar t = 0; t < NumTiles; t++) begin : g_drain
    for (genvar d = 0; d < NumDirs; d++) begin : g_port
      localparam int X = t % MeshX;
      localparam int Y = t / MeshX;
      localparam int NeighborX = (d == PortE) ? X + 1 : (d == PortW) ? X - 1 : X;
      localparam int NeighborY = (d == PortN) ? Y + 1 : (d == PortS) ? Y - 1 : Y;

      if (NeighborX < 0 || NeighborX >= MeshX || NeighborY < 0 || NeighborY >= MeshY) begin : g_edge
        assign link_waits[t][d] = 1'b0;
      end else begin : g_link
        localparam int Neighbor = NeighborY * MeshX + NeighborX;
        logic revives;

        assign revives = status_q[t].dead[d] && !router_ctrl_o[t].kill_router
            && !router_ctrl_o[t].kill_port[d] && !router_ctrl_o[t].neighbor_killed[d];
        assign link_waits[t][d] = revives && !(status_q[t].vcs_empty[d]
            && status_q[Neighbor].vcs_empty[(d+2)%NumDirs]);
      end
    end
  end

  assign restore_start = write && restore_req_q;
  assign restore_go = (restore_start || restore_wait_q) && restore_ready_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      restore_q <= 1'b0;
      restore_wait_q <= 1'b0;
      restore_ready_q <= 1'b1;
      busy_count_q <= '0;
    end else begin
      restore_q <= restore_go;
      restore_wait_q <= (restore_start || restore_wait_q) && !restore_ready_q;
      restore_ready_q <= link_waits == '0;
      if (restore_go) begin
        busy_count_q <= BusyW'(RestoreBusyCycles);
      end else if (busy_count_q != '0) begin
        busy_count_q <= busy_count_q - 1'b1;
      end
    end
  end

  assign restore_o = restore_q;

  // NI SETTINGS
  for (genvar t = 0; t < NumTiles; t++) begin : g_ni
    logic  write_tile;
    word_t ni_merged;

    assign write_tile = write && write_block == BlockNi && int'(write_index) == t;
    assign ni_merged  = apply_strobe(ni_word(ni_q[t], write_reg), wdata_q, strb_q);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        ni_q[t] <= NiReset;
      end else if (write_tile) begin
        case (write_reg)
          RegNiCtrl: ni_q[t].force_critical <= ni_merged[16];
          RegNiQosMap: ni_q[t].qos_map <= ni_merged;
          RegNiBucket: {ni_q[t].bucket_depth, ni_q[t].bucket_rate} <= ni_merged[15:0];
          RegNiLimits: begin
            ni_q[t].rd_limit <= ni_merged[5:0];
            ni_q[t].wr_limit <= ni_merged[13:8];
          end
          default: ;
        endcase
      end
    end
  end

  always_comb begin
    for (int t = 0; t < NumTiles; t++) begin
      ni_ctrl_o[t] = ni_q[t];
      ni_ctrl_o[t].timeout = lifetime_q;
      ni_ctrl_o[t].allowance = allowance_q;
    end
  end

  // ROUTER STATUS
  // Taken into registers first because the status comes from every tile
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      status_q <= '0;
    end else begin
      status_q <= router_status_i;
    end
  end

  // ROUTER CONTROL
  // Every link has one kill bit, which reaches the ports at both of its ends.
  // A killed router raises neighbor_killed on the facing port of each
  // neighbour. All of it comes straight from registers, so both ends and all
  // neighbours see a change in the same cycle.
  for (genvar y = 0; y < MeshY; y++) begin : g_row
    for (genvar x = 0; x < MeshX; x++) begin : g_col
      localparam int unsigned T = y * MeshX + x;
      logic north;
      logic east;
      logic south;
      logic west;
      logic north_killed;
      logic east_killed;
      logic south_killed;
      logic west_killed;

      if (y < MeshY - 1) begin : g_north
        assign north = kill_v_q[y*MeshX+x];
        assign north_killed = kill_router_q[T+MeshX];
      end else begin : g_north_edge
        assign north = 1'b0;
        assign north_killed = 1'b0;
      end

      if (y > 0) begin : g_south
        assign south = kill_v_q[(y-1)*MeshX+x];
        assign south_killed = kill_router_q[T-MeshX];
      end else begin : g_south_edge
        assign south = 1'b0;
        assign south_killed = 1'b0;
      end

      if (x < MeshX - 1) begin : g_east
        assign east = kill_h_q[y*(MeshX-1)+x];
        assign east_killed = kill_router_q[T+1];
      end else begin : g_east_edge
        assign east = 1'b0;
        assign east_killed = 1'b0;
      end

      if (x > 0) begin : g_west
        assign west = kill_h_q[y*(MeshX-1)+x-1];
        assign west_killed = kill_router_q[T-1];
      end else begin : g_west_edge
        assign west = 1'b0;
        assign west_killed = 1'b0;
      end

      // Bit order follows port_e: N, E, S, W
      always_comb begin
        router_ctrl_o[T] = '0;
        router_ctrl_o[T].ue_threshold = ue_threshold_q;
        router_ctrl_o[T].hb_timeout = hb_timeout_q;
        router_ctrl_o[T].age_threshold = age_threshold_q;
        router_ctrl_o[T].kill_port = {west, south, east, north};
        router_ctrl_o[T].neighbor_killed = {west_killed, south_killed, east_killed, north_killed};
        router_ctrl_o[T].kill_router = kill_router_q[T];
        router_ctrl_o[T].restore = restore_q;
      end
    end
  end

  // ERROR MANAGER
  tmw_err_mgr #(
      .Cfg(Cfg)
  ) u_err_mgr (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .instance_id_i  (instance_id_i),
    .router_events_i(router_events_i),
    .ini_events_i   (ini_events_i),
    .tgt_events_i   (tgt_events_i),
    .rd_offset_i    (offset),
    .rd_hit_o       (err_hit),
    .rd_data_o      (err_data),
    .wr_valid_i     (access_q && err_write_q),
    .wr_offset_i    (write_offset),
    .wr_data_i      (wdata_q),
    .wr_strb_i      (err_strb_q),
    .irq_fault_o    (irq_fault_o),
    .irq_corr_o     (irq_corr_o)
  );

  // ASSERTIONS
`ifndef SYNTHESIS
  // Lint takes the reset in disable iff for a synchronous use of it
  /* verilator lint_off SYNCASYNCNET */
  // verilog_format: off
  a_ready_in_access :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pready_o |-> psel_i && penable_i);

  a_access_after_setup :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    psel_i && !penable_i |=> psel_i && penable_i);

  // Checked from the second cycle after reset, because the flops still hold
  // their reset values at the edge that releases it
  logic live_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) live_q <= 1'b0;
    else live_q <= 1'b1;
  end

  a_access_answered :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    live_q && psel_i && penable_i && !access_q |=> pready_o);

  a_stable_in_access :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    psel_i && penable_i |-> $stable(paddr_i) && $stable(pwrite_i) && $stable(pwdata_i)
        && $stable(pstrb_i));

  a_err_write_decoded :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    access_q && err_write_q |-> write && write_block == BlockErr);

  a_err_strobe_copy :
  assert property (@(posedge clk_i) disable iff (!rst_ni) err_strb_q == strb_q);

  a_error_only_with_ready :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pslverr_o |-> pready_o);

  a_restore_is_pulse :
  assert property (@(posedge clk_i) disable iff (!rst_ni) restore_o |=> !restore_o);

  a_restore_only_when_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) restore_start |-> !busy);

  a_allowance_below_lifetime :
  assert property (@(posedge clk_i) disable iff (!rst_ni) allowance_q < lifetime_q);

  a_restore_starts_busy :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    restore_o |-> busy_count_q == BusyW'(RestoreBusyCycles));

  for (genvar t = 0; t < NumTiles; t++) begin : g_ctrl_assert
    a_restore_to_all :
    assert property (@(posedge clk_i) disable iff (!rst_ni) router_ctrl_o[t].restore == restore_o);
  end
  // verilog_format: on
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
