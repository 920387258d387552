[options]
mode prove
depth 4

[engines]
smtbmc yices

[script]
read_slang -DFORMAL -G WIDTH=4 --top evr_tmr_reg evr_tmr_copy.v evr_tmr_reg.v evr_tmr_reg_fv.sv
prep -top evr_tmr_reg
async2sync

[files]
rtl/evr_tmr_copy.v
rtl/evr_tmr_reg.v
dv/formal/evr_tmr_reg_fv.sv
