[options]
mode prove

[engines]
abc pdr

[script]
read_slang -D SYNTHESIS -D FORMAL -G IdW=1 -G NumLanes=2 -G Depth=3 -G PushRegister=1 tmw_id_queue.sv fv_id_queue.sv --top fv_id_queue
prep -top fv_id_queue
memory_map
opt_clean

[files]
rtl/tmw_id_queue.sv
dv/formal/id_queue/fv_id_queue.sv
