[options]
mode prove
depth 1
timeout 900

[engines]
smtbmc bitwuzla

[script]
read_slang --no-proc -DLNH_NO_SVA --top lnh_hubctl_mbx_miter lnh_pkg.sv lnh_buf_pkg.sv lnh_fifo.sv lnh_buf_writer.sv lnh_hubctl_mbx.sv lnh_hubctl_mbx_mutant.sv M013_miter.sv
proc -norom
prep -top lnh_hubctl_mbx_miter

[files]
../../../rtl/pkg/lnh_pkg.sv
../../../rtl/core/lnh_buf_pkg.sv
../../../rtl/common/lnh_fifo.sv
../../../rtl/core/lnh_buf_writer.sv
../../../rtl/core/lnh_hubctl_mbx.sv
../../../build/equiv/M013/lnh_hubctl_mbx_mutant.sv
M013_miter.sv
