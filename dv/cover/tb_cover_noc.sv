// Cover points of the whole fabric, bound into tmw_noc.
module tb_cover_noc
  import tmw_pkg::*;
#(
  parameter type ini64_req_t = logic,
  parameter type ini64_rsp_t = logic,
  parameter type ini128_req_t = logic,
  parameter type ini128_rsp_t = logic,
  parameter type ini256_req_t = logic,
  parameter type ini256_rsp_t = logic,
  parameter int unsigned NumIni64 = 1,
  parameter int unsigned NumIni128 = 1,
  parameter int unsigned NumIni256 = 1
) (
  input logic                                clk_i,
  input logic                                rst_ni,
  input logic           [      NumTiles-1:0] ep_rst_ni,
  input ini64_req_t     [      NumIni64-1:0] ini64_req_i,
  input ini64_rsp_t     [      NumIni64-1:0] ini64_rsp_o,
  input ini128_req_t    [     NumIni128-1:0] ini128_req_i,
  input ini128_rsp_t    [     NumIni128-1:0] ini128_rsp_o,
  input ini256_req_t    [     NumIni256-1:0] ini256_req_i,
  input ini256_rsp_t    [     NumIni256-1:0] ini256_rsp_o,
  input router_ctrl_t   [      NumTiles-1:0] router_ctrl,
  input router_status_t [      NumTiles-1:0] router_status,
  input router_events_t [      NumTiles-1:0] router_events,
  input ni_events_t     [      NumTiles-1:0] ini_events,
  input ni_events_t     [      NumTiles-1:0] tgt_events,
  input logic                                restore
);

  // RESPONSES AT THE MASTERS
  // One bit per response kind taken on a B or R channel of any initiator port
  logic [3:0] resp_seen;

  always_comb begin
    resp_seen = '0;
    for (int i = 0; i < NumIni64; i++) begin
      if (ini64_rsp_o[i].b_valid && ini64_req_i[i].b_ready) resp_seen[ini64_rsp_o[i].b.resp] = 1'b1;
      if (ini64_rsp_o[i].r_valid && ini64_req_i[i].r_ready) resp_seen[ini64_rsp_o[i].r.resp] = 1'b1;
    end
    for (int i = 0; i < NumIni128; i++) begin
      if (ini128_rsp_o[i].b_valid && ini128_req_i[i].b_ready) resp_seen[ini128_rsp_o[i].b.resp] = 1'b1;
      if (ini128_rsp_o[i].r_valid && ini128_req_i[i].r_ready) resp_seen[ini128_rsp_o[i].r.resp] = 1'b1;
    end
    for (int i = 0; i < NumIni256; i++) begin
      if (ini256_rsp_o[i].b_valid && ini256_req_i[i].b_ready) resp_seen[ini256_rsp_o[i].b.resp] = 1'b1;
      if (ini256_rsp_o[i].r_valid && ini256_req_i[i].r_ready) resp_seen[ini256_rsp_o[i].r.resp] = 1'b1;
    end
  end

  cp_resp_okay :
  cover property (@(posedge clk_i) disable iff (!rst_ni) resp_seen[RespOkay]);

  cp_resp_exokay :
  cover property (@(posedge clk_i) disable iff (!rst_ni) resp_seen[RespExOkay]);

  cp_resp_slverr :
  cover property (@(posedge clk_i) disable iff (!rst_ni) resp_seen[RespSlvErr]);

  cp_resp_decerr :
  cover property (@(posedge clk_i) disable iff (!rst_ni) resp_seen[RespDecErr]);

  // VERDICTS AND DROPS
  logic router_unreachable;
  logic ini_unreachable;
  logic tgt_duplicate;

  always_comb begin
    router_unreachable = 1'b0;
    ini_unreachable = 1'b0;
    tgt_duplicate = 1'b0;
    for (int t = 0; t < NumTiles; t++) begin
      router_unreachable |= router_events[t].unreachable;
      ini_unreachable |= ini_events[t].unreachable;
      tgt_duplicate |= tgt_events[t].dup_drop;
    end
  end

  cp_unreachable_router :
  cover property (@(posedge clk_i) disable iff (!rst_ni) router_unreachable);

  cp_unreachable_initiator :
  cover property (@(posedge clk_i) disable iff (!rst_ni) ini_unreachable);

  cp_second_copy_dropped :
  cover property (@(posedge clk_i) disable iff (!rst_ni) tgt_duplicate);

  // FAULTS IN ONE ROW
  // A dead router takes both of its row links down at once, so only two links of a row that
  // share no router count as two faults. Links at a router killed since the last restore are
  // left out as well.
  logic [NumTiles-1:0] killed_q;
  logic                row_double;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      killed_q <= '0;
    end else begin
      for (int t = 0; t < NumTiles; t++) begin
        if (router_ctrl[t].kill_router) killed_q[t] <= 1'b1;
        else if (restore) killed_q[t] <= 1'b0;
      end
    end
  end

  function automatic logic link_died(int unsigned near, int unsigned far, port_e near_port,
                                     port_e far_port);
    if (killed_q[near] || killed_q[far] || router_ctrl[near].kill_router
        || router_ctrl[far].kill_router) begin
      return 1'b0;
    end
    return router_events[near].port_died[2'(near_port)] || router_events[far].port_died[2'(far_port)];
  endfunction

  always_comb begin
    row_double = 1'b0;
    for (int unsigned y = 0; y < MeshY; y++) begin
      for (int unsigned a = 0; a + 1 < MeshX; a++) begin
        for (int unsigned b = a + 2; b + 1 < MeshX; b++) begin
          if (link_died(y * MeshX + a, y * MeshX + a + 1, PortE, PortW)
              && link_died(y * MeshX + b, y * MeshX + b + 1, PortE, PortW)) begin
            row_double = 1'b1;
          end
        end
      end
    end
  end

  cp_two_faults_one_row :
  cover property (@(posedge clk_i) disable iff (!rst_ni) row_double);

  // RESTORE AND RESETS UNDER TRAFFIC
  logic busy;
  logic busy_q;
  logic [NumTiles-1:0] ep_rst_q;

  always_comb begin
    busy = 1'b0;
    for (int t = 0; t < NumTiles; t++) busy |= router_status[t].vcs_empty != '1;
  end

  // Sampled without reset, so that the cycle before a fabric reset is still seen
  always_ff @(posedge clk_i) begin
    busy_q <= busy;
    ep_rst_q <= ep_rst_ni;
  end

  cp_restore_under_traffic :
  cover property (@(posedge clk_i) disable iff (!rst_ni) restore && busy);

  cp_fabric_reset_alone :
  cover property (@(negedge rst_ni) busy_q && ep_rst_ni == '1);

  cp_endpoint_reset_alone :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
                  busy_q && ep_rst_q == '1 && $countones(ep_rst_ni) == NumTiles - 1);

endmodule
