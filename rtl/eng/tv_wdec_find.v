// Lowest set bit of a vector, as a balanced tree of 2:1 selects
module tv_wdec_find #(
    parameter integer INDEX_W = 8
) (
    bits,
    found,
    index
);

  localparam integer WIDTH = 1 << INDEX_W;

  input wire [WIDTH-1:0] bits;
  output wire found;
  output wire [INDEX_W-1:0] index;

  // Node n has children 2n and 2n + 1, and the leaves are WIDTH to
  // 2 WIDTH - 1. Each node keeps the lowest set leaf below it.
  reg [2*WIDTH-1:1] node_found;
  reg [2*WIDTH*INDEX_W-1:INDEX_W] node_index;
  integer n;

  always @(*) begin
    for (n = 0; n < WIDTH; n = n + 1) begin
      node_found[WIDTH+n] = bits[n];
      node_index[(WIDTH+n)*INDEX_W+:INDEX_W] = n[INDEX_W-1:0];
    end
    for (n = WIDTH - 1; n >= 1; n = n - 1) begin
      node_found[n] = node_found[2*n] | node_found[2*n+1];
      node_index[n*INDEX_W+:INDEX_W] = node_found[2*n] ? node_index[2*n*INDEX_W+:INDEX_W] :
          node_index[(2*n+1)*INDEX_W+:INDEX_W];
    end
  end

  assign found = node_found[1];
  assign index = node_index[INDEX_W+:INDEX_W];

endmodule
