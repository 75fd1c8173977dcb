`verilator_config

// Only the RTL is measured. Leaving the testbenches and checkers out also keeps the inlined
// scenario tasks small enough to compile. The cover properties of the checkers are still counted,
// because coverage_off leaves user cover points in place.
coverage_off -file "dv/*"
coverage_off -file "formal/*"
