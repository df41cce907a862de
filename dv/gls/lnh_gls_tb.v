// Plain Verilog, because Icarus reads neither lnh_pkg nor the testbench of
// dv/top. Struct ports are taken as flat vectors in their packed order.

`timescale 1ns / 1ps

module lnh_gls_tb;

  localparam NumPorts = 5;
  localparam RxWidth = 49;
  localparam TxWidth = 52;
  localparam UpRxWidth = 97;
  localparam UpTxWidth = 101;
  localparam DsPorts = NumPorts - 1;
  localparam UpQueueDepth = 64;
  localparam WireDelay = 3;
  localparam KindSkp = 4'd8;
  localparam StateDown = 3'd0;
  localparam StatePolling = 3'd1;
  localparam StateU0 = 3'd2;
  localparam HubId = 32'h4c4e4801;
  localparam MbxDw0 = 32'h5a3c_0488;
  localparam MbxDw1 = 32'h0010_0000;
  localparam MbxDw2 = 32'h0000_0001;
  localparam DppWord0 = 32'hc3a5_9617;
  localparam DppWord1 = 32'h1e2d_3c4b;

  reg clk = 1'b0;
  reg rst_n = 1'b1;
  reg [53:0] apb_req;
  wire [33:0] apb_rsp;
  wire irq;

  // port 0 has eight lanes and a lane count, ports 1 to 4 four lanes each
  reg [UpRxWidth-1:0] up_rx_sym;
  wire [UpTxWidth-1:0] up_tx_sym;
  wire [2:0] up_link_req;
  reg [DsPorts*RxWidth-1:0] ds_rx_sym;
  wire [DsPorts*TxWidth-1:0] ds_tx_sym;
  wire [DsPorts*3-1:0] ds_link_req;
  reg [NumPorts-1:0] tx_ready;
  reg [NumPorts*4-1:0] link;
  wire [NumPorts*3-1:0] link_req = {ds_link_req, up_link_req};

  always #1.11 clk = !clk;

  lnh_hub_small dut (
      .clk_i(clk),
      .rst_ni(rst_n),
      .up_rx_sym_i(up_rx_sym),
      .up_tx_sym_o(up_tx_sym),
      .up_tx_ready_i(tx_ready[0]),
      .up_link_i({link[3:0], 1'b0}),
      .up_link_req_o(up_link_req),
      .ds_rx_sym_i(ds_rx_sym),
      .ds_tx_sym_o(ds_tx_sym),
      .ds_tx_ready_i(tx_ready[NumPorts-1:1]),
      .ds_link_i(link[NumPorts*4-1:4]),
      .ds_link_req_o(ds_link_req),
      .apb_req_i(apb_req),
      .apb_rsp_o(apb_rsp),
      .irq_o(irq)
  );

  integer trace;
  integer cycle = 0;
  integer checking = 0;
  integer x_errors = 0;
  integer errors = 0;
  integer tx_words[0:NumPorts-1];
  integer dw0_seen = 0;
  integer dpp_seen = 0;
  reg [31:0] port0_bytes = 32'b0;
  reg [31:0] read_data;
  integer port;
  integer trace_port;
  integer read_port;
  integer read_index;
  integer lane;
  integer stage;

  // symbol wires, by receiving port
  reg [47:0] pipe_word[0:NumPorts-1][0:WireDelay-1];
  reg pipe_valid[0:NumPorts-1][0:WireDelay-1];
  reg [TxWidth-1:0] ds_out;
  reg [47:0] word;
  reg [2:0] count;

  // port 0 and port 1 face each other, so port 0's symbols pass a queue to reach four lanes
  reg [11:0] up_queue[0:UpQueueDepth-1];
  integer up_head = 0;
  integer up_fill = 0;
  integer up_overflow = 0;
  reg [95:0] up_word;
  reg [3:0] up_count;
  integer up_taken;

  function [47:0] idle_word;
    input dummy;
    integer l;
    begin
      idle_word = 48'b0;
      for (l = 0; l < 4; l = l + 1) idle_word[l*4+:4] = KindSkp;
    end
  endfunction

  // lanes past the count carry SKP, which the receiver removes
  function [47:0] sent_word;
    input [47:0] tx_word;
    input [2:0] tx_count;
    integer l;
    begin
      sent_word = tx_word;
      for (l = 0; l < 4; l = l + 1) begin
        if (l >= tx_count) begin
          sent_word[l*4+:4] = KindSkp;
          sent_word[16+l*8+:8] = 8'b0;
        end
      end
    end
  endfunction

  // a four-lane word in lanes 0 to 3 of port 0's word, SKP in lanes 4 to 7
  function [95:0] widened_word;
    input [47:0] narrow;
    integer l;
    begin
      widened_word = 96'b0;
      for (l = 0; l < 8; l = l + 1) widened_word[l*4+:4] = KindSkp;
      for (l = 0; l < 4; l = l + 1) begin
        widened_word[l*4+:4] = narrow[l*4+:4];
        widened_word[32+l*8+:8] = narrow[16+l*8+:8];
      end
    end
  endfunction

  initial begin
    for (port = 0; port < NumPorts; port = port + 1) begin
      tx_words[port] = 0;
      for (stage = 0; stage < WireDelay; stage = stage + 1) begin
        pipe_word[port][stage] = idle_word(1'b0);
        pipe_valid[port][stage] = 1'b0;
      end
    end
    for (port = 1; port < NumPorts; port = port + 1) ds_rx_sym[(port-1)*RxWidth+:RxWidth] = {idle_word(1'b0), 1'b0};
    up_rx_sym = {widened_word(idle_word(1'b0)), 1'b0};
    tx_ready = {NumPorts{1'b1}};
    link = {NumPorts{4'b0}};
    apb_req = 54'b0;
  end

  // wires between the ports, stepped at the falling edge
  always @(negedge clk) begin
    cycle = cycle + 1;
    up_rx_sym = {widened_word(pipe_word[0][WireDelay-1]), pipe_valid[0][WireDelay-1]};
    for (port = 1; port < NumPorts; port = port + 1)
      ds_rx_sym[(port-1)*RxWidth+:RxWidth] = {pipe_word[port][WireDelay-1], pipe_valid[port][WireDelay-1]};
    for (port = 0; port < NumPorts; port = port + 1) begin
      for (stage = WireDelay - 1; stage > 0; stage = stage - 1) begin
        pipe_word[port][stage] = pipe_word[port][stage-1];
        pipe_valid[port][stage] = pipe_valid[port][stage-1];
      end
      pipe_word[port][0] = idle_word(1'b0);
      pipe_valid[port][0] = 1'b0;
    end

    // port 0 runs Gen 2x1 and takes a word every other cycle, so that port 1's four lanes keep up
    tx_ready[0] = !tx_ready[0];

    // port 0 into the queue toward port 1
    if (up_tx_sym[0] === 1'b1 && tx_ready[0] && link[1+:3] == StateU0) begin
      up_word = up_tx_sym[5+:96];
      up_count = up_tx_sym[1+:4];
      tx_words[0] = tx_words[0] + 1;
      for (lane = 0; lane < 8; lane = lane + 1) begin
        if (lane < up_count) begin
          if (up_fill < UpQueueDepth) begin
            up_queue[(up_head+up_fill)%UpQueueDepth] = {up_word[32+lane*8+:8], up_word[lane*4+:4]};
            up_fill = up_fill + 1;
          end else begin
            up_overflow = up_overflow + 1;
          end
          if (up_word[lane*4+:4] == 4'd0) begin
            port0_bytes = {up_word[32+lane*8+:8], port0_bytes[31:8]};
            if (port0_bytes == MbxDw0) dw0_seen = dw0_seen + 1;
            if (port0_bytes == DppWord1) dpp_seen = dpp_seen + 1;
          end
        end
      end
    end
    if (up_fill > 0) begin
      word = idle_word(1'b0);
      up_taken = (up_fill < 4) ? up_fill : 4;
      for (lane = 0; lane < up_taken; lane = lane + 1) begin
        word[lane*4+:4] = up_queue[up_head][3:0];
        word[16+lane*8+:8] = up_queue[up_head][11:4];
        up_head = (up_head + 1) % UpQueueDepth;
      end
      up_fill = up_fill - up_taken;
      pipe_word[1][0] = word;
      pipe_valid[1][0] = 1'b1;
    end

    // port 1 into port 0, ports 2 to 4 into themselves
    for (port = 1; port < NumPorts; port = port + 1) begin
      ds_out = ds_tx_sym[(port-1)*TxWidth+:TxWidth];
      if (ds_out[0] === 1'b1 && tx_ready[port] && link[port*4+1+:3] == StateU0) begin
        word = ds_out[4+:48];
        count = ds_out[1+:3];
        tx_words[port] = tx_words[port] + 1;
        pipe_word[(port == 1) ? 0 : port][0] = sent_word(word, count);
        pipe_valid[(port == 1) ? 0 : port][0] = 1'b1;
      end
    end
  end

  // known outputs and the trace
  always @(negedge clk) begin
    #0.2;
    if (checking) begin
      if (^up_tx_sym[0] === 1'bx || ^up_link_req === 1'bx
          || (up_tx_sym[0] === 1'b1 && ^up_tx_sym[UpTxWidth-1:1] === 1'bx)) begin
        x_errors = x_errors + 1;
        if (x_errors <= 10) $display("X at cycle %0d on port 0: tx %h link_req %b", cycle, up_tx_sym, up_link_req);
      end
      for (trace_port = 1; trace_port < NumPorts; trace_port = trace_port + 1) begin
        ds_out = ds_tx_sym[(trace_port-1)*TxWidth+:TxWidth];
        if (^ds_out[0] === 1'bx || ^link_req[trace_port*3+:3] === 1'bx
            || (ds_out[0] === 1'b1 && ^ds_out[TxWidth-1:1] === 1'bx)) begin
          x_errors = x_errors + 1;
          if (x_errors <= 10)
            $display("X at cycle %0d on port %0d: tx %h link_req %b", cycle, trace_port, ds_out,
                     link_req[trace_port*3+:3]);
        end
      end
      if (^{apb_rsp[33], apb_rsp[0], irq} === 1'bx
          || (apb_req[41] && apb_req[40] && apb_rsp[33] === 1'b1 && ^apb_rsp[32:1] === 1'bx)) begin
        x_errors = x_errors + 1;
        if (x_errors <= 10) $display("X at cycle %0d on apb_rsp %h irq %b", cycle, apb_rsp, irq);
      end
    end
    $fwrite(trace, "%0d", cycle);
    if (up_tx_sym[0] !== 1'b0) $fwrite(trace, " %h", up_tx_sym);
    else $fwrite(trace, " -");
    $fwrite(trace, " %h", up_link_req);
    for (trace_port = 1; trace_port < NumPorts; trace_port = trace_port + 1) begin
      ds_out = ds_tx_sym[(trace_port-1)*TxWidth+:TxWidth];
      if (ds_out[0] !== 1'b0) $fwrite(trace, " %h", ds_out);
      else $fwrite(trace, " -");
      $fwrite(trace, " %h", link_req[trace_port*3+:3]);
    end
    if (apb_req[41] && apb_req[40] && apb_rsp[33] !== 1'b0) $fwrite(trace, " apb %h", apb_rsp);
    $fwrite(trace, " irq %b\n", irq);
  end

  // apb
  task apb_access;
    input write;
    input [11:0] address;
    input [31:0] wdata;
    output [31:0] rdata;
    begin
      @(negedge clk);
      apb_req = {address, 1'b1, 1'b0, write, wdata, 4'hf, 3'b0};
      @(negedge clk);
      apb_req[40] = 1'b1;
      #0.3;
      while (apb_rsp[33] !== 1'b1) begin
        @(negedge clk);
        #0.3;
      end
      rdata = apb_rsp[32:1];
      @(negedge clk);
      apb_req = 54'b0;
    end
  endtask

  task apb_write;
    input [11:0] address;
    input [31:0] wdata;
    reg [31:0] ignored;
    begin
      apb_access(1'b1, address, wdata, ignored);
    end
  endtask

  task link_state;
    input integer p;
    input [2:0] state;
    input speed;
    begin
      @(negedge clk);
      link[p*4+:4] = {state, speed};
    end
  endtask

  initial begin
    trace = $fopen("trace.txt", "w");
    #0.1 rst_n = 1'b0;
    repeat (10) @(negedge clk);
    rst_n = 1'b1;
    repeat (4) @(negedge clk);
    checking = 1;

    apb_access(1'b0, 12'h000, 32'b0, read_data);
    if (read_data !== HubId) begin
      errors = errors + 1;
      $display("ID reads %h, expected %h", read_data, HubId);
    end
    apb_write(12'h010, 32'h0000_0509);

    // ports 0 and 1 at Gen 2, port 2 at Gen 1
    link_state(0, StatePolling, 1'b1);
    link_state(1, StatePolling, 1'b1);
    link_state(2, StatePolling, 1'b0);
    repeat (20) @(negedge clk);
    link_state(0, StateU0, 1'b1);
    link_state(1, StateU0, 1'b1);
    link_state(2, StateU0, 1'b0);
    repeat (600) @(negedge clk);

    // a dph with a dpp of 16 bytes from the controller
    apb_write(12'h300, MbxDw0);
    apb_write(12'h304, MbxDw1);
    apb_write(12'h308, MbxDw2);
    apb_write(12'h30c, 32'h0001_0010);
    apb_write(12'h310, DppWord0);
    apb_write(12'h310, DppWord1);
    apb_write(12'h310, DppWord0);
    apb_write(12'h310, DppWord1);
    apb_write(12'h314, 32'h1);
    repeat (1200) @(negedge clk);

    // state and counters into the trace
    apb_access(1'b0, 12'h044, 32'b0, read_data);
    apb_access(1'b0, 12'h050, 32'b0, read_data);
    apb_access(1'b0, 12'h318, 32'b0, read_data);
    for (read_port = 0; read_port < 3; read_port = read_port + 1) begin
      for (read_index = 0; read_index < 16; read_index = read_index + 1) begin
        apb_access(1'b0, 12'h100 + read_port * 12'h40 + read_index * 4, 32'b0, read_data);
      end
    end
    repeat (10) @(negedge clk);

    for (read_port = 0; read_port < 3; read_port = read_port + 1) begin
      $display("port %0d sent %0d words", read_port, tx_words[read_port]);
      if (tx_words[read_port] == 0) errors = errors + 1;
    end
    $display("mailbox DW0 seen %0d times and DPP word seen %0d times on port 0", dw0_seen, dpp_seen);
    if (dw0_seen < 2 || dpp_seen < 2) errors = errors + 1;
    if (up_overflow != 0) begin
      $display("%0d symbols of port 0 lost in the queue toward port 1", up_overflow);
      errors = errors + 1;
    end
    $display("%0d unknown outputs, %0d errors", x_errors, errors);
    $fclose(trace);
    if (x_errors == 0 && errors == 0) $display("PASS gls_xcheck");
    else $display("FAIL gls_xcheck");
    $finish;
  end

endmodule
