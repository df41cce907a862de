[options]
mode prove
depth 2
timeout 900

[engines]
smtbmc bitwuzla

[script]
read_slang -DLNH_NO_SVA --top lnh_tx_itp_patch_miter lnh_pkg.sv lnh_tx_itp_patch.sv lnh_tx_itp_patch_mutant.sv M039_miter.sv
prep -top lnh_tx_itp_patch_miter

[files]
../../../rtl/pkg/lnh_pkg.sv
../../../rtl/link/lnh_tx_itp_patch.sv
../../../build/equiv/M039/lnh_tx_itp_patch_mutant.sv
M039_miter.sv
