# M21 in evr_dpwm_ch: the stop flag is read only through the trailing-edge decision of a pulse,
# and no channel can rise in the first clock after reset because the period counter starts
# one clock later. Both designs start from the state that a held reset leaves. A register
# whose output is also a port loses its reset value when the nets are merged, so every
# direct connection gets an inverter, in both designs alike.

[gold]
read_verilog -sv -I rtl/include rtl/evr_dpwm_ch.v rtl/evr_dpwm.v
chparam -set PHASES 8 evr_dpwm
prep -flatten -top evr_dpwm
sim -clock clk -resetn rst_n -rstlen 4 -n 2 -w
insbuf -buf $_NOT_ A Y

[gate]
read_verilog -sv -I build/mutants/M21/rtl/include build/mutants/M21/rtl/evr_dpwm_ch.v build/mutants/M21/rtl/evr_dpwm.v
chparam -set PHASES 8 evr_dpwm
prep -flatten -top evr_dpwm
sim -clock clk -resetn rst_n -rstlen 4 -n 2 -w
insbuf -buf $_NOT_ A Y

# compare the ports and the registers, and keep the changed flag with the pulse state and
# the counter start that decide when it is read inside one partition
[match *]
nodefault
gold-nomatch *stopping_q*
gold-nomatch *pwm_q*
gold-nomatch *pending_q*
gold-nomatch *counting_q*
gold-nomatch *last_q*
gold-nomatch *fine_q*
gold-match *_o
gold-match *_q
gold-match /.*_q\[[0-9]+\]/
gold-match *_s[0-9]

[strategy pdr]
use sby
engine abc pdr
xprop off
