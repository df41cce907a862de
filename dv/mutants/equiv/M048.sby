[options]
mode prove
depth 1
timeout 900

[engines]
smtbmc bitwuzla

[script]
read_slang -DLNH_NO_SVA --top lnh_buf_bank_miter lnh_pkg.sv lnh_secded_pkg.sv lnh_rr_arb.sv lnh_secded_enc.sv lnh_secded_dec.sv lnh_ram_1p_box.sv lnh_buf_pkg.sv lnh_buf_arb.sv lnh_buf_bank.sv lnh_buf_bank_mutant.sv M048_miter.sv
prep -top lnh_buf_bank_miter
cutpoint -blackbox

[files]
../../../rtl/pkg/lnh_pkg.sv
../../../rtl/common/lnh_secded_pkg.sv
../../../rtl/common/lnh_rr_arb.sv
../../../rtl/common/lnh_secded_enc.sv
../../../rtl/common/lnh_secded_dec.sv
lnh_ram_1p_box.sv
../../../rtl/core/lnh_buf_pkg.sv
../../../rtl/core/lnh_buf_arb.sv
../../../rtl/core/lnh_buf_bank.sv
../../../build/equiv/M048/lnh_buf_bank_mutant.sv
M048_miter.sv
