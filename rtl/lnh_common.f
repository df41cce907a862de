pkg/lnh_pkg.sv
common/lnh_secded_pkg.sv
core/lnh_buf_pkg.sv
common/lnh_fifo.sv
common/lnh_skid.sv
common/lnh_rr_arb.sv
common/lnh_ram_1p.sv
common/lnh_ram_1r1w.sv
common/lnh_secded_enc.sv
common/lnh_secded_dec.sv
common/lnh_rst_sync.sv
common/lnh_tick_timer.sv
link/lnh_rx_align.sv
link/lnh_rx_scan.sv
link/lnh_rx_deframer.sv
link/lnh_rx_dpp_strip.sv
link/lnh_rx_ack.sv
link/lnh_tx_credit.sv
link/lnh_tx_hdr_buf.sv
link/lnh_tx_replay.sv
link/lnh_tx_pack.sv
link/lnh_tx_fr_lcmd.sv
link/lnh_tx_fr_read.sv
link/lnh_tx_fr_tail.sv
link/lnh_tx_framer.sv
link/lnh_lpm.sv
link/lnh_tx_itp_patch.sv
link/lnh_lmp.sv
core/lnh_buf_arb.sv
core/lnh_buf_bank.sv
core/lnh_buf_hstore.sv
core/lnh_buf_reader_ecc.sv
core/lnh_buf_reader.sv
core/lnh_buf_slots.sv
core/lnh_buf_writer.sv
core/lnh_buf.sv
core/lnh_router.sv
core/lnh_sched.sv
core/lnh_itp.sv
core/lnh_hubctl_counter.sv
core/lnh_hubctl_mbx.sv
core/lnh_hubctl_lmp.sv
core/lnh_hubctl.sv
top/lnh_port.sv
top/lnh_hub.sv
