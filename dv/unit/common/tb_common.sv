// Self-checking test of the FIFO and RAM wrappers against queue and array models
`timescale 1ns / 1ps
module tb_common;
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = ~clk;

  // FIFO under test
  logic push_valid, push_ready, pop_valid, pop_ready;
  logic [15:0] push_data, pop_data;
  logic [3:0] level;
  tv_fifo #(
      .WIDTH (16),
      .DEPTH (8),
      .ADDR_W(3)
  ) u_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(push_valid),
      .push_ready(push_ready),
      .push_data (push_data),
      .pop_valid (pop_valid),
      .pop_ready (pop_ready),
      .pop_data  (pop_data),
      .level     (level)
  );

  // RAMs under test
  logic sp_en, sp_we;
  logic [5:0] sp_addr;
  logic [33:0] sp_wdata, sp_rdata;
  tv_ram_sp #(
      .WIDTH (34),
      .DEPTH (64),
      .ADDR_W(6)
  ) u_sp (
      .clk  (clk),
      .en   (sp_en),
      .we   (sp_we),
      .addr (sp_addr),
      .wdata(sp_wdata),
      .rdata(sp_rdata)
  );

  logic rd_en, wr_en;
  logic [5:0] rd_addr, wr_addr;
  logic [19:0] rd_data, wr_data;
  tv_ram_1r1w #(
      .WIDTH (20),
      .DEPTH (64),
      .ADDR_W(6)
  ) u_2p (
      .clk    (clk),
      .rd_en  (rd_en),
      .rd_addr(rd_addr),
      .rd_data(rd_data),
      .wr_en  (wr_en),
      .wr_addr(wr_addr),
      .wr_data(wr_data)
  );

  logic [15:0] fifo_model[$];
  logic [33:0] sp_model[64];
  logic [19:0] tp_model[64];
  logic [33:0] sp_expect;
  logic sp_check;
  logic [19:0] tp_expect;
  logic tp_check;
  int errors = 0;
  int pops = 0;

  always @(posedge clk) begin
    if (rst_n) begin
      if (level != fifo_model.size()) begin
        if (errors < 10) $display("FIFO level %0d, model %0d", level, fifo_model.size());
        errors++;
      end
      if (pop_valid && pop_ready) begin
        if (fifo_model.size() == 0 || pop_data !== fifo_model[0]) begin
          if (errors < 10) $display("FIFO mismatch: seen %h", pop_data);
          errors++;
        end
        void'(fifo_model.pop_front());
        pops++;
      end
      if (push_valid && push_ready) fifo_model.push_back(push_data);
    end
  end

  // Read data is checked one cycle after the read
  always @(posedge clk) begin
    if (sp_check && sp_rdata !== sp_expect) begin
      $display("one-port RAM mismatch: %h vs %h", sp_rdata, sp_expect);
      errors++;
    end
    if (tp_check && rd_data !== tp_expect) begin
      $display("1r1w RAM mismatch: %h vs %h", rd_data, tp_expect);
      errors++;
    end
    sp_check  <= sp_en && !sp_we;
    sp_expect <= sp_model[sp_addr];
    if (sp_en && sp_we) sp_model[sp_addr] <= sp_wdata;
    tp_check  <= rd_en;
    tp_expect <= tp_model[rd_addr];
    if (wr_en) tp_model[wr_addr] <= wr_data;
  end

  initial begin
    void'($urandom(7));
    {push_valid, pop_ready, sp_en, sp_we, rd_en, wr_en} = '0;
    push_data = '0;
    sp_addr = '0;
    sp_wdata = '0;
    rd_addr = '0;
    wr_addr = '0;
    wr_data = '0;
    sp_check = 1'b0;
    tp_check = 1'b0;

    // Fill both RAMs
    for (int i = 0; i < 64; i++) begin
      @(negedge clk);
      sp_en = 1'b1;
      sp_we = 1'b1;
      sp_addr = i[5:0];
      sp_wdata = {$urandom, $urandom};
      wr_en = 1'b1;
      wr_addr = i[5:0];
      wr_data = $urandom;
    end
    @(negedge clk);
    rst_n = 1'b1;

    for (int cycle = 0; cycle < 4000; cycle++) begin
      @(negedge clk);
      push_valid = ($urandom % 4) != 0;
      push_data = $urandom;
      pop_ready = ($urandom % 3) != 0;
      sp_en = $urandom % 2;
      sp_we = $urandom % 2;
      sp_addr = $urandom;
      sp_wdata = {$urandom, $urandom};
      rd_en = $urandom % 2;
      rd_addr = $urandom;
      wr_en = $urandom % 2;
      wr_addr = (($urandom % 4) == 0) ? rd_addr : 6'($urandom);
      wr_data = $urandom;
    end
    @(negedge clk);
    if (pops < 1000) begin
      $display("too few FIFO pops: %0d", pops);
      errors++;
    end
    if (errors == 0) $display("PASS tb_common");
    else $display("FAIL tb_common: %0d errors", errors);
    $finish;
  end

  final if (errors != 0) $fatal(1, "errors");
endmodule
