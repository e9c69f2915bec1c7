`verilator_config

// Every module includes the shared localparam headers whole and uses a few of
// their constants. Verilator files the unused ones under the including module,
// so the rule is off for RTL sources.
lint_off -rule UNUSEDPARAM -file "*rtl/*.v"
