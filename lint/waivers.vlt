// =============================================================================
// waivers.vlt : lint waivers, each with its reason
// =============================================================================

`verilator_config

// Packages define every size and event of the block; each build uses a part
lint_off -rule UNUSEDPARAM -file "*/pkg/sps_pkg.sv"
lint_off -rule UNUSEDPARAM -file "*/pkg/sps_reg_pkg.sv"
lint_off -rule UNUSEDPARAM -file "*/ptp/sps_ptp_pkg.sv"
lint_off -rule UNUSEDPARAM -file "*/ptp/sps_ptp_reg_pkg.sv"

// Concurrent assertions are disabled by the reset that the flops use
// asynchronously; the assertion read is not logic
lint_off -rule SYNCASYNCNET

// The sample field 'far' is a C++ keyword of old compilers only; the
// simulator renames it
lint_off -rule SYMRSVDWORD -file "*/ptp/sps_ptp_pkg.sv" -match "*'far'*"
