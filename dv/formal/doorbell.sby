[options]
mode prove
depth 2

[engines]
smtbmc bitwuzla

[script]
read_slang -DFORMAL -DSYNTHESIS irb_cfg_formal_pkg.sv irb_pkg.sv irb_dma_pkg.sv irb_host_pkg.sv irb_host_regs.sv irb_host_fetch.sv irb_fv_doorbell.sv --top irb_fv_doorbell
prep -top irb_fv_doorbell

[files]
irb_cfg_formal_pkg.sv
../../rtl/irb_pkg.sv
../../rtl/irb_dma_pkg.sv
../../rtl/irb_host_pkg.sv
../../rtl/irb_host_regs.sv
../../rtl/irb_host_fetch.sv
irb_fv_doorbell.sv
