package lnh_buf_pkg;

  import lnh_pkg::*;

  localparam int unsigned LNH_LINE_W = LNH_LINE_BYTES * 8;
  localparam int unsigned LNH_LINE_IDX_W = $clog2(LNH_SLOT_LINES);
  localparam int unsigned LNH_LINE_CNT_W = LNH_LINE_IDX_W + 1;
  localparam int unsigned LNH_POOL_ADDR_W = $clog2(LNH_BANK_LINES);
  localparam int unsigned LNH_WORDS_PER_LINE = LNH_LINE_W / 64;
  localparam int unsigned LNH_LINE_CODE_W = LNH_WORDS_PER_LINE * 72;

  typedef logic [LNH_LINE_W-1:0] lnh_line_t;

  // writer progress report, one per line written or per stream closed
  typedef struct packed {
    logic [LNH_SLOT_W-1:0]     slot;
    logic [LNH_LINE_IDX_W-1:0] line;
    logic                      write;
    logic                      last;
    logic                      bad;
    logic [LNH_LEN_W-1:0]      len;
  } lnh_buf_commit_t;

  typedef struct packed {
    lnh_buf_commit_t commit;
    lnh_line_t       data;
  } lnh_buf_wline_t;

  // pool read data on its way back to a reader
  typedef struct packed {
    logic [LNH_EP_W-1:0] reader;
    logic                corr;
    logic                uncorr;
    lnh_line_t           data;
  } lnh_buf_ret_t;

  // bank arbitration: the NE writers and NE readers each own a bank once in every 2·NE cycles
  function automatic int unsigned lnh_bank_requesters(lnh_cfg_t cfg);
    return 2 * (lnh_num_ports(cfg) + 1);
  endfunction

  function automatic int unsigned lnh_bank_wait(lnh_cfg_t cfg);
    return lnh_bank_requesters(cfg) - 1;
  endfunction

  // lines a writer queues: one full line per eight cycles at a word per cycle, for the bank wait
  // and the grant cycle, plus a short final line and an empty closing entry
  function automatic int unsigned lnh_writer_lines(lnh_cfg_t cfg);
    return (lnh_bank_wait(cfg) + 2 + 7) / 8 + 2;
  endfunction

  // lines a reader holds: the bank wait and eight cycles of return pipeline, against a line per
  // eleven cycles at the Gen 2 egress
  function automatic int unsigned lnh_reader_lines(lnh_cfg_t cfg);
    return (lnh_bank_wait(cfg) + 8 + 10) / 11 + 1;
  endfunction

  // Start threshold of a cut-through DPH, in bytes of its DPP taken in by the writer. The egress
  // must find every line at the framer in time while the ingress delivers at its contract rate,
  // less the SKP margin, and the line waits for one bank grant. The -1 below is one cycle of beat
  // rounding in the writer less the two cycles in which the framer moves words before the egress
  // rate applies.
  localparam int unsigned LNH_CUT_SKP_BYTES = 16;
  localparam int unsigned LNH_CUT_PIPE = 9;
  // The start counts 9 register stages up to the header leaving lnh_tx_replay and 5 more in
  // which the framer holds the header, asks the reader for the slot and takes the first beat
  // through the reader queue and the skid buffer. None can be skipped, so a busy hub only
  // starts later.
  localparam int unsigned LNH_CUT_START = 14;
  localparam int unsigned LNH_RATE_CYCLES = 1800;

  function automatic int unsigned lnh_rate_words(logic gen2);
    return gen2 ? 1210 : 500;
  endfunction

  // egress words taken between the start set and the first data beat, less the two the
  // framer moves while its output is empty
  function automatic int unsigned lnh_cut_takes(logic gen2);
    return gen2 ? 5 : 4;
  endfunction

  function automatic int unsigned lnh_cut_bytes(lnh_cfg_t cfg, logic src_gen2, logic dst_gen2);
    int num;
    int den;
    int bytes;
    num = 4 * int'(lnh_rate_words(src_gen2)) *
        ((int'(LNH_CUT_PIPE + lnh_bank_wait(cfg)) - int'(LNH_CUT_START) - 1) *
         int'(lnh_rate_words(dst_gen2)) - int'(lnh_cut_takes(dst_gen2) * LNH_RATE_CYCLES));
    den = int'(LNH_RATE_CYCLES * lnh_rate_words(dst_gen2));
    bytes = int'(LNH_LINE_BYTES + LNH_CUT_SKP_BYTES);
    bytes += (num > 0) ? (num + den - 1) / den : -((-num) / den);
    if (bytes < 0) bytes = 0;
    return int'((bytes + 3) / 4 * 4);
  endfunction

endpackage
