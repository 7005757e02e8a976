+define+TB_ROUTER_TILE=0
-f dv/router/tb_router.f
