// The platform's sequential models are read with their names ending in
// _platform instead of _ASAP7_75t_R, so that both can be instantiated.

`timescale 1ns / 1ps

module lnh_gls_seq_tb;

  localparam NumCells = 15;
  localparam Changes = 100000;

  reg d = 1'b0;
  reg clk = 1'b0;
  reg reset_n = 1'b1;
  reg set_n = 1'b1;
  wire [NumCells-1:0] ours;
  wire [NumCells-1:0] platform;
  integer phase;
  integer change;
  integer index;
  integer checks = 0;
  integer errors = 0;

  // pairs of models
  DFFHQNx1_ASAP7_75t_R u_ours_0 (.QN(ours[0]), .D(d), .CLK(clk));
  DFFHQNx1_platform u_platform_0 (.QN(platform[0]), .D(d), .CLK(clk));
  DFFHQNx2_ASAP7_75t_R u_ours_1 (.QN(ours[1]), .D(d), .CLK(clk));
  DFFHQNx2_platform u_platform_1 (.QN(platform[1]), .D(d), .CLK(clk));
  DFFHQNx3_ASAP7_75t_R u_ours_2 (.QN(ours[2]), .D(d), .CLK(clk));
  DFFHQNx3_platform u_platform_2 (.QN(platform[2]), .D(d), .CLK(clk));
  DFFHQx4_ASAP7_75t_R u_ours_3 (.Q(ours[3]), .D(d), .CLK(clk));
  DFFHQx4_platform u_platform_3 (.Q(platform[3]), .D(d), .CLK(clk));
  DFFLQNx1_ASAP7_75t_R u_ours_4 (.QN(ours[4]), .D(d), .CLK(clk));
  DFFLQNx1_platform u_platform_4 (.QN(platform[4]), .D(d), .CLK(clk));
  DFFLQNx2_ASAP7_75t_R u_ours_5 (.QN(ours[5]), .D(d), .CLK(clk));
  DFFLQNx2_platform u_platform_5 (.QN(platform[5]), .D(d), .CLK(clk));
  DFFLQNx3_ASAP7_75t_R u_ours_6 (.QN(ours[6]), .D(d), .CLK(clk));
  DFFLQNx3_platform u_platform_6 (.QN(platform[6]), .D(d), .CLK(clk));
  DFFLQx4_ASAP7_75t_R u_ours_7 (.Q(ours[7]), .D(d), .CLK(clk));
  DFFLQx4_platform u_platform_7 (.Q(platform[7]), .D(d), .CLK(clk));
  DHLx1_ASAP7_75t_R u_ours_8 (.Q(ours[8]), .D(d), .CLK(clk));
  DHLx1_platform u_platform_8 (.Q(platform[8]), .D(d), .CLK(clk));
  DHLx2_ASAP7_75t_R u_ours_9 (.Q(ours[9]), .D(d), .CLK(clk));
  DHLx2_platform u_platform_9 (.Q(platform[9]), .D(d), .CLK(clk));
  DHLx3_ASAP7_75t_R u_ours_10 (.Q(ours[10]), .D(d), .CLK(clk));
  DHLx3_platform u_platform_10 (.Q(platform[10]), .D(d), .CLK(clk));
  DLLx1_ASAP7_75t_R u_ours_11 (.Q(ours[11]), .D(d), .CLK(clk));
  DLLx1_platform u_platform_11 (.Q(platform[11]), .D(d), .CLK(clk));
  DLLx2_ASAP7_75t_R u_ours_12 (.Q(ours[12]), .D(d), .CLK(clk));
  DLLx2_platform u_platform_12 (.Q(platform[12]), .D(d), .CLK(clk));
  DLLx3_ASAP7_75t_R u_ours_13 (.Q(ours[13]), .D(d), .CLK(clk));
  DLLx3_platform u_platform_13 (.Q(platform[13]), .D(d), .CLK(clk));
  DFFASRHQNx1_ASAP7_75t_R u_ours_14 (.QN(ours[14]), .D(d), .RESETN(reset_n), .SETN(set_n), .CLK(clk));
  DFFASRHQNx1_platform u_platform_14 (.QN(platform[14]), .D(d), .RESETN(reset_n), .SETN(set_n), .CLK(clk));

  // One asynchronous pin of DFFASRHQNx1 toggles in each phase, while the other
  // is held high, which is how synthesis connects it.
  initial begin
    for (phase = 0; phase < 2; phase = phase + 1) begin
      reset_n = 1'b1;
      set_n = 1'b1;
      for (change = 0; change < Changes; change = change + 1) begin
        #1;
        case ($urandom % 5)
          0, 1: d = $urandom;
          2, 3: clk = !clk;
          default: begin
            if (phase == 0) reset_n = ($urandom % 8) != 0;
            else set_n = ($urandom % 8) != 0;
          end
        endcase
        #1;
        for (index = 0; index < NumCells; index = index + 1) begin
          if (platform[index] !== 1'bx) begin
            checks = checks + 1;
            if (ours[index] !== platform[index]) begin
              errors = errors + 1;
              if (errors <= 10)
                $display("model %0d differs in phase %0d after change %0d: ours %b platform %b", index, phase, change,
                         ours[index], platform[index]);
            end
          end
        end
      end
    end
    $display("%0d comparisons, %0d differences", checks, errors);
    if (errors == 0 && checks >= NumCells * Changes) $display("PASS gls_cells");
    else $display("FAIL gls_cells");
    $finish;
  end

endmodule
