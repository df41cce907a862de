[tasks]
gen1 harness
gen2 harness
switch harness
x2 harness
x2_window
x2_sixteen harness long
switch_sixteen harness long
ecc_single harness
ecc_double harness
ecc_decode

[options]
~long: timeout 900
long: timeout 1800
mode prove
depth 3

[engines]
smtbmc bitwuzla

[script]
gen1: read_slang -DLNH_NO_SVA -DLNH_FORMAL -G SPEED=0 --top lnh_tx_replay_fv lnh_pkg.sv lnh_secded_pkg.sv lnh_secded_enc.sv lnh_secded_dec.sv lnh_ram_1r1w.sv lnh_tick_timer.sv lnh_tx_credit.sv lnh_tx_hdr_buf.sv lnh_tx_replay.sv lnh_tx_replay_fv_pkg.sv lnh_tx_replay_ref.sv lnh_tx_replay_sva.sv lnh_tx_replay_fv.sv
gen2: read_slang -DLNH_NO_SVA -DLNH_FORMAL -G SPEED=1 --top lnh_tx_replay_fv lnh_pkg.sv lnh_secded_pkg.sv lnh_secded_enc.sv lnh_secded_dec.sv lnh_ram_1r1w.sv lnh_tick_timer.sv lnh_tx_credit.sv lnh_tx_hdr_buf.sv lnh_tx_replay.sv lnh_tx_replay_fv_pkg.sv lnh_tx_replay_ref.sv lnh_tx_replay_sva.sv lnh_tx_replay_fv.sv
switch: read_slang -DLNH_NO_SVA -DLNH_FORMAL -G SPEED=2 --top lnh_tx_replay_fv lnh_pkg.sv lnh_secded_pkg.sv lnh_secded_enc.sv lnh_secded_dec.sv lnh_ram_1r1w.sv lnh_tick_timer.sv lnh_tx_credit.sv lnh_tx_hdr_buf.sv lnh_tx_replay.sv lnh_tx_replay_fv_pkg.sv lnh_tx_replay_ref.sv lnh_tx_replay_sva.sv lnh_tx_replay_fv.sv
switch_sixteen: read_slang -DLNH_NO_SVA -DLNH_FORMAL -G SPEED=2 -G X2=1 -G HDRS=16 --top lnh_tx_replay_fv lnh_pkg.sv lnh_secded_pkg.sv lnh_secded_enc.sv lnh_secded_dec.sv lnh_ram_1r1w.sv lnh_tick_timer.sv lnh_tx_credit.sv lnh_tx_hdr_buf.sv lnh_tx_replay.sv lnh_tx_replay_fv_pkg.sv lnh_tx_replay_ref.sv lnh_tx_replay_sva.sv lnh_tx_replay_fv.sv
x2: read_slang -DLNH_NO_SVA -DLNH_FORMAL -G SPEED=1 -G X2=1 --top lnh_tx_replay_fv lnh_pkg.sv lnh_secded_pkg.sv lnh_secded_enc.sv lnh_secded_dec.sv lnh_ram_1r1w.sv lnh_tick_timer.sv lnh_tx_credit.sv lnh_tx_hdr_buf.sv lnh_tx_replay.sv lnh_tx_replay_fv_pkg.sv lnh_tx_replay_ref.sv lnh_tx_replay_sva.sv lnh_tx_replay_fv.sv
x2_sixteen: read_slang -DLNH_NO_SVA -DLNH_FORMAL -G SPEED=1 -G X2=1 -G HDRS=16 --top lnh_tx_replay_fv lnh_pkg.sv lnh_secded_pkg.sv lnh_secded_enc.sv lnh_secded_dec.sv lnh_ram_1r1w.sv lnh_tick_timer.sv lnh_tx_credit.sv lnh_tx_hdr_buf.sv lnh_tx_replay.sv lnh_tx_replay_fv_pkg.sv lnh_tx_replay_ref.sv lnh_tx_replay_sva.sv lnh_tx_replay_fv.sv
x2_window: read_slang -DLNH_NO_SVA -DLNH_FORMAL -G HDRS=16 --top lnh_tx_replay_window_fv lnh_pkg.sv lnh_secded_pkg.sv lnh_secded_enc.sv lnh_tx_replay_window_dec.sv lnh_ram_1r1w.sv lnh_tick_timer.sv lnh_tx_credit.sv lnh_tx_hdr_buf.sv lnh_tx_replay.sv lnh_tx_replay_window_fv.sv
ecc_single: read_slang -DLNH_NO_SVA -DLNH_FORMAL -G SPEED=2 -G ERRORS=1 --top lnh_tx_replay_fv lnh_pkg.sv lnh_secded_pkg.sv lnh_secded_enc.sv lnh_secded_dec_flip.sv lnh_ram_1r1w.sv lnh_tick_timer.sv lnh_tx_credit.sv lnh_tx_hdr_buf.sv lnh_tx_replay.sv lnh_tx_replay_fv_pkg.sv lnh_tx_replay_ref.sv lnh_tx_replay_sva.sv lnh_tx_replay_fv.sv
ecc_double: read_slang -DLNH_NO_SVA -DLNH_FORMAL -G SPEED=2 -G ERRORS=2 --top lnh_tx_replay_fv lnh_pkg.sv lnh_secded_pkg.sv lnh_secded_enc.sv lnh_secded_dec_flip.sv lnh_ram_1r1w.sv lnh_tick_timer.sv lnh_tx_credit.sv lnh_tx_hdr_buf.sv lnh_tx_replay.sv lnh_tx_replay_fv_pkg.sv lnh_tx_replay_ref.sv lnh_tx_replay_sva.sv lnh_tx_replay_fv.sv
ecc_decode: ! sed 's/^module lnh_secded_dec$/module lnh_secded_dec_core/' lnh_secded_dec.sv > lnh_secded_dec_core.sv
ecc_decode: read_slang -DLNH_NO_SVA -DLNH_FORMAL --top lnh_secded_dec_fv lnh_pkg.sv lnh_secded_pkg.sv lnh_secded_enc.sv lnh_secded_dec_core.sv lnh_secded_dec_flip.sv lnh_secded_dec_fv.sv
harness: prep -top lnh_tx_replay_fv
x2_window: prep -top lnh_tx_replay_window_fv
ecc_decode: prep -top lnh_secded_dec_fv

[files]
../rtl/pkg/lnh_pkg.sv
../rtl/common/lnh_secded_pkg.sv
../rtl/common/lnh_secded_enc.sv
../rtl/common/lnh_secded_dec.sv
../rtl/common/lnh_ram_1r1w.sv
../rtl/common/lnh_tick_timer.sv
../rtl/link/lnh_tx_credit.sv
../rtl/link/lnh_tx_hdr_buf.sv
../rtl/link/lnh_tx_replay.sv
lnh_tx_replay_fv_pkg.sv
lnh_tx_replay_ref.sv
lnh_tx_replay_sva.sv
lnh_tx_replay_fv.sv
lnh_secded_dec_flip.sv
lnh_secded_dec_fv.sv
lnh_tx_replay_window_fv.sv
lnh_tx_replay_window_dec.sv
