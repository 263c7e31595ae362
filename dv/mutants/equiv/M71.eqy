# M71 nominal limit sequence, original against mutant

[gold]
read_slang -D SYNTHESIS gold/rtl/sag_ptp_pkg.sv gold/rtl/sag_ptp_clock.sv --top sag_ptp_clock
prep -top sag_ptp_clock
# Start from the state that reset leaves
sim -clock i_clk -resetn i_rst_n -rstlen 1 -n 1 -w

[gate]
read_slang -D SYNTHESIS gate/rtl/sag_ptp_pkg.sv gate/rtl/sag_ptp_clock.sv --top sag_ptp_clock
prep -top sag_ptp_clock
# Start from the state that reset leaves
sim -clock i_clk -resetn i_rst_n -rstlen 1 -n 1 -w

# Leave the timer and the ns loop unmatched, so their partition starts from
# reset and the proof can see that no ns bit is left once the timer passes
# T_NS_LAST
[match sag_ptp_clock]
gold-nomatch nominal_timer_r
gold-nomatch ns_bits_r
gold-nomatch factor_r
gate-nomatch nominal_timer_r
gate-nomatch ns_bits_r
gate-nomatch factor_r

[strategy pdr]
use sby
engine abc pdr
