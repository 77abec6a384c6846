module tb_cov;
  import hd_pkg::*;

  parameter bit Small = 1'b0;
  localparam hd_cfg_t Cfg = Small ? HdCfgSmall : HdCfgLarge;
  localparam int unsigned MaxN = Cfg.NumCh;
  localparam int unsigned MaxKb = Cfg.NumBasis;
  localparam int unsigned WatchdogCycles = 200_000;
  localparam int BasisMsb = QrW - 5;

  typedef struct {
    longint re;
    longint im;
  } cplx_t;

  class row_expect;
    hd_job_t job;
    cplx_t values[MaxKb];
    real exact_re[MaxKb];
    real exact_im[MaxKb];
    bit first;
    bit last;
  endclass

  class matrix_expect;
    int tag;
    int n;
    cplx_t values[MaxN][MaxN];
  endclass

  class job_case;
    int n;
    int kb;
    int vectors;
    bit fb;
    int amplitude;
    bit fault;
    bit weights;
    int load_frac;
    hd_cplx16_t data[$][MaxN];
    cplx_t matrix[MaxN][MaxN];

    function hd_job_t token(int tag);
      hd_job_t job;
      job = '0;
      job.tag = tag;
      job.num_ch = 5'(n);
      job.num_basis = 4'(kb);
      job.fb_en = fb;
      job.weights = weights;
      job.load_frac = 16'(load_frac);
      if (fault) job.fault = FaultSnapCrc;
      return job;
    endfunction
  endclass

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic clear = 1'b0;

  logic vec_valid = 1'b0;
  logic vec_ready;
  hd_job_t vec_job = '0;
  hd_cplx16_t [MaxN-1:0] vec = '0;
  logic vec_first = 1'b0;
  logic vec_last = 1'b0;

  logic row_valid;
  logic row_ready = 1'b0;
  hd_job_t row_job;
  hd_cplx_qr_t [MaxKb-1:0] row;
  logic row_first;
  logic row_last;
  hd_stage_mon_t stage_mon;
  logic mvdr_full;
  logic mvdr_rd_en = 1'b0;
  logic [MvdrAddrW-1:0] mvdr_rd_addr = '0;
  hd_cplx_qr_t mvdr_rd_data;
  logic mvdr_release = 1'b0;

  always #5 clk = !clk;

  hd_cov #(
      .Cfg(Cfg)
  ) dut (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .clear_i    (clear),
      .vec_valid_i(vec_valid),
      .vec_ready_o(vec_ready),
      .vec_job_i  (vec_job),
      .vec_i      (vec),
      .vec_first_i(vec_first),
      .vec_last_i (vec_last),
      .row_valid_o(row_valid),
      .row_ready_i(row_ready),
      .row_job_o  (row_job),
      .row_o      (row),
      .row_first_o(row_first),
      .row_last_o (row_last),
      .mvdr_full_o(mvdr_full),
      .mvdr_rd_en_i(mvdr_rd_en),
      .mvdr_rd_addr_i(mvdr_rd_addr),
      .mvdr_rd_data_o(mvdr_rd_data),
      .mvdr_release_i(mvdr_release),
      .stage_mon_o(stage_mon)
  );

  int errors = 0;
  int rows_checked = 0;
  int jobs_done = 0;
  int ready_percent = 100;
  int entries_measured = 0;
  real worst_rounding = 0.0;
  longint cycle = 0;
  longint first_accept[$];
  row_expect expected[$];

  always @(posedge clk) cycle <= cycle + 1;

  // reference model from the basis rules
  function automatic void model(job_case jc, int tag);
    cplx_t r[MaxN][MaxN];
    cplx_t b[MaxN][MaxKb];
    longint peak;
    int scale;
    int shift;
    row_expect exp_row;

    if (jc.fault) begin
      exp_row = new();
      exp_row.job = jc.token(tag);
      exp_row.first = 1'b1;
      exp_row.last = 1'b1;
      foreach (exp_row.values[k]) exp_row.values[k] = '{0, 0};
      expected.push_back(exp_row);
      return;
    end

    for (int i = 0; i < jc.n; i++) begin
      for (int k = 0; k < jc.n; k++) begin
        r[i][k] = '{0, 0};
        foreach (jc.data[v]) begin
          longint xr, xi, yr, yi;
          xr = jc.data[v][i].re;
          xi = jc.data[v][i].im;
          yr = jc.data[v][k].re;
          yi = jc.data[v][k].im;
          r[i][k].re += xr * yr + xi * yi;
          r[i][k].im += xi * yr - xr * yi;
        end
      end
    end

    // twice the basis, so that the halving stays exact
    peak = 0;
    for (int i = 0; i < jc.n; i++) begin
      for (int k = 0; k < jc.kb; k++) begin
        if (jc.fb) begin
          b[i][k].re = r[i][k].re + r[jc.n-1-i][jc.n-1-k].re;
          b[i][k].im = r[i][k].im - r[jc.n-1-i][jc.n-1-k].im;
        end else begin
          b[i][k].re = 2 * r[i][k].re;
          b[i][k].im = 2 * r[i][k].im;
        end
        if (b[i][k].re > peak) peak = b[i][k].re;
        if (-b[i][k].re > peak) peak = -b[i][k].re;
        if (b[i][k].im > peak) peak = b[i][k].im;
        if (-b[i][k].im > peak) peak = -b[i][k].im;
      end
    end

    // largest part of B times 2^scale in [2^BasisMsb, 2^(BasisMsb+1))
    scale = 0;
    if (peak != 0) begin
      while (peak >= (longint'(1) <<< (BasisMsb + 2 - scale))) scale--;
      while (peak < (longint'(1) <<< (BasisMsb + 1 - scale))) scale++;
    end
    shift = scale - 1;
    if (peak == 0) shift = 0;

    for (int i = 0; i < jc.n; i++) begin
      exp_row = new();
      exp_row.job = jc.token(tag);
      exp_row.first = (i == 0);
      exp_row.last = (i == jc.n - 1);
      for (int k = 0; k < MaxKb; k++) begin
        exp_row.exact_re[k] = (k < jc.kb) ? real'(b[i][k].re) * (2.0 ** shift) : 0.0;
        exp_row.exact_im[k] = (k < jc.kb) ? real'(b[i][k].im) * (2.0 ** shift) : 0.0;
        if (k >= jc.kb) begin
          exp_row.values[k] = '{0, 0};
        end else if (shift >= 0) begin
          exp_row.values[k].re = b[i][k].re <<< shift;
          exp_row.values[k].im = b[i][k].im <<< shift;
        end else begin
          exp_row.values[k].re = (b[i][k].re + (64'sd1 <<< (-shift - 1))) >>> (-shift);
          exp_row.values[k].im = (b[i][k].im + (64'sd1 <<< (-shift - 1))) >>> (-shift);
        end
      end
      expected.push_back(exp_row);
    end
  endfunction

  function automatic job_case make_job(int n, int kb, int vectors, bit fb, int amplitude,
                                       bit fault);
    job_case jc;
    jc = new();
    jc.n = n;
    jc.kb = kb;
    jc.vectors = vectors;
    jc.fb = fb;
    jc.amplitude = amplitude;
    jc.fault = fault;
    if (!fault) begin
      for (int v = 0; v < vectors; v++) begin
        hd_cplx16_t x[MaxN];
        for (int i = 0; i < MaxN; i++) begin
          if (i >= n) begin
            x[i] = '0;
          end else if (amplitude < 0) begin
            x[i].re = -16'sd32767;
            x[i].im = -16'sd32767;
          end else if (amplitude == 0) begin
            x[i] = '0;
          end else begin
            x[i].re = 16'($signed($urandom_range(0, 2 * amplitude)) - amplitude);
            x[i].im = 16'($signed($urandom_range(0, 2 * amplitude)) - amplitude);
          end
        end
        jc.data.push_back(x);
      end
    end
    return jc;
  endfunction

  // MVDR matrices expected in token order, each read once its basis has started
  matrix_expect matrices[$];
  int matrices_ready = 0;
  int matrices_checked = 0;
  int matrix_words = 0;
  int matrix_writes = 0;
  bit hold_release = 1'b0;
  bit reader_busy = 1'b0;
  longint release_cycle = -1;
  longint first_row_cycle[int];

  always @(posedge clk) begin
    if (rst_n && dut.u_mvdr.l3_valid_q) matrix_writes++;
  end

  // vector driver
  task automatic send_job(job_case jc, int tag);
    int beats;
    model(jc, tag);
    if (jc.weights && !jc.fault) begin
      matrix_expect m;
      m = new();
      m.tag = tag;
      m.n = jc.n;
      m.values = jc.matrix;
      matrices.push_back(m);
      matrix_words += jc.n * jc.n;
    end
    beats = jc.fault ? 1 : jc.vectors;
    for (int v = 0; v < beats; v++) begin
      vec_valid = 1'b1;
      vec_job   = jc.token(tag);
      vec_first = (v == 0);
      vec_last  = (v == beats - 1);
      for (int i = 0; i < MaxN; i++) vec[i] = jc.fault ? '0 : jc.data[v][i];
      #1;
      while (!vec_ready) begin
        @(negedge clk);
        #1;
      end
      if (v == 0) first_accept.push_back(cycle);
      @(negedge clk);
    end
    vec_valid = 1'b0;
  endtask

  // row checker
  always @(negedge clk) begin
    row_ready = ($urandom_range(0, 99) < ready_percent);
    #1;
    if (row_valid && row_ready) begin
      if (expected.size() == 0) begin
        $error("unexpected row");
        errors++;
      end else begin
        row_expect e;
        e = expected.pop_front();
        if (row_first !== e.first || row_last !== e.last || row_job.tag !== e.job.tag ||
            row_job.fault !== e.job.fault) begin
          $error("row flags tag %0d first %0b last %0b fault %0h, expected tag %0d %0b %0b %0h",
                 row_job.tag, row_first, row_last, row_job.fault, e.job.tag, e.first, e.last,
                 e.job.fault);
          errors++;
        end
        for (int k = 0; k < MaxKb; k++) begin
          // distance from the unrounded scaled basis
          real distance;
          distance = real'(row[k].re) - e.exact_re[k];
          if (distance < 0) distance = -distance;
          if (distance > worst_rounding) worst_rounding = distance;
          distance = real'(row[k].im) - e.exact_im[k];
          if (distance < 0) distance = -distance;
          if (distance > worst_rounding) worst_rounding = distance;
          entries_measured++;
          if (longint'(row[k].re) !== e.values[k].re || longint'(row[k].im) !== e.values[k].im)
              begin
            $error("tag %0d row %0d col %0d got (%0d,%0d) expected (%0d,%0d)", e.job.tag,
                   rows_checked, k, longint'(row[k].re), longint'(row[k].im), e.values[k].re,
                   e.values[k].im);
            errors++;
          end
        end
        rows_checked++;
        if (row_last) jobs_done++;
        if (row_first) first_row_cycle[e.job.tag] = cycle;
        if (row_first && e.job.weights && e.job.fault == FaultNone) begin
          if (mvdr_full !== 1'b1) begin
            $error("tag %0d basis offered before its matrix is in the buffer", e.job.tag);
            errors++;
          end
          matrices_ready++;
        end
      end
    end
  end

  // matrix reader standing in for hd_qr: every entry of the oldest matrix, then the release
  initial begin
    forever begin
      matrix_expect m;
      int words;
      @(negedge clk);
      if (matrices_ready == 0 || hold_release || matrices.size() == 0) continue;
      m = matrices.pop_front();
      matrices_ready--;
      reader_busy = 1'b1;
      words = m.n * m.n;
      for (int w = 0; w < words + 2; w++) begin
        mvdr_rd_en   = (w < words);
        mvdr_rd_addr = MvdrAddrW'((w / m.n) * MaxN + (w % m.n));
        #1;
        if (mvdr_full !== 1'b1) begin
          $error("tag %0d matrix read while the buffer is not full", m.tag);
          errors++;
        end
        if (w >= 2) begin
          int row;
          int col;
          row = (w - 2) / m.n;
          col = (w - 2) % m.n;
          if (longint'(mvdr_rd_data.re) !== m.values[row][col].re ||
              longint'(mvdr_rd_data.im) !== m.values[row][col].im) begin
            $error("tag %0d matrix (%0d,%0d) got (%0d,%0d) expected (%0d,%0d)", m.tag, row, col,
                   longint'(mvdr_rd_data.re), longint'(mvdr_rd_data.im), m.values[row][col].re,
                   m.values[row][col].im);
            errors++;
          end
        end
        @(negedge clk);
      end
      mvdr_rd_en   = 1'b0;
      mvdr_release = 1'b1;
      release_cycle = cycle;
      @(negedge clk);
      mvdr_release = 1'b0;
      matrices_checked++;
      reader_busy = 1'b0;
    end
  end

  // weights jobs and their matrices from the emulation
  job_case weight_cases[$];

  function automatic void read_cases();
    string path;
    int fd;
    int count;
    if (!$value$plusargs("cases=%s", path)) begin
      $error("no +cases file of weights jobs");
      errors++;
      return;
    end
    fd = $fopen(path, "r");
    if (fd == 0) begin
      $error("cannot open %s", path);
      errors++;
      return;
    end
    void'($fscanf(fd, "%d", count));
    for (int j = 0; j < count; j++) begin
      job_case jc;
      int vectors;
      int fb;
      int poisoned;
      jc = new();
      void'($fscanf(fd, "%d %d %d %d %d %d", jc.n, jc.kb, vectors, fb, jc.load_frac, poisoned));
      jc.fb = fb[0];
      jc.fault = poisoned[0];
      jc.weights = 1'b1;
      jc.vectors = vectors;
      for (int v = 0; v < vectors; v++) begin
        hd_cplx16_t x[MaxN];
        for (int i = 0; i < MaxN; i++) begin
          int re;
          int im;
          x[i] = '0;
          if (i < jc.n) begin
            void'($fscanf(fd, "%d %d", re, im));
            x[i].re = 16'(re);
            x[i].im = 16'(im);
          end
        end
        jc.data.push_back(x);
      end
      if (!jc.fault) begin
        for (int i = 0; i < jc.n; i++) begin
          for (int k = 0; k < jc.n; k++) begin
            void'($fscanf(fd, "%d %d", jc.matrix[i][k].re, jc.matrix[i][k].im));
          end
        end
      end
      weight_cases.push_back(jc);
    end
    $fclose(fd);
  endfunction

  // watchdog
  initial begin
    repeat (WatchdogCycles) @(posedge clk);
    $error("watchdog expired, %0d rows still expected", expected.size());
    $finish;
  end

  initial begin
    int seed;
    int tag;
    int target_n;
    int target_kb;
    int target_l;
    longint interval;
    longint worst;
    job_case clear_case;
    int held_tag;
    int waiting_tag;
    int poisoned_tag;
    int basis_tag;
    longint held_release;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    target_n  = Cfg.NumCh;
    target_kb = Cfg.NumBasis;
    target_l  = Small ? 16 : 32;

    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    repeat (2) @(negedge clk);

    // directed shapes with back-pressure
    ready_percent = 60;
    tag = 0;
    send_job(make_job(target_n, target_kb, target_l, 1, 20000, 0), tag++);
    send_job(make_job(target_n, target_kb, target_l, 0, 20000, 0), tag++);
    send_job(make_job(1, 1, 3, 1, 30000, 0), tag++);
    send_job(make_job(0, 0, 0, 0, 0, 1), tag++);
    send_job(make_job(5, 3, 7, 1, 300, 0), tag++);
    send_job(make_job(target_n, 2, 4, 0, 0, 0), tag++);
    send_job(make_job(target_n, target_kb, 256, 1, -1, 0), tag++);
    send_job(make_job(3, 3, 1, 0, 1, 0), tag++);
    send_job(make_job(0, 0, 0, 0, 0, 1), tag++);
    send_job(make_job(0, 0, 0, 0, 0, 1), tag++);
    for (int j = 0; j < 6; j++) begin
      int n;
      n = $urandom_range(1, target_n);
      send_job(make_job(
               n,
               $urandom_range(
                   1, (n < target_kb) ? n : target_kb
               ),
               $urandom_range(
                   1, 40
               ),
               $urandom_range(
                   0, 1
               ),
               $urandom_range(
                   1, 32767
               ),
               0
               ), tag++);
    end
    wait (expected.size() == 0);
    repeat (10) @(negedge clk);

    // rate at the target job without back-pressure
    ready_percent = 100;
    first_accept.delete();
    for (int j = 0; j < 5; j++) begin
      send_job(make_job(target_n, target_kb, target_l, 1, 32767, 0), tag++);
    end
    wait (expected.size() == 0);
    worst = 0;
    for (int j = 1; j < first_accept.size(); j++) begin
      interval = first_accept[j] - first_accept[j-1];
      if (interval > worst) worst = interval;
    end
    $display("rate: N=%0d Kb=%0d %0d vectors, worst job interval %0d cycles", target_n, target_kb,
             target_l, worst);
    if (worst > (Small ? 256 : 512)) begin
      $error("job interval %0d above the budget", worst);
      errors++;
    end

    // weights jobs from the emulation between basis-only jobs
    read_cases();
    ready_percent = 60;
    foreach (weight_cases[j]) begin
      send_job(weight_cases[j], tag++);
      if (j % 3 == 1) begin
        send_job(make_job(target_n, target_kb, target_l, j % 2, 20000, 0), tag++);
      end
    end
    wait (expected.size() == 0 && matrices.size() == 0 && !reader_busy);
    repeat (10) @(negedge clk);

    // rate of weights jobs at the target size, each matrix read as soon as its basis starts
    ready_percent = 100;
    first_accept.delete();
    for (int j = 0; j < 5; j++) begin
      send_job(weight_cases[0], tag++);
    end
    wait (expected.size() == 0 && matrices.size() == 0 && !reader_busy);
    worst = 0;
    for (int j = 1; j < first_accept.size(); j++) begin
      interval = first_accept[j] - first_accept[j-1];
      if (interval > worst) worst = interval;
    end
    $display("mvdr rate: N=%0d Kb=%0d %0d vectors, worst weights job interval %0d cycles",
             weight_cases[0].n, weight_cases[0].kb, weight_cases[0].vectors, worst);
    if (worst > (Small ? 768 : 1536)) begin
      $error("weights job interval %0d above the budget", worst);
      errors++;
    end
    ready_percent = 60;
    repeat (10) @(negedge clk);

    // the buffer held full: a poisoned weights job and a basis-only job pass, the next
    // weights job waits for the release
    if (weight_cases.size() > 9) begin
      hold_release = 1'b1;
      held_tag = tag;
      poisoned_tag = tag + 1;
      basis_tag = tag + 2;
      waiting_tag = tag + 3;
      tag += 4;
      fork
        begin
          send_job(weight_cases[0], held_tag);
          send_job(weight_cases[9], poisoned_tag);
          send_job(make_job(target_n, target_kb, target_l, 1, 5000, 0), basis_tag);
          send_job(weight_cases[4], waiting_tag);
        end
      join_none
      repeat (Small ? 2000 : 4000) @(negedge clk);
      if (!first_row_cycle.exists(held_tag) || !first_row_cycle.exists(poisoned_tag) ||
          !first_row_cycle.exists(basis_tag)) begin
        $error("jobs behind a held matrix did not pass");
        errors++;
      end
      if (first_row_cycle.exists(waiting_tag)) begin
        $error("weights job passed while the buffer was full");
        errors++;
      end
      if (mvdr_full !== 1'b1) begin
        $error("buffer not full while held");
        errors++;
      end
      hold_release = 1'b0;
      wait (matrices_checked > 0 && release_cycle > first_row_cycle[held_tag]);
      held_release = release_cycle;
      wait (expected.size() == 0 && matrices.size() == 0 && !reader_busy);
      repeat (10) @(negedge clk);
      if (!first_row_cycle.exists(waiting_tag) || first_row_cycle[waiting_tag] <= held_release)
          begin
        $error("waiting weights job left before the release of the held matrix");
        errors++;
      end
    end else begin
      $error("too few weights cases for the held buffer");
      errors++;
    end
    if (matrix_writes != matrix_words) begin
      $error("%0d matrix words written, %0d expected", matrix_writes, matrix_words);
      errors++;
    end
    $display("mvdr: %0d matrices checked, %0d words written", matrices_checked, matrix_writes);

    // engine clear with a matrix in the buffer
    if (weight_cases.size() > 0) begin
      hold_release = 1'b1;
      send_job(weight_cases[0], tag++);
      wait (expected.size() == 0);
      repeat (5) @(negedge clk);
      clear = 1'b1;
      @(negedge clk);
      clear = 1'b0;
      matrices.delete();
      matrices_ready = 0;
      hold_release = 1'b0;
      @(negedge clk);
      if (mvdr_full !== 1'b0) begin
        $error("clear left the matrix buffer full");
        errors++;
      end
      send_job(weight_cases[1], tag++);
      wait (expected.size() == 0 && matrices.size() == 0 && !reader_busy);
      repeat (10) @(negedge clk);
    end

    // engine clear in mid-job, then a clean job
    clear_case = make_job(target_n, target_kb, target_l, 1, 1000, 0);
    fork
      send_job(clear_case, tag);
      begin
        repeat (20) @(negedge clk);
        clear = 1'b1;
        @(negedge clk);
        clear = 1'b0;
      end
    join_any
    disable fork;
    vec_valid = 1'b0;
    expected.delete();
    repeat (5) @(negedge clk);
    if (row_valid || stage_mon.busy || mvdr_full) begin
      $error("clear left the unit busy");
      errors++;
    end
    tag++;
    send_job(make_job(target_n, target_kb, 5, 1, 1000, 0), tag++);
    wait (expected.size() == 0);
    repeat (10) @(negedge clk);

    $display("rounding: worst basis error %0.4f LSB over %0d entries", worst_rounding,
             entries_measured);
    if (worst_rounding > 0.5) begin
      $error("basis error %0.4f LSB is not a rounding to nearest", worst_rounding);
      errors++;
    end
    if (errors == 0 && rows_checked > 0 && matrices_checked > 0) begin
      $display("PASS tb_cov: %0d jobs, %0d rows", jobs_done, rows_checked);
    end else begin
      $error("FAIL tb_cov: %0d errors, %0d rows", errors, rows_checked);
    end
    $finish;
  end

endmodule
