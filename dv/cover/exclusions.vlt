`verilator_config

// Every rule is preceded by a line "// match: <text>" that the first line of its range must
// contain, so that a rule left behind by an edit of the RTL fails the check instead of hiding
// other code.

// Constant functions. Each is called only to set a localparam, so it runs
// during elaboration and never in simulation.

// serial_step and step_matrix build the parity matrix of the CRC step
// match: function automatic logic [31:0] serial_step(
coverage_off -file "rtl/tmw_crc32.sv" -lines 19-36

// the macro size and area functions pick the register-file macro of a RAM
// match: function automatic int unsigned kind_depth(
coverage_off -file "rtl/tmw_ram_1r1w.sv" -lines 28-70

// ni_reset gives the reset value of the NI control registers
// match: function automatic ni_ctrl_t ni_reset();
coverage_off -file "rtl/tmw_regs.sv" -lines 56-68

// prefer_up gives the detour side of each mesh line
// match: function automatic logic [(1<<CoordW)-1:0] prefer_up(
coverage_off -file "rtl/tmw_route_unit.sv" -lines 47-53

// sized_cfg gives the configuration of the routers of a smaller mesh
// match: function automatic tmw_cfg_t sized_cfg(
coverage_off -file "rtl/tmw_mesh.sv" -lines 37-42

// windows_overlap checks the address map of the configuration for a generate condition
// match: function automatic bit windows_overlap();
coverage_off -file "rtl/tmw_ini_split.sv" -lines 90-97

// position_table reads the codeword position of each data bit of a SECDED code
// match: function automatic position_table_t position_table();
coverage_off -file "rtl/tmw_secded_enc.sv" -lines 22-26
// match: function automatic position_table_t position_table();
coverage_off -file "rtl/tmw_secded_dec.sv" -lines 23-27

// Default arms of complete cases. No input can reach them.

// The NI register index is two bits wide and each of its four values is an NI register, so
// the default arms of the NI read and write decode are never taken
// match: default: word = '0;
coverage_off -file "rtl/tmw_regs.sv" -lines 187
// match: default: ;
coverage_off -file "rtl/tmw_regs.sv" -lines 401

// Conditions that the logic above them decides. No input can reach the other arm.

// Only data flits are dropped, so store is always set with a head
// match: if (store) begin
coverage_off -file "rtl/tmw_tgt_input.sv" -lines 265

// Parameters fixed in every instance. No input can change them.

// HeadByLane is set only in the downsizers' queues, whose lane count is below the ID space,
// so no instance of the direct-mapped branch selects the head by lane
// match: assign head_lane_o = HeadByLane ? head_lane_i : lane_t'(head_id_i);
coverage_off -file "rtl/tmw_id_queue.sv" -lines 182

// Assertion code. The guard skips the checks of the route unit while an input is unknown,
// and Verilator simulates two states, so the guard is never false there.
// match: if (!$isunknown({router_i, dr_i, in_port_i, dst_i, alg_i, state_i})) begin
coverage_off -file "rtl/tmw_route_unit.sv" -lines 217
