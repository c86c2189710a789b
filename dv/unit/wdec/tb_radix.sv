// Exhaustive check of one wdec radix level against plain division
module tb_radix;

  localparam int Mults = 64;

  logic [7:0] digit;
  logic [5:0] amount;
  logic step;
  logic [Mults*9-1:0] multiples;
  logic [7:0] a_digit;
  logic [5:0] a_carry;
  logic [7:0] b_digit;
  logic b_inc;

  tv_wdec_radix #(
      .DIGIT_W(8),
      .SUM_W  (9)
  ) dut (
      .digit    (digit),
      .amount   (amount),
      .step     (step),
      .multiples(multiples),
      .a_digit  (a_digit),
      .a_carry  (a_carry),
      .b_digit  (b_digit),
      .b_inc    (b_inc)
  );

  initial begin
    int errors = 0;
    for (int radix = 1; radix <= 256; radix++) begin
      for (int k = 1; k <= Mults; k++)
      multiples[(k-1)*9+:9] = (k * radix >= 512) ? 9'd511 : 9'(k * radix);
      for (int x = 0; x < radix; x++) begin
        for (int v = 0; v < 64; v++) begin
          for (int s = 0; s < 2; s++) begin
            digit  = 8'(x);
            amount = 6'(v);
            step   = s[0];
            #1;
            if (a_digit != 8'((x + v) % radix) || a_carry != 6'((x + v) / radix) ||
                b_digit != 8'((x + v + s) % radix) ||
                b_inc != ((x + v + s) / radix != (x + v) / radix)) begin
              if (errors < 5)
                $display(
                    "radix %0d digit %0d amount %0d step %0d: %0d %0d %0d %0d",
                    radix,
                    x,
                    v,
                    s,
                    a_digit,
                    a_carry,
                    b_digit,
                    b_inc
                );
              errors++;
            end
          end
        end
      end
    end
    if (errors != 0) begin
      $display("FAIL radix (%0d errors)", errors);
      $fatal(1);
    end
    $display("radix level: every digit, amount and step correct for radix 1 to 256");
    $finish;
  end

endmodule
