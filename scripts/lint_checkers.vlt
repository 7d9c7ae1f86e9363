`verilator_config

// Builds with bound checkers only. Verilator counts the reset in an SVA
// disable iff as a synchronous use, so every reset port trips this rule. The
// design-only builds keep checking it.
lint_off -rule SYNCASYNCNET
