[tasks]
gen1
gen2
switch

[options]
timeout 1800
mode prove

[engines]
abc pdr

[script]
gen1: read_slang -DLNH_NO_SVA -DLNH_FORMAL -G SPEED=0 --top lnh_rx_ack_fv lnh_pkg.sv lnh_fifo.sv lnh_rx_ack.sv lnh_rx_ack_sva.sv lnh_rx_ack_fv.sv
gen2: read_slang -DLNH_NO_SVA -DLNH_FORMAL -G SPEED=1 --top lnh_rx_ack_fv lnh_pkg.sv lnh_fifo.sv lnh_rx_ack.sv lnh_rx_ack_sva.sv lnh_rx_ack_fv.sv
switch: read_slang -DLNH_NO_SVA -DLNH_FORMAL -G SPEED=2 --top lnh_rx_ack_fv lnh_pkg.sv lnh_fifo.sv lnh_rx_ack.sv lnh_rx_ack_sva.sv lnh_rx_ack_fv.sv
prep -top lnh_rx_ack_fv

[files]
../rtl/pkg/lnh_pkg.sv
../rtl/common/lnh_fifo.sv
../rtl/link/lnh_rx_ack.sv
lnh_rx_ack_sva.sv
lnh_rx_ack_fv.sv
