module lnh_crc_tb
  import lnh_pkg::*;
#(
    parameter int unsigned SEED  = 1,
    parameter int unsigned WORDS = 20000
);

  localparam logic [15:0] Crc16Poly = 16'h100b;
  localparam logic [15:0] Crc16Seed = 16'hffff;
  localparam logic [15:0] Crc16Residual = 16'hf6aa;
  localparam logic [4:0] Crc5Poly = 5'b00101;
  localparam logic [4:0] Crc5Seed = 5'b11111;
  localparam logic [4:0] Crc5Residual = 5'b01100;
  localparam logic [31:0] Crc32Poly = 32'h04c11db7;
  localparam logic [31:0] Crc32Seed = 32'hffffffff;
  localparam logic [31:0] Crc32Residual = 32'hc704dd7b;
  localparam logic [31:0] Crc32CheckField = 32'hcbf43926;

  string name = "crc";
  int errors = 0;
  string first_error;
  int checks = 0;

  task automatic fail(input string reason);
    if (errors == 0) first_error = reason;
    errors++;
  endtask

  // serial reference, one bit per step

  function automatic logic [15:0] serial_crc16(logic [15:0] start, logic [127:0] bits, int count);
    logic [15:0] crc;
    crc = start;
    for (int i = 0; i < count; i++) begin
      crc = {crc[14:0], 1'b0} ^ ((crc[15] ^ bits[i]) ? Crc16Poly : 16'h0000);
    end
    return crc;
  endfunction

  function automatic logic [4:0] serial_crc5(logic [4:0] start, logic [15:0] bits, int count);
    logic [4:0] crc;
    crc = start;
    for (int i = 0; i < count; i++) begin
      crc = {crc[3:0], 1'b0} ^ ((crc[4] ^ bits[i]) ? Crc5Poly : 5'b00000);
    end
    return crc;
  endfunction

  function automatic logic [31:0] serial_crc32(logic [31:0] start, logic [31:0] bits, int count);
    logic [31:0] crc;
    crc = start;
    for (int i = 0; i < count; i++) begin
      crc = {crc[30:0], 1'b0} ^ ((crc[31] ^ bits[i]) ? Crc32Poly : 32'h0);
    end
    return crc;
  endfunction

  function automatic logic [15:0] serial_field16(logic [95:0] data);
    logic [15:0] crc;
    logic [15:0] field;
    crc = serial_crc16(Crc16Seed, 128'(data), 96);
    for (int i = 0; i < 16; i++) field[i] = ~crc[15-i];
    return field;
  endfunction

  function automatic logic [4:0] serial_field5(logic [10:0] data);
    logic [4:0] crc;
    logic [4:0] field;
    crc = serial_crc5(Crc5Seed, 16'(data), 11);
    for (int i = 0; i < 5; i++) field[i] = ~crc[4-i];
    return field;
  endfunction

  // header crc-16 against the serial loop and the residual

  task automatic check_crc16(input logic [95:0] data);
    logic [15:0] field;
    logic [15:0] residual;
    field = lnh_crc16(data);
    if (field != serial_field16(data))
      fail($sformatf("crc-16 of %h is %h, serial %h", data, field, serial_field16(data)));
    residual = serial_crc16(Crc16Seed, {16'h0000, field, data}, 112);
    if (residual != Crc16Residual) fail($sformatf("crc-16 residual of %h is %h", data, residual));
    checks++;
  endtask

  task automatic check_crc5(input logic [10:0] data);
    logic [4:0] field;
    logic [4:0] residual;
    field = lnh_crc5(data);
    if (field != serial_field5(data))
      fail($sformatf("crc-5 of %h is %b, serial %b", data, field, serial_field5(data)));
    residual = serial_crc5(Crc5Seed, {field, data}, 16);
    if (residual != Crc5Residual) fail($sformatf("crc-5 residual of %h is %b", data, residual));
    if (lnh_lc_word(data) != {field, data}) fail($sformatf("command word of %h", data));
    if (!lnh_lc_word_ok({field, data})) fail($sformatf("command word of %h does not check", data));
    checks++;
  endtask

  // crc-32 step for every count, a count past 4 takes four bytes

  task automatic check_crc32_step(input logic [31:0] crc, input logic [31:0] data);
    logic [31:0] expected;
    logic [31:0] got;
    for (int count = 0; count < 8; count++) begin
      expected = serial_crc32(crc, data, 8 * ((count > 4) ? 4 : count));
      got = lnh_crc32_step(crc, data, 3'(count));
      if (got != expected)
        fail($sformatf(
             "crc-32 step %h %h count %0d is %h, serial %h", crc, data, count, got, expected));
      checks++;
    end
  endtask

  // a whole dpp in random pieces, then its field, must leave the residual
  task automatic check_crc32_message(input int length);
    byte unsigned message[$];
    logic [31:0] crc;
    logic [31:0] reference;
    logic [31:0] field;
    logic [31:0] word;
    int position;
    int piece;
    for (int i = 0; i < length; i++) message.push_back(8'($urandom));
    crc = LNH_CRC32_SEED;
    reference = Crc32Seed;
    position = 0;
    while (position < length) begin
      piece = $urandom_range(7, 1);
      if (piece > length - position) piece = length - position;
      word = $urandom;
      for (int lane = 0; lane < 4 && lane < piece; lane++) word[8*lane+:8] = message[position+lane];
      if (piece > 4) piece = 4;
      crc = lnh_crc32_step(crc, word, 3'(piece));
      for (int lane = 0; lane < piece; lane++) begin
        reference = serial_crc32(reference, 32'(message[position+lane]), 8);
      end
      position += piece;
    end
    if (crc != reference)
      fail($sformatf("crc-32 of %0d bytes is %h, serial %h", length, crc, reference));
    field = lnh_crc32_field(crc);
    crc   = lnh_crc32_step(crc, field, 3'd4);
    if (crc != Crc32Residual) fail($sformatf("crc-32 residual over %0d bytes is %h", length, crc));
    checks++;
  endtask

  task automatic check_crc32_string();
    string text = "123456789";
    logic [31:0] crc;
    crc = LNH_CRC32_SEED;
    for (int i = 0; i < text.len(); i++) crc = lnh_crc32_step(crc, 32'(text[i]), 3'd1);
    if (lnh_crc32_field(crc) != Crc32CheckField)
      fail($sformatf("crc-32 of the check string is %h", lnh_crc32_field(crc)));
    crc = LNH_CRC32_SEED;
    crc = lnh_crc32_step(crc, {text[3], text[2], text[1], text[0]}, 3'd4);
    crc = lnh_crc32_step(crc, {text[7], text[6], text[5], text[4]}, 3'd4);
    crc = lnh_crc32_step(crc, {24'h0, text[8]}, 3'd1);
    if (lnh_crc32_field(crc) != Crc32CheckField)
      fail($sformatf("crc-32 of the check string in words is %h", lnh_crc32_field(crc)));
    checks++;
  endtask

  initial begin
    void'($value$plusargs("name=%s", name));
    void'($urandom(SEED));

    check_crc16('0);
    check_crc16('1);
    for (int i = 0; i < 96; i++) check_crc16(96'(1) << i);
    for (int w = 0; w < WORDS; w++) check_crc16({$urandom, $urandom, $urandom});

    for (int value = 0; value < 2048; value++) check_crc5(11'(value));

    check_crc32_step('0, '0);
    check_crc32_step('1, '1);
    for (int i = 0; i < 32; i++) check_crc32_step(32'(1) << i, 32'(1) << (31 - i));
    for (int w = 0; w < WORDS; w++) check_crc32_step($urandom, $urandom);
    for (int length = 0; length < 70; length++) check_crc32_message(length);
    check_crc32_message(1024);
    check_crc32_string();

    if (checks != WORDS * 9 + 98 + 2048 + 34 * 8 + 72) fail($sformatf("%0d checks ran", checks));

    if (errors == 0) $display("PASS %s", name);
    else begin
      $display("FAIL %s: %s (%0d errors)", name, first_error, errors);
      $fatal(1);
    end
    $finish;
  end

endmodule
