module lnh_rx_ack_fv
  import lnh_pkg::*;
#(
    // 0 small build, 1 large build, 2 the small build with seven Type 2 slots on port 0, which no build has
    parameter int unsigned BUILD = 0,
    parameter int unsigned PORT = 1,
    // 0 Gen 1, 1 Gen 2, 2 either, chosen at each link-up
    parameter int unsigned SPEED = 2,
    // 0 x1, 1 x2 on Gen 2, 2 either, chosen at each link-up
    parameter int unsigned LANES = 0,
    localparam lnh_cfg_t SevenCfg = '{
        num_ds: LNH_CFG_SMALL.num_ds,
        pool_banks: LNH_CFG_SMALL.pool_banks,
        up_type2: 3'd7
    },
    localparam lnh_cfg_t CFG = BUILD == 2 ? SevenCfg : BUILD == 1 ? LNH_CFG_LARGE : LNH_CFG_SMALL,
    localparam int unsigned Slots = lnh_port_slots(CFG, PORT)
) (
    input logic             clk_i,
    input logic             rst_ni,
    input logic             go_down_i,
    input logic             go_up_i,
    input logic             enter_u0_i,
    input logic             leave_u0_i,
    input logic             speed_choice_i,
    input logic             lanes_choice_i,
    input logic [      7:0] periodic_tt_choice_i,
    input logic             hdr_choice_i,
    input logic [      1:0] type_choice_i,
    input logic [      2:0] tt_choice_i,
    input logic [      3:0] seq_choice_i,
    input logic             dl_choice_i,
    input logic             df_choice_i,
    input logic [      2:0] depth_choice_i,
    input logic             crc16_ok_i,
    input logic             crc5_ok_i,
    input logic             k_err_i,
    input logic             dph_start_choice_i,
    input logic             replica_ok_choice_i,
    input logic [     10:0] replica_len_i,
    input logic             lc_choice_i,
    input logic [     10:0] lc_info_i,
    input logic             gap_i,
    input logic [Slots-1:0] free_choice_i,
    input logic             pkt_ready_choice_i
);

  localparam logic [LNH_SLOT_W-1:0] FirstSlot = LNH_SLOT_W'(lnh_slot_base(CFG, PORT));
  localparam logic [4:0] TypeCodes[4] = '{LNH_TYPE_LMP, LNH_TYPE_TP, LNH_TYPE_DPH, LNH_TYPE_ITP};

  logic link_reset;
  logic u0_entry;
  lnh_speed_e speed;
  logic x2;
  lnh_rx_hdr_t hdr;
  logic hdr_valid;
  lnh_lc_info_t lc;
  logic lc_valid;
  logic [Slots-1:0] slot_free;
  logic [7:0] periodic_tt;
  lnh_bind_t bind_rec;
  logic bind_valid;
  lnh_rx_pkt_t pkt;
  logic pkt_valid;
  logic pkt_ready;
  lnh_lc_info_t ack_lc;
  logic ack_valid;
  logic ack_ready;
  lnh_lc_info_t crd_lc;
  logic crd_valid;
  logic crd_ready;
  lnh_lc_info_t rx_lc;
  logic rx_lc_valid;
  logic recovery;
  logic hdr_err;
  logic seq_err;
  logic lbad_sent;
  logic no_credit;

  // link: down for at least three cycles, out of U0 for at least four before each entry
  logic down_q;
  logic [1:0] down_count_q;
  logic in_u0_q;
  logic [2:0] out_count_q;
  lnh_speed_e speed_q;
  logic lanes_q;

  assign link_reset = down_q;
  assign u0_entry = enter_u0_i && !go_down_i && !down_q && !in_u0_q && out_count_q == 3'd4;
  assign speed = SPEED == 2 ? speed_q : lnh_speed_e'(SPEED == 1);
  assign x2 = speed == LNH_GEN2 && (LANES == 2 ? lanes_q : LANES == 1);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      down_q <= 1'b1;
      down_count_q <= '0;
      in_u0_q <= 1'b0;
      out_count_q <= '0;
      speed_q <= LNH_GEN1;
      lanes_q <= 1'b0;
    end else begin
      if (down_q) begin
        if (down_count_q != 2'd3) down_count_q <= down_count_q + 2'd1;
        speed_q <= lnh_speed_e'(speed_choice_i);
        lanes_q <= lanes_choice_i;
        if (go_up_i && down_count_q == 2'd3) begin
          down_q <= 1'b0;
          out_count_q <= '0;
        end
      end else if (go_down_i) begin
        down_q <= 1'b1;
        down_count_q <= '0;
        in_u0_q <= 1'b0;
      end else if (u0_entry) begin
        in_u0_q <= 1'b1;
      end else if (in_u0_q && leave_u0_i) begin
        in_u0_q <= 1'b0;
        out_count_q <= '0;
      end else if (!in_u0_q && out_count_q != 3'd4) begin
        out_count_q <= out_count_q + 3'd1;
      end
    end
  end

  // TT_PERIODIC is static configuration
  logic [7:0] periodic_tt_q;
  always_ff @(posedge clk_i) periodic_tt_q <= rst_ni ? periodic_tt_q : periodic_tt_choice_i;
  assign periodic_tt = periodic_tt_q;

  // header records, stamped with a running identity in DW2 and the tag
  logic [3:0] record_count_q;
  logic [4:0] type_code;
  logic bad;
  logic dph_start;
  lnh_lcw_t lcw;

  assign type_code = TypeCodes[type_choice_i];
  assign bad = !crc16_ok_i || !crc5_ok_i || k_err_i;
  assign dph_start = speed == LNH_GEN2 && dph_start_choice_i &&
      (bad || (type_code == LNH_TYPE_DPH && !df_choice_i));

  always_comb begin
    lcw = '0;
    lcw.seq = speed == LNH_GEN2 ? seq_choice_i : {1'b0, seq_choice_i[2:0]};
    lcw.dl = dl_choice_i;
    lcw.df = df_choice_i;
    lcw.depth = depth_choice_i;
    hdr = '0;
    hdr.hdr[0][LNH_TYPE_LSB+:LNH_TYPE_W] = type_code;
    hdr.hdr[1][LNH_TT_LSB+:LNH_TT_W] = tt_choice_i;
    hdr.hdr[2][3:0] = record_count_q;
    hdr.hdr[3][31:16] = lcw;
    hdr.dph = dph_start || (type_code == LNH_TYPE_DPH && !df_choice_i);
    hdr.k_err = k_err_i;
    hdr.crc16_ok = crc16_ok_i;
    hdr.crc5_ok = crc5_ok_i;
    hdr.dph_start = dph_start;
    hdr.replica_ok = dph_start && replica_ok_choice_i;
    hdr.replica_len = replica_len_i;
    hdr.tag = record_count_q[1:0];
  end

  // the partner sends LRTY only after it has received an LBAD, and headers and link commands
  // come one per cycle and only in U0
  logic lbad_taken_q;
  logic lc_is_lrty;

  assign lc = lc_info_i;
  assign lc_is_lrty = lnh_lc_kind(lc_info_i) == LNH_LC_K_LRTY;
  assign hdr_valid = hdr_choice_i && in_u0_q && !down_q;
  assign lc_valid = lc_choice_i && !hdr_choice_i && in_u0_q && !down_q && (!lc_is_lrty || lbad_taken_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      record_count_q <= '0;
      lbad_taken_q   <= 1'b0;
    end else begin
      if (hdr_valid) record_count_q <= record_count_q + 4'd1;
      if (ack_valid && ack_ready && ack_lc == LNH_LC_LBAD) lbad_taken_q <= 1'b1;
      if (lc_valid && lc_is_lrty) lbad_taken_q <= 1'b0;
      if (u0_entry || link_reset) lbad_taken_q <= 1'b0;
    end
  end

  // framer: link commands go out between packets, acknowledgments first. No LCRD_x is taken in
  // the cycle a header is decided, so a credit is never used in the cycle it is handed out.
  logic [1:0] hdr_delay_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) hdr_delay_q <= '0;
    else hdr_delay_q <= {hdr_delay_q[0], hdr_valid};
  end

  assign ack_ready = gap_i;
  assign crd_ready = gap_i && !ack_valid && !hdr_delay_q[1];

  // pool: a slot is freed only after its header has left for the router
  logic [Slots-1:0] router_held_q;
  logic [Slots-1:0] pkt_slot_onehot;

  always_comb begin
    pkt_slot_onehot = '0;
    for (int unsigned k = 0; k < Slots; k++) begin
      if (pkt.slot == FirstSlot + LNH_SLOT_W'(k)) pkt_slot_onehot[k] = 1'b1;
    end
  end

  assign slot_free = free_choice_i & router_held_q;
  assign pkt_ready = pkt_ready_choice_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) router_held_q <= '0;
    else
      router_held_q <= (router_held_q & ~slot_free) | (pkt_valid && pkt_ready ? pkt_slot_onehot : '0);
  end

  lnh_rx_ack #(
      .CFG (CFG),
      .PORT(PORT)
  ) u_dut (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .link_reset_i (link_reset),
      .u0_entry_i   (u0_entry),
      .speed_i      (speed),
      .x2_i         (x2),
      .hdr_i        (hdr),
      .hdr_valid_i  (hdr_valid),
      .lc_i         (lc),
      .lc_valid_i   (lc_valid),
      .slot_free_i  (slot_free),
      .periodic_tt_i(periodic_tt),
      .bind_o       (bind_rec),
      .bind_valid_o (bind_valid),
      .pkt_o        (pkt),
      .pkt_valid_o  (pkt_valid),
      .pkt_ready_i  (pkt_ready),
      .ack_lc_o     (ack_lc),
      .ack_valid_o  (ack_valid),
      .ack_ready_i  (ack_ready),
      .crd_lc_o     (crd_lc),
      .crd_valid_o  (crd_valid),
      .crd_ready_i  (crd_ready),
      .rx_lc_o      (rx_lc),
      .rx_lc_valid_o(rx_lc_valid),
      .recovery_o   (recovery),
      .hdr_err_o    (hdr_err),
      .seq_err_o    (seq_err),
      .lbad_sent_o  (lbad_sent),
      .no_credit_o  (no_credit)
  );

  // strengthening invariants
  // They tie the unit's queues, slots and pipeline to the checker's model, which the proof of the five-slot
  // port needs. The checker is bound into the unit in the Verilator test, hence two paths to it.

`ifdef LNH_FORMAL
  `define LNH_RX_CHECKER u_sva
`else
  `define LNH_RX_CHECKER u_dut.u_sva
`endif

  localparam int unsigned AckDepth = Slots + 1;
  localparam int unsigned RxDepth = Slots;
  localparam logic [Slots-1:0] Gen1Slots = Slots'(3'b111);

  logic gen2;
  logic [Slots-1:0] class1_slots;
  logic [Slots-1:0] class2_slots;
  logic [Slots-1:0] mode_slots;
  logic [Slots-1:0] bind_accept_onehot;
  logic inv_ack;
  logic inv_rx;
  logic inv_state;
  logic inv_slots;
  logic inv_offer;
  logic inv_pipe;
  logic inv_credit;
  logic settled_q;

  assign gen2 = speed == LNH_GEN2;
  assign class1_slots = gen2 ? Slots'(1) : Gen1Slots;
  assign class2_slots = gen2 ? ~Slots'(1) : '0;
  assign mode_slots = class1_slots | class2_slots;

  // the buffer's ready flag comes out of reset one cycle late
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) settled_q <= 1'b0;
    else settled_q <= 1'b1;
  end

  always_comb begin
    bind_accept_onehot = '0;
    for (int unsigned k = 0; k < Slots; k++) begin
      if (bind_valid && bind_rec.accept && bind_rec.slot == FirstSlot + LNH_SLOT_W'(k))
        bind_accept_onehot[k] = 1'b1;
    end
  end

  // acknowledgment queue: same count, and the unit's ring from its read pointer holds the model's queue
  always_comb begin
    inv_ack = 32'(u_dut.ack_count_q) == 32'(`LNH_RX_CHECKER.ack_count_q) && 32'(u_dut.ack_count_q) <= AckDepth &&
        32'(u_dut.ack_rd_q) < AckDepth && 32'(u_dut.ack_wr_q) < AckDepth &&
        32'(u_dut.ack_wr_q) == (32'(u_dut.ack_rd_q) + 32'(u_dut.ack_count_q)) % AckDepth;
    for (int unsigned i = 0; i < AckDepth; i++) begin
      if (i < 32'(u_dut.ack_count_q) &&
          u_dut.ack_mem_q[(32'(u_dut.ack_rd_q) + i) % AckDepth] != `LNH_RX_CHECKER.ack_mem_q[i])
        inv_ack = 1'b0;
    end
  end

  // rx header buffer: the model's entries, then the one accepted in the cycle before, each in a slot of its
  // own, and the held slots are those of the buffer and the router
  always_comb begin
    lnh_rx_pkt_t stored;
    logic [3:0] expected_count;
    logic [Slots-1:0] buffer_slots;
    logic [Slots-1:0] entry_slot;
    buffer_slots = '0;
    expected_count = `LNH_RX_CHECKER.rx_count_q + 4'(`LNH_RX_CHECKER.accept_q);
    inv_rx = 32'(u_dut.u_rx_buffer.count_q) == 32'(expected_count) && 32'(expected_count) <= RxDepth &&
        32'(u_dut.u_rx_buffer.read_ptr_q) < RxDepth && 32'(u_dut.u_rx_buffer.write_ptr_q) < RxDepth &&
        32'(u_dut.u_rx_buffer.write_ptr_q) ==
        (32'(u_dut.u_rx_buffer.read_ptr_q) + 32'(u_dut.u_rx_buffer.count_q)) % RxDepth &&
        (!settled_q || u_dut.u_rx_buffer.in_ready_q == (32'(u_dut.u_rx_buffer.count_q) != RxDepth)) &&
        u_dut.u_rx_buffer.out_valid_q == (u_dut.u_rx_buffer.count_q != '0);
    for (int unsigned i = 0; i < RxDepth; i++) begin
      stored = u_dut.u_rx_buffer.storage[(32'(u_dut.u_rx_buffer.read_ptr_q)+i)%RxDepth];
      entry_slot = '0;
      for (int unsigned k = 0; k < Slots; k++) begin
        if (stored.slot == FirstSlot + LNH_SLOT_W'(k)) entry_slot[k] = 1'b1;
      end
      if (i < 32'(u_dut.u_rx_buffer.count_q)) begin
        if (entry_slot == '0 || (entry_slot & (buffer_slots | router_held_q)) != '0) inv_rx = 1'b0;
        buffer_slots |= entry_slot;
      end
      if (i < 32'(`LNH_RX_CHECKER.rx_count_q)) begin
        if (stored.entry.hdr[2][3:0] != `LNH_RX_CHECKER.rx_mem_q[i].id ||
            stored.entry.cls != `LNH_RX_CHECKER.rx_mem_q[i].cls ||
            stored.entry.has_dpp != `LNH_RX_CHECKER.rx_mem_q[i].dph ||
            stored.entry.dl != `LNH_RX_CHECKER.rx_mem_q[i].dl ||
            stored.entry.df != `LNH_RX_CHECKER.rx_mem_q[i].df ||
            stored.entry.depth != `LNH_RX_CHECKER.rx_mem_q[i].depth ||
            stored.entry.src != LNH_EP_W'(PORT) || stored.slot != `LNH_RX_CHECKER.rx_mem_q[i].slot)
          inv_rx = 1'b0;
      end else if (i == 32'(`LNH_RX_CHECKER.rx_count_q) && `LNH_RX_CHECKER.accept_q) begin
        if (stored.entry.hdr[2][3:0] != `LNH_RX_CHECKER.accept_entry_q.id ||
            stored.entry.cls != `LNH_RX_CHECKER.accept_entry_q.cls ||
            stored.entry.has_dpp != `LNH_RX_CHECKER.accept_entry_q.dph ||
            stored.entry.dl != `LNH_RX_CHECKER.accept_entry_q.dl ||
            stored.entry.df != `LNH_RX_CHECKER.accept_entry_q.df ||
            stored.entry.depth != `LNH_RX_CHECKER.accept_entry_q.depth ||
            stored.entry.src != LNH_EP_W'(PORT) || stored.slot != bind_rec.slot)
          inv_rx = 1'b0;
      end
    end
    if (u_dut.held_q != (buffer_slots | router_held_q)) inv_rx = 1'b0;
  end

  // The framer takes LCRD_x only with no acknowledgment waiting, so the queued LGOOD_n and the credits out stay
  // within the slots. An LBAD is last in the queue, and headers are ignored from an LBAD to its LRTY.
  always_comb begin
    int unsigned lgood_count;
    logic lbad_seen;
    inv_credit  = 1'b1;
    lgood_count = 0;
    lbad_seen   = 1'b0;
    for (int unsigned i = 0; i < AckDepth; i++) begin
      if (i < 32'(`LNH_RX_CHECKER.ack_count_q)) begin
        if (lbad_seen) inv_credit = 1'b0;
        if (`LNH_RX_CHECKER.ack_mem_q[i] == LNH_LC_LBAD) lbad_seen = 1'b1;
        else if (lnh_lc_kind(`LNH_RX_CHECKER.ack_mem_q[i]) == LNH_LC_K_LGOOD) lgood_count++;
        else inv_credit = 1'b0;
      end
    end
    if ((lbad_seen || lbad_taken_q) && (!`LNH_RX_CHECKER.ignore_q ||
                                        (`LNH_RX_CHECKER.stage1_q.valid && `LNH_RX_CHECKER.stage1_q.lrty) ||
                                        (`LNH_RX_CHECKER.stage2_q.valid && `LNH_RX_CHECKER.stage2_q.lrty)))
      inv_credit = 1'b0;
    if (lbad_seen && lbad_taken_q) inv_credit = 1'b0;
    if (lgood_count + 32'(`LNH_RX_CHECKER.advertised_q[0]) + 32'(`LNH_RX_CHECKER.advertised_q[1]) >
        (gen2 ? Slots : 3))
      inv_credit = 1'b0;
  end

  // receive state, letters and credits per class
  assign inv_state = u_dut.expected_q == `LNH_RX_CHECKER.expected_q &&
      u_dut.ignore_q == `LNH_RX_CHECKER.ignore_q && u_dut.fail_q == `LNH_RX_CHECKER.fail_q &&
      u_dut.active_q == `LNH_RX_CHECKER.active_q &&
      u_dut.letter_q[0] == `LNH_RX_CHECKER.letter_q[0] && u_dut.letter_q[1] == `LNH_RX_CHECKER.letter_q[1];

  assign inv_slots = u_dut.held_q == (`LNH_RX_CHECKER.held_q | bind_accept_onehot) &&
      (u_dut.held_q & u_dut.advertised_q) == '0 &&
      (u_dut.advertised_q & ~mode_slots) == '0 &&
      32'($countones(
      u_dut.advertised_q & class1_slots
  )) == 32'(`LNH_RX_CHECKER.advertised_q[0]) && 32'($countones(
      u_dut.advertised_q & class2_slots
  )) == 32'(`LNH_RX_CHECKER.advertised_q[1]);

  // an offered credit names an owed slot of the mode with the letter of its class
  always_comb begin
    lnh_class_e offer_class;
    offer_class = gen2 && u_dut.crd_slot_q != '0 ? LNH_CLS_T2 : LNH_CLS_T1;
    inv_offer = !u_dut.crd_valid_q || link_reset || (32'(u_dut.crd_slot_q) < Slots &&
        !u_dut.held_q[u_dut.crd_slot_q] && !u_dut.advertised_q[u_dut.crd_slot_q] &&
        mode_slots[u_dut.crd_slot_q] && u_dut.active_q &&
        u_dut.crd_lc_q == lnh_lc_lcrd(offer_class == LNH_CLS_T2, u_dut.letter_q[offer_class]));
  end

  // the two check stages carry the checker's records
  assign inv_pipe = u_dut.rec_valid_s1_q == (`LNH_RX_CHECKER.stage1_q.valid && !`LNH_RX_CHECKER.stage1_q.lrty) &&
      u_dut.rec_valid_s2_q == (`LNH_RX_CHECKER.stage2_q.valid && !`LNH_RX_CHECKER.stage2_q.lrty) &&
      (!u_dut.rec_valid_s2_q || (u_dut.seq_s2_q == `LNH_RX_CHECKER.stage2_q.seq &&
       u_dut.hdr_ok_s2_q == `LNH_RX_CHECKER.stage2_q.good && u_dut.dph_s2_q == `LNH_RX_CHECKER.stage2_q.dph &&
       u_dut.tag_s2_q == `LNH_RX_CHECKER.stage2_q.tag &&
       u_dut.entry_s2_q.hdr[2][3:0] == `LNH_RX_CHECKER.stage2_q.id));

`ifdef LNH_FORMAL
  i_ack :
  assert property (@(posedge clk_i) !rst_ni || inv_ack);
  i_rx :
  assert property (@(posedge clk_i) !rst_ni || inv_rx);
  i_state :
  assert property (@(posedge clk_i) !rst_ni || inv_state);
  i_slots :
  assert property (@(posedge clk_i) !rst_ni || inv_slots);
  i_offer :
  assert property (@(posedge clk_i) !rst_ni || inv_offer);
  i_pipe :
  assert property (@(posedge clk_i) !rst_ni || inv_pipe);
  i_credit :
  assert property (@(posedge clk_i) !rst_ni || link_reset || inv_credit);
`else
  a_inv_ack :
  assert property (@(posedge clk_i) disable iff (!rst_ni) inv_ack)
  else $error("acknowledgment queue differs from the model");
  a_inv_rx :
  assert property (@(posedge clk_i) disable iff (!rst_ni) inv_rx)
  else $error("Rx header buffer differs from the model");
  a_inv_state :
  assert property (@(posedge clk_i) disable iff (!rst_ni) inv_state)
  else $error("receive state differs from the model");
  a_inv_slots :
  assert property (@(posedge clk_i) disable iff (!rst_ni) inv_slots)
  else $error("slot state differs from the model");
  a_inv_offer :
  assert property (@(posedge clk_i) disable iff (!rst_ni) inv_offer)
  else $error("offered credit names a slot that is not owed");
  a_inv_pipe :
  assert property (@(posedge clk_i) disable iff (!rst_ni) inv_pipe)
  else $error("check stages differ from the model");
  a_inv_credit :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !link_reset |-> inv_credit)
  else $error("queued LGOOD_n and credits out exceed the slots, or an LBAD is not last");
`endif

`ifdef LNH_FORMAL
  // start in reset, then stay out of it
  logic started_q = 1'b0;
  always_ff @(posedge clk_i) started_q <= 1'b1;
  always_comb begin
    if (!started_q)
      assume (!rst_ni);
      else assume (rst_ni);
  end

  lnh_rx_ack_sva #(
      .CFG (CFG),
      .PORT(PORT)
  ) u_sva (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .link_reset_i (link_reset),
      .u0_entry_i   (u0_entry),
      .speed_i      (speed),
      .x2_i         (x2),
      .hdr_i        (hdr),
      .hdr_valid_i  (hdr_valid),
      .lc_i         (lc),
      .lc_valid_i   (lc_valid),
      .slot_free_i  (slot_free),
      .periodic_tt_i(periodic_tt),
      .bind_o       (bind_rec),
      .bind_valid_o (bind_valid),
      .pkt_o        (pkt),
      .pkt_valid_o  (pkt_valid),
      .pkt_ready_i  (pkt_ready),
      .ack_lc_o     (ack_lc),
      .ack_valid_o  (ack_valid),
      .ack_ready_i  (ack_ready),
      .crd_lc_o     (crd_lc),
      .crd_valid_o  (crd_valid),
      .crd_ready_i  (crd_ready),
      .rx_lc_o      (rx_lc),
      .rx_lc_valid_o(rx_lc_valid),
      .recovery_o   (recovery),
      .hdr_err_o    (hdr_err),
      .seq_err_o    (seq_err),
      .lbad_sent_o  (lbad_sent),
      .no_credit_o  (no_credit)
  );
`endif

endmodule
