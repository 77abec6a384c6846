// requests that meet on one register, bank, ring or stream

// apb write or read whose setup phase falls on a given clock edge, with the edge of pready
task automatic meet_access(longint unsigned start_edge, bit write, logic [11:0] addr,
                           logic [31:0] wdata, output logic [31:0] rdata, output bit error,
                           output int unsigned length);
  longint unsigned ready_edge;
  host.access_at(start_edge, write, addr, wdata, rdata, error, ready_edge);
  length = int'(ready_edge - start_edge);
endtask

// placed read of a register against an expected value
task automatic meet_status_at(longint unsigned start_edge, logic [31:0] mask, logic [31:0] value,
                              logic [11:0] addr, string what);
  logic [31:0] data;
  bit error;
  int unsigned length;
  meet_access(start_edge, 1'b0, addr, 32'h0, data, error, length);
  if (error || (data & mask) != value) begin
    fail($sformatf(
         "%s: %03x reads %08x at edge %0d, expected %08x", what, addr, data, start_edge, value));
  end
endtask

task automatic meet_write_at(longint unsigned start_edge, logic [11:0] addr, logic [31:0] data,
                             bit expect_error, output int unsigned length);
  logic [31:0] rdata;
  bit error;
  meet_access(start_edge, 1'b1, addr, data, rdata, error, length);
  if (error != expect_error) begin
    fail($sformatf(
         "write %08x to %03x at edge %0d: pslverr %0d, expected %0d",
         data,
         addr,
         start_edge,
         error,
         expect_error
         ));
  end
endtask

// an edge some cycles before or after another, with signed arithmetic
function automatic longint unsigned edge_plus(longint unsigned base, int delta);
  return longint'(base) + longint'(delta);
endfunction

// both writes must reach the register the same number of cycles after their setup phase
function automatic void same_length(int unsigned first, int unsigned second, string what);
  if (first != second) begin
    fail($sformatf(
         "%s: writes of %0d and %0d cycles cannot be placed on one cycle", what, first, second));
  end
endfunction

// self-test timer against writes in the cycle of its expiry
localparam int unsigned MeetInterval = 200;
localparam int unsigned MeetInterval2 = 300;
localparam int unsigned MeetMargin = 10;

task automatic timer_idle();
  reg_write(RegStCtrl, 32'h4);
  reg_write(RegStInterval, MeetInterval);
  reg_write(RegStOverrun, 32'h0);
  reg_write(RegProgError, 32'h7F);
  clear_faults();
  reg_check(RegStStatus, 32'h0, 32'h3, "self-test idle before the trial");
endtask

task automatic timer_start(output longint unsigned start_edge, output int unsigned length);
  start_edge = edge_now() + 2;
  meet_write_at(start_edge, RegStCtrl, 32'h1, 1'b0, length);
endtask

task automatic timer_expect(int offset, bit pending, int unsigned overrun, string what);
  string where = $sformatf("%s %0d cycles from the expiry", what, offset);
  reg_check(RegStStatus, 32'(pending), 32'h3, {where, ": ST_STATUS"});
  reg_check(RegStOverrun, 32'(overrun), '1, {where, ": ST_OVERRUN"});
endtask

task automatic timer_enable_cleared();
  longint unsigned start_edge;
  int unsigned first, second;
  for (int offset = -2; offset <= 2; offset++) begin
    timer_idle();
    timer_start(start_edge, first);
    meet_write_at(edge_plus(start_edge, int'(MeetInterval) + offset), RegStCtrl, 32'h0, 1'b0,
                  second);
    same_length(first, second, "ENABLE cleared");
    repeat (2 * MeetInterval) @(posedge clk);
    timer_expect(offset, offset >= 0, 0, "ENABLE cleared");
  end
endtask

task automatic timer_interval_written();
  longint unsigned start_edge, write_edge;
  int unsigned first, second;
  logic [31:0] data;
  for (int offset = -1; offset <= 1; offset++) begin
    string what = $sformatf("ST_INTERVAL written %0d cycles from the expiry", offset);
    timer_idle();
    timer_start(start_edge, first);
    write_edge = edge_plus(start_edge, int'(MeetInterval) + offset);
    meet_write_at(write_edge, RegStInterval, MeetInterval2, 1'b0, second);
    same_length(first, second, "ST_INTERVAL");
    meet_status_at(write_edge + MeetInterval2 - MeetMargin, 32'h3, 32'(offset >= 0), RegStStatus, {
                   what, ", before the next expiry"});
    meet_status_at(write_edge + MeetInterval2 + MeetMargin, 32'h3, 32'h1, RegStStatus, {
                   what, ", after the next expiry"});
    reg_read(RegStOverrun, data);
    reg_write(RegStCtrl, 32'h0);
    if (data != 32'(offset >= 0)) fail($sformatf("%s: ST_OVERRUN %0d", what, data));
  end
endtask

task automatic timer_count_cleared();
  longint unsigned start_edge;
  int unsigned first, second;
  for (int offset = -1; offset <= 1; offset++) begin
    timer_idle();
    reg_write(RegStCtrl, 32'h2);
    timer_start(start_edge, first);
    meet_write_at(edge_plus(start_edge, int'(MeetInterval) + offset), RegStOverrun, 32'hFFFF_FFFF,
                  1'b0, second);
    same_length(first, second, "ST_OVERRUN");
    reg_write(RegStCtrl, 32'h0);
    timer_expect(offset, 1, (offset <= 0) ? 1 : 0, "ST_OVERRUN cleared");
  end
endtask

// the old shape breaks the range rule, the new one only the basis rule
localparam logic [31:0] StShapeOld = 32'h0101_0300;
localparam logic [31:0] StShapeNew = 32'h0101_0302;

task automatic timer_setup_written();
  longint unsigned start_edge;
  int unsigned first, second, skips;
  logic [31:0] data;
  for (int offset = -1; offset <= 1; offset++) begin
    string what = $sformatf("ST_SHAPE written %0d cycles from the expiry", offset);
    timer_idle();
    reg_write(RegStShape2, 32'h0000_0404);
    reg_write(RegStCodebook, 32'h2000_0010);
    reg_write(RegStShape, StShapeOld);
    reg_read(RegStSkip, data);
    skips = data;
    timer_start(start_edge, first);
    meet_write_at(edge_plus(start_edge, int'(MeetInterval) + offset), RegStShape, StShapeNew,
                  offset > 0, second);
    // a refused write may take a cycle longer, which does not move it before the expiry
    if (offset <= 0) same_length(first, second, "ST_SHAPE");
    reg_write(RegStCtrl, 32'h0);
    reg_check(RegStShape, (offset > 0) ? StShapeOld : StShapeNew, '1, {what, ": ST_SHAPE"});
    reg_check(RegProgError, (offset > 0) ? 32'h20 : 32'h0, 32'h7F, {what, ": PROG_ERROR"});
    reg_check(RegStStatus, 32'h1, 32'h3, {what, ": pending"});

    // the admitted self-test names the shape it was made pending with
    reg_write(RegCtrl, 32'h1);
    reg_poll(RegStSkip, '1, skips + 1, 20_000, {what, ": skipped"});
    reg_write(RegCtrl, 32'h0);
    reg_check(RegStStatus, {16'h0, (offset > 0) ? FaultCfgRange : FaultCfgBasis, 8'h0C}, 32'hFF0F, {
              what, ": outcome"});
  end
  clear_faults();
endtask

task automatic timer_cancel();
  longint unsigned start_edge;
  int unsigned first, second;
  for (int offset = -1; offset <= 1; offset++) begin
    timer_idle();
    reg_write(RegStCtrl, 32'h2);
    timer_start(start_edge, first);
    meet_write_at(edge_plus(start_edge, int'(MeetInterval) + offset), RegStCtrl, 32'h4, 1'b0,
                  second);
    same_length(first, second, "CANCEL");
    repeat (2 * MeetInterval) @(posedge clk);
    timer_expect(offset, offset == 0, (offset > 0) ? 1 : 0, "CANCEL");
  end
endtask

task automatic timer_trigger();
  longint unsigned start_edge;
  int unsigned first, second;
  for (int offset = -1; offset <= 1; offset++) begin
    timer_idle();
    timer_start(start_edge, first);
    meet_write_at(edge_plus(start_edge, int'(MeetInterval) + offset), RegStCtrl, 32'h2, 1'b0,
                  second);
    same_length(first, second, "TRIGGER");
    repeat (2 * MeetInterval) @(posedge clk);
    timer_expect(offset, 1, (offset >= 0) ? 1 : 0, "TRIGGER");
  end
endtask

// CANCEL and TRIGGER written with ENABLE kept set, so that the timer runs on
task automatic timer_cancel_running();
  longint unsigned start_edge;
  int unsigned first, second;
  for (int offset = -1; offset <= 1; offset++) begin
    string what = "CANCEL with ENABLE";
    timer_idle();
    reg_write(RegStCtrl, 32'h2);
    timer_start(start_edge, first);
    meet_write_at(edge_plus(start_edge, int'(MeetInterval) + offset), RegStCtrl, 32'h5, 1'b0,
                  second);
    same_length(first, second, what);
    timer_expect(offset, offset <= 0, (offset > 0) ? 1 : 0, what);
    meet_status_at(start_edge + 2 * MeetInterval + MeetMargin, 32'h3, 32'h1, RegStStatus, $sformatf(
                   "%s %0d cycles from the expiry, after the next expiry", what, offset));
    reg_check(RegStOverrun, 32'h1, '1, $sformatf(
              "%s %0d cycles from the expiry, ST_OVERRUN after the next expiry", what, offset));
    reg_write(RegStCtrl, 32'h0);
  end
endtask

task automatic timer_trigger_running();
  longint unsigned start_edge;
  int unsigned first, second;
  for (int offset = -1; offset <= 1; offset++) begin
    string what = "TRIGGER with ENABLE";
    timer_idle();
    timer_start(start_edge, first);
    meet_write_at(edge_plus(start_edge, int'(MeetInterval) + offset), RegStCtrl, 32'h3, 1'b0,
                  second);
    same_length(first, second, what);
    timer_expect(offset, 1, 1, what);
    meet_status_at(start_edge + 2 * MeetInterval + MeetMargin, '1, 32'h2, RegStOverrun, $sformatf(
                   "%s %0d cycles from the expiry, after the next expiry", what, offset));
    reg_check(RegStStatus, 32'h1, 32'h3, $sformatf(
              "%s %0d cycles from the expiry, ST_STATUS after the next expiry", what, offset));
    reg_write(RegStCtrl, 32'h0);
  end
endtask

// two expiries inside an engine reset that a 5,000-cycle codebook read keeps draining
task automatic timer_expiry_in_drain();
  localparam int unsigned Interval = 1500;
  longint unsigned start_edge, next_edge;
  int unsigned length, loads, expiries;
  logic [31:0] overrun;
  timer_idle();
  reg_write(RegStInterval, Interval);
  mem.latency_min = 5000;
  mem.latency_max = 5000;
  loads = cb_reads;
  timer_start(start_edge, length);
  start_codebook(0);
  while (cb_reads == loads) @(posedge clk);
  reg_write(RegCtrl, 32'h2);
  reg_check(RegStatus, 32'h4, 32'h5, "engine reset draining before the first expiry");

  meet_status_at(start_edge + Interval - MeetMargin, 32'h3, 32'h0, RegStStatus,
                 "before the first expiry in the drain");
  meet_status_at(start_edge + Interval + MeetMargin, 32'h3, 32'h1, RegStStatus,
                 "after the first expiry in the drain");
  meet_status_at(start_edge + 2 * Interval - MeetMargin, '1, 32'h0, RegStOverrun,
                 "before the second expiry in the drain");
  meet_status_at(start_edge + 2 * Interval + MeetMargin, '1, 32'h1, RegStOverrun,
                 "after the second expiry in the drain");
  reg_check(RegStatus, 32'h4, 32'h5, "engine reset draining after the second expiry");

  // the clear keeps the pending self-test, the count and the timer's phase
  reg_poll(RegStatus, 32'h5, 32'h1, 20_000, "engine reset held by the codebook read");
  reg_check(RegStStatus, 32'h1, 32'h3, "pending self-test after the drain");
  reg_check(RegStInterval, Interval, '1, "ST_INTERVAL after the drain");
  reg_read(RegStOverrun, overrun);
  expiries = int'((edge_now() - start_edge) / Interval);
  if (overrun != expiries - 1) begin
    fail($sformatf("ST_OVERRUN %0d after the drain, %0d expiries", overrun, expiries));
  end
  next_edge = start_edge + longint'(expiries + 1) * Interval;
  if (next_edge - edge_now() < 2 * MeetMargin) begin
    next_edge += Interval;
    overrun += 1;
  end
  meet_status_at(next_edge - MeetMargin, '1, overrun, RegStOverrun,
                 "before the first expiry after the drain");
  meet_status_at(next_edge + MeetMargin, '1, overrun + 1, RegStOverrun,
                 "after the first expiry after the drain");
  reg_write(RegStCtrl, 32'h4);
  mem.latency_min = 100;
  mem.latency_max = 400;
  clear_faults();
endtask

// the engine reset keeps the timer count and a pending self-test
task automatic timer_engine_reset();
  longint unsigned start_edge;
  int unsigned length;
  timer_idle();
  reg_write(RegStInterval, 32'd2000);
  timer_start(start_edge, length);
  repeat (300) @(posedge clk);
  reg_write(RegCtrl, 32'h2);
  reg_poll(RegStatus, 32'h5, 32'h1, 20_000, "engine reset under the timer");
  meet_status_at(start_edge + 2000 - MeetMargin, 32'h3, 32'h0, RegStStatus,
                 "timer through an engine reset, before its expiry");
  meet_status_at(start_edge + 2000 + MeetMargin, 32'h3, 32'h1, RegStStatus,
                 "timer through an engine reset, after its expiry");
  reg_write(RegStCtrl, 32'h0);
  reg_write(RegCtrl, 32'h2);
  reg_poll(RegStatus, 32'h5, 32'h1, 20_000, "engine reset with a self-test pending");
  reg_check(RegStStatus, 32'h1, 32'h3, "pending self-test kept by the engine reset");
  reg_check(RegStOverrun, 32'h0, '1, "ST_OVERRUN after the engine reset");
  reg_write(RegStCtrl, 32'h4);
  reg_write(RegStInterval, 32'd450_000);
endtask

task automatic test_meet_timer();
  release_watch = 1;
  quiet_block();
  timer_enable_cleared();
  timer_interval_written();
  timer_count_cleared();
  timer_setup_written();
  timer_cancel();
  timer_trigger();
  timer_cancel_running();
  timer_trigger_running();
  timer_engine_reset();
  timer_expiry_in_drain();
endtask

// a clear of IRQ_STATUS done bit 0 against the completion of a held record write
typedef struct {
  bit rose;
  bit fell;
  bit kept;
  longint signed offset;
} done_trial_t;

task automatic done_trial(int unsigned delay, output done_trial_t trial);
  logic [31:0] rdata;
  bit error;
  longint unsigned setup_edge, release_edge;
  int unsigned length;
  bit watching = 1;
  longint unsigned start = cycle;
  trial.rose = 0;
  trial.fell = 0;

  // the record waits on the W channel
  mem.w_ready_percent = 0;
  submit_scene(0);
  while (!(axi_req.w_valid && mem.writes.size() > 0)) begin
    @(posedge clk);
    if (cycle - start > 100_000) begin
      fail("no record write held on the W channel");
      break;
    end
  end
  repeat (20) @(posedge clk);
  if (irq_done !== 1'b0) fail("irq_done_o high before the record completes");

  setup_edge = host.next_edge() + 12;
  fork
    meet_access(setup_edge, 1'b1, RegIrqStatus, 32'h1, rdata, error, length);
    begin
      repeat (delay) @(posedge clk);
      release_edge = edge_now();
      mem.w_ready_percent = 100;
    end
    begin
      while (watching) begin
        @(posedge clk);
        if (irq_done === 1'b1) trial.rose = 1;
        else if (trial.rose) trial.fell = 1;
      end
    end
    begin
      repeat (90) @(posedge clk);
      watching = 0;
    end
  join
  trial.offset = longint'(release_edge) - longint'(setup_edge);
  reg_read(RegIrqStatus, rdata);
  trial.kept = rdata[0];
  wait_records(100_000);
  host_cons[0] = desc_prod[0];
  reg_write(ring_reg(0, OffCplHostCons), 32'(host_cons[0]));
endtask

task automatic done_sweep();
  longint signed last_cleared = -1000, first_kept = 1000;
  int unsigned cleared = 0, kept = 0;
  mem.b_delay_max = 1;
  mem.aw_ready_percent = 100;
  reg_write(RegIrqEnable, 32'h1);
  for (int unsigned delay = 0; delay < 40; delay++) begin
    done_trial_t trial;
    reg_write(RegIrqStatus, 32'h10F);
    done_trial(delay, trial);
    if (!trial.rose) begin
      fail(
          $sformatf(
          "IRQ_STATUS done clear: record %0d cycles after the write never set the bit", trial.offset
          ));
    end
    if (trial.kept == trial.fell) begin
      fail($sformatf(
           "IRQ_STATUS done clear: record %0d cycles after the write, bit %0d after the %s",
           trial.offset,
           trial.kept,
           trial.fell ? "output fell" : "output stayed"
           ));
    end
    if (trial.kept) begin
      kept++;
      if (trial.offset < first_kept) first_kept = trial.offset;
    end else begin
      cleared++;
      if (trial.offset > last_cleared) last_cleared = trial.offset;
    end
  end
  $display(
      "IRQ_STATUS done clear: records up to %0d cycles after the write cleared, from %0d on kept",
      last_cleared, first_kept);
  if (cleared == 0 || kept == 0)
    fail("IRQ_STATUS done clear: the sweep does not bracket the clear");
  else if (last_cleared >= first_kept)
    fail("IRQ_STATUS done clear: the result steps more than once");
  reg_write(RegIrqEnable, 32'h0);
  reg_write(RegIrqStatus, 32'h10F);
  mem.w_ready_percent = 70;
  mem.aw_ready_percent = 70;
  mem.b_delay_max = 20;
endtask

// a clear of ALIVE_STATUS against a stall, stepped one cycle a trial
task automatic alive_clear_sweep(bit alive_register, output longint signed boundary);
  string what = alive_register ? "ALIVE_STATUS clear" : "FAULT_STATUS clear";
  logic [11:0] addr = alive_register ? alive_reg(0, OffAliveStatus) : RegFaultStatus;
  logic [31:0] data = alive_register ? 32'h1 : 32'(1 << FsAliveStall);
  longint signed last_cleared = -1000, first_kept = 1000;
  int unsigned cleared = 0, kept = 0;
  for (int unsigned delay = 0; delay < 28; delay++) begin
    logic [31:0] rdata, status;
    bit error;
    longint unsigned setup_edge, sample_edge;
    longint signed offset;
    int unsigned   length;
    clear_all_faults();
    alive_sampled(0, 8'd50, sample_edge);
    repeat (12) @(posedge clk);
    setup_edge = host.next_edge() + 12;
    fork
      meet_access(setup_edge, 1'b1, addr, data, rdata, error, length);
      begin
        repeat (delay) @(posedge clk);
        alive_sampled(0, 8'd50, sample_edge);
      end
    join
    offset = longint'(sample_edge) - longint'(setup_edge);
    repeat (10) @(posedge clk);
    reg_read(addr, rdata);
    reg_read(RegFaultStatus, status);
    if (alive_register && !status[FsAliveStall]) begin
      fail($sformatf("%s: stall %0d cycles after the write raised no fault source", what, offset));
    end
    if (!alive_register) begin
      logic [31:0] monitor_status;
      reg_read(alive_reg(0, OffAliveStatus), monitor_status);
      if (!monitor_status[0]) begin
        fail($sformatf("%s: stall %0d cycles after the write left ALIVE_STATUS clear", what, offset
             ));
      end
    end
    if (rdata[alive_register?0 : FsAliveStall]) begin
      kept++;
      if (offset < first_kept) first_kept = offset;
    end else begin
      cleared++;
      if (offset > last_cleared) last_cleared = offset;
    end
  end
  $display("%s: stalls up to %0d cycles after the write cleared, from %0d on kept", what,
           last_cleared, first_kept);
  if (cleared == 0 || kept == 0) fail({what, ": the sweep does not bracket the clear"});
  else if (last_cleared >= first_kept) fail({what, ": the result steps more than once"});
  boundary = first_kept;
endtask

task automatic test_meet_rw1c();
  longint signed alive_boundary, fault_boundary;
  release_watch = 1;
  bring_up(1, 1);
  consumer_run = 0;
  submit_scene(0);
  wait_records(200_000);
  repeat (200) @(posedge clk);
  done_sweep();

  alive_open(0, 1, 0, 32'hFF_FFFF);
  alive_stall(0, 8'd50);
  alive_clear_sweep(1'b0, fault_boundary);
  alive_clear_sweep(1'b1, alive_boundary);
  $display(
      "first stall kept: %0d cycles after a FAULT_STATUS write, %0d after an ALIVE_STATUS write",
      fault_boundary, alive_boundary);
  alive_close(0);
  clear_all_faults();
  check_rings_done();
endtask

// a strobe exactly at the expiry is part of it: no stall, jump or re-arm
task automatic test_meet_alive();
  int unsigned win_max = 100;
  release_watch = 1;
  quiet_block();
  for (int s = 0; s < 4; s++) begin
    alive_open(s, 1, 0, win_max);
    alive_pulse(s, 8'd10, 1);
    alive_pulse(s, 8'd11, 50);
    alive_pulse(s, 8'd12, 50);
    // a repeated count at WIN_MAX + 1, after one at WIN_MAX that passes
    alive_pulse(s, 8'd13, win_max);
    alive_pulse(s, 8'd13, win_max + 1);
    repeat (10) @(posedge clk);
    alive_status(s, 4'h8, "repeated count at WIN_MAX + 1");

    // the strobe after it arms without a check, the one after that is checked
    alive_pulse(s, 8'd40, 20);
    repeat (10) @(posedge clk);
    alive_status(s, 4'h0, "first strobe after the expiry");
    alive_pulse(s, 8'd41, 20);
    alive_pulse(s, 8'd41, 20);
    repeat (10) @(posedge clk);
    alive_status(s, 4'h1, "stall after re-arming");
    alive_close(s);
  end
  reg_check(RegFaultStatus, 32'(1 << FsAliveStall) | 32'(1 << FsAliveExpiry), 32'hF000,
            "alive sources");
  clear_all_faults();
endtask

// an APB access in each of the first cycles after rst_ni is released
task automatic test_meet_reset_access();
  logic [11:0] targets[3] = '{RegRetry, RegIrqEnable, RegStExpSig};
  logic [31:0] values [3] = '{32'h6, 32'h103, 32'h1234_5678};
  logic [31:0] masks  [3] = '{32'hF, 32'h10F, '1};
  release_watch = 1;
  model = new();
  for (int wait_cycles = 0; wait_cycles < 5; wait_cycles++) begin
    foreach (targets[t]) begin
      logic [31:0] rdata;
      bit error;
      int unsigned length;
      string what = $sformatf(
          "write to %03x %0d cycles after the release of rst_ni", targets[t], wait_cycles
      );
      reset_block(3);
      meet_access(host.next_edge() + wait_cycles, 1'b1, targets[t], values[t], rdata, error,
                  length);
      if (error) fail({what, ": pslverr"});
      reg_check(targets[t], values[t], masks[t], what);
      reg_check(RegId, ExpectedId, '1, {what, ": ID after it"});
    end
    begin
      logic [31:0] rdata;
      bit error;
      int unsigned length;
      reset_block(3);
      meet_access(host.next_edge() + wait_cycles, 1'b0, RegId, 32'h0, rdata, error, length);
      if (error || rdata != ExpectedId) begin
        fail($sformatf(
             "read of ID %0d cycles after the release of rst_ni: %08x, pslverr %0d",
             wait_cycles,
             rdata,
             error
             ));
      end
    end
  end
endtask

// rings of equal priority take turns from the ring after the one admitted last,
// and a RING_CTRL write before admission opens leaves that order
task automatic round_robin(int last_ring, int written_ring = -1, int written_priority = 0,
                           int first_ring = -1);
  int order[$];
  int expected[$];
  bring_up(1, 4);
  consumer_run = 1;
  submit_scene(last_ring);
  wait_records(200_000);
  reg_write(RegCtrl, 32'h0);
  for (int r = 0; r < 4; r++) submit_scene(r);
  for (int r = 0; r < 4; r++) wait_prefetched(r);
  if (written_ring >= 0) begin
    reg_write(ring_reg(written_ring, OffRingCtrl), 32'(written_priority << 4) | 32'h1);
  end
  admission_start = admission_log.size();
  reg_write(RegCtrl, 32'h1);
  wait_records(200_000);
  for (int i = admission_start; i < admission_log.size(); i++) order.push_back(admission_log[i]);
  if (first_ring >= 0) begin
    expected.push_back(first_ring);
    last_ring = first_ring;
  end
  for (int i = 1; i <= 4; i++) begin
    if ((last_ring + i) % 4 != first_ring) expected.push_back((last_ring + i) % 4);
  end
  if (order != expected) begin
    fail($sformatf(
         "ring %0d admitted last: records in ring order %p, expected %p", last_ring, order, expected
         ));
  end
  check_rings_done();
endtask

task automatic test_meet_rr();
  round_robin(2);
  round_robin(0);
  round_robin(2, 3, 0);
  round_robin(2, 1, 7, 1);
endtask

// engine reset against a codebook load and ring-position writes
task automatic test_meet_engreset();
  int unsigned loads;
  logic [31:0] data;
  release_watch = 1;
  bring_up(2, 4);
  consumer_run = 1;
  for (int r = 0; r < 4; r++) submit_scene(r);
  wait_records(200_000);

  // ring 3 disabled and idle, ring 0 busy behind slow reads
  reg_write(ring_reg(3, OffRingCtrl), 32'h0);
  reg_poll(ring_reg(3, OffRingStatus), 32'h5, 32'h4, 20_000, "ring 3 idle");
  mem.latency_min = 3000;
  mem.latency_max = 3000;
  submit_scene(0);
  while (mem.reads_outstanding == 0) @(posedge clk);
  consumer_run = 0;
  loads = cb_reads;
  reg_write(RegCtrl, 32'h3);
  reg_check(RegStatus, 32'h4, 32'h5, "engine reset draining");

  // a load started during the drain
  start_codebook(1);
  reg_check(RegBankStatus, 32'h2, 32'hF, "bank 1 INVALID once its load is started in the drain");
  reg_write(ring_reg(3, OffDescCons), 32'h7);
  reg_check(ring_reg(3, OffDescCons), 32'h7, 32'hFFFF, "DESC_CONS of an idle ring in the drain");
  reg_check(ring_reg(3, OffCplProd), 32'h7, 32'hFFFF, "CPL_PROD of an idle ring in the drain");
  reg_write(ring_reg(3, OffRingSize), 32'h5);
  reg_write(ring_reg(3, OffRecCounter), 32'h77);
  reg_write(ring_reg(0, OffDescCons), 32'h9, 1'b1);
  reg_check(RegProgError, 32'h1, 32'h7F, "PROG_ERROR after DESC_CONS of a busy ring in the drain");
  reg_check(RegStatus, 32'h4, 32'h4, "engine reset still draining after the writes");
  reg_poll(RegStatus, 32'h5, 32'h1, 200_000, "engine reset with a load started in it");
  reg_check(RegCbCmd, 32'h0, 32'h4000_0000, "load started in the drain dropped");
  reg_check(RegBankStatus, 32'h2, 32'hF, "bank 1 INVALID after the dropped load");
  reg_check(ring_reg(3, OffDescCons), 32'h0, 32'hFFFF,
            "DESC_CONS of ring 3 after the engine reset");
  reg_check(ring_reg(3, OffCplProd), 32'h0, 32'hFFFF, "CPL_PROD of ring 3 after the engine reset");
  reg_check(ring_reg(0, OffDescCons), 32'h0, 32'hFFFF,
            "DESC_CONS of ring 0 after the engine reset");
  reg_check(ring_reg(3, OffRingSize), 32'h5, 32'hF, "RING_SIZE written in the drain");
  reg_check(ring_reg(3, OffRecCounter), 32'h77, 32'hFFFF, "REC_COUNTER written in the drain");
  reg_write(ring_reg(3, OffRingSize), 32'h4);
  repeat (4000) @(posedge clk);
  if (cb_reads != loads) fail("a load started in the drain read its object");
  reg_check(RegBankStatus, 32'h2, 32'hF, "bank 1 still INVALID");
  reg_write(RegProgError, 32'h7F);
  clear_faults();
  mem.latency_min = 100;
  mem.latency_max = 400;

  // a load reading its object when the engine reset is requested
  load_codebook(1);
  mem.latency_min = 3000;
  mem.latency_max = 3000;
  loads = cb_reads;
  start_codebook(1);
  while (cb_reads == loads) @(posedge clk);
  reg_check(RegBankStatus, 32'h6, 32'hF, "bank 1 LOADING");
  reg_write(RegCtrl, 32'h3);
  reg_poll(RegStatus, 32'h5, 32'h1, 200_000, "engine reset with a load running");
  reg_check(RegCbCmd, 32'h0, 32'h4000_0000, "running load dropped");
  reg_check(RegBankStatus, 32'h2, 32'hF, "bank 1 INVALID after the dropped running load");
  mem.latency_min = 100;
  mem.latency_max = 400;
  clear_faults();

  // bank 1 loads again and its jobs run
  load_codebook(1);
  recover_after_reset(0);
  for (int r = 0; r < 4; r++) begin
    hd_scene  scene = take_scene();
    hd_desc_t desc = scene_desc(scene);
    desc.bank = 8'd1;
    submit(r, desc, scene, FaultNone);
  end
  wait_records(300_000);
  check_rings_done();
  reg_read(RegFaultStatus, data);
  if (data[FsAxiStray]) fail("stray beat reported after the engine resets");
endtask

// a class-2 event stepped across the end of an engine reset of an idle engine
task automatic test_meet_engreset_safe();
  logic [31:0] rdata;
  bit error;
  longint unsigned setup_edge, sample_edge, end_edge;
  longint signed last_out = -1000, first_in = 1000;
  int unsigned held_out = 0, held_in = 0;
  int unsigned span, length;
  release_watch = 1;
  bring_up(1, 4);
  consumer_run = 0;
  alive_open(0, 1, 0, 32'hFF_FFFF);

  // length of an idle engine reset, to the first read that sees the engine in service
  apb_transfer(1'b1, RegCtrl, 32'h2, 4'hF, rdata, error, setup_edge);
  forever begin
    longint unsigned read_edge;
    apb_transfer(1'b0, RegStatus, 32'h0, 4'h0, rdata, error, read_edge);
    if (rdata[0]) begin
      end_edge = read_edge;
      break;
    end
    if (read_edge - setup_edge > 20_000) begin
      fail("idle engine reset never ended");
      return;
    end
  end
  span = int'(end_edge - setup_edge);
  $display("idle engine reset seen over after %0d cycles", span);

  for (int unsigned delay = (span > 16) ? span - 16 : 0; delay < span + 8; delay++) begin
    longint signed offset;
    logic [31:0] status, safe;
    clear_all_faults();
    set_class(FsAliveStall, 2);
    alive_sampled(0, 8'd60, sample_edge);
    repeat (10) @(posedge clk);
    setup_edge = host.next_edge();
    fork
      meet_access(setup_edge, 1'b1, RegCtrl, 32'h2, rdata, error, length);
      begin
        repeat (delay) @(posedge clk);
        alive_sampled(0, 8'd60, sample_edge);
      end
    join
    offset = longint'(sample_edge) - longint'(setup_edge);
    reg_poll(RegStatus, 32'h5, 32'h1, 20_000, "engine reset of the trial");
    repeat (20) @(posedge clk);
    reg_read(RegFaultStatus, status);
    reg_read(RegSafeStatus, safe);
    if (!status[FsAliveStall])
      fail($sformatf("stall %0d cycles after the engine reset request lost", offset));
    if (safe[0]) begin
      held_in++;
      if (offset < first_in) first_in = offset;
    end else begin
      held_out++;
      if (offset > last_out) last_out = offset;
    end
    restore_classes();
    clear_all_faults();
    if (safe[0]) begin
      reg_write(RegCtrl, 32'h2);
      reg_poll(RegStatus, 32'h7, 32'h1, 20_000, "engine reset leaving the safe state");
    end
  end
  $display("stalls up to %0d cycles after the request left no safe state, from %0d on kept it",
           last_out, first_in);
  if (held_out == 0 || held_in == 0) fail("the sweep does not bracket the end of the engine reset");
  else if (last_out >= first_in) fail("the safe state steps more than once across the sweep");
  alive_close(0);
  clear_all_faults();
endtask

// a stopped ring refuses ENABLE until a DESC_CONS write or an engine reset
task automatic stop_ring_once(int ring);
  mem.write_errors[record_slot(ring, desc_prod[ring])] = 1;
  submit_scene(ring);
  reg_poll(ring_reg(ring, OffRingStatus), 32'h3, 32'h2, 200_000, $sformatf("ring %0d stopped", ring
           ));
endtask

task automatic test_meet_stop();
  release_watch = 1;
  bring_up(1, 4);
  consumer_run = 1;
  reg_write(RegRetry, 32'h0);
  stop_ring_once(1);

  reg_write(ring_reg(1, OffRingCtrl), 32'h51, 1'b1);
  reg_check(ring_reg(1, OffRingCtrl), 32'h0, 32'h71, "RING_CTRL after an enable of a stopped ring");
  reg_check(ring_reg(1, OffRingStatus), 32'h2, 32'h3, "ring 1 after an enable while stopped");
  reg_check(RegProgError, 32'h2, 32'h7F, "PROG_ERROR after an enable of a stopped ring");
  reg_check(RegFaultStatus, 32'(1 << FsProgError), 32'(1 << FsProgError),
            "programming error source after an enable of a stopped ring");
  reg_write(ring_reg(1, OffRingCtrl), 32'h30);
  reg_check(ring_reg(1, OffRingCtrl), 32'h30, 32'h71, "RING_CTRL clearing ENABLE while stopped");
  reg_check(ring_reg(1, OffRingStatus), 32'h2, 32'h3, "ring 1 stopped after a PRIORITY write");

  // the recovery's DESC_CONS write clears STOPPED, and its enable is taken
  reg_write(RegProgError, 32'h7F);
  clear_faults();
  recover_ring(1);
  reg_check(ring_reg(1, OffRingStatus), 32'h1, 32'h3, "ring 1 enabled after the recovery");
  reg_check(RegProgError, 32'h0, 32'h7F, "PROG_ERROR after the recovery");
  wait_records(200_000);

  // the engine reset clears STOPPED
  stop_ring_once(2);
  consumer_run = 0;
  reg_write(RegCtrl, 32'h2);
  reg_poll(RegStatus, 32'h5, 32'h1, 200_000, "engine reset of a stopped ring");
  reg_check(ring_reg(2, OffRingStatus), 32'h0, 32'h3, "ring 2 after the engine reset");
  reg_write(ring_reg(2, OffRingCtrl), 32'h1);
  reg_check(ring_reg(2, OffRingStatus), 32'h1, 32'h3, "ring 2 enabled after the engine reset");
  reg_write(ring_reg(2, OffRingCtrl), 32'h0);
  while (mem.reads_outstanding > 0) @(posedge clk);
  reg_write(RegRetry, 32'h3);
  clear_faults();
  recover_after_reset(0);
  for (int r = 0; r < 4; r++) submit_scene(r);
  wait_records(200_000);
  check_rings_done();
endtask

// a RING_CTRL write stepped across the failed write that stops its ring
typedef struct {
  bit refused;
  logic [31:0] control;
  logic [31:0] status;
  logic [31:0] program_errors;
  longint signed offset;
} stop_trial_t;

task automatic stop_trial(int unsigned delay, output stop_trial_t trial);
  logic [31:0] rdata;
  bit error;
  longint unsigned setup_edge, release_edge;
  int unsigned length;
  longint unsigned start = cycle;
  mem.w_ready_percent = 0;
  mem.write_errors[record_slot(1, desc_prod[1])] = 1;
  submit_scene(1);
  while (!(axi_req.w_valid && mem.writes.size() > 0)) begin
    @(posedge clk);
    if (cycle - start > 100_000) begin
      fail("no record write held on the W channel");
      break;
    end
  end
  repeat (20) @(posedge clk);
  setup_edge = host.next_edge() + 12;
  fork
    meet_access(setup_edge, 1'b1, ring_reg(1, OffRingCtrl), 32'h51, rdata, error, length);
    begin
      repeat (delay) @(posedge clk);
      release_edge = edge_now();
      mem.w_ready_percent = 100;
    end
  join
  trial.offset  = longint'(release_edge) - longint'(setup_edge);
  trial.refused = error;
  reg_poll(ring_reg(1, OffRingStatus), 32'h2, 32'h2, 20_000, "ring 1 stopped in the trial");
  reg_read(ring_reg(1, OffRingCtrl), trial.control);
  reg_read(ring_reg(1, OffRingStatus), trial.status);
  reg_read(RegProgError, trial.program_errors);

  // recovery for the next trial
  reg_write(RegProgError, 32'h7F);
  clear_faults();
  recover_ring(1);
  wait_records(100_000);
  host_cons[1] = desc_prod[1];
  reg_write(ring_reg(1, OffCplHostCons), 32'(host_cons[1]));
endtask

task automatic test_meet_stop_sweep();
  longint signed last_refused = -1000, first_taken = 1000;
  int unsigned taken = 0, refused = 0;
  release_watch = 1;
  bring_up(1, 4);
  consumer_run = 0;
  reg_write(RegRetry, 32'h0);
  mem.b_delay_max = 1;
  mem.aw_ready_percent = 100;
  for (int unsigned delay = 0; delay < 40; delay++) begin
    stop_trial_t trial;
    string what;
    stop_trial(delay, trial);
    what = $sformatf("W released %0d cycles after the RING_CTRL write", trial.offset);
    if (trial.status[1:0] != 2'b10) begin
      fail($sformatf("%s: RING_STATUS %02x, expected stopped and disabled", what, trial.status[7:0]
           ));
    end
    if (trial.refused) begin
      refused++;
      if (trial.offset > last_refused) last_refused = trial.offset;
      if (trial.control[6:4] != 3'd0 || trial.program_errors[6:0] != 7'h2) begin
        fail($sformatf(
             "%s: refused, then RING_CTRL %02x and PROG_ERROR %02x",
             what,
             trial.control[7:0],
             trial.program_errors[6:0]
             ));
      end
    end else begin
      taken++;
      if (trial.offset < first_taken) first_taken = trial.offset;
      if (trial.control[6:4] != 3'd5 || trial.program_errors[6:0] != 7'h0) begin
        fail($sformatf(
             "%s: taken, then RING_CTRL %02x and PROG_ERROR %02x",
             what,
             trial.control[7:0],
             trial.program_errors[6:0]
             ));
      end
    end
  end
  $display(
      "RING_CTRL against a stop: refused with W released up to %0d cycles after it, taken from %0d",
      last_refused, first_taken);
  if (taken == 0 || refused == 0) fail("RING_CTRL against a stop: the sweep does not bracket it");
  else if (last_refused >= first_taken)
    fail("RING_CTRL against a stop: the result steps more than once");
  mem.w_ready_percent = 70;
  mem.aw_ready_percent = 70;
  mem.b_delay_max = 20;
  reg_write(RegRetry, 32'h3);
  check_rings_done();
endtask

// RING_SIZE against prefetched descriptors and an outstanding descriptor read
task automatic resize_ring(int ring, int size_log2);
  reg_write(ring_reg(ring, OffRingSize), 32'(size_log2));
  reg_check(ring_reg(ring, OffRingSize), 32'(size_log2), 32'hF,
            "RING_SIZE once nothing is prefetched");
  ring_size_log2[ring] = size_log2;
  model.rings[ring].size_log2 = size_log2;
endtask

task automatic test_meet_ringsize();
  logic [31:0] data;
  release_watch = 1;
  bring_up(1, 4);
  consumer_run = 1;
  reg_write(RegCtrl, 32'h0);
  submit_scene(0);
  submit_scene(0);
  reg_poll(ring_reg(0, OffRingStatus), 32'hF0, 32'h20, 20_000, "two descriptors prefetched");
  reg_write(ring_reg(0, OffRingCtrl), 32'h0);
  reg_poll(ring_reg(0, OffRingStatus), 32'h5, 32'h4, 20_000, "ring 0 disabled and idle");
  reg_write(ring_reg(0, OffRingSize), 32'h5, 1'b1);
  reg_check(ring_reg(0, OffRingSize), 32'h4, 32'hF, "RING_SIZE with descriptors prefetched");
  reg_check(RegProgError, 32'h1, 32'h7F, "PROG_ERROR of RING_SIZE with descriptors prefetched");

  // a DESC_CONS write drops them
  reg_write(ring_reg(0, OffDescCons), 32'h0);
  reg_check(ring_reg(0, OffRingStatus), 32'h04, 32'hF5, "ring 0 after the DESC_CONS write");
  resize_ring(0, 5);
  reg_write(RegProgError, 32'h7F);
  clear_faults();
  reg_write(stream_reg(StreamDesc0, OffStreamCtrl), 32'h8000_0101);
  reg_write(ring_reg(0, OffRingCtrl), 32'h1);
  reg_write(RegCtrl, 32'h1);
  wait_records(200_000);

  // a descriptor read still outstanding is discarded when it lands
  reg_write(RegCtrl, 32'h0);
  mem.latency_min = 3000;
  mem.latency_max = 3000;
  submit_scene(0);
  while (mem.reads_outstanding == 0) @(posedge clk);
  reg_write(ring_reg(0, OffRingCtrl), 32'h0);
  reg_poll(ring_reg(0, OffRingStatus), 32'h5, 32'h4, 20_000, "ring 0 disabled with a read out");
  reg_write(ring_reg(0, OffRingSize), 32'h4, 1'b1);
  reg_check(ring_reg(0, OffRingSize), 32'h5, 32'hF, "RING_SIZE with a descriptor read outstanding");
  reg_read(ring_reg(0, OffDescCons), data);
  reg_write(ring_reg(0, OffDescCons), data);
  while (mem.reads_outstanding > 0) @(posedge clk);
  repeat (50) @(posedge clk);
  reg_check(ring_reg(0, OffRingStatus), 32'h04, 32'hF5, "ring 0 after the discarded read");
  resize_ring(0, 4);
  reg_write(RegProgError, 32'h7F);
  clear_faults();
  reg_write(stream_reg(StreamDesc0, OffStreamCtrl), 32'h8000_0101);
  reg_write(ring_reg(0, OffRingCtrl), 32'h1);
  reg_write(RegCtrl, 32'h1);
  wait_records(200_000);

  // the recovery's writes with a descriptor read out, which lands after the RESYNC and before
  // the read that the re-enabled ring makes of the same slot
  reg_write(RegCtrl, 32'h0);
  submit_scene(0);
  while (mem.reads_outstanding == 0) @(posedge clk);
  reg_write(ring_reg(0, OffRingCtrl), 32'h0);
  reg_poll(ring_reg(0, OffRingStatus), 32'h5, 32'h4, 20_000, "ring 0 disabled with a read out");
  reg_read(ring_reg(0, OffDescCons), data);
  reg_write(ring_reg(0, OffDescCons), data);
  reg_write(stream_reg(StreamDesc0, OffStreamCtrl), 32'h8000_0101);
  reg_write(ring_reg(0, OffRingCtrl), 32'h1);
  reg_write(RegCtrl, 32'h1);
  wait_records(200_000);
  reg_check(RegFaultStatus, 32'h0, 32'h1F, "E2E sources after the discarded read");
  mem.latency_min = 100;
  mem.latency_max = 400;
  for (int r = 0; r < 4; r++) submit_scene(r);
  wait_records(200_000);
  check_rings_done();
endtask

// an undefined calibration address while a set is in use
task automatic test_meet_cal();
  release_watch = 1;
  bring_up(1, 4);
  consumer_run = 1;
  mem.latency_min = 3000;
  mem.latency_max = 3000;
  submit_scene(0);
  wait_admitted(0, desc_prod[0] - 16'd1);
  reg_write(RegCalBase + 12'(4 * Cfg.MaxVirt), 32'h0000_3000, 1'b1);
  reg_write(RegCalBase + RegCalSetStride + 12'(4 * Cfg.MaxVirt), 32'h0000_3000, 1'b1);
  repeat (8) @(posedge clk);
  reg_check(RegProgError, 32'h0, 32'h7F, "PROG_ERROR after undefined calibration writes");
  reg_check(RegFaultStatus, 32'h0, 32'(1 << FsProgError),
            "programming error source after undefined calibration writes");
  refused_write(RegCalBase, 32'h0000_3000, 6, "calibration of a set in use");
  mem.latency_min = 100;
  mem.latency_max = 400;
  wait_records(200_000);
  check_rings_done();
endtask

// RETRY lowered while a record is being retried
task automatic held_retry(int ring, int unsigned lowered_after, int unsigned new_retry);
  longint unsigned slot = record_slot(ring, desc_prod[ring]);
  int unsigned errors = write_errors_seen;
  string what = $sformatf("RETRY lowered to %0d after %0d writes", new_retry, lowered_after);
  record_writes.delete(slot);
  mem.write_errors[slot] = 10;
  mem.w_ready_percent = 0;
  submit_scene(ring);
  for (int unsigned w = 1; w <= lowered_after; w++) begin
    while (writes_to(slot) < w) @(posedge clk);
    if (w < lowered_after) begin
      mem.w_ready_percent = 100;
      while (write_errors_seen < errors + w) @(posedge clk);
      mem.w_ready_percent = 0;
    end
  end
  reg_write(RegRetry, 32'(new_retry));
  mem.w_ready_percent = 100;
  reg_poll(ring_reg(ring, OffRingStatus), 32'h3, 32'h2, 200_000, {what, ": ring stopped"});
  repeat (5000) @(posedge clk);
  if (writes_to(slot) != lowered_after) begin
    fail($sformatf("%s: %0d writes of the record", what, writes_to(slot)));
  end
  reg_check(RegFaultStatus, 32'(1 << FsRecRetry), 32'(1 << FsRecRetry), {what, ": retry source"});
  mem.write_errors.delete(slot);
  mem.w_ready_percent = 70;
  reg_write(RegRetry, 32'h3);
  clear_faults();
  recover_ring(ring);
  wait_records(200_000);
endtask

task automatic test_meet_retry();
  release_watch = 1;
  bring_up(1, 4);
  consumer_run = 1;
  mem.b_delay_max = 100;
  reg_write(RegRetry, 32'h3);
  held_retry(0, 2, 1);
  held_retry(1, 1, 0);
  held_retry(2, 3, 1);
  for (int r = 0; r < 4; r++) submit_scene(r);
  wait_records(200_000);
  check_rings_done();
endtask

// SKIP_LIMIT lowered below and to a running skip count
task automatic skip_build(int failures);
  for (int f = 0; f < failures; f++) begin
    hd_scene scene = take_scene();
    submit(0, scene_desc(scene), scene, FaultSnapCrc, CorruptNone, CorruptCrc);
  end
  wait_records(200_000);
  reg_check(stream_reg(StreamSnap0, OffStreamStatus), {7'h0, 1'b1, 8'(failures), 16'h0},
            32'h1FF_0000, $sformatf("snapshot stream after %0d failures", failures));
  clear_faults();
endtask

task automatic test_meet_skip_limit();
  release_watch = 1;
  bring_up(1, 4);
  consumer_run = 1;
  reg_write(stream_reg(StreamSnap0, OffStreamCtrl), 32'h104);
  submit_scene(0);
  wait_records(200_000);

  // a count equal to the new limit raises nothing
  skip_build(2);
  reg_write(RegSkipLimit, 32'h2);
  submit_scene(0);
  wait_records(200_000);
  reg_check(RegFaultStatus, 32'h0, 32'(1 << FsE2eResync), "count equal to the lowered limit");
  reg_check(stream_reg(StreamSnap0, OffStreamStatus), 32'h100_0000, 32'h1FF_0000,
            "snapshot stream after the commit");

  // a count above it is kept until the next header beat, which caps it
  reg_write(RegSkipLimit, 32'h10);
  skip_build(3);
  reg_write(RegSkipLimit, 32'h2);
  repeat (20) @(posedge clk);
  reg_check(stream_reg(StreamSnap0, OffStreamStatus), 32'h103_0000, 32'h1FF_0000,
            "count kept after the limit is lowered");
  reg_check(RegFaultStatus, 32'h0, 32'(1 << FsE2eResync), "no resync before the next header");
  submit_scene(0);
  wait_records(200_000);
  reg_check(RegFaultStatus, 32'(1 << FsE2eResync), 32'(1 << FsE2eResync),
            "resync source at the header after the limit was lowered");
  reg_check(stream_reg(StreamSnap0, OffStreamStatus), 32'h100_0000, 32'h1FF_0000,
            "snapshot stream after the capped count");
  reg_write(RegSkipLimit, 32'h10);
  clear_faults();
  for (int r = 0; r < 4; r++) submit_scene(r);
  wait_records(200_000);
  check_rings_done();
endtask

// WATCHDOG lowered below the stall count of a held stage
longint unsigned irq_error_edge = 0;
bit irq_error_watch = 0;

always @(posedge clk) begin
  if (rst_n && irq_error_watch && irq_error_edge == 0 && irq_error === 1'b1) begin
    irq_error_edge = edge_now();
  end
end

// cycles from the pready of a write to irq_error_o, or -1 when it stays low
task automatic irq_after_write(longint unsigned start_edge, logic [11:0] addr, logic [31:0] data,
                               bit expect_error, output longint signed delay);
  int unsigned length;
  if (irq_error !== 1'b0) fail($sformatf("irq_error_o high before the write to %03x", addr));
  irq_error_edge  = 0;
  irq_error_watch = 1;
  meet_write_at(start_edge, addr, data, expect_error, length);
  repeat (12) @(posedge clk);
  irq_error_watch = 0;
  delay = (irq_error_edge == 0) ? -1 : longint'(irq_error_edge) - longint'(start_edge + length);
endtask

task automatic test_meet_watchdog();
  longint signed refused_delay, trip_delay;
  release_watch = 1;
  bring_up(1, 4);
  consumer_run = 1;
  reg_write(RegIrqEnable, 32'h100);
  submit_scene(0);
  wait_records(200_000);
  clear_faults();

  // the consumer's register reads would hold the bus past the placed edges, so it pauses
  consumer_run = 0;
  repeat (20) @(posedge clk);

  // a refused write raises its source in the cycle of its pready, for comparison
  irq_after_write(edge_now() + 2, ring_reg(1, OffRingSize), 32'h4, 1'b1, refused_delay);
  if (refused_delay != 2) begin
    fail($sformatf("irq_error_o %0d cycles after the pready of a refused write, expected 2",
                   refused_delay));
  end
  reg_write(RegProgError, 32'h7F);
  clear_faults();
  repeat (4) @(posedge clk);

  mem.latency_min = 20_000;
  mem.latency_max = 20_000;
  submit_scene(1);
  while (mem.reads_outstanding == 0) @(posedge clk);
  repeat (3000) @(posedge clk);
  reg_check(RegFaultStatus, 32'h0, 32'(1 << FsWatchdog), "no watchdog at the reset bound");

  // the trip falls in the cycle of the write's pready and reaches the safety unit one cycle
  // later, so irq_error_o follows three cycles after the pready
  irq_after_write(edge_now() + 2, RegWatchdog, 32'd1000, 1'b0, trip_delay);
  if (trip_delay != 3) begin
    fail($sformatf("irq_error_o %0d cycles after the pready of the WATCHDOG write, expected 3",
                   trip_delay));
  end
  reg_check(RegFaultStatus, 32'(1 << FsWatchdog), 32'(1 << FsWatchdog),
            "watchdog in the read after the bound is lowered");
  reg_check(RegSafeStatus, 32'h2, 32'h2, "own counter held after the bound is lowered");
  reg_write(RegFaultStatus, 32'(1 << FsWatchdog));
  repeat (3000) @(posedge clk);
  reg_check(RegFaultStatus, 32'h0, 32'(1 << FsWatchdog), "watchdog raised again in one hang");
  mem.latency_min = 100;
  mem.latency_max = 400;
  reg_write(RegWatchdog, 32'h1_0000);
  consumer_run = 1;
  wait_records(200_000);
  check_rings_done();
  reg_write(RegIrqEnable, 32'h0);
endtask

// self-test setup writes during an engine reset
task automatic test_meet_st_engreset();
  int unsigned fetches;
  release_watch = 1;
  bring_up(1, 4);
  consumer_run = 0;
  st_place(cases.scenes[0]);
  st_program(cases.scenes[0], 0);
  reg_write(RegFaultEnable, EverySource & ~32'(1 << FsStMismatch));

  // a busy self-test refuses the write during the drain, and is dropped by it
  mem.latency_min = 3000;
  mem.latency_max = 3000;
  fetches = st_fetches;
  reg_write(RegStCtrl, 32'h2);
  wait_fetch(fetches, "self-test before the engine reset");
  reg_write(RegCtrl, 32'h2);
  reg_check(RegStatus, 32'h4, 32'h4, "engine reset draining with the self-test busy");
  reg_write(RegStExpSig, 32'h1111_1111, 1'b1);
  reg_check(RegProgError, 32'h20, 32'h7F, "PROG_ERROR of a setup write in the drain");
  reg_poll(RegStatus, 32'h5, 32'h1, 200_000, "engine reset with the self-test busy");
  reg_check(RegStStatus, 32'h0, 32'h3, "self-test dropped by the engine reset");
  reg_write(RegStExpSig, 32'h2222_2222);
  reg_check(RegStExpSig, 32'h2222_2222, '1, "setup write after the engine reset");

  // a pending self-test refuses it during the drain and after
  reg_write(RegProgError, 32'h7F);
  reg_write(RegStCtrl, 32'h2);
  submit_scene(0);
  reg_write(RegCtrl, 32'h2);
  reg_write(RegStExpSig, 32'h3333_3333, 1'b1);
  reg_poll(RegStatus, 32'h5, 32'h1, 200_000, "engine reset with the self-test pending");
  reg_check(RegStStatus, 32'h1, 32'h3, "pending self-test kept by the engine reset");
  reg_write(RegStExpSig, 32'h4444_4444, 1'b1);
  reg_check(RegStExpSig, 32'h2222_2222, '1, "ST_EXP_SIG after refused writes");
  reg_write(RegStCtrl, 32'h4);
  reg_write(RegStExpSig, 32'h5555_5555);
  reg_check(RegStExpSig, 32'h5555_5555, '1, "setup write once nothing is pending");
  mem.latency_min = 100;
  mem.latency_max = 400;
  reg_write(RegProgError, 32'h7F);
  reg_write(RegFaultEnable, EverySource);
  clear_faults();
  recover_after_reset(0);
  wait_records(200_000);
  check_rings_done();
endtask

// admission against a CB_CMD START, a POISON_RINGS write or a calibration write, stepped
// across the descriptor's arrival
localparam int unsigned MeetLatency = 200;

typedef enum int {
  MeetLoad,
  MeetPoison,
  MeetCalibration
} meet_write_e;

longint unsigned desc_ar_edge[4];

always @(posedge clk) begin
  if (rst_n && axi_req.ar_valid && axi_rsp.ar_ready && axi_req.ar.id < 4) begin
    desc_ar_edge[axi_req.ar.id] = edge_now();
  end
end

task automatic admit_trial(meet_write_e kind, int delay, inout int content, output bit used_old,
                           output int unsigned length);
  hd_scene scene = cases.scenes[delay&7];
  hd_desc_t desc = scene_desc(scene);
  logic [15:0] index = desc_prod[0];
  longint unsigned previous_ar = desc_ar_edge[0];
  longint unsigned start = cycle;
  logic [31:0] rdata;
  bit error;
  int unsigned loads;
  hd_expect job;

  if (kind == MeetLoad) begin
    bytes_t payload = codebook_payload(content == 0);
    bytes_t object;
    int mark_offset;
    object = build_object(stream_id(StreamCodebook), cb_counter, payload, CorruptNone, mark_offset);
    cb_counter++;
    mem.write_bytes(cb_addr(1), object);
    reg_write(RegCbAddrLo, 32'(cb_addr(1)));
    reg_write(RegCbAddrHi, 32'(cb_addr(1) >> 32));
    desc.bank = 8'd1;
  end else if (kind == MeetPoison) begin
    // a run of poisoned jobs would take the stream past its skip limit
    reg_write(stream_reg(StreamSnap0, OffStreamCtrl), 32'h8000_0101);
  end
  mem.w_ready_percent = 0;
  submit(0, desc, (kind == MeetLoad && content == 1) ? mirror_scene(scene) : scene, FaultNone);
  while (desc_ar_edge[0] == previous_ar) begin
    @(posedge clk);
    if (cycle - start > 20_000) begin
      fail("descriptor never read");
      return;
    end
  end

  // the calibration write keeps the reset coefficient, so the job's result is the same either way
  loads = cb_reads;
  case (kind)
    MeetLoad:
    meet_write_at(edge_plus(desc_ar_edge[0], int'(MeetLatency) + delay), RegCbCmd, 32'h8000_0001,
                  1'b0, length);
    MeetPoison:
    meet_write_at(edge_plus(desc_ar_edge[0], int'(MeetLatency) + delay), RegPoisonRings, 32'h1,
                  1'b0, length);
    default:
    meet_access(edge_plus(desc_ar_edge[0], int'(MeetLatency) + delay), 1'b1, RegCalBase,
                32'h0000_4000, rdata, error, length);
  endcase

  // a running job reads its snapshot at once, and a load waits for a job that holds its bank
  repeat (400) @(posedge clk);
  case (kind)
    MeetLoad: used_old = cb_reads == loads;
    MeetPoison: used_old = snap_first_ar.exists(snap_addr(0, index) & ~64'h1FFF);
    default: used_old = error;
  endcase
  job = model.rings[0].expected[int'(index)];
  if (!used_old && kind != MeetCalibration) begin
    job.fault = (kind == MeetPoison) ? FaultAlive : FaultBankInvalid;
    job.scene = null;
  end
  if (kind == MeetCalibration) begin
    reg_check(RegProgError, used_old ? 32'h40 : 32'h0, 32'h7F, $sformatf(
              "PROG_ERROR after a calibration write at delay %0d", delay));
    reg_write(RegProgError, 32'h7F);
    clear_faults();
  end
  mem.w_ready_percent = 100;
  wait_records(100_000);
  host_cons[0] = desc_prod[0];
  reg_write(ring_reg(0, OffCplHostCons), 32'(host_cons[0]));
  if (kind == MeetPoison) begin
    reg_write(RegPoisonRings, 32'h0);
  end else if (kind == MeetLoad) begin
    finish_codebook(1, 1'b1);
    content = 1 - content;
  end
endtask

task automatic admit_sweep(meet_write_e kind, output int boundary,
                           output int unsigned write_length);
  string what = kind.name();
  int last_new = -1000, first_old = 1000;
  int unsigned old_count = 0, new_count = 0;
  int content = 0;
  mem.latency_min = MeetLatency;
  mem.latency_max = MeetLatency;
  mem.aw_ready_percent = 100;
  for (int delay = -10; delay < 30; delay++) begin
    bit used_old;
    int unsigned length;
    admit_trial(kind, delay, content, used_old, length);
    // a refused calibration write may take a cycle more
    if (delay == -10) write_length = length;
    else if (length != write_length && kind != MeetCalibration) begin
      fail({what, ": writes of different lengths"});
    end
    if (used_old) begin
      old_count++;
      if (delay < first_old) first_old = delay;
    end else begin
      new_count++;
      if (delay > last_new) last_new = delay;
    end
  end
  $display("%s write of %0d cycles against admission: new value up to delay %0d, old from %0d",
           what, write_length, last_new, first_old);
  if (old_count == 0 || new_count == 0) fail({what, ": the sweep does not bracket the admission"});
  else if (last_new >= first_old) fail({what, ": the result steps more than once"});
  boundary = last_new;
  mem.latency_min = 100;
  mem.latency_max = 400;
  mem.w_ready_percent = 70;
  mem.aw_ready_percent = 70;
endtask

// a job admitted in the cycle of pready takes the new POISON_RINGS but holds a bank that a START
// names, and one admitted in the first cycle of an access phase refuses a calibration write. So
// the boundaries of the three sweeps lie at fixed distances, given the lengths of the writes.
task automatic test_meet_admit();
  int load_boundary, poison_boundary, calibration_boundary;
  int unsigned load_length, poison_length, calibration_length;
  release_watch = 1;
  bring_up(2, 1);
  consumer_run = 0;
  admit_sweep(MeetLoad, load_boundary, load_length);
  admit_sweep(MeetCalibration, calibration_boundary, calibration_length);
  alive_open(0, 1, 0, 32'hFF_FFFF);
  alive_stall(0, 8'd90);
  admit_sweep(MeetPoison, poison_boundary, poison_length);
  if (load_boundary - poison_boundary != int'(poison_length) - int'(load_length) - 1) begin
    fail($sformatf(
         "CB_CMD START of %0d cycles poisons up to delay %0d, POISON_RINGS of %0d cycles up to %0d",
         load_length,
         load_boundary,
         poison_length,
         poison_boundary
         ));
  end
  if (calibration_boundary - poison_boundary != int'(poison_length) - 3) begin
    fail($sformatf(
         "calibration write taken up to delay %0d, POISON_RINGS of %0d cycles new up to %0d",
         calibration_boundary,
         poison_length,
         poison_boundary
         ));
  end
  alive_close(0);
  clear_all_faults();
  check_rings_done();
endtask

// RANK_FLOOR is copied into each job at its admission
task automatic test_meet_rank_copy();
  logic [15:0] index;
  release_watch = 1;
  bring_up(1, 4);
  consumer_run = 1;
  mem.latency_min = 2000;
  mem.latency_max = 2000;
  submit_scene(0);
  wait_admitted(0, desc_prod[0] - 16'd1);
  reg_write(RegRankFloor, '1);
  index = desc_prod[1];
  submit_scene(1);
  model.rings[1].expected[int'(index)].scene = null;
  wait_records(200_000);
  if (model.rings[1].accepted.exists(int'(index))) begin
    bytes_t data = model.rings[1].accepted[int'(index)];
    if (data[24] != 8'd0 || data[25] != 8'd0 || data[23] != 8'h01) begin
      fail($sformatf(
           "job admitted after a RANK_FLOOR of all ones: rank %0d, %0d peaks, status %02x",
           data[24],
           data[25],
           data[23]
           ));
    end
  end
  mem.latency_min = 100;
  mem.latency_max = 400;
  reg_write(RegRankFloor, ResetRankFloor);
  for (int r = 0; r < 4; r++) submit_scene(r);
  wait_records(200_000);
  check_rings_done();
endtask

// a second DESC_PROD write close behind the first, which starts a prefetch
longint unsigned snap_ar_edge[4];
longint unsigned desc_ar_addr[$];

always @(posedge clk) begin
  if (rst_n && axi_req.ar_valid && axi_rsp.ar_ready) begin
    if (axi_req.ar.id == 0) desc_ar_addr.push_back(64'(axi_req.ar.addr));
    if (axi_req.ar.id >= 4 && axi_req.ar.id < 8) snap_ar_edge[axi_req.ar.id-4] = edge_now();
  end
end

task automatic test_meet_desc_prod();
  int unsigned first_length, length;
  longint unsigned first_edge;
  release_watch = 1;
  bring_up(1, 1);
  consumer_run = 0;
  for (int gap = 0; gap < 14; gap++) begin
    string what = $sformatf("DESC_PROD written again %0d cycles after the first write", gap);
    logic [15:0] first = desc_prod[0];
    int unsigned slots_before = desc_slots_read[0];
    longint unsigned first_slot = desc_base(0) + 64 * longint'(first % 16);
    reg_write(RegCtrl, 32'h0);
    for (int j = 0; j < 2; j++) begin
      hd_scene scene = take_scene();
      submit(0, scene_desc(scene), scene, FaultNone, CorruptNone, CorruptNone, -1, -1, 0);
    end
    desc_ar_addr.delete();
    first_edge = edge_now() + 2;
    meet_write_at(first_edge, ring_reg(0, OffDescProd), 32'(first + 16'd1), 1'b0, first_length);
    meet_write_at(first_edge + first_length + 1 + gap, ring_reg(0, OffDescProd), 32'(first + 16'd2),
                  1'b0, length);
    repeat (1500) @(posedge clk);
    reg_check(ring_reg(0, OffRingStatus), 32'h20, 32'hF0, {what, ": prefetched descriptors"});

    // both slots read once, the first one first
    if (desc_slots_read[0] - slots_before != 2) begin
      fail($sformatf("%s: %0d descriptor slots read", what, desc_slots_read[0] - slots_before));
    end
    if (desc_ar_addr.size() == 0 || desc_ar_addr[0] != first_slot) begin
      fail({what, ": first descriptor read not at the slot of DESC_CONS"});
    end
    reg_write(RegCtrl, 32'h1);
    wait_records(100_000);
    host_cons[0] = desc_prod[0];
    reg_write(ring_reg(0, OffCplHostCons), 32'(host_cons[0]));
  end
  check_rings_done();
endtask

// RESYNC stepped across the header check of a replayed snapshot object
task automatic resync_trial(int delay, output bit checked_before);
  hd_scene scene = take_scene();
  logic [15:0] index = desc_prod[0];
  longint unsigned previous_ar = snap_ar_edge[0];
  longint unsigned start = cycle;
  logic [31:0] status;
  int unsigned length;
  hd_expect job;

  mem.w_ready_percent = 0;
  submit(0, scene_desc(scene), scene, FaultSnapCounter, CorruptNone, CorruptReplay);
  while (snap_ar_edge[0] == previous_ar) begin
    @(posedge clk);
    if (cycle - start > 20_000) begin
      fail("snapshot never read");
      return;
    end
  end
  meet_write_at(edge_plus(snap_ar_edge[0], int'(MeetLatency) + delay), stream_reg(
                StreamSnap0, OffStreamCtrl), 32'h8000_0101, 1'b0, length);
  repeat (300) @(posedge clk);

  // a header checked after the RESYNC passes and commits, one checked before it keeps its fault
  reg_read(stream_reg(StreamSnap0, OffStreamStatus), status);
  checked_before = !status[24];
  job = model.rings[0].expected[int'(index)];
  if (!checked_before) begin
    job.fault = FaultNone;
    job.scene = scene;
  end
  mem.w_ready_percent = 100;
  wait_records(100_000);
  host_cons[0] = desc_prod[0];
  reg_write(ring_reg(0, OffCplHostCons), 32'(host_cons[0]));

  // the next object passes either way
  submit_scene(0);
  wait_records(100_000);
  host_cons[0] = desc_prod[0];
  reg_write(ring_reg(0, OffCplHostCons), 32'(host_cons[0]));
  clear_faults();
endtask

task automatic test_meet_resync();
  int last_after = -1000, first_before = 1000;
  int unsigned before_count = 0, after_count = 0;
  release_watch = 1;
  bring_up(1, 1);
  consumer_run = 0;
  submit_scene(0);
  wait_records(100_000);
  mem.latency_min = MeetLatency;
  mem.latency_max = MeetLatency;
  mem.aw_ready_percent = 100;
  for (int delay = -8; delay < 24; delay++) begin
    bit checked_before;
    resync_trial(delay, checked_before);
    if (checked_before) begin
      before_count++;
      if (delay < first_before) first_before = delay;
    end else begin
      after_count++;
      if (delay > last_after) last_after = delay;
    end
  end
  $display("RESYNC against a header check: header after it up to delay %0d, before it from %0d",
           last_after, first_before);
  if (before_count == 0 || after_count == 0) fail("RESYNC: the sweep does not bracket the header");
  else if (last_after >= first_before) fail("RESYNC: the result steps more than once");
  mem.latency_min = 100;
  mem.latency_max = 400;
  mem.w_ready_percent = 70;
  mem.aw_ready_percent = 70;
  check_rings_done();
endtask

// two descriptors of one ring read back to back, the second header in the cycle after the
// first object's last beat
longint unsigned desc_beat_edges[$];

always @(posedge clk) begin
  if (rst_n && axi_rsp.r_valid && axi_req.r_ready && axi_rsp.r_id == 0) begin
    desc_beat_edges.push_back(edge_now());
  end
end

task automatic pair_trial(corrupt_e first_kind, corrupt_e second_kind, logic [7:0] first_fault,
                          logic [7:0] second_fault);
  string what = $sformatf(
      "descriptors %s and %s back to back", first_kind.name(), second_kind.name()
  );
  int beats = 64 / BusBytes;
  hd_scene scene = take_scene();
  submit(0, scene_desc(scene), scene, first_fault, first_kind, CorruptNone, -1, -1, 0);
  scene = take_scene();
  submit(0, scene_desc(scene), scene, second_fault, second_kind, CorruptNone, -1, -1, 0);
  desc_beat_edges.delete();
  reg_write(ring_reg(0, OffDescProd), 32'(desc_prod[0]));
  wait_records(100_000);
  if (desc_beat_edges.size() != 2 * beats) begin
    fail($sformatf("%s: %0d descriptor beats", what, desc_beat_edges.size()));
  end else if (desc_beat_edges[beats] != desc_beat_edges[beats-1] + 1) begin
    fail($sformatf(
         "%s: second header %0d cycles after the first object's last beat",
         what,
         desc_beat_edges[beats] - desc_beat_edges[beats-1]
         ));
  end
  clear_faults();
endtask

task automatic test_meet_stream_pair();
  release_watch = 1;
  bring_up(1, 1);
  consumer_run = 1;
  mem.latency_min = MeetLatency;
  mem.latency_max = MeetLatency;
  mem.ar_ready_percent = 100;
  pair_trial(CorruptNone, CorruptNone, FaultNone, FaultNone);
  pair_trial(CorruptNone, CorruptReplay, FaultNone, FaultDescCounter);
  pair_trial(CorruptCrc, CorruptNone, FaultDescCrc, FaultNone);
  pair_trial(CorruptNone, CorruptNone, FaultNone, FaultNone);
  mem.ar_ready_percent = 90;
  mem.latency_min = 100;
  mem.latency_max = 400;
  check_rings_done();
endtask

// DESC_BASE writes against the ring's ENABLE and its descriptor reads
longint unsigned base_ar_edges[$];
longint unsigned base_ar_addrs[$];
bit base_ar_waiting = 0;

always @(posedge clk) begin
  base_ar_waiting = rst_n && axi_req.ar_valid && !axi_rsp.ar_ready && axi_req.ar.id == 0;
  if (rst_n && axi_req.ar_valid && axi_rsp.ar_ready && axi_req.ar.id == 0) begin
    base_ar_edges.push_back(edge_now());
    base_ar_addrs.push_back(64'(axi_req.ar.addr));
  end
end

function automatic longint unsigned moved_base(int ring);
  return (longint'(ring + 4) << 32) | 64'h0030_0000;
endfunction

function automatic longint unsigned desc_slot(longint unsigned base, int ring, logic [15:0] index);
  return base + 64 * longint'(index % (1 << ring_size_log2[ring]));
endfunction

task automatic base_consume();
  host_cons[0] = desc_prod[0];
  reg_write(ring_reg(0, OffCplHostCons), 32'(host_cons[0]));
endtask

task automatic base_clear();
  reg_write(RegProgError, 32'h7F);
  clear_faults();
  repeat (4) @(posedge clk);
endtask

// the write is refused, changes nothing, sets PROG_ERROR[r] and raises the programming error
// source in the cycle of its pready
task automatic base_refused(int ring, bit high, longint unsigned start_edge, string what);
  logic [11:0] addr = ring_reg(ring, high ? OffDescBaseHi : OffDescBaseLo);
  logic [31:0] data = high ? 32'(moved_base(ring) >> 32) : 32'(moved_base(ring));
  logic [31:0] kept = high ? 32'(desc_base(ring) >> 32) : 32'(desc_base(ring));
  longint signed delay;
  string name = {what, high ? ", DESC_BASE_HI" : ", DESC_BASE_LO"};
  irq_after_write(start_edge, addr, data, 1'b1, delay);
  if (delay != 2) begin
    fail($sformatf("%s: irq_error_o %0d cycles after the pready of the refused write, expected 2",
                   name, delay));
  end
  reg_check(RegProgError, 32'(1 << ring), 32'h7F, {name, ": PROG_ERROR"});
  reg_check(RegFaultStatus, 32'(1 << FsProgError), EverySource, {name, ": FAULT_STATUS"});
  reg_check(addr, kept, high ? 32'hFF : 32'hFFFF_FFC0, {name, ": value kept"});
  base_clear();
endtask

task automatic base_taken(int ring, bit high, logic [31:0] data, string what);
  logic [11:0] addr = ring_reg(ring, high ? OffDescBaseHi : OffDescBaseLo);
  longint signed delay;
  string name = {what, high ? ", DESC_BASE_HI" : ", DESC_BASE_LO"};
  irq_after_write(edge_now() + 2, addr, data, 1'b0, delay);
  if (delay >= 0) fail({name, ": irq_error_o after a write that is taken"});
  reg_check(RegProgError, 32'h0, 32'h7F, {name, ": PROG_ERROR"});
  reg_check(RegFaultStatus, 32'h0, 32'(1 << FsProgError), {name, ": programming error source"});
  reg_check(addr, data, high ? 32'hFF : 32'hFFFF_FFC0, {name, ": value"});
endtask

// every descriptor read since the mark came from the slots of the given base
task automatic base_reads_from(longint unsigned base, int ring, int first, string what);
  longint unsigned size = 64 * (longint'(1) << ring_size_log2[ring]);
  for (int i = first; i < base_ar_addrs.size(); i++) begin
    if (base_ar_addrs[i] < base || base_ar_addrs[i] >= base + size) begin
      fail($sformatf("%s: descriptor read at %010x, outside the ring at %010x", what,
                     base_ar_addrs[i], base));
    end
  end
  if (first >= base_ar_addrs.size()) fail({what, ": no descriptor read"});
endtask

// one descriptor request of ring 0 held by ARREADY, then accepted on a chosen edge while a
// DESC_BASE write has its pready `lead` cycles later
task automatic base_grant_trial(bit high, int lead, bit disable_first, int unsigned write_length);
  string what = $sformatf("%s, pready %0d cycles after the grant",
                          disable_first ? "ring disabled with its read waiting" : "ring enabled",
                          lead);
  int mark = base_ar_edges.size();
  longint unsigned start = cycle;
  longint unsigned write_edge, grant_edge;
  mem.ar_ready_percent = 0;
  repeat (4) @(posedge clk);
  submit_scene(0);
  while (!base_ar_waiting) begin
    @(posedge clk);
    if (cycle - start > 20_000) begin
      fail({what, ": no descriptor request"});
      mem.ar_ready_percent = 90;
      return;
    end
  end
  if (disable_first) begin
    reg_write(ring_reg(0, OffRingCtrl), 32'h0);
    if (!base_ar_waiting) fail({what, ": ARVALID dropped before ARREADY"});
  end

  // ARREADY set on the edge before the grant edge
  write_edge = edge_now() + 4;
  grant_edge = edge_plus(write_edge + write_length, -lead);
  fork
    base_refused(0, high, write_edge, what);
    begin
      while (edge_now() + 2 < grant_edge) @(posedge clk);
      @(negedge clk);
      mem.ar_ready_percent = 100;
      @(posedge clk);
      @(posedge clk);
      mem.ar_ready_percent = 90;
    end
  join
  if (base_ar_edges.size() != mark + 1 || base_ar_edges[mark] != grant_edge) begin
    fail($sformatf("%s: descriptor read not granted on edge %0d", what, grant_edge));
  end
  if (disable_first) begin
    wait_prefetched(0);
    reg_write(ring_reg(0, OffRingCtrl), 32'h1);
  end
  wait_records(100_000);
  base_consume();
  base_reads_from(desc_base(0), 0, mark, what);
endtask

task automatic test_meet_descbase();
  int mark;
  int unsigned length;
  release_watch = 1;
  bring_up(1, 1);
  consumer_run = 0;
  reg_write(RegIrqEnable, 32'h100);
  submit_scene(0);
  wait_records(100_000);
  base_consume();

  // enabled and idle
  base_refused(0, 1'b0, edge_now() + 2, "ring enabled and idle");
  base_refused(0, 1'b1, edge_now() + 2, "ring enabled and idle");

  // length of a refused write, to place one on the grant of a read
  meet_write_at(edge_now() + 2, ring_reg(0, OffDescBaseLo), 32'(moved_base(0)), 1'b1, length);
  base_clear();

  // granted at, before and after the write's pready, with the ring enabled or just disabled
  for (int lead = -2; lead <= 2; lead++) begin
    base_grant_trial(1'b0, lead, 1'b0, length);
    base_grant_trial(1'b1, lead, 1'b0, length);
    base_grant_trial(1'b0, lead, 1'b1, length);
    base_grant_trial(1'b1, lead, 1'b1, length);
  end

  // disabled with a read outstanding, which lands and is admitted as read
  mark = base_ar_addrs.size();
  mem.latency_min = 2000;
  mem.latency_max = 2000;
  submit_scene(0);
  while (base_ar_addrs.size() == mark) @(posedge clk);
  reg_write(ring_reg(0, OffRingCtrl), 32'h0);
  repeat (200) @(posedge clk);
  base_refused(0, 1'b0, edge_now() + 2, "ring disabled with a read outstanding");
  base_refused(0, 1'b1, edge_now() + 2, "ring disabled with a read outstanding");
  mem.latency_min = 100;
  mem.latency_max = 400;
  wait_prefetched(0);
  reg_write(ring_reg(0, OffRingCtrl), 32'h1);
  wait_records(100_000);
  base_consume();
  base_reads_from(desc_base(0), 0, mark, "read outstanding at the writes");

  // disabled with one descriptor prefetched and nothing outstanding: taken, the prefetched one
  // is admitted as read and the next comes from the new base
  mark = base_ar_addrs.size();
  reg_write(RegCtrl, 32'h0);
  submit_scene(0);
  wait_prefetched(0);
  reg_write(ring_reg(0, OffRingCtrl), 32'h0);
  while (mem.reads_outstanding > 0) @(posedge clk);
  base_taken(0, 1'b0, 32'(moved_base(0)), "ring disabled and nothing outstanding");
  base_taken(0, 1'b1, 32'(moved_base(0) >> 32), "ring disabled and nothing outstanding");
  if (base_ar_addrs.size() != mark + 1) fail("descriptor read while the ring was disabled");
  base_reads_from(desc_base(0), 0, mark, "prefetched before the writes");
  mark = base_ar_addrs.size();
  for (int j = 0; j < 2; j++) begin
    hd_scene scene = take_scene();
    logic [15:0] slot_index = desc_prod[0];
    submit(0, scene_desc(scene), scene, FaultNone, CorruptNone, CorruptNone, -1, -1, 0);
    // the copy at the old base fails its CRC, so a read from there shows in the record
    mem.write_bytes(desc_slot(moved_base(0), 0, slot_index),
                    mem.read_bytes(desc_slot(desc_base(0), 0, slot_index), 64));
    mem.flip_byte(desc_slot(desc_base(0), 0, slot_index) + 63, 8'h01);
  end
  reg_write(ring_reg(0, OffDescProd), 32'(desc_prod[0]));
  reg_write(ring_reg(0, OffRingCtrl), 32'h1);
  reg_write(RegCtrl, 32'h1);
  wait_records(100_000);
  base_consume();
  base_reads_from(moved_base(0), 0, mark, "after the writes");

  // back to the first base
  reg_write(ring_reg(0, OffRingCtrl), 32'h0);
  reg_poll(ring_reg(0, OffRingStatus), 32'hF5, 32'h4, 20_000, "ring 0 disabled and idle");
  while (mem.reads_outstanding > 0) @(posedge clk);
  base_taken(0, 1'b0, 32'(desc_base(0)), "first base again");
  base_taken(0, 1'b1, 32'(desc_base(0) >> 32), "first base again");
  reg_write(ring_reg(0, OffRingCtrl), 32'h1);
  mark = base_ar_addrs.size();
  for (int j = 0; j < 2; j++) submit_scene(0);
  wait_records(100_000);
  base_consume();
  base_reads_from(desc_base(0), 0, mark, "first base again");
  reg_write(RegIrqEnable, 32'h0);
  check_rings_done();
endtask

string meet_test_names[$] = '{
    "meet_timer",
    "meet_rw1c",
    "meet_alive",
    "meet_reset_access",
    "meet_rr",
    "meet_engreset",
    "meet_engreset_safe",
    "meet_stop",
    "meet_stop_sweep",
    "meet_ringsize",
    "meet_cal",
    "meet_retry",
    "meet_skip_limit",
    "meet_watchdog",
    "meet_st_engreset",
    "meet_admit",
    "meet_rank_copy",
    "meet_desc_prod",
    "meet_resync",
    "meet_stream_pair",
    "meet_descbase"
};

`HD_TB_TEST(meet_timer)
`HD_TB_TEST(meet_rw1c)
`HD_TB_TEST(meet_alive)
`HD_TB_TEST(meet_reset_access)
`HD_TB_TEST(meet_rr)
`HD_TB_TEST(meet_engreset)
`HD_TB_TEST(meet_engreset_safe)
`HD_TB_TEST(meet_stop)
`HD_TB_TEST(meet_stop_sweep)
`HD_TB_TEST(meet_ringsize)
`HD_TB_TEST(meet_cal)
`HD_TB_TEST(meet_retry)
`HD_TB_TEST(meet_skip_limit)
`HD_TB_TEST(meet_watchdog)
`HD_TB_TEST(meet_st_engreset)
`HD_TB_TEST(meet_admit)
`HD_TB_TEST(meet_rank_copy)
`HD_TB_TEST(meet_desc_prod)
`HD_TB_TEST(meet_resync)
`HD_TB_TEST(meet_stream_pair)
`HD_TB_TEST(meet_descbase)
