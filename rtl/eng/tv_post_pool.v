// Lane sum of the head entry for global pooling, over three registered stages
// of four-input adds
module tv_post_pool (
    clk,
    gap_active,
    head_acc,
    tree_sum
);

  `include "tv_defs.vh"

  localparam integer BANK_W = TV_LANES * TV_ACC_W;

  input wire clk;
  input wire gap_active;
  input wire [BANK_W-1:0] head_acc;
  output reg [TV_ACC_W-1:0] tree_sum;

  reg     [TV_ACC_W-1:0] tree_quad[0:15];
  reg     [TV_ACC_W-1:0] tree_part[ 0:3];

  integer                p;
  always @(posedge clk) begin
    if (gap_active) begin
      for (p = 0; p < 16; p = p + 1) begin
        tree_quad[p] <= head_acc[(4*p)*TV_ACC_W+:TV_ACC_W] +
            head_acc[(4*p+1)*TV_ACC_W+:TV_ACC_W] + head_acc[(4*p+2)*TV_ACC_W+:TV_ACC_W] +
            head_acc[(4*p+3)*TV_ACC_W+:TV_ACC_W];
      end
      for (p = 0; p < 4; p = p + 1) begin
        tree_part[p] <= tree_quad[4*p] + tree_quad[4*p+1] + tree_quad[4*p+2] + tree_quad[4*p+3];
      end
      tree_sum <= tree_part[0] + tree_part[1] + tree_part[2] + tree_part[3];
    end
  end

endmodule
