[options]
mode prove
depth 3

[engines]
smtbmc yices

[script]
read_slang -DFORMAL -G PHASES=2 --top evr_prot -I rtl/include evr_tmr_copy.v evr_tmr_reg.v evr_prot_hiccup.v evr_prot_seq.v evr_prot.v evr_prot_fv.sv
prep -top evr_prot
async2sync

[files]
rtl/include/evr_regmap.vh
rtl/include/evr_formats.vh
rtl/include/evr_states.vh
rtl/evr_tmr_copy.v
rtl/evr_tmr_reg.v
rtl/evr_prot_hiccup.v
rtl/evr_prot_seq.v
rtl/evr_prot.v
dv/formal/evr_prot_fv.sv
