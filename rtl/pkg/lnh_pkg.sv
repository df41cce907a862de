package lnh_pkg;

  // build configuration

  // up_type2 is the number of Type 2 receive buffers of port 0 in Gen 2 modes
  typedef struct packed {
    logic [3:0] num_ds;
    logic [3:0] pool_banks;
    logic [2:0] up_type2;
  } lnh_cfg_t;

  localparam lnh_cfg_t LNH_CFG_SMALL = '{num_ds: 4'd4, pool_banks: 4'd2, up_type2: 3'd2};
  localparam lnh_cfg_t LNH_CFG_LARGE = '{num_ds: 4'd7, pool_banks: 4'd4, up_type2: 3'd4};

  // every port owns one Type 1 slot and its Type 2 slots, numbered from port 0, then the controller's
  localparam int unsigned LNH_SLOTS_PER_PORT = 3;
  localparam int unsigned LNH_BANK_LINES = 256;
  localparam int unsigned LNH_LINE_BYTES = 32;
  localparam int unsigned LNH_SLOT_LINES = 32;
  localparam int unsigned LNH_MAX_DPP = 1024;
  localparam int unsigned LNH_MAX_CREDITS = 4;
  localparam int unsigned LNH_MAX_CREDITS_X2 = 7;
  localparam int unsigned LNH_UP_TX_HDRS = 16;
  localparam int unsigned LNH_TX_HDRS = 8;

  // fixed widths sized for the large build
  localparam int unsigned LNH_MAX_PORTS = 8;
  localparam int unsigned LNH_PORT_W = 3;
  localparam int unsigned LNH_EP_W = 4;
  localparam int unsigned LNH_SLOT_W = 5;
  localparam int unsigned LNH_DESC_W = 6;
  localparam int unsigned LNH_LEN_W = 11;
  localparam int unsigned LNH_TAG_W = 2;

  function automatic int unsigned lnh_num_ports(lnh_cfg_t cfg);
    return int'(cfg.num_ds) + 1;
  endfunction

  // the controller endpoint follows the last port
  function automatic int unsigned lnh_ctl_ep(lnh_cfg_t cfg);
    return int'(cfg.num_ds) + 1;
  endfunction

  function automatic int unsigned lnh_port_slots(lnh_cfg_t cfg, int unsigned port);
    return (port == 0) ? int'(cfg.up_type2) + 1 : LNH_SLOTS_PER_PORT;
  endfunction

  function automatic int unsigned lnh_slot_base(lnh_cfg_t cfg, int unsigned port);
    return (port == 0) ? 0 : lnh_port_slots(cfg, 0) + LNH_SLOTS_PER_PORT * (port - 1);
  endfunction

  function automatic int unsigned lnh_ctl_slot(lnh_cfg_t cfg);
    return lnh_slot_base(cfg, int'(cfg.num_ds) + 1);
  endfunction

  function automatic int unsigned lnh_num_slots(lnh_cfg_t cfg);
    return lnh_ctl_slot(cfg) + 1;
  endfunction

  // the endpoint that writes a slot, the controller for the last one
  function automatic int unsigned lnh_slot_owner(lnh_cfg_t cfg, int unsigned slot);
    int unsigned owner;
    owner = int'(cfg.num_ds) + 1;
    for (int unsigned p = 0; p <= int'(cfg.num_ds); p++) begin
      if (slot >= lnh_slot_base(cfg, p) && slot < lnh_slot_base(cfg, p) + lnh_port_slots(cfg, p)) owner = p;
    end
    return owner;
  endfunction

  // symbols

  typedef enum logic [3:0] {
    LNH_K_DATA = 4'd0,
    LNH_K_SHP  = 4'd1,
    LNH_K_DPHP = 4'd2,
    LNH_K_SDP  = 4'd3,
    LNH_K_END  = 4'd4,
    LNH_K_EDB  = 4'd5,
    LNH_K_SLC  = 4'd6,
    LNH_K_EPF  = 4'd7,
    LNH_K_SKP  = 4'd8
  } lnh_kind_e;

  // downstream ports carry four symbols a word, port 0 eight, and pool beats hold up to eight bytes
  localparam int unsigned LNH_LANES = 4;
  localparam int unsigned LNH_UP_LANES = 8;
  localparam int unsigned LNH_BEAT_BYTES = 8;

  // cycles from the last symbol of a header on rx_sym_i to its record, when no replica follows
  localparam int unsigned LNH_RX_RECORD_LAG = 3;

  typedef struct packed {
    logic [LNH_LANES-1:0][7:0] data;
    lnh_kind_e [LNH_LANES-1:0] kind;
  } lnh_sym_word_t;

  // receive: every lane carries a symbol, unused lanes carry SKP
  typedef struct packed {
    lnh_sym_word_t word;
    logic          valid;
  } lnh_rx_sym_t;

  // transmit: lanes 0 to count-1 carry symbols, the rest is logical idle
  typedef struct packed {
    lnh_sym_word_t word;
    logic [2:0]    count;
    logic          valid;
  } lnh_tx_sym_t;

  typedef struct packed {
    logic [LNH_UP_LANES-1:0][7:0] data;
    lnh_kind_e [LNH_UP_LANES-1:0] kind;
  } lnh_up_sym_word_t;

  typedef struct packed {
    lnh_up_sym_word_t word;
    logic             valid;
  } lnh_up_rx_sym_t;

  typedef struct packed {
    lnh_up_sym_word_t word;
    logic [3:0]       count;
    logic             valid;
  } lnh_up_tx_sym_t;

  // link status and requests

  typedef enum logic [2:0] {
    LNH_LS_DOWN     = 3'd0,
    LNH_LS_POLLING  = 3'd1,
    LNH_LS_U0       = 3'd2,
    LNH_LS_U1       = 3'd3,
    LNH_LS_U2       = 3'd4,
    LNH_LS_U3       = 3'd5,
    LNH_LS_RECOVERY = 3'd6
  } lnh_link_state_e;

  typedef enum logic {
    LNH_GEN1 = 1'b0,
    LNH_GEN2 = 1'b1
  } lnh_speed_e;

  typedef struct packed {
    lnh_link_state_e state;
    lnh_speed_e      speed;
  } lnh_link_status_t;

  typedef enum logic {
    LNH_X1 = 1'b0,
    LNH_X2 = 1'b1
  } lnh_lanes_e;

  // port 0 also reports its lane count, and Gen 1x2 is not a supported mode
  typedef struct packed {
    lnh_link_state_e state;
    lnh_speed_e      speed;
    lnh_lanes_e      lanes;
  } lnh_up_link_status_t;

  function automatic logic lnh_up_mode_ok(lnh_up_link_status_t link);
    return !(link.speed == LNH_GEN1 && link.lanes == LNH_X2);
  endfunction

  typedef enum logic [2:0] {
    LNH_REQ_NONE     = 3'd0,
    LNH_REQ_U1       = 3'd1,
    LNH_REQ_U2       = 3'd2,
    LNH_REQ_U3       = 3'd3,
    LNH_REQ_U0       = 3'd4,
    LNH_REQ_RECOVERY = 3'd5,
    LNH_REQ_RETRAIN  = 3'd6
  } lnh_link_req_e;

  function automatic logic lnh_link_up(lnh_link_state_e state);
    return state inside {LNH_LS_U0, LNH_LS_U1, LNH_LS_U2, LNH_LS_U3, LNH_LS_RECOVERY};
  endfunction

  // header packet: dw[0] is sent first, byte 0 of a doubleword in bits 7:0

  typedef logic [3:0][31:0] lnh_hdr_t;

  localparam int unsigned LNH_TYPE_LSB = 0;
  localparam int unsigned LNH_TYPE_W = 5;
  localparam int unsigned LNH_ROUTE_LSB = 5;
  localparam int unsigned LNH_ROUTE_W = 20;
  localparam int unsigned LNH_ADDR_LSB = 25;
  localparam int unsigned LNH_ADDR_W = 7;
  localparam int unsigned LNH_TP_SUB_LSB = 0;
  localparam int unsigned LNH_LMP_SUB_LSB = 5;
  localparam int unsigned LNH_SUB_W = 4;
  localparam int unsigned LNH_TT_LSB = 12;
  localparam int unsigned LNH_TT_W = 3;
  localparam int unsigned LNH_CORR_LSB = 8;
  localparam int unsigned LNH_CORR_W = 13;
  localparam int unsigned LNH_MAX_DEPTH = 4;

  // link control word, bits 31:16 of dw[3]
  typedef struct packed {
    logic [4:0] crc5;
    logic       df;
    logic       dl;
    logic [2:0] depth;
    logic [1:0] rsvd;
    logic [3:0] seq;
  } lnh_lcw_t;

  typedef enum logic [4:0] {
    LNH_TYPE_LMP = 5'b00000,
    LNH_TYPE_TP  = 5'b00100,
    LNH_TYPE_DPH = 5'b01000,
    LNH_TYPE_ITP = 5'b01100
  } lnh_type_e;

  typedef enum logic [3:0] {
    LNH_TP_ACK       = 4'd1,
    LNH_TP_NRDY      = 4'd2,
    LNH_TP_ERDY      = 4'd3,
    LNH_TP_STATUS    = 4'd4,
    LNH_TP_STALL     = 4'd5,
    LNH_TP_DEV_NOTE  = 4'd6,
    LNH_TP_PING      = 4'd7,
    LNH_TP_PING_RESP = 4'd8
  } lnh_tp_sub_e;

  typedef enum logic [3:0] {
    LNH_LMP_SET_LINK_FUNC = 4'd1,
    LNH_LMP_U2_INACT      = 4'd2,
    LNH_LMP_VENDOR_TEST   = 4'd3,
    LNH_LMP_PORT_CAP      = 4'd4,
    LNH_LMP_PORT_CFG      = 4'd5,
    LNH_LMP_PORT_CFG_RSP  = 4'd6,
    LNH_LMP_PTM           = 4'd7
  } lnh_lmp_sub_e;

  function automatic lnh_lcw_t lnh_lcw(lnh_hdr_t hdr);
    return lnh_lcw_t'(hdr[3][31:16]);
  endfunction

  function automatic logic [4:0] lnh_hdr_type(lnh_hdr_t hdr);
    return hdr[0][LNH_TYPE_LSB+:LNH_TYPE_W];
  endfunction

  // link command word: class b10:9, type b8:7, subtype b6:0, crc-5 b15:11

  typedef logic [10:0] lnh_lc_info_t;

  localparam lnh_lc_info_t LNH_LC_LGOOD = 11'b00_00_0000000;
  localparam lnh_lc_info_t LNH_LC_LCRD = 11'b00_01_0000000;
  localparam lnh_lc_info_t LNH_LC_LRTY = 11'b00_10_0000000;
  localparam lnh_lc_info_t LNH_LC_LBAD = 11'b00_11_0000000;
  localparam lnh_lc_info_t LNH_LC_LGO_U1 = 11'b01_00_0000001;
  localparam lnh_lc_info_t LNH_LC_LGO_U2 = 11'b01_00_0000010;
  localparam lnh_lc_info_t LNH_LC_LGO_U3 = 11'b01_00_0000011;
  localparam lnh_lc_info_t LNH_LC_LAU = 11'b01_01_0000000;
  localparam lnh_lc_info_t LNH_LC_LXU = 11'b01_10_0000000;
  localparam lnh_lc_info_t LNH_LC_LPMA = 11'b01_11_0000000;
  localparam lnh_lc_info_t LNH_LC_LUP = 11'b10_00_0000000;
  localparam lnh_lc_info_t LNH_LC_LDN = 11'b10_11_0000000;

  typedef enum logic [3:0] {
    LNH_LC_K_LGOOD,
    LNH_LC_K_LCRD,
    LNH_LC_K_LRTY,
    LNH_LC_K_LBAD,
    LNH_LC_K_LGO_U1,
    LNH_LC_K_LGO_U2,
    LNH_LC_K_LGO_U3,
    LNH_LC_K_LAU,
    LNH_LC_K_LXU,
    LNH_LC_K_LPMA,
    LNH_LC_K_LUP,
    LNH_LC_K_LDN,
    LNH_LC_K_UNKNOWN
  } lnh_lc_kind_e;

  function automatic lnh_lc_info_t lnh_lc_lgood(logic [3:0] seq);
    return LNH_LC_LGOOD | lnh_lc_info_t'(seq);
  endfunction

  // type2 selects LCRD2_x on a Gen 2 link, letter A is 0 and G is 6
  function automatic lnh_lc_info_t lnh_lc_lcrd(logic type2, logic [2:0] letter);
    return LNH_LC_LCRD | {7'd0, type2, letter};
  endfunction

  function automatic lnh_lc_kind_e lnh_lc_kind(lnh_lc_info_t info);
    unique casez (info)
      11'b00_00_000????: return LNH_LC_K_LGOOD;
      11'b00_01_000????: return LNH_LC_K_LCRD;
      11'b00_10_0000000: return LNH_LC_K_LRTY;
      11'b00_11_0000000: return LNH_LC_K_LBAD;
      11'b01_00_0000001: return LNH_LC_K_LGO_U1;
      11'b01_00_0000010: return LNH_LC_K_LGO_U2;
      11'b01_00_0000011: return LNH_LC_K_LGO_U3;
      11'b01_01_0000000: return LNH_LC_K_LAU;
      11'b01_10_0000000: return LNH_LC_K_LXU;
      11'b01_11_0000000: return LNH_LC_K_LPMA;
      11'b10_00_0000000: return LNH_LC_K_LUP;
      11'b10_11_0000000: return LNH_LC_K_LDN;
      default: return LNH_LC_K_UNKNOWN;
    endcase
  endfunction

  // crc functions
  //
  // Data bits enter least significant bit of each byte first. The remainder is inverted and stored bit
  // reversed, so its most significant bit is sent first and a check over data and field leaves the
  // fixed residual (f6aah, 01100b, c704dd7bh).

  localparam logic [15:0] LNH_CRC16_POLY = 16'h100b;
  localparam logic [15:0] LNH_CRC16_SEED = 16'hffff;
  localparam logic [4:0] LNH_CRC5_POLY = 5'b00101;
  localparam logic [4:0] LNH_CRC5_SEED = 5'b11111;
  localparam logic [31:0] LNH_CRC32_POLY = 32'h04c11db7;
  localparam logic [31:0] LNH_CRC32_SEED = 32'hffffffff;

  // xor masks
  //
  // Every remainder bit is an xor of fixed data and seed bits. The masks are found at elaboration by
  // shifting masks instead of bits through the serial register, and each function below is then one
  // wide xor per bit, which synthesis can build as a balanced tree. Mask bits below the data width pick
  // data bits, the bits above pick the incoming remainder.

  localparam int unsigned LNH_CRC16_IN_W = 96 + 16;
  localparam int unsigned LNH_CRC5_IN_W = 11 + 5;
  localparam int unsigned LNH_CRC32_IN_W = 32 + 32;
  localparam int unsigned LNH_CRC32_WIDE_IN_W = 64 + 32;

  function automatic logic [15:0][LNH_CRC16_IN_W-1:0] lnh_crc16_masks();
    logic [15:0][LNH_CRC16_IN_W-1:0] state;
    logic [LNH_CRC16_IN_W-1:0] feedback;
    for (int b = 0; b < 16; b++) state[b] = LNH_CRC16_IN_W'(1) << (96 + b);
    for (int i = 0; i < 96; i++) begin
      feedback = state[15] ^ (LNH_CRC16_IN_W'(1) << i);
      for (int b = 15; b > 0; b--) state[b] = state[b-1] ^ (LNH_CRC16_POLY[b] ? feedback : '0);
      state[0] = LNH_CRC16_POLY[0] ? feedback : '0;
    end
    return state;
  endfunction

  function automatic logic [4:0][LNH_CRC5_IN_W-1:0] lnh_crc5_masks();
    logic [4:0][LNH_CRC5_IN_W-1:0] state;
    logic [LNH_CRC5_IN_W-1:0] feedback;
    for (int b = 0; b < 5; b++) state[b] = LNH_CRC5_IN_W'(1) << (11 + b);
    for (int i = 0; i < 11; i++) begin
      feedback = state[4] ^ (LNH_CRC5_IN_W'(1) << i);
      for (int b = 4; b > 0; b--) state[b] = state[b-1] ^ (LNH_CRC5_POLY[b] ? feedback : '0);
      state[0] = LNH_CRC5_POLY[0] ? feedback : '0;
    end
    return state;
  endfunction

  // one mask set per byte count, 1 to 8 bytes
  function automatic logic [7:0][31:0][LNH_CRC32_WIDE_IN_W-1:0] lnh_crc32_wide_masks();
    logic [7:0][31:0][LNH_CRC32_WIDE_IN_W-1:0] after;
    logic [31:0][LNH_CRC32_WIDE_IN_W-1:0] state;
    logic [LNH_CRC32_WIDE_IN_W-1:0] feedback;
    for (int b = 0; b < 32; b++) state[b] = LNH_CRC32_WIDE_IN_W'(1) << (64 + b);
    for (int i = 0; i < 64; i++) begin
      feedback = state[31] ^ (LNH_CRC32_WIDE_IN_W'(1) << i);
      for (int b = 31; b > 0; b--) state[b] = state[b-1] ^ (LNH_CRC32_POLY[b] ? feedback : '0);
      state[0] = LNH_CRC32_POLY[0] ? feedback : '0;
      if (i % 8 == 7) after[i/8] = state;
    end
    return after;
  endfunction

  // The first four byte counts of the wide set serve the 4-byte form, because the data bits above 32 have
  // not entered the register by then and their mask bits are zero.
  function automatic logic [3:0][31:0][LNH_CRC32_IN_W-1:0] lnh_crc32_masks();
    logic [7:0][31:0][LNH_CRC32_WIDE_IN_W-1:0] wide;
    logic [3:0][31:0][LNH_CRC32_IN_W-1:0] masks;
    wide = lnh_crc32_wide_masks();
    for (int n = 0; n < 4; n++) begin
      for (int b = 0; b < 32; b++) masks[n][b] = {wide[n][b][LNH_CRC32_WIDE_IN_W-1-:32], wide[n][b][31:0]};
    end
    return masks;
  endfunction

  localparam logic [15:0][LNH_CRC16_IN_W-1:0] LNH_CRC16_MASKS = lnh_crc16_masks();
  localparam logic [4:0][LNH_CRC5_IN_W-1:0] LNH_CRC5_MASKS = lnh_crc5_masks();
  localparam logic [3:0][31:0][LNH_CRC32_IN_W-1:0] LNH_CRC32_MASKS = lnh_crc32_masks();
  localparam logic [7:0][31:0][LNH_CRC32_WIDE_IN_W-1:0] LNH_CRC32_WIDE_MASKS = lnh_crc32_wide_masks();

  // crc results

  function automatic logic [15:0] lnh_crc16(logic [95:0] data);
    logic [15:0] crc;
    logic [15:0] field;
    for (int b = 0; b < 16; b++) crc[b] = ^({LNH_CRC16_SEED, data} & LNH_CRC16_MASKS[b]);
    for (int i = 0; i < 16; i++) field[i] = ~crc[15-i];
    return field;
  endfunction

  function automatic logic [4:0] lnh_crc5(logic [10:0] data);
    logic [4:0] crc;
    logic [4:0] field;
    for (int b = 0; b < 5; b++) crc[b] = ^({LNH_CRC5_SEED, data} & LNH_CRC5_MASKS[b]);
    for (int i = 0; i < 5; i++) field[i] = ~crc[4-i];
    return field;
  endfunction

  // bytes 0 to count-1 of data enter, in lane order, and a count past 4 takes all four
  function automatic logic [31:0] lnh_crc32_step(logic [31:0] crc, logic [31:0] data,
                                                 logic [2:0] count);
    logic [4:0][31:0] next;
    next[0] = crc;
    for (int bytes = 1; bytes <= 4; bytes++) begin
      for (int b = 0; b < 32; b++) next[bytes][b] = ^({crc, data} & LNH_CRC32_MASKS[bytes-1][b]);
    end
    return (count >= 3'd4) ? next[4] : next[count[1:0]];
  endfunction

  // bytes 0 to count-1 of data enter, in lane order, and a count past 8 takes all eight
  function automatic logic [31:0] lnh_crc32_step_wide(logic [31:0] crc, logic [63:0] data,
                                                      logic [3:0] count);
    logic [8:0][31:0] next;
    next[0] = crc;
    for (int bytes = 1; bytes <= 8; bytes++) begin
      for (int b = 0; b < 32; b++) next[bytes][b] = ^({crc, data} & LNH_CRC32_WIDE_MASKS[bytes-1][b]);
    end
    return (count >= 4'd8) ? next[8] : next[count[2:0]];
  endfunction

  // the four crc bytes as they follow the data, byte 0 in bits 7:0
  function automatic logic [31:0] lnh_crc32_field(logic [31:0] crc);
    logic [31:0] field;
    for (int i = 0; i < 32; i++) field[i] = ~crc[31-i];
    return field;
  endfunction

  function automatic logic [15:0] lnh_lc_word(lnh_lc_info_t info);
    return {lnh_crc5(info), info};
  endfunction

  function automatic logic lnh_lc_word_ok(logic [15:0] word);
    return word[15:11] == lnh_crc5(word[10:0]);
  endfunction

  // gen 2 length replica copy: data length in b10:0, crc-5 in b15:11
  function automatic logic [15:0] lnh_replica_word(logic [LNH_LEN_W-1:0] len);
    return {lnh_crc5(len), len};
  endfunction

  // credit classes

  typedef enum logic {
    LNH_CLS_T1 = 1'b0,
    LNH_CLS_T2 = 1'b1
  } lnh_class_e;

  // deframer to rx_ack, one record per framed header

  typedef struct packed {
    lnh_hdr_t             hdr;
    logic                 dph;
    logic                 k_err;
    logic                 crc16_ok;
    logic                 crc5_ok;
    logic                 dph_start;
    logic                 replica_ok;
    logic [LNH_LEN_W-1:0] replica_len;
    logic [LNH_TAG_W-1:0] tag;
  } lnh_rx_hdr_t;

  // deframer to the pool writer, one stream per dph record, crc-32 stripped
  typedef struct packed {
    logic [LNH_BEAT_BYTES-1:0][7:0] data;
    logic [3:0]                     count;
    logic                           first;
    logic                           last;
    logic                           bad;
    logic [LNH_TAG_W-1:0]           tag;
  } lnh_dpp_beat_t;

  // rx_ack to the pool writer, one per dph record and one per accepted header
  typedef struct packed {
    logic [LNH_SLOT_W-1:0] slot;
    logic                  accept;
    logic                  has_dpp;
    logic [LNH_TAG_W-1:0]  tag;
  } lnh_bind_t;

  // header store entry, also the record that travels from rx_ack to the router and on to tx_replay
  typedef struct packed {
    logic [2:0][31:0]     hdr;
    logic                 dl;
    logic                 df;
    logic [2:0]           depth;
    logic                 has_dpp;
    logic                 len_ok;
    logic [LNH_LEN_W-1:0] len;
    lnh_class_e           cls;
    logic [LNH_EP_W-1:0]  src;
  } lnh_hentry_t;

  typedef struct packed {
    lnh_hentry_t           entry;
    logic [LNH_SLOT_W-1:0] slot;
  } lnh_rx_pkt_t;

  // router to a scheduler queue
  typedef struct packed {
    logic [LNH_DESC_W-1:0] desc;
    lnh_class_e            cls;
    logic [LNH_EP_W-1:0]   src;
    logic                  deferred;
    logic                  has_dpp;
    logic                  len_ok;
  } lnh_enq_t;

  // itp time base: a free-running count of Correction units, integer part only in stamps
  localparam int unsigned LNH_ITP_TIME_W = 24;
  localparam int unsigned LNH_ITP_FRAC_W = 16;
  localparam int unsigned LNH_ITP_UNIT_W = 24;
  localparam logic [LNH_CORR_W-1:0] LNH_CORR_MAX = '1;

  // header made inside the core by lnh_lmp or lnh_itp: Type 1, no buffer, no dpp
  typedef struct packed {
    logic [2:0][31:0]          hdr;
    logic                      dl;
    logic                      itp;
    logic [LNH_ITP_TIME_W-1:0] stamp;
  } lnh_local_hdr_t;

  // scheduler to tx_replay, len is final; a local header has no descriptor to release
  typedef struct packed {
    lnh_hentry_t               entry;
    logic [LNH_DESC_W-1:0]     desc;
    logic                      local_hdr;
    logic                      itp;
    logic [LNH_ITP_TIME_W-1:0] stamp;
  } lnh_tx_pkt_t;

  // tx_replay to framer: dw[3] holds the link control word without crc, the framer adds both crcs
  typedef struct packed {
    lnh_hdr_t                  hdr;
    logic                      has_dpp;
    logic                      dph_start;
    logic [LNH_LEN_W-1:0]      len;
    logic [LNH_SLOT_W-1:0]     slot;
    logic                      resend;
    logic                      itp;
    logic                      corr_fixed;
    logic [LNH_ITP_TIME_W-1:0] stamp;
  } lnh_tx_hdr_t;

  // the Correction an itp copy left with, kept by tx_replay for its resends
  typedef struct packed {
    logic [3:0]            seq;
    logic [LNH_CORR_W-1:0] corr;
  } lnh_corr_wr_t;

  // framer to the pool reader and back
  typedef struct packed {
    logic [LNH_SLOT_W-1:0] slot;
    logic [LNH_LEN_W-1:0]  len;
  } lnh_rd_req_t;

  typedef struct packed {
    logic [LNH_BEAT_BYTES-1:0][7:0] data;
    logic [3:0]                     count;
    logic                           last;
    logic                           bad;
  } lnh_rd_beat_t;

  typedef struct packed {
    lnh_hentry_t entry;
    logic        bad;
  } lnh_hs_rsp_t;

  // the header store is indexed by slot; copy also makes the slot's second descriptor live
  typedef struct packed {
    logic [LNH_SLOT_W-1:0] slot;
    logic                  copy;
    lnh_hentry_t           entry;
  } lnh_hs_wr_t;

  // pool slot status, per slot
  typedef struct packed {
    logic                 closed;
    logic                 bad;
    logic                 cut_ready;
    logic                 begun;
    logic [LNH_LEN_W-1:0] len;
  } lnh_slot_stat_t;

  // per-port events counted by the register block, one-cycle pulses
  typedef struct packed {
    logic hdr_err;
    logic seq_err;
    logic lbad_sent;
    logic replay;
    logic recovery;
    logic no_credit;
    logic lcmd_drop;
    logic dpp_bad;
    logic tx_edb;
    logic ecc_corr;
    logic ecc_uncorr;
    logic itp_miss;
    logic uncfg_drop;
    logic lmp_drop;
    logic lpm_entry;
    logic lpm_reject;
  } lnh_port_evt_t;

  // link management

  typedef enum logic [1:0] {
    LNH_LMP_IDLE = 2'd0,
    LNH_LMP_CAP  = 2'd1,
    LNH_LMP_CFG  = 2'd2,
    LNH_LMP_DONE = 2'd3
  } lnh_lmp_state_e;

  // payloads of the lmps the hub sends: dw0 bits 31:9, dw1 and dw2, type and subtype are filled in
  typedef struct packed {
    logic [2:0][31:0] cap;
    logic [2:0][31:0] cfg;
    logic [2:0][31:0] rsp;
  } lnh_lmp_cfg_t;

  // an lmp the controller sends on one port, dw0 to dw2 as sent
  typedef struct packed {
    logic [LNH_PORT_W-1:0] port;
    logic [2:0][31:0]      hdr;
  } lnh_ctl_lmp_t;

  // power management settings of one port
  typedef struct packed {
    logic [7:0] u1_timeout;
    logic [7:0] u2_timeout;
    logic       force_accept;
    logic       u3_req;
    logic       resume_req;
    logic       u1_enable;
    logic       u2_enable;
  } lnh_lpm_cfg_t;

  localparam int unsigned LNH_U2_TIMEOUT_US = 256;

  // apb4

  localparam int unsigned LNH_APB_ADDR_W = 12;

  typedef struct packed {
    logic [LNH_APB_ADDR_W-1:0] paddr;
    logic                      psel;
    logic                      penable;
    logic                      pwrite;
    logic [31:0]               pwdata;
    logic [3:0]                pstrb;
    logic [2:0]                pprot;
  } lnh_apb_req_t;

  typedef struct packed {
    logic        pready;
    logic [31:0] prdata;
    logic        pslverr;
  } lnh_apb_rsp_t;

  // static configuration from the register block
  typedef struct packed {
    logic [2:0]                hub_depth;
    logic                      depth_valid;
    logic [6:0]                hub_addr;
    logic [7:0]                periodic_tt;
    logic [7:0]                type2_wait;
    logic [2:0]                cut_lines;
    logic [15:0]               idle_us;
    logic [LNH_ITP_UNIT_W-1:0] itp_unit;
  } lnh_core_cfg_t;

  localparam int unsigned LNH_HS_LATENCY = 3;

  // link-layer timers in microseconds
  localparam int unsigned LNH_PENDING_HP_US = 10;
  localparam int unsigned LNH_CREDIT_HP_US = 5000;
  localparam int unsigned LNH_PM_LC_US = 4;
  localparam int unsigned LNH_PM_ENTRY_US = 8;
  localparam int unsigned LNH_PM_LC_X2_US = 8;
  localparam int unsigned LNH_PM_ENTRY_X2_US = 16;

endpackage
