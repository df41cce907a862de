[tasks]
small
large
small_owner
large_owner
small_arbiters
large_arbiters
small_owner_cover

[options]
timeout 180
~small_owner_cover: mode prove
small_owner_cover: mode cover
small_owner_cover: depth 50

[engines]
~small_owner_cover: abc pdr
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
