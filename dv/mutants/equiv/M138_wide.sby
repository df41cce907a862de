[options]
mode prove
depth 1
timeout 900

[engines]
smtbmc bitwuzla

[script]
read_slang -DLNH_NO_SVA --top lnh_tx_fr_tail_miter lnh_pkg.sv lnh_tx_fr_tail.sv lnh_tx_fr_tail_mutant.sv M138_miter.sv -G LANES=8 -G CRC_BOUNDS=0
prep -top lnh_tx_fr_tail_miter

[files]
../../../rtl/pkg/lnh_pkg.sv
../../../rtl/link/lnh_tx_fr_tail.sv
../../../build/equiv/M138/lnh_tx_fr_tail_mutant.sv
M138_miter.sv
