module lnh_fifo #(
    parameter type T = logic [7:0],
    parameter int unsigned DEPTH = 4
) (
    input  logic                       clk_i,
    input  logic                       rst_ni,
    input  logic                       flush_i,
    input  logic                       in_valid_i,
    output logic                       in_ready_o,
    input  T                           in_data_i,
    output logic                       out_valid_o,
    input  logic                       out_ready_i,
    output T                           out_data_o,
    output logic [$clog2(DEPTH+1)-1:0] count_o
);

  localparam int unsigned PtrWidth = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam int unsigned CountWidth = $clog2(DEPTH + 1);
  localparam logic [PtrWidth-1:0] LastSlot = PtrWidth'(DEPTH - 1);
  localparam logic [CountWidth-1:0] FullCount = CountWidth'(DEPTH);

  T storage[DEPTH];

  logic [PtrWidth-1:0] write_ptr_q;
  logic [PtrWidth-1:0] read_ptr_q;
  logic [CountWidth-1:0] count_q;
  logic [CountWidth-1:0] count_next;
  logic in_ready_q;
  logic out_valid_q;
  logic push;
  logic pop;

  assign push = in_valid_i && in_ready_q;
  assign pop  = out_valid_q && out_ready_i;

  always_comb begin
    count_next = count_q;
    if (flush_i) begin
      count_next = '0;
    end else if (push && !pop) begin
      count_next = count_q + 1'b1;
    end else if (pop && !push) begin
      count_next = count_q - 1'b1;
    end
  end

  // pointers and flags
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_ptr_q <= '0;
      read_ptr_q  <= '0;
      count_q     <= '0;
      in_ready_q  <= 1'b0;
      out_valid_q <= 1'b0;
    end else begin
      if (flush_i) begin
        write_ptr_q <= '0;
        read_ptr_q  <= '0;
      end else begin
        if (push) begin
          write_ptr_q <= (write_ptr_q == LastSlot) ? '0 : write_ptr_q + 1'b1;
        end
        if (pop) begin
          read_ptr_q <= (read_ptr_q == LastSlot) ? '0 : read_ptr_q + 1'b1;
        end
      end
      count_q     <= count_next;
      in_ready_q  <= (count_next != FullCount);
      out_valid_q <= (count_next != '0);
    end
  end

  // storage
  always_ff @(posedge clk_i) begin
    if (push && !flush_i) begin
      storage[write_ptr_q] <= in_data_i;
    end
  end

  assign in_ready_o  = in_ready_q;
  assign out_valid_o = out_valid_q;
  assign out_data_o  = storage[read_ptr_q];
  assign count_o     = count_q;

`ifndef LNH_NO_SVA
  if (DEPTH + 1 != 2 ** CountWidth) begin : g_count_bound
    a_count_bound :
    assert property (@(posedge clk_i) disable iff (!rst_ni) count_q <= FullCount);
  end
  a_no_overflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni) push |-> count_q != FullCount);
  a_no_underflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pop |-> count_q != '0);
  a_valid_matches_count :
  assert property (@(posedge clk_i) disable iff (!rst_ni) out_valid_q == (count_q != '0));
  a_ready_matches_count :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $past(
      rst_ni
  ) |-> in_ready_q == (count_q != FullCount));
  if (DEPTH != 2 ** PtrWidth) begin : g_pointer_bound
    a_pointer_bound :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        write_ptr_q <= LastSlot && read_ptr_q <= LastSlot);
  end
`endif

endmodule
