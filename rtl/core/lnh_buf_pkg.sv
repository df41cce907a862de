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

endpackage
