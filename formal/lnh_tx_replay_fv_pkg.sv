package lnh_tx_replay_fv_pkg;
  import lnh_pkg::*;

  // DW2 of every header the harness offers: the descriptor, then the choices it was made from
  typedef struct packed {
    logic                  df;
    logic                  dpp;
    logic                  itp;
    logic                  local_hdr;
    logic                  dl;
    logic                  type2;
    logic [LNH_DESC_W-1:0] id;
  } stamp_t;

  localparam int unsigned StampW = $bits(stamp_t);

  function automatic logic [LNH_CORR_W-1:0] corr_accepted(logic [LNH_DESC_W-1:0] id);
    return LNH_CORR_W'(13'h0a40 ^ 13'(id));
  endfunction

  function automatic logic [LNH_CORR_W-1:0] corr_written(logic [LNH_DESC_W-1:0] id);
    return LNH_CORR_W'(13'h1580 ^ 13'(id));
  endfunction

  function automatic logic [LNH_ITP_TIME_W-1:0] time_stamp(logic [LNH_DESC_W-1:0] id);
    return LNH_ITP_TIME_W'(24'h5a0000 | 24'(id));
  endfunction

  function automatic logic [4:0] header_type(stamp_t stamp);
    if (stamp.itp) return LNH_TYPE_ITP;
    if (stamp.local_hdr) return LNH_TYPE_LMP;
    return stamp.dpp ? LNH_TYPE_DPH : LNH_TYPE_TP;
  endfunction

  // DW0 to DW2, with the Correction field as accepted or as written back
  function automatic logic [2:0][31:0] header_body(stamp_t stamp, logic written);
    logic [2:0][31:0] body;
    body = '0;
    body[0][LNH_TYPE_LSB+:LNH_TYPE_W] = header_type(stamp);
    body[0][31:16] = 16'ha5c3 ^ 16'(stamp.id);
    body[1][31:21] = 11'(stamp.id);
    body[1][LNH_CORR_LSB+:LNH_CORR_W] = written ? corr_written(stamp.id) : corr_accepted(stamp.id);
    body[1][7:0] = 8'hc6 ^ 8'(stamp.id);
    body[2][StampW-1:0] = stamp;
    return body;
  endfunction

  // the header record the scheduler hands over for a stamp
  function automatic lnh_hentry_t header_entry(stamp_t stamp, int unsigned port);
    lnh_hentry_t entry;
    entry = '0;
    entry.hdr = header_body(stamp, 1'b0);
    entry.dl = stamp.dl;
    entry.df = stamp.df;
    entry.has_dpp = stamp.dpp && !stamp.df;
    entry.cls = lnh_class_e'(stamp.type2);
    entry.src = LNH_EP_W'(port);
    return entry;
  endfunction

  // the choices a local header cannot make
  function automatic logic stamp_ok(stamp_t stamp);
    return (!stamp.local_hdr || (!stamp.type2 && !stamp.dpp && !stamp.df)) && (!stamp.itp || stamp.local_hdr);
  endfunction

endpackage
