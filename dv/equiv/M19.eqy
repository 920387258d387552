# M19 in evr_bal: a group sum register is loaded one clock before the total reads it, so its
# reset value is never seen. Both designs start from the state that a held reset leaves.
# A register whose output is also a port loses its reset value when the nets are merged, so
# every direct connection gets an inverter, in both designs alike.

[gold]
read_verilog -sv -I rtl/include rtl/evr_bal.v
chparam -set PHASES 8 evr_bal
prep -flatten -top evr_bal
sim -clock clk -resetn rst_n -rstlen 4 -n 2 -w
insbuf -buf $_NOT_ A Y

[gate]
read_verilog -sv -I build/mutants/M19/rtl/include build/mutants/M19/rtl/evr_bal.v
chparam -set PHASES 8 evr_bal
prep -flatten -top evr_bal
sim -clock clk -resetn rst_n -rstlen 4 -n 2 -w
insbuf -buf $_NOT_ A Y

# compare the ports and the registers, and keep the changed register and the strobe that
# guards it inside one partition
[match *]
nodefault
gold-nomatch *group_s3*
gold-nomatch *stage_q*
gold-match *_o
gold-match *_q
gold-match /.*_q\[[0-9]+\]/
gold-match *_s[0-9]

[strategy pdr]
use sby
engine abc pdr
xprop off
