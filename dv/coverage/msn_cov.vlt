`verilator_config

// Testbench code is left out of the report. Counted, it put about 15,000 line counters into the
// C++ file of the HD top-level test sequence, the longest compile of that build.
coverage_off -file "dv/tb/*"
