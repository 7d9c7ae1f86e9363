`verilator_config

// Shared package, every block takes only the constants it needs
lint_off -rule UNUSEDPARAM -file "*rtl/pkg/mrs_pkg.sv"

// The synchronizer's last flop is the reset of every unit, so it is both a
// data flop and a reset source by design
lint_off -rule SYNCASYNCNET -file "*rtl/common/mrs_reset_sync.sv"
