rtl/cfg/irb_cfg_small_pkg.sv
rtl/irb_pkg.sv
