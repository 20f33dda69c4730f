// ============================================================================
// testbench.vlt : testbench code left out of the coverage build
// ============================================================================

`verilator_config

// Only the RTL is measured. The testbenches, models and their tasks are not
// instrumented, which keeps the generated code and its compile time down.
// The bound checkers stay instrumented, because they hold the cover points.
coverage_off -file "*dv/tb/*"
coverage_off -file "*dv/unit/*"
coverage_off -file "*dv/model/*"
coverage_off -file "*dv/mutants/*"
