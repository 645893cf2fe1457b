`verilator_config
// The shared headers are included whole by every unit, so most of their names are unused in any one unit.
lint_off -rule UNUSEDPARAM -file "*/rtl/include/*.vh"
