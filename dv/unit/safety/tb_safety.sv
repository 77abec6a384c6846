`ifndef HD_TB_CFG
`define HD_TB_CFG hd_pkg::HdCfgLarge
`endif

// reference alive monitor for one source, judged once per cycle
class alive_model;
  bit armed;
  byte unsigned last_count;
  longint last_cycle;

  function void reset();
    armed = 0;
    last_count = 0;
    last_cycle = 0;
  endfunction

  // returns {expiry, early, jump, stall}
  function bit [3:0] step(longint cycle, hd_pkg::hd_alive_cfg_t cfg, bit strobe,
                          byte unsigned count);
    bit [3:0] kinds;
    longint k;
    byte unsigned expected;
    kinds = '0;
    if (!cfg.enable) begin
      armed = 0;
      return kinds;
    end
    if (armed) begin
      k = cycle - last_cycle;
      expected = last_count + cfg.increment;
      // a strobe at WIN_MAX + 1 is part of the expiry and is not judged
      if (strobe && k <= longint'(cfg.win_max)) begin
        if (count == last_count) kinds[0] = 1;
        else if (count != expected) kinds[1] = 1;
        if (k < longint'(cfg.win_min)) kinds[2] = 1;
      end else if (k == longint'(cfg.win_max) + 1) begin
        kinds[3] = 1;
      end
    end
    if (kinds != '0) begin
      armed = 0;
    end else if (strobe) begin
      armed = 1;
      last_count = count;
      last_cycle = cycle;
    end
    return kinds;
  endfunction
endclass

module tb;
  import hd_pkg::*;
  import hd_reg_pkg::*;

  localparam hd_cfg_t Cfg = `HD_TB_CFG;
  localparam longint MaxCycles = 600000;
  localparam int unsigned NumAlive = 4;
  localparam longint PairLatencyMax = 4;
  // hd_alive registers its inputs at the port
  localparam longint AliveInputDelay = 1;
  localparam longint AlivePairMax = 32;

  logic clk = 1'b0;
  logic rst_n;
  logic clear;

  hd_reg_req_t reg_req;
  hd_reg_rsp_t reg_rsp;
  hd_e2e_fault_t e2e_fault;
  hd_axi_fault_t axi_fault;
  hd_jobs_fault_t jobs_fault;
  hd_cb_fault_t cb_fault;
  hd_stage_mon_t [NumStages-1:0] stage_mon;
  logic [23:0] watchdog_bound;
  logic [NumRings-1:0] done_event;
  logic [3:0] alive_strobe;
  logic [3:0][7:0] alive_count;

  hd_alive_cfg_t [3:0] alive_cfg;
  logic [23:0] own_period;
  logic own_hold;
  logic [7:0] own_count;
  logic own_strobe;
  hd_alive_fault_t [3:0] alive_fault;
  logic [1:0] fault_pair;
  logic irq_done;
  logic irq_error;
  logic safe_state;
  logic safe_enter;
  logic [BusTimeoutW-1:0] bus_timeout;
  logic [NumRings-1:0] poison_rings;

  // self-test job
  logic st_pending;
  logic st_busy;
  hd_desc_t st_desc;
  logic st_weights;
  logic st_admit;
  logic score_valid;
  logic score_ready;
  logic score_self_test;
  logic [ScoreW-1:0] score;
  logic result_valid;
  logic result_ready;
  hd_job_t result_job;
  hd_peak_t [Cfg.NumAngles-1:0] result_peaks;
  logic [2:0] result_count;
  hd_weights_t result_weights;

  // ST_MVDR, not yet in the register package

  always #1 clk = ~clk;

  hd_safety #(
      .Cfg(Cfg)
  ) u_safety (
      .clk_i             (clk),
      .rst_ni            (rst_n),
      .clear_i           (clear),
      .reg_req_i         (reg_req),
      .reg_rsp_o         (reg_rsp),
      .e2e_fault_i       (e2e_fault),
      .axi_fault_i       (axi_fault),
      .jobs_fault_i      (jobs_fault),
      .cb_fault_i        (cb_fault),
      .alive_fault_i     (alive_fault),
      .stage_mon_i       (stage_mon),
      .watchdog_bound_i  (watchdog_bound),
      .done_event_i      (done_event),
      .st_pending_o      (st_pending),
      .st_busy_o         (st_busy),
      .st_desc_o         (st_desc),
      .st_weights_o      (st_weights),
      .st_admit_i        (st_admit),
      .score_valid_i     (score_valid),
      .score_ready_i     (score_ready),
      .score_self_test_i (score_self_test),
      .score_i           (score),
      .result_valid_i    (result_valid),
      .result_ready_i    (result_ready),
      .result_job_i      (result_job),
      .result_peaks_i    (result_peaks),
      .result_count_i    (result_count),
      .result_weights_i  (result_weights),
      .alive_cfg_o       (alive_cfg),
      .own_alive_period_o(own_period),
      .own_alive_hold_o  (own_hold),
      .bus_timeout_o     (bus_timeout),
      .fault_pair_o      (fault_pair),
      .irq_done_o        (irq_done),
      .irq_error_o       (irq_error),
      .safe_state_o      (safe_state),
      .safe_enter_o      (safe_enter),
      .poison_rings_o    (poison_rings)
  );

  hd_alive u_alive (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .alive_strobe_i(alive_strobe),
      .alive_count_i (alive_count),
      .cfg_i         (alive_cfg),
      .own_period_i  (own_period),
      .own_hold_i    (own_hold),
      .own_count_o   (own_count),
      .own_strobe_o  (own_strobe),
      .fault_o       (alive_fault)
  );

  int errors = 0;
  int checks = 0;
  longint cycle = 0;

  function automatic void check(bit condition, string message);
    checks++;
    if (!condition) begin
      errors++;
      $display("ERROR cycle %0d: %s", cycle, message);
    end
  endfunction

  // alive reference and fault log
  alive_model model[NumAlive];
  bit [NumAlive-1:0][3:0] expected_kinds;
  longint fault_cycle[NumAlive];
  bit [3:0] fault_kinds[NumAlive];
  int fault_count[NumAlive];
  logic [NumAlive-1:0] strobe_seen;
  logic [NumAlive-1:0][7:0] count_seen;

  function automatic bit [3:0] kinds_of(hd_alive_fault_t fault);
    return {fault.expiry, fault.early, fault.jump, fault.stall};
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      for (int s = 0; s < NumAlive; s++) model[s].reset();
      expected_kinds = '0;
      strobe_seen = '0;
      count_seen = '0;
    end else begin
      for (int s = 0; s < NumAlive; s++) begin
        check(kinds_of(alive_fault[s]) == expected_kinds[s], $sformatf(
              "alive %0d kinds %b, model %b", s, kinds_of(alive_fault[s]), expected_kinds[s]));
        if (alive_fault[s] != '0) begin
          fault_cycle[s] = cycle - 1;
          fault_kinds[s] = kinds_of(alive_fault[s]);
          fault_count[s]++;
        end
        expected_kinds[s] = model[s].step(cycle, alive_cfg[s], strobe_seen[s], count_seen[s]);
      end
      strobe_seen = alive_strobe;
      count_seen  = alive_count;
    end
    cycle <= cycle + 1;
    if (cycle > MaxCycles) $fatal(1, "watchdog: test hung at cycle %0d", cycle);
  end

  // own counter spacing while unheld and the period is settled
  longint own_last_strobe = -1;
  int own_strobes = 0;
  int own_period_expected = 1000;
  bit own_check_on = 1'b0;

  task automatic own_expect(int period);
    own_period_expected = period;
    own_last_strobe = -1;
    own_check_on = 1'b1;
  endtask

  always @(posedge clk) begin
    if (rst_n && own_strobe) begin
      if (own_check_on && own_last_strobe >= 0) begin
        check(cycle - own_last_strobe == longint'(own_period_expected), $sformatf(
              "own strobe spacing %0d, period %0d", cycle - own_last_strobe, own_period_expected));
      end
      own_last_strobe = cycle;
      own_strobes++;
    end
  end

  // the enter signal leads the safe state by exactly one cycle
  logic safe_enter_seen = 1'b0;
  logic safe_state_seen = 1'b0;
  int   safe_entries = 0;

  always @(posedge clk) begin
    if (rst_n) begin
      if (safe_state && !safe_state_seen) begin
        check(safe_enter_seen, "safe state entered without the enter signal");
        safe_entries++;
      end
      if (safe_enter_seen) check(safe_state, "enter signal without the safe state");
    end
    safe_enter_seen = safe_enter;
    safe_state_seen = safe_state;
  end

  // stimulus helpers, every drive happens at the falling edge
  task automatic tick(int count = 1);
    repeat (count) @(negedge clk);
  endtask

  task automatic wait_until(longint target);
    while (cycle < target) tick();
  endtask

  task automatic idle_inputs();
    reg_req = '0;
    e2e_fault = '0;
    axi_fault = '0;
    jobs_fault = '0;
    cb_fault = '0;
    stage_mon = '0;
    done_event = '0;
    alive_strobe = '0;
    clear = 1'b0;
    st_admit = 1'b0;
    score_valid = 1'b0;
    score_ready = 1'b0;
    score_self_test = 1'b0;
    score = '0;
    result_valid = 1'b0;
    result_ready = 1'b0;
    result_job = '0;
    result_peaks = '0;
    result_count = '0;
    result_weights = '0;
  endtask

  task automatic reg_access(bit write, logic [11:0] addr, logic [31:0] wdata,
                            output logic [31:0] rdata, output bit error);
    reg_req.valid = 1'b1;
    reg_req.write = write;
    reg_req.addr  = addr;
    reg_req.wdata = wdata;
    tick();
    reg_req = '0;
    check(reg_rsp.valid, $sformatf("no response for 0x%03h", addr));
    rdata = reg_rsp.rdata;
    error = reg_rsp.error;
  endtask

  task automatic reg_write(logic [11:0] addr, logic [31:0] wdata);
    logic [31:0] rdata;
    bit error;
    reg_access(1'b1, addr, wdata, rdata, error);
    check(!error, $sformatf("write 0x%03h answered error", addr));
  endtask

  task automatic reg_read(logic [11:0] addr, output logic [31:0] rdata);
    bit error;
    reg_access(1'b0, addr, '0, rdata, error);
    check(!error, $sformatf("read 0x%03h answered error", addr));
  endtask

  task automatic reg_expect(logic [11:0] addr, logic [31:0] expected);
    logic [31:0] rdata;
    reg_read(addr, rdata);
    check(rdata == expected, $sformatf("0x%03h read 0x%08h, expected 0x%08h", addr, rdata, expected
          ));
  endtask

  task automatic reg_expect_error(bit write, logic [11:0] addr, logic [31:0] wdata);
    logic [31:0] rdata;
    bit error;
    reg_access(write, addr, wdata, rdata, error);
    check(error, $sformatf("%s 0x%03h not refused", write ? "write" : "read", addr));
  endtask

  function automatic logic [11:0] alive_reg(int s, logic [11:0] offset);
    return RegAliveBase + 12'(s) * RegAliveStride + offset;
  endfunction

  task automatic strobe(int s, byte unsigned count);
    alive_strobe[s] = 1'b1;
    alive_count[s]  = count;
    tick();
    alive_strobe[s] = 1'b0;
  endtask

  task automatic strobe_at(int s, longint target, byte unsigned count);
    wait_until(target);
    strobe(s, count);
  endtask

  task automatic pulse_source(int source, logic [StreamW-1:0] stream = '0);
    unique case (source)
      FsE2eCrc: e2e_fault.crc = 1'b1;
      FsE2eCounter: e2e_fault.counter = 1'b1;
      FsE2eId: e2e_fault.id = 1'b1;
      FsE2eLength: e2e_fault.length = 1'b1;
      FsE2eResync: e2e_fault.resync = 1'b1;
      FsAxiRead: axi_fault.rd_err = 1'b1;
      FsAxiWrite: axi_fault.wr_err = 1'b1;
      FsRecRetry: jobs_fault.rec_retry = 1'b1;
      FsAxiStray: axi_fault.stray = 1'b1;
      FsCbLoad: cb_fault.load_fail = 1'b1;
      FsEccCorr: cb_fault.ecc_corr = 1'b1;
      FsEccUncorr: cb_fault.ecc_uncorr = 1'b1;
      FsCfgReject: jobs_fault.cfg_reject = 1'b1;
      FsProgError: jobs_fault.prog_error = 1'b1;
      FsBusTimeout: axi_fault.timeout = 1'b1;
      default: $fatal(1, "source %0d cannot be pulsed directly", source);
    endcase
    if (source <= FsE2eResync) e2e_fault.stream = stream;
  endtask

  task automatic release_sources();
    e2e_fault  = '0;
    axi_fault  = '0;
    jobs_fault = '0;
    cb_fault   = '0;
  endtask

  task automatic fire(int source, logic [StreamW-1:0] stream = '0);
    pulse_source(source, stream);
    tick();
    release_sources();
  endtask

  task automatic apply_reset(int cycles = 3);
    idle_inputs();
    rst_n = 1'b0;
    tick(cycles);
    rst_n = 1'b1;
  endtask

  task automatic clear_all_status();
    reg_write(RegFaultStatus, 32'h3F_FFFF);
    reg_write(RegIrqStatus, 32'h10F);
    for (int s = 0; s < NumAlive; s++) reg_write(alive_reg(s, OffAliveStatus), 32'hF);
    tick(3);
  endtask

  task automatic engine_clear();
    clear = 1'b1;
    tick();
    clear = 1'b0;
  endtask

  // reset values, and an access in the first cycle after reset
  task automatic test_reset_values();
    $display("test: reset values");
    reg_expect(RegFaultStatus, 32'h0);
    reg_expect(RegFaultEnable, 32'h3F_FFFF);
    reg_expect(RegFaultClass0, 32'h5545_5555);
    reg_expect(RegFaultClass1, 32'h555);
    reg_expect(RegFaultFirst, 32'h0);
    reg_expect(RegIrqStatus, 32'h0);
    reg_expect(RegIrqEnable, 32'h0);
    reg_expect(RegPoisonRings, 32'h0);
    reg_expect(RegOwnAlive, 32'd1000);
    reg_expect(RegSafeStatus, 32'h0);
    reg_expect(RegBusTimeout, 32'h1_0000);
    check(bus_timeout == 24'h1_0000, "bus timeout bound after reset");
    reg_expect(RegEccCorr, 32'h0);
    reg_expect(RegEccUncorr, 32'h0);
    reg_expect(RegEccLast, 32'h0);
    reg_expect(RegStCtrl, 32'h0);
    reg_expect(RegStInterval, 32'd450_000);
    for (logic [11:0] a = RegStAddrLo; a <= RegStMvdr; a += 12'h4) reg_expect(a, 32'h0);
    check(!st_pending && !st_busy && st_desc == '0 && !st_weights, "self-test outputs after reset");
    for (int s = 0; s < NumAlive; s++) begin
      reg_expect(alive_reg(s, OffAliveCtrl), 32'h100);
      reg_expect(alive_reg(s, OffAliveWinMin), 32'h0);
      reg_expect(alive_reg(s, OffAliveWinMax), 32'hFF_FFFF);
      reg_expect(alive_reg(s, OffAliveStatus), 32'h0);
    end
    check(fault_pair == FaultPairIdle, "fault pair not idle after reset");
    check(!safe_state && !irq_done && !irq_error && poison_rings == '0, "reaction after reset");
  endtask

  task automatic test_register_errors();
    logic [31:0] rdata;
    $display("test: register errors");
    reg_expect_error(1'b0, 12'h438, '0);
    reg_expect_error(1'b1, 12'h43C, 32'h1);
    reg_expect_error(1'b1, RegEccLast, 32'h1);
    reg_expect_error(1'b1, RegStLastSig, 32'h1);
    reg_expect_error(1'b1, RegStStatus, 32'h1);
    reg_expect_error(1'b1, RegStInterval, 32'h0);
    reg_expect_error(1'b0, RegStMvdr + 12'h4, '0);
    reg_expect_error(1'b0, RegStMvdr + 12'h2, '0);
    reg_expect_error(1'b0, RegStCtrl + 12'h2, '0);
    reg_expect(RegStInterval, 32'd450_000);
    reg_expect_error(1'b0, 12'h480, '0);
    reg_expect_error(1'b0, 12'h4FC, '0);
    reg_expect_error(1'b0, 12'h402, '0);
    reg_expect_error(1'b0, 12'h441, '0);
    reg_expect_error(1'b1, RegFaultFirst, 32'h8000_0001);
    reg_expect_error(1'b1, RegSafeStatus, 32'h1);
    reg_expect_error(1'b1, RegOwnAlive, 32'h0);
    reg_expect_error(1'b1, RegOwnAlive, 32'hFF00_0000);
    reg_expect(RegOwnAlive, 32'd1000);
    reg_expect_error(1'b1, RegBusTimeout, 32'h0);
    reg_expect_error(1'b1, RegBusTimeout, 32'hFF00_0000);
    reg_expect(RegBusTimeout, 32'h1_0000);
    reg_write(RegBusTimeout, 32'hFFFF_FFFF);
    reg_expect(RegBusTimeout, 32'hFF_FFFF);
    check(bus_timeout == 24'hFF_FFFF, "bus timeout bound not at the port");
    reg_write(RegBusTimeout, 32'h1_0000);
    reg_write(RegFaultEnable, 32'hFFFF_FFFF);
    reg_expect(RegFaultEnable, 32'h3F_FFFF);
    reg_write(RegFaultClass1, 32'hFFFF_FFAA);
    reg_expect(RegFaultClass1, 32'hFAA);
    reg_write(RegFaultClass1, 32'h555);
    reg_write(alive_reg(2, OffAliveCtrl), 32'hFFFF_FFFF);
    reg_expect(alive_reg(2, OffAliveCtrl), 32'hFF01);
    reg_write(alive_reg(2, OffAliveCtrl), 32'h100);
    reg_read(RegFaultStatus, rdata);
    check(rdata == 32'h0, "an error access changed the status");
  endtask

  // the fault pair must leave idle a few cycles after the pulse
  task automatic test_pair_latency();
    longint start;
    longint seen;
    $display("test: fault pair latency");
    start = cycle;
    fire(FsAxiRead);
    seen = -1;
    for (int i = 0; i < 40; i++) begin
      if (seen < 0 && fault_pair != FaultPairIdle) seen = cycle;
      tick();
    end
    check(seen >= 0 && seen - start <= PairLatencyMax, $sformatf(
          "fault pair latency %0d cycles", seen - start));
    $display("  fault pair left idle %0d cycles after the pulse", seen - start);
    check(fault_pair == FaultPairFault, "fault pair did not hold");
    reg_expect(RegFaultStatus, 32'h1 << FsAxiRead);
    reg_expect(RegIrqStatus, 32'h100);
    reg_expect(RegFaultFirst, 32'h8000_0000 | FsAxiRead);
    check(!safe_state, "class 1 entered the safe state");
    reg_write(RegFaultStatus, 32'h1 << FsAxiRead);
    tick(3);
    check(fault_pair == FaultPairIdle, "fault pair did not return to idle after the clear");
    reg_expect(RegFaultFirst, 32'h0);
    clear_all_status();
  endtask

  // write-one-to-clear against an event in the same cycle
  task automatic test_w1c_race();
    logic [31:0] rdata;
    bit error;
    $display("test: W1C against a same-cycle event");
    fire(FsE2eCrc, 4'd3);
    tick(2);
    reg_expect(RegFaultStatus, 32'h1);

    pulse_source(FsE2eCrc, 4'd3);
    reg_access(1'b1, RegFaultStatus, 32'h1, rdata, error);
    release_sources();
    reg_expect(RegFaultStatus, 32'h1);
    reg_write(RegFaultStatus, 32'h1);
    reg_expect(RegFaultStatus, 32'h0);

    done_event = 4'b0101;
    tick();
    done_event = '0;
    reg_expect(RegIrqStatus, 32'h105);
    done_event = 4'b0001;
    reg_access(1'b1, RegIrqStatus, 32'h005, rdata, error);
    done_event = '0;
    reg_expect(RegIrqStatus, 32'h101);

    pulse_source(FsCbLoad);
    reg_access(1'b1, RegIrqStatus, 32'h100, rdata, error);
    release_sources();
    reg_expect(RegIrqStatus, 32'h101);
    reg_write(RegIrqStatus, 32'h101);
    reg_expect(RegIrqStatus, 32'h000);

    // an alive fault reaches the status two cycles after its strobe at the port
    reg_write(alive_reg(1, OffAliveCtrl), 32'h101);
    strobe(1, 8'd10);
    tick(2);
    strobe(1, 8'd10);
    tick(int'(AliveInputDelay));
    reg_access(1'b1, alive_reg(1, OffAliveStatus), 32'hF, rdata, error);
    reg_expect(alive_reg(1, OffAliveStatus), 32'h1);
    reg_write(alive_reg(1, OffAliveStatus), 32'h1);
    reg_expect(alive_reg(1, OffAliveStatus), 32'h0);
    reg_write(alive_reg(1, OffAliveCtrl), 32'h100);
    clear_all_status();
  endtask

  // status only, fault pair, and fault pair with safe state
  task automatic test_classes();
    $display("test: reaction classes");
    fire(FsEccCorr);
    tick(4);
    reg_expect(RegFaultStatus, 32'h1 << FsEccCorr);
    reg_expect(RegIrqStatus, 32'h100);
    check(fault_pair == FaultPairIdle && !safe_state, "class 0 reacted");
    clear_all_status();

    reg_write(RegFaultEnable, 32'h3F_FFFF & ~(32'h1 << FsAxiWrite));
    fire(FsAxiWrite);
    tick(4);
    reg_expect(RegFaultStatus, 32'h0);
    reg_expect(RegIrqStatus, 32'h0);
    check(fault_pair == FaultPairIdle, "disabled source reacted");
    reg_write(RegFaultEnable, 32'h3F_FFFF);

    reg_write(RegFaultClass0, 32'h5545_5555 | (32'h3 << (2 * FsEccUncorr)));
    fire(FsEccUncorr);
    tick(3);
    check(fault_pair == FaultPairFault && safe_state, "class 3 did not enter the safe state");
    reg_expect(RegSafeStatus, 32'h1);
    reg_write(RegFaultStatus, 32'h1 << FsEccUncorr);
    tick(3);
    check(fault_pair == FaultPairIdle, "fault pair kept after the status clear");
    check(safe_state, "safe state left without clear");
    engine_clear();
    tick(3);
    check(!safe_state, "clear did not leave the safe state");
    reg_expect(RegFaultClass0, 32'h5545_5555 | (32'h3 << (2 * FsEccUncorr)));
    reg_write(RegFaultClass0, 32'h5545_5555);
    clear_all_status();

    reg_write(RegFaultClass1, 32'h555 | (32'h2 << (2 * (FsCfgReject - 16))));
    fire(FsCfgReject);
    tick(3);
    check(fault_pair == FaultPairFault && safe_state, "class 2 did not enter the safe state");
    engine_clear();
    tick(3);
    check(!safe_state, "clear did not leave the safe state");
    reg_expect(RegFaultStatus, 32'h1 << FsCfgReject);
    check(fault_pair == FaultPairFault, "clear dropped the fault pair");
    fire(FsCfgReject);
    tick(2);
    check(safe_state, "a repeated class 2 event did not re-enter the safe state");
    engine_clear();
    tick(2);

    // clear and a new event in one cycle, the event wins
    pulse_source(FsCfgReject);
    clear = 1'b1;
    tick();
    clear = 1'b0;
    release_sources();
    tick(2);
    check(safe_state, "clear beat a same-cycle class 2 event");
    engine_clear();
    tick(2);
    reg_write(RegFaultClass1, 32'h555);
    clear_all_status();

    // raising the class of a bit that is already set
    fire(FsRecRetry);
    tick(3);
    check(!safe_state, "class 1 entered the safe state");
    reg_write(RegFaultClass0, 32'h5545_5555 | (32'h2 << (2 * FsRecRetry)));
    tick(3);
    check(safe_state, "raising a set bit to class 2 did not enter the safe state");
    engine_clear();
    reg_write(RegFaultClass0, 32'h5545_5555);
    clear_all_status();
    tick(2);
    check(fault_pair == FaultPairIdle && !safe_state, "reactions left over");
  endtask

  task automatic test_first_fault();
    $display("test: first fault capture");
    pulse_source(FsE2eLength, 4'd7);
    pulse_source(FsRecRetry);
    tick();
    release_sources();
    fire(FsE2eCrc, 4'd2);
    tick(2);
    reg_expect(RegFaultFirst, 32'h8000_0000 | (32'd7 << 8) | FsE2eLength);
    reg_write(RegFaultStatus, 32'h1 << FsE2eLength);
    reg_expect(RegFaultFirst, 32'h8000_0000 | (32'd7 << 8) | FsE2eLength);
    reg_write(RegFaultStatus, 32'h3F_FFFF);
    reg_expect(RegFaultFirst, 32'h0);

    fire(FsAxiStray);
    fire(FsE2eResync, 4'd9);
    fire(FsE2eId, 4'd1);
    tick(2);
    reg_expect(RegFaultFirst, 32'h8000_0000 | (32'd9 << 8) | FsAxiStray);
    reg_expect(RegFaultStatus, (32'h1 << FsAxiStray) | (32'h1 << FsE2eResync) | (32'h1 << FsE2eId));

    // a clear that meets a new event keeps the capture
    pulse_source(FsCbLoad);
    reg_write(RegFaultStatus, 32'h3F_FFFF);
    release_sources();
    reg_expect(RegFaultFirst, 32'h8000_0000 | (32'd9 << 8) | FsAxiStray);
    reg_write(RegFaultStatus, 32'h3F_FFFF);
    reg_expect(RegFaultFirst, 32'h0);
    fire(FsCbLoad);
    tick(2);
    reg_expect(RegFaultFirst, 32'h8000_0000 | FsCbLoad);
    clear_all_status();
  endtask

  // alive windows, configured through the registers
  task automatic alive_config(int s, int increment, int win_min, int win_max);
    reg_write(alive_reg(s, OffAliveCtrl), 32'(increment) << 8);
    reg_write(alive_reg(s, OffAliveWinMin), 32'(win_min));
    reg_write(alive_reg(s, OffAliveWinMax), 32'(win_max));
    reg_write(alive_reg(s, OffAliveCtrl), (32'(increment) << 8) | 32'h1);
  endtask

  task automatic expect_alive_fault(int s, longint judged, bit [3:0] kinds, int prior);
    tick(3);
    check(fault_count[s] == prior + 1, $sformatf(
          "alive %0d: %0d faults, expected one", s, fault_count[s] - prior));
    check(fault_cycle[s] == judged + AliveInputDelay, $sformatf(
          "alive %0d: fault judged in cycle %0d, expected %0d",
          s,
          fault_cycle[s],
          judged + AliveInputDelay
          ));
    check(fault_kinds[s] == kinds, $sformatf(
          "alive %0d: kinds %b, expected %b", s, fault_kinds[s], kinds));
  endtask

  task automatic test_alive_edges();
    longint armed;
    int prior;
    longint win_min = 6;
    longint win_max = 20;
    $display("test: alive window edges");
    clear_all_status();
    alive_config(0, 1, int'(win_min), int'(win_max));

    // strobe exactly at WIN_MAX passes
    prior = fault_count[0];
    armed = cycle;
    strobe(0, 8'd40);
    strobe_at(0, armed + win_max, 8'd41);
    strobe_at(0, armed + 2 * win_max, 8'd42);
    tick(4);
    check(fault_count[0] == prior, "strobes at WIN_MAX faulted");

    // none by WIN_MAX + 1 expires in exactly that cycle
    armed = armed + 2 * win_max;
    wait_until(armed + win_max + 1);
    expect_alive_fault(0, armed + win_max + 1, 4'b1000, prior);

    // rearm, then early at WIN_MIN - 1 and a pass at WIN_MIN
    prior = fault_count[0];
    armed = cycle;
    strobe(0, 8'd50);
    strobe_at(0, armed + win_min, 8'd51);
    tick(3);
    check(fault_count[0] == prior, "strobe at WIN_MIN faulted");
    armed = armed + win_min;
    strobe_at(0, armed + win_min - 1, 8'd52);
    expect_alive_fault(0, armed + win_min - 1, 4'b0100, prior);

    // stall
    prior = fault_count[0];
    armed = cycle;
    strobe(0, 8'd60);
    strobe_at(0, armed + 10, 8'd60);
    expect_alive_fault(0, armed + 10, 4'b0001, prior);

    // jump, and a stall that is also early
    prior = fault_count[0];
    armed = cycle;
    strobe(0, 8'd70);
    strobe_at(0, armed + 10, 8'd72);
    expect_alive_fault(0, armed + 10, 4'b0010, prior);
    prior = fault_count[0];
    armed = cycle;
    strobe(0, 8'd80);
    strobe_at(0, armed + 2, 8'd80);
    expect_alive_fault(0, armed + 2, 4'b0101, prior);

    // a late strobe is an expiry and does not arm
    prior = fault_count[0];
    armed = cycle;
    strobe(0, 8'd90);
    strobe_at(0, armed + win_max + 1, 8'd91);
    expect_alive_fault(0, armed + win_max + 1, 4'b1000, prior);
    prior = fault_count[0];
    armed = cycle;
    strobe(0, 8'd5);
    strobe_at(0, armed + 10, 8'd6);
    tick(3);
    check(fault_count[0] == prior, "source did not rearm after an expiry");

    // wrap from 255 to 0, starting disarmed
    reg_write(alive_reg(0, OffAliveCtrl), 32'h100);
    reg_write(alive_reg(0, OffAliveCtrl), 32'h101);
    prior = fault_count[0];
    armed = cycle;
    strobe(0, 8'd254);
    strobe_at(0, armed + 10, 8'd255);
    strobe_at(0, armed + 20, 8'd0);
    strobe_at(0, armed + 30, 8'd1);
    tick(3);
    check(fault_count[0] == prior, "wrap 255 to 0 faulted");

    // increment of 3 with a wrap, on another source
    alive_config(3, 3, 0, 5);
    prior = fault_count[3];
    armed = cycle;
    strobe(3, 8'd250);
    strobe_at(3, armed + 1, 8'd253);
    strobe_at(3, armed + 6, 8'd0);
    tick(3);
    check(fault_count[3] == prior, "increment 3 wrap faulted");
    prior = fault_count[3];
    armed = armed + 6;
    strobe_at(3, armed + 5, 8'd4);
    expect_alive_fault(3, armed + 5, 4'b0010, prior);

    // a disabled source is not monitored and rearms on enable
    reg_write(alive_reg(3, OffAliveCtrl), 32'h300);
    tick(20);
    prior = fault_count[3];
    strobe(3, 8'd7);
    tick(10);
    check(fault_count[3] == prior, "disabled source faulted");

    reg_expect(alive_reg(0, OffAliveStatus), 32'hF);
    reg_expect(alive_reg(3, OffAliveStatus), 32'h2);
    reg_expect(RegFaultStatus, 32'hF << FsAliveStall);
    reg_write(alive_reg(0, OffAliveCtrl), 32'h100);
    clear_all_status();
  endtask

  // a stall at the port must move the fault pair within the specification's 32 cycles
  task automatic test_alive_pair();
    longint start;
    longint seen;
    $display("test: fault pair after an alive stall");
    clear_all_status();
    alive_config(1, 1, 0, 100);
    strobe(1, 8'd10);
    tick(5);
    check(fault_pair == FaultPairIdle, "fault pair left idle before the stall");
    start = cycle;
    strobe(1, 8'd10);
    seen = -1;
    for (int i = 0; i < 40; i++) begin
      if (seen < 0 && fault_pair != FaultPairIdle) seen = cycle;
      tick();
    end
    check(seen >= 0 && seen - start <= AlivePairMax, $sformatf(
          "fault pair %0d cycles after the stall strobe", seen - start));
    $display("  fault pair left idle %0d cycles after the stall strobe", seen - start);
    reg_write(alive_reg(1, OffAliveCtrl), 32'h100);
    clear_all_status();
  endtask

  task automatic test_poison_and_irq();
    int prior;
    longint armed;
    $display("test: ring poisoning and interrupts");
    reg_write(RegPoisonRings, 32'h8421);
    alive_config(2, 1, 0, 3);
    tick(10);
    check(poison_rings == '0, "poisoned without an alive fault");
    armed = cycle;
    prior = fault_count[2];
    strobe(2, 8'd1);
    wait_until(armed + 4);
    expect_alive_fault(2, armed + 4, 4'b1000, prior);
    tick(int'(AliveInputDelay));
    check(poison_rings == 4'b0100, $sformatf("poison rings %b", poison_rings));
    reg_write(alive_reg(2, OffAliveCtrl), 32'h100);
    reg_write(alive_reg(2, OffAliveStatus), 32'h8);
    tick(3);
    check(poison_rings == '0, "poisoning stayed after the alive status clear");
    reg_write(RegPoisonRings, 32'h0);

    clear_all_status();
    done_event = 4'b1000;
    tick();
    done_event = '0;
    tick(3);
    check(!irq_done, "done interrupt while disabled");
    reg_write(RegIrqEnable, 32'h108);
    tick(3);
    check(irq_done && !irq_error, "done interrupt missing");
    reg_write(RegIrqEnable, 32'h104);
    tick(3);
    check(!irq_done, "done interrupt not masked");
    fire(FsEccCorr);
    tick(4);
    check(irq_error, "error interrupt missing for class 0");
    reg_write(RegIrqStatus, 32'h100);
    tick(3);
    check(!irq_error, "error interrupt kept after the clear");
    reg_write(RegIrqEnable, 32'h0);
    clear_all_status();
  endtask

  task automatic stall_stage(int stage, int cycles);
    stage_mon[stage].busy  = 1'b1;
    stage_mon[stage].moved = 1'b0;
    tick(cycles);
    stage_mon[stage].moved = 1'b1;
    tick();
    stage_mon[stage] = '0;
  endtask

  task automatic test_watchdog();
    int bound = 12;
    int strobes;
    logic [7:0] count;
    $display("test: stage watchdogs");
    clear_all_status();
    watchdog_bound = 24'(bound);
    stall_stage(StageQr, bound);
    stall_stage(StageQr, bound);
    tick(4);
    reg_expect(RegFaultStatus, 32'h0);
    check(!own_hold, "watchdog fired at the bound");

    // a hang holds the own counter while it lasts
    own_check_on = 1'b0;
    stage_mon[StageMatch].busy = 1'b1;
    stage_mon[StageMatch].moved = 1'b0;
    tick(bound + 4);
    reg_expect(RegFaultStatus, 32'h1 << FsWatchdog);
    reg_expect(RegSafeStatus, 32'h2);
    check(own_hold, "own counter not held");
    count   = own_count;
    strobes = own_strobes;
    tick(2 * own_period_expected + 10);
    check(own_count == count && own_strobes == strobes, "own counter moved while held");

    // one pulse per hang, counted through the error interrupt, and the hold stays while any
    // tripped stage still hangs
    reg_write(RegFaultStatus, 32'h1 << FsWatchdog);
    reg_write(RegIrqStatus, 32'h100);
    stage_mon[StageCov].busy = 1'b1;
    tick(3 * bound);
    reg_expect(RegFaultStatus, 32'h1 << FsWatchdog);
    reg_write(RegFaultStatus, 32'h1 << FsWatchdog);
    tick(3 * bound);
    reg_expect(RegFaultStatus, 32'h0);
    stage_mon[StageMatch].moved = 1'b1;
    tick();
    stage_mon[StageMatch] = '0;
    tick(4);
    check(own_hold, "hold ended while a tripped stage still hangs");
    reg_expect(RegSafeStatus, 32'h2);
    check(own_count == count && own_strobes == strobes, "own counter moved while held");

    // the last tripped stage goes idle, and the counter resumes a whole period later
    stage_mon[StageCov] = '0;
    begin
      longint released;
      while (own_hold) tick();
      released = cycle;
      reg_expect(RegSafeStatus, 32'h0);
      while (!own_strobe) begin
        tick();
        if (cycle - released > 2 * own_period_expected) break;
      end
      check(cycle - released == longint'(own_period_expected), $sformatf(
            "first own step %0d cycles after the hold, period %0d",
            cycle - released,
            own_period_expected
            ));
      tick();
      check(own_count == 8'(count + 8'd1), "own counter did not resume from its held value");
    end
    own_expect(own_period_expected);

    // an engine reset also ends the hold
    stage_mon[StageQr].busy = 1'b1;
    tick(bound + 4);
    check(own_hold, "own counter not held by the second hang");
    engine_clear();
    stage_mon[StageQr] = '0;
    tick(2);
    check(!own_hold, "clear did not release the own counter");
    reg_expect(RegSafeStatus, 32'h0);
    own_check_on = 1'b0;
    strobes = own_strobes;
    tick(2 * own_period_expected + 2);
    check(own_strobes >= strobes + 2, "own counter did not resume");
    own_expect(own_period_expected);
    clear_all_status();

    // in the safe state every watchdog stays cleared
    reg_write(RegFaultClass0, 32'h5545_5555 | (32'h2 << (2 * FsAxiWrite)));
    fire(FsAxiWrite);
    tick(3);
    check(safe_state, "safe state not entered");
    own_expect(1000);
    for (int i = 0; i < NumStages; i++) stage_mon[i].busy = 1'b1;
    tick(30 * bound);
    for (int i = 0; i < NumStages; i++) stage_mon[i] = '0;
    check(!own_hold, "watchdog held the own counter in the safe state");
    reg_expect(RegFaultStatus, 32'h1 << FsAxiWrite);
    engine_clear();
    reg_write(RegFaultClass0, 32'h5545_5555);
    clear_all_status();
  endtask

  task automatic test_own_counter();
    logic [7:0] count;
    int strobes;
    $display("test: own alive counter");
    reg_write(RegOwnAlive, 32'd7);
    own_expect(7);
    count   = own_count;
    strobes = own_strobes;
    tick(7 * 300);
    check(own_strobes - strobes == 300, $sformatf(
          "%0d own strobes in 300 periods", own_strobes - strobes));
    check(own_count == 8'(count + 8'd44), "own counter did not wrap through 256");
    reg_write(RegOwnAlive, 32'd1);
    own_expect(1);
    tick(50);
    reg_write(RegOwnAlive, 32'd1000);
    own_expect(1000);
  endtask

  // random strobes against the reference model
  task automatic test_alive_random(int unsigned seed);
    int unsigned state;
    byte unsigned counts[NumAlive];
    int win_min[NumAlive];
    int win_max[NumAlive];
    int increment[NumAlive];
    int faults_before;
    int faults_after;
    $display("test: random alive traffic");
    state = seed;
    faults_before = 0;
    faults_after = 0;
    for (int s = 0; s < NumAlive; s++) begin
      faults_before += fault_count[s];
      win_min[s] = 1 + s;
      win_max[s] = 8 + 3 * s;
      increment[s] = s + 1;
      counts[s] = 8'(17 * s);
      alive_config(s, increment[s], win_min[s], win_max[s]);
    end
    for (int i = 0; i < 20000; i++) begin
      for (int s = 0; s < NumAlive; s++) begin
        state = state * 1103515245 + 12345;
        alive_strobe[s] = (state[27:24] < 4'd3);
        if (alive_strobe[s]) begin
          state = state * 1103515245 + 12345;
          if (state[27:24] == 4'd0) counts[s] = counts[s];
          else if (state[27:24] == 4'd1) counts[s] = counts[s] + 8'd5;
          else counts[s] = counts[s] + 8'(increment[s]);
          alive_count[s] = counts[s];
        end
      end
      tick();
    end
    alive_strobe = '0;
    tick(3);
    for (int s = 0; s < NumAlive; s++) begin
      faults_after += fault_count[s];
      reg_write(alive_reg(s, OffAliveCtrl), 32'h100);
    end
    check(faults_after - faults_before > 100, "random traffic raised too few alive faults");
    $display("  %0d alive faults checked against the model", faults_after - faults_before);
    clear_all_status();
  endtask

  // reset in the middle of traffic
  task automatic test_mid_reset();
    $display("test: reset under traffic");
    reg_write(RegFaultClass0, 32'hFFFF_FFFF);
    reg_write(RegOwnAlive, 32'd5);
    own_expect(5);
    alive_config(1, 2, 1, 4);
    strobe(1, 8'd3);
    fire(FsAxiRead);
    stage_mon[StagePeak].busy = 1'b1;
    tick(2);
    check(safe_state, "safe state not entered before the reset");
    own_check_on = 1'b0;
    alive_strobe[1] = 1'b1;
    alive_count[1] = 8'd5;
    rst_n = 1'b0;
    tick();
    apply_reset(2);
    own_expect(1000);
    check(fault_pair == FaultPairIdle && !safe_state && !own_hold, "reset left a reaction");
    test_reset_values();
  endtask

  // codebook ECC counts and the last word
  task automatic ecc_pulse(bit uncorr, logic [1:0] bank, logic [8:0] addr);
    cb_fault.ecc_corr   = !uncorr;
    cb_fault.ecc_uncorr = uncorr;
    cb_fault.ecc_bank   = bank;
    cb_fault.ecc_addr   = addr;
    tick();
    cb_fault = '0;
  endtask

  task automatic test_ecc();
    logic [31:0] rdata;
    bit error;
    $display("test: ECC counts");
    clear_all_status();
    reg_expect(RegEccCorr, 32'd2);
    reg_expect(RegEccUncorr, 32'd1);
    reg_write(RegEccCorr, 32'h0);
    reg_write(RegEccUncorr, 32'h0);
    ecc_pulse(1'b0, 2'd2, 9'h1A5);
    reg_expect(RegEccCorr, 32'd1);
    reg_expect(RegEccLast, 32'h8002_01A5);
    for (int i = 0; i < 3; i++) ecc_pulse(1'b0, 2'd0, 9'(i));
    reg_expect(RegEccCorr, 32'd4);
    reg_expect(RegEccUncorr, 32'd0);
    ecc_pulse(1'b1, 2'd1, 9'h007);
    reg_expect(RegEccUncorr, 32'd1);
    reg_expect(RegEccLast, 32'hC001_0007);
    reg_expect(RegFaultStatus, (32'h1 << FsEccCorr) | (32'h1 << FsEccUncorr));

    // the counts ignore the enables, a write clears, a same-cycle word counts after the clear
    reg_write(RegFaultEnable, 32'h3F_FFFF & ~(32'h1 << FsEccCorr));
    ecc_pulse(1'b0, 2'd3, 9'h1FF);
    reg_expect(RegEccCorr, 32'd5);
    reg_write(RegFaultEnable, 32'h3F_FFFF);
    reg_write(RegEccCorr, 32'h1234);
    reg_expect(RegEccCorr, 32'd0);
    reg_expect(RegEccUncorr, 32'd1);
    reg_expect(RegEccLast, 32'h8003_01FF);
    cb_fault.ecc_uncorr = 1'b1;
    cb_fault.ecc_addr   = 9'h010;
    reg_access(1'b1, RegEccUncorr, 32'h0, rdata, error);
    cb_fault = '0;
    check(!error, "ECC_UNCORR write refused");
    reg_expect(RegEccUncorr, 32'd1);
    reg_expect(RegEccLast, 32'hC000_0010);
    engine_clear();
    reg_expect(RegEccUncorr, 32'd1);
    reg_write(RegEccUncorr, 32'h0);
    reg_expect(RegEccUncorr, 32'd0);
    clear_all_status();
  endtask

  task automatic test_bus_timeout();
    $display("test: bus timeout source");
    fire(FsBusTimeout);
    tick(3);
    reg_expect(RegFaultStatus, 32'h1 << FsBusTimeout);
    reg_expect(RegFaultFirst, 32'h8000_0000 | FsBusTimeout);
    reg_expect(RegIrqStatus, 32'h100);
    check(fault_pair == FaultPairFault && !safe_state, "bus timeout is not class 1 at reset");
    tick(50);
    reg_expect(RegFaultStatus, 32'h1 << FsBusTimeout);
    check(fault_pair == FaultPairFault, "bus timeout status did not stick");
    reg_write(RegFaultStatus, 32'h1 << FsBusTimeout);
    tick(3);
    reg_expect(RegFaultStatus, 32'h0);
    check(fault_pair == FaultPairIdle, "fault pair kept after the clear");
    clear_all_status();

    // masked
    reg_write(RegFaultEnable, 32'h3F_FFFF & ~(32'h1 << FsBusTimeout));
    fire(FsBusTimeout);
    tick(4);
    reg_expect(RegFaultStatus, 32'h0);
    reg_expect(RegIrqStatus, 32'h0);
    check(fault_pair == FaultPairIdle, "masked bus timeout reacted");
    reg_write(RegFaultEnable, 32'h3F_FFFF);

    // status only
    reg_write(RegFaultClass1, 32'h555 & ~(32'h3 << (2 * (FsBusTimeout - 16))));
    reg_expect(RegFaultClass1, 32'h155);
    fire(FsBusTimeout);
    tick(4);
    reg_expect(RegFaultStatus, 32'h1 << FsBusTimeout);
    check(fault_pair == FaultPairIdle && !safe_state, "class 0 bus timeout reacted");
    clear_all_status();

    // safe state
    reg_write(RegFaultClass1, 32'h555 | (32'h2 << (2 * (FsBusTimeout - 16))));
    reg_expect(RegFaultClass1, 32'hD55);
    fire(FsBusTimeout);
    tick(3);
    check(fault_pair == FaultPairFault && safe_state,
          "class 3 bus timeout did not enter the safe state");
    engine_clear();
    tick(2);
    check(!safe_state, "clear did not leave the safe state");
    reg_write(RegFaultClass1, 32'h555);
    clear_all_status();
  endtask

  task automatic test_prog_error();
    $display("test: programming error source");
    clear_all_status();
    fire(FsProgError);
    tick(3);
    reg_expect(RegFaultStatus, 32'h1 << FsProgError);
    reg_expect(RegFaultFirst, 32'h8000_0000 | FsProgError);
    check(fault_pair == FaultPairFault && !safe_state, "programming error reaction");
    clear_all_status();
    tick(2);
    check(fault_pair == FaultPairIdle, "fault pair kept after the clear");
  endtask

  // self-test timer, requests and the engine clear
  function automatic logic [31:0] st_status(bit pending, bit busy, int outcome, logic [7:0] fault);
    return {16'b0, fault, 4'b0, 2'(outcome), busy, pending};
  endfunction

  task automatic admit_self_test();
    check(st_pending, "admission without a pending self-test");
    st_admit = 1'b1;
    tick();
    st_admit = 1'b0;
  endtask

  task automatic test_st_timer();
    longint start;
    longint seen;
    int unsigned interval = 40;
    $display("test: self-test timer");
    clear_all_status();
    reg_write(RegStInterval, interval);
    reg_expect(RegStInterval, interval);
    tick(3 * interval);
    check(!st_pending, "expiry with the timer disabled");

    // first expiry exactly one interval after the enable
    reg_write(RegStCtrl, 32'h1);
    start = cycle;
    seen  = -1;
    while (seen < 0 && cycle < start + 4 * interval) begin
      if (st_pending) seen = cycle;
      else tick();
    end
    check(seen - start == longint'(interval), $sformatf(
          "first expiry after %0d cycles, interval %0d", seen - start, interval));
    reg_expect(RegStStatus, st_status(1, 0, 0, 0));
    check(st_busy, "pending self-test not busy");

    // expiries while pending are overruns
    wait_until(start + 3 * interval + 2);
    reg_expect(RegStOverrun, 32'd2);
    admit_self_test();
    reg_expect(RegStStatus, st_status(0, 1, 0, 0));
    check(!st_pending && st_busy, "admitted self-test outputs");
    wait_until(start + 4 * interval + 2);
    reg_expect(RegStOverrun, 32'd3);
    reg_write(RegStCtrl, 32'h0);
    reg_write(RegStCtrl, 32'h2);
    reg_expect(RegStOverrun, 32'd4);
    reg_expect(RegStCtrl, 32'h0);

    // the engine clear drops a busy self-test without an outcome
    engine_clear();
    reg_expect(RegStStatus, st_status(0, 0, 0, 0));
    check(!st_busy, "busy after the engine clear");
    reg_expect(RegStPass, 32'd0);
    reg_expect(RegStMismatch, 32'd0);
    reg_expect(RegStSkip, 32'd0);

    // trigger, a second trigger, cancel, and trigger with cancel
    reg_write(RegStCtrl, 32'h2);
    reg_expect(RegStStatus, st_status(1, 0, 0, 0));
    reg_write(RegStCtrl, 32'h2);
    reg_expect(RegStOverrun, 32'd5);
    engine_clear();
    reg_expect(RegStStatus, st_status(1, 0, 0, 0));
    reg_write(RegStCtrl, 32'h4);
    reg_expect(RegStStatus, st_status(0, 0, 0, 0));
    check(!st_pending && !st_busy, "cancel left the self-test pending");
    reg_write(RegStCtrl, 32'h6);
    reg_expect(RegStStatus, st_status(0, 0, 0, 0));
    reg_expect(RegStOverrun, 32'd5);

    // expiries at a short interval while pending
    reg_write(RegStCtrl, 32'h2);
    reg_write(RegStInterval, 3);
    reg_write(RegStCtrl, 32'h1);
    tick(5);
    reg_write(RegStCtrl, 32'h0);
    reg_expect(RegStStatus, st_status(1, 0, 0, 0));
    reg_write(RegStCtrl, 32'h4);
    reg_write(RegStOverrun, 32'h0);
    reg_expect(RegStOverrun, 32'd0);

    // an expiry meeting a trigger, then a cancel, in one cycle
    reg_write(RegStInterval, 32'd30);
    reg_write(RegStCtrl, 32'h1);
    start = cycle;
    wait_until(start + 29);
    reg_write(RegStCtrl, 32'h3);
    reg_expect(RegStStatus, st_status(1, 0, 0, 0));
    reg_expect(RegStOverrun, 32'd1);
    wait_until(start + 59);
    reg_write(RegStCtrl, 32'h5);
    reg_expect(RegStStatus, st_status(1, 0, 0, 0));
    reg_expect(RegStOverrun, 32'd1);
    reg_write(RegStCtrl, 32'h4);
    reg_expect(RegStStatus, st_status(0, 0, 0, 0));
    reg_write(RegStOverrun, 32'h0);

    // an expiry in the cycle that clears ENABLE is taken, and the timer stops
    reg_write(RegStCtrl, 32'h1);
    start = cycle;
    wait_until(start + 29);
    reg_write(RegStCtrl, 32'h0);
    reg_expect(RegStStatus, st_status(1, 0, 0, 0));
    reg_write(RegStCtrl, 32'h4);
    tick(2 * 30);
    reg_expect(RegStStatus, st_status(0, 0, 0, 0));
    reg_expect(RegStOverrun, 32'd0);

    // an expiry in the cycle of an ST_INTERVAL write is taken, and the count restarts
    reg_write(RegStCtrl, 32'h1);
    start = cycle;
    wait_until(start + 29);
    reg_write(RegStInterval, 32'd40);
    reg_expect(RegStStatus, st_status(1, 0, 0, 0));
    wait_until(start + 62);
    reg_expect(RegStOverrun, 32'd0);
    wait_until(start + 70);
    reg_expect(RegStOverrun, 32'd1);
    reg_write(RegStCtrl, 32'h4);
    reg_write(RegStOverrun, 32'h0);
    reg_write(RegStInterval, 32'd450_000);
    reg_expect(RegFaultStatus, 32'h0);
  endtask

  // signature model: zlib CRC-32 over the score bytes and record payload bytes 8 to 47
  function automatic logic [31:0] crc32_bytes(byte unsigned data[$]);
    logic [31:0] crc = 32'hFFFF_FFFF;
    foreach (data[i]) begin
      crc ^= 32'(data[i]);
      repeat (8) crc = crc[0] ? ((crc >> 1) ^ 32'hEDB8_8320) : (crc >> 1);
    end
    return ~crc;
  endfunction

  function automatic void push_le(ref byte unsigned data[$], input logic [31:0] value,
                                  input int bytes);
    for (int b = 0; b < bytes; b++) data.push_back(value[8*b+:8]);
  endfunction

  logic [ScoreW-1:0] st_scores[$];

  function automatic logic [31:0] expected_signature(
      hd_job_t job, hd_peak_t [Cfg.NumAngles-1:0] peaks, int count, hd_weights_t weights);
    byte unsigned data[$];
    logic [7:0] edges = '0;
    foreach (st_scores[i]) push_le(data, st_scores[i], 4);
    for (int p = 0; p < count; p++) edges[p] = peaks[p].edge_flag;
    data.push_back(8'(job.rank));
    data.push_back(8'(count));
    data.push_back(job.exponent);
    data.push_back(edges);
    push_le(data, 32'h0, 4);
    for (int p = 0; p < 4; p++) begin
      if (p < count) begin
        push_le(data, 32'(peaks[p].index), 2);
        push_le(data, 32'(peaks[p].offset), 2);
        push_le(data, peaks[p].score, 4);
      end else begin
        push_le(data, 32'h0, 4);
        push_le(data, 32'h0, 4);
      end
    end
    // with WEIGHTS and an ok status, the record words of each angle below the peak count
    if (job.weights && weights.status == WeightsOk) begin
      for (int k = 0; k < count; k++) begin
        push_le(data, {24'h0, weights.exponent[k]}, 4);
        for (int n = 0; n < Cfg.NumCh; n++) push_le(data, weights.weight[k][n], 4);
      end
    end
    return crc32_bytes(data);
  endfunction

  // one self-test job through the score stream and the result port
  task automatic run_self_test(int unsigned seed, logic [7:0] fault, output logic [31:0] signature,
                               output longint finish, input bit weights = 1'b0,
                               input hd_wstatus_e wstatus = WeightsNone);
    int unsigned state = seed;
    int count;
    int words;
    hd_job_t job = '0;
    hd_peak_t [Cfg.NumAngles-1:0] peaks;
    hd_weights_t job_weights;
    longint handshake;
    reg_write(RegStCtrl, 32'h2);
    admit_self_test();
    st_scores.delete();
    for (int i = 0; i < 40; i++) begin
      state = state * 1103515245 + 12345;
      score = 32'(state) ^ 32'(i << 20);
      score_self_test = state[3:0] != 4'd0;
      score_valid = state[6:4] != 3'd0;
      score_ready = state[9:7] != 3'd0;
      if (score_valid && score_ready && score_self_test) st_scores.push_back(score);
      tick();
    end
    score_valid = 1'b0;
    tick(20);
    state = state * 1103515245 + 12345;
    count = int'(state[5:4]) % (Cfg.NumAngles + 1);
    job.self_test = 1'b1;
    job.fault = fault;
    job.rank = 4'(state[11:8]);
    job.exponent = -8'sd3;
    job.tag = 32'hFFFF_FFFF;
    job.ring_idx = 16'hBEEF;
    for (int p = 0; p < Cfg.NumAngles; p++) begin
      state = state * 1103515245 + 12345;
      peaks[p].index = CodeIdxW'(state);
      peaks[p].offset = 16'(state >> 10);
      peaks[p].score = 32'(state) * 7;
      peaks[p].edge_flag = state[3];
    end
    // weights in every entry, also past the build's angles and channels and without WEIGHTS
    job.weights = weights;
    if (weights && count == 0) count = 1;
    for (int k = 0; k < WeightsMaxAngles; k++) begin
      state = state * 1103515245 + 12345;
      job_weights.exponent[k] = 8'(state >> 7);
      for (int n = 0; n < WeightsMaxCh; n++) begin
        state = state * 1103515245 + 12345;
        job_weights.weight[k][n] = hd_cplx16_t'(state ^ (state << 13));
      end
    end
    job_weights.status = wstatus;
    signature = expected_signature(job, peaks, count, job_weights);
    words = 10 + ((weights && wstatus == WeightsOk) ? count * (1 + Cfg.NumCh) : 0);

    // a non-self-test result and a result without ready are ignored
    result_job = job;
    result_job.self_test = 1'b0;
    result_valid = 1'b1;
    result_ready = 1'b1;
    tick();
    result_job     = job;
    result_peaks   = peaks;
    result_count   = 3'(count);
    result_weights = job_weights;
    result_ready   = 1'b0;
    tick(3);
    result_ready = 1'b1;
    tick();
    handshake = cycle - 1;
    result_valid = 1'b0;
    result_ready = 1'b0;
    result_peaks = '0;
    result_count = '0;
    result_weights = '0;
    while (st_busy && cycle < handshake + 200) tick();
    finish = cycle - 1;
    check(finish - handshake <= 6 + longint'(words), $sformatf(
          "outcome %0d cycles after the result, %0d words", finish - handshake, words));
  endtask

  task automatic test_st_signature(int unsigned seed);
    logic [31:0] signature;
    logic [31:0] again;
    logic [31:0] rdata;
    longint finish;
    byte unsigned check_value[$];
    string text = "123456789";
    $display("test: self-test signature");
    foreach (text[i]) check_value.push_back(text[i]);
    check(crc32_bytes(check_value) == 32'hCBF4_3926, "signature model check value");
    clear_all_status();

    // setup registers reach the job fields
    reg_write(RegStAddrLo, 32'h1234_5640);
    reg_write(RegStAddrHi, 32'hFFFF_FF9A);
    reg_write(RegStShape, 32'h0104_0810);
    reg_write(RegStShape2, 32'h0210_2040);
    reg_write(RegStCodebook, 32'h4000_0100);
    reg_write(RegStExpSig, 32'h0);
    reg_expect(RegStAddrHi, 32'h9A);
    check(
        st_desc.snap_addr_lo == 32'h1234_5640 && st_desc.snap_addr_hi == 32'h9A &&
          st_desc.num_ch == 8'h10 && st_desc.num_basis == 8'h08 && st_desc.num_angles == 8'h04 &&
          st_desc.num_sub == 8'h01 && st_desc.num_snap == 8'h40 && st_desc.num_virt == 8'h20 &&
          st_desc.bank == 8'h10 && st_desc.flags == 8'h02 && st_desc.cw_count == 16'h0100 &&
          st_desc.thr_frac == 16'h4000 && st_desc.tag == '0 && st_desc.reserved == '0,
        "self-test fields");

    // first run against a zero expectation, then the known answer
    run_self_test(seed + 11, FaultNone, signature, finish);
    reg_expect(RegStLastSig, signature);
    reg_expect(RegStStatus, st_status(0, 0, 2, 0));
    reg_expect(RegStMismatch, 32'd1);
    reg_expect(RegStPass, 32'd0);
    reg_expect(RegFaultStatus, 32'h1 << FsStMismatch);
    check(fault_pair == FaultPairFault, "mismatch did not raise the fault pair");
    clear_all_status();
    reg_write(RegStExpSig, signature);
    run_self_test(seed + 11, FaultNone, again, finish);
    check(again == signature, "the same job gave another signature");
    reg_expect(RegStStatus, st_status(0, 0, 1, 0));
    reg_expect(RegStPass, 32'd1);
    reg_expect(RegStMismatch, 32'd1);
    reg_expect(RegFaultStatus, 32'h0);

    // a poisoned self-test is skipped and keeps the last signature
    run_self_test(seed + 12, FaultSnapCrc, again, finish);
    reg_expect(RegStStatus, st_status(0, 0, 3, FaultSnapCrc));
    reg_expect(RegStSkip, 32'd1);
    reg_expect(RegStMismatch, 32'd1);
    reg_expect(RegStLastSig, signature);
    reg_expect(RegFaultStatus, 32'h1 << FsStSkip);
    clear_all_status();

    // other data gives another signature and a mismatch
    run_self_test(seed + 13, FaultNone, again, finish);
    check(again != signature, "different scores gave the same signature");
    reg_expect(RegStLastSig, again);
    reg_expect(RegStMismatch, 32'd2);
    reg_read(RegStStatus, rdata);
    check(rdata == st_status(0, 0, 2, FaultSnapCrc), $sformatf("ST_STATUS %08h", rdata));
    for (logic [11:0] a = RegStPass; a <= RegStOverrun; a += 12'h4) begin
      reg_write(a, 32'hFFFF_FFFF);
      reg_expect(a, 32'h0);
    end
    clear_all_status();
  endtask

  task automatic test_st_weights(int unsigned seed);
    logic [31:0] plain;
    logic [31:0] signature;
    logic [31:0] again;
    logic [31:0] rdata;
    longint finish;
    $display("test: self-test with WEIGHTS");
    clear_all_status();

    // ST_MVDR fields reach the job
    reg_write(RegStMvdr, 32'hFFFF_FFFF);
    reg_expect(RegStMvdr, 32'h8000_FFFF);
    check(st_weights && st_desc.load_frac == 16'hFFFF, "ST_MVDR fields at the job");
    reg_write(RegStMvdr, 32'h7F00_1234);
    reg_expect(RegStMvdr, 32'h0000_1234);
    check(!st_weights && st_desc.load_frac == 16'h1234, "ST_MVDR fields at the job");
    reg_write(RegStMvdr, 32'h8000_0100);
    check(st_weights && st_desc.load_frac == 16'h0100, "ST_MVDR fields at the job");

    // the same job without WEIGHTS, then with it: the weights extend the signature
    reg_write(RegStExpSig, 32'h0);
    run_self_test(seed + 21, FaultNone, plain, finish);
    reg_expect(RegStLastSig, plain);
    run_self_test(seed + 21, FaultNone, signature, finish, 1'b1, WeightsOk);
    check(signature != plain, "the weights did not change the signature");
    reg_expect(RegStLastSig, signature);
    reg_write(RegStExpSig, signature);
    run_self_test(seed + 21, FaultNone, again, finish, 1'b1, WeightsOk);
    reg_expect(RegStLastSig, signature);
    reg_read(RegStStatus, rdata);
    check(rdata[3:2] == 2'd1, $sformatf("ST_STATUS %08h after the known answer", rdata));

    // a singular or empty status signs no weights
    run_self_test(seed + 21, FaultNone, again, finish, 1'b1, WeightsSingular);
    check(again == plain, "a singular status changed the signature model");
    reg_expect(RegStLastSig, plain);
    run_self_test(seed + 21, FaultNone, again, finish, 1'b1, WeightsNone);
    reg_expect(RegStLastSig, plain);

    // other seeds, every peak count
    for (int i = 0; i < 8; i++) begin
      run_self_test(seed + 30 + i, FaultNone, again, finish, 1'b1, WeightsOk);
      reg_expect(RegStLastSig, again);
    end
    reg_write(RegStMvdr, 32'h0);
    clear_all_status();
  endtask

  task automatic test_watchdog_mvdr();
    int bound = 12;
    logic [WatchdogW-1:0] saved_bound = watchdog_bound;
    $display("test: watchdog of the weights stage");
    clear_all_status();
    watchdog_bound = 24'(bound);
    stall_stage(StageMvdr, bound);
    tick(4);
    reg_expect(RegFaultStatus, 32'h0);
    own_check_on = 1'b0;
    stage_mon[StageMvdr].busy = 1'b1;
    stage_mon[StageMvdr].moved = 1'b0;
    tick(bound + 4);
    reg_expect(RegFaultStatus, 32'h1 << FsWatchdog);
    check(own_hold, "own counter not held by the weights stage");
    stage_mon[StageMvdr] = '0;
    tick(4);
    check(!own_hold, "hold kept after the weights stage went idle");
    tick(2 * own_period_expected + 2);
    own_expect(own_period_expected);
    watchdog_bound = saved_bound;
    clear_all_status();
  endtask

  int unsigned seed = 1;

  initial begin
    void'($value$plusargs("seed=%d", seed));
    for (int s = 0; s < NumAlive; s++) begin
      model[s] = new();
      model[s].reset();
      fault_count[s] = 0;
      fault_cycle[s] = -1;
      fault_kinds[s] = '0;
    end
    alive_count = '0;
    watchdog_bound = 24'd1000;
    idle_inputs();
    rst_n = 1'b0;
    tick(4);
    rst_n = 1'b1;
    own_check_on = 1'b1;

    test_reset_values();
    test_register_errors();
    test_pair_latency();
    test_w1c_race();
    test_classes();
    test_first_fault();
    test_alive_edges();
    test_alive_pair();
    test_poison_and_irq();
    test_watchdog();
    test_own_counter();
    test_ecc();
    test_prog_error();
    test_bus_timeout();
    test_st_timer();
    test_st_signature(seed);
    test_st_weights(seed);
    test_watchdog_mvdr();
    test_alive_random(seed);
    test_mid_reset();

    tick(10);
    if (checks == 0) $fatal(1, "FAIL: no checks made");
    if (safe_entries == 0) $fatal(1, "FAIL: the safe state was never entered");
    if (errors != 0) $fatal(1, "FAIL: %0d errors", errors);
    $display("PASS: %0d checks, %0d cycles", checks, cycle);
    $finish;
  end

endmodule
