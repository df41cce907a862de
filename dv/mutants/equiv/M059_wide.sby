[options]
mode prove
depth 1
timeout 900

[engines]
smtbmc bitwuzla

[script]
read_slang -DLNH_NO_SVA --top lnh_rx_dpp_strip_miter lnh_pkg.sv lnh_rx_dpp_strip.sv lnh_rx_dpp_strip_mutant.sv M059_miter.sv -G LANES=8 -G QUALIFY_DATA=1
hierarchy -top lnh_rx_dpp_strip_miter
proc
setundef -undriven -anyseq
prep -top lnh_rx_dpp_strip_miter

[files]
../../../rtl/pkg/lnh_pkg.sv
../../../rtl/link/lnh_rx_dpp_strip.sv
../../../build/equiv/M059/lnh_rx_dpp_strip_mutant.sv
M059_miter.sv
