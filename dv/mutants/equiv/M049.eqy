[gold]
read_slang -DLNH_NO_SVA -DSYNTHESIS ../../../rtl/pkg/lnh_pkg.sv ../../../rtl/common/lnh_secded_pkg.sv ../../../rtl/common/lnh_rr_arb.sv ../../../rtl/common/lnh_secded_enc.sv ../../../rtl/common/lnh_secded_dec.sv lnh_ram_1p_box.sv ../../../rtl/core/lnh_buf_pkg.sv ../../../rtl/core/lnh_buf_arb.sv ../../../rtl/core/lnh_buf_bank.sv --top lnh_buf_bank
prep -top lnh_buf_bank
flatten

[gate]
read_slang -DLNH_NO_SVA -DSYNTHESIS ../../../rtl/pkg/lnh_pkg.sv ../../../rtl/common/lnh_secded_pkg.sv ../../../rtl/common/lnh_rr_arb.sv ../../../rtl/common/lnh_secded_enc.sv ../../../rtl/common/lnh_secded_dec.sv lnh_ram_1p_box.sv ../../../rtl/core/lnh_buf_pkg.sv ../../../rtl/core/lnh_buf_arb.sv ../../../build/mutants/M049/rtl/core/lnh_buf_bank.sv --top lnh_buf_bank
prep -top lnh_buf_bank
flatten

[strategy simple]
use sat
depth 5

[match lnh_buf_bank]
gold-nomatch fwd_reader
gate-nomatch fwd_reader
gold-nomatch fwd_valid
gate-nomatch fwd_valid
gold-nomatch fwd_grant
gate-nomatch fwd_grant
