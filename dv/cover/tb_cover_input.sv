// Cover points of one router input port, bound into every tmw_input_unit.
module tb_cover_input
  import tmw_pkg::*;
#(
  parameter bit LinkPort = 1'b1
) (
  input logic                      clk_i,
  input logic                      rst_ni,
  input logic                      in_accept,
  input logic                      in_head,
  input logic        [  VcW-1:0]   in_vc,
  input logic                      out_class,
  input ctrl_t                     in_ctrl,
  input head_t                     in_header,
  input logic        [NumVcs-1:0]  open_q,
  input logic                      dead_i,
  input logic [NumVcs-1:0][CreditW-1:0] count_q
);

  // The low two bits of a route state are the phase of the route unit, and 1 is its detour
  localparam logic [1:0] PhaseDetour = 2'd1;

  logic  head_in;
  logic  on_detour;
  coord_t src;
  coord_t dst;
  logic  any_full;

  assign head_in = in_accept && in_head;
  assign on_detour = in_ctrl.route_state[1:0] == PhaseDetour;
  assign src = tile_coord(in_header.src);
  assign dst = tile_coord(in_header.dst);

  always_comb begin
    any_full = 1'b0;
    for (int v = 0; v < NumVcs; v++) any_full |= count_q[v] == CreditW'(VcDepth);
  end

  // CORNER CASES OF ROUTING
  cp_fault_in_row :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
                  head_in && on_detour && src.y == dst.y);

  cp_fault_in_column :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
                  head_in && on_detour && src.x == dst.x);

  cp_detour_to_edge_column :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
                  head_in && on_detour && (dst.x == '0 || int'(dst.x) == MeshX - 1));

  // CLASS SWITCHES
  cp_class_switch_xy :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
                  head_in && out_class != in_vc[0] && in_ctrl.alg == AlgXy);

  cp_class_switch_yx :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
                  head_in && out_class != in_vc[0] && in_ctrl.alg == AlgYx);

  cp_unreachable_head :
  cover property (@(posedge clk_i) disable iff (!rst_ni) head_in && in_ctrl.unreachable);

  // BUFFERS AND LINK DEATH
  if (LinkPort) begin : g_link
    cp_vc_full :
    cover property (@(posedge clk_i) disable iff (!rst_ni) any_full);

    cp_link_killed_mid_packet :
    cover property (@(posedge clk_i) disable iff (!rst_ni) !dead_i && open_q != '0 ##1 dead_i);
  end

endmodule
