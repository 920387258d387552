[options]
mode prove
depth 3

[engines]
smtbmc yices

[script]
read_slang -DFORMAL -G PHASES=2 --top evr_dpwm -I rtl/include evr_dpwm_ch.v evr_dpwm.v evr_dpwm_fv.sv
prep -top evr_dpwm
async2sync

[files]
rtl/include/evr_regmap.vh
rtl/include/evr_formats.vh
rtl/evr_dpwm_ch.v
rtl/evr_dpwm.v
dv/formal/evr_dpwm_fv.sv
