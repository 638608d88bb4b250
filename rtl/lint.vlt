`verilator_config
// Unused outputs of library instances (FIFO counts, pipeline valids) are left
// open by name on purpose, so an empty connection is not a slip.
lint_off -rule PINCONNECTEMPTY
// The shared include files define more fields than any one module reads.
lint_off -rule UNUSEDPARAM -file "*rtl/include/*"
