# The hubs keep these units as modules through synthesis, so that the netlist
# can be counted per unit. Logic is not optimized across their ports.
setattr -mod -set keep_hierarchy 1 \
  {lnh_rx_deframer$*} {lnh_rx_ack$*} {lnh_tx_replay$*} {lnh_tx_framer$*} \
  {lnh_tx_itp_patch$*} {lnh_lmp$*} {lnh_lpm$*} {lnh_sched$*} \
  {lnh_buf_writer$*} {lnh_buf_reader$*} {lnh_buf_bank$*} {lnh_buf_hstore$*} \
  {lnh_buf_slots$*} {lnh_router$*} {lnh_itp$*} {lnh_hubctl$*}
