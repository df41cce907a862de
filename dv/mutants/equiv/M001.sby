[options]
mode prove
depth 1
timeout 900

[engines]
smtbmc bitwuzla

[script]
read_slang -DLNH_NO_SVA --top lnh_rx_ack_miter lnh_pkg.sv lnh_fifo.sv lnh_rx_ack.sv lnh_rx_ack_mutant.sv lnh_rx_ack_miter.sv -G QUALIFY_BIND=0
prep -top lnh_rx_ack_miter

[files]
../../../rtl/pkg/lnh_pkg.sv
../../../rtl/common/lnh_fifo.sv
../../../rtl/link/lnh_rx_ack.sv
../../../build/equiv/M001/lnh_rx_ack_mutant.sv
lnh_rx_ack_miter.sv
