module tb_qr;
  import hd_pkg::*;

  parameter bit Small = 1'b0;
  localparam hd_cfg_t Cfg = Small ? HdCfgSmall : HdCfgLarge;
  localparam int unsigned NumCh = Cfg.NumCh;
  localparam int unsigned NumBasis = Cfg.NumBasis;
  localparam int unsigned WatchdogCycles = 200_000;

  // one basis at the largest size every 512 (large) or 256 (small) cycles
  localparam int unsigned IntervalTarget = Small ? 256 : 512;

  // one weights job at the largest size every 1,536 (large) or 768 (small) cycles
  localparam int unsigned WeightsTarget = Small ? 768 : 1536;
  localparam int unsigned MatrixLatency = 2;

  class qr_case;
    int unsigned tag;
    int unsigned num_ch;
    int unsigned num_basis;
    int unsigned floor;
    int unsigned frac;
    int unsigned fault;
    bit back_to_back;
    bit gaps;
    bit clear_mid;
    int unsigned rank;
    string name;
    int basis_re[$];
    int basis_im[$];
    int unsigned rdiag[$];
    bit kept[$];
    int qh_re[$];
    int qh_im[$];

    // weights job: MVDR matrix with U and Q^H of its pass
    bit weights;
    int unsigned wseq;
    int unsigned run;
    int mat_re[$];
    int mat_im[$];
    int u_re[$];
    int u_im[$];
    int h_re[$];
    int h_im[$];

    function hd_job_t token();
      hd_job_t job;
      job = '0;
      job.tag = tag;
      job.num_ch = 5'(num_ch);
      job.num_basis = 4'(num_basis);
      job.fault = 8'(fault);
      job.rank_floor = QrW'(floor);
      job.rank_frac = 16'(frac);
      job.weights = weights;
      job.wseq = WeightSeqW'(wseq);
      return job;
    endfunction

    // back-to-back groups, each entered from an empty array
    function int unsigned group();
      return back_to_back ? 100 : run;
    endfunction

    function int unsigned factor_entries();
      return num_ch * (num_ch + 1) / 2 + num_ch * num_ch;
    endfunction

    function int unsigned beats();
      if (clear_mid) return 0;
      return (fault != 0) ? 1 : num_basis;
    endfunction
  endclass

  class qr_beat;
    hd_job_t job;
    hd_cplx_qh_t [NumCh-1:0] row;
    logic [QrW-1:0] rdiag;
    logic row_valid;
    logic first;
    logic last;
    longint unsigned cycle;
  endclass

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic clear = 1'b0;

  logic row_valid;
  logic row_ready;
  hd_job_t row_job;
  hd_cplx_qr_t [NumBasis-1:0] row;
  logic row_first;
  logic row_last;

  logic qh_valid;
  logic qh_ready;
  hd_job_t qh_job;
  hd_cplx_qh_t [NumCh-1:0] qh_row;
  logic [QrW-1:0] qh_rdiag;
  logic qh_row_valid;
  logic qh_first;
  logic qh_last;
  hd_stage_mon_t stage_mon;

  logic mvdr_full;
  logic mvdr_rd_en;
  logic [MvdrAddrW-1:0] mvdr_rd_addr;
  hd_cplx_qr_t mvdr_rd_data;
  logic mvdr_release;
  logic fac_valid;
  logic fac_ready;
  hd_fac_t fac;

  always #1 clk = !clk;

  hd_qr #(
      .Cfg(Cfg)
  ) dut (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .clear_i       (clear),
      .row_valid_i   (row_valid),
      .row_ready_o   (row_ready),
      .row_job_i     (row_job),
      .row_i         (row),
      .row_first_i   (row_first),
      .row_last_i    (row_last),
      .qh_valid_o    (qh_valid),
      .qh_ready_i    (qh_ready),
      .qh_job_o      (qh_job),
      .qh_row_o      (qh_row),
      .qh_rdiag_o    (qh_rdiag),
      .qh_row_valid_o(qh_row_valid),
      .qh_first_o    (qh_first),
      .qh_last_o     (qh_last),
      .mvdr_full_i   (mvdr_full),
      .mvdr_rd_en_o  (mvdr_rd_en),
      .mvdr_rd_addr_o(mvdr_rd_addr),
      .mvdr_rd_data_i(mvdr_rd_data),
      .mvdr_release_o(mvdr_release),
      .fac_valid_o   (fac_valid),
      .fac_ready_i   (fac_ready),
      .fac_o         (fac),
      .stage_mon_o   (stage_mon)
  );

  qr_case cases[$];
  mailbox #(qr_beat) beats = new();
  longint unsigned cycle = 0;
  longint unsigned first_accept[$];
  int unsigned errors = 0;
  int unsigned checked_rows = 0;
  bit full_rate = 1'b0;
  bit done = 1'b0;
  int unsigned checked_cases = 0;
  longint unsigned worst_latency = 0;
  int unsigned seed;

  longint unsigned held_cycles = 0;

  always @(posedge clk) cycle <= cycle + 1;

  always @(posedge clk) begin
    if (rst_n && row_valid && !row_ready) held_cycles <= held_cycles + 1;
  end

  // case file
  task automatic load_cases(string path);
    int fd;
    int count;
    int parsed;
    string kind;
    qr_case item;
    fd = $fopen(path, "r");
    if (fd == 0) $fatal(1, "cannot open %s", path);
    forever begin
      count = $fscanf(fd, "%s", kind);
      if (count != 1) $fatal(1, "%s ends without its end line", path);
      if (kind == "end") break;
      if (kind == "m") begin
        load_weights(fd, path, cases[$]);
        continue;
      end
      item = new();
      parsed = 0;
      count = $fscanf(
          fd,
          "%d %d %d %d %d %d %d %d %d %d %s",
          item.tag,
          item.num_ch,
          item.num_basis,
          item.floor,
          item.frac,
          item.fault,
          item.back_to_back,
          item.gaps,
          item.clear_mid,
          item.rank,
          item.name
      );
      parsed += count;
      for (int i = 0; i < item.num_ch; i++) begin
        parsed += $fscanf(fd, "%s", kind);
        for (int k = 0; k < item.num_basis; k++) begin
          int re;
          int im;
          parsed += $fscanf(fd, "%d %d", re, im);
          item.basis_re.push_back(re);
          item.basis_im.push_back(im);
        end
      end
      for (int k = 0; k < item.num_basis; k++) begin
        int unsigned rdiag;
        int kept;
        parsed += $fscanf(fd, "%s %d %d", kind, rdiag, kept);
        item.rdiag.push_back(rdiag);
        item.kept.push_back(kept != 0);
        for (int n = 0; n < item.num_ch; n++) begin
          int re;
          int im;
          parsed += $fscanf(fd, "%d %d", re, im);
          item.qh_re.push_back(re);
          item.qh_im.push_back(im);
        end
      end
      if (parsed != 11 + item.num_ch * (1 + 2 * item.num_basis)
          + item.num_basis * (3 + 2 * item.num_ch)) begin
        $fatal(1, "%s: case %s is not complete", path, item.name);
      end
      if (item.floor != RankFloorReset) begin
        $error("%s: floor %0d in the case file, RANK_FLOOR resets to %0d", item.name, item.floor,
               RankFloorReset);
        errors++;
      end
      cases.push_back(item);
    end
    $fclose(fd);
  endtask

  // weights line of the case before it, with the matrix, U and Q^H of its MVDR pass
  task automatic load_weights(int fd, string path, qr_case item);
    int parsed;
    int weights;
    string kind;
    parsed = $fscanf(fd, "%d %d %d", weights, item.wseq, item.run);
    item.weights = (weights != 0);
    if (item.weights) begin
      for (int part = 0; part < 3; part++) begin
        for (int i = 0; i < item.num_ch; i++) begin
          parsed += $fscanf(fd, "%s", kind);
          for (int n = 0; n < item.num_ch; n++) begin
            int re;
            int im;
            parsed += $fscanf(fd, "%d %d", re, im);
            case (part)
              0: begin
                item.mat_re.push_back(re);
                item.mat_im.push_back(im);
              end
              1: begin
                item.u_re.push_back(re);
                item.u_im.push_back(im);
              end
              default: begin
                item.h_re.push_back(re);
                item.h_im.push_back(im);
              end
            endcase
          end
        end
      end
    end
    if (parsed != 3 + (item.weights ? 3 * item.num_ch * (1 + 2 * item.num_ch) : 0)) begin
      $fatal(1, "%s: weights of case %s are not complete", path, item.name);
    end
  endtask

  // row driver
  task automatic idle_row();
    row_valid <= 1'b0;
    row_job   <= '0;
    row       <= '0;
    row_first <= 1'b0;
    row_last  <= 1'b0;
  endtask

  task automatic send_row(qr_case item, int unsigned index, bit last);
    hd_cplx_qr_t [NumBasis-1:0] data;
    data = '0;
    if (item.fault == 0) begin
      for (int k = 0; k < item.num_basis; k++) begin
        data[k].re = QrW'(item.basis_re[index*item.num_basis+k]);
        data[k].im = QrW'(item.basis_im[index*item.num_basis+k]);
      end
    end
    row_valid <= 1'b1;
    row_job   <= item.token();
    row       <= data;
    row_first <= (index == 0);
    row_last  <= last;
    @(negedge clk);
    while (!row_ready) @(negedge clk);
    if (index == 0) first_accept.push_back(cycle);
    @(posedge clk);
  endtask

  task automatic drive();
    foreach (cases[c]) begin
      qr_case item = cases[c];
      int unsigned rows = (item.fault != 0) ? 1 : item.num_ch;
      // a back-to-back run starts from an empty array with the outputs always ready
      if (item.group() != 0 && (c == 0 || cases[c-1].group() != item.group())) begin
        full_rate = 1'b1;
        idle_row();
        @(posedge clk);
        while (stage_mon.busy) @(posedge clk);
        hold_factor = (item.run == 3);
      end

      // and ends with the array drained, so that its last jobs keep the ready outputs
      if (full_rate && item.group() == 0) begin
        idle_row();
        @(posedge clk);
        while (stage_mon.busy) @(posedge clk);
      end
      full_rate = (item.group() != 0);
      if (item.weights && item.fault == 0) load_matrix(item);

      // engine reset with half a basis in the array and nothing older left in it
      if (item.clear_mid) begin
        idle_row();
        while (checked_cases < c) @(posedge clk);
        for (int i = 0; i < rows / 2; i++) send_row(item, i, 1'b0);
        idle_row();
        repeat ($urandom_range(1, 40)) @(posedge clk);
        clear <= 1'b1;
        @(posedge clk);
        clear <= 1'b0;
        @(negedge clk);
        if (stage_mon.busy || qh_valid || !row_ready) begin
          fail(item, "array not idle after the clear");
        end
        continue;
      end

      for (int i = 0; i < rows; i++) begin
        send_row(item, i, i == rows - 1);
        if (item.gaps && ($urandom_range(3) == 0)) begin
          idle_row();
          repeat ($urandom_range(1, 6)) @(posedge clk);
        end
      end
      if (item.gaps && ($urandom_range(1) == 0)) begin
        idle_row();
        repeat ($urandom_range(1, 40)) @(posedge clk);
      end
    end
    idle_row();
  endtask

  // output side
  // random ready with long holds, so that finished rows back up into the array
  initial begin
    qh_ready = 1'b0;
    wait (rst_n);
    forever begin
      @(posedge clk);
      if (full_rate) begin
        qh_ready <= 1'b1;
      end else if ($urandom_range(99) == 0) begin
        qh_ready <= 1'b0;
        repeat ($urandom_range(
            100, 900
        )) begin
          @(posedge clk);
          if (full_rate) break;
        end
      end else begin
        qh_ready <= ($urandom_range(9) < 6);
      end
    end
  end

  always @(negedge clk) begin
    if (rst_n && qh_valid && qh_ready) begin
      automatic qr_beat beat = new();
      beat.job = qh_job;
      beat.row = qh_row;
      beat.rdiag = qh_rdiag;
      beat.row_valid = qh_row_valid;
      beat.first = qh_first;
      beat.last = qh_last;
      beat.cycle = cycle;
      void'(beats.try_put(beat));
    end
  end

  always @(negedge clk) begin
    if (rst_n && $isunknown(
            {row_ready, qh_valid, qh_job, qh_row, qh_rdiag, qh_row_valid,
                             qh_first, qh_last, stage_mon}
        )) begin
      $error("unknown value on an output");
      errors++;
    end
  end

  // MVDR matrix buffer of hd_cov, loaded before the first basis row of a weights job
  qr_case matrix_case;
  int unsigned matrix_loads = 0;
  int unsigned matrix_releases = 0;
  bit hold_factor = 1'b0;
  hd_cplx_qr_t matrix_data_q;

  assign mvdr_full = (matrix_loads != matrix_releases);

  task automatic load_matrix(qr_case item);
    if (mvdr_full) begin
      idle_row();
      @(negedge clk);
      while (mvdr_full) @(negedge clk);
    end
    matrix_case = item;
    matrix_loads++;
  endtask

  always @(posedge clk) begin
    if (rst_n && mvdr_rd_en) begin
      int unsigned row;
      int unsigned col;
      row = int'(mvdr_rd_addr) / NumCh;
      col = int'(mvdr_rd_addr) % NumCh;
      if (!mvdr_full || row >= matrix_case.num_ch || col >= matrix_case.num_ch) begin
        $error("matrix read at row %0d, column %0d with %0s", row, col, mvdr_full ? $sformatf
               ("N = %0d", matrix_case.num_ch) : "no matrix");
        errors++;
        matrix_data_q <= 'x;
      end else begin
        matrix_data_q.re <= QrW'(matrix_case.mat_re[row*matrix_case.num_ch+col]);
        matrix_data_q.im <= QrW'(matrix_case.mat_im[row*matrix_case.num_ch+col]);
      end
    end else begin
      matrix_data_q <= 'x;
    end
    mvdr_rd_data <= matrix_data_q;
    if (rst_n && mvdr_release) begin
      if (!mvdr_full) begin
        $error("matrix released with none loaded");
        errors++;
      end else begin
        matrix_releases <= matrix_releases + 1;
      end
    end
  end

  // factor port, random ready with long holds, held low through a hold group
  class fac_beat;
    hd_fac_t entry;
    longint unsigned cycle;
  endclass

  mailbox #(fac_beat) fac_beats = new();
  int unsigned checked_factors = 0;
  int unsigned factor_entries = 0;
  longint unsigned factor_done[$];

  initial begin
    fac_ready = 1'b0;
    wait (rst_n);
    forever begin
      @(posedge clk);
      if (hold_factor) begin
        fac_ready <= 1'b0;
      end else if (full_rate) begin
        fac_ready <= 1'b1;
      end else if ($urandom_range(199) == 0) begin
        fac_ready <= 1'b0;
        repeat ($urandom_range(
            100, 900
        )) begin
          @(posedge clk);
          if (full_rate) break;
        end
      end else begin
        fac_ready <= ($urandom_range(9) < 5);
      end
    end
  end

  always @(negedge clk) begin
    if (rst_n && fac_valid && fac_ready) begin
      automatic fac_beat beat = new();
      beat.entry = fac;
      beat.cycle = cycle;
      void'(fac_beats.try_put(beat));
    end
  end

  always @(negedge clk) begin
    if (rst_n && $isunknown({mvdr_rd_en, mvdr_release, fac_valid})) begin
      $error("unknown value on an MVDR output");
      errors++;
    end
    if (rst_n && (mvdr_rd_en && $isunknown(mvdr_rd_addr) || fac_valid && $isunknown(fac))) begin
      $error("unknown MVDR read address or factor entry");
      errors++;
    end
  end

  // every entry of U and Q^H exactly once, against the model bit for bit
  task automatic check_factor(qr_case item);
    fac_beat beat;
    int unsigned n = item.num_ch;
    int unsigned seen = 0;
    bit taken[];
    taken = new[2 * n * n];
    forever begin
      fac_beats.get(beat);
      if (beat.entry.seq != WeightSeqW'(item.wseq)) begin
        fail(item, $sformatf(
             "factor beat with sequence %0d, expected %0d", beat.entry.seq, item.wseq));
      end
      if (item.fault != 0) begin
        if (!beat.entry.empty || !beat.entry.last)
          fail(item, "poisoned token without an empty factor");
        factor_done.push_back(beat.cycle);
        return;
      end
      if (beat.entry.empty) begin
        fail(item, "empty factor for a token without a fault");
      end else begin
        check_entry(item, beat.entry, taken);
      end
      seen++;
      if (beat.entry.last) break;
    end
    if (seen != item.factor_entries()) begin
      fail(item, $sformatf("factor of %0d entries, expected %0d", seen, item.factor_entries()));
    end
    factor_entries += seen;
    factor_done.push_back(beat.cycle);
  endtask

  task automatic check_entry(qr_case item, hd_fac_t entry, ref bit taken[]);
    int unsigned n = item.num_ch;
    int unsigned row = int'(entry.row);
    int unsigned col = int'(entry.col);
    int unsigned slot = (entry.qh ? n * n : 0) + row * n + col;
    hd_cplx_qr_t expected;
    if (row >= n || col >= n || (!entry.qh && col < row)) begin
      fail(item, $sformatf("%0s entry at row %0d, column %0d", entry.qh ? "Q^H" : "U", row, col));
      return;
    end
    if (taken[slot])
      fail(item, $sformatf("%0s entry (%0d, %0d) twice", entry.qh ? "Q^H" : "U", row, col));
    taken[slot] = 1'b1;
    if (entry.qh) begin
      expected.re = QrW'(item.h_re[row*n+col]);
      expected.im = QrW'(item.h_im[row*n+col]);
    end else begin
      expected.re = QrW'(item.u_re[row*n+col]);
      expected.im = QrW'(item.u_im[row*n+col]);
    end
    if (entry.value != expected) begin
      fail(item, $sformatf(
           "%0s (%0d, %0d) is (%0d, %0d), expected (%0d, %0d)",
           entry.qh ? "Q^H" : "U",
           row,
           col,
           $signed(
               entry.value.re
           ),
           $signed(
               entry.value.im
           ),
           $signed(
               expected.re
           ),
           $signed(
               expected.im
           )
           ));
    end
  endtask

  task automatic check_factors();
    int unsigned hold_end = 0;
    foreach (cases[c]) begin
      if (cases[c].run == 3) hold_end = c + 1;
    end
    foreach (cases[c]) begin
      if (!cases[c].weights) continue;
      // the DoA jobs behind a held factor must pass first
      if (cases[c].run == 3) begin
        while (checked_cases < hold_end) @(posedge clk);
        if (fac_beats.num() != 0) fail(cases[c], "factor taken while the port was held");
        hold_factor = 1'b0;
      end
      check_factor(cases[c]);
      checked_factors++;
    end
  endtask

  // occupancy of the array by weights jobs back to back, skipping the first
  task automatic report_occupancy();
    longint unsigned worst = 0;
    longint unsigned latency = 0;
    int unsigned count = 0;
    int unsigned factor = 0;
    foreach (cases[c]) begin
      if (cases[c].weights && cases[c].run == 2) begin
        if (c > 0 && cases[c-1].run == 2) begin
          longint unsigned interval = first_accept[c] - first_accept[c-1];
          if (interval > worst) worst = interval;
          count++;
        end
        if (factor_done[factor] - first_accept[c] > latency) begin
          latency = factor_done[factor] - first_accept[c];
        end
      end
      if (cases[c].weights) factor++;
    end
    $display("tb_qr: weights job occupancy %0d cycles at N = %0d, Kb = %0d (target %0d)", worst,
             NumCh, NumBasis, WeightsTarget);
    $display("tb_qr: %0d factors, %0d entries, factor latency %0d cycles", checked_factors,
             factor_entries, latency);
    if (count < 2 || worst == 0 || worst > WeightsTarget) begin
      $error("weights job occupancy %0d above the target %0d", worst, WeightsTarget);
      errors++;
    end
  endtask

  task automatic fail(qr_case item, string what);
    $error("%s (tag %0d): %s", item.name, item.tag, what);
    errors++;
  endtask

  task automatic check_case(int unsigned index, qr_case item);
    qr_beat beat;
    for (int k = 0; k < item.beats(); k++) begin
      beats.get(beat);
      if (beat.job.tag != item.tag) fail(item, $sformatf("beat %0d has tag %0d", k, beat.job.tag));
      if (beat.first != (k == 0)) fail(item, $sformatf("first flag on beat %0d", k));
      if (beat.last != (k == item.beats() - 1)) fail(item, $sformatf("last flag on beat %0d", k));
      if (item.back_to_back && beat.last && (beat.cycle - first_accept[index] > worst_latency)) begin
        worst_latency = beat.cycle - first_accept[index];
      end
      if (item.fault != 0) begin
        if (beat.job.fault != 8'(item.fault)) fail(item, "fault code changed");
        if (beat.row != '0 || beat.rdiag != '0 || beat.row_valid) fail(item, "fault beat not zero");
        continue;
      end
      check_row(item, k, beat);
      if (beat.last) begin
        if (beat.job.rank != 4'(item.rank)) begin
          fail(item, $sformatf("rank %0d, expected %0d", beat.job.rank, item.rank));
        end
        if (beat.job.low_rank != (item.rank < item.num_basis)) fail(item, "low_rank flag");
      end
    end
  endtask

  // every field is compared exactly with the model
  task automatic check_row(qr_case item, int unsigned k, qr_beat beat);
    if (beat.rdiag != QrW'(item.rdiag[k])) begin
      fail(item, $sformatf("row %0d r_kk %0d, expected %0d", k, beat.rdiag, item.rdiag[k]));
    end
    if (beat.row_valid != item.kept[k]) begin
      fail(item, $sformatf("row %0d valid %0d, expected %0d", k, beat.row_valid, item.kept[k]));
    end
    for (int n = 0; n < NumCh; n++) begin
      hd_cplx_qh_t expected;
      expected = '0;
      if (n < item.num_ch) begin
        expected.re = QhW'(item.qh_re[k*item.num_ch+n]);
        expected.im = QhW'(item.qh_im[k*item.num_ch+n]);
      end
      if (beat.row[n] != expected) begin
        fail(item, $sformatf(
             "row %0d entry %0d is (%0d, %0d), expected (%0d, %0d)",
             k,
             n,
             $signed(
                 beat.row[n].re
             ),
             $signed(
                 beat.row[n].im
             ),
             $signed(
                 expected.re
             ),
             $signed(
                 expected.im
             )
             ));
      end
    end
    checked_rows++;
  endtask

  task automatic check_all();
    foreach (cases[c]) begin
      check_case(c, cases[c]);
      checked_cases++;
    end
  endtask

  // initiation interval over the back-to-back jobs, skipping the first
  task automatic report_interval();
    longint unsigned worst = 0;
    int unsigned count = 0;
    foreach (cases[c]) begin
      if (c > 0 && cases[c].back_to_back && cases[c-1].back_to_back) begin
        longint unsigned interval = first_accept[c] - first_accept[c-1];
        if (interval > worst) worst = interval;
        count++;
      end
    end
    $display("tb_qr: initiation interval %0d cycles at N = %0d, Kb = %0d (target %0d)", worst,
             NumCh, NumBasis, IntervalTarget);
    if (count < 2 || worst == 0 || worst > IntervalTarget) begin
      $error("initiation interval %0d above the target %0d", worst, IntervalTarget);
      errors++;
    end
  endtask

  initial begin
    string path;
    if (!$value$plusargs("cases=%s", path)) $fatal(1, "no +cases file");
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    load_cases(path);
    idle_row();
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    repeat (2) @(posedge clk);
    fork
      drive();
      check_all();
      check_factors();
    join
    report_interval();
    report_occupancy();
    $display("tb_qr: %0d cases, %0d rows, %0d cycles with a basis row held at the input",
             cases.size(), checked_rows, held_cycles);
    $display("tb_qr: array latency %0d cycles from the first basis row to the last row of Q^H",
             worst_latency);
    repeat (50) @(posedge clk);
    if (checked_rows == 0 || beats.num() != 0) begin
      $error("%0d rows checked, %0d beats left unchecked", checked_rows, beats.num());
      errors++;
    end
    if (checked_factors == 0 || fac_beats.num() != 0 || mvdr_full) begin
      $error("%0d factors checked, %0d factor beats left unchecked, matrix %0s", checked_factors,
             fac_beats.num(), mvdr_full ? "not released" : "released");
      errors++;
    end
    if (worst_latency == 0) begin
      $error("no latency measured");
      errors++;
    end
    if (errors == 0) begin
      $display("tb_qr: PASS");
    end else begin
      $display("tb_qr: FAIL with %0d errors", errors);
    end
    done = 1'b1;
    $finish;
  end

  initial begin
    wait (rst_n);
    while (!done && cycle < WatchdogCycles) @(posedge clk);
    if (!done) begin
      $display("tb_qr: FAIL, watchdog at cycle %0d", cycle);
      $fatal(1, "watchdog");
    end
  end

  final begin
    if (errors != 0) $fatal(1, "%0d errors", errors);
  end

endmodule
