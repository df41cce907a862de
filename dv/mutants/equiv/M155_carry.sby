[options]
mode prove
depth 2
timeout 1800

[engines]
smtbmc yices

[script]
read_slang -DLNH_NO_SVA --top lnh_buf_reader_carry_fv lnh_pkg.sv lnh_buf_pkg.sv lnh_fifo.sv lnh_buf_reader_ecc.sv lnh_buf_reader.sv M155_carry_fv.sv
prep -top lnh_buf_reader_carry_fv
memory_map
opt -fast
opt_clean

[files]
../../../rtl/pkg/lnh_pkg.sv
../../../rtl/core/lnh_buf_pkg.sv
../../../rtl/common/lnh_fifo.sv
../../../rtl/core/lnh_buf_reader_ecc.sv
../../../rtl/core/lnh_buf_reader.sv
M155_carry_fv.sv
