rtl/tmw_id_queue.sv
dv/formal/id_queue/fv_id_queue.sv
dv/formal/id_queue/tb_fv_id_queue.sv
