localparam logic [11:0] RegBusTimeoutAddr = 12'h434;
localparam int BusTimeoutSource = 21;
localparam logic [31:0] BusTimeoutReset = 32'h1_0000;
localparam logic [31:0] WatchdogReset = 32'h1_0000;
localparam logic [31:0] OwnAliveReset = 32'h3E8;
localparam int unsigned RecordBeats = 64 / BusBytes;

`define HD_TB_WAIT(condition, limit, what) \
  begin \
    automatic int unsigned waited = 0; \
    while (!(condition)) begin \
      @(posedge clk); \
      waited++; \
      if (waited > (limit)) begin \
        fail($sformatf("%s: not reached after %0d cycles", what, limit)); \
        break; \
      end \
    end \
  end

// own alive strobes, counted from time zero like the bus checker
longint unsigned own_log_cycle = 0;
longint unsigned own_step_cycles[$];
logic [7:0] own_step_values[$];

always @(posedge clk) begin
  if (rst_n && own_alive_strobe === 1'b1) begin
    own_step_cycles.push_back(own_log_cycle);
    own_step_values.push_back(own_alive_count);
  end
  own_log_cycle++;
end

// every step from first to last comes exactly one period after the one before
function automatic void check_own_steady(longint unsigned first, longint unsigned last,
                                         int unsigned period, string what);
  longint unsigned previous = first;
  logic [7:0] previous_value = '0;
  int steps = 0;
  foreach (own_step_cycles[i]) begin
    if (own_step_cycles[i] < first || own_step_cycles[i] > last) continue;
    if (steps == 0 && own_step_cycles[i] - first > period) begin
      fail($sformatf(
           "%s: first own step %0d cycles into the window", what, own_step_cycles[i] - first));
    end
    if (steps > 0 && own_step_cycles[i] - previous != period) begin
      fail($sformatf(
           "%s: own steps %0d cycles apart, period %0d", what, own_step_cycles[i] - previous, period
           ));
    end
    if (steps > 0 && own_step_values[i] != previous_value + 8'd1) begin
      fail($sformatf(
           "%s: own counter stepped from %0d to %0d", what, previous_value, own_step_values[i]));
    end
    previous = own_step_cycles[i];
    previous_value = own_step_values[i];
    steps++;
  end
  if (last - previous > period) begin
    fail($sformatf("%s: no own step in the last %0d cycles of the window", what, last - previous));
  end
endfunction

task automatic release_clear();
  reg_write(RegFaultStatus, EverySource);
  reg_write(RegIrqStatus, 32'h10F);
  reg_write(RegProgError, 32'h7F);
endtask

task automatic release_pair_idle(string what);
  release_clear();
  repeat (8) @(posedge clk);
  if (fault_pair != FaultPairIdle) fail({what, ": fault pair not idle before the step"});
endtask

task automatic release_quiet(string what);
  `HD_TB_WAIT(bus_quiet(1'b1) && axi_check.open_writes() == 0, 200_000, {what, ": quiet bus"})
endtask

// Safe state from an alive stall at class 2. The stall is judged in the cycle after its strobe
// is on the port and raised in the cycle after that, so the safe state begins three cycles
// after the strobe and the fault pair leaves idle one cycle later.
localparam int SweepSource = 0;
localparam logic [7:0] SweepAliveValue = 8'h5A;
localparam int unsigned StrobeToSafe = 3;
localparam logic [31:0] FaultClass0Reset = 32'h5545_5555;
localparam logic [31:0] AliveStallClass2 = 32'h5645_5555;

// safe state by a refused DESC_CONS write at programming-error class 2
localparam logic [31:0] ProgErrorClass2 = 32'h655;

task automatic raise_safe(string what);
  reg_write(RegFaultClass1, ProgErrorClass2);
  safe_watch = 1;
  reg_write(ring_reg(3, OffDescCons), 32'h0, 1'b1);
  reg_poll(RegSafeStatus, 32'h1, 32'h1, 1000, {what, ": safe state"});
  if (!axi_check.safe_seen) fail({what, ": fault pair never left idle"});
endtask

task automatic leave_safe(string what);
  consumer_run = 0;
  safe_watch   = 0;
  alive_close(SweepSource);
  reg_write(RegFaultClass0, FaultClass0Reset);
  release_clear();
  reg_write(RegCtrl, 32'h3);
  reg_poll(RegStatus, 32'h6, 32'h0, 200_000, {what, ": engine reset"});
  reg_check(RegSafeStatus, 32'h0, 32'h1, {what, ": safe state after the engine reset"});
  recover_after_reset(0);
endtask

// no address is presented in the safe state, and what was open completes
task automatic check_safe_bus(string what);
  int unsigned ar_before = mem.reads_accepted;
  $display("%s: safe state from cycle %0d, %0d reads and %0d writes outstanding", what,
           axi_check.safe_start, axi_check.reads_outstanding, axi_check.writes_outstanding);

  // descriptors published in the safe state must not be fetched
  for (int r = 0; r < 4; r++) submit_scene(r);
  repeat (3000) @(posedge clk);
  if (mem.reads_accepted > ar_before + 1)
    fail($sformatf("%s: %0d reads accepted in the safe state", what, mem.reads_accepted - ar_before
         ));
  if (axi_check.open_writes() != 0 || axi_check.w_beats != 0)
    fail($sformatf("%s: W burst left open in the safe state", what));
  if (axi_check.w_lengths.size() != 0)
    fail($sformatf("%s: W burst sent without its AW in the safe state", what));
  if (axi_check.reads_outstanding != 0 || axi_check.writes_outstanding != 0) begin
    fail($sformatf(
         "%s: %0d reads and %0d writes left outstanding",
         what,
         axi_check.reads_outstanding,
         axi_check.writes_outstanding
         ));
  end
  if (axi_req.ar_valid || axi_req.aw_valid || axi_req.w_valid)
    fail($sformatf("%s: request valid after the safe state settled", what));
endtask

// cycles of valid without ready, or idle cycles before the beat, of each swept transfer
localparam int unsigned SweepHold = 4;

// A window opens in the cycle the held transfer's valid rises (AR, AW, W) or in the cycle after
// the beat before it (R, B), and ends in the cycle after its handshake.
typedef struct {
  string name;
  timed_hold_e channel;
  int unsigned beat;
  int unsigned id;
  string opening;
  int unsigned delay;
  string rise;
  string done;
} sweep_window_t;

sweep_window_t sweep_windows[$];

function automatic string beat_name(int id, int unsigned beat);
  return $sformatf("r %0d.%0d", id, beat);
endfunction

function automatic void add_window(string name, timed_hold_e channel, int unsigned beat,
                                   int unsigned id, string opening, int unsigned delay, string rise,
                                   string done);
  sweep_window_t window;
  window.name = name;
  window.channel = channel;
  window.beat = beat;
  window.id = id;
  window.opening = opening;
  window.delay = delay;
  window.rise = rise;
  window.done = done;
  sweep_windows.push_back(window);
endfunction

// AR, AW or a W beat, held from its valid
function automatic void add_valid_window(string name, timed_hold_e channel, int unsigned beat,
                                         string rise);
  add_window(name, channel, beat, 0, rise, 0, rise, {rise, " done"});
endfunction

// an R beat held after the beat before it
function automatic void add_beat_window(string name, int id, int unsigned beat);
  add_window(name, TimedR, beat, id, beat_name(id, beat - 1), 1, "", beat_name(id, beat));
endfunction

// bus events of the measured job by clock edge, each at its first occurrence
bit sweep_watch = 0;
longint unsigned sweep_events[string];
longint unsigned sweep_calibrated[string];
bit sweep_read_closed[int];
int unsigned sweep_read_beats[int];
int unsigned sweep_w_beats = 0;
bit sweep_w_closed = 0;

// first cycle of the safe state, checked from there on while not zero
longint unsigned sweep_safe = 0;

function automatic void sweep_note(string name, longint unsigned at);
  if (!sweep_events.exists(name)) sweep_events[name] = at;
endfunction

function automatic void sweep_clear();
  sweep_events.delete();
  sweep_read_closed.delete();
  sweep_read_beats.delete();
  sweep_w_beats  = 0;
  sweep_w_closed = 0;
endfunction

always @(posedge clk) begin
  automatic longint unsigned now = edge_now();
  if (rst_n && sweep_watch) begin
    if (axi_check.new_ar) sweep_note($sformatf("ar %0d", axi_req.ar.id), now);
    if (axi_req.ar_valid && axi_rsp.ar_ready)
      sweep_note($sformatf("ar %0d done", axi_req.ar.id), now);

    // beats of the first read on each id
    if (axi_rsp.r_valid && axi_req.r_ready && !sweep_read_closed.exists(int'(axi_rsp.r_id))) begin
      automatic int id = int'(axi_rsp.r_id);
      automatic int unsigned beat = sweep_read_beats.exists(id) ? sweep_read_beats[id] : 0;
      sweep_note(beat_name(id, beat), now);
      sweep_read_beats[id] = beat + 1;
      if (axi_rsp.r_last) sweep_read_closed[id] = 1;
    end

    // the first write
    if (axi_check.new_aw) sweep_note("aw", now);
    if (axi_req.aw_valid && axi_rsp.aw_ready) sweep_note("aw done", now);
    if (axi_req.w_valid && !sweep_w_closed) begin
      sweep_note($sformatf("w %0d", sweep_w_beats), now);
      if (axi_rsp.w_ready) begin
        sweep_note($sformatf("w %0d done", sweep_w_beats), now);
        sweep_w_beats++;
        if (axi_req.w_last) begin
          sweep_note("w last done", now);
          sweep_w_closed = 1;
        end
      end
    end
    if (axi_rsp.b_valid && axi_req.b_ready) sweep_note("b done", now);
  end

  if (rst_n && sweep_safe != 0 && now >= sweep_safe) begin
    if (axi_check.new_ar)
      fail($sformatf("ar_valid rose in cycle %0d of the safe state", now - sweep_safe));
    if (axi_check.new_aw)
      fail($sformatf("aw_valid rose in cycle %0d of the safe state", now - sweep_safe));
    if (!axi_req.r_ready || !axi_req.b_ready)
      fail($sformatf("r_ready or b_ready low in cycle %0d of the safe state", now - sweep_safe));
  end
end

function automatic void random_bus_timing();
  mem.latency_min = 100;
  mem.latency_max = 400;
  mem.ar_ready_percent = 90;
  mem.aw_ready_percent = 70;
  mem.w_ready_percent = 70;
  mem.b_delay_max = 20;
endfunction

// every event the calibration run saw before the window comes at the same cycle
function automatic void check_calibrated(longint unsigned setup_edge, longint unsigned opening,
                                         string what);
  foreach (sweep_calibrated[name]) begin
    longint unsigned expected = setup_edge + sweep_calibrated[name];
    if (expected >= opening) continue;
    if (!sweep_events.exists(name)) begin
      fail($sformatf("%s: no %s, the calibration run had it in cycle %0d", what, name, expected));
    end else if (sweep_events[name] != expected) begin
      fail($sformatf(
           "%s: %s in cycle %0d, the calibration run had it in cycle %0d",
           what,
           name,
           sweep_events[name],
           expected
           ));
    end
  end
endfunction

// the held transfer: valid at the opening when it rose before the safe state, handshake after
// the hold
function automatic void check_window(sweep_window_t window, longint unsigned opening,
                                     longint unsigned safe_first, string what);
  bit rose = 0;
  if (window.rise != "" && sweep_events.exists(window.rise))
    rose = sweep_events[window.rise] < safe_first;
  if (rose && sweep_events[window.rise] != opening) begin
    fail($sformatf(
         "%s: %s in cycle %0d, the window opens in cycle %0d",
         what,
         window.rise,
         sweep_events[window.rise],
         opening
         ));
  end

  // an address that never rose has no handshake, a W beat that rose late has a later one
  if (window.channel inside {TimedAr, TimedAw} && !rose) return;
  if (!sweep_events.exists(window.done)) begin
    fail($sformatf("%s: no %s", what, window.done));
  end else if ((window.rise == "" || rose) && sweep_events[window.done] != opening + SweepHold) begin
    fail($sformatf(
         "%s: %s in cycle %0d, expected %0d",
         what,
         window.done,
         sweep_events[window.done],
         opening + SweepHold
         ));
  end
endfunction

// One job on ring 0 from an idle engine with fixed bus timing, its DESC_PROD write set up at a
// planned edge, so that its bus events fall where the calibration run saw them. With a window
// given, that transfer is held and an alive stall puts the first safe-state cycle on cycle k of
// the window.
task automatic sweep_run(hd_scene scene, int window_index, int k);
  sweep_window_t window;
  string what = "calibration run";
  bit calibrate = window_index < 0;
  longint unsigned planned, setup_edge, opening, safe_first;
  int unsigned records_before, writes_before;
  logic [31:0] rdata;
  bit error;
  bit aw_before_safe;

  if (!calibrate) begin
    window = sweep_windows[window_index];
    what   = $sformatf("safe entry in cycle %0d of %s", k, window.name);
    if (!sweep_calibrated.exists(window.opening)) begin
      fail($sformatf("%s: the calibration run had no %s", what, window.opening));
      return;
    end
  end

  // the bus quiet and the host idle
  wait_records(300_000);
  release_quiet(what);
  consumer_run = 0;
  repeat (100) @(posedge clk);
  consume_records();
  release_pair_idle(what);
  if (!calibrate) begin
    alive_open(SweepSource, 1, 0, 32'hFF_FFFF);
    alive_strobe_once(SweepSource, SweepAliveValue);
    reg_write(RegFaultClass0, AliveStallClass2);
    mem.arm_timed(window.channel, window.beat, window.id, SweepHold);
  end
  fixed_bus_timing();
  sweep_clear();
  sweep_watch = 1;
  records_before = model.records_checked;
  writes_before = mem.writes_accepted;
  submit(0, scene_desc(scene), scene, 8'h00, CorruptNone, CorruptNone, -1, -1, 0);
  @(posedge clk);
  planned = edge_now() + 16;
  if (!calibrate) begin
    opening = planned + sweep_calibrated[window.opening] + window.delay;
    safe_first = opening + longint'(k);
    axi_check.pair_fault_cycle = 0;
    axi_check.pair_watch = 1;
    safe_watch = 1;
    sweep_safe = safe_first;
    if (safe_first < edge_now() + StrobeToSafe + 2)
      fail({what, ": window too early for the strobe"});
  end

  // DESC_PROD write and the stall strobe
  fork
    begin
      while (edge_now() + 1 < planned) @(posedge clk);
      apb_transfer(1'b1, ring_reg(0, OffDescProd), 32'(desc_prod[0]), 4'hF, rdata, error,
                   setup_edge);
      if (error) fail({what, ": DESC_PROD write got pslverr"});
      if (setup_edge != planned) begin
        fail($sformatf(
             "%s: DESC_PROD write set up at edge %0d, planned %0d", what, setup_edge, planned));
      end
    end
    begin
      if (!calibrate) begin
        while (edge_now() + StrobeToSafe + 1 < safe_first) @(posedge clk);
        alive_strobe[SweepSource] <= 1'b1;
        alive_count[SweepSource]  <= SweepAliveValue;
        @(posedge clk);
        alive_strobe[SweepSource] <= 1'b0;
      end
    end
  join

  if (calibrate) begin
    wait_records(300_000);
    release_quiet(what);
    foreach (sweep_events[name]) sweep_calibrated[name] = sweep_events[name] - setup_edge;
    sweep_watch = 0;
    random_bus_timing();
    consumer_run = 1;
    return;
  end

  // the window has passed, the safe state holds
  while (edge_now() < opening + SweepHold + 2) @(posedge clk);
  reg_poll(RegSafeStatus, 32'h1, 32'h1, 1000, {what, ": safe state"});
  if (axi_check.pair_fault_cycle != safe_first + 1) begin
    fail($sformatf(
         "%s: fault pair left idle in cycle %0d, the safe state began in cycle %0d",
         what,
         axi_check.pair_fault_cycle,
         safe_first
         ));
  end
  if (!axi_check.safe_seen) fail({what, ": fault pair never left idle"});
  random_bus_timing();
  consumer_run = 1;
  check_calibrated(setup_edge, opening, what);

  // the write of an AW that rose before the safe state lands, and no other write starts
  check_safe_bus(what);
  check_window(window, opening, safe_first, what);
  aw_before_safe = sweep_events.exists("aw") && sweep_events["aw"] < safe_first;
  if (aw_before_safe && model.records_checked == records_before)
    fail($sformatf("%s: the record in flight did not land", what));
  if (!aw_before_safe && mem.writes_accepted != writes_before)
    fail($sformatf(
         "%s: %0d writes accepted in the safe state", what, mem.writes_accepted - writes_before));

  sweep_safe = 0;
  sweep_watch = 0;
  axi_check.pair_watch = 0;
  leave_safe(what);
endtask

function automatic hd_scene sweep_scene();
  hd_scene scene = take_scene();
  while (scene.bank != 0) scene = take_scene();
  return scene;
endfunction

task automatic sweep_all(hd_scene scene);
  foreach (sweep_windows[w]) begin
    for (int k = 0; k <= int'(SweepHold) + 1; k++) sweep_run(scene, w, k);
  end
endtask

// safe state at every cycle of the AW, of each W beat and of the wait for B of a record write
task automatic test_safe_entry_write();
  hd_scene scene;
  bring_up(1, 4);
  consumer_run = 1;
  scene = sweep_scene();
  sweep_run(scene, -1, 0);
  sweep_windows.delete();
  add_valid_window("AW", TimedAw, 0, "aw");
  for (int beat = 0; beat < RecordBeats; beat++)
    add_valid_window($sformatf("W beat %0d", beat), TimedW, beat, $sformatf("w %0d", beat));
  add_window("the wait for B", TimedB, 0, 0, "w last done", 1, "", "b done");
  sweep_all(scene);
  for (int r = 0; r < 4; r++) submit_scene(r);
  wait_records(300_000);
  check_rings_done();
endtask

// safe state at every cycle of a descriptor AR, of the wait for each descriptor beat after the
// first, and of the wait for two beats of the first snapshot burst
task automatic test_safe_entry_read();
  hd_scene scene;
  int desc_id = int'(StreamDesc0);
  int snap_id = int'(StreamSnap0);
  int snap_beats = 0;
  int middle;
  bring_up(1, 4);
  consumer_run = 1;
  scene = sweep_scene();
  sweep_run(scene, -1, 0);
  while (sweep_calibrated.exists(beat_name(snap_id, snap_beats))) snap_beats++;
  if (snap_beats < 3) fail($sformatf("first snapshot burst of %0d beats", snap_beats));
  middle = int'(AxiMaxBurstBeats) / 2;
  if (middle > snap_beats - 1) middle = snap_beats - 1;
  sweep_windows.delete();
  add_valid_window("the descriptor AR", TimedAr, 0, $sformatf("ar %0d", desc_id));
  for (int beat = 1; beat < RecordBeats; beat++)
    add_beat_window($sformatf("descriptor beat %0d", beat), desc_id, beat);
  add_beat_window("snapshot beat 1", snap_id, 1);
  add_beat_window($sformatf("snapshot beat %0d", middle), snap_id, middle);
  sweep_all(scene);
  for (int r = 0; r < 4; r++) submit_scene(r);
  wait_records(300_000);
  check_rings_done();
endtask

// bus timeout: the pair must leave idle after the bound and within the bound + 32 cycles
localparam int unsigned TimeoutBound = 2000;
localparam int unsigned TimeoutOwnPeriod = 500;

task automatic expect_timeout(longint unsigned start, string what);
  longint unsigned deadline = start + TimeoutBound + 32;
  longint unsigned seen;
  `HD_TB_WAIT(axi_check.pair_fault_cycle != 0 || axi_check.cycle > deadline + 200,
              TimeoutBound + 1000, {what, ": fault pair"})
  seen = axi_check.pair_fault_cycle;
  if (seen == 0) begin
    fail($sformatf("%s: fault pair idle %0d cycles after the start", what, axi_check.cycle - start
         ));
  end else if (seen <= start + TimeoutBound) begin
    fail($sformatf(
         "%s: fault pair left idle %0d cycles after the start, bound %0d",
         what,
         seen - start,
         TimeoutBound
         ));
  end else if (seen > deadline) begin
    fail($sformatf(
         "%s: fault pair left idle %0d cycles after the start, deadline %0d",
         what,
         seen - start,
         TimeoutBound + 32
         ));
  end else begin
    $display("%s: fault pair after %0d cycles", what, seen - start);
  end
  reg_check(RegFaultStatus, 32'(1) << BusTimeoutSource, EverySource, {what, ": FAULT_STATUS"});
  reg_check(RegFaultFirst, 32'h8000_0000 | 32'(BusTimeoutSource), 32'h8000_001F, {
            what, ": FAULT_FIRST"});
endtask

task automatic timeout_fires_once(longint unsigned start, string what);
  repeat (TimeoutOwnPeriod * 2) @(posedge clk);
  check_own_steady(start, axi_check.cycle, TimeoutOwnPeriod, what);
  release_clear();
  repeat (TimeoutOwnPeriod) @(posedge clk);
  reg_check(RegFaultStatus, 32'h0, 32'(1) << BusTimeoutSource, {what, ": source fired again"});
  if (fault_pair != FaultPairIdle) fail({what, ": fault pair not idle after the clear"});
endtask

task automatic arm_timeout_step(string what);
  wait_records(300_000);
  release_quiet(what);
  release_pair_idle(what);
  axi_check.pair_fault_cycle = 0;
  axi_check.pair_watch = 1;
endtask

task automatic test_bus_timeout();
  string what;
  longint unsigned start;
  int unsigned moved;
  int unsigned beats_before;
  bring_up(1, 4);
  consumer_run = 1;
  reg_write(RegOwnAlive, TimeoutOwnPeriod);

  // register
  reg_check(RegBusTimeoutAddr, BusTimeoutReset, 32'hFF_FFFF, "BUS_TIMEOUT reset value");
  reg_write(RegBusTimeoutAddr, TimeoutBound);
  reg_write(RegBusTimeoutAddr, 32'h0, 1'b1);
  reg_check(RegBusTimeoutAddr, TimeoutBound, 32'hFF_FFFF, "BUS_TIMEOUT after a write of 0");
  reg_check(RegProgError, 32'h0, 32'h7F, "PROG_ERROR after a write of 0 to BUS_TIMEOUT");

  // one read response held while the other rings run
  what = "read response held";
  arm_timeout_step(what);
  mem.hold_read_id = int'(StreamDesc0) + 3;
  mem.hold_read_after = 0;
  mem.hold_read_arm = 1;
  submit_scene(3);
  `HD_TB_WAIT(mem.held_read_active, 100_000, {what, ": read accepted"})
  @(posedge clk);
  start = axi_check.read_start(mem.held_read_id);
  beats_before = 0;
  foreach (axi_check.r_beats_by_id[i])
    if (i != mem.held_read_id) beats_before += axi_check.r_beats_by_id[i];
  for (int r = 0; r < 3; r++) submit_scene(r);
  expect_timeout(start, what);
  moved = 0;
  foreach (axi_check.r_beats_by_id[i])
    if (i != mem.held_read_id) moved += axi_check.r_beats_by_id[i];
  if (moved == beats_before) fail({what, ": no other read moved while it was held"});
  timeout_fires_once(start, what);
  mem.release_read();

  // one write response held while reads go on
  what = "write response held";
  arm_timeout_step(what);
  mem.hold_b = 1;
  submit_scene(0);
  `HD_TB_WAIT(axi_check.writes_outstanding > 0 && axi_check.open_writes() == 0, 100_000, {
              what, ": B waiting"})
  @(posedge clk);
  start = axi_check.oldest_write_start();
  beats_before = mem.reads_accepted;
  for (int r = 1; r < 4; r++) submit_scene(r);
  expect_timeout(start, what);
  if (mem.reads_accepted == beats_before) fail({what, ": no read accepted while B was held"});
  timeout_fires_once(start, what);
  mem.release_b();

  // ar_ready held low
  what = "ar_ready held";
  arm_timeout_step(what);
  mem.hold_ar_ready = 1;
  submit_scene(1);
  `HD_TB_WAIT(axi_req.ar_valid, 100_000, {what, ": AR waiting"})
  @(posedge clk);
  start = axi_check.oldest_read_start();
  expect_timeout(start, what);
  timeout_fires_once(start, what);
  mem.hold_ar_ready = 0;

  // aw_ready held low
  what = "aw_ready held";
  arm_timeout_step(what);
  mem.hold_aw_ready = 1;
  submit_scene(2);
  `HD_TB_WAIT(axi_req.aw_valid && axi_check.writes_outstanding == 0, 100_000, {what, ": AW waiting"
              })
  @(posedge clk);
  start = axi_check.oldest_write_start();
  expect_timeout(start, what);
  timeout_fires_once(start, what);
  mem.hold_aw_ready = 0;

  // w_ready held low for good: the engine reset cannot end, only rst_ni recovers
  what = "w_ready held";
  arm_timeout_step(what);
  mem.w_beat_budget = 0;
  submit_scene(0);
  `HD_TB_WAIT(axi_req.w_valid && (axi_req.aw_valid || axi_check.open_writes() > 0), 100_000, {
              what, ": W waiting"})
  @(posedge clk);
  start = axi_check.oldest_write_start();
  expect_timeout(start, what);
  timeout_fires_once(start, what);
  consumer_run = 0;
  reg_write(RegCtrl, 32'h3);
  repeat (3000) @(posedge clk);
  reg_check(RegStatus, 32'h4, 32'h4, {what, ": engine reset waits for the W burst"});
  reset_block(3);
  mem.w_beat_budget = -1;
  axi_check.pair_watch = 0;
  reg_check(RegBusTimeoutAddr, BusTimeoutReset, 32'hFF_FFFF, "BUS_TIMEOUT after rst_ni");
  recover_after_reset(1);
  for (int r = 0; r < 4; r++) submit_scene(r);
  wait_records(300_000);
  check_rings_done();
endtask

// a read held past WATCHDOG with the bus otherwise idle holds the own counter
localparam int unsigned HangWatchdog = 3000;
localparam int unsigned HangOwnPeriod = 500;
localparam int unsigned HangLatency = 16;

task automatic test_own_alive_hang();
  string what = "own counter in a hang";
  longint unsigned moved_at, trip_at, released_at, resumed_at;
  logic [7:0] held_value, held_port;
  int last_before = -1;
  int first_after = -1;
  logic [15:0] index;

  bring_up(1, 4);
  consumer_run = 1;
  wait_records(300_000);
  release_quiet(what);
  release_pair_idle(what);
  reg_write(RegOwnAlive, HangOwnPeriod);
  reg_write(RegWatchdog, HangWatchdog);

  // the only read of the bus is held
  mem.hold_read_id = int'(StreamDesc0);
  mem.hold_read_after = 0;
  mem.hold_read_arm = 1;
  index = desc_prod[0];
  submit_scene(0);
  `HD_TB_WAIT(mem.held_read_active, 100_000, {what, ": read accepted"})
  @(posedge clk);
  moved_at = axi_check.last_handshake_cycle;
  trip_at  = moved_at + HangWatchdog + 1;
  `HD_TB_WAIT(axi_check.cycle > trip_at + 3 * HangOwnPeriod, HangWatchdog + 4 * HangOwnPeriod, {
              what, ": hang"})
  if (axi_check.last_handshake_cycle != moved_at) fail({what, ": the bus moved during the hang"});
  reg_check(RegSafeStatus, 32'h2, 32'h3, {what, ": SAFE_STATUS during the hang"});
  reg_check(RegFaultStatus, 32'(1) << FsWatchdog, 32'(1) << FsWatchdog, {
            what, ": stage watchdog source"});
  held_port = own_alive_count;
  repeat (HangOwnPeriod) @(posedge clk);
  if (own_alive_count != held_port) fail({what, ": own counter moved during the hang"});
  check_own_steady(moved_at, trip_at, HangOwnPeriod, {what, ", before the trip"});
  foreach (own_step_cycles[i]) begin
    if (own_step_cycles[i] <= trip_at + HangLatency) last_before = i;
    else if (own_step_cycles[i] > trip_at + HangLatency && first_after < 0) begin
      fail($sformatf("%s: own step %0d cycles after the trip", what, own_step_cycles[i] - trip_at));
      first_after = i;
    end
  end
  if (last_before < 0) begin
    fail({what, ": no own step before the trip"});
    return;
  end
  held_value = own_step_values[last_before];

  // the stage moves again
  axi_check.move_cycle = 0;
  axi_check.move_watch = 1;
  mem.release_read();
  `HD_TB_WAIT(axi_check.move_cycle != 0, 10_000, {what, ": read released"})
  axi_check.move_watch = 0;
  released_at = axi_check.move_cycle;
  repeat (3 * HangOwnPeriod) @(posedge clk);
  first_after = -1;
  foreach (own_step_cycles[i])
    if (own_step_cycles[i] > released_at && first_after < 0) first_after = i;
  if (first_after < 0) begin
    fail({what, ": own counter did not resume"});
  end else begin
    resumed_at = own_step_cycles[first_after];
    if (resumed_at - released_at < HangOwnPeriod ||
        resumed_at - released_at > HangOwnPeriod + HangLatency) begin
      fail($sformatf(
           "%s: first own step %0d cycles after the stage moved, period %0d",
           what,
           resumed_at - released_at,
           HangOwnPeriod
           ));
    end
    if (own_step_values[first_after] != held_value + 8'd1) begin
      fail($sformatf(
           "%s: own counter resumed at %0d after holding %0d",
           what,
           own_step_values[first_after],
           held_value
           ));
    end
    check_own_steady(resumed_at, axi_check.cycle, HangOwnPeriod, {what, ", after the hang"});
  end
  reg_check(RegSafeStatus, 32'h0, 32'h3, {what, ": SAFE_STATUS after the hang"});

  reg_write(RegWatchdog, WatchdogReset);
  reg_write(RegOwnAlive, OwnAliveReset);
  release_clear();
  wait_records(300_000);
  if (!model.rings[0].accepted.exists(int'(index))) fail({what, ": job of the held read lost"});
  check_rings_done();
endtask

// codebook reads of a job whose match pass falls in an engine-reset drain
task automatic drain_with_flip(hd_scene scene, int address, bit uncorrectable, string what);
  logic [15:0] index;
  longint unsigned beat;
  logic [31:0] ecc_last_expected = ecc_location(0, address, uncorrectable);

  wait_records(300_000);
  release_quiet(what);
  release_pair_idle(what);
  reg_write(RegEccCorr, 32'h0);
  reg_write(RegEccUncorr, 32'h0);

  // the job has its block, then a held descriptor read keeps the drain open
  index = desc_prod[0];
  submit_scene(0, scene);
  beat = model.rings[0].expected[int'(index)].snap_last_beat;
  `HD_TB_WAIT(mem.beat_cycle.exists(beat), 100_000, {what, ": last snapshot beat"})
  mem.hold_read_id = int'(StreamDesc0) + 3;
  mem.hold_read_after = 0;
  mem.hold_read_arm = 1;
  submit_scene(3, scene);
  `HD_TB_WAIT(mem.held_read_active, 100_000, {what, ": descriptor read held"})
  consumer_run = 0;
  reg_write(RegCtrl, 32'h3);
  repeat (4000) @(posedge clk);
  if (model.rings[0].accepted.exists(int'(index))) fail({what, ": record written in the drain"});
  reg_check(RegStatus, 32'h4, 32'h4, {what, ": engine reset draining"});
  mem.release_read();
  reg_poll(RegStatus, 32'h5, 32'h1, 200_000, {what, ": engine reset"});

  reg_check(RegEccCorr, uncorrectable ? 32'h0 : 32'h1, '1, {what, ": ECC_CORR"});
  reg_check(RegEccUncorr, uncorrectable ? 32'h1 : 32'h0, '1, {what, ": ECC_UNCORR"});
  reg_check(RegEccLast, ecc_last_expected, EccLastMask, {what, ": ECC_LAST"});
  reg_check(RegFaultStatus, 32'(1) << (uncorrectable ? FsEccUncorr : FsEccCorr),
            32'(1) << FsEccUncorr | 32'(1) << FsEccCorr, {what, ": ECC sources"});
  reg_check(RegBankStatus, uncorrectable ? 32'h0 : 32'h2, 32'h3, {what, ": bank 0 state"});
endtask

// With fixed bus timing a job repeated from an idle engine reads a codeword at the same cycle
// after its last snapshot beat, so a flip made at an offset shows whether the read came later.
task automatic fixed_bus_timing();
  mem.latency_min = 200;
  mem.latency_max = 200;
  mem.ar_ready_percent = 100;
  mem.aw_ready_percent = 100;
  mem.w_ready_percent = 100;
  mem.b_delay_max = 1;
endtask

task automatic consume_records();
  logic [31:0] data;
  for (int r = 0; r < 4; r++) begin
    reg_read(ring_reg(r, OffCplProd), data);
    host_cons[r] = 16'(data);
    reg_write(ring_reg(r, OffCplHostCons), 32'(host_cons[r]));
  end
endtask

// edge of the last snapshot beat taken on ring 0
longint unsigned snap0_beat_edge = 0;

always @(posedge clk) begin
  if (rst_n && axi_rsp.r_valid && axi_req.r_ready && int'(axi_rsp.r_id) == int'(StreamSnap0)) begin
    snap0_beat_edge = edge_now();
  end
end

// A job from an idle engine, with ECC counts and fault status cleared. The base is the edge of
// its last snapshot beat, from which the repeated job reads every codeword at the same edge.
task automatic race_start(hd_scene scene, output logic [15:0] index, output longint unsigned base);
  longint unsigned beat;
  wait_records(300_000);
  repeat (200) @(posedge clk);
  consume_records();
  reg_write(RegEccCorr, 32'h0);
  reg_write(RegEccUncorr, 32'h0);
  release_clear();
  index = desc_prod[0];
  submit_scene(0, scene);
  beat = model.rings[0].expected[int'(index)].snap_last_beat;
  `HD_TB_WAIT(mem.beat_cycle.exists(beat), 100_000, "clear race: last snapshot beat")
  repeat (2) @(posedge clk);
  base = snap0_beat_edge;
endtask

// whether the job read the word at or after the edge base + offset, from a single flip made
// between that edge and the one before it
task automatic flip_run(hd_scene scene, int address, int offset, output bit seen);
  logic [15:0] index;
  longint unsigned base;
  logic [31:0] corrected;
  race_start(scene, index, base);
  while (host.next_edge() < base + longint'(offset)) @(posedge clk);
  @(negedge clk);
  cb_flip(0, address, 9);
  wait_records(300_000);
  reg_read(RegEccCorr, corrected);
  cb_flip(0, address, 9);
  seen = corrected == 32'h1;
endtask

task automatic recover_quietly();
  recover_after_reset(0);
  consumer_run = 0;
  wait_records(300_000);
  repeat (200) @(posedge clk);
  consume_records();
endtask

// The engine reset takes effect offset cycles after the edge of the read, with the word flipped
// throughout. A read made before that edge must be counted with its whole outcome by the time
// the engine is back in service. A later read may or may not be made before the clear, and is
// then reported whole or not at all.
task automatic reset_trial(hd_scene scene, int address, longint unsigned read_offset, int offset,
                           int unsigned write_length, bit uncorrectable, output bit counted);
  string what = $sformatf(
      "clear race, %s flip, engine reset %0d cycles from the read",
      uncorrectable ? "double" : "single",
      offset
  );
  logic [15:0] index;
  longint unsigned base, ready_edge;
  logic [31:0] last_before, first_data, corrected, uncorrected, last, status, banks_state;
  logic [31:0] expected_last;
  bit error;
  int unsigned polls;

  reg_read(RegEccLast, last_before);
  if (uncorrectable) begin
    flip_checked(0, address, 32 + 2);
    flip_checked(0, address, 32 + 20);
  end else begin
    flip_checked(0, address, 9);
  end
  race_start(scene, index, base);
  host.access_at(base + read_offset + longint'(offset) - write_length, 1'b1, RegCtrl, 32'h3,
                 first_data, error, ready_edge);
  if (error) fail({what, ": engine reset write got pslverr"});
  if (ready_edge != base + read_offset + longint'(offset)) begin
    fail($sformatf(
         "%s: pready %0d cycles from the read",
         what,
         longint'(ready_edge) - longint'(base + read_offset)
         ));
  end

  // the first access in service, then the rest
  host.poll_then_access(RegStatus, 32'h5, 32'h1, 200_000, 1'b0,
                        uncorrectable ? RegBankStatus : RegEccCorr, 32'h0, first_data, error,
                        polls);
  reg_read(RegEccCorr, corrected);
  reg_read(RegEccUncorr, uncorrected);
  reg_read(RegEccLast, last);
  reg_read(RegFaultStatus, status);
  reg_read(RegBankStatus, banks_state);
  if (model.rings[0].accepted.exists(int'(index))) fail({what, ": record written"});

  counted = (uncorrectable ? uncorrected : corrected) != 0;
  $display("%s: ECC_CORR %0d, ECC_UNCORR %0d, ECC_LAST %08x, bank 0 state %0d", what, corrected,
           uncorrected, last, banks_state[1:0]);
  if (offset >= 0 && !counted) fail({what, ": read not counted"});
  expected_last = counted ? ecc_location(0, address, uncorrectable) : last_before;
  if (corrected != 32'(counted && !uncorrectable) ||
      uncorrected != 32'(counted && uncorrectable)) begin
    fail($sformatf("%s: ECC_CORR %0d and ECC_UNCORR %0d", what, corrected, uncorrected));
  end
  if ((last & EccLastMask) != (expected_last & EccLastMask)) begin
    fail($sformatf("%s: ECC_LAST %08x, expected %08x", what, last, expected_last));
  end
  if (status[FsEccCorr] != (counted && !uncorrectable) ||
      status[FsEccUncorr] != (counted && uncorrectable)) begin
    fail($sformatf("%s: FAULT_STATUS %08x", what, status));
  end
  if (banks_state[1:0] != ((counted && uncorrectable) ? 2'd0 : 2'd2)) begin
    fail($sformatf("%s: bank 0 state %0d", what, banks_state[1:0]));
  end
  if (uncorrectable ? first_data[1:0] != banks_state[1:0] : first_data != corrected) begin
    fail($sformatf(
         "%s: %s %08x in the first cycle in service, %08x later",
         what,
         uncorrectable ? "BANK_STATUS" : "ECC_CORR",
         first_data,
         uncorrectable ? banks_state : corrected
         ));
  end

  // a reload takes the double flip out, whether or not it was read
  if (uncorrectable) load_codebook(0);
  else cb_flip(0, address, 9);
  recover_quietly();
endtask

task automatic ecc_clear_race(hd_scene scene, int address);
  int low = 4;
  int high = 6000;
  longint unsigned read_offset;
  bit seen;
  bit counted_before[2] = '{0, 0};
  logic [31:0] data;
  longint unsigned start_edge, ready_edge;
  int unsigned write_length;
  bit error;

  wait_records(300_000);
  consumer_run = 0;
  fixed_bus_timing();

  // edge of the read, by bisection on the edge of a flip
  flip_run(scene, address, low, seen);
  if (!seen) fail($sformatf("clear race: flip %0d cycles after the last beat not read", low));
  flip_run(scene, address, high, seen);
  if (seen) fail($sformatf("clear race: flip %0d cycles after the last beat was read", high));
  while (high - low > 1) begin
    int middle = (low + high) / 2;
    flip_run(scene, address, middle, seen);
    if (seen) low = middle;
    else high = middle;
  end
  read_offset = low;
  $display("clear race: word %0d read on the edge %0d cycles after the last snapshot beat",
           address, read_offset);

  // length of the engine-reset write, from an ENABLE write to the same register
  start_edge = host.next_edge() + 1;
  host.access_at(start_edge, 1'b1, RegCtrl, 32'h1, data, error, ready_edge);
  write_length = int'(ready_edge - start_edge);
  $display("clear race: CTRL write of %0d cycles from setup to pready", write_length);

  // engine reset taking effect on every edge around the read, once per flip
  for (int offset = -12; offset <= 8; offset++) begin
    for (int kind = 0; kind < 2; kind++) begin
      bit counted;
      reset_trial(scene, address, read_offset, offset, write_length, kind == 1, counted);
      if (counted_before[kind] && !counted) begin
        fail($sformatf("clear race: read counted at an earlier engine reset but not at %0d", offset
             ));
      end
      if (counted) counted_before[kind] = 1;
    end
  end
  consumer_run = 1;
endtask

task automatic test_ecc_drain();
  int address = WordsPerCodeword;
  hd_scene scene;
  bring_up(1, 4);
  consumer_run = 1;
  scene = take_scene();
  while (scene.cw_count < 2 || scene.bank != 0) scene = take_scene();

  // single flip, read once in the drain and once by each of the two jobs that run again
  check_layout(0, address, 0);
  flip_checked(0, address, 9);
  drain_with_flip(scene, address, 1'b0, "single flip in the drain");
  recover_after_reset(0);
  wait_records(300_000);
  reg_check(RegEccCorr, 32'h3, '1, "single flip after the jobs ran again: ECC_CORR");
  flip_checked(0, address, 9);

  // double flip in one sample invalidates the bank before the clear
  flip_checked(0, address, 32 + 2);
  flip_checked(0, address, 32 + 20);
  drain_with_flip(scene, address, 1'b1, "double flip in the drain");
  load_codebook(0);
  recover_after_reset(0);

  ecc_clear_race(scene, WordsPerCodeword * (scene.cw_count / 2));
  for (int r = 0; r < 4; r++) submit_scene(r);
  wait_records(300_000);
  check_rings_done();
  for (int r = 0; r < 4; r++) submit_scene(r);
  wait_records(300_000);
  check_rings_done();
endtask

string release_test_names[$] = '{
    "safe_entry_write",
    "safe_entry_read",
    "bus_timeout",
    "own_alive_hang",
    "ecc_drain"
};

`HD_TB_TEST(safe_entry_write)
`HD_TB_TEST(safe_entry_read)
`HD_TB_TEST(bus_timeout)
`HD_TB_TEST(own_alive_hang)
`HD_TB_TEST(ecc_drain)
