[gold]
read_slang -DLNH_NO_SVA -DSYNTHESIS ../../../rtl/pkg/lnh_pkg.sv ../../../rtl/common/lnh_fifo.sv ../../../rtl/common/lnh_rr_arb.sv ../../../rtl/core/lnh_hubctl_lmp.sv --top lnh_hubctl_lmp
prep -top lnh_hubctl_lmp
flatten
memory_map

[gate]
read_slang -DLNH_NO_SVA -DSYNTHESIS ../../../rtl/pkg/lnh_pkg.sv ../../../rtl/common/lnh_fifo.sv ../../../rtl/common/lnh_rr_arb.sv ../../../build/mutants/M046/rtl/core/lnh_hubctl_lmp.sv --top lnh_hubctl_lmp
prep -top lnh_hubctl_lmp
flatten
memory_map

[strategy simple]
use sat
depth 5

[match lnh_hubctl_lmp]
gold-nomatch lpm_hit
gate-nomatch lpm_hit
