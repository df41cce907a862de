[options]
mode prove
depth 1
timeout 900

[engines]
smtbmc bitwuzla

[script]
read_slang -DLNH_NO_SVA --top lnh_buf_writer_miter -G ENDPOINT=1 lnh_pkg.sv lnh_buf_pkg.sv lnh_fifo.sv lnh_buf_writer.sv lnh_buf_writer_mutant.sv M155_miter.sv
prep -top lnh_buf_writer_miter

[files]
../../../rtl/pkg/lnh_pkg.sv
../../../rtl/core/lnh_buf_pkg.sv
../../../rtl/common/lnh_fifo.sv
../../../rtl/core/lnh_buf_writer.sv
../../../build/equiv/M155/lnh_buf_writer_mutant.sv
M155_miter.sv
