# M06 in evr_adc_if_iph: the current code of the first stage is loaded with every accepted
# sample, and its readers (the rail warning and the repetition checks) look at it only while
# the valid flag loaded with it is set. The proof takes the changed unit, evr_adc_if_iph, on
# its own with free inputs, which covers every input that the tracker can give it and keeps
# the tracker's own state out of the partitions. Both designs start from the state that a
# held reset leaves. A register whose output is also a port loses its reset value when the nets are
# merged, so every direct connection gets an inverter, in both designs alike.

[gold]
read_verilog -sv -I rtl/include rtl/evr_adc_if_repeat.v rtl/evr_adc_if_iph.v
chparam -set PHASES 8 evr_adc_if_iph
prep -flatten -top evr_adc_if_iph
sim -clock clk -resetn rst_n -rstlen 4 -n 2 -w
insbuf -buf $_NOT_ A Y

[gate]
read_verilog -sv -I build/mutants/M06/rtl/include build/mutants/M06/rtl/evr_adc_if_repeat.v build/mutants/M06/rtl/evr_adc_if_iph.v
chparam -set PHASES 8 evr_adc_if_iph
prep -flatten -top evr_adc_if_iph
sim -clock clk -resetn rst_n -rstlen 4 -n 2 -w
insbuf -buf $_NOT_ A Y

# compare the ports and the registers, and keep the changed register and its valid flag
# inside one partition
[match *]
nodefault
gold-nomatch *iph_code_s1_q*
gold-nomatch *iph_vld_q*
gold-match *_o
gold-match *_q
gold-match /.*_q\[[0-9]+\]/
gold-match *_s[0-9]

[strategy pdr]
use sby
engine abc pdr
xprop off
