// Extended-XY and Extended-YX routing step of one router, computed one hop ahead.
module tmw_route_unit
  import tmw_pkg::*;
#(
  parameter tmw_pkg::tmw_cfg_t Cfg = tmw_pkg::TmwCfgDefault
) (
  input  coord_t       router_i,
  input  dr_set_t      dr_i,
  input  port_e        in_port_i,
  input  coord_t       dst_i,
  input  alg_e         alg_i,
  input  route_state_t state_i,
  output port_e        out_port_o,
  output route_state_t state_o,
  output logic         unreachable_o
);

  // ROUTE STATE
  localparam int unsigned PhaseW = 2;
  localparam int unsigned LinesW = CoordW;
  localparam int unsigned SpareW = RouteStateW - PhaseW - LinesW;

  typedef enum logic [PhaseW-1:0] {
    PhaseApproach = 2'd0,
    PhaseDetour   = 2'd1,
    PhaseFinal    = 2'd2
  } phase_e;

  // Zero is the approach phase, so RouteStateInit needs no encoding of its own
  typedef struct packed {
    logic [SpareW-1:0] spare;  // zero in every valid state
    logic [LinesW-1:0] lines;  // detour lines still to pass
    phase_e            phase;
  } state_t;

  if (SpareW < 1 || Cfg.mesh_x < 2 || Cfg.mesh_x > MeshX || Cfg.mesh_y < 2
      || Cfg.mesh_y > MeshY) begin : g_bad_cfg
    $error(
        "route unit needs a mesh of 2x2 to %0dx%0d and a route state over %0d bits",
        MeshX,
        MeshY,
        PhaseW + LinesW
    );
  end

  // A source on the destination line detours toward the farther mesh edge
  function automatic logic [(1<<CoordW)-1:0] prefer_up(int unsigned size);
    logic [(1<<CoordW)-1:0] prefer;
    for (int unsigned c = 0; c < (1 << CoordW); c++) begin
      prefer[c] = 2 * c <= size - 1;
    end
    return prefer;
  endfunction

  localparam logic [(1<<CoordW)-1:0] PreferEast = prefer_up(Cfg.mesh_x);
  localparam logic [(1<<CoordW)-1:0] PreferNorth = prefer_up(Cfg.mesh_y);

  state_t              state;
  state_t              next;
  logic                along_x;
  logic   [CoordW-1:0] p_here;
  logic   [CoordW-1:0] p_dst;
  logic   [CoordW-1:0] q_here;
  logic   [CoordW-1:0] q_dst;
  logic                p_up;
  logic                q_up;
  logic   [CoordW-1:0] p_remain;
  logic   [CoordW-1:0] q_remain;
  port_e               p_pos_port;
  port_e               p_neg_port;
  port_e               q_pos_port;
  port_e               q_neg_port;
  dr_t                 p_pos_dr;
  dr_t                 p_neg_dr;
  dr_t                 q_pos_dr;
  dr_t                 q_neg_dr;
  port_e               p_port;
  port_e               q_port;
  dr_t                 p_dr;
  dr_t                 q_dr;
  logic                at_dst;
  logic                p_clear;
  logic                q_clear;
  logic                side_known;
  logic                side_up;
  port_e               side_port;
  dr_t                 side_dr;
  port_e               route_port;
  logic                route_fail;
  logic                u_turn;

  assign state = state_t'(state_i);

  // AXES
  // P is the axis travelled first and Q the second: X and Y for Extended-XY,
  // the other way round for Extended-YX.
  assign along_x = alg_i == AlgXy;
  assign p_here = along_x ? router_i.x : router_i.y;
  assign p_dst = along_x ? dst_i.x : dst_i.y;
  assign q_here = along_x ? router_i.y : router_i.x;
  assign q_dst = along_x ? dst_i.y : dst_i.x;

  assign p_up = p_dst > p_here;
  assign q_up = q_dst > q_here;
  assign p_remain = p_up ? p_dst - p_here : p_here - p_dst;
  assign q_remain = q_up ? q_dst - q_here : q_here - q_dst;

  assign p_pos_port = along_x ? PortE : PortN;
  assign p_neg_port = along_x ? PortW : PortS;
  assign q_pos_port = along_x ? PortN : PortE;
  assign q_neg_port = along_x ? PortS : PortW;
  assign p_pos_dr = along_x ? dr_i[PortE] : dr_i[PortN];
  assign p_neg_dr = along_x ? dr_i[PortW] : dr_i[PortS];
  assign q_pos_dr = along_x ? dr_i[PortN] : dr_i[PortE];
  assign q_neg_dr = along_x ? dr_i[PortS] : dr_i[PortW];

  // Toward the destination; in the detour phase p_port is the way back
  assign p_port = p_up ? p_pos_port : p_neg_port;
  assign q_port = q_up ? q_pos_port : q_neg_port;
  assign p_dr = p_up ? p_pos_dr : p_neg_dr;
  assign q_dr = q_up ? q_pos_dr : q_neg_dr;

  assign at_dst = p_remain == '0 && q_remain == '0;
  assign p_clear = p_dr >= p_remain;
  assign q_clear = q_dr >= q_remain;

  // DETOUR SIDE
  // Arrived along P: keep going the same way. At the source: the preferred
  // side, or the other one when the preferred hop is dead.
  always_comb begin
    side_known = 1'b1;
    if (in_port_i == PortL) begin
      if (along_x ? PreferEast[router_i.x] : PreferNorth[router_i.y]) begin
        side_up = p_pos_dr != '0;
      end else begin
        side_up = p_neg_dr == '0;
      end
    end else begin
      side_up = in_port_i == p_neg_port;
      side_known = in_port_i == p_neg_port || in_port_i == p_pos_port;
    end
  end

  assign side_port = side_up ? p_pos_port : p_neg_port;
  assign side_dr   = side_up ? p_pos_dr : p_neg_dr;

  // ROUTING FUNCTION
  always_comb begin
    route_port = PortL;
    route_fail = 1'b0;
    next = '0;
    next.phase = state.phase;

    // Spare bits or a phase that no path produces make the header invalid
    if (!at_dst && state.spare != '0) begin
      route_fail = 1'b1;
    end else if (!at_dst) begin
      unique case (state.phase)
        PhaseApproach: begin
          if (p_remain != '0) begin
            route_port = p_port;
            route_fail = !p_clear;
          end else if (q_clear) begin
            route_port = q_port;
            next.phase = PhaseFinal;
          end else if (side_known && side_dr != '0) begin
            route_port = side_port;
            next.phase = PhaseDetour;
            next.lines = LinesW'(q_dr) + 1'b1;
          end else begin
            route_fail = 1'b1;
          end
        end

        // The detour line lies next to the destination line, never on it
        PhaseDetour: begin
          if (p_remain == '0) begin
            route_fail = 1'b1;
          end else if (state.lines != '0) begin
            route_port = q_port;
            route_fail = q_dr < state.lines;
            next.lines = state.lines - 1'b1;
          end else if (p_dr != '0) begin
            route_port = p_port;
            next.phase = PhaseFinal;
          end else begin
            route_port = q_port;
            route_fail = q_remain == '0 || q_dr == '0;
          end
        end

        PhaseFinal: begin
          route_port = q_port;
          route_fail = q_remain == '0 || !q_clear;
        end

        default: begin
          route_fail = 1'b1;
        end
      endcase
    end
  end

  // No rule turns a packet back through its input port. A header that would ask
  // for it is outside every path, so it is ejected rather than sent back.
  assign u_turn = route_port != PortL && route_port == in_port_i;

  assign unreachable_o = route_fail || u_turn;
  assign out_port_o = unreachable_o ? PortL : route_port;
  assign state_o = unreachable_o || at_dst ? RouteStateInit : route_state_t'(next);

`ifndef SYNTHESIS
  // ASSERTIONS
  // The unit has no clock, so the checks are deferred immediate assertions.
  // verilog_format: off
  always_comb begin
    if (!$isunknown({router_i, dr_i, in_port_i, dst_i, alg_i, state_i})) begin
      unreachable_ejects :
      assert final (!unreachable_o || out_port_o == PortL);

      no_u_turn :
      assert final (out_port_o == PortL || out_port_o != in_port_i);

      live_hop_only :
      assert final (out_port_o == PortL || dr_i[out_port_o] != '0);

      local_at_destination_only :
      assert final (out_port_o != PortL || unreachable_o || router_i == dst_i);

      // The detour starts only where the destination line is blocked short of the
      // destination, so the lines to pass fit their field
      detour_lines_fit :
      assert final (!(state.phase == PhaseApproach && next.phase == PhaseDetour && !unreachable_o)
                    || {1'b0, q_dr} < {1'b0, q_remain});

      spare_bits_zero :
      assert final (state_o[RouteStateW-1:PhaseW+LinesW] == '0);
    end
  end
  // verilog_format: on
`endif

endmodule
