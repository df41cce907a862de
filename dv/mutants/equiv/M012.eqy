[gold]
read_slang -DLNH_NO_SVA -DSYNTHESIS ../../../rtl/pkg/lnh_pkg.sv ../../../rtl/common/lnh_fifo.sv ../../../rtl/common/lnh_rr_arb.sv ../../../rtl/core/lnh_hubctl_counter.sv ../../../rtl/core/lnh_hubctl_mbx.sv ../../../rtl/core/lnh_hubctl_lmp.sv ../../../rtl/core/lnh_hubctl.sv --top lnh_hubctl
prep -top lnh_hubctl
flatten
memory_map

[gate]
read_slang -DLNH_NO_SVA -DSYNTHESIS ../../../rtl/pkg/lnh_pkg.sv ../../../rtl/common/lnh_fifo.sv ../../../rtl/common/lnh_rr_arb.sv ../../../rtl/core/lnh_hubctl_counter.sv ../../../rtl/core/lnh_hubctl_mbx.sv ../../../rtl/core/lnh_hubctl_lmp.sv ../../../build/mutants/M012/rtl/core/lnh_hubctl.sv --top lnh_hubctl
prep -top lnh_hubctl
flatten
memory_map

[strategy simple]
use sat
depth 5
