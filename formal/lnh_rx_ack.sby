[tasks]
gen1
gen2
switch
x2
x2_switch
x2_small
x2_seven

[options]
timeout 600
mode prove
depth 4

[engines]
smtbmc bitwuzla

[script]
gen1: read_slang -DLNH_NO_SVA -DLNH_FORMAL -G SPEED=0 --top lnh_rx_ack_fv lnh_pkg.sv lnh_fifo.sv lnh_rx_ack.sv lnh_rx_ack_sva.sv lnh_rx_ack_fv.sv
gen2: read_slang -DLNH_NO_SVA -DLNH_FORMAL -G SPEED=1 --top lnh_rx_ack_fv lnh_pkg.sv lnh_fifo.sv lnh_rx_ack.sv lnh_rx_ack_sva.sv lnh_rx_ack_fv.sv
switch: read_slang -DLNH_NO_SVA -DLNH_FORMAL -G SPEED=2 --top lnh_rx_ack_fv lnh_pkg.sv lnh_fifo.sv lnh_rx_ack.sv lnh_rx_ack_sva.sv lnh_rx_ack_fv.sv
x2: read_slang -DLNH_NO_SVA -DLNH_FORMAL -G BUILD=1 -G PORT=0 -G SPEED=1 -G LANES=1 --top lnh_rx_ack_fv lnh_pkg.sv lnh_fifo.sv lnh_rx_ack.sv lnh_rx_ack_sva.sv lnh_rx_ack_fv.sv
x2_switch: read_slang -DLNH_NO_SVA -DLNH_FORMAL -G BUILD=1 -G PORT=0 -G SPEED=2 -G LANES=2 --top lnh_rx_ack_fv lnh_pkg.sv lnh_fifo.sv lnh_rx_ack.sv lnh_rx_ack_sva.sv lnh_rx_ack_fv.sv
x2_small: read_slang -DLNH_NO_SVA -DLNH_FORMAL -G BUILD=0 -G PORT=0 -G SPEED=1 -G LANES=1 --top lnh_rx_ack_fv lnh_pkg.sv lnh_fifo.sv lnh_rx_ack.sv lnh_rx_ack_sva.sv lnh_rx_ack_fv.sv
x2_seven: read_slang -DLNH_NO_SVA -DLNH_FORMAL -G BUILD=2 -G PORT=0 -G SPEED=1 -G LANES=1 --top lnh_rx_ack_fv lnh_pkg.sv lnh_fifo.sv lnh_rx_ack.sv lnh_rx_ack_sva.sv lnh_rx_ack_fv.sv
prep -top lnh_rx_ack_fv

[files]
../rtl/pkg/lnh_pkg.sv
../rtl/common/lnh_fifo.sv
../rtl/link/lnh_rx_ack.sv
lnh_rx_ack_sva.sv
lnh_rx_ack_fv.sv
