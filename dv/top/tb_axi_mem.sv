// AXI4 read-only memory with random latency and SLVERR injection
module tb_axi_mem (
    input  logic        clk,
    input  logic        rst_n,
    input  logic        arvalid,
    output logic        arready,
    input  logic [ 3:0] arid,
    input  logic [31:0] araddr,
    input  logic [ 7:0] arlen,
    input  logic [ 2:0] arsize,
    input  logic [ 1:0] arburst,
    input  logic        arlock,
    input  logic [ 3:0] arcache,
    input  logic [ 2:0] arprot,
    output logic        rvalid,
    input  logic        rready,
    output logic [ 3:0] rid,
    output logic [63:0] rdata,
    output logic [ 1:0] rresp,
    output logic        rlast
);

  typedef struct {
    logic [31:0] addr;
    logic [7:0]  len;
    logic [3:0]  id;
  } burst_t;

  logic [7:0] mem[logic [31:0]];

  // Knobs set by the test
  int unsigned ar_ready_pct = 60;
  int unsigned r_valid_pct = 70;
  logic [31:0] error_lo = 32'hFFFF_FFFF;
  logic [31:0] error_hi = 32'hFFFF_FFFF;
  int unsigned max_outstanding = 4;

  // Statistics and protocol errors
  int unsigned bursts;
  int unsigned beats;
  int unsigned errors;
  int unsigned peak_outstanding;
  int unsigned slverr_beats;

  burst_t queue[$];
  int unsigned beat;

  function automatic logic [63:0] read_beat(logic [31:0] addr);
    logic [63:0] data;
    for (int b = 0; b < 8; b++)
      data[8*b+:8] = mem.exists(addr + b) ? mem[addr+b] : 8'h00;
    return data;
  endfunction

  function void write_byte(logic [31:0] addr, logic [7:0] value);
    mem[addr] = value;
  endfunction

  task automatic protocol_error(string what);
    errors++;
    $display("ERROR axi: %s (araddr %h arlen %0d) at %0t", what, araddr, arlen, $time);
  endtask

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      arready <= 1'b0;
      rvalid <= 1'b0;
      rlast <= 1'b0;
      rid <= '0;
      rdata <= '0;
      rresp <= 2'b00;
      queue.delete();
      beat = 0;
    end else begin
      logic take_next;

      // address channel
      if (arvalid && arready) begin
        burst_t b;
        if (arsize != 3'd3) protocol_error("ARSIZE is not 8 bytes");
        if (arburst != 2'b01) protocol_error("ARBURST is not INCR");
        if (arid != 4'd0) protocol_error("ARID is not 0");
        if (arlen > 8'd15) protocol_error("burst longer than 16 beats");
        if (araddr[2:0] != 3'd0) protocol_error("unaligned address");
        if ((araddr[11:0] + (({24'd0, arlen} + 32'd1) << 3) - 32'd1) > 32'hFFF)
          protocol_error("burst crosses a 4 KB boundary");
        if (arlock || arcache != 4'b0011 || arprot != 3'b000)
          protocol_error("ARLOCK, ARCACHE or ARPROT differ from the constants");
        b.addr = araddr;
        b.len = arlen;
        b.id = arid;
        queue.push_back(b);
        bursts++;
        if (queue.size() > max_outstanding) protocol_error("more than four bursts outstanding");
        if (queue.size() > peak_outstanding) peak_outstanding = queue.size();
      end
      arready <= ($urandom_range(0, 99) < ar_ready_pct);

      // data channel
      take_next = !rvalid;
      if (rvalid && rready) begin
        beats++;
        take_next = 1'b1;
        if (rlast) begin
          void'(queue.pop_front());
          beat = 0;
        end else begin
          beat++;
        end
      end
      if (take_next) begin
        if (queue.size() > 0 && $urandom_range(0, 99) < r_valid_pct) begin
          logic [31:0] addr;
          addr = queue[0].addr + 32'(beat * 8);
          rvalid <= 1'b1;
          rid <= queue[0].id;
          rdata <= read_beat(addr);
          rlast <= (beat == int'(queue[0].len));
          if (addr >= error_lo && addr < error_hi) begin
            rresp <= 2'b10;
            slverr_beats++;
          end else begin
            rresp <= 2'b00;
          end
        end else begin
          rvalid <= 1'b0;
          rlast <= 1'b0;
        end
      end
    end
  end

endmodule
