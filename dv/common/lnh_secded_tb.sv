module lnh_secded_tb #(
    parameter int unsigned SEED  = 1,
    parameter int unsigned WORDS = 2000
);

  logic [63:0] data;
  logic [71:0] code;
  logic [71:0] error_mask;
  logic [71:0] received;
  logic [63:0] decoded;
  logic single;
  logic double;

  lnh_secded_enc u_enc (
      .data_i(data),
      .code_o(code)
  );

  assign received = code ^ error_mask;

  lnh_secded_dec u_dec (
      .code_i  (received),
      .data_o  (decoded),
      .single_o(single),
      .double_o(double)
  );

  string name = "secded";
  int errors = 0;
  string first_error;
  int singles = 0;
  int doubles = 0;

  task automatic fail(input string reason);
    if (errors == 0) first_error = reason;
    errors++;
  endtask

  task automatic apply(input logic [63:0] word, input logic [71:0] mask);
    data = word;
    error_mask = mask;
    #1;
  endtask

  // the expected outcome follows from the number of flipped bits alone
  task automatic check_word(input logic [63:0] word, input bit all_pairs);
    apply(word, '0);
    if (code[63:0] != word) fail($sformatf("code of %h does not carry the data", word));
    if (decoded != word || single || double)
      fail($sformatf("clean %h decoded %h %0b%0b", word, decoded, single, double));

    for (int i = 0; i < 72; i++) begin
      apply(word, 72'(1) << i);
      if (decoded != word || !single || double)
        fail($sformatf(
             "bit %0d of %h: decoded %h single %0b double %0b", i, word, decoded, single, double));
      singles++;
    end

    if (all_pairs) begin
      for (int i = 0; i < 72; i++) begin
        for (int j = i + 1; j < 72; j++) begin
          apply(word, (72'(1) << i) | (72'(1) << j));
          if (single || !double)
            fail($sformatf(
                 "bits %0d and %0d of %h: single %0b double %0b", i, j, word, single, double));
          doubles++;
        end
      end
    end else begin
      for (int k = 0; k < 8; k++) begin
        int unsigned i = $urandom_range(71);
        int unsigned j = (i + 1 + $urandom_range(70)) % 72;
        apply(word, (72'(1) << i) | (72'(1) << j));
        if (single || !double)
          fail($sformatf("bits %0d and %0d of %h: single %0b double %0b", i, j, word, single, double
               ));
        doubles++;
      end
    end
  endtask

  initial begin
    void'($value$plusargs("name=%s", name));
    void'($urandom(SEED));

    check_word('0, 1'b1);
    check_word('1, 1'b1);
    check_word(64'h5555_5555_5555_5555, 1'b1);
    check_word({$urandom, $urandom}, 1'b1);
    for (int w = 0; w < WORDS; w++) check_word({$urandom, $urandom}, 1'b0);

    if (singles != (WORDS + 4) * 72) fail("single error count");
    if (doubles < 4 * 2556) fail("double error count");

    if (errors == 0) $display("PASS %s", name);
    else begin
      $display("FAIL %s: %s (%0d errors)", name, first_error, errors);
      $fatal(1);
    end
    $finish;
  end

endmodule
