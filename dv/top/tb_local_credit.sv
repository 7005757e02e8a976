// Credits of the local input of every router against the injection counters of its tile's NIs.
module tb_local_credit
  import tmw_pkg::*;
(
  input logic clk_i,
  input logic rst_ni
);

  // Each NI's count, less a place it owes, its flit on offer, the credit pulse
  // on its way and the router's VC hold VcDepth places together in every
  // cycle. While the router is dead, a packet of the NI that it has not closed
  // yet already owns the place that the NI gave up at the kill.
  for (genvar t = 0; t < NumTiles; t++) begin : g_check
    localparam int X = t % MeshX;
    localparam int Y = t / MeshX;

    logic [NumVcs-1:0]              router_credit;
    logic [NumVcs-1:0][CreditW-1:0] router_count;
    logic [NumVcs-1:0]              router_open;
    logic                           router_dead;
    int                             ini_sum;
    int                             tgt_sum;

    assign router_credit = u_mesh.g_row[Y].g_col[X].u_router.local_in_credit_o;
    assign router_count = u_mesh.g_row[Y].g_col[X].u_router.g_input[PortL].u_input.count_q;
    assign router_open = u_mesh.g_row[Y].g_col[X].u_router.g_input[PortL].u_input.open_q;
    assign router_dead = u_mesh.g_row[Y].g_col[X].u_router.g_input[PortL].u_input.dead_i;

    assign ini_sum = int'(g_tile[t].u_tile.u_ini_ni.u_inject.credit_q)
        - int'(g_tile[t].u_tile.u_ini_ni.u_inject.debt_q)
        + int'(g_tile[t].u_tile.u_ini_ni.u_inject.out_valid_q) + int'(router_credit[VcReq0])
        + int'(router_count[VcReq0]) + int'(router_dead && router_open[VcReq0])
        - int'(router_dead && g_tile[t].u_tile.u_ini_ni.u_inject.in_packet_q);
    assign tgt_sum = int'(g_tile[t].u_tile.u_tgt_ni.u_resp.credit_q)
        - int'(g_tile[t].u_tile.u_tgt_ni.u_resp.debt_q)
        + int'(g_tile[t].u_tile.u_tgt_ni.u_resp.out_valid_q) + int'(router_credit[VcRsp0])
        + int'(router_count[VcRsp0]) + int'(router_dead && router_open[VcRsp0])
        - int'(router_dead && g_tile[t].u_tile.u_tgt_ni.u_resp.in_packet_q);

    // Immediate checks, because the simulator grows in memory and time with
    // concurrent assertions over these hierarchical sums
    always @(posedge clk_i) begin
      if (rst_ni) begin
        a_ini_credits :
        assert (ini_sum == VcDepth)
        else $error("tile %0d: initiator NI and router hold %0d places of VC %0d", t, ini_sum, VcReq0);
        a_tgt_credits :
        assert (tgt_sum == VcDepth)
        else $error("tile %0d: target NI and router hold %0d places of VC %0d", t, tgt_sum, VcRsp0);
      end
    end
  end

endmodule

bind tmw_noc tb_local_credit u_local_credit (
  .clk_i (clk_i),
  .rst_ni(rst_n)
);
