[options]
mode prove
depth 1
timeout 900

[engines]
smtbmc bitwuzla

[script]
read_slang --no-proc -DLNH_NO_SVA --top lnh_buf_slots_miter lnh_pkg.sv lnh_buf_pkg.sv lnh_buf_slots.sv lnh_buf_slots_mutant.sv M084_miter.sv
proc -norom
prep -top lnh_buf_slots_miter

[files]
../../../rtl/pkg/lnh_pkg.sv
../../../rtl/core/lnh_buf_pkg.sv
../../../rtl/core/lnh_buf_slots.sv
../../../build/equiv/M084/lnh_buf_slots_mutant.sv
M084_miter.sv
