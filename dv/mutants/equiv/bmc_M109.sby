[options]
mode bmc
depth 15
timeout 3600

[engines]
smtbmc bitwuzla

[script]
read_slang -DLNH_NO_SVA -DMITER_OUTPUTS_ONLY --top lnh_tx_framer_miter lnh_pkg.sv lnh_skid.sv lnh_tick_timer.sv lnh_tx_fr_lcmd.sv lnh_tx_fr_read.sv lnh_tx_fr_tail.sv lnh_tx_pack.sv lnh_tx_framer.sv lnh_tx_framer_mutant.sv M109_miter.sv
prep -top lnh_tx_framer_miter

[files]
../../../rtl/pkg/lnh_pkg.sv
../../../rtl/common/lnh_skid.sv
../../../rtl/common/lnh_tick_timer.sv
../../../rtl/link/lnh_tx_fr_lcmd.sv
../../../rtl/link/lnh_tx_fr_read.sv
../../../rtl/link/lnh_tx_fr_tail.sv
../../../rtl/link/lnh_tx_pack.sv
../../../rtl/link/lnh_tx_framer.sv
../../../build/equiv/M109/lnh_tx_framer_mutant.sv
M109_miter.sv
