module tb_cond;
  import hd_pkg::*;

  parameter bit Small = 1'b0;
  localparam hd_cfg_t Cfg = Small ? HdCfgSmall : HdCfgLarge;
  localparam int unsigned MaxN = Cfg.NumCh;
  localparam int unsigned Lanes = Cfg.AxiDataW / 32;
  localparam int unsigned SlotWords = Cfg.SlotSamples * 32 / Cfg.AxiDataW;
  localparam int unsigned SlotAddrW = $clog2(SlotWords);
  localparam int unsigned WatchdogCycles = 100_000;

  class beat_expect;
    hd_job_t job;
    hd_cplx16_t values[MaxN];
    bit first;
    bit last;
  endclass

  class job_case;
    int n;
    int v;
    int l;
    int s;
    int set;
    bit held;
    int amplitude;
    int fault;
    hd_e2e_kind_e kind;
    int slot;
    int delay;
    hd_cplx16_t samples[];

    function hd_job_t token(int tag);
      hd_job_t job;
      job = '0;
      job.tag = tag;
      job.num_ch = 5'(n);
      job.num_virt = 6'(v);
      job.num_snap = 7'(l);
      job.num_sub = 6'(s);
      job.cal_set = 1'(set);
      job.cal_held = held;
      job.slot = 2'(slot);
      job.fault = 8'(fault);
      return job;
    endfunction
  endclass

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic clear = 1'b0;

  hd_reg_req_t reg_req = '0;
  hd_reg_rsp_t reg_rsp;

  logic job_valid = 1'b0;
  logic job_ready;
  hd_job_t job = '0;

  logic [Cfg.NumSlots-1:0] slot_done = '0;
  hd_e2e_kind_e [Cfg.NumSlots-1:0] slot_kind;
  logic slot_rd_en;
  logic [1:0] slot_rd_idx;
  logic [SlotAddrW-1:0] slot_rd_addr;
  logic [Cfg.AxiDataW-1:0] slot_rd_data;
  logic slot_release;
  logic [1:0] slot_release_idx;
  logic cal_release;
  logic cal_release_set;

  logic vec_valid;
  logic vec_ready = 1'b0;
  hd_job_t vec_job;
  hd_cplx16_t [MaxN-1:0] vec;
  logic vec_first;
  logic vec_last;
  hd_stage_mon_t stage_mon;

  always #5 clk = !clk;

  hd_cond #(
      .Cfg(Cfg)
  ) dut (
      .clk_i             (clk),
      .rst_ni            (rst_n),
      .clear_i           (clear),
      .reg_req_i         (reg_req),
      .reg_rsp_o         (reg_rsp),
      .job_valid_i       (job_valid),
      .job_ready_o       (job_ready),
      .job_i             (job),
      .slot_done_i       (slot_done),
      .slot_kind_i       (slot_kind),
      .slot_rd_en_o      (slot_rd_en),
      .slot_rd_idx_o     (slot_rd_idx),
      .slot_rd_addr_o    (slot_rd_addr),
      .slot_rd_data_i    (slot_rd_data),
      .slot_release_o    (slot_release),
      .slot_release_idx_o(slot_release_idx),
      .cal_release_o     (cal_release),
      .cal_release_set_o (cal_release_set),
      .vec_valid_o       (vec_valid),
      .vec_ready_i       (vec_ready),
      .vec_job_o         (vec_job),
      .vec_o             (vec),
      .vec_first_o       (vec_first),
      .vec_last_o        (vec_last),
      .stage_mon_o       (stage_mon)
  );

  int errors = 0;
  int beats_checked = 0;
  int jobs_done = 0;
  int ready_percent = 100;
  int slot_releases[Cfg.NumSlots];
  int cal_releases[2];
  longint cycle = 0;
  longint last_beat_cycle = 0;
  logic [31:0] coef[2][Cfg.MaxVirt];
  logic [Cfg.AxiDataW-1:0] slot_mem[Cfg.NumSlots][SlotWords];
  beat_expect expected[$];

  always @(posedge clk) cycle <= cycle + 1;

  // staging slot memory, one cycle of read latency
  always @(posedge clk) begin
    if (slot_rd_en) begin
      if (slot_rd_idx >= Cfg.NumSlots || !slot_done[slot_rd_idx]) begin
        $error("read of slot %0d that is not done", slot_rd_idx);
        errors++;
      end else begin
        slot_rd_data <= slot_mem[slot_rd_idx][slot_rd_addr];
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n && slot_release) begin
      if (slot_release_idx >= Cfg.NumSlots || !slot_done[slot_release_idx]) begin
        $error("release of slot %0d that is not done", slot_release_idx);
        errors++;
      end else begin
        slot_releases[slot_release_idx]++;
        slot_done[slot_release_idx] <= 1'b0;
      end
    end
    if (rst_n && cal_release) cal_releases[cal_release_set]++;
  end

  // reference model from the conditioning rules
  function automatic int signed sat(longint value);
    if (value > 32767) return 32767;
    if (value < -32767) return -32767;
    return int'(value);
  endfunction

  function automatic void model(job_case jc, int tag);
    longint yr[];
    longint yi[];
    longint peak;
    int e;
    int total;
    hd_cplx16_t z[];
    beat_expect b;

    if (jc.fault != 0 || jc.kind != E2eOk) begin
      b = new();
      b.job = jc.token(tag);
      if (jc.fault == 0) b.job.fault = {4'h2, jc.kind};
      b.first = 1'b1;
      b.last  = 1'b1;
      foreach (b.values[n]) b.values[n] = '0;
      expected.push_back(b);
      return;
    end

    total = jc.l * jc.v;
    yr = new[total];
    yi = new[total];
    z = new[total];
    peak = 0;
    for (int idx = 0; idx < total; idx++) begin
      longint xr, xi, cr, ci;
      xr = jc.samples[idx].re;
      xi = jc.samples[idx].im;
      cr = $signed(coef[jc.set][idx%jc.v][15:0]);
      ci = $signed(coef[jc.set][idx%jc.v][31:16]);
      yr[idx] = (xr * cr - xi * ci + 8192) >>> 14;
      yi[idx] = (xr * ci + xi * cr + 8192) >>> 14;
      if (yr[idx] > peak) peak = yr[idx];
      if (-yr[idx] > peak) peak = -yr[idx];
      if (yi[idx] > peak) peak = yi[idx];
      if (-yi[idx] > peak) peak = -yi[idx];
    end
    e = 3;
    for (int k = 3; k >= -8; k--) begin
      if ((k < 0) ? ((peak <<< -k) <= 32767) : (peak <= (longint'(32767) <<< k))) e = k;
    end
    for (int idx = 0; idx < total; idx++) begin
      if (e < 0) begin
        z[idx].re = 16'(sat(yr[idx] <<< -e));
        z[idx].im = 16'(sat(yi[idx] <<< -e));
      end else if (e > 0) begin
        z[idx].re = 16'(sat((yr[idx] + (longint'(1) <<< (e - 1))) >>> e));
        z[idx].im = 16'(sat((yi[idx] + (longint'(1) <<< (e - 1))) >>> e));
      end else begin
        z[idx].re = 16'(sat(yr[idx]));
        z[idx].im = 16'(sat(yi[idx]));
      end
    end
    for (int l = 0; l < jc.l; l++) begin
      for (int s = 0; s < jc.s; s++) begin
        b = new();
        b.job = jc.token(tag);
        b.job.exponent = 8'(e);
        b.first = (l == 0) && (s == 0);
        b.last = (l == jc.l - 1) && (s == jc.s - 1);
        for (int n = 0; n < MaxN; n++) begin
          b.values[n] = (n < jc.n) ? z[l*jc.v+s+n] : '0;
        end
        expected.push_back(b);
      end
    end
  endfunction

  function automatic job_case make_job(int n, int v, int l, int s, int set, bit held, int amplitude,
                                       int fault, hd_e2e_kind_e kind);
    job_case jc;
    jc = new();
    jc.n = n;
    jc.v = v;
    jc.l = l;
    jc.s = s;
    jc.set = set;
    jc.held = held;
    jc.amplitude = amplitude;
    jc.fault = fault;
    jc.kind = kind;
    jc.samples = new[v * l];
    foreach (jc.samples[idx]) begin
      if (amplitude < 0) begin
        jc.samples[idx].re = ($urandom_range(0, 1) == 0) ? -16'sd32768 : 16'sd32767;
        jc.samples[idx].im = ($urandom_range(0, 1) == 0) ? -16'sd32768 : 16'sd32767;
      end else begin
        jc.samples[idx].re = 16'($signed($urandom_range(0, 2 * amplitude)) - amplitude);
        jc.samples[idx].im = 16'($signed($urandom_range(0, 2 * amplitude)) - amplitude);
      end
    end
    return jc;
  endfunction

  // register access, the response must come exactly one cycle later
  task automatic reg_access(bit write, logic [11:0] addr, logic [31:0] wdata, bit expect_error,
                            logic [31:0] expect_rdata);
    reg_req = '{valid: 1'b1, write: write, addr: addr, wdata: wdata};
    #1;
    if (reg_rsp.valid) begin
      $error("register response before the request at %h", addr);
      errors++;
    end
    @(negedge clk);
    reg_req = '0;
    #1;
    if (!reg_rsp.valid || reg_rsp.error !== expect_error ||
        (!write && !expect_error && reg_rsp.rdata !== expect_rdata)) begin
      $error("register %s %h: valid %0b error %0b rdata %h, expected error %0b rdata %h",
             write ? "write" : "read", addr, reg_rsp.valid, reg_rsp.error, reg_rsp.rdata,
             expect_error, expect_rdata);
      errors++;
    end
    @(negedge clk);
    #1;
    if (reg_rsp.valid) begin
      $error("register response held for two cycles at %h", addr);
      errors++;
    end
  endtask

  function automatic logic [11:0] coef_addr(int set, int v);
    return 12'(32'h800 + 32'h100 * set + 4 * v);
  endfunction

  // fill a slot as the checker would, then mark it done
  task automatic fill_slot(job_case jc);
    while (slot_done[jc.slot]) @(negedge clk);
    for (int w = 0; w < SlotWords; w++) slot_mem[jc.slot][w] = {Cfg.AxiDataW{1'bx}};
    foreach (jc.samples[idx]) begin
      slot_mem[jc.slot][idx/Lanes][32*(idx%Lanes)+:32] = jc.samples[idx];
    end
    repeat (jc.delay) @(negedge clk);
    slot_kind[jc.slot] = jc.kind;
    slot_done[jc.slot] = 1'b1;
  endtask

  task automatic send_job(job_case jc, int tag);
    model(jc, tag);
    job = jc.token(tag);
    job_valid = 1'b1;
    #1;
    while (!job_ready) begin
      @(negedge clk);
      #1;
    end
    @(negedge clk);
    job_valid = 1'b0;
  endtask

  task automatic run_job(job_case jc, int tag);
    if (jc.fault != 0) begin
      send_job(jc, tag);
    end else begin
      fork
        fill_slot(jc);
        send_job(jc, tag);
      join
    end
  endtask

  // vector checker
  always @(negedge clk) begin
    vec_ready = ($urandom_range(0, 99) < ready_percent);
    #1;
    if (vec_valid && vec_ready) begin
      if (expected.size() == 0) begin
        $error("unexpected vector");
        errors++;
      end else begin
        beat_expect e;
        e = expected.pop_front();
        if (vec_first !== e.first || vec_last !== e.last || vec_job.tag !== e.job.tag ||
            vec_job.fault !== e.job.fault || vec_job.exponent !== e.job.exponent) begin
          $error(
              "tag %0d beat %0d: first %0b last %0b fault %h exponent %0d, expected %0b %0b %h %0d",
              e.job.tag, beats_checked, vec_first, vec_last, vec_job.fault, vec_job.exponent,
              e.first, e.last, e.job.fault, e.job.exponent);
          errors++;
        end
        for (int n = 0; n < MaxN; n++) begin
          if (vec[n] !== e.values[n]) begin
            $error("tag %0d beat %0d channel %0d: got (%0d,%0d) expected (%0d,%0d)", e.job.tag,
                   beats_checked, n, int'(vec[n].re), int'(vec[n].im), int'(e.values[n].re),
                   int'(e.values[n].im));
            errors++;
          end
        end
        beats_checked++;
        last_beat_cycle = cycle;
        if (vec_last) jobs_done++;
      end
    end
  end

  // watchdog
  initial begin
    repeat (WatchdogCycles) @(posedge clk);
    $error("watchdog expired, %0d beats still expected", expected.size());
    $finish;
  end

  initial begin
    int seed;
    int tag;
    int slot;
    int big_n;
    int big_v;
    int big_l;
    int releases;
    longint start;
    job_case jc;
    job_case shapes[$];
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    foreach (slot_kind[k]) slot_kind[k] = E2eOk;
    for (int set = 0; set < 2; set++) begin
      for (int v = 0; v < Cfg.MaxVirt; v++) coef[set][v] = 32'h0000_4000;
    end

    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    repeat (2) @(negedge clk);

    // calibration registers
    reg_access(0, coef_addr(0, 0), '0, 0, 32'h0000_4000);
    reg_access(0, coef_addr(1, Cfg.MaxVirt - 1), '0, 0, 32'h0000_4000);
    reg_access(0, coef_addr(0, Cfg.MaxVirt), '0, 1, '0);
    reg_access(1, coef_addr(1, Cfg.MaxVirt), 32'h1234_5678, 1, '0);
    reg_access(0, 12'h9FC, '0, 1, '0);
    reg_access(0, 12'h802, '0, 1, '0);
    reg_access(1, coef_addr(0, 3), 32'hC000_2000, 0, '0);
    reg_access(0, coef_addr(0, 3), '0, 0, 32'hC000_2000);
    reg_access(1, coef_addr(0, 3), 32'h0000_4000, 0, '0);
    for (int set = 0; set < 2; set++) begin
      for (int v = 0; v < Cfg.MaxVirt; v++) begin
        coef[set][v] = $urandom();
        if (set == 1 && v == 0) coef[set][v] = 32'h0000_8000;
        reg_access(1, coef_addr(set, v), coef[set][v], 0, '0);
      end
    end
    reg_access(0, coef_addr(1, 5), '0, 0, coef[1][5]);

    // shapes: n, v, l, s
    big_n = Cfg.NumCh;
    big_v = Cfg.MaxVirt;
    big_l = Cfg.SlotSamples / Cfg.MaxVirt;
    ready_percent = 70;
    tag = 0;
    slot = 0;
    shapes.push_back(make_job(big_n, big_n, Small ? 16 : 32, 1, 0, 1, 30000, 0, E2eOk));
    shapes.push_back(make_job(4, 7, 5, 3, 1, 1, 20000, 0, E2eOk));
    shapes.push_back(make_job(2, 3, 10, 2, 0, 0, 32767, 0, E2eOk));
    shapes.push_back(make_job(1, 1, 9, 1, 1, 1, 5000, 0, E2eOk));
    shapes.push_back(make_job(8, 10, 6, 3, 0, 1, 60, 0, E2eOk));
    shapes.push_back(make_job(big_n, big_v, big_l, big_v - big_n + 1, 1, 1, -1, 0, E2eOk));
    shapes.push_back(make_job(3, 5, 4, 2, 0, 1, 1000, FaultDescId, E2eOk));
    shapes.push_back(make_job(3, 5, 4, 2, 1, 1, 1000, 0, E2eCrc));
    shapes.push_back(make_job(2, 2, 2, 1, 0, 1, 0, 0, E2eOk));
    shapes.push_back(make_job(5, 9, 7, 5, 1, 0, 3, 0, E2eOk));
    for (int j = 0; j < 6; j++) begin
      int n, v, l, s;
      n = $urandom_range(1, big_n);
      v = $urandom_range(n, big_v);
      l = $urandom_range(1, Cfg.SlotSamples / v);
      if (l > Cfg.MaxSnap) l = Cfg.MaxSnap;
      s = $urandom_range(1, v - n + 1);
      while (l * s > 256) s--;
      shapes.push_back(
          make_job(
          n, v, l, s, $urandom_range(0, 1), $urandom_range(0, 1), $urandom_range(1, 32767), 0, E2eOk
          ));
    end
    foreach (shapes[k]) begin
      shapes[k].slot  = slot;
      shapes[k].delay = (k % 3 == 1) ? 40 : 0;
      if (shapes[k].fault == 0) slot = (slot + 1) % Cfg.NumSlots;
      run_job(shapes[k], tag++);
    end
    wait (expected.size() == 0);
    repeat (20) @(negedge clk);

    releases = 0;
    foreach (slot_releases[k]) releases += slot_releases[k];
    if (releases != shapes.size() - 1) begin
      $error("%0d slot releases for %0d jobs with a slot", releases, shapes.size() - 1);
      errors++;
    end
    begin
      int held[2];
      held = '{0, 0};
      foreach (shapes[k]) if (shapes[k].held) held[shapes[k].set]++;
      if (held[0] != cal_releases[0] || held[1] != cal_releases[1]) begin
        $error("calibration releases %0d/%0d, expected %0d/%0d", cal_releases[0], cal_releases[1],
               held[0], held[1]);
        errors++;
      end
    end

    // exponent edges and rounding ties on set 0: unity, -2, -2-2j and one half
    coef[0][0] = 32'h0000_4000;
    coef[0][1] = 32'h0000_8000;
    coef[0][2] = 32'h8000_8000;
    coef[0][3] = 32'h0000_2000;
    for (int v = 0; v < 4; v++) reg_access(1, coef_addr(0, v), coef[0][v], 0, '0);
    begin
      int edges[$][3];
      edges = '{
          '{0, 127, 0},
          '{0, 128, 0},
          '{0, -128, 0},
          '{0, 16383, 0},
          '{0, 16384, 0},
          '{0, 32767, 0},
          '{0, -32768, 0},
          '{1, 32767, 0},
          '{1, -32768, 0},
          '{1, 0, 16384},
          '{2, 32767, -32768},
          '{2, -32768, 32767},
          '{3, 1, 0}
      };
      foreach (edges[k]) begin
        jc = make_job(4, 4, 3, 1, 0, 0, 0, 0, E2eOk);
        jc.samples[4+edges[k][0]].re = 16'(edges[k][1]);
        jc.samples[4+edges[k][0]].im = 16'(edges[k][2]);
        for (int idx = 3; idx < 12; idx += 4) begin
          jc.samples[idx].re = 16'($signed($urandom_range(0, 14)) - 7);
          jc.samples[idx].im = 16'($signed($urandom_range(0, 14)) - 7);
        end
        jc.slot = slot;
        slot = (slot + 1) % Cfg.NumSlots;
        run_job(jc, tag++);
      end
    end
    wait (expected.size() == 0);

    // rate at the target job without back-pressure
    ready_percent = 100;
    jc = make_job(big_n, big_n, Small ? 16 : 32, 1, 0, 1, 30000, 0, E2eOk);
    jc.slot = slot;
    fill_slot(jc);
    @(negedge clk);
    start = cycle;
    send_job(jc, tag++);
    wait (expected.size() == 0);
    $display("rate: N=%0d V=%0d L=%0d, %0d cycles from the token to the last vector", jc.n, jc.v,
             jc.l, last_beat_cycle - start);
    if (last_beat_cycle - start > (Small ? 128 : 256)) begin
      $error("conditioning took %0d cycles", last_beat_cycle - start);
      errors++;
    end
    slot = (slot + 1) % Cfg.NumSlots;

    // engine clear in mid-job, then a clean job
    jc = make_job(big_n, big_n, 8, 1, 0, 0, 1000, 0, E2eOk);
    jc.slot = slot;
    fill_slot(jc);
    fork
      send_job(jc, tag);
      begin
        repeat (12) @(negedge clk);
        clear = 1'b1;
        @(negedge clk);
        clear = 1'b0;
      end
    join
    expected.delete();
    slot_done = '0;
    repeat (3) @(negedge clk);
    if (vec_valid || stage_mon.busy) begin
      $error("clear left the unit busy");
      errors++;
    end
    tag++;
    jc = make_job(4, 6, 3, 2, 1, 1, 500, 0, E2eOk);
    jc.slot = slot;
    run_job(jc, tag++);
    wait (expected.size() == 0);
    repeat (10) @(negedge clk);

    if (errors == 0 && beats_checked > 0) begin
      $display("PASS tb_cond: %0d jobs, %0d vectors", jobs_done, beats_checked);
    end else begin
      $error("FAIL tb_cond: %0d errors, %0d vectors", errors, beats_checked);
    end
    $finish;
  end

endmodule
