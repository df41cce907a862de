[tasks]
small
large
small_owner
large_owner
small_arbiters
large_arbiters
small_owner_cover

[options]
small: mode bmc
small: depth 30
small: timeout 1800
large: mode bmc
large: depth 30
large: timeout 1800
small_owner: mode bmc
small_owner: depth 30
small_owner: timeout 1800
large_owner: mode bmc
large_owner: depth 30
large_owner: timeout 1800
small_arbiters: mode bmc
small_arbiters: depth 30
small_arbiters: timeout 1800
large_arbiters: mode bmc
large_arbiters: depth 30
large_arbiters: timeout 1800
small_owner_cover: mode cover
small_owner_cover: depth 30
small_owner_cover: timeout 900

[engines]
small: abc bmc3
large: abc bmc3
small_owner: abc bmc3
large_owner: abc bmc3
small_arbiters: abc bmc3
large_arbiters: abc bmc3
small_owner_cover: smtbmc yices

[script]
small: read_slang -DLNH_NO_SVA -DLNH_FORMAL -G NUM_PORTS=5 -G BANKS=2 -G LINES=5 -G ENDPOINT=1 -G SLOTS=3 -G GRANTS=1 --top lnh_buf_writer_fv lnh_pkg.sv lnh_buf_pkg.sv lnh_fifo.sv lnh_buf_writer.sv lnh_buf_writer_fv.sv
large: read_slang -DLNH_NO_SVA -DLNH_FORMAL -G NUM_PORTS=8 -G BANKS=4 -G LINES=6 -G ENDPOINT=1 -G SLOTS=3 -G GRANTS=1 --top lnh_buf_writer_fv lnh_pkg.sv lnh_buf_pkg.sv lnh_fifo.sv lnh_buf_writer.sv lnh_buf_writer_fv.sv
small_owner: read_slang -DLNH_NO_SVA -DLNH_FORMAL -G NUM_PORTS=5 -G BANKS=2 -G LINES=6 -G ENDPOINT=0 -G SLOTS=3 -G GRANTS=1 --top lnh_buf_writer_fv lnh_pkg.sv lnh_buf_pkg.sv lnh_fifo.sv lnh_buf_writer.sv lnh_buf_writer_fv.sv
large_owner: read_slang -DLNH_NO_SVA -DLNH_FORMAL -G NUM_PORTS=8 -G BANKS=4 -G LINES=7 -G ENDPOINT=0 -G SLOTS=5 -G GRANTS=1 --top lnh_buf_writer_fv lnh_pkg.sv lnh_buf_pkg.sv lnh_fifo.sv lnh_buf_writer.sv lnh_buf_writer_fv.sv
small_arbiters: read_slang -DLNH_NO_SVA -DLNH_FORMAL -G NUM_PORTS=5 -G BANKS=2 -G LINES=6 -G ENDPOINT=0 -G SLOTS=3 -G GRANTS=2 --top lnh_buf_writer_fv lnh_pkg.sv lnh_buf_pkg.sv lnh_fifo.sv lnh_rr_arb.sv lnh_buf_arb.sv lnh_buf_writer.sv lnh_buf_writer_fv.sv
large_arbiters: read_slang -DLNH_NO_SVA -DLNH_FORMAL -G NUM_PORTS=8 -G BANKS=4 -G LINES=7 -G ENDPOINT=0 -G SLOTS=5 -G GRANTS=2 --top lnh_buf_writer_fv lnh_pkg.sv lnh_buf_pkg.sv lnh_fifo.sv lnh_rr_arb.sv lnh_buf_arb.sv lnh_buf_writer.sv lnh_buf_writer_fv.sv
small_owner_cover: read_slang -DLNH_NO_SVA -DLNH_FORMAL -G NUM_PORTS=5 -G BANKS=2 -G LINES=5 -G ENDPOINT=0 -G SLOTS=3 -G GRANTS=1 --top lnh_buf_writer_fv lnh_pkg.sv lnh_buf_pkg.sv lnh_fifo.sv lnh_buf_writer.sv lnh_buf_writer_fv.sv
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
