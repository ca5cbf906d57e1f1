`verilator_config
// Both configuration packages are named irb_cfg_pkg so that every unit imports one name
lint_off -rule DECLFILENAME -file "*rtl/cfg/irb_cfg_*_pkg.sv"
// Package constants serve units that a given top may not instantiate
lint_off -rule UNUSEDPARAM -file "*rtl/irb_pkg.sv"
lint_off -rule UNUSEDPARAM -file "*rtl/cfg/irb_cfg_*_pkg.sv"
// DMA constants serve engines that a given top may not instantiate
lint_off -rule UNUSEDPARAM -file "*rtl/irb_dma_pkg.sv"
