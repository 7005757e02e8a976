// The port types of the fabric are named here as well as in tmw_noc, where the bind takes them
import tmw_axi_pkg::ini64_req_t;
import tmw_axi_pkg::ini64_rsp_t;
import tmw_axi_pkg::ini128_req_t;
import tmw_axi_pkg::ini128_rsp_t;
import tmw_axi_pkg::ini256_req_t;
import tmw_axi_pkg::ini256_rsp_t;

bind tmw_noc tb_cover_noc #(
  .ini64_req_t (ini64_req_t),
  .ini64_rsp_t (ini64_rsp_t),
  .ini128_req_t(ini128_req_t),
  .ini128_rsp_t(ini128_rsp_t),
  .ini256_req_t(ini256_req_t),
  .ini256_rsp_t(ini256_rsp_t),
  .NumIni64    (NumIni64),
  .NumIni128   (NumIni128),
  .NumIni256   (NumIni256)
) u_cover_noc (
  .clk_i        (clk_i),
  .rst_ni       (rst_ni),
  .ep_rst_ni    (ep_rst_ni),
  .ini64_req_i  (ini64_req_i),
  .ini64_rsp_o  (ini64_rsp_o),
  .ini128_req_i (ini128_req_i),
  .ini128_rsp_o (ini128_rsp_o),
  .ini256_req_i (ini256_req_i),
  .ini256_rsp_o (ini256_rsp_o),
  .router_ctrl  (router_ctrl),
  .router_status(router_status),
  .router_events(router_events),
  .ini_events   (ini_events),
  .tgt_events   (tgt_events),
  .restore      (restore)
);

bind tmw_input_unit tb_cover_input #(
  .LinkPort(LinkPort)
) u_cover_input (
  .clk_i    (clk_i),
  .rst_ni   (rst_ni),
  .in_accept(in_accept),
  .in_head  (in_head),
  .in_vc    (in_vc),
  .out_class(out_class),
  .in_ctrl  (in_ctrl),
  .in_header(in_header),
  .open_q   (open_q),
  .dead_i   (dead_i),
  .count_q  (count_q)
);

bind tmw_sw_alloc tb_cover_alloc u_cover_alloc (
  .clk_i       (clk_i),
  .rst_ni      (rst_ni),
  .front_i     (front_i),
  .vc_ready_i  (vc_ready_i),
  .credit_ok   (credit_ok),
  .bypass_block(bypass_block)
);

bind tmw_tgt_filter tb_cover_filter u_cover_filter (
  .clk_i             (clk_i),
  .rst_ni            (rst_ni),
  .drop_behind_window(req_go && fate == FateDropStale),
  .drop_expired      (req_go && fate == FateDropExpired),
  .drop_window_reused(ev_stale)
);
