`verilator_config
// Synthesis build only: with assertions compiled out, the signals and parameters that only assertions
// read are unused. The simulation build is linted with these rules on.
lint_off -rule UNUSEDSIGNAL
lint_off -rule UNUSEDPARAM
