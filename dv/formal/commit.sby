[options]
mode prove
depth 3

[engines]
smtbmc yices

[script]
read_slang -DFORMAL -G PHASES=2 --top evr_regs -I rtl/include evr_tmr_copy.v evr_tmr_reg.v evr_regs_copy.v evr_regs_word.v evr_regs_sig.v evr_regs_scrub.v evr_regs_cfg.v evr_regs_decode.v evr_regs_status.v evr_regs_fields.v evr_regs.v evr_regs_word_fv.sv
prep -top evr_regs
async2sync

[files]
rtl/include/evr_bank_resets.vh
rtl/include/evr_formats.vh
rtl/include/evr_regmap.vh
rtl/include/evr_regs_tables.vh
rtl/include/evr_sig.vh
rtl/include/evr_states.vh
rtl/include/evr_tlm.vh
rtl/evr_tmr_copy.v
rtl/evr_tmr_reg.v
rtl/evr_regs_copy.v
rtl/evr_regs_word.v
rtl/evr_regs_sig.v
rtl/evr_regs_scrub.v
rtl/evr_regs_cfg.v
rtl/evr_regs_decode.v
rtl/evr_regs_status.v
rtl/evr_regs_fields.v
rtl/evr_regs.v
dv/formal/evr_regs_word_fv.sv
