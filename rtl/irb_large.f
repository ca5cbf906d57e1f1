rtl/cfg/irb_cfg_large_pkg.sv
rtl/irb_pkg.sv
