rtl/sva/evr_tmr_reg_chk.sv
