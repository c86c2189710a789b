// Two staging entries for finished banks, written at the tail and drained
// from the head
module tv_post_stage (
    clk,
    rst_n,
    copy,
    item_done,
    col_out_eop,
    col_out_empty,
    col_out_acc,
    stage_valid,
    stage_head,
    stage_tail,
    head_eop,
    head_empty,
    head_acc
);

  `include "tv_defs.vh"

  localparam integer BANK_W = TV_LANES * TV_ACC_W;

  input wire clk;
  input wire rst_n;
  input wire copy;
  input wire item_done;

  // Bank from tv_col
  input wire col_out_eop;
  input wire [TV_EMPTY_W-1:0] col_out_empty;
  input wire [BANK_W-1:0] col_out_acc;

  // Entry flags and the head entry
  output reg [1:0] stage_valid;
  output reg stage_head;
  output reg stage_tail;
  output wire head_eop;
  output wire [TV_EMPTY_W-1:0] head_empty;
  output wire [BANK_W-1:0] head_acc;

  reg                  stage_eop  [0:1];
  reg [TV_EMPTY_W-1:0] stage_empty[0:1];
  reg [    BANK_W-1:0] stage_acc  [0:1];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_valid <= 2'b00;
      stage_head  <= 1'b0;
      stage_tail  <= 1'b0;
    end else begin
      if (copy) begin
        stage_tail <= !stage_tail;
      end
      if (item_done) begin
        stage_head <= !stage_head;
      end
      if (copy) begin
        stage_valid[stage_tail] <= 1'b1;
      end
      if (item_done) begin
        stage_valid[stage_head] <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (copy) begin
      stage_eop[stage_tail]   <= col_out_eop;
      stage_empty[stage_tail] <= col_out_empty;
      stage_acc[stage_tail]   <= col_out_acc;
    end
  end

  assign head_eop   = stage_eop[stage_head];
  assign head_empty = stage_empty[stage_head];
  assign head_acc   = stage_acc[stage_head];

endmodule
