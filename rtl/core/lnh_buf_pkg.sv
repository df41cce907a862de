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

  // a queued line with the bank it goes to
  typedef struct packed {
    lnh_buf_commit_t commit;
    logic [1:0]      bank;
    lnh_line_t       data;
  } lnh_buf_wline_t;

  // pool read data on its way back to a reader, with the error flags of each codeword
  typedef struct packed {
    logic [LNH_EP_W-1:0]           reader;
    logic [LNH_WORDS_PER_LINE-1:0] corr;
    logic [LNH_WORDS_PER_LINE-1:0] uncorr;
    lnh_line_t                     data;
  } lnh_buf_ret_t;

  // bank arbitration: port 0's writer and reader own a bank in every fourth cycle, in bank order, and the
  // other requesters share the remaining cycles, each owning every bank once per round
  function automatic int unsigned lnh_bank_requesters(lnh_cfg_t cfg);
    return 2 * (lnh_num_ports(cfg) + 1);
  endfunction

  function automatic int unsigned lnh_bank_others(lnh_cfg_t cfg);
    return lnh_bank_requesters(cfg) - 2;
  endfunction

  // longest wait of a held request, for port 0 and for the other requesters
  function automatic int unsigned lnh_bank_wait_up(lnh_cfg_t cfg);
    return 4 * int'(cfg.pool_banks) - 1;
  endfunction

  function automatic int unsigned lnh_bank_wait(lnh_cfg_t cfg);
    return lnh_bank_others(cfg) + (lnh_bank_others(cfg) + 2) / 3 - 1;
  endfunction

  // Lines a writer queues. Its lines go to the banks in order across streams, so each line waits for one
  // owned cycle at most, and the depths are those the line queue jobs of make formal check against the
  // link budget below.
  function automatic int unsigned lnh_writer_lines(lnh_cfg_t cfg, int unsigned endpoint);
    if (endpoint == 0) return (cfg.pool_banks > 2) ? 8 : 6;
    return (cfg.pool_banks > 2) ? 6 : 5;
  endfunction

  // Link budget at a writer's input, in symbols. A stream with data costs its bytes and the 32 symbols of
  // CRC-32, DPPEND, a DPH and DPPSTART, and an empty stream the 20 symbols of its DPH. The budget gains one
  // word a cycle up to the cost of a frame and RX_SLIP + 1 words, RX_SLIP being the cycles by which the receive
  // path may deliver a beat earlier than the beats before it.
  localparam int unsigned LNH_WRITER_FRAME_SYMBOLS = 32;
  localparam int unsigned LNH_WRITER_HEADER_SYMBOLS = 20;
  localparam int unsigned LNH_WRITER_RX_SLIP = 2;

  function automatic int unsigned lnh_writer_beat_cost(logic first, logic last, logic [3:0] count);
    if (!first) return int'(count);
    if (last && count == '0) return LNH_WRITER_HEADER_SYMBOLS;
    return int'(count) + LNH_WRITER_FRAME_SYMBOLS;
  endfunction

  function automatic int unsigned lnh_writer_budget_next(int unsigned budget, int unsigned cost,
                                                         int unsigned word, int unsigned cap);
    if (budget + word <= cost) return 0;
    return (budget + word > cap + cost) ? cap : budget + word - cost;
  endfunction

  // lines a reader holds: the bank wait and eight cycles of return pipeline, against a line per
  // eleven cycles at a Gen 2 egress and per five at port 0 in Gen 2x2
  function automatic int unsigned lnh_reader_lines(lnh_cfg_t cfg, int unsigned endpoint);
    return (endpoint == 0) ?
        (lnh_bank_wait_up(cfg) + 8 + 4) / 5 + 1 : (lnh_bank_wait(cfg) + 8 + 10) / 11 + 1;
  endfunction

  // The open line of a writer, as the reader bound to its slot sees it. It is the writer's assembler state
  // after its last beat: line holds the bytes of the stream from 32*line up to bytes, and ended and bad
  // describe the stream's last beat once it has been taken.
  typedef struct packed {
    logic                      valid;
    logic [LNH_SLOT_W-1:0]     slot;
    logic [LNH_LINE_IDX_W-1:0] line;
    logic [LNH_LEN_W-1:0]      bytes;
    logic                      ended;
    logic                      bad;
    lnh_line_t                 data;
  } lnh_buf_win_t;

  // Start threshold of a cut-through DPH, in bytes of its DPP taken in by the writer before the reader
  // gives the framer its first beat. It covers the window path and the SKP margin on every speed pair and
  // build (doc/architecture.rst, Cut-through forwarding).
  localparam int unsigned LNH_CUT_GATE_BYTES = 8;

endpackage
