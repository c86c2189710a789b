// tv_det unit testbench with its own reference of the detection arithmetic
`timescale 1ns / 1ps

module tb_det;

  logic        clk = 1'b0;
  logic        rst_n = 1'b0;
  logic [31:0] reg_det_cfg = '0;
  logic        sched_det_start = 1'b0;
  logic        sched_det_model = 1'b0;
  logic [ 4:0] sched_det_nclass = '0;
  logic [31:0] sched_det_hop = '0;
  logic [ 1:0] sched_det_clear = '0;
  logic        sched_det_warm = 1'b0;
  logic        post_logit_valid = 1'b0;
  logic [ 3:0] post_logit_class = '0;
  logic [ 7:0] post_logit_value = '0;
  logic        post_logit_last = 1'b0;
  logic        det_busy;
  logic        det_done;
  logic        reg_thresh_valid = 1'b0;
  logic        reg_thresh_model = 1'b0;
  logic [ 3:0] reg_thresh_class = '0;
  logic [ 7:0] reg_thresh_on = '0;
  logic [ 7:0] reg_thresh_off = '0;
  logic [ 7:0] reg_thresh_refr = '0;
  logic        reg_evt_pop = 1'b0;
  logic        det_evt_push;
  logic        det_err_ovf;
  logic [ 4:0] det_evt_count;
  logic [31:0] det_evt_hop;
  logic        det_evt_model;
  logic [ 3:0] det_evt_class;
  logic [ 7:0] det_evt_score;

  always #1.302 clk = ~clk;

  tv_det dut (.*);

  // Reference state
  typedef struct packed {
    logic [31:0] hop;
    logic        model;
    logic [3:0]  cls;
    logic [7:0]  score;
  } event_t;

  int     ref_on        [2] [16];
  int     ref_off       [2] [16];
  int     ref_refr      [2] [16];
  bit     ref_state_on  [2] [16];
  int     ref_refr_count[2] [16];
  int     ref_hist      [2] [16] [$];
  int     ref_count     [2];
  event_t ref_fifo      [$];
  int     ref_pushes;
  int     ref_drops;
  int     seen_pushes;
  int     seen_drops;
  int     errors;
  int     pop_on_push;
  int     decisions;
  int     warm_decisions;
  int     max_latency;
  event_t seen_events   [$];

  // Tables from the definitions, not from the generated ROMs
  function automatic int exp_tab(int d);
    return int'($floor(32768.0 * $exp(-real'(d) / 8.0) + 0.5));
  endfunction

  function automatic longint recip_tab(int i);
    longint den = 129 + 2 * i;
    return ((longint'(1) << 24) + den) / (2 * den);
  endfunction

  // Posteriors as the specification defines them
  function automatic void softmax(input int n, input int logit[16], output int q[16]);
    int m = -1000;
    longint e[16];
    longint total = 0;
    int b;
    longint mant, y0, t, y1;
    for (int c = 0; c < n; c++) if (logit[c] > m) m = logit[c];
    for (int c = 0; c < n; c++) begin
      e[c] = exp_tab(m - logit[c]);
      total += e[c];
    end
    b = 0;
    for (int k = 0; k < 21; k++) if (total >= (longint'(1) << k)) b = k;
    mant = total << (19 - b);
    y0 = recip_tab(int'((mant >> 13) & 63));
    t = (mant * y0) >> 19;
    y1 = (y0 * ((longint'(1) << 17) - t)) >> 16;
    for (int c = 0; c < 16; c++) q[c] = 0;
    for (int c = 0; c < n; c++) begin
      longint v = (e[c] * y1 + (longint'(1) << (b + 7))) >> (b + 8);
      real ideal = 256.0 * real'(e[c]) / real'(total);
      q[c] = (v > 255) ? 255 : int'(v);
      if (ideal > 255.0) ideal = 255.0;
      if ((real'(q[c]) - ideal > 0.51) || (ideal - real'(q[c]) > 0.51)) begin
        $display("ERROR spec posterior %0d far from %f", q[c], ideal);
        errors++;
      end
    end
  endfunction

  function automatic void ref_push(event_t ev);
    if (ref_fifo.size() < 16) begin
      ref_fifo.push_back(ev);
      ref_pushes++;
    end else begin
      ref_drops++;
    end
  endfunction

  function automatic void ref_decision(int model, int n, int hop, int logit[16], bit pop_first);
    int q[16];
    int depth = (reg_det_cfg >> (4 * model)) & 15;
    softmax(n, logit, q);
    depth += 1;
    if (ref_count[model] < 16) ref_count[model]++;
    if (depth > ref_count[model]) depth = ref_count[model];
    for (int c = 0; c < n; c++) begin
      int total = 0;
      int s;
      ref_hist[model][c].push_front(q[c]);
      if (ref_hist[model][c].size() > 16) void'(ref_hist[model][c].pop_back());
      for (int k = 0; k < depth; k++) total += ref_hist[model][c][k];
      s = total / depth;
      if (ref_refr_count[model][c] > 0) begin
        ref_refr_count[model][c]--;
        if (s < ref_off[model][c]) ref_state_on[model][c] = 0;
      end else if (!ref_state_on[model][c] && s >= ref_on[model][c]) begin
        event_t ev;
        ev.hop = hop;
        ev.model = model[0];
        ev.cls = c[3:0];
        ev.score = s[7:0];
        ref_state_on[model][c] = 1;
        ref_refr_count[model][c] = ref_refr[model][c];
        if (pop_first) begin
          void'(ref_fifo.pop_front());
          pop_first = 0;
        end
        ref_push(ev);
      end else if (ref_state_on[model][c] && s < ref_off[model][c]) begin
        ref_state_on[model][c] = 0;
      end
    end
  endfunction

  function automatic void ref_clear(int model);
    ref_count[model] = 0;
    for (int c = 0; c < 16; c++) begin
      ref_state_on[model][c]   = 0;
      ref_refr_count[model][c] = 0;
      ref_hist[model][c].delete();
    end
  endfunction

  // Observed pushes and drops
  always @(posedge clk) begin
    if (rst_n && det_evt_push) seen_pushes++;
    if (rst_n && det_err_ovf) seen_drops++;
  end

  // Pop in the very cycle of an internal event push, once, when armed
  always @(negedge clk) begin
    if (pop_on_push == 1 && dut.evt_push) begin
      reg_evt_pop <= 1'b1;
      pop_on_push = 2;
    end else if (pop_on_push == 2) begin
      reg_evt_pop <= 1'b0;
      pop_on_push = 0;
    end
  end

  task automatic step(int n = 1);
    repeat (n) @(posedge clk);
    #0.1;
  endtask

  task automatic write_thresh(int model, int cls, int on, int off, int refr);
    reg_thresh_valid = 1'b1;
    reg_thresh_model = model[0];
    reg_thresh_class = cls[3:0];
    reg_thresh_on = on[7:0];
    reg_thresh_off = off[7:0];
    reg_thresh_refr = refr[7:0];
    step();
    reg_thresh_valid = 1'b0;
    ref_on[model][cls] = on;
    ref_off[model][cls] = off;
    ref_refr[model][cls] = refr;
  endtask

  task automatic clear(int model);
    sched_det_clear = 2'b01 << model;
    step();
    sched_det_clear = 2'b00;
    ref_clear(model);
  endtask

  task automatic check_fifo(string where);
    event_t head;
    if (det_evt_count != ref_fifo.size()) begin
      $display("ERROR %s: count %0d, expected %0d", where, det_evt_count, ref_fifo.size());
      errors++;
    end
    if (ref_fifo.size() == 0) begin
      if ({det_evt_hop, det_evt_model, det_evt_class, det_evt_score} != '0) begin
        $display("ERROR %s: empty FIFO shows a head", where);
        errors++;
      end
    end else begin
      head = ref_fifo[0];
      if (det_evt_hop != head.hop || det_evt_model != head.model ||
          det_evt_class != head.cls || det_evt_score != head.score) begin
        $display("ERROR %s: head hop %0d m%0d c%0d s%0d, expected hop %0d m%0d c%0d s%0d", where,
                 det_evt_hop, det_evt_model, det_evt_class, det_evt_score, head.hop, head.model,
                 head.cls, head.score);
        errors++;
      end
    end
    if (seen_pushes != ref_pushes || seen_drops != ref_drops) begin
      $display("ERROR %s: pushes %0d drops %0d, expected %0d %0d", where, seen_pushes, seen_drops,
               ref_pushes, ref_drops);
      errors++;
      seen_pushes = ref_pushes;
      seen_drops  = ref_drops;
    end
  endtask

  task automatic pop();
    reg_evt_pop = 1'b1;
    step();
    reg_evt_pop = 1'b0;
    if (ref_fifo.size() > 0) void'(ref_fifo.pop_front());
    step();
    check_fifo("pop");
  endtask

  // One decision; order 0 sends the start first, 1 the logits first. A warm
  // decision leaves the reference untouched.
  task automatic decide(int model, int n, int hop, int logit[16], int order = 0, bit arm_pop = 0,
                        bit warm = 0);
    int start_cycle;
    int cycles = 0;
    bit pop_first;
    pop_first = arm_pop && (ref_fifo.size() > 0);
    if (arm_pop) pop_on_push = 1;
    if (!warm) ref_decision(model, n, hop, logit, pop_first);
    if (order == 1) send_logits(n, logit);
    sched_det_start = 1'b1;
    sched_det_model = model[0];
    sched_det_nclass = n[4:0];
    sched_det_hop = hop;
    sched_det_warm = warm;
    step();
    sched_det_start = 1'b0;
    sched_det_warm = 1'($urandom_range(0, 1));
    if (!det_busy) begin
      $display("ERROR det_busy low after start");
      errors++;
    end
    if (order == 0) begin
      step($urandom_range(0, 3));
      send_logits(n, logit);
    end
    while (!det_done) begin
      if (!det_busy) begin
        $display("ERROR det_busy fell before det_done");
        errors++;
      end
      step();
      cycles++;
      if (cycles > 200) begin
        $display("ERROR no det_done");
        errors++;
        break;
      end
    end
    if (order == 1 && cycles + 1 != 2 * n + 18) begin
      $display("ERROR decision of %0d classes took %0d cycles", n, cycles + 1);
      errors++;
    end
    if (order == 1 && cycles + 1 > max_latency) max_latency = cycles + 1;
    step();
    if (det_busy) begin
      $display("ERROR det_busy still high after det_done");
      errors++;
    end
    if (arm_pop && pop_on_push != 0) begin
      pop_on_push = 0;
      reg_evt_pop = 1'b0;
      if (pop_first) begin
        $display("ERROR expected a push for the armed pop");
        errors++;
      end
    end
    decisions++;
    if (warm) warm_decisions++;
    check_fifo($sformatf("decision %0d", decisions));
  endtask

  task automatic send_logits(int n, int logit[16]);
    for (int c = 0; c < n; c++) begin
      post_logit_valid = 1'b1;
      post_logit_class = c[3:0];
      post_logit_value = logit[c][7:0];
      post_logit_last  = (c == n - 1);
      step();
      post_logit_valid = 1'b0;
      post_logit_last  = 1'b0;
      if ($urandom_range(0, 3) == 0) step();
    end
  endtask

  // Logits for a two-class decision whose class 0 posterior is nearest to target
  function automatic void two_class(int target, output int logit[16]);
    int best = 1000;
    int q[16];
    int l[16];
    for (int c = 0; c < 16; c++) l[c] = 0;
    for (int a = -60; a <= 60; a++) begin
      l[0] = a;
      l[1] = 0;
      softmax(2, l, q);
      if ((q[0] > target ? q[0] - target : target - q[0]) < best) begin
        best  = (q[0] > target ? q[0] - target : target - q[0]);
        logit = l;
      end
    end
  endfunction

  function automatic void random_logits(int n, int spread, output int logit[16]);
    for (int c = 0; c < 16; c++) logit[c] = 0;
    for (int c = 0; c < n; c++) begin
      logit[c] = $urandom_range(0, 2 * spread) - spread;
      if (logit[c] > 127) logit[c] = 127;
      if (logit[c] < -128) logit[c] = -128;
    end
  endfunction

  // Directed refractory case: events at hops 100 and 121 only
  task automatic refractory_case();
    int low[16], mid[16], high[16];
    int first_push;
    int q[16];
    two_class(50, low);
    two_class(100, mid);
    two_class(200, high);
    softmax(2, high, q);
    $display("refractory case scores: high %0d", q[0]);
    reg_det_cfg = 32'h0;
    clear(0);
    write_thresh(0, 0, 180, 120, 20);
    write_thresh(0, 1, 255, 0, 0);
    while (ref_fifo.size() > 0 || det_evt_count != 0) pop();
    first_push = ref_fifo.size();
    for (int hop = 90; hop <= 130; hop++) begin
      if (hop < 100) decide(0, 2, hop, low);
      else if (hop < 106) decide(0, 2, hop, high);
      else if (hop < 112) decide(0, 2, hop, mid);
      else decide(0, 2, hop, high);
    end
    if (ref_fifo.size() != 2 || ref_fifo[0].hop != 100 || ref_fifo[1].hop != 121) begin
      $display("ERROR refractory reference does not give hops 100 and 121");
      errors++;
    end
    if (det_evt_count != 2 || det_evt_hop != 100) begin
      $display("ERROR refractory case: count %0d head hop %0d", det_evt_count, det_evt_hop);
      errors++;
    end
    pop();
    if (det_evt_hop != 121) begin
      $display("ERROR refractory case: second event at hop %0d", det_evt_hop);
      errors++;
    end
    pop();
  endtask

  // Fill the FIFO, overflow it, then push and pop in one cycle while full
  task automatic overflow_case();
    int high[16], low[16];
    two_class(250, high);
    two_class(10, low);
    reg_det_cfg = 32'h0;
    clear(1);
    for (int c = 0; c < 16; c++) write_thresh(1, c, 200, 100, 0);
    for (int hop = 0; hop < 20; hop++) begin
      decide(1, 2, 1000 + 2 * hop, high);
      decide(1, 2, 1001 + 2 * hop, low);
    end
    if (ref_drops == 0 || det_evt_count != 16) begin
      $display("ERROR overflow case did not fill the FIFO (count %0d)", det_evt_count);
      errors++;
    end
    decide(1, 2, 2000, high, 0, 1);
    decide(1, 2, 2001, low);
    if (det_evt_count != 16) begin
      $display("ERROR push and pop while full changed the count to %0d", det_evt_count);
      errors++;
    end
    while (det_evt_count != 0) pop();
    pop();
  endtask

  // Clear on bind: history restarts and the state machine is reset
  task automatic clear_case();
    int high[16], low[16];
    two_class(240, high);
    two_class(20, low);
    reg_det_cfg = 32'h0000_00F0;
    write_thresh(1, 0, 200, 100, 50);
    clear(1);
    for (int i = 0; i < 20; i++) decide(1, 2, 3000 + i, low);
    decide(1, 2, 3020, high);
    clear(1);
    decide(1, 2, 3021, high);
    decide(1, 2, 3022, high);
    while (det_evt_count != 0) pop();
  endtask

  // Warm-up hops of a stream: high scores that would fire, then scores
  // whose average only crosses ON if the warm-up posteriors were kept. A
  // warm decision in the middle of a refractory period must not count down.
  task automatic warm_case();
    int high[16], mid[16], low[16];
    int events;
    two_class(250, high);
    two_class(150, mid);
    two_class(20, low);
    reg_det_cfg = 32'h0000_000F;
    write_thresh(0, 0, 200, 100, 3);
    write_thresh(0, 1, 255, 0, 0);
    while (det_evt_count != 0) pop();
    clear(0);
    for (int hop = 0; hop < 6; hop++) decide(0, 2, 4000 + hop, high, hop % 2, 0, 1);
    if (det_evt_count != 0) begin
      $display("ERROR warm-up decisions pushed %0d events", det_evt_count);
      errors++;
    end
    for (int hop = 6; hop < 10; hop++) decide(0, 2, 4000 + hop, mid, hop % 2);
    if (det_evt_count != 0) begin
      $display("ERROR warm-up posteriors took part in the average");
      errors++;
    end
    for (int hop = 10; hop < 30; hop++) begin
      decide(0, 2, 4000 + hop, high, hop % 2);
      decide(0, 2, 4000 + hop, low, 1, 0, 1);
    end
    events = ref_pushes;
    clear(0);
    for (int hop = 30; hop < 40; hop++) decide(0, 2, 4000 + hop, high, 0, 0, hop < 33);
    if (ref_pushes == events) begin
      $display("ERROR warm case never fired after the restart");
      errors++;
    end
    while (det_evt_count != 0) pop();
  endtask

  // Random traffic on both models
  // A model keeps its class count between clears, as it does between binds
  task automatic random_case(int count);
    int logit  [16];
    int classes[ 2];
    for (int m = 0; m < 2; m++) begin
      clear(m);
      classes[m] = $urandom_range(1, 16);
    end
    for (int i = 0; i < count; i++) begin
      int model = $urandom_range(0, 1);
      int n;
      int spread = ($urandom_range(0, 3) == 0) ? 128 : $urandom_range(1, 40);
      if ($urandom_range(0, 40) == 0) reg_det_cfg = $urandom();
      if ($urandom_range(0, 10) == 0) begin
        int on = $urandom_range(0, 255);
        int off = $urandom_range(0, on);
        write_thresh(model, $urandom_range(0, 15), on, off, $urandom_range(0, 6));
      end
      if ($urandom_range(0, 150) == 0) begin
        clear(model);
        classes[model] = $urandom_range(1, 16);
      end
      n = classes[model];
      random_logits(n, spread, logit);
      decide(model, n, i, logit, $urandom_range(0, 1), 0, $urandom_range(0, 9) == 0);
      while ($urandom_range(0, 2) == 0 && det_evt_count != 0) pop();
    end
  endtask

  initial begin
    void'($urandom(32'd20261220));
    for (int m = 0; m < 2; m++) begin
      ref_count[m] = 0;
      for (int c = 0; c < 16; c++) begin
        ref_on[m][c] = 255;
        ref_off[m][c] = 0;
        ref_refr[m][c] = 0;
        ref_state_on[m][c] = 0;
        ref_refr_count[m][c] = 0;
      end
    end
    step(3);
    rst_n = 1'b1;
    step(2);
    check_fifo("reset");

    // Reset thresholds: only a score of 255 fires
    begin
      int one[16];
      int two[16];
      for (int c = 0; c < 16; c++) one[c] = 0;
      decide(0, 1, 7, one);
      two_class(250, two);
      decide(0, 2, 8, two);
      if (det_evt_count != 1) begin
        $display("ERROR reset thresholds: %0d events", det_evt_count);
        errors++;
      end
      pop();
    end

    refractory_case();
    overflow_case();
    clear_case();
    warm_case();
    random_case(3000);

    $display("decisions %0d (%0d warm), events %0d, dropped %0d, longest decision %0d cycles",
             decisions, warm_decisions, ref_pushes, ref_drops, max_latency);
    if (errors == 0) $display("PASS det_unit");
    else $display("FAIL det_unit (%0d errors)", errors);
    $finish;
  end

endmodule
