module lnh_rx_ack_sva_tb;
  import lnh_pkg::*;

  localparam int unsigned Cycles = 200000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  string name = "rx_ack_sva";

  // port 1 of the small build at x1, and port 0 of the large build at x1 or x2, each with its own choices
  int unsigned accept_count[2] = '{0, 0};

  bind lnh_rx_ack lnh_rx_ack_sva #(
      .CFG (CFG),
      .PORT(PORT)
  ) u_sva (.*);

  function automatic logic chance(int unsigned percent);
    return ($urandom % 100) < percent;
  endfunction

  // a random lc word, mostly LRTY, LGOOD or LCRD so that the ignore state is left again
  function automatic logic [10:0] random_lc();
    case ($urandom % 6)
      0, 1: return LNH_LC_LRTY;
      2: return lnh_lc_lgood(4'($urandom));
      3: return lnh_lc_lcrd(1'($urandom), 3'($urandom));
      4: return LNH_LC_LGO_U1;
      default: return 11'($urandom);
    endcase
  endfunction

  always #1 clk = !clk;

  for (genvar env = 0; env < 2; env++) begin : g_env
    localparam int unsigned Build = env;
    localparam int unsigned Port = env == 0 ? 1 : 0;
    localparam int unsigned Lanes = env == 0 ? 0 : 2;
    localparam int unsigned Slots = lnh_port_slots(
        Build == 1 ? LNH_CFG_LARGE : LNH_CFG_SMALL, Port
    );

    logic go_down;
    logic go_up;
    logic enter_u0;
    logic leave_u0;
    logic speed_choice;
    logic lanes_choice;
    logic [7:0] periodic_tt_choice;
    logic hdr_choice;
    logic [1:0] type_choice;
    logic [2:0] tt_choice;
    logic [3:0] seq_choice;
    logic dl_choice;
    logic df_choice;
    logic [2:0] depth_choice;
    logic crc16_ok;
    logic crc5_ok;
    logic k_err;
    logic dph_start_choice;
    logic replica_ok_choice;
    logic [10:0] replica_len;
    logic lc_choice;
    logic [10:0] lc_info;
    logic gap;
    logic [Slots-1:0] free_choice;
    logic pkt_ready_choice;

    // partner sequence guess, so that most headers arrive in sequence
    logic [3:0] partner_seq;
    logic [3:0] last_lgood;

    lnh_rx_ack_fv #(
        .BUILD(Build),
        .PORT (Port),
        .SPEED(2),
        .LANES(Lanes)
    ) u_fv (
        .clk_i               (clk),
        .rst_ni              (rst_n),
        .go_down_i           (go_down),
        .go_up_i             (go_up),
        .enter_u0_i          (enter_u0),
        .leave_u0_i          (leave_u0),
        .speed_choice_i      (speed_choice),
        .lanes_choice_i      (lanes_choice),
        .periodic_tt_choice_i(periodic_tt_choice),
        .hdr_choice_i        (hdr_choice),
        .type_choice_i       (type_choice),
        .tt_choice_i         (tt_choice),
        .seq_choice_i        (seq_choice),
        .dl_choice_i         (dl_choice),
        .df_choice_i         (df_choice),
        .depth_choice_i      (depth_choice),
        .crc16_ok_i          (crc16_ok),
        .crc5_ok_i           (crc5_ok),
        .k_err_i             (k_err),
        .dph_start_choice_i  (dph_start_choice),
        .replica_ok_choice_i (replica_ok_choice),
        .replica_len_i       (replica_len),
        .lc_choice_i         (lc_choice),
        .lc_info_i           (lc_info),
        .gap_i               (gap),
        .free_choice_i       (free_choice),
        .pkt_ready_choice_i  (pkt_ready_choice)
    );

    // new choices after each rising edge
    always @(posedge clk) begin
      go_down <= chance(1) && chance(20);
      go_up <= chance(30);
      enter_u0 <= chance(20);
      leave_u0 <= chance(1);
      speed_choice <= 1'($urandom);
      lanes_choice <= 1'($urandom);
      periodic_tt_choice <= 8'($urandom);
      hdr_choice <= chance(30);
      type_choice <= 2'($urandom);
      tt_choice <= 3'($urandom);
      seq_choice <= chance(85) ? partner_seq : 4'($urandom);
      dl_choice <= 1'($urandom);
      df_choice <= chance(20);
      depth_choice <= 3'($urandom);
      crc16_ok <= chance(95);
      crc5_ok <= chance(98);
      k_err <= chance(2);
      dph_start_choice <= chance(70);
      replica_ok_choice <= chance(80);
      replica_len <= 11'($urandom);
      lc_choice <= chance(15);
      lc_info <= random_lc();
      gap <= chance(60);
      free_choice <= Slots'($urandom) & {Slots{chance(20)}};
      pkt_ready_choice <= chance(70);
    end

    // follow the acknowledgments like a partner that resends from the last LGOOD_n
    always @(posedge clk) begin
      if (!rst_n || u_fv.link_reset) begin
        partner_seq <= '0;
        last_lgood  <= 4'hf;
      end else begin
        if (u_fv.hdr_valid && u_fv.hdr.hdr[3][18:16] == partner_seq[2:0])
          partner_seq <= partner_seq + 4'd1;
        if (u_fv.ack_valid && u_fv.ack_ready) begin
          if (lnh_lc_kind(u_fv.ack_lc) == LNH_LC_K_LGOOD) last_lgood <= u_fv.ack_lc[3:0];
          else partner_seq <= last_lgood + 4'd1;
        end
        if (u_fv.u0_entry) partner_seq <= last_lgood + 4'd1;
        if (u_fv.bind_valid && u_fv.bind_rec.accept) accept_count[env] <= accept_count[env] + 1;
      end
    end
  end

  initial begin
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    repeat (Cycles) @(posedge clk);
    if (accept_count[0] < 1000 || accept_count[1] < 1000) begin
      $display("FAIL %s: only %0d and %0d headers accepted, stimulus too weak", name,
               accept_count[0], accept_count[1]);
      $finish;
    end
    $display("PASS %s", name);
    $finish;
  end

  initial begin
    #(4 * Cycles + 1000);
    $display("FAIL %s: watchdog", name);
    $fatal(1);
  end

endmodule
