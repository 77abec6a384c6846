module tb_match;
  import hd_pkg::*;

  parameter bit Small = 1'b0;
  parameter int unsigned ReadLatency = CbReadLatency;
  localparam hd_cfg_t Cfg = Small ? HdCfgSmall : HdCfgLarge;
  localparam int unsigned WordsPerCw = Cfg.NumCh / Cfg.MatchElems;
  localparam int unsigned BankWords = Cfg.BankCodewords * WordsPerCw;
  localparam int unsigned BankAddrW = $clog2(BankWords);
  localparam int unsigned WatchdogCycles = 200_000;
  localparam int unsigned Lanes = Cfg.AxiDataW / 32;
  localparam int unsigned LaneCheckW = 7;
  localparam int unsigned DecLatency = 2;

  class job_case;
    int unsigned tag;
    int unsigned num_ch;
    int unsigned num_basis;
    int unsigned cw_count;
    int unsigned bank;
    int unsigned fault;
    int unsigned bank_held;
    bit weights;
    int ecc_read;
    int unsigned phase;
    int unsigned beats;
    int unsigned expected_fault;
    hd_cplx_qh_t [Cfg.NumCh-1:0] rows[$];
    bit row_valid[$];
    longint unsigned scores[$];

    function hd_job_t token();
      hd_job_t job;
      job = '0;
      job.tag = tag;
      job.num_ch = 5'(num_ch);
      job.num_basis = 4'(num_basis);
      job.cw_count = 9'(cw_count);
      job.bank = 2'(bank);
      job.fault = 8'(fault);
      job.bank_held = bank_held[0];
      job.weights = weights;
      return job;
    endfunction

    function int unsigned reads();
      if (fault != 0) return 0;
      return cw_count * ((num_ch + Cfg.MatchElems - 1) / Cfg.MatchElems);
    endfunction
  endclass

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic clear;

  logic qh_valid;
  logic qh_ready;
  hd_job_t qh_job;
  hd_cplx_qh_t [Cfg.NumCh-1:0] qh_row;
  logic [QrW-1:0] qh_rdiag;
  logic qh_row_valid;
  logic qh_first;
  logic qh_last;

  logic cb_rd_en;
  logic [1:0] cb_rd_bank;
  logic [BankAddrW-1:0] cb_rd_addr;
  logic [Cfg.AxiDataW-1:0] cb_rd_data;
  logic cb_rd_uncorr;

  logic score_valid;
  logic score_ready;
  hd_job_t score_job;
  logic [ScoreW-1:0] score;
  logic score_first;
  logic score_last;

  logic fetch_valid = 1'b0;
  logic fetch_ready;
  hd_fetch_req_t fetch_req = '0;
  logic fetch_word_valid;
  hd_cplx16_t [Cfg.MatchElems-1:0] fetch_word;
  logic fetch_word_uncorr;
  logic fetch_word_last;

  logic credit_return;
  logic use_dec;
  logic [1:0] use_dec_bank;
  hd_stage_mon_t stage_mon;

  always #1 clk = !clk;

  hd_match #(
    .Cfg        (Cfg),
    .ReadLatency(ReadLatency)
  ) u_dut (
    .clk_i          (clk),
    .rst_ni         (rst_n),
    .clear_i        (clear),
    .qh_valid_i     (qh_valid),
    .qh_ready_o     (qh_ready),
    .qh_job_i       (qh_job),
    .qh_row_i       (qh_row),
    .qh_rdiag_i     (qh_rdiag),
    .qh_row_valid_i (qh_row_valid),
    .qh_first_i     (qh_first),
    .qh_last_i      (qh_last),
    .cb_rd_en_o     (cb_rd_en),
    .cb_rd_bank_o   (cb_rd_bank),
    .cb_rd_addr_o   (cb_rd_addr),
    .cb_rd_data_i   (cb_rd_data),
    .cb_rd_uncorr_i (cb_rd_uncorr),
    .fetch_valid_i (fetch_valid),
    .fetch_ready_o (fetch_ready),
    .fetch_i (fetch_req),
    .fetch_word_valid_o (fetch_word_valid),
    .fetch_word_o (fetch_word),
    .fetch_word_uncorr_o (fetch_word_uncorr),
    .fetch_word_last_o (fetch_word_last),
    .score_valid_o  (score_valid),
    .score_ready_i  (score_ready),
    .score_job_o    (score_job),
    .score_o        (score),
    .score_first_o  (score_first),
    .score_last_o   (score_last),
    .credit_return_o(credit_return),
    .use_dec_o      (use_dec),
    .use_dec_bank_o (use_dec_bank),
    .stage_mon_o    (stage_mon)
  );

  job_case jobs[$];
  mailbox #(job_case) expected = new();
  logic [Cfg.AxiDataW-1:0] cb_mem[Cfg.NumBanks * BankWords];
  int unsigned errors = 0;
  int unsigned jobs_done = 0;
  int unsigned beat_index = 0;
  int unsigned credits = 0;
  int unsigned releases = 0;
  int unsigned expected_releases = 0;
  int unsigned current_phase = 0;
  int unsigned phase_reads = 0;
  int unsigned release_banks[$];
  longint unsigned cycle = 0;

  always @(posedge clk) cycle <= cycle + 1;

  // case files
  task automatic load_cases(string dir);
    int fd;
    int count;
    int width;
    int code;
    $readmemh({dir, "/codebook.hex"}, cb_mem);
    fd = $fopen({dir, "/jobs.txt"}, "r");
    if (fd == 0) $fatal(1, "cannot open %s/jobs.txt", dir);
    code = $fscanf(fd, "%d %d", count, width);
    if (code != 2 || width != QhW)
      $fatal(1, "cases are for Q^H parts of %0d bits, not %0d", width, QhW);
    for (int n = 0; n < count; n++) begin
      job_case job = new();
      code = $fscanf(
          fd,
          "%d %d %d %d %d %d %d %d %d %d %d",
          job.tag,
          job.num_ch,
          job.num_basis,
          job.cw_count,
          job.bank,
          job.fault,
          job.bank_held,
          job.ecc_read,
          job.phase,
          job.beats,
          job.expected_fault
      );
      for (int r = 0; r < job.beats; r++) begin
        hd_cplx_qh_t [Cfg.NumCh-1:0] row;
        int valid;
        for (int c = 0; c < Cfg.NumCh; c++) begin
          int re;
          int im;
          code = $fscanf(fd, "%d %d", re, im);
          row[c].re = QhW'(re);
          row[c].im = QhW'(im);
        end
        code = $fscanf(fd, "%d", valid);
        job.rows.push_back(row);
        job.row_valid.push_back(valid != 0);
      end
      for (int c = 0; c < ((job.fault != 0) ? 1 : job.cw_count); c++) begin
        longint unsigned value;
        code = $fscanf(fd, "%d", value);
        job.scores.push_back(value);
      end
      if (code <= 0) $fatal(1, "jobs file ends early");
      // every fourth job carries weights, whose bank count another unit drops
      job.weights = (job.tag % 4 == 3);
      if (job.bank_held != 0 && !job.weights) expected_releases++;
      jobs.push_back(job);
    end
    $fclose(fd);
  endtask

  // codebook RAM model, data ReadLatency cycles after the request
  localparam int unsigned LastDelay = ReadLatency - 1;

  logic [LastDelay:1] rd_en_q;
  logic [LastDelay:1][1:0] rd_bank_q;
  logic [LastDelay:1][BankAddrW-1:0] rd_addr_q;
  logic [LastDelay:1] rd_uncorr_q;
  int unsigned read_count = 0;
  int unsigned ecc_read_at = '1;

  // Every word also passes the SECDED encoder, the test's bit flips and the decoder, so that
  // fetched words see the bank's correction.
  localparam int unsigned PreDecode = ReadLatency - DecLatency;
  localparam int unsigned RawW = Cfg.AxiDataW + Lanes * LaneCheckW;

  logic [Cfg.AxiDataW-1:0] enc_data;
  logic [Lanes*LaneCheckW-1:0] enc_check;
  logic [Cfg.AxiDataW-1:0] flip_mask;
  logic [Cfg.AxiDataW-1:0] dec_data;
  logic [Lanes-1:0] dec_uncorr;
  logic [Lanes-1:0] dec_valid;
  logic [Lanes-1:0] dec_corr;
  logic [RawW-1:0] raw_stage[PreDecode+1];
  logic raw_valid[PreDecode+1];
  int unsigned fetch_reads = 0;
  int unsigned flip_plan[int unsigned];
  int unsigned corrected_words = 0;

  assign enc_data = cb_mem[int'(cb_rd_bank)*BankWords+int'(cb_rd_addr)];

  always_comb begin
    flip_mask = '0;
    if (cb_rd_en && u_dut.fetch_go && flip_plan.exists(fetch_reads)) begin
      flip_mask[3] = 1'b1;
      if (flip_plan[fetch_reads] > 1) flip_mask[17] = 1'b1;
    end
  end

  for (genvar e = 0; e < Lanes; e++) begin : g_codec
    hd_secded_enc u_enc (
      .data_i (enc_data[32*e+:32]),
      .check_o(enc_check[LaneCheckW*e+:LaneCheckW])
    );

    hd_secded_dec u_dec (
      .clk_i   (clk),
      .rst_ni  (rst_n),
      .clear_i (1'b0),
      .valid_i (raw_valid[PreDecode]),
      .data_i  (raw_stage[PreDecode][32*e+:32]),
      .check_i (raw_stage[PreDecode][Cfg.AxiDataW+LaneCheckW*e+:LaneCheckW]),
      .valid_o (dec_valid[e]),
      .data_o  (dec_data[32*e+:32]),
      .corr_o  (dec_corr[e]),
      .uncorr_o(dec_uncorr[e])
    );
  end

  always_comb begin
    raw_stage[0] = {enc_check, enc_data ^ flip_mask};
    raw_valid[0] = cb_rd_en;
  end

  for (genvar d = 1; d <= PreDecode; d++) begin : g_raw
    always @(posedge clk) begin
      raw_stage[d] <= raw_stage[d-1];
      raw_valid[d] <= raw_valid[d-1];
    end
  end

  always @(posedge clk) begin
    if (cb_rd_en && u_dut.fetch_go) fetch_reads <= fetch_reads + 1;
    if (|dec_corr) corrected_words++;
  end

  always @(posedge clk) begin
    rd_en_q[1] <= cb_rd_en;
    rd_bank_q[1] <= cb_rd_bank;
    rd_addr_q[1] <= cb_rd_addr;
    rd_uncorr_q[1] <= cb_rd_en && !u_dut.fetch_go && (read_count == ecc_read_at);
    for (int d = 2; d <= LastDelay; d++) begin
      rd_en_q[d] <= rd_en_q[d-1];
      rd_bank_q[d] <= rd_bank_q[d-1];
      rd_addr_q[d] <= rd_addr_q[d-1];
      rd_uncorr_q[d] <= rd_uncorr_q[d-1];
    end
    if (cb_rd_en && !u_dut.fetch_go) read_count <= read_count + 1;
  end

  always_comb begin
    cb_rd_data   = dec_data;
    cb_rd_uncorr = (rd_en_q[LastDelay] && rd_uncorr_q[LastDelay]) || (|dec_uncorr);
  end

  // Every codeword a job names is read once, in order and from its bank, also after an
  // uncorrectable word, and a job that arrives poisoned reads none.
  int unsigned read_jobs[$];
  int unsigned read_word = 0;
  bit read_check = 1'b0;

  always @(posedge clk) begin
    if (rst_n && read_check && cb_rd_en && !u_dut.fetch_go) begin
      if (read_jobs.size() == 0) begin
        $error("codebook read with every job read in full");
        errors++;
      end else begin
        job_case job;
        int unsigned words;
        int unsigned addr;
        job = jobs[read_jobs[0]];
        words = (job.num_ch + Cfg.MatchElems - 1) / Cfg.MatchElems;
        addr = (read_word / words) * WordsPerCw + read_word % words;
        if (int'(cb_rd_bank) != job.bank || int'(cb_rd_addr) != addr) begin
          $error("job %0d read %0d: bank %0d word %0d, expected bank %0d word %0d", job.tag,
                 read_word, cb_rd_bank, cb_rd_addr, job.bank, addr);
          errors++;
        end
        read_word++;
        if (read_word == job.reads()) begin
          void'(read_jobs.pop_front());
          read_word = 0;
        end
      end
    end
  end

  // Q^H rows, sent ahead of the engine as the ping-pong buffer allows
  task automatic send_rows(job_case job);
    for (int r = 0; r < job.beats; r++) begin
      if (job.phase == 2) repeat ($urandom_range(3, 0)) @(negedge clk);
      qh_valid = 1'b1;
      qh_job = job.token();
      qh_row = job.rows[r];
      qh_rdiag = '0;
      qh_row_valid = job.row_valid[r];
      qh_first = (r == 0);
      qh_last = (r == job.beats - 1);
      while (!qh_ready) @(negedge clk);
      @(negedge clk);
      qh_valid = 1'b0;
    end
  endtask

  // score back-pressure outside the throughput phase, and the checker
  always @(negedge clk) begin
    score_ready = (current_phase == 0) || ($urandom_range(3, 0) != 0);
    if (rst_n && score_valid && score_ready) check_beat();
    if (rst_n && credit_return) credits++;
    if (rst_n && use_dec) begin
      int unsigned bank;
      releases++;
      if (release_banks.size() == 0) begin
        $error("use_dec with no held bank outstanding");
        errors++;
      end else begin
        bank = release_banks.pop_front();
        if (use_dec_bank != 2'(bank)) begin
          $error("use_dec for bank %0d, expected %0d", use_dec_bank, bank);
          errors++;
        end
      end
    end
  end

  job_case active;

  function automatic void check_beat();
    if (active == null) begin
      if (!expected.try_get(active)) begin
        $error("score with no job outstanding");
        errors++;
        return;
      end
      beat_index = 0;
    end
    if (score_job.tag != active.tag) begin
      $error("job %0d: beat carries tag %0d", active.tag, score_job.tag);
      errors++;
    end
    if (beat_index >= active.scores.size()) begin
      $error("job %0d: extra score beat", active.tag);
      errors++;
    end else begin
      if (score != ScoreW'(active.scores[beat_index])) begin
        $error("job %0d codeword %0d: score %0d, expected %0d", active.tag, beat_index, score,
               active.scores[beat_index]);
        errors++;
      end
      if (score_first != (beat_index == 0) ||
          score_last != (beat_index == active.scores.size() - 1)) begin
        $error("job %0d codeword %0d: first %0b last %0b", active.tag, beat_index, score_first,
               score_last);
        errors++;
      end
    end
    if (score_last) begin
      if (int'(score_job.fault) != active.expected_fault) begin
        $error("job %0d: fault %02x, expected %02x", active.tag, score_job.fault,
               active.expected_fault);
        errors++;
      end
      if (active.bank_held != 0 && !active.weights) release_banks.push_back(active.bank);
      active = null;
      jobs_done++;
    end else begin
      beat_index++;
    end
  endfunction

  // fetched words against the codebook
  typedef struct {
    int unsigned bank;
    int unsigned addr;
    bit uncorr;
    bit last;
  } fetch_word_t;

  fetch_word_t fetch_expected[$];
  int unsigned fetch_words_seen = 0;
  int unsigned fetch_uncorr_seen = 0;
  longint unsigned fetch_first_read = 0;
  longint unsigned fetch_last_read = 0;
  int unsigned fetch_pass_reads = 0;

  always @(posedge clk) begin
    if (rst_n && cb_rd_en && u_dut.fetch_go) begin
      if (fetch_first_read == 0) begin
        fetch_first_read = cycle;
        fetch_pass_reads = read_count;
      end
      fetch_last_read = cycle;
    end
  end

  always @(negedge clk) begin
    if (rst_n && fetch_word_valid) begin
      if (fetch_expected.size() == 0) begin
        $error("fetched word with none outstanding");
        errors++;
      end else begin
        fetch_word_t w;
        logic [Cfg.AxiDataW-1:0] word;
        w = fetch_expected.pop_front();
        word = cb_mem[w.bank*BankWords+w.addr];
        if (fetch_word_uncorr !== w.uncorr || fetch_word_last !== w.last) begin
          $error("fetch bank %0d word %0d: uncorr %b last %b, expected %b %b", w.bank, w.addr,
                 fetch_word_uncorr, fetch_word_last, w.uncorr, w.last);
          errors++;
        end
        if (!w.uncorr && (fetch_word !== word[Cfg.MatchElems*32-1:0])) begin
          $error("fetch bank %0d word %0d: data %h, expected %h", w.bank, w.addr, fetch_word,
                 word[Cfg.MatchElems*32-1:0]);
          errors++;
        end
        fetch_uncorr_seen += int'(fetch_word_uncorr);
        fetch_words_seen++;
      end
    end
  end

  // one fetch request, with one or two flipped bits in one of its words
  task automatic fetch(int unsigned bank, int unsigned count, int unsigned words,
                       int flip_word, int unsigned flip_bits);
    hd_fetch_req_t req;
    req = '0;
    req.bank = BankW'(bank);
    req.count = AngleCountW'(count);
    req.words = FetchWordsW'(words);
    for (int k = 0; k < count; k++) begin
      int unsigned index;
      index = $urandom_range(Cfg.BankCodewords - 1, 0);
      req.index[k] = CodeIdxW'(index);
      for (int w = 0; w < words; w++) begin
        fetch_word_t item;
        item.bank = bank;
        item.addr = index * WordsPerCw + w;
        item.uncorr = (flip_word == k * words + w) && (flip_bits > 1);
        item.last = (k == count - 1) && (w == words - 1);
        if (flip_word == k * words + w) flip_plan[fetch_reads+k*words+w] = flip_bits;
        fetch_expected.push_back(item);
      end
    end
    fetch_first_read = 0;
    fetch_req = req;
    fetch_valid = 1'b1;
    while (!fetch_ready) @(negedge clk);
    @(negedge clk);
    fetch_valid = 1'b0;
  endtask

  function automatic int unsigned fetch_words_of(int unsigned count, int unsigned words);
    return count * words;
  endfunction

  // watchdog
  always @(posedge clk) begin
    if (cycle > WatchdogCycles) $fatal(1, "watchdog: %0d of %0d jobs", jobs_done, jobs.size());
  end

  initial begin
    string dir;
    int unsigned seed;
    int unsigned reads_before;
    if (!$value$plusargs("cases=%s", dir)) dir = ".";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    process::self().srandom(seed);
    load_cases(dir);
    if (jobs.size() < 2) $fatal(1, "%0d jobs in %s/jobs.txt, at least 2 needed", jobs.size(), dir);

    // the injected uncorrectable word
    reads_before = 0;
    foreach (jobs[n]) begin
      if (jobs[n].ecc_read >= 0) ecc_read_at = reads_before + jobs[n].ecc_read;
      reads_before += jobs[n].reads();
    end

    clear = 1'b0;
    qh_valid = 1'b0;
    qh_job = '0;
    qh_row = '0;
    qh_rdiag = '0;
    qh_row_valid = 1'b0;
    qh_first = 1'b0;
    qh_last = 1'b0;
    repeat (5) @(negedge clk);
    rst_n = 1'b1;
    repeat (2) @(negedge clk);

    foreach (jobs[n]) if (jobs[n].phase == 0) phase_reads += jobs[n].reads();
    foreach (jobs[n]) if (jobs[n].reads() > 0) read_jobs.push_back(n);
    read_check = 1'b1;

    foreach (jobs[n]) begin
      current_phase = jobs[n].phase;
      void'(expected.try_put(jobs[n]));
      send_rows(jobs[n]);
    end

    while (jobs_done < jobs.size()) @(negedge clk);
    repeat (30) @(negedge clk);
    read_check = 1'b0;
    if (read_jobs.size() != 0 || read_count != reads_before) begin
      $error("%0d reads for %0d codebook words named, %0d jobs not read in full", read_count,
             reads_before, read_jobs.size());
      errors++;
    end

    if (credits != jobs.size()) begin
      $error("%0d credits returned for %0d jobs", credits, jobs.size());
      errors++;
    end
    if (releases != expected_releases) begin
      $error("%0d bank releases, expected %0d", releases, expected_releases);
      errors++;
    end
    if (stage_mon.busy) begin
      $error("stage still busy after the last score");
      errors++;
    end

    // fetches between passes on an idle engine, one word corrected, one uncorrectable
    fetch(0, Cfg.NumAngles, WordsPerCw, 1, 1);
    wait (fetch_expected.size() == 0);
    repeat (10) @(negedge clk);
    if (fetch_last_read - fetch_first_read + 1 != Cfg.NumAngles * WordsPerCw ||
        corrected_words == 0) begin
      $error("idle fetch: %0d cycles for %0d words, %0d words corrected",
             fetch_last_read - fetch_first_read + 1, Cfg.NumAngles * WordsPerCw, corrected_words);
      errors++;
    end
    fetch(Cfg.NumBanks - 1, 2, 1, 0, 2);
    wait (fetch_expected.size() == 0);
    repeat (10) @(negedge clk);
    if (fetch_uncorr_seen != 1) begin
      $error("%0d uncorrectable fetched words, expected 1", fetch_uncorr_seen);
      errors++;
    end

    // a fetch on another bank during a pass, with a second pass queued behind it: the fetch
    // goes between the two, so it waits for at most the pass under way
    for (int trial = 0; trial < 3; trial++) begin
      int unsigned done_before;
      int unsigned start_reads;
      int unsigned pass_end;
      int unsigned other_bank;
      longint unsigned requested;
      done_before = jobs_done;
      start_reads = read_count;
      current_phase = 1;
      void'(expected.try_put(jobs[0]));
      void'(expected.try_put(jobs[2]));
      fork
        begin
          send_rows(jobs[0]);
          send_rows(jobs[2]);
        end
      join_none
      while (read_count < start_reads + 1 + trial * 97) @(negedge clk);
      other_bank = (jobs[0].bank + 1) % Cfg.NumBanks;
      pass_end = start_reads + jobs[0].reads();
      requested = cycle;
      fetch(other_bank, 1 + trial % Cfg.NumAngles, 1 + trial % WordsPerCw, -1, 0);
      wait (fetch_expected.size() == 0);
      if (fetch_pass_reads > pass_end) begin
        $error("fetch waited past the pass under way: first read after %0d pass reads, pass ends at %0d",
               fetch_pass_reads - start_reads, jobs[0].reads());
        errors++;
      end
      if (fetch_last_read - fetch_first_read + 1 !=
          fetch_words_of(1 + trial % Cfg.NumAngles, 1 + trial % WordsPerCw)) begin
        $error("fetch words not read back to back");
        errors++;
      end
      $display("tb_match: fetch %0d waited %0d cycles, the pass under way had %0d reads left",
               trial, fetch_first_read - requested, pass_end - (start_reads + 1 + trial * 97));
      while (jobs_done < done_before + 2) @(negedge clk);
    end
    repeat (30) @(negedge clk);
    if (fetch_words_seen == 0 || fetch_expected.size() != 0) begin
      $error("fetch words missing");
      errors++;
    end

    // engine clear and reset while a job is scored, then a job right after each
    for (int kind = 0; kind < 2; kind++) begin
      int unsigned done_before;
      job_case again;
      again = jobs[1];
      current_phase = 1;
      void'(expected.try_put(jobs[0]));
      send_rows(jobs[0]);
      repeat (150) @(negedge clk);
      if (kind == 0) begin
        clear = 1'b1;
        @(negedge clk);
        clear = 1'b0;
      end else begin
        rst_n = 1'b0;
        repeat (3) @(negedge clk);
        rst_n = 1'b1;
      end
      active = null;
      release_banks.delete();
      while (expected.try_get(
          again
      )) begin
      end
      again = jobs[1];
      if (score_valid || !qh_ready || stage_mon.busy || credit_return || use_dec) begin
        $error("%s left the stage holding work", (kind == 0) ? "clear" : "reset");
        errors++;
      end
      done_before = jobs_done;
      void'(expected.try_put(again));
      send_rows(again);
      while (jobs_done == done_before) @(negedge clk);
    end
    repeat (30) @(negedge clk);
    $display("tb_match: read latency %0d, %0d jobs, %0d reads, %0d reads in the throughput phase",
             ReadLatency, jobs.size(), read_count, phase_reads);
    if (active != null || expected.num() != 0) begin
      $error("jobs expected but never scored");
      errors++;
    end
    if (errors != 0) $fatal(1, "tb_match: %0d errors", errors);
    $display("tb_match: PASS");
    $finish;
  end

  // no idle cycle from the first to the last read of the throughput phase, which runs first
  longint unsigned phase_start = 0;

  always @(posedge clk) begin
    if (rst_n && cb_rd_en && !u_dut.fetch_go && (read_count < phase_reads)) begin
      if (read_count == 0) phase_start = cycle;
      if (read_count == phase_reads - 1) begin
        if (cycle - phase_start + 1 != longint'(phase_reads)) begin
          $error("throughput phase: %0d reads took %0d cycles", phase_reads,
                 cycle - phase_start + 1);
          errors++;
        end else begin
          $display("tb_match: %0d reads in as many cycles", phase_reads);
        end
      end
    end
  end

endmodule
