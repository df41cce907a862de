module lnh_tx_credit
  import lnh_pkg::*;
#(
    /* verilator lint_off UNUSEDPARAM */
    parameter int unsigned PORT = 0
    /* verilator lint_on UNUSEDPARAM */
) (
    input  logic            clk_i,
    input  logic            rst_ni,
    input  logic            clear_i,
    input  logic            x2_i,
    input  logic            gen2_i,
    input  logic            tick_i,
    input  logic            lcrd_i,
    input  logic [3:0]      lcrd_code_i,
    input  logic            take_i,
    input  logic            take_class_i,
    input  logic            pay_i,
    input  logic            pay_class_i,
    input  logic            open_i,
    input  logic            watch_i,
    input  logic            pay_wait_i,
    input  logic            wait_class_i,
    input  logic [1:0]      wait_credit_i,
    output logic [1:0]      ready_o,
    output logic [1:0][2:0] credit_o,
    output logic [1:0][2:0] count_o,
    output logic            lcrd_bad_o,
    output logic [1:0]      expired_o
);

  localparam int unsigned Classes = 2;
  localparam int unsigned CreditW = 3;
  localparam int unsigned LetterW = 3;
  localparam int unsigned CreditTimerW = $clog2(LNH_CREDIT_HP_US + 2);
  localparam logic [CreditW-1:0] MaxCreditX1 = CreditW'(LNH_MAX_CREDITS);
  localparam logic [CreditW-1:0] MaxCreditX2 = CreditW'(LNH_MAX_CREDITS_X2);

  typedef logic [CreditW-1:0] credit_t;
  typedef logic [LetterW-1:0] letter_t;

  // credit maximum and letters

  credit_t max_credit;
  letter_t last_letter;

  assign max_credit  = x2_i ? MaxCreditX2 : MaxCreditX1;
  assign last_letter = letter_t'(max_credit - credit_t'(1));

  // lcrd check

  credit_t [Classes-1:0] credit_q;
  credit_t [Classes-1:0] credit_d;
  letter_t [Classes-1:0] letter_q;
  letter_t [Classes-1:0] letter_d;
  logic lcrd_class;
  letter_t lcrd_letter;
  logic lcrd_ok;
  logic [Classes-1:0] gain;
  logic [Classes-1:0] consume;
  logic [Classes-1:0] available;

  assign lcrd_class = gen2_i ? lcrd_code_i[3] : 1'b0;
  assign lcrd_letter = lcrd_code_i[LetterW-1:0];
  assign lcrd_ok = lcrd_i && (lcrd_letter == letter_q[lcrd_class]) &&
      (credit_q[lcrd_class] != max_credit);
  assign lcrd_bad_o = lcrd_i && !lcrd_ok;

  // count and letter per class

  always_comb begin
    for (int c = 0; c < Classes; c++) begin
      gain[c] = lcrd_ok && (lcrd_class == 1'(c));
      consume[c] = (take_i && (take_class_i == 1'(c))) || (pay_i && (pay_class_i == 1'(c)));
      if (clear_i) begin
        credit_d[c] = '0;
        letter_d[c] = '0;
      end else begin
        credit_d[c] = credit_q[c] + credit_t'(gain[c]) - credit_t'(consume[c]);
        letter_d[c] = letter_q[c];
        if (gain[c]) begin
          letter_d[c] = (letter_q[c] == last_letter) ? '0 : letter_q[c] + letter_t'(1);
        end
      end
      available[c] = (credit_d[c] != '0);
    end
  end

  // acceptance flags per class, one count on Gen 1

  logic [Classes-1:0] ready_d;
  logic [Classes-1:0] ready_q;

  assign ready_d[0] = open_i && available[0];
  assign ready_d[1] = open_i && available[gen2_i];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      credit_q <= '0;
      letter_q <= '0;
      ready_q  <= '0;
    end else begin
      credit_q <= credit_d;
      letter_q <= letter_d;
      ready_q  <= ready_d;
    end
  end

  assign ready_o = ready_q;

  assign count_o = credit_q;
  assign credit_o[0] = credit_q[0];
  assign credit_o[1] = gen2_i ? credit_q[1] : credit_q[0];

  // credit_hp_timer per class

  logic [Classes-1:0] sched_class;
  logic [Classes-1:0] waiting;
  logic [Classes-1:0] waiting_q;
  logic [Classes-1:0] unused_running;

  assign sched_class = gen2_i ? wait_credit_i : {1'b0, |wait_credit_i};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      waiting_q <= '0;
    end else begin
      waiting_q <= waiting;
    end
  end

  for (genvar c = 0; c < Classes; c++) begin : g_timer
    assign waiting[c] = watch_i && (credit_q[c] == '0) &&
        (sched_class[c] || (pay_wait_i && (wait_class_i == 1'(c))));

    lnh_tick_timer #(
        .WIDTH(CreditTimerW)
    ) u_timer (
        .clk_i    (clk_i),
        .rst_ni   (rst_ni),
        .tick_i   (tick_i),
        .start_i  (waiting[c] && !waiting_q[c]),
        .stop_i   (!waiting[c]),
        .limit_i  (CreditTimerW'(LNH_CREDIT_HP_US)),
        .running_o(unused_running[c]),
        .expired_o(expired_o[c])
    );
  end

`ifndef LNH_NO_SVA
  // credits consumed since the last clear, modulo the letters of the mode
  logic [Classes-1:0][LetterW-1:0] used_q;
  logic [LetterW:0] letters;

  assign letters = x2_i ? (LetterW + 1)'(LNH_MAX_CREDITS_X2) : (LetterW + 1)'(LNH_MAX_CREDITS);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      used_q <= '0;
    end else begin
      for (int c = 0; c < Classes; c++) begin
        if (clear_i) used_q[c] <= '0;
        else if (consume[c]) used_q[c] <= LetterW'((32'(used_q[c]) + 1) % 32'(letters));
      end
    end
  end

  a_credit_bound_t1 :
  assert property (@(posedge clk_i) !rst_ni || credit_q[0] <= max_credit);
  a_credit_bound_t2 :
  assert property (@(posedge clk_i) !rst_ni || credit_q[1] <= max_credit);
  // every valid LCRD_x advances the letter and adds a credit, so the letter is the credits received since
  // the last clear, held or consumed, modulo the letters
  a_letter_counts :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      letter_q[0] == LetterW'((32'(credit_q[0]) + 32'(used_q[0])) % 32'(letters)) &&
      letter_q[1] == LetterW'((32'(credit_q[1]) + 32'(used_q[1])) % 32'(letters)));
  a_consume_with_credit_t1 :
  assert property (@(posedge clk_i) disable iff (!rst_ni) consume[0] |-> credit_q[0] != '0);
  a_consume_with_credit_t2 :
  assert property (@(posedge clk_i) disable iff (!rst_ni) consume[1] |-> credit_q[1] != '0);
  a_one_consume :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(take_i && pay_i && take_class_i == pay_class_i));

  // The speed may change in the cycle that the link goes down, and the counts clear one cycle later.
  a_gen1_one_class :
  assert property (@(posedge clk_i) disable iff (!rst_ni || clear_i) !gen2_i |-> credit_q[1] == '0)
  else $error("port %0d: Type 2 credit on a Gen 1 link", PORT);
`endif

endmodule
