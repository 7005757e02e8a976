-f rtl/tmw_router.f
dv/unit/router_smoke/tb_link_peer.sv
dv/unit/router_smoke/tb_router_smoke.sv
