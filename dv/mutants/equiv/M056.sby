[options]
mode prove
depth 1
timeout 900

[engines]
smtbmc bitwuzla

[script]
read_slang -DLNH_NO_SVA --top lnh_rx_deframer_fill_fv lnh_pkg.sv lnh_rx_align.sv lnh_rx_scan.sv lnh_rx_dpp_strip.sv lnh_rx_deframer.sv lnh_rx_scan_mutant.sv M056_fv.sv
prep -top lnh_rx_deframer_fill_fv

[files]
../../../rtl/pkg/lnh_pkg.sv
../../../rtl/link/lnh_rx_align.sv
../../../rtl/link/lnh_rx_scan.sv
../../../rtl/link/lnh_rx_dpp_strip.sv
../../../rtl/link/lnh_rx_deframer.sv
../../../build/equiv/M056/lnh_rx_scan_mutant.sv
M056_fv.sv
