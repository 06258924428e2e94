`verilator_config

// Count only the design's own lines and branches. The cover statements of the
// checkers are user points and stay in.
coverage_off -file "dv/*"
