[gold]
read_slang -DLNH_NO_SVA -DSYNTHESIS ../../../rtl/pkg/lnh_pkg.sv ../../../rtl/common/lnh_skid.sv ../../../rtl/common/lnh_tick_timer.sv ../../../rtl/link/lnh_tx_framer.sv --top lnh_tx_framer
prep -top lnh_tx_framer
flatten
memory_map

[gate]
read_slang -DLNH_NO_SVA -DSYNTHESIS ../../../rtl/pkg/lnh_pkg.sv ../../../rtl/common/lnh_skid.sv ../../../rtl/common/lnh_tick_timer.sv ../../../build/mutants/M022/rtl/link/lnh_tx_framer.sv --top lnh_tx_framer
prep -top lnh_tx_framer
flatten
memory_map

[strategy simple]
use sat
depth 5
