`verilator_config

// Builds with bound checkers only. Verilator counts the reset in an SVA
// disable iff as a synchronous use, so every reset port trips this rule. The
// design-only builds keep checking it.
lint_off -rule SYNCASYNCNET

// Checkers count their first clock edges from a declared initial value, which
// is simulation-only code and needs no reset
lint_off -rule PROCASSINIT -file "*rtl/checkers/*_chk.sv"
