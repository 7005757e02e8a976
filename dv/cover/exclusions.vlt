`verilator_config

// Constant functions. Each is called only to set a localparam, so it runs
// during elaboration and never in simulation.

// serial_step and step_matrix build the parity matrix of the CRC step
coverage_off -file "rtl/tmw_crc32.sv" -lines 19-36

// the macro size and area functions pick the register-file macro of a RAM
coverage_off -file "rtl/tmw_ram_1r1w.sv" -lines 28-70

// ni_reset gives the reset value of the NI control registers
coverage_off -file "rtl/tmw_regs.sv" -lines 51-62

// prefer_up gives the detour side of each mesh line
coverage_off -file "rtl/tmw_route_unit.sv" -lines 47-53

// sized_cfg gives the configuration of the routers of a smaller mesh
coverage_off -file "rtl/tmw_mesh.sv" -lines 37-42

// windows_overlap checks the address map of the configuration for a generate condition
coverage_off -file "rtl/tmw_ini_split.sv" -lines 90-97

// Default arms of complete cases. No input can reach them.

// The NI register index is two bits wide and each of its four values is an NI register, so
// the default arms of the NI read and write decode are never taken
coverage_off -file "rtl/tmw_regs.sv" -lines 152
coverage_off -file "rtl/tmw_regs.sv" -lines 320

// Parameters fixed in every instance. No input can change them.

// HeadByLane is set only in the downsizers' queues, whose lane count is below the ID space,
// so no instance of the direct-mapped branch selects the head by lane
coverage_off -file "rtl/tmw_id_queue.sv" -lines 139

// Assertion code. The guard skips the checks of the route unit while an input is unknown,
// and Verilator simulates two states, so the guard is never false there.
coverage_off -file "rtl/tmw_route_unit.sv" -lines 217
