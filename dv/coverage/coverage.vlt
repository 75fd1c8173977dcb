`verilator_config

// Testbench code is not measured. Leaving it out also keeps the inlined scenario tasks small
// enough to compile.
coverage_off -file "dv/top/*"
coverage_off -file "dv/unit/*"
coverage_off -file "dv/standalone/*"
coverage_off -file "formal/*"
