module tb_mvdr;
  import hd_pkg::*;

  parameter bit Small = 1'b0;
  localparam hd_cfg_t Cfg = Small ? HdCfgSmall : HdCfgLarge;
  localparam int unsigned NumCh = Cfg.NumCh;
  localparam int unsigned NumAngles = Cfg.NumAngles;
  localparam int unsigned MatchElems = Cfg.MatchElems;
  localparam int unsigned WatchdogCycles = 2_000_000;

  // entry kinds of the case file
  localparam int unsigned EntryNone = 0;
  localparam int unsigned EntryFull = 1;
  localparam int unsigned EntryEmpty = 2;

  class mvdr_case;
    string name;
    int unsigned tag;
    bit weights;
    int unsigned wseq;
    int unsigned fault;
    int unsigned bank;
    bit bank_held;
    int unsigned num_ch;
    int unsigned count;
    int unsigned floor;
    int unsigned entry;
    int uncorr_at;
    bit timed;
    int unsigned peak_index[NumAngles];
    int cw_re[NumAngles][NumCh];
    int cw_im[NumAngles][NumCh];
    int u_re[$];
    int u_im[$];
    int q_re[$];
    int q_im[$];
    int unsigned exp_status;
    int unsigned exp_fault;
    int exp_exp[NumAngles];
    int w_re[NumAngles][NumCh];
    int w_im[NumAngles][NumCh];

    function hd_job_t token();
      hd_job_t job;
      job = '0;
      job.tag = tag;
      job.weights = weights;
      job.wseq = WeightSeqW'(wseq);
      job.fault = 8'(fault);
      job.bank = BankW'(bank);
      job.bank_held = bank_held;
      job.num_ch = NumChW'(num_ch);
      job.num_angles = AngleCountW'(NumAngles);
      job.rank_floor = QrW'(floor);
      job.load_frac = 16'(tag * 37);
      job.ring_idx = 16'(tag);
      return job;
    endfunction

    function hd_peak_t [NumAngles-1:0] peaks();
      hd_peak_t [NumAngles-1:0] list;
      list = '0;
      for (int k = 0; k < NumAngles; k++) begin
        if (k < count) begin
          list[k].index = CodeIdxW'(peak_index[k]);
          list[k].offset = 16'(tag * 5 + k);
          list[k].score = 32'(1000 * (NumAngles - k) + tag);
          list[k].edge_flag = (k == 1);
        end
      end
      return list;
    endfunction

    // a weights token with peaks, a full entry and a diagonal at the floor or above
    function bit fetches();
      return weights && (fault == 0) && (count > 0) && (entry == EntryFull) && (exp_status != 2);
    endfunction
  endclass

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic clear = 1'b0;

  always #1 clk = !clk;

  logic fac_valid;
  logic fac_ready;
  hd_fac_t fac;
  logic result_valid;
  logic result_ready;
  hd_job_t result_job;
  hd_peak_t [NumAngles-1:0] result_peaks;
  logic [AngleCountW-1:0] result_count;
  logic fetch_valid;
  logic fetch_ready;
  hd_fetch_req_t fetch;
  logic fetch_word_valid;
  hd_cplx16_t [MatchElems-1:0] fetch_word;
  logic fetch_word_uncorr;
  logic fetch_word_last;
  logic wres_valid;
  logic wres_ready;
  hd_job_t wres_job;
  hd_peak_t [NumAngles-1:0] wres_peaks;
  logic [AngleCountW-1:0] wres_count;
  hd_weights_t wres_weights;
  logic wuse_dec;
  logic [BankW-1:0] wuse_dec_bank;
  hd_stage_mon_t stage_mon;

  hd_mvdr #(
      .Cfg(Cfg)
  ) dut (
      .clk_i              (clk),
      .rst_ni             (rst_n),
      .clear_i            (clear),
      .fac_valid_i        (fac_valid),
      .fac_ready_o        (fac_ready),
      .fac_i              (fac),
      .result_valid_i     (result_valid),
      .result_ready_o     (result_ready),
      .result_job_i       (result_job),
      .result_peaks_i     (result_peaks),
      .result_count_i     (result_count),
      .fetch_valid_o      (fetch_valid),
      .fetch_ready_i      (fetch_ready),
      .fetch_o            (fetch),
      .fetch_word_valid_i (fetch_word_valid),
      .fetch_word_i       (fetch_word),
      .fetch_word_uncorr_i(fetch_word_uncorr),
      .fetch_word_last_i  (fetch_word_last),
      .wres_valid_o       (wres_valid),
      .wres_ready_i       (wres_ready),
      .wres_job_o         (wres_job),
      .wres_peaks_o       (wres_peaks),
      .wres_count_o       (wres_count),
      .wres_weights_o     (wres_weights),
      .wuse_dec_o         (wuse_dec),
      .wuse_dec_bank_o    (wuse_dec_bank),
      .stage_mon_o        (stage_mon)
  );

  mvdr_case cases[$];
  mvdr_case fetch_queue[$];
  longint unsigned cycle = 0;
  int unsigned errors = 0;
  int unsigned checked = 0;
  int unsigned checked_ok = 0;
  int unsigned seed;
  bit done = 1'b0;
  bit quiet = 1'b0;
  bit fetch_busy = 1'b0;

  // timing of the timed jobs: from the later of the token and the factor's last beat
  longint unsigned token_cycle[int unsigned];
  longint unsigned factor_cycle[int unsigned];
  longint unsigned worst_job = 0;
  longint unsigned best_job = 0;
  longint unsigned job_sum = 0;
  int unsigned timed_jobs = 0;
  longint unsigned last_out = 0;

  always @(posedge clk) cycle <= cycle + 1;

  task automatic fail(mvdr_case item, string what);
    $error("%s (tag %0d): %s", item.name, item.tag, what);
    errors++;
  endtask

  // case file
  task automatic load_cases(string path);
    int fd;
    int count;
    string kind;
    mvdr_case item;
    fd = $fopen(path, "r");
    if (fd == 0) $fatal(1, "cannot open %s", path);
    forever begin
      count = $fscanf(fd, "%s", kind);
      if (count != 1) $fatal(1, "%s ends without its end line", path);
      if (kind == "end") break;
      if (kind != "case") $fatal(1, "%s: case line expected, found %s", path, kind);
      item = new();
      count = $fscanf(
          fd,
          "%s %d %d %d %d %d %d %d %d %d %d %d %d",
          item.name,
          item.weights,
          item.wseq,
          item.fault,
          item.bank,
          item.bank_held,
          item.num_ch,
          item.count,
          item.floor,
          item.entry,
          item.uncorr_at,
          item.timed,
          item.exp_status
      );
      if (count != 13) $fatal(1, "%s: short case line", path);
      item.tag = cases.size();
      count = $fscanf(fd, "%s", kind);
      for (int k = 0; k < NumAngles; k++) count += $fscanf(fd, "%d", item.peak_index[k]);
      if (count != 1 + NumAngles || kind != "p") $fatal(1, "%s: peak line of %s", path, item.name);
      for (int k = 0; k < item.count; k++) begin
        count = $fscanf(fd, "%s", kind);
        for (int n = 0; n < NumCh; n++) begin
          count += $fscanf(fd, "%d %d", item.cw_re[k][n], item.cw_im[k][n]);
        end
        if (count != 1 + 2 * NumCh || kind != "c") $fatal(1, "%s: codeword of %s", path, item.name);
      end
      if (item.entry == EntryFull) begin
        int unsigned entries = item.num_ch * (item.num_ch + 1) / 2;
        count = $fscanf(fd, "%s", kind);
        for (int i = 0; i < entries; i++) begin
          int re;
          int im;
          count += $fscanf(fd, "%d %d", re, im);
          item.u_re.push_back(re);
          item.u_im.push_back(im);
        end
        if (count != 1 + 2 * entries || kind != "u") $fatal(1, "%s: U of %s", path, item.name);
        count = $fscanf(fd, "%s", kind);
        for (int i = 0; i < item.num_ch * item.num_ch; i++) begin
          int re;
          int im;
          count += $fscanf(fd, "%d %d", re, im);
          item.q_re.push_back(re);
          item.q_im.push_back(im);
        end
        if (count != 1 + 2 * item.num_ch * item.num_ch || kind != "q") begin
          $fatal(1, "%s: Q^H of %s", path, item.name);
        end
      end
      if (item.exp_status == 1) begin
        for (int k = 0; k < item.count; k++) begin
          count = $fscanf(fd, "%s %d", kind, item.exp_exp[k]);
          for (int n = 0; n < item.num_ch; n++) begin
            count += $fscanf(fd, "%d %d", item.w_re[k][n], item.w_im[k][n]);
          end
          if (count != 2 + 2 * item.num_ch || kind != "w") begin
            $fatal(1, "%s: weights of %s", path, item.name);
          end
        end
      end
      item.exp_fault = item.fault;
      if (item.fetches() && item.uncorr_at >= 0) item.exp_fault = FaultEccUncorr;
      cases.push_back(item);
    end
    $fclose(fd);
  endtask

  // result tokens from hd_peak, driven at the falling edge
  task automatic idle_result();
    result_valid = 1'b0;
    result_job   = '0;
    result_peaks = '0;
    result_count = '0;
  endtask

  task automatic send_result(mvdr_case item);
    @(negedge clk);
    result_valid = 1'b1;
    result_job   = item.token();
    result_peaks = item.peaks();
    result_count = AngleCountW'(item.count);
    while (!result_ready) @(negedge clk);
    @(posedge clk);
    token_cycle[item.tag] = cycle;
  endtask

  task automatic drive_results();
    foreach (cases[c]) begin
      mvdr_case item = cases[c];
      if (!item.timed && !quiet && $urandom_range(2) == 0) begin
        @(negedge clk);
        idle_result();
        repeat ($urandom_range(1, 60)) @(posedge clk);
      end
      send_result(item);
    end
    @(negedge clk);
    idle_result();
  endtask

  // factor entries from hd_qr, each factor's entries in a random order, driven at the falling edge
  task automatic idle_fac();
    fac_valid = 1'b0;
    fac = '0;
  endtask

  task automatic send_fac(hd_fac_t beat);
    @(negedge clk);
    fac_valid = 1'b1;
    fac = beat;
    while (!fac_ready) @(negedge clk);
    @(posedge clk);
  endtask

  task automatic send_factor(mvdr_case item);
    hd_fac_t beats[$];
    if (item.entry == EntryEmpty) begin
      hd_fac_t beat = '0;
      beat.seq   = WeightSeqW'(item.wseq);
      beat.empty = 1'b1;
      beats.push_back(beat);
    end else begin
      int unsigned index = 0;
      for (int k = 0; k < item.num_ch; k++) begin
        for (int j = k; j < item.num_ch; j++) begin
          hd_fac_t beat = '0;
          beat.seq = WeightSeqW'(item.wseq);
          beat.row = ChIdxW'(k);
          beat.col = ChIdxW'(j);
          beat.value.re = QrW'(item.u_re[index]);
          beat.value.im = QrW'(item.u_im[index]);
          beats.push_back(beat);
          index++;
        end
      end
      for (int k = 0; k < item.num_ch; k++) begin
        for (int n = 0; n < item.num_ch; n++) begin
          hd_fac_t beat = '0;
          beat.seq = WeightSeqW'(item.wseq);
          beat.qh = 1'b1;
          beat.row = ChIdxW'(k);
          beat.col = ChIdxW'(n);
          beat.value.re = QrW'(item.q_re[k*item.num_ch+n]);
          beat.value.im = QrW'(item.q_im[k*item.num_ch+n]);
          beats.push_back(beat);
        end
      end
      beats.shuffle();
    end
    beats[beats.size()-1].last = 1'b1;
    foreach (beats[b]) begin
      if (!item.timed && !quiet && $urandom_range(15) == 0) begin
        @(negedge clk);
        idle_fac();
        repeat ($urandom_range(1, 30)) @(posedge clk);
      end
      send_fac(beats[b]);
    end
    factor_cycle[item.tag] = cycle;
  endtask

  task automatic drive_factors();
    foreach (cases[c]) begin
      if (cases[c].weights && cases[c].entry != EntryNone) send_factor(cases[c]);
    end
    @(negedge clk);
    idle_fac();
  endtask

  // hd_match side of the fetch, driven at the falling edge
  task automatic serve_fetches();
    fetch_ready = 1'b0;
    fetch_word_valid = 1'b0;
    fetch_word = '0;
    fetch_word_uncorr = 1'b0;
    fetch_word_last = 1'b0;
    forever begin
      mvdr_case item;
      int unsigned words;
      int unsigned total;
      @(negedge clk);
      if (!fetch_valid) continue;
      if (fetch_queue.size() == 0) begin
        $error("fetch request with no fetch expected");
        errors++;
        continue;
      end
      item  = fetch_queue.pop_front();
      words = (item.num_ch + MatchElems - 1) / MatchElems;
      if (fetch.bank != BankW'(item.bank) || fetch.count != AngleCountW'(item.count) ||
          fetch.words != FetchWordsW'(words)) begin
        fail(item, $sformatf(
             "fetch of bank %0d, %0d codewords of %0d words", fetch.bank, fetch.count, fetch.words
             ));
      end
      for (int k = 0; k < item.count; k++) begin
        if (fetch.index[k] != CodeIdxW'(item.peak_index[k])) begin
          fail(item, $sformatf("fetch index %0d is %0d", k, fetch.index[k]));
        end
      end
      if (!item.timed && !quiet) repeat ($urandom_range(0, 200)) @(negedge clk);
      fetch_ready = 1'b1;
      @(negedge clk);
      fetch_ready = 1'b0;
      if (!item.timed && !quiet) repeat ($urandom_range(0, 20)) @(negedge clk);
      total = item.count * words;
      fetch_busy = 1'b1;
      for (int i = 0; i < total; i++) begin
        int unsigned cw = i / words;
        int unsigned w = i % words;
        for (int e = 0; e < MatchElems; e++) begin
          fetch_word[e].re = 16'(item.cw_re[cw][w*MatchElems+e]);
          fetch_word[e].im = 16'(item.cw_im[cw][w*MatchElems+e]);
        end
        fetch_word_valid  = 1'b1;
        fetch_word_uncorr = (i == item.uncorr_at);
        fetch_word_last   = (i == total - 1);
        @(negedge clk);
        fetch_word_valid  = 1'b0;
        fetch_word_uncorr = 1'b0;
        fetch_word_last   = 1'b0;
        if (!item.timed && !quiet && $urandom_range(3) == 0) begin
          repeat ($urandom_range(1, 4)) @(negedge clk);
        end
      end
      fetch_busy = 1'b0;
    end
  endtask

  // output side, random ready except in the timed section
  initial begin
    wres_ready = 1'b0;
    wait (rst_n);
    forever begin
      @(posedge clk);
      if (quiet) wres_ready <= 1'b1;
      else if ($urandom_range(40) == 0) begin
        wres_ready <= 1'b0;
        repeat ($urandom_range(20, 300)) @(posedge clk);
      end else begin
        wres_ready <= ($urandom_range(3) != 0);
      end
    end
  end

  // bank count releases, checked against the tokens taken and the results seen
  int unsigned dec_seen [4];
  int unsigned dec_taken[4];
  int unsigned dec_done [4];

  always @(negedge clk) begin
    if (rst_n && wuse_dec) dec_seen[wuse_dec_bank]++;
  end

  // factor entries taken while a job computes, so the second half fills beside the first
  int unsigned overlap_beats = 0;

  always @(negedge clk) begin
    if (rst_n && fac_valid && fac_ready && dut.u_solve.busy_o) overlap_beats++;
  end

  always @(negedge clk) begin
    if (rst_n && result_valid && result_ready && result_job.weights && result_job.bank_held) begin
      dec_taken[result_job.bank]++;
    end
  end

  always @(negedge clk) begin
    if (rst_n) begin
      for (int b = 0; b < 4; b++) begin
        if (dec_seen[b] > dec_taken[b]) begin
          $error("bank %0d released %0d times for %0d weights tokens taken", b, dec_seen[b],
                 dec_taken[b]);
          errors++;
          dec_taken[b] = dec_seen[b];
        end
      end
    end
  end

  always @(negedge clk) begin
    if (rst_n && $isunknown(
            {fac_ready, result_ready, fetch_valid, wres_valid, wuse_dec, stage_mon}
        )) begin
      $error("unknown value on a control output");
      errors++;
    end
    if (rst_n && fetch_valid && $isunknown(fetch)) begin
      $error("unknown fetch request");
      errors++;
    end
    if (rst_n && wres_valid && $isunknown(
            {wres_job, wres_peaks, wres_count, wres_weights, wuse_dec_bank}
        )) begin
      $error("unknown value on the result");
      errors++;
    end
  end

  // results in token order
  task automatic check_results();
    foreach (cases[c]) begin
      mvdr_case item = cases[c];
      longint unsigned seen_valid;
      @(negedge clk);
      while (!wres_valid) @(negedge clk);
      seen_valid = cycle;
      while (!wres_ready) @(negedge clk);
      check_result(item);
      // timed jobs behind a timed job, so that no earlier hold is counted
      if (c > 0 && cases[c-1].timed && item.timed && item.fetches() && item.uncorr_at < 0) begin
        longint unsigned start = token_cycle[item.tag];
        longint unsigned spent;
        if (factor_cycle.exists(item.tag) && factor_cycle[item.tag] > start) begin
          start = factor_cycle[item.tag];
        end
        if (last_out > start) start = last_out;
        spent = seen_valid - start;
        if (timed_jobs == 0 || spent > worst_job) worst_job = spent;
        if (timed_jobs == 0 || spent < best_job) best_job = spent;
        job_sum += spent;
        timed_jobs++;
      end
      // the release comes before the result
      if (item.weights && item.bank_held) begin
        dec_done[item.bank]++;
        // a release in the result's own cycle may not be counted yet
        if (dec_seen[item.bank] + 32'(wuse_dec && (wuse_dec_bank == BankW'(item.bank))) <
            dec_done[item.bank]) begin
          fail(item, $sformatf(
               "result before its bank count release (%0d of %0d)",
               dec_seen[item.bank],
               dec_done[item.bank]
               ));
        end
      end
      last_out = cycle;
      checked++;
    end
  endtask

  task automatic check_result(mvdr_case item);
    hd_job_t job;
    hd_peak_t [NumAngles-1:0] peaks;
    int unsigned count;
    int unsigned status;
    job = item.token();
    job.fault = 8'(item.exp_fault);
    peaks = item.peaks();
    count = item.count;
    if (item.fetches() && item.uncorr_at >= 0) begin
      peaks = '0;
      count = 0;
    end
    if (wres_job != job) begin
      fail(item, $sformatf(
           "token tag %0d fault %02x, expected tag %0d fault %02x",
           wres_job.tag,
           wres_job.fault,
           job.tag,
           job.fault
           ));
    end
    if (wres_peaks != peaks || wres_count != AngleCountW'(count)) begin
      fail(item, $sformatf("peaks changed, count %0d expected %0d", wres_count, count));
    end
    status = (item.exp_fault == FaultEccUncorr) ? 0 : item.exp_status;
    if (32'(wres_weights.status) != status) begin
      fail(item, $sformatf("weight status %0d, expected %0d", wres_weights.status, status));
    end
    for (int k = 0; k < WeightsMaxAngles; k++) begin
      bit written;
      written = (item.exp_status == 1) && (item.exp_fault == 0) && (k < item.count);
      if (wres_weights.exponent[k] != (written ? WeightExpW'(item.exp_exp[k]) : '0)) begin
        fail(item, $sformatf(
             "angle %0d exponent %0d, expected %0d",
             k,
             int'($signed(
                 wres_weights.exponent[k]
             )),
             written ? item.exp_exp[k] : 0
             ));
      end
      for (int n = 0; n < WeightsMaxCh; n++) begin
        hd_cplx16_t expected;
        expected = '0;
        if (written && n < item.num_ch) begin
          expected.re = 16'(item.w_re[k][n]);
          expected.im = 16'(item.w_im[k][n]);
        end
        if (wres_weights.weight[k][n] != expected) begin
          fail(item, $sformatf(
               "angle %0d weight %0d is (%0d, %0d), expected (%0d, %0d)",
               k,
               n,
               int'(wres_weights.weight[k][n].re),
               int'(wres_weights.weight[k][n].im),
               int'(expected.re),
               int'(expected.im)
               ));
        end
      end
    end
    if (item.exp_status == 1 && item.exp_fault == 0) checked_ok++;
  endtask

  // engine clear at a random point of a job after its fetch, then the same job again in full
  task automatic clear_mid_job();
    mvdr_case item;
    foreach (cases[c]) begin
      if (cases[c].fetches() && cases[c].uncorr_at < 0 && cases[c].num_ch == NumCh) begin
        item = cases[c];
        break;
      end
    end
    quiet = 1'b1;
    fetch_queue.push_back(item);
    fetch_queue.push_back(item);
    fork
      begin
        send_factor(item);
        @(negedge clk);
        idle_fac();
      end
      begin
        send_result(item);
        @(negedge clk);
        idle_result();
      end
    join
    while (fetch_queue.size() != 1 || fetch_busy) @(posedge clk);
    repeat ($urandom_range(1, 300)) @(posedge clk);
    clear <= 1'b1;
    @(posedge clk);
    clear <= 1'b0;
    @(negedge clk);
    if (stage_mon.busy || wres_valid || fetch_valid || !fac_ready || !result_ready) begin
      fail(item, "unit not idle after the engine clear");
    end
    fork
      begin
        send_factor(item);
        @(negedge clk);
        idle_fac();
      end
      begin
        send_result(item);
        @(negedge clk);
        idle_result();
      end
    join
    @(negedge clk);
    while (!wres_valid) @(negedge clk);
    check_result(item);
    $display("tb_mvdr: job %s cleared in flight and repeated", item.name);
  endtask

  initial begin
    string path;
    if (!$value$plusargs("cases=%s", path)) $fatal(1, "no +cases file");
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    load_cases(path);
    foreach (cases[c]) if (cases[c].fetches()) fetch_queue.push_back(cases[c]);
    idle_result();
    idle_fac();
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    repeat (2) @(posedge clk);
    fork
      drive_results();
      drive_factors();
      check_results();
      serve_fetches();
      begin
        // the timed cases run with no back-pressure and no delay anywhere
        foreach (cases[c]) begin
          wait (checked == c);
          quiet = cases[c].timed;
        end
      end
    join_any
    wait (checked == cases.size());
    clear_mid_job();
    repeat (20) @(posedge clk);
    for (int b = 0; b < 4; b++) begin
      if (dec_seen[b] != dec_taken[b]) begin
        $error("bank %0d: %0d count releases for %0d weights tokens with the bank held", b,
               dec_seen[b], dec_taken[b]);
        errors++;
      end
    end
    if (stage_mon.busy || fetch_queue.size() != 0) begin
      $error("unit still busy or %0d fetches not made at the end", fetch_queue.size());
      errors++;
    end
    if (overlap_beats == 0) begin
      $error("no factor entry taken while a job computed");
      errors++;
    end
    if (timed_jobs == 0 || checked_ok == 0) begin
      $error("no timed job or no weights checked");
      errors++;
    end else begin
      $display("tb_mvdr: %0d cycles per job from its factor and token (best %0d, mean %0d)",
               worst_job, best_job, job_sum / timed_jobs);
      $display("tb_mvdr: N = %0d, %0d angles, %0d MACs", NumCh, NumAngles, Cfg.MvdrMacs);
    end
    $display(
        "tb_mvdr: %0d results checked, %0d with weights, %0d factor entries taken during a job",
        checked, checked_ok, overlap_beats);
    if (errors == 0) $display("tb_mvdr: PASS");
    else $display("tb_mvdr: FAIL with %0d errors", errors);
    done = 1'b1;
    $finish;
  end

  initial begin
    wait (rst_n);
    while (!done && cycle < WatchdogCycles) @(posedge clk);
    if (!done) begin
      $display("tb_mvdr: FAIL, watchdog at cycle %0d with %0d results checked", cycle, checked);
      $fatal(1, "watchdog");
    end
  end

  final begin
    if (errors != 0) $fatal(1, "%0d errors", errors);
  end

endmodule
