[gold]
read_slang -DLNH_NO_SVA -DSYNTHESIS ../../../rtl/pkg/lnh_pkg.sv ../../../rtl/core/lnh_buf_pkg.sv ../../../rtl/common/lnh_fifo.sv ../../../rtl/common/lnh_skid.sv ../../../rtl/common/lnh_rr_arb.sv ../../../rtl/core/lnh_sched.sv --top lnh_sched
prep -top lnh_sched
flatten
memory_map

[gate]
read_slang -DLNH_NO_SVA -DSYNTHESIS ../../../rtl/pkg/lnh_pkg.sv ../../../rtl/core/lnh_buf_pkg.sv ../../../rtl/common/lnh_fifo.sv ../../../rtl/common/lnh_skid.sv ../../../rtl/common/lnh_rr_arb.sv ../../../build/mutants/M073/rtl/core/lnh_sched.sv --top lnh_sched
prep -top lnh_sched
flatten
memory_map

[strategy simple]
use sat
depth 5
