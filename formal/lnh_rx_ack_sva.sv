module lnh_rx_ack_sva
  import lnh_pkg::*;
#(
    parameter lnh_cfg_t CFG = LNH_CFG_SMALL,
    parameter int unsigned PORT = 1,
    parameter int unsigned CREDIT_WAIT = 3,
    localparam int unsigned Slots = lnh_port_slots(CFG, PORT)
) (
    input logic                     clk_i,
    input logic                     rst_ni,
    input logic                     link_reset_i,
    input logic                     u0_entry_i,
    input lnh_speed_e               speed_i,
    input logic                     x2_i,
    input lnh_rx_hdr_t              hdr_i,
    input logic                     hdr_valid_i,
    input lnh_lc_info_t             lc_i,
    input logic                     lc_valid_i,
    input logic         [Slots-1:0] slot_free_i,
    input logic         [      7:0] periodic_tt_i,
    input lnh_bind_t                bind_o,
    input logic                     bind_valid_o,
    input lnh_rx_pkt_t              pkt_o,
    input logic                     pkt_valid_o,
    input logic                     pkt_ready_i,
    input lnh_lc_info_t             ack_lc_o,
    input logic                     ack_valid_o,
    input logic                     ack_ready_i,
    input lnh_lc_info_t             crd_lc_o,
    input logic                     crd_valid_o,
    input logic                     crd_ready_i,
    input lnh_lc_info_t             rx_lc_o,
    input logic                     rx_lc_valid_o,
    input logic                     recovery_o,
    input logic                     hdr_err_o,
    input logic                     seq_err_o,
    input logic                     lbad_sent_o,
    input logic                     no_credit_o
);

  // the environment stamps each header record with an identity in DW2 bits 3:0, so the order on
  // pkt_o can be checked without storing headers
  localparam int unsigned IdW = 4;
  localparam int unsigned AckDepth = Slots + 1;
  localparam int unsigned RxDepth = Slots;
  localparam logic [LNH_SLOT_W-1:0] FirstSlot = LNH_SLOT_W'(lnh_slot_base(CFG, PORT));
  // counts carry a sign bit, so that a class with more credits out than free slots shows up
  localparam int unsigned CountW = $clog2(Slots + 1) + 1;
  localparam logic [CountW-1:0] Type2Slots = CountW'(Slots - 1);

  typedef struct packed {
    logic           valid;
    logic           lrty;
    logic           good;
    logic           dph;
    logic           dph_start;
    logic           replica_ok;
    logic           type_dph;
    logic [2:0]     tt;
    logic [3:0]     seq;
    logic           dl;
    logic           df;
    logic [2:0]     depth;
    logic [IdW-1:0] id;
    logic [1:0]     tag;
  } record_t;

  typedef struct packed {
    logic [IdW-1:0]        id;
    lnh_class_e            cls;
    logic                  dph;
    logic                  dl;
    logic                  df;
    logic [2:0]            depth;
    logic [LNH_SLOT_W-1:0] slot;
  } entry_t;

  logic gen2;
  logic [3:0] seq_mask;
  logic [2:0] last_letter;
  assign gen2 = speed_i == LNH_GEN2;
  assign seq_mask = gen2 ? 4'hf : 4'h7;
  assign last_letter = x2_i ? 3'd6 : 3'd3;

  // record pipeline, decided in cycle 2 as the design does

  record_t  arrival;
  record_t  stage1_q;
  record_t  stage2_q;
  lnh_lcw_t arrival_lcw;

  assign arrival_lcw = lnh_lcw(hdr_i.hdr);

  always_comb begin
    arrival = '0;
    if (hdr_valid_i) begin
      arrival.valid = 1'b1;
      arrival.good = hdr_i.crc16_ok && hdr_i.crc5_ok && !hdr_i.k_err;
      arrival.dph = hdr_i.dph;
      arrival.dph_start = hdr_i.dph_start;
      arrival.replica_ok = hdr_i.replica_ok;
      arrival.type_dph = lnh_hdr_type(hdr_i.hdr) == LNH_TYPE_DPH;
      arrival.tt = hdr_i.hdr[1][LNH_TT_LSB+:LNH_TT_W];
      arrival.seq = arrival_lcw.seq;
      arrival.dl = arrival_lcw.dl;
      arrival.df = arrival_lcw.df;
      arrival.depth = arrival_lcw.depth;
      arrival.id = hdr_i.hdr[2][IdW-1:0];
      arrival.tag = hdr_i.tag;
    end else if (lc_valid_i && lnh_lc_kind(lc_i) == LNH_LC_K_LRTY) begin
      arrival.valid = 1'b1;
      arrival.lrty  = 1'b1;
    end
  end

  lnh_lc_info_t lc_stage1_q;
  logic lc_stage1_valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage1_q <= '0;
      stage2_q <= '0;
      lc_stage1_q <= '0;
      lc_stage1_valid_q <= 1'b0;
    end else begin
      stage1_q <= arrival;
      stage2_q <= stage1_q;
      lc_stage1_q <= lc_i;
      lc_stage1_valid_q <= lc_valid_i;
    end
  end

  // reference state

  logic [3:0] expected_q;
  logic ignore_q;
  logic [1:0] fail_q;
  logic active_q;
  logic [1:0][CountW-1:0] advertised_q;
  logic [1:0][2:0] letter_q;
  logic [Slots-1:0] held_q;
  lnh_lc_info_t [AckDepth-1:0] ack_mem_q;
  logic [3:0] ack_count_q;
  entry_t [RxDepth:0] rx_mem_q;
  logic [3:0] rx_count_q;

  logic accept_q;
  entry_t accept_entry_q;
  logic bind_expect_q;
  logic bind_accept_q;
  logic bind_has_dpp_q;
  logic [1:0] bind_tag_q;
  logic event_hdr_err_q;
  logic event_seq_err_q;
  logic event_lbad_q;
  logic event_no_credit_q;
  logic event_recovery_q;
  logic full_drop_q;

  // decision

  logic decide;
  lnh_class_e decide_cls;
  logic decide_credit_class;
  logic decide_in_seq;
  logic decide_accept;
  logic decide_lbad;
  logic decide_recovery;
  logic decide_full;
  logic decide_hdr_err;
  logic decide_seq_err;
  logic decide_no_credit;
  logic decide_ignore;

  assign decide = stage2_q.valid && !stage2_q.lrty && !link_reset_i && !ignore_q;

  always_comb begin
    decide_cls = stage2_q.type_dph && !periodic_tt_i[stage2_q.tt] ? LNH_CLS_T2 : LNH_CLS_T1;
    decide_credit_class = gen2 && decide_cls == LNH_CLS_T2;
    decide_in_seq = (stage2_q.seq & seq_mask) == expected_q;

    decide_accept = 1'b0;
    decide_lbad = 1'b0;
    decide_recovery = 1'b0;
    decide_full = 1'b0;
    decide_hdr_err = 1'b0;
    decide_seq_err = 1'b0;
    decide_no_credit = 1'b0;
    decide_ignore = 1'b0;
    if (decide) begin
      if (!stage2_q.good && gen2 && stage2_q.dph_start && !stage2_q.replica_ok) begin
        decide_hdr_err  = 1'b1;
        decide_recovery = 1'b1;
      end else if (!stage2_q.good || !decide_in_seq) begin
        decide_hdr_err = !stage2_q.good;
        decide_seq_err = stage2_q.good;
        decide_recovery = fail_q == 2'd2;
        decide_lbad = fail_q != 2'd2;
      end else if (advertised_q[decide_credit_class] == '0) begin
        decide_no_credit = 1'b1;
        decide_recovery  = 1'b1;
      end else if (ack_count_q == 4'(AckDepth)) begin
        decide_full = 1'b1;
        decide_recovery = 1'b1;
      end else begin
        decide_accept = 1'b1;
      end
      decide_ignore = decide_recovery || decide_lbad;
    end
  end

  // framer and router side

  logic ack_take;
  logic crd_take;
  logic crd_class;
  logic pkt_take;
  logic [Slots-1:0] bind_slot_onehot;
  logic [1:0][CountW-1:0] held_count;
  logic [1:0][CountW-1:0] owed;

  assign ack_take  = ack_valid_o && ack_ready_i;
  assign crd_take  = crd_valid_o && crd_ready_i;
  assign crd_class = gen2 && crd_lc_o[3];
  assign pkt_take  = pkt_valid_o && pkt_ready_i;

  always_comb begin
    bind_slot_onehot = '0;
    for (int unsigned k = 0; k < Slots; k++) begin
      if (bind_o.slot == FirstSlot + LNH_SLOT_W'(k)) bind_slot_onehot[k] = 1'b1;
    end
  end

  // a slot counts as held from the decision, one cycle before its bind
  logic accept_type2;
  assign accept_type2 = accept_q && accept_entry_q.cls == LNH_CLS_T2;

  // on gen 1 the first three slots form the one class
  always_comb begin
    if (gen2) begin
      held_count[0] = CountW'(held_q[0]) + CountW'(accept_q && !accept_type2);
      held_count[1] = CountW'(accept_type2);
      for (int unsigned k = 1; k < Slots; k++) held_count[1] += CountW'(held_q[k]);
      owed[0] = CountW'(1) - advertised_q[0] - held_count[0];
      owed[1] = Type2Slots - advertised_q[1] - held_count[1];
    end else begin
      held_count[0] = CountW'(held_q[0]) + CountW'(held_q[1]) + CountW'(held_q[2]) + CountW'(accept_q);
      held_count[1] = '0;
      owed[0] = CountW'(3) - advertised_q[0] - held_count[0];
      owed[1] = '0;
    end
  end

  lnh_lc_info_t entry_lgood;
  assign entry_lgood = lnh_lc_lgood((expected_q - 4'd1) & seq_mask);

  // queue heads with the bypass for the cycle of the push
  logic ack_expect_valid;
  lnh_lc_info_t ack_expect;
  logic rx_expect_valid;
  entry_t rx_expect;

  assign ack_expect_valid = ack_count_q != '0 && !u0_entry_i;
  assign ack_expect = ack_mem_q[0];
  assign rx_expect_valid = rx_count_q != '0 || accept_q;
  always_comb begin
    rx_expect = rx_count_q != '0 ? rx_mem_q[0] : accept_entry_q;
    if (rx_count_q == '0) rx_expect.slot = bind_o.slot;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      expected_q <= '0;
      ignore_q <= 1'b0;
      fail_q <= '0;
      active_q <= 1'b0;
      advertised_q <= '0;
      letter_q <= '0;
      held_q <= '0;
      ack_mem_q <= '0;
      ack_count_q <= '0;
      rx_mem_q <= '0;
      rx_count_q <= '0;
      accept_q <= 1'b0;
      accept_entry_q <= '0;
      bind_expect_q <= 1'b0;
      bind_accept_q <= 1'b0;
      bind_has_dpp_q <= 1'b0;
      bind_tag_q <= '0;
      event_hdr_err_q <= 1'b0;
      event_seq_err_q <= 1'b0;
      event_lbad_q <= 1'b0;
      event_no_credit_q <= 1'b0;
      event_recovery_q <= 1'b0;
      full_drop_q <= 1'b0;
    end else begin
      // decision outcome, seen at the ports one cycle later
      accept_q <= decide_accept;
      accept_entry_q <= '{
          id: stage2_q.id,
          cls: decide_cls,
          dph: stage2_q.dph,
          dl: stage2_q.dl,
          df: stage2_q.df,
          depth: stage2_q.depth,
          slot: '0
      };
      bind_expect_q <= stage2_q.valid && !stage2_q.lrty && (stage2_q.dph || decide_accept);
      bind_accept_q <= decide_accept;
      bind_has_dpp_q <= stage2_q.dph;
      bind_tag_q <= stage2_q.tag;
      event_hdr_err_q <= decide_hdr_err;
      event_seq_err_q <= decide_seq_err;
      event_lbad_q <= decide_lbad;
      event_no_credit_q <= decide_no_credit;
      event_recovery_q <= decide_recovery;
      full_drop_q <= decide_full;

      // receive state
      if (decide_ignore) ignore_q <= 1'b1;
      if (stage2_q.valid && stage2_q.lrty) ignore_q <= 1'b0;
      if (decide_lbad) fail_q <= fail_q + 2'd1;
      if (decide_accept) begin
        fail_q <= '0;
        expected_q <= (expected_q + 4'd1) & seq_mask;
      end

      // acknowledgment queue
      begin
        lnh_lc_info_t [AckDepth-1:0] mem;
        logic [3:0] count;
        mem   = ack_mem_q;
        count = ack_count_q;
        if (ack_take && count != '0) begin
          for (int unsigned i = 0; i + 1 < AckDepth; i++) mem[i] = mem[i+1];
          count = count - 4'd1;
        end
        if ((decide_accept || decide_lbad) && count != 4'(AckDepth)) begin
          mem[count] = decide_accept ? lnh_lc_lgood(stage2_q.seq & seq_mask) : LNH_LC_LBAD;
          count = count + 4'd1;
        end
        ack_mem_q   <= mem;
        ack_count_q <= count;
      end

      // credits
      if (decide_accept)
        advertised_q[decide_credit_class] <= advertised_q[decide_credit_class] - CountW'(1);
      if (crd_take) begin
        advertised_q[crd_class] <= advertised_q[crd_class] + CountW'(1);
        letter_q[crd_class] <= letter_q[crd_class] == last_letter ? 3'd0 : letter_q[crd_class] + 3'd1;
      end
      held_q <= (held_q & ~slot_free_i) | (bind_valid_o && bind_o.accept ? bind_slot_onehot : '0);

      // Rx header buffer
      begin
        entry_t [RxDepth:0] mem;
        logic [3:0] count;
        mem   = rx_mem_q;
        count = rx_count_q;
        if (accept_q) begin
          mem[count] = accept_entry_q;
          mem[count].slot = bind_o.slot;
          count = count + 4'd1;
        end
        if (pkt_take && count != '0) begin
          for (int unsigned i = 0; i < RxDepth; i++) mem[i] = mem[i+1];
          count = count - 4'd1;
        end
        rx_mem_q   <= mem;
        rx_count_q <= count;
      end

      // entry to U0 and link down
      if (u0_entry_i) begin
        ignore_q <= 1'b0;
        fail_q <= '0;
        active_q <= 1'b1;
        advertised_q <= '0;
        letter_q <= '0;
        ack_mem_q <= '0;
        ack_mem_q[0] <= entry_lgood;
        ack_count_q <= 4'd1;
      end
      if (link_reset_i) begin
        expected_q <= '0;
        ignore_q <= 1'b0;
        fail_q <= '0;
        active_q <= 1'b0;
        advertised_q <= '0;
        letter_q <= '0;
        ack_count_q <= '0;
      end
    end
  end

  // credit offer wait
  logic [3:0] credit_wait_q;
  logic credit_owed;
  assign credit_owed = active_q && !link_reset_i && !u0_entry_i && (owed[0] != '0 || owed[1] != '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      credit_wait_q <= '0;
    end else if (credit_owed && !crd_valid_o) begin
      if (credit_wait_q != 4'hf) credit_wait_q <= credit_wait_q + 4'd1;
    end else begin
      credit_wait_q <= '0;
    end
  end

  // rx_lc pass-through
  logic lc_stage1_forward;
  assign lc_stage1_forward = lc_stage1_valid_q && !(lnh_lc_kind(
      lc_stage1_q
  ) inside {LNH_LC_K_LRTY, LNH_LC_K_UNKNOWN});

  logic bind_match;
  assign bind_match = bind_valid_o == bind_expect_q &&
      (!bind_valid_o || (bind_o.accept == bind_accept_q && bind_o.has_dpp == bind_has_dpp_q &&
                         bind_o.tag == bind_tag_q));

  logic bind_slot_ok;
  assign bind_slot_ok = (bind_slot_onehot & ~held_q) != '0 &&
      (!gen2 || bind_slot_onehot[0] == (accept_entry_q.cls == LNH_CLS_T1)) &&
      (gen2 || (bind_slot_onehot & ~Slots'(3'b111)) == '0);

  logic events_match;
  assign events_match = recovery_o == event_recovery_q && hdr_err_o == event_hdr_err_q &&
      seq_err_o == event_seq_err_q && lbad_sent_o == event_lbad_q && no_credit_o == event_no_credit_q;

  logic pkt_match;
  assign pkt_match = pkt_o.entry.hdr[2][IdW-1:0] == rx_expect.id && pkt_o.entry.cls == rx_expect.cls &&
      pkt_o.entry.has_dpp == rx_expect.dph && pkt_o.entry.dl == rx_expect.dl &&
      pkt_o.entry.df == rx_expect.df && pkt_o.entry.depth == rx_expect.depth &&
      pkt_o.entry.src == LNH_EP_W'(PORT) && pkt_o.slot == rx_expect.slot;

  logic crd_ok;
  assign crd_ok = lnh_lc_kind(
      crd_lc_o
  ) == LNH_LC_K_LCRD && (gen2 || !crd_lc_o[3]) && crd_lc_o[2:0] == letter_q[crd_class] &&
      owed[crd_class] != '0 && !owed[crd_class][CountW-1];

  // owed is negative when more credits are out than the class has free slots
  logic credit_sum_ok;
  assign credit_sum_ok = !owed[0][CountW-1] && !owed[1][CountW-1];

`ifdef LNH_FORMAL
  p_ack_valid :
  assert property (@(posedge clk_i) !rst_ni || link_reset_i || ack_valid_o == ack_expect_valid);
  p_ack_order :
  assert property (@(posedge clk_i) !rst_ni || link_reset_i || !ack_valid_o || ack_lc_o == ack_expect);
  p_ack_room :
  assert property (@(posedge clk_i) !rst_ni || !full_drop_q);
  p_events :
  assert property (@(posedge clk_i) !rst_ni || events_match);
  p_bind :
  assert property (@(posedge clk_i) !rst_ni || bind_match);
  p_bind_slot :
  assert property (@(posedge clk_i) !rst_ni || !(bind_valid_o && bind_o.accept) || bind_slot_ok);
  p_pkt_valid :
  assert property (@(posedge clk_i) !rst_ni || pkt_valid_o == rx_expect_valid);
  p_pkt_order :
  assert property (@(posedge clk_i) !rst_ni || !pkt_valid_o || pkt_match);
  p_crd_bound :
  assert property (@(posedge clk_i) !rst_ni || !crd_valid_o || crd_ok);
  p_credit_sum :
  assert property (@(posedge clk_i) !rst_ni || credit_sum_ok);
  p_crd_link :
  assert property (@(posedge clk_i) !rst_ni || !crd_valid_o || (active_q && !u0_entry_i));
  p_crd_progress :
  assert property (@(posedge clk_i) !rst_ni || credit_wait_q <= 4'(CREDIT_WAIT));
  p_rx_lc :
  assert property (@(posedge clk_i) !rst_ni || link_reset_i ||
                   (rx_lc_valid_o == lc_stage1_forward && (!rx_lc_valid_o || rx_lc_o == lc_stage1_q)));

`else

  a_ack_valid :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !link_reset_i |-> ack_valid_o == ack_expect_valid)
  else $error("ack_valid_o differs from the acknowledgment model");
  a_ack_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !link_reset_i && ack_valid_o |-> ack_lc_o == ack_expect)
  else $error("ack_lc_o %h, model expects %h", ack_lc_o, ack_expect);
  a_ack_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !full_drop_q)
  else $error("a header met a full acknowledgment queue");
  a_events :
  assert property (@(posedge clk_i) disable iff (!rst_ni) events_match)
  else $error("event pulses differ from the decision model");
  a_bind :
  assert property (@(posedge clk_i) disable iff (!rst_ni) bind_match)
  else $error("bind differs from the decision model");
  a_bind_slot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) bind_valid_o && bind_o.accept |-> bind_slot_ok)
  else $error("accepted header bound to slot %0d, held or of the wrong class", bind_o.slot);
  a_pkt_valid :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pkt_valid_o == rx_expect_valid)
  else $error("pkt_valid_o differs from the Rx buffer model");
  a_pkt_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pkt_valid_o |-> pkt_match)
  else
    $error(
        "pkt_o header %0d cls %0d dpp %0d dl %0d df %0d depth %0d slot %0d src %0d, model %p",
        pkt_o.entry.hdr[2][IdW-1:0],
        pkt_o.entry.cls,
        pkt_o.entry.has_dpp,
        pkt_o.entry.dl,
        pkt_o.entry.df,
        pkt_o.entry.depth,
        pkt_o.slot,
        pkt_o.entry.src,
        rx_expect
    );
  a_crd_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) crd_valid_o |-> crd_ok)
  else $error("LCRD_x %h offered out of order or without an owed slot", crd_lc_o);
  a_credit_sum :
  assert property (@(posedge clk_i) disable iff (!rst_ni) credit_sum_ok)
  else $error("credits out plus held slots exceed the slots of a class");
  a_crd_link :
  assert property (@(posedge clk_i) disable iff (!rst_ni) crd_valid_o |-> active_q && !u0_entry_i)
  else
    $error(
        "LCRD_x offered outside U0 (link_reset %0d active %0d u0_entry %0d)",
        link_reset_i,
        active_q,
        u0_entry_i
    );
  a_crd_progress :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   credit_owed && !crd_valid_o [* CREDIT_WAIT] |=> crd_valid_o || !credit_owed)
  else $error("owed credit not offered");
  a_rx_lc :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   !link_reset_i |-> rx_lc_valid_o == lc_stage1_forward &&
                   (!rx_lc_valid_o || rx_lc_o == lc_stage1_q))
  else $error("rx_lc_o differs from the received link command");

`endif

endmodule
