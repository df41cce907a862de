[gold]
read_slang -DLNH_NO_SVA -DSYNTHESIS ../../../rtl/pkg/lnh_pkg.sv ../../../rtl/link/lnh_tx_pack.sv M137_widths.sv --top lnh_tx_pack_widths
prep -top lnh_tx_pack_widths
flatten

[gate]
read_slang -DLNH_NO_SVA -DSYNTHESIS ../../../rtl/pkg/lnh_pkg.sv ../../../build/mutants/M137/rtl/link/lnh_tx_pack.sv M137_widths.sv --top lnh_tx_pack_widths
prep -top lnh_tx_pack_widths
flatten

[strategy simple]
use sat
depth 5
