`verilator_config
// ============================================================================
// ids_cov.vlt : no coverage counters in checkers and testbenches
// ============================================================================

// Points outside rtl are never counted, and the checkers' counters took most
// of the counters' run time at the top level.
coverage_off -file "*dv/checkers/*"
coverage_off -file "*dv/tests/*"
