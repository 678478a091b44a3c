`verilator_config

// Testbench code is left out of the report. Counted, it put about 15,000 line counters into the
// C++ file of the HD top-level test sequence, the longest compile of that build.
coverage_off -file "dv/tb/*"
// The cover-point checker keeps its cover properties, which are user coverage, but its functions
// and blocks are testbench code too.
coverage_off -file "dv/coverage/*"
