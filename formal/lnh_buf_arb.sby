[tasks]
four_bank0
four_bank1
small
large

[options]
mode prove

[engines]
# scorr keeps the reachable behaviour, so the proof holds for the plain model
~large: abc pdr
large: abc scleanup; dc2; scorr; dc2; pdr

[script]
four_bank0: read_slang -DLNH_NO_SVA -DLNH_FORMAL -G NUM_REQ=4 -G BANKS=2 -G BANK=0 --top lnh_buf_arb_fv lnh_rr_arb.sv lnh_buf_arb.sv lnh_buf_arb_sva.sv lnh_buf_arb_fv.sv
four_bank1: read_slang -DLNH_NO_SVA -DLNH_FORMAL -G NUM_REQ=4 -G BANKS=2 -G BANK=1 --top lnh_buf_arb_fv lnh_rr_arb.sv lnh_buf_arb.sv lnh_buf_arb_sva.sv lnh_buf_arb_fv.sv
small: read_slang -DLNH_NO_SVA -DLNH_FORMAL -G NUM_REQ=12 -G BANKS=2 -G BANK=1 --top lnh_buf_arb_fv lnh_rr_arb.sv lnh_buf_arb.sv lnh_buf_arb_sva.sv lnh_buf_arb_fv.sv
large: read_slang -DLNH_NO_SVA -DLNH_FORMAL -G NUM_REQ=18 -G BANKS=4 -G BANK=3 --top lnh_buf_arb_fv lnh_rr_arb.sv lnh_buf_arb.sv lnh_buf_arb_sva.sv lnh_buf_arb_fv.sv
prep -top lnh_buf_arb_fv

[files]
../rtl/common/lnh_rr_arb.sv
../rtl/core/lnh_buf_arb.sv
lnh_buf_arb_sva.sv
lnh_buf_arb_fv.sv
