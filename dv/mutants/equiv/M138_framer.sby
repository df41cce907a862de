[options]
mode prove
depth 1
timeout 900

[engines]
smtbmc bitwuzla

[script]
read_slang -DLNH_NO_SVA --top lnh_tx_framer_crc_fv lnh_pkg.sv lnh_skid.sv lnh_tick_timer.sv lnh_tx_fr_lcmd.sv lnh_tx_fr_read.sv lnh_tx_fr_tail.sv lnh_tx_pack.sv lnh_tx_framer.sv M138_framer_fv.sv -G UP_WORD=0
prep -top lnh_tx_framer_crc_fv

[files]
../../../rtl/pkg/lnh_pkg.sv
../../../rtl/common/lnh_skid.sv
../../../rtl/common/lnh_tick_timer.sv
../../../rtl/link/lnh_tx_fr_lcmd.sv
../../../rtl/link/lnh_tx_fr_read.sv
../../../rtl/link/lnh_tx_fr_tail.sv
../../../rtl/link/lnh_tx_pack.sv
../../../rtl/link/lnh_tx_framer.sv
M138_framer_fv.sv
