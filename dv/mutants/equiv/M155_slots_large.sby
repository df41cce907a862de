[options]
mode prove
depth 1
timeout 1800

[engines]
smtbmc bitwuzla

[script]
read_slang -DLNH_NO_SVA --top lnh_buf_slot_bank_fv -G LARGE=1 lnh_pkg.sv lnh_buf_pkg.sv lnh_fifo.sv lnh_buf_writer.sv lnh_buf_slots.sv M155_boxes.sv lnh_buf.sv M155_slots_fv.sv
prep -top lnh_buf_slot_bank_fv
# the readers, the banks and the header store are cut points with free outputs
cutpoint -blackbox
# out-of-range bits of the assembler's part select come out of techmap as x, so they are left free
techmap t:$shiftx
setundef -anyseq
memory_map
opt -fast
opt_clean

[files]
../../../rtl/pkg/lnh_pkg.sv
../../../rtl/core/lnh_buf_pkg.sv
../../../rtl/common/lnh_fifo.sv
../../../rtl/core/lnh_buf_writer.sv
../../../rtl/core/lnh_buf_slots.sv
../../../rtl/core/lnh_buf.sv
M155_boxes.sv
M155_slots_fv.sv
