[gold]
read_slang -DLNH_NO_SVA -DSYNTHESIS ../../../rtl/pkg/lnh_pkg.sv ../../../rtl/link/lnh_rx_align.sv ../../../rtl/link/lnh_rx_scan.sv ../../../rtl/link/lnh_rx_dpp_strip.sv ../../../rtl/link/lnh_rx_deframer.sv M162_lanes.sv -G UPPER_ONES=0 --top lnh_rx_deframer_lanes
prep -top lnh_rx_deframer_lanes
flatten
memory_map

[gate]
read_slang -DLNH_NO_SVA -DSYNTHESIS ../../../rtl/pkg/lnh_pkg.sv ../../../rtl/link/lnh_rx_align.sv ../../../rtl/link/lnh_rx_scan.sv ../../../rtl/link/lnh_rx_dpp_strip.sv ../../../rtl/link/lnh_rx_deframer.sv M162_lanes.sv -G UPPER_ONES=1 --top lnh_rx_deframer_lanes
prep -top lnh_rx_deframer_lanes
flatten
memory_map

[strategy simple]
use sat
depth 5

[match lnh_rx_deframer_lanes]
gold-nomatch port_sym
gate-nomatch port_sym
gold-nomatch u_deframer.sym_i
gate-nomatch u_deframer.sym_i
gold-nomatch u_deframer.u_align.sym_i
gate-nomatch u_deframer.u_align.sym_i
