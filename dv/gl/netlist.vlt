`verilator_config

// wv_top keeps a class of its own, so that its files can be compiled at a
// lower optimization level than the testbench
no_inline -module "wv_top"
