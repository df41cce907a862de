// a packet from the controller sets MBX_TX_DONE once its buffer is released

task automatic irq_mailbox_done();
  bit [31:0] status;
  bit [31:0] busy;
  int waited;

  reg_write(RegIrqStatus, 32'h8);
  reg_write(RegIrqEnable, 32'h8);
  expect_irq(0, "MBX_TX_DONE before the packet");
  mailbox_send(64, 1);

  // IRQ_STATUS is read before MBX_TX_STATUS, so a BUSY seen after it means the buffer was not yet released
  waited = 0;
  do begin
    reg_read(RegIrqStatus, status);
    reg_read(RegMbxTxStatus, busy);
    if (busy[0] && status[3]) fail("MBX_TX_DONE is set while MBX_TX_STATUS.BUSY is 1");
    waited++;
  end while (busy[0] && waited < 5000);
  if (busy[0]) begin
    fail("MBX_TX_STATUS stayed busy after the mailbox packet");
    return;
  end

  reg_read(RegIrqStatus, status);
  if (!status[3]) fail("MBX_TX_DONE is not set after the mailbox buffer was released");
  expect_irq(1, "MBX_TX_DONE enabled");
  reg_write(RegIrqStatus, 32'h8);
  reg_read(RegIrqStatus, status);
  if (status[3]) fail("MBX_TX_DONE is still set after its clear");
  expect_irq(0, "MBX_TX_DONE cleared");
  reg_write(RegIrqEnable, 32'h0);
  wait_idle(100_000, "mailbox packet");
endtask

// the hub draws LBAD for a header that its partner is resending. The first send of a TP fails its CRC, and in
// the replay that follows the second resent header fails again, so the host meets the second LBAD with its
// oldest unacknowledged header already resent.
task automatic lbad_in_partner_replay();
  lnh_tb_link link;
  lnh_tb_packet packet;
  int value;
  int lbad_before;
  int replays_before;
  int during_before;

  link = ports[0].link;
  counter(0, CntHdrErr, value);
  counter(0, CntLbadSent, value);
  counter(0, CntRecovery, value);
  lbad_before = link.lbad_received;
  replays_before = link.replays;
  during_before = link.lbad_during_replay;

  // the TP holds the host's only Type 1 credit, so the two headers behind it are DPHs
  link.tx_corrupt_resend = 1;
  packet = ports[0].agent.start(0, 1, 0);
  packet.fault = FaultHeaderCrc;
  host_to(2, 1, 64);
  host_to(3, 1, 64);
  wait_idle(200_000, "LBAD during the host's replay");

  if (link.tx_corrupt_resend != -1) fail("LBAD during the host's replay: the second resent header was never sent");
  if (link.lbad_received != lbad_before + 2) begin
    fail($sformatf("LBAD during the host's replay: the host received %0d LBAD, expected 2",
                   link.lbad_received - lbad_before));
  end
  if (link.replays != replays_before + 2) begin
    fail($sformatf("LBAD during the host's replay: the host replayed %0d times, expected 2",
                   link.replays - replays_before));
  end
  if (link.lbad_during_replay != during_before + 1) begin
    fail("LBAD during the host's replay: the second LBAD did not find the oldest header resent");
  end
  expect_count(0, CntHdrErr, 2, "HDR_ERR", "LBAD during the host's replay");
  expect_count(0, CntLbadSent, 2, "LBAD_SENT", "LBAD during the host's replay");
  expect_count(0, CntRecovery, 0, "RECOVERY", "LBAD during the host's replay");
  sb.check_drained("LBAD during the host's replay");
endtask
