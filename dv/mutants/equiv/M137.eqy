[gold]
read_slang -DLNH_NO_SVA -DSYNTHESIS ../../../rtl/pkg/lnh_pkg.sv ../../../rtl/common/lnh_skid.sv ../../../rtl/common/lnh_tick_timer.sv ../../../rtl/link/lnh_tx_fr_lcmd.sv ../../../rtl/link/lnh_tx_fr_read.sv ../../../rtl/link/lnh_tx_fr_tail.sv ../../../rtl/link/lnh_tx_pack.sv ../../../rtl/link/lnh_tx_framer.sv M022_widths.sv --top lnh_tx_framer_widths
prep -top lnh_tx_framer_widths
flatten
memory_map

[gate]
read_slang -DLNH_NO_SVA -DSYNTHESIS ../../../rtl/pkg/lnh_pkg.sv ../../../rtl/common/lnh_skid.sv ../../../rtl/common/lnh_tick_timer.sv ../../../rtl/link/lnh_tx_fr_lcmd.sv ../../../rtl/link/lnh_tx_fr_read.sv ../../../rtl/link/lnh_tx_fr_tail.sv ../../../build/mutants/M137/rtl/link/lnh_tx_pack.sv ../../../rtl/link/lnh_tx_framer.sv M022_widths.sv --top lnh_tx_framer_widths
prep -top lnh_tx_framer_widths
flatten
memory_map

[strategy simple]
use sat
depth 5
