module tb_peak;
  import hd_pkg::*;

  parameter bit Small = 1'b0;
  localparam hd_cfg_t Cfg = Small ? HdCfgSmall : HdCfgLarge;
  localparam int unsigned NumPeaks = Cfg.NumAngles;
  localparam int unsigned WatchdogCycles = 400_000;
  localparam int unsigned LatencyBudget = 320;

  class peak_expect;
    int unsigned index;
    longint unsigned score;
    bit edge_flag;
    int offset;
    longint fine;
    bit interpolated;
  endclass

  class job_case;
    int unsigned tag;
    int unsigned cw_count;
    int unsigned thr_frac;
    int unsigned num_angles;
    int unsigned fault;
    int unsigned rank;
    int unsigned gap;
    bit paced;
    longint unsigned scores[$];
    peak_expect peaks[$];

    function hd_job_t token();
      hd_job_t job;
      job = '0;
      job.tag = tag;
      job.cw_count = 9'(cw_count);
      job.thr_frac = 16'(thr_frac);
      job.num_angles = 3'(num_angles);
      job.fault = 8'(fault);
      job.rank = 4'(rank);
      return job;
    endfunction
  endclass

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic clear;

  logic score_valid;
  logic score_ready;
  hd_job_t score_job;
  logic [ScoreW-1:0] score;
  logic score_first;
  logic score_last;

  logic result_valid;
  logic result_ready;
  hd_job_t result_job;
  hd_peak_t [NumPeaks-1:0] result_peaks;
  logic [2:0] result_count;
  hd_stage_mon_t stage_mon;

  always #1 clk = !clk;

  hd_peak #(
    .Cfg(Cfg)
  ) u_dut (
    .clk_i         (clk),
    .rst_ni        (rst_n),
    .clear_i       (clear),
    .score_valid_i (score_valid),
    .score_ready_o (score_ready),
    .score_job_i   (score_job),
    .score_i       (score),
    .score_first_i (score_first),
    .score_last_i  (score_last),
    .result_valid_o(result_valid),
    .result_ready_i(result_ready),
    .result_job_o  (result_job),
    .result_peaks_o(result_peaks),
    .result_count_o(result_count),
    .stage_mon_o   (stage_mon)
  );

  job_case jobs[$];
  mailbox #(job_case) expected = new();
  int unsigned errors = 0;
  int unsigned checked = 0;
  int unsigned interpolated = 0;
  longint max_offset_error = 0;
  int unsigned stall_mode = 0;
  bit paced_now = 1'b0;
  longint unsigned last_score_cycle[int unsigned];
  longint unsigned worst_latency = 0;
  longint unsigned cycle = 0;

  always @(posedge clk) cycle <= cycle + 1;

  // divider cell on its own, including quotients of one or more and a zero divisor
  localparam int unsigned DivW = ScoreW + 2;
  localparam int unsigned QuotW = 16;

  logic div_in_valid;
  logic div_in_ready;
  logic [DivW-1:0] div_num;
  logic [DivW-1:0] div_den;
  logic div_out_valid;
  logic div_out_ready;
  logic [QuotW-1:0] div_quot;
  int unsigned divisions = 0;

  hd_divider #(
    .Width(DivW),
    .QuotW(QuotW)
  ) u_divider (
    .clk_i      (clk),
    .rst_ni     (rst_n),
    .clear_i    (clear),
    .in_valid_i (div_in_valid),
    .in_ready_o (div_in_ready),
    .num_i      (div_num),
    .den_i      (div_den),
    .out_valid_o(div_out_valid),
    .out_ready_i(div_out_ready),
    .quot_o     (div_quot)
  );

  task automatic check_division(longint unsigned num, longint unsigned den);
    longint unsigned want;
    want = (num >= den) ? (2 ** QuotW - 1) : ((num << QuotW) / den);
    div_in_valid = 1'b1;
    div_num = DivW'(num);
    div_den = DivW'(den);
    while (!div_in_ready) @(negedge clk);
    @(negedge clk);
    div_in_valid = 1'b0;
    while (!div_out_valid) @(negedge clk);
    if (div_quot != QuotW'(want)) begin
      $error("divider: %0d / %0d gave %0d, expected %0d", num, den, div_quot, want);
      errors++;
    end
    div_out_ready = ($urandom_range(1, 0) != 0);
    while (!div_out_ready) begin
      @(negedge clk);
      div_out_ready = 1'b1;
    end
    @(negedge clk);
    div_out_ready = 1'b0;
    divisions++;
  endtask

  task automatic check_divider();
    longint unsigned top = 64'(2) ** DivW - 1;
    check_division(0, 1);
    check_division(1, 2);
    check_division(1, 3);
    check_division(5, 5);
    check_division(9, 4);
    check_division(0, 0);
    check_division(top - 1, top);
    check_division(top, top);
    check_division(1, top);
    for (int n = 0; n < 200; n++) begin
      longint unsigned den = {$urandom(), $urandom()} % top + 1;
      longint unsigned num = {$urandom(), $urandom()} % (den + (den >> 3) + 1);
      if (num > top) num = top;
      check_division(num, den);
    end
  endtask

  // case file
  task automatic load_cases(string path);
    int fd;
    int count;
    int code;
    fd = $fopen(path, "r");
    if (fd == 0) $fatal(1, "cannot open %s", path);
    code = $fscanf(fd, "%d", count);
    for (int n = 0; n < count; n++) begin
      job_case job = new();
      int unsigned beats;
      int unsigned peak_count;
      int unsigned paced;
      code = $fscanf(
          fd,
          "%d %d %d %d %d %d %d %d %d",
          job.tag,
          job.cw_count,
          job.thr_frac,
          job.num_angles,
          job.fault,
          job.rank,
          job.gap,
          paced,
          beats
      );
      job.paced = (paced != 0);
      for (int i = 0; i < beats; i++) begin
        longint unsigned value;
        code = $fscanf(fd, "%d", value);
        job.scores.push_back(value);
      end
      code = $fscanf(fd, "%d", peak_count);
      for (int p = 0; p < peak_count; p++) begin
        peak_expect peak = new();
        int interpolated;
        code = $fscanf(
            fd,
            "%d %d %d %d %d %d",
            peak.index,
            peak.score,
            peak.edge_flag,
            peak.offset,
            peak.fine,
            interpolated
        );
        peak.interpolated = (interpolated != 0);
        job.peaks.push_back(peak);
      end
      if (code <= 0) $fatal(1, "case file %s ends early", path);
      jobs.push_back(job);
    end
    $fclose(fd);
  endtask

  // Inputs change and handshakes are sampled on the falling edge, where the ready and
  // valid outputs of the design are settled, to stay clear of races at the rising edge.
  task automatic drive_job(job_case job);
    for (int i = 0; i < job.scores.size(); i++) begin
      int unsigned idle;
      idle = job.paced ? 1 : (job.gap == 0) ? 0 : $urandom_range(job.gap, 0);
      repeat (idle) @(negedge clk);
      paced_now = job.paced;
      score_valid = 1'b1;
      score = ScoreW'(job.scores[i]);
      score_first = (i == 0);
      score_last = (i == job.scores.size() - 1);
      score_job = job.token();
      if (job.paced && !score_ready) begin
        $error("job %0d: score refused at the match engine's rate", job.tag);
        errors++;
      end
      while (!score_ready) @(negedge clk);
      @(negedge clk);
      score_valid = 1'b0;
    end
    last_score_cycle[job.tag] = cycle;
  endtask

  // result back-pressure with long stalls in some phases, and the checker
  always @(negedge clk) begin
    if ((cycle % 2000) == 0) stall_mode = $urandom_range(2, 0);
    if (paced_now) stall_mode = 0;
    unique case (stall_mode)
      0: result_ready = 1'b1;
      1: result_ready = ($urandom_range(3, 0) != 0);
      default: result_ready = ($urandom_range(40, 0) == 0);
    endcase
    if (rst_n && result_valid && result_ready) begin
      job_case job;
      if (!expected.try_get(job)) begin
        $error("result with no job outstanding");
        errors++;
      end else begin
        check_result(job);
      end
    end
  end

  function automatic void check_result(job_case job);
    bit bad = 1'b0;
    if (job.paced && (cycle - last_score_cycle[job.tag] > worst_latency)) begin
      worst_latency = cycle - last_score_cycle[job.tag];
    end
    if (result_job.tag != job.tag) begin
      $error("job %0d: result carries tag %0d", job.tag, result_job.tag);
      bad = 1'b1;
    end
    if (int'(result_count) != job.peaks.size()) begin
      $error("job %0d: %0d peaks, expected %0d", job.tag, result_count, job.peaks.size());
      bad = 1'b1;
    end
    for (int p = 0; p < NumPeaks; p++) begin
      hd_peak_t got = result_peaks[p];
      if (p >= job.peaks.size()) begin
        if (got != '0) begin
          $error("job %0d: unused peak slot %0d is not zero", job.tag, p);
          bad = 1'b1;
        end
      end else begin
        peak_expect want = job.peaks[p];
        // distance from the unrounded offset, in units of 2^-31 step
        longint error_fine = longint'(got.offset) * 65536 - want.fine;
        if (error_fine < 0) error_fine = -error_fine;
        if (want.interpolated) begin
          interpolated++;
          if (error_fine > max_offset_error) max_offset_error = error_fine;
        end
        if (got.index != CodeIdxW'(want.index) || got.score != ScoreW'(want.score) ||
            got.edge_flag != want.edge_flag || int'(got.offset) != want.offset) begin
          $error(
              "job %0d peak %0d: index %0d score %0d edge %0d offset %0d, expected %0d %0d %0d %0d",
              job.tag, p, got.index, got.score, got.edge_flag, int'(got.offset), want.index,
              want.score, want.edge_flag, want.offset);
          bad = 1'b1;
        end
      end
    end
    if (bad) errors++;
    checked++;
  endfunction

  // watchdog
  always @(posedge clk) begin
    if (cycle > WatchdogCycles) begin
      $error("watchdog: %0d of %0d results after %0d cycles", checked, jobs.size(), cycle);
      $fatal(1, "hung");
    end
  end

  initial begin
    string path;
    int unsigned seed;
    if (!$value$plusargs("cases=%s", path)) path = "cases.txt";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    process::self().srandom(seed);
    load_cases(path);
    if (jobs.size() < 4) $fatal(1, "%0d jobs in %s, at least 4 needed", jobs.size(), path);

    clear = 1'b0;
    div_in_valid = 1'b0;
    div_num = '0;
    div_den = '0;
    div_out_ready = 1'b0;
    score_valid = 1'b0;
    score = '0;
    score_first = 1'b0;
    score_last = 1'b0;
    score_job = '0;
    result_ready = 1'b0;
    repeat (5) @(negedge clk);
    rst_n = 1'b1;
    repeat (2) @(negedge clk);

    check_divider();

    foreach (jobs[n]) begin
      // the paced run starts from an idle stage
      if (jobs[n].paced && (n == 0 || !jobs[n-1].paced)) begin
        while (checked < n) @(negedge clk);
      end
      void'(expected.try_put(jobs[n]));
      drive_job(jobs[n]);
    end

    while (checked < jobs.size()) @(negedge clk);
    repeat (20) @(negedge clk);

    // engine clear and reset in the middle of a job, then a job right after each
    for (int kind = 0; kind < 2; kind++) begin
      job_case aborted;
      job_case again;
      aborted = jobs[jobs.size()-1];
      again   = jobs[3];
      for (int i = 0; i < aborted.scores.size() / 2; i++) begin
        score_valid = 1'b1;
        score = ScoreW'(aborted.scores[i]);
        score_first = (i == 0);
        score_last = 1'b0;
        score_job = aborted.token();
        while (!score_ready) @(negedge clk);
        @(negedge clk);
      end
      score_valid = 1'b0;
      if (kind == 0) begin
        clear = 1'b1;
        @(negedge clk);
        clear = 1'b0;
      end else begin
        rst_n = 1'b0;
        repeat (3) @(negedge clk);
        rst_n = 1'b1;
      end
      if (result_valid || !score_ready || stage_mon.busy) begin
        $error("%s left the stage holding work", (kind == 0) ? "clear" : "reset");
        errors++;
      end
      void'(expected.try_put(again));
      drive_job(again);
      while (checked < jobs.size() + kind + 1) @(negedge clk);
    end
    repeat (20) @(negedge clk);
    if (stage_mon.busy) begin
      $error("stage still busy after the last result");
      errors++;
    end
    $display("tb_peak: %0d jobs checked, %0d interpolated peaks, worst offset error %0.4f LSB",
             checked, interpolated, real'(max_offset_error) / 65536.0);
    $display("tb_peak: %0d divisions checked", divisions);
    $display("tb_peak: worst latency from the last score to the result %0d cycles", worst_latency);
    if (worst_latency > LatencyBudget) begin
      $error("latency above the budget of %0d cycles", LatencyBudget);
      errors++;
    end
    if (expected.num() != 0) begin
      $error("%0d jobs expected but never answered", expected.num());
      errors++;
    end
    if (divisions == 0) begin
      $error("no division checked");
      errors++;
    end
    if (errors != 0) $fatal(1, "tb_peak: %0d errors", errors);
    $display("tb_peak: PASS");
    $finish;
  end

endmodule
