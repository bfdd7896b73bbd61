`verilator_config
// The translation unit takes only the RAM word type from the allocator's package
lint_off -rule UNUSEDPARAM -file "*tkv_pkg.sv"
