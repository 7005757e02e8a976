// Routers joined into a mesh of up to the package's size, with every link bundle on a named net.
module tmw_mesh
  import tmw_pkg::*;
#(
  parameter tmw_cfg_t Cfg = TmwCfgDefault,
  parameter int unsigned MeshCols = Cfg.mesh_x,
  parameter int unsigned MeshRows = Cfg.mesh_y,
  localparam int unsigned MeshTiles = MeshCols * MeshRows
) (
  input  logic                                       clk_i,
  input  logic                                       rst_ni,
  input  flit_bus_t      [MeshTiles-1:0]             local_in_i,
  output logic           [MeshTiles-1:0][NumVcs-1:0] local_in_credit_o,
  output flit_bus_t      [MeshTiles-1:0]             local_out_o,
  input  logic           [MeshTiles-1:0][NumVcs-1:0] local_out_credit_i,
  output dr_set_t        [MeshTiles-1:0]             dr_o,
  output logic           [MeshTiles-1:0]             local_dead_o,
  input  router_ctrl_t   [MeshTiles-1:0]             ctrl_i,
  output router_status_t [MeshTiles-1:0]             status_o,
  output router_events_t [MeshTiles-1:0]             events_o
);

  if (MeshCols < 2 || MeshCols > MeshX || MeshRows < 2 || MeshRows > MeshY) begin : g_bad_size
    $error(
        "mesh of %0dx%0d routers does not fit the %0dx%0d coordinates of the package",
        MeshCols,
        MeshRows,
        MeshX,
        MeshY
    );
  end

  // ROUTER CONFIGURATION
  // Routers get the mesh size in their configuration and keep the package's
  // tile numbers. A smaller mesh therefore holds tiles y * MeshX + x, while
  // its local port y * MeshCols + x belongs to router (x,y).
  function automatic tmw_cfg_t sized_cfg(tmw_cfg_t base);
    tmw_cfg_t sized = base;
    sized.mesh_x = MeshCols;
    sized.mesh_y = MeshRows;
    return sized;
  endfunction

  localparam tmw_cfg_t RouterCfg = sized_cfg(Cfg);

  // LINK NETS
  // A link is named by the direction its flits travel and indexed [y][x] by
  // its west or south end. The forward and mirror bundles travel that way,
  // the credit bundle of the same link travels back.
  link_fwd_t    fwd_east    [MeshRows][MeshCols-1];  // (x,y) to (x+1,y)
  link_bwd_t    bwd_east    [MeshRows][MeshCols-1];  // (x+1,y) to (x,y)
  link_mirror_t mirror_east [MeshRows][MeshCols-1];  // (x,y) to (x+1,y)
  link_fwd_t    fwd_west    [MeshRows][MeshCols-1];  // (x+1,y) to (x,y)
  link_bwd_t    bwd_west    [MeshRows][MeshCols-1];  // (x,y) to (x+1,y)
  link_mirror_t mirror_west [MeshRows][MeshCols-1];  // (x+1,y) to (x,y)
  link_fwd_t    fwd_north   [MeshRows-1][MeshCols];  // (x,y) to (x,y+1)
  link_bwd_t    bwd_north   [MeshRows-1][MeshCols];  // (x,y+1) to (x,y)
  link_mirror_t mirror_north[MeshRows-1][MeshCols];  // (x,y) to (x,y+1)
  link_fwd_t    fwd_south   [MeshRows-1][MeshCols];  // (x,y+1) to (x,y)
  link_bwd_t    bwd_south   [MeshRows-1][MeshCols];  // (x,y) to (x,y+1)
  link_mirror_t mirror_south[MeshRows-1][MeshCols];  // (x,y+1) to (x,y)

  // EMPTY FLAGS
  // Each link port tells the other end of its link that its VCs are empty,
  // named and indexed like the forward bundle that leaves the same port
  logic         empty_east  [MeshRows][MeshCols-1];  // (x,y) to (x+1,y)
  logic         empty_west  [MeshRows][MeshCols-1];  // (x+1,y) to (x,y)
  logic         empty_north [MeshRows-1][MeshCols];  // (x,y) to (x,y+1)
  logic         empty_south [MeshRows-1][MeshCols];  // (x,y+1) to (x,y)

  // ROUTERS
  for (genvar y = 0; y < MeshRows; y++) begin : g_row
    for (genvar x = 0; x < MeshCols; x++) begin : g_col
      localparam int unsigned T = y * MeshCols + x;
      localparam coord_t Here = '{y: CoordW'(y), x: CoordW'(x)};

      link_fwd_t    [NumDirs-1:0] fwd_in;
      link_fwd_t    [NumDirs-1:0] fwd_out;
      link_bwd_t    [NumDirs-1:0] bwd_in;
      link_bwd_t    [NumDirs-1:0] bwd_out;
      link_mirror_t [NumDirs-1:0] mirror_in;
      link_mirror_t [NumDirs-1:0] mirror_out;
      logic         [NumDirs-1:0] empty_in;
      logic         [NumDirs-1:0] empty_out;

      // North side
      if (y < MeshRows - 1) begin : g_north
        assign fwd_north[y][x] = fwd_out[PortN];
        assign mirror_north[y][x] = mirror_out[PortN];
        assign bwd_south[y][x] = bwd_out[PortN];
        assign fwd_in[PortN] = fwd_south[y][x];
        assign mirror_in[PortN] = mirror_south[y][x];
        assign bwd_in[PortN] = bwd_north[y][x];
        assign empty_north[y][x] = empty_out[int'(PortN)];
        assign empty_in[int'(PortN)] = empty_south[y][x];
      end else begin : g_north_edge
        assign fwd_in[PortN] = '0;
        assign mirror_in[PortN] = '0;
        assign bwd_in[PortN] = '0;
        assign empty_in[int'(PortN)] = 1'b1;
      end

      // East side
      if (x < MeshCols - 1) begin : g_east
        assign fwd_east[y][x] = fwd_out[PortE];
        assign mirror_east[y][x] = mirror_out[PortE];
        assign bwd_west[y][x] = bwd_out[PortE];
        assign fwd_in[PortE] = fwd_west[y][x];
        assign mirror_in[PortE] = mirror_west[y][x];
        assign bwd_in[PortE] = bwd_east[y][x];
        assign empty_east[y][x] = empty_out[int'(PortE)];
        assign empty_in[int'(PortE)] = empty_west[y][x];
      end else begin : g_east_edge
        assign fwd_in[PortE] = '0;
        assign mirror_in[PortE] = '0;
        assign bwd_in[PortE] = '0;
        assign empty_in[int'(PortE)] = 1'b1;
      end

      // South side
      if (y > 0) begin : g_south
        assign fwd_south[y-1][x] = fwd_out[PortS];
        assign mirror_south[y-1][x] = mirror_out[PortS];
        assign bwd_north[y-1][x] = bwd_out[PortS];
        assign fwd_in[PortS] = fwd_north[y-1][x];
        assign mirror_in[PortS] = mirror_north[y-1][x];
        assign bwd_in[PortS] = bwd_south[y-1][x];
        assign empty_south[y-1][x] = empty_out[int'(PortS)];
        assign empty_in[int'(PortS)] = empty_north[y-1][x];
      end else begin : g_south_edge
        assign fwd_in[PortS] = '0;
        assign mirror_in[PortS] = '0;
        assign bwd_in[PortS] = '0;
        assign empty_in[int'(PortS)] = 1'b1;
      end

      // West side
      if (x > 0) begin : g_west
        assign fwd_west[y][x-1] = fwd_out[PortW];
        assign mirror_west[y][x-1] = mirror_out[PortW];
        assign bwd_east[y][x-1] = bwd_out[PortW];
        assign fwd_in[PortW] = fwd_east[y][x-1];
        assign mirror_in[PortW] = mirror_east[y][x-1];
        assign bwd_in[PortW] = bwd_west[y][x-1];
        assign empty_west[y][x-1] = empty_out[int'(PortW)];
        assign empty_in[int'(PortW)] = empty_east[y][x-1];
      end else begin : g_west_edge
        assign fwd_in[PortW] = '0;
        assign mirror_in[PortW] = '0;
        assign bwd_in[PortW] = '0;
        assign empty_in[int'(PortW)] = 1'b1;
      end

      tmw_router #(
        .Cfg (RouterCfg),
        .Tile(coord_tile(Here))
      ) u_router (
        .clk_i             (clk_i),
        .rst_ni            (rst_ni),
        .fwd_i             (fwd_in),
        .fwd_o             (fwd_out),
        .bwd_i             (bwd_in),
        .bwd_o             (bwd_out),
        .mirror_i          (mirror_in),
        .mirror_o          (mirror_out),
        .local_in_i        (local_in_i[T]),
        .local_in_credit_o (local_in_credit_o[T]),
        .local_out_o       (local_out_o[T]),
        .local_out_credit_i(local_out_credit_i[T]),
        .dr_o              (dr_o[T]),
        .local_dead_o      (local_dead_o[T]),
        .vcs_empty_o       (empty_out),
        .neighbor_vcs_empty_i(empty_in),
        .ctrl_i            (ctrl_i[T]),
        .status_o          (status_o[T]),
        .events_o          (events_o[T])
      );

      // Outputs toward the mesh edge have no receiver
      logic unused_edge;
      assign unused_edge = ^{fwd_out, bwd_out, mirror_out, empty_out};
    end
  end

endmodule
