[tasks]
one_port
port0_five
small
large

[options]
~large: timeout 600
large: timeout 1800
mode prove

[engines]
abc pdr

[script]
one_port: read_slang -DLNH_NO_SVA -DLNH_FORMAL -G NUM_PORTS=1 -G NUM_SLOTS=4 -G NUM_REL=4 --top lnh_buf_slots_fv lnh_pkg.sv lnh_buf_pkg.sv lnh_buf_slots.sv lnh_buf_slots_sva.sv lnh_buf_slots_fv.sv
port0_five: read_slang -DLNH_NO_SVA -DLNH_FORMAL -G NUM_PORTS=1 -G NUM_SLOTS=6 -G NUM_REL=4 -G PORT0_SLOTS=5 --top lnh_buf_slots_fv lnh_pkg.sv lnh_buf_pkg.sv lnh_buf_slots.sv lnh_buf_slots_sva.sv lnh_buf_slots_fv.sv
small: read_slang -DLNH_NO_SVA -DLNH_FORMAL -G NUM_PORTS=5 -G NUM_SLOTS=16 -G NUM_REL=12 --top lnh_buf_slots_fv lnh_pkg.sv lnh_buf_pkg.sv lnh_buf_slots.sv lnh_buf_slots_sva.sv lnh_buf_slots_fv.sv
large: read_slang -DLNH_NO_SVA -DLNH_FORMAL -G NUM_PORTS=8 -G NUM_SLOTS=27 -G NUM_REL=18 -G PORT0_SLOTS=5 --top lnh_buf_slots_fv lnh_pkg.sv lnh_buf_pkg.sv lnh_buf_slots.sv lnh_buf_slots_sva.sv lnh_buf_slots_fv.sv
prep -top lnh_buf_slots_fv

[files]
../rtl/pkg/lnh_pkg.sv
../rtl/core/lnh_buf_pkg.sv
../rtl/core/lnh_buf_slots.sv
lnh_buf_slots_sva.sv
lnh_buf_slots_fv.sv
