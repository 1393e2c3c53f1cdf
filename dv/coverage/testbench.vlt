`verilator_config
// ============================================================================
// testbench.vlt : no line or branch coverage of testbench code
// ============================================================================

// The report counts only points in rtl/, and the cover properties of the
// testbenches are kept, because coverage_off leaves user coverage on.
coverage_off -file "dv/*"
