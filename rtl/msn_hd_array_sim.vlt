`verilator_config

// The 16 engines of the engine array testbench share one C++ class instead of 16 inlined copies.
no_inline -module "msn_hd_engine"
