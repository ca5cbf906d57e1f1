`verilator_config
// Both configuration packages are named irb_cfg_pkg so that every unit imports one name
lint_off -rule DECLFILENAME -file "*rtl/cfg/irb_cfg_*_pkg.sv"
// Package constants serve units that a given top may not instantiate
lint_off -rule UNUSEDPARAM -file "*rtl/irb_pkg.sv"
lint_off -rule UNUSEDPARAM -file "*rtl/cfg/irb_cfg_*_pkg.sv"
// DMA constants serve engines that a given top may not instantiate
lint_off -rule UNUSEDPARAM -file "*rtl/irb_dma_pkg.sv"
// The generator takes the modulation before its QAM merge network is in
lint_off -rule UNUSEDSIGNAL -file "*rtl/irb_chan.sv" -match "*'i_mod'*"
