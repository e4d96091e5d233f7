`verilator_config

// Every unit includes the shared localparam files and uses a subset of
// them. Verilator attributes the warning to the including module, so the rule
// is waived for the whole build. An unused localparam creates no hardware.
lint_off -rule UNUSEDPARAM
