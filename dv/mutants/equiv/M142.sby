[options]
mode prove
depth 1
timeout 900

[engines]
smtbmc bitwuzla

[script]
read_slang -DLNH_NO_SVA --top lnh_tx_framer_miter lnh_pkg.sv lnh_skid.sv lnh_tick_timer.sv lnh_tx_fr_lcmd.sv lnh_tx_fr_read.sv lnh_tx_fr_tail.sv lnh_tx_pack.sv lnh_tx_framer.sv lnh_tx_framer_mutant.sv M142_miter.sv
prep -top lnh_tx_framer_miter
cutpoint w:*.crc_word_q w:*u_tail.crc_after

[files]
../../../rtl/pkg/lnh_pkg.sv
../../../rtl/common/lnh_skid.sv
../../../rtl/common/lnh_tick_timer.sv
../../../rtl/link/lnh_tx_fr_lcmd.sv
../../../rtl/link/lnh_tx_fr_read.sv
../../../rtl/link/lnh_tx_fr_tail.sv
../../../rtl/link/lnh_tx_pack.sv
../../../rtl/link/lnh_tx_framer.sv
../../../build/equiv/M142/lnh_tx_framer_mutant.sv
M142_miter.sv
