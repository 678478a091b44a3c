`verilator_config

// Testbench code is left out of the report, and its line counters made the C++ of the HD top-level
// test sequence a third larger.
coverage_off -file "dv/tb/*"
