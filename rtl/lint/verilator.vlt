`verilator_config

// Field names such as queue and double only clash with C++ words inside the
// generated model, which Verilator renames on its own.
lint_off -rule SYMRSVDWORD -file "*rtl/common/stm_pkg.sv"

// The package's constants serve every unit, the testbenches and the register
// header, so a build of one unit need not read each one.
lint_off -rule UNUSEDPARAM -file "*rtl/common/stm_pkg.sv"

// The model's testbench hooks take int arguments for any RAM size and use
// only the low bits.
lint_off -rule UNUSEDSIGNAL -file "*rtl/common/stm_ram_1r1w.sv" -match "Bits of function variable are not used: *"

// The error monitor's types serve the register unit too, and sit with the
// shared files, so a build of one unit need not read each constant.
lint_off -rule UNUSEDPARAM -file "*rtl/errmon/stm_errmon_pkg.sv"
