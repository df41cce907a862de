  // lnh_rx_ack binds a record three cycles after the deframer issues it, with its LBAD pulse in the same cycle
  localparam int unsigned BindLag = 3;

  typedef struct packed {
    logic                 valid;
    logic [LNH_TAG_W-1:0] tag;
    logic                 accept;
    logic                 ignore;
  } tb_bind_t;

  typedef struct {
    bit accept;
    bit ignore;
  } tb_verdict_t;

  tb_verdict_t verdict_q[$];
  tb_bind_t bind_pipe[BindLag];
  logic ignore_set;

  initial foreach (bind_pipe[i]) bind_pipe[i] = '0;

  always @(posedge clk) begin
    tb_bind_t b;
    b = '0;
    if (rst_n && hdr_valid) begin
      tb_verdict_t v;
      v = '{accept: 1'b0, ignore: 1'b0};
      if (verdict_q.size() != 0) v = verdict_q.pop_front();
      b = '{valid: 1'b1, tag: hdr.tag, accept: v.accept, ignore: v.ignore};
    end
    for (int i = BindLag - 1; i > 0; i--) bind_pipe[i] <= bind_pipe[i-1];
    bind_pipe[0] <= b;
  end

  assign ignore_set = bind_pipe[BindLag-1].valid && bind_pipe[BindLag-1].ignore;
