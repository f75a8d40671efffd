`verilator_config
// The package defines every shared size and type, and each build uses a subset
lint_off -rule UNUSEDPARAM -file "*rtl/bsm_pkg.sv"
// The commit and trap traces are read only by the bound commit monitor of the testbench
lint_off -rule UNUSEDSIGNAL -file "*rtl/bsm_core.sv" -match "*commit_trace*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/bsm_core.sv" -match "*trap_trace*"
// ALU 0 has no CSR port, so its CSR request is left open
lint_off -rule UNUSEDSIGNAL -file "*rtl/bsm_core.sv" -match "*alu0_csr_access*"
// Queue M issues only memory operations, whose wakeups come from the load/store unit
lint_off -rule UNUSEDSIGNAL -file "*rtl/bsm_core.sv" -match "*iq_wakeup*"
// Only the controller's bound checker and its testbenches read the rebuild start
lint_off -rule PINCONNECTEMPTY -file "*rtl/bsm_core.sv" -match "*rebuild_start_o*"
// The entry array's write vectors are read only by the bound reorder-buffer checker
lint_off -rule UNUSEDSIGNAL -file "*rtl/bsm_rob_array.sv" -match "*_write'"
// The macro stubs hold only ports, so their inputs are never read and their outputs never driven
lint_off -rule UNUSEDSIGNAL -file "*syn/bsm_asap7_macros.sv"
lint_off -rule UNDRIVEN -file "*syn/bsm_asap7_macros.sv"
// The three macro stubs share one file
lint_off -rule DECLFILENAME -file "*syn/bsm_asap7_macros.sv"
