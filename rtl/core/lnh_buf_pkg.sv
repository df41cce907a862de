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

  // pool read data on its way back to a reader, with the error flags of each codeword
  typedef struct packed {
    logic [LNH_EP_W-1:0]           reader;
    logic [LNH_WORDS_PER_LINE-1:0] corr;
    logic [LNH_WORDS_PER_LINE-1:0] uncorr;
    lnh_line_t                     data;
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
