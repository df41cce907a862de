[gold]
read_slang -DLNH_NO_SVA -DSYNTHESIS ../../../rtl/pkg/lnh_pkg.sv ../../../rtl/common/lnh_ram_1r1w.sv ../../../rtl/common/lnh_tick_timer.sv ../../../rtl/common/lnh_secded_pkg.sv ../../../rtl/common/lnh_secded_enc.sv ../../../rtl/common/lnh_secded_dec.sv ../../../rtl/link/lnh_tx_credit.sv ../../../rtl/link/lnh_tx_hdr_buf.sv ../../../rtl/link/lnh_tx_replay.sv --top lnh_tx_replay
prep -top lnh_tx_replay
flatten
memory_map

[gate]
read_slang -DLNH_NO_SVA -DSYNTHESIS ../../../rtl/pkg/lnh_pkg.sv ../../../rtl/common/lnh_ram_1r1w.sv ../../../rtl/common/lnh_tick_timer.sv ../../../rtl/common/lnh_secded_pkg.sv ../../../rtl/common/lnh_secded_enc.sv ../../../rtl/common/lnh_secded_dec.sv ../../../build/mutants/M004/rtl/link/lnh_tx_credit.sv ../../../rtl/link/lnh_tx_hdr_buf.sv ../../../rtl/link/lnh_tx_replay.sv --top lnh_tx_replay
prep -top lnh_tx_replay
flatten
memory_map

[strategy simple]
use sat
depth 5
