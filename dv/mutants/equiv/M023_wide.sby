[options]
mode prove
depth 1
timeout 900

[engines]
smtbmc bitwuzla

[script]
read_slang -DLNH_NO_SVA --top lnh_rx_deframer_miter lnh_pkg.sv lnh_rx_align.sv lnh_rx_scan.sv lnh_rx_dpp_strip.sv lnh_rx_deframer.sv lnh_rx_deframer_mutant.sv M023_miter.sv -G LANES=8 -G UP_WORD=1
prep -top lnh_rx_deframer_miter

[files]
../../../rtl/pkg/lnh_pkg.sv
../../../rtl/link/lnh_rx_align.sv
../../../rtl/link/lnh_rx_scan.sv
../../../rtl/link/lnh_rx_dpp_strip.sv
../../../rtl/link/lnh_rx_deframer.sv
../../../build/equiv/M023/lnh_rx_deframer_mutant.sv
M023_miter.sv
