[tasks]
small
large
small_owner
large_owner
small_arbiters
large_arbiters
small_owner_cover

[options]
small: mode prove
large: mode prove
large_owner: mode prove
small_arbiters: mode prove
large_arbiters: mode prove
small_owner: mode bmc
small_owner: depth 64
small_owner_cover: mode cover
small_owner_cover: depth 27
small: timeout 180
large: timeout 180
large_owner: timeout 180
small_arbiters: timeout 180
large_arbiters: timeout 180
small_owner: timeout 600
small_owner_cover: timeout 420

[engines]
small: abc pdr
large: abc pdr
large_owner: abc pdr
small_arbiters: abc pdr
large_arbiters: abc pdr
small_owner: abc bmc3
small_owner_cover: smtbmc yices

[script]
small: read_slang -DLNH_NO_SVA -DLNH_FORMAL -G NUM_PORTS=5 -G BANKS=2 -G LINES=4 --top lnh_buf_writer_fv lnh_pkg.sv lnh_buf_pkg.sv lnh_fifo.sv lnh_buf_writer.sv lnh_buf_writer_fv.sv
small_owner: read_slang -DLNH_NO_SVA -DLNH_FORMAL -G NUM_PORTS=5 -G BANKS=2 -G LINES=4 -G GRANTS=1 --top lnh_buf_writer_fv lnh_pkg.sv lnh_buf_pkg.sv lnh_fifo.sv lnh_buf_writer.sv lnh_buf_writer_fv.sv
small_owner_cover: read_slang -DLNH_NO_SVA -DLNH_FORMAL -G NUM_PORTS=5 -G BANKS=2 -G LINES=4 -G GRANTS=1 --top lnh_buf_writer_fv lnh_pkg.sv lnh_buf_pkg.sv lnh_fifo.sv lnh_buf_writer.sv lnh_buf_writer_fv.sv
large_owner: read_slang -DLNH_NO_SVA -DLNH_FORMAL -G NUM_PORTS=8 -G BANKS=4 -G LINES=5 -G GRANTS=1 --top lnh_buf_writer_fv lnh_pkg.sv lnh_buf_pkg.sv lnh_fifo.sv lnh_buf_writer.sv lnh_buf_writer_fv.sv
small_arbiters: read_slang -DLNH_NO_SVA -DLNH_FORMAL -G NUM_PORTS=5 -G BANKS=2 -G LINES=4 -G GRANTS=2 --top lnh_buf_writer_fv lnh_pkg.sv lnh_buf_pkg.sv lnh_fifo.sv lnh_rr_arb.sv lnh_buf_arb.sv lnh_buf_writer.sv lnh_buf_writer_fv.sv
large_arbiters: read_slang -DLNH_NO_SVA -DLNH_FORMAL -G NUM_PORTS=8 -G BANKS=4 -G LINES=5 -G GRANTS=2 --top lnh_buf_writer_fv lnh_pkg.sv lnh_buf_pkg.sv lnh_fifo.sv lnh_rr_arb.sv lnh_buf_arb.sv lnh_buf_writer.sv lnh_buf_writer_fv.sv
large: read_slang -DLNH_NO_SVA -DLNH_FORMAL -G NUM_PORTS=8 -G BANKS=4 -G LINES=5 --top lnh_buf_writer_fv lnh_pkg.sv lnh_buf_pkg.sv lnh_fifo.sv lnh_buf_writer.sv lnh_buf_writer_fv.sv
prep -top lnh_buf_writer_fv
# out-of-range bits of the assembler's part select come out of techmap as x, so they are left free
techmap t:$shiftx
setundef -anyseq
# the data bytes and the window leave no logic in the properties once memories are flattened
memory_map
opt -fast
opt_clean

[files]
../rtl/pkg/lnh_pkg.sv
../rtl/core/lnh_buf_pkg.sv
../rtl/common/lnh_fifo.sv
../rtl/common/lnh_rr_arb.sv
../rtl/core/lnh_buf_arb.sv
../rtl/core/lnh_buf_writer.sv
lnh_buf_writer_fv.sv
