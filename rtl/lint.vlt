`verilator_config
// Unused outputs of library instances (FIFO counts, pipeline valids) are left
// open by name on purpose, so an empty connection is not a slip.
lint_off -rule PINCONNECTEMPTY
