module tb_age;
  import hd_pkg::*;

  localparam int unsigned NumEntries = AxiMaxOutstanding;
  localparam int unsigned IdxW = $clog2(NumEntries);
  localparam longint StampRange = 64'd1 << BusTimeoutW;
  localparam longint TimeoutDelay = 3;
  localparam longint StampBase = StampRange - 64'd20_000;
  localparam longint Cycles = 60_000;
  localparam int unsigned MaxErrors = 20;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic clear = 1'b0;
  logic [BusTimeoutW-1:0] now;
  logic [BusTimeoutW-1:0] bound = 24'd50;
  logic start = 1'b0;
  logic [IdxW-1:0] start_idx = '0;
  logic end_valid = 1'b0;
  logic [IdxW-1:0] end_idx = '0;
  logic [NumEntries-1:0] used;
  logic timeout;

  always #1 clk = ~clk;

  hd_axi_age #(
      .NumEntries(NumEntries)
  ) u_dut (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .clear_i    (clear),
      .now_i      (now),
      .bound_i    (bound),
      .start_i    (start),
      .start_idx_i(start_idx),
      .end_i      (end_valid),
      .end_idx_i  (end_idx),
      .used_o     (used),
      .timeout_o  (timeout)
  );

  int unsigned errors = 0;
  longint cycle = 0;
  longint unsigned rng_state = 64'h2545_F491_4F6C_DD1D;

  function automatic void fail(string msg);
    errors++;
    $error("cycle %0d: %s", cycle, msg);
    if (errors >= MaxErrors) $fatal(1, "too many errors");
  endfunction

  function automatic int unsigned rnd(int unsigned n);
    rng_state ^= rng_state << 13;
    rng_state ^= rng_state >> 7;
    rng_state ^= rng_state << 17;
    return (n == 0) ? 0 : int'(rng_state % longint'(n));
  endfunction

  // Reference: an entry started in cycle t is open from cycle t + 1 and ages as c - t. The oldest
  // open entry is judged in every cycle but the one of its end, and fires once when its age
  // passes the bound, with the pulse three cycles later.
  typedef struct {
    longint start;
    longint end_at;
    bit ended;
    bit fired;
  } txn_t;

  txn_t txns[int];
  int order[$];
  int entry_txn[NumEntries];
  int serial = 0;
  bit expected[longint];
  int unsigned fires = 0;
  int unsigned fires_across_wrap = 0;

  function automatic void model_clear();
    txns.delete();
    order.delete();
    foreach (entry_txn[i]) entry_txn[i] = -1;
  endfunction

  function automatic void model_step(longint c);
    int oldest;
    for (int i = order.size() - 1; i >= 0; i--) begin
      if (txns[order[i]].ended && (c > txns[order[i]].end_at)) begin
        txns.delete(order[i]);
        order.delete(i);
      end
    end
    if (order.size() == 0) return;
    oldest = order[0];
    if (txns[oldest].ended && (c == txns[oldest].end_at)) return;
    if (c <= txns[oldest].start) return;
    if ((c - txns[oldest].start > longint'(bound)) && !txns[oldest].fired) begin
      txns[oldest].fired = 1'b1;
      expected[c+TimeoutDelay] = 1'b1;
      fires++;
      if ((StampBase + txns[oldest].start < StampRange) && (StampBase + c >= StampRange)) begin
        fires_across_wrap++;
      end
    end
  endfunction

  // stamp counter, started close to its wrap, and moved on by skip to reach later wraps

  longint skip = 0;

  assign now = BusTimeoutW'(StampBase + cycle + skip);

  always @(posedge clk) begin
    cycle <= cycle + 1;
  end

  // drive at the falling edge, judge the cycle that follows
  initial begin
    int unsigned seed;
    longint offset;
    bit scripted;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    rng_state ^= longint'(seed) * 64'h0000_0001_0000_01B3;
    model_clear();
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    while (cycle < Cycles) begin
      @(negedge clk);
      start = 1'b0;
      end_valid = 1'b0;
      clear = 1'b0;

      // output of this cycle
      if (timeout != expected.exists(cycle)) begin
        fail($sformatf("timeout %0d, expected %0d", timeout, !timeout));
      end
      if (expected.exists(cycle)) expected.delete(cycle);

      // the stamp wraps at offset 0, and a clear 300 cycles before starts a scripted window
      offset   = StampBase + cycle - StampRange;
      scripted = (offset > -300) && (offset <= 200);

      // occasional clear with nothing else in the cycle, and a new bound after it
      if ((offset == -300) || (!scripted && (rnd(4000) == 0))) begin
        clear = 1'b1;
        model_clear();
        for (longint k = cycle + 1; k <= cycle + TimeoutDelay; k++) begin
          if (expected.exists(k)) expected.delete(k);
        end
        bound = (offset == -300) ? BusTimeoutW'(100) : BusTimeoutW'(20 + rnd(400));
      end else begin
        int unsigned free_count;
        free_count = 0;
        foreach (entry_txn[i]) if (entry_txn[i] < 0 && !used[i]) free_count++;
        if (scripted) begin
          // two entries across the wrap, one started in its last cycle, each aged past it
          if (offset == -30 || offset == -1) begin
            start = 1'b1;
            start_idx = (offset == -30) ? IdxW'(0) : IdxW'(1);
          end
          if (offset == 80 || offset == 150) begin
            end_valid = 1'b1;
            end_idx   = (offset == 80) ? IdxW'(0) : IdxW'(1);
          end
        end else begin
          if ((free_count != 0) && (rnd(100) < 20)) begin
            int unsigned pick;
            pick = rnd(free_count);
            foreach (entry_txn[i]) begin
              if (entry_txn[i] < 0 && !used[i]) begin
                if (pick == 0) begin
                  start = 1'b1;
                  start_idx = IdxW'(i);
                end
                pick--;
              end
            end
          end
          if (rnd(100) < 12) begin
            int candidates[$];
            candidates.delete();
            foreach (entry_txn[i]) begin
              if ((entry_txn[i] >= 0) && !(start && (start_idx == IdxW'(i))))
                candidates.push_back(i);
            end
            if (candidates.size() != 0) begin
              int i;
              i = candidates[rnd(candidates.size())];
              end_valid = 1'b1;
              end_idx = IdxW'(i);
            end
          end
        end
        if (start) begin
          txns[serial] = '{start: cycle, end_at: 0, ended: 0, fired: 0};
          order.push_back(serial);
          entry_txn[start_idx] = serial;
          serial++;
        end
        if (end_valid) begin
          txns[entry_txn[end_idx]].ended = 1'b1;
          txns[entry_txn[end_idx]].end_at = cycle;
          entry_txn[end_idx] = -1;
        end
      end
      if (!clear) model_step(cycle);
    end

    // An entry ages across four wraps behind an older one that has fired, and then becomes the
    // oldest with its stamp value just passed. Its wrap count must hold at its limit, or the age
    // would read as 50 cycles.
    begin
      int unsigned pulses;
      longint younger_stamp;
      @(negedge clk);
      start = 1'b0;
      end_valid = 1'b0;
      clear = 1'b1;
      bound = BusTimeoutW'(100);
      @(negedge clk);
      clear = 1'b0;
      start = 1'b1;
      start_idx = IdxW'(3);
      @(negedge clk);
      start_idx = IdxW'(5);
      younger_stamp = longint'(now);
      @(negedge clk);
      start = 1'b0;
      pulses = 0;
      repeat (200) begin
        if (timeout) pulses++;
        @(negedge clk);
      end
      if (pulses != 1) fail($sformatf("older entry: %0d timeouts, expected 1", pulses));

      pulses = 0;
      for (int w = 0; w < 4; w++) begin
        skip += StampRange - 64'd10 - longint'(now);
        repeat (20) begin
          @(negedge clk);
          if (timeout) pulses++;
        end
      end
      if (younger_stamp + 50 >= longint'(now)) skip += younger_stamp + 50 - longint'(now);
      repeat (20) begin
        @(negedge clk);
        if (timeout) pulses++;
      end
      if (pulses != 0) fail($sformatf("%0d timeouts across four wraps", pulses));

      end_valid = 1'b1;
      end_idx = IdxW'(3);
      @(negedge clk);
      end_valid = 1'b0;
      repeat (20) begin
        if (timeout) pulses++;
        @(negedge clk);
      end
      if (pulses != 1) fail($sformatf("entry aged across four wraps: %0d timeouts", pulses));
      end_valid = 1'b1;
      end_idx = IdxW'(5);
      @(negedge clk);
      end_valid = 1'b0;
      $display("age tracker: an entry aged across four wraps behind an older one checked");
    end

    if (fires == 0) fail("no timeout");
    if (fires_across_wrap < 2)
      fail($sformatf("%0d timeouts across the stamp wrap", fires_across_wrap));
    if (errors != 0) $fatal(1, "FAIL: %0d errors", errors);
    $display("age tracker: %0d timeouts, %0d after the stamp wrapped", fires, fires_across_wrap);
    $display("PASS after %0d cycles", cycle);
    $finish;
  end

endmodule
