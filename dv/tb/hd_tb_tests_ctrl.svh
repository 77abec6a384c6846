// control plane: registers, rings, credits, resets, safety, alive monitoring and the self-test timer

// clock edges counted from time zero, free of the ordering of processes on one edge
function automatic longint unsigned edge_now();
  return longint'($time) / 10;
endfunction

// outputs idle in rst_ni and in the two cycles of the synchronized release
bit release_watch = 0;

always @(posedge clk) begin
  if (release_watch && cycle > 3 && (!rst_n || reset_age < 2)) begin
    if ((apb_rsp.pready || axi_req.ar_valid || axi_req.aw_valid || axi_req.w_valid ||
         axi_req.r_ready || axi_req.b_ready) !== 1'b0) begin
      fail(
          $sformatf(
          "pready or an AXI valid or ready active %0d cycles after the release of rst_ni", reset_age
          ));
    end
  end
end

// own alive strobes after the last release of rst_ni
longint unsigned release_edge = 0;
longint unsigned own_strobe_edges [$];

always @(posedge clk) begin
  if (rst_n && reset_age == 0) begin
    release_edge = edge_now();
    own_strobe_edges.delete();
  end
  if (rst_n && own_alive_strobe === 1'b1) own_strobe_edges.push_back(edge_now());
end

// read requests by stream and record writes by address
longint unsigned snap_first_ar[longint unsigned];
int unsigned desc_slots_read[4];
int unsigned cb_reads = 0;
int unsigned record_writes[longint unsigned];

always @(posedge clk) begin
  if (rst_n && axi_req.ar_valid && axi_rsp.ar_ready) begin
    automatic int id = int'(axi_req.ar.id);
    automatic longint unsigned addr = 64'(axi_req.ar.addr);
    automatic longint unsigned bytes = longint'(axi_req.ar.len + 1) * BusBytes;
    if (id < 4) begin
      desc_slots_read[id] += int'((addr + bytes - 1) / 64 - addr / 64 + 1);
    end else if (id < 8) begin
      automatic longint unsigned key = addr & ~64'h1FFF;
      if (!snap_first_ar.exists(key)) snap_first_ar[key] = mem.cycle;
    end else if (id == 8) begin
      cb_reads++;
    end
  end
  if (rst_n && axi_req.aw_valid && axi_rsp.aw_ready) begin
    automatic longint unsigned addr = 64'(axi_req.aw.addr);
    record_writes[addr] = record_writes.exists(addr) ? record_writes[addr] + 1 : 1;
  end
end

function automatic longint unsigned record_slot(int ring, logic [15:0] index);
  return cpl_base(ring) + 64 * longint'(index % (1 << ring_size_log2[ring]));
endfunction

function automatic int unsigned writes_to(longint unsigned addr);
  return record_writes.exists(addr) ? record_writes[addr] : 0;
endfunction

// apb transfer with a chosen strobe, giving the clock edge of its setup phase
task automatic apb_transfer(input bit write, input logic [11:0] addr, input logic [31:0] wdata,
                            input logic [3:0] strobe, output logic [31:0] rdata, output bit error,
                            output longint unsigned setup_edge);
  hd_apb_req_t req = '0;
  int unsigned waited = 0;
  host.lock.get(1);
  @(posedge clk);
  setup_edge = edge_now();
  req.psel   = 1'b1;
  req.pwrite = write;
  req.paddr  = addr;
  req.pwdata = wdata;
  req.pstrb  = write ? strobe : 4'h0;
  apb_bus.req <= req;
  @(posedge clk);
  req.penable = 1'b1;
  apb_bus.req <= req;
  forever begin
    @(posedge clk);
    if (apb_bus.rsp.pready) break;
    waited++;
    if (waited > 20000) begin
      fail($sformatf("apb access to %03x never completed", addr));
      break;
    end
  end
  rdata = apb_bus.rsp.prdata;
  error = apb_bus.rsp.pslverr;
  apb_bus.req <= '0;
  host.lock.put(1);
endtask

task automatic strobed_write(logic [11:0] addr, logic [31:0] data, logic [3:0] strobe);
  logic [31:0] rdata;
  bit error;
  longint unsigned setup_edge;
  apb_transfer(1'b1, addr, data, strobe, rdata, error, setup_edge);
  if (error) fail($sformatf("write %08x to %03x with strobe %b: pslverr", data, addr, strobe));
endtask

// register read that starts at a given clock edge
task automatic read_at(longint unsigned start_edge, logic [11:0] addr, output logic [31:0] data);
  bit error;
  longint unsigned setup_edge;
  while (edge_now() + 1 < start_edge) @(posedge clk);
  apb_transfer(1'b0, addr, 32'h0, 4'h0, data, error, setup_edge);
  if (error) fail($sformatf("read of %03x: pslverr", addr));
endtask

// alive strobe sampled by the block at the returned edge
task automatic alive_sampled(int source, logic [7:0] value, output longint unsigned sample_edge);
  @(posedge clk);
  alive_strobe[source] <= 1'b1;
  alive_count[source]  <= value;
  @(posedge clk);
  sample_edge = edge_now();
  alive_strobe[source] <= 1'b0;
endtask

task automatic wait_pair_fault(int unsigned limit, string what, output longint unsigned fault_edge);
  longint unsigned start = edge_now();
  fault_edge = 0;
  forever begin
    @(posedge clk);
    if (fault_pair == FaultPairFault) begin
      fault_edge = edge_now();
      return;
    end
    if (edge_now() - start > limit) begin
      fail($sformatf("%s: fault pair idle after %0d cycles", what, limit));
      return;
    end
  end
endtask

// fresh block without jobs
task automatic quiet_block();
  model = new();
  for (int r = 0; r < 4; r++) begin
    consume_enable[r] = 1;
    ring_size_log2[r] = 4;
  end
  reset_block(20);
endtask

// completion index never passes a record that has not been written with OKAY
bit cpl_watch = 0;

task automatic check_cpl_prod(int ring, string what);
  hd_ring_model state = model.rings[ring];
  logic [31:0] data;
  logic [15:0] produced;
  reg_read(ring_reg(ring, OffCplProd), data);
  produced = data[15:0];
  if (16'(produced - state.first_index) > 16'(desc_prod[ring] - state.first_index)) begin
    fail($sformatf(
         "%s: ring %0d CPL_PROD %0d past the producer index %0d",
         what,
         ring,
         produced,
         desc_prod[ring]
         ));
    return;
  end
  for (logic [15:0] i = state.first_index; i != produced; i++) begin
    if (state.expected.exists(int'(i)) && !state.accepted.exists(int'(i))) begin
      fail(
          $sformatf(
          "%s: ring %0d CPL_PROD %0d passes index %0d, which has no record", what, ring, produced, i
          ));
      return;
    end
  end
endtask

initial begin
  forever begin
    repeat (24) @(posedge clk);
    if (!cpl_watch || !rst_n || model == null) continue;
    for (int r = 0; r < 4; r++) if (model.rings[r].expected.size() > 0) check_cpl_prod(r, "watch");
  end
end

// pstrb: safety, calibration and self-test writes ignore it, the others merge it
task automatic strobe_case(logic [11:0] addr, logic [31:0] first, logic [31:0] second,
                           logic [3:0] strobe, bit merged, logic [31:0] mask, string name);
  logic [31:0] expected = second;
  reg_write(addr, first);
  strobed_write(addr, second, strobe);
  if (merged) begin
    for (int b = 0; b < 4; b++) if (!strobe[b]) expected[8*b+:8] = first[8*b+:8];
  end
  reg_check(addr, expected, mask, $sformatf("%s after a write with strobe %b", name, strobe));
endtask

task automatic test_ctrl_regs();
  release_watch = 1;
  quiet_block();

  // registers that merge the strobe
  strobe_case(RegRankFrac, 32'h0000_1234, 32'h0000_ABCD, 4'b0010, 1, 32'hFFFF, "RANK_FRAC");
  strobe_case(RegWatchdog, 32'h0012_3456, 32'h00AB_CDEF, 4'b0101, 1, 32'hFF_FFFF, "WATCHDOG");
  strobe_case(RegRankFloor, 32'h0000_0010, 32'h0044_3322, 4'b0000, 1, 32'hFF_FFFF, "RANK_FLOOR");
  strobe_case(RegCredit, 32'h0012_0004, 32'h3400_0002, 4'b1000, 1, 32'hFFFF_000F, "CREDIT");
  strobe_case(RegCbAddrHi, 32'h0000_0012, 32'h0000_0034, 4'b1110, 1, 32'hFF, "CB_ADDR_HI");
  strobe_case(stream_reg(2, OffStreamDataId), 32'h1122_3344, 32'hAABB_CCDD, 4'b0101, 1, '1,
              "stream DATA_ID");
  strobe_case(ring_reg(1, OffRecDataId), 32'h1122_3344, 32'hAABB_CCDD, 4'b1010, 1, '1,
              "REC_DATA_ID");
  strobe_case(ring_reg(3, OffCplHostCons), 32'h0000_1234, 32'h0000_5678, 4'b0001, 1, 32'hFFFF,
              "CPL_HOST_CONS");

  // safety block
  strobe_case(RegOwnAlive, 32'h0000_03E8, 32'h0000_01F4, 4'b0001, 0, 32'hFF_FFFF, "OWN_ALIVE");
  strobe_case(RegPoisonRings, 32'h0000_0000, 32'h0000_1234, 4'b0001, 0, 32'hFFFF, "POISON_RINGS");
  strobe_case(RegIrqEnable, 32'h0000_0000, 32'h0000_0103, 4'b0000, 0, 32'h10F, "IRQ_ENABLE");
  strobe_case(alive_reg(1, OffAliveWinMin), 32'h0000_0000, 32'h0012_3456, 4'b0000, 0, 32'hFF_FFFF,
              "WIN_MIN");
  strobe_case(alive_reg(2, OffAliveWinMax), 32'h00FF_FFFF, 32'h0012_3456, 4'b0010, 0, 32'hFF_FFFF,
              "WIN_MAX");
  strobe_case(RegFaultClass1, 32'h0000_0155, 32'h0000_02AA, 4'b0001, 0, 32'h3FF, "FAULT_CLASS1");
  reg_write(RegFaultClass1, 32'h155);
  reg_write(RegOwnAlive, 32'h3E8);

  // calibration
  strobe_case(RegCalBase + 12'h4, 32'h0000_4000, 32'h1234_5678, 4'b0001, 0, '1, "calibration");
  strobe_case(RegCalBase + RegCalSetStride, 32'h0000_4000, 32'h2345_6789, 4'b0000, 0, '1,
              "calibration set 1");
  reg_write(RegCalBase + 12'h4, 32'h0000_4000);
  reg_write(RegCalBase + RegCalSetStride, 32'h0000_4000);

  // self-test block
  strobe_case(RegStAddrLo, 32'h0000_0000, 32'h1234_5640, 4'b0010, 0, '1, "ST_ADDR_LO");
  strobe_case(RegStExpSig, 32'h0000_0000, 32'hDEAD_BEEF, 4'b0000, 0, '1, "ST_EXP_SIG");
  strobe_case(RegStInterval, 32'h0006_DDD0, 32'h0000_0123, 4'b0001, 0, '1, "ST_INTERVAL");
  strobe_case(RegStCodebook, 32'h0000_0000, 32'h2000_0080, 4'b0001, 0, '1, "ST_CODEBOOK");

  // the strobed writes elsewhere left this one alone
  reg_check(RegRankFrac, 32'hAB34, 32'hFFFF, "RANK_FRAC kept");
endtask

// safety: masks, classes, first source, sticky bits and the safe state
localparam int AliveStallClassBit = 2 * 12;

task automatic clear_all_faults();
  for (int s = 0; s < 4; s++) reg_write(alive_reg(s, OffAliveStatus), 32'hF);
  clear_faults();
  repeat (8) @(posedge clk);
endtask

// armed source s, then a strobe that repeats its count
task automatic alive_stall(int source, logic [7:0] value);
  longint unsigned sample_edge;
  alive_sampled(source, value, sample_edge);
  repeat (20) @(posedge clk);
  alive_sampled(source, value, sample_edge);
  repeat (10) @(posedge clk);
endtask

task automatic alive_open(int source, int increment, int win_min, int win_max);
  reg_write(alive_reg(source, OffAliveWinMin), 32'(win_min));
  reg_write(alive_reg(source, OffAliveWinMax), 32'(win_max));
  reg_write(alive_reg(source, OffAliveCtrl), 32'(increment << 8) | 32'h1);
endtask

task automatic alive_close(int source);
  reg_write(alive_reg(source, OffAliveCtrl), 32'h0100);
  reg_write(alive_reg(source, OffAliveStatus), 32'hF);
endtask

task automatic engine_reset_wait(string what);
  consumer_run = 0;
  reg_write(RegCtrl, 32'h3);
  reg_poll(RegStatus, 32'h5, 32'h1, 200_000, {what, ": back in service"});
endtask

// one stall sampled against a write that clears its status bit, the write starting later
typedef struct {
  bit rose;
  bit fell;
  logic [31:0] final_value;
  longint signed offset;
} clear_trial_t;

task automatic clear_trial(logic [11:0] addr, int unsigned delay, bit by_pair,
                           output clear_trial_t trial);
  logic [31:0] rdata;
  bit error;
  longint unsigned setup_edge, sample_edge;
  bit watching = 1;
  trial.rose = 0;
  trial.fell = 0;

  // re-arm after the previous stall
  alive_sampled(0, 8'd50, sample_edge);
  repeat (12) @(posedge clk);
  fork
    begin
      repeat (12) @(posedge clk);
      apb_transfer(1'b1, addr, by_pair ? 32'(1 << FsAliveStall) : 32'h100, 4'hF, rdata, error,
                   setup_edge);
    end
    begin
      repeat (delay) @(posedge clk);
      alive_sampled(0, 8'd50, sample_edge);
    end
    begin
      while (watching) begin
        @(posedge clk);
        if ((by_pair ? fault_pair == FaultPairFault : irq_error === 1'b1)) trial.rose = 1;
        else if (trial.rose) trial.fell = 1;
      end
    end
    begin
      repeat (60) @(posedge clk);
      watching = 0;
    end
  join
  trial.offset = longint'(sample_edge) - longint'(setup_edge);
  reg_read(addr, trial.final_value);
endtask

// the strobe moves one cycle a trial across the clear, and the result must step once
task automatic clear_sweep(bit by_pair);
  string what = by_pair ? "FAULT_STATUS clear" : "IRQ_STATUS clear";
  longint signed last_cleared = -1000, first_kept = 1000;
  int unsigned cleared = 0, kept = 0;
  for (int unsigned delay = 0; delay < 28; delay++) begin
    clear_trial_t trial;
    bit bit_set;
    clear_all_faults();
    if (fault_pair != FaultPairIdle || irq_error !== 1'b0) fail({what, ": outputs not idle"});
    clear_trial(by_pair ? RegFaultStatus : RegIrqStatus, delay, by_pair, trial);
    bit_set = by_pair ? trial.final_value[FsAliveStall] : trial.final_value[8];
    // every event sets the bit at least for one cycle, also one that meets the clear
    if (!trial.rose) begin
      fail($sformatf("%s: stall %0d cycles after the write never set the bit", what, trial.offset));
    end
    if (bit_set == trial.fell) begin
      fail($sformatf(
           "%s: stall %0d cycles after the write, bit %0d after the %s",
           what,
           trial.offset,
           bit_set,
           trial.fell ? "output fell" : "output stayed"
           ));
    end
    if (bit_set) begin
      kept++;
      if (trial.offset < first_kept) first_kept = trial.offset;
    end else begin
      cleared++;
      if (trial.offset > last_cleared) last_cleared = trial.offset;
    end
  end
  $display("%s: stalls up to %0d cycles after the write cleared, from %0d on kept", what,
           last_cleared, first_kept);
  if (cleared == 0 || kept == 0) fail({what, ": the sweep does not bracket the clear"});
  else if (last_cleared >= first_kept) begin
    fail($sformatf(
         "%s: a stall %0d cycles after the write was lost, one at %0d was kept",
         what,
         last_cleared,
         first_kept
         ));
  end
endtask

// two sources in one cycle, a later one, a partial and a full clear
task automatic first_source_checks();
  longint unsigned sample_edge;
  clear_all_faults();
  reg_check(RegFaultFirst, 32'h0, 32'h8000_0000, "FAULT_FIRST after clearing");
  alive_open(0, 1, 0, 32'hFF_FFFF);
  alive_open(1, 1, 0, 32'hFF_FFFF);
  alive_sampled(0, 8'd10, sample_edge);
  alive_sampled(1, 8'd20, sample_edge);
  repeat (20) @(posedge clk);

  // a jump on source 0 and a stall on source 1 on the same edge
  @(posedge clk);
  alive_strobe[0] <= 1'b1;
  alive_count[0]  <= 8'd15;
  alive_strobe[1] <= 1'b1;
  alive_count[1]  <= 8'd20;
  @(posedge clk);
  alive_strobe[0] <= 1'b0;
  alive_strobe[1] <= 1'b0;
  repeat (10) @(posedge clk);
  reg_check(RegFaultStatus, 32'(3 << FsAliveStall), EverySource, "stall and jump in one cycle");
  reg_check(RegFaultFirst, 32'h8000_0000 | 32'(FsAliveStall), 32'h8000_0F1F,
            "FAULT_FIRST of two sources in one cycle");

  // a later source and a partial clear keep the first
  reg_write(alive_reg(1, OffAliveWinMin), 32'd100);
  alive_sampled(1, 8'd21, sample_edge);
  repeat (5) @(posedge clk);
  alive_sampled(1, 8'd22, sample_edge);
  repeat (10) @(posedge clk);
  reg_check(RegFaultStatus, 32'h7 << FsAliveStall, EverySource, "early strobe");
  reg_check(RegFaultFirst, 32'h8000_0000 | 32'(FsAliveStall), 32'h8000_0F1F,
            "FAULT_FIRST after a later source");
  reg_write(RegFaultStatus, 32'(1 << FsAliveJump));
  reg_check(RegFaultFirst, 32'h8000_0000 | 32'(FsAliveStall), 32'h8000_0F1F,
            "FAULT_FIRST after a partial clear");
  reg_write(RegFaultStatus, EverySource);
  reg_check(RegFaultFirst, 32'h0, 32'h8000_0000, "FAULT_FIRST once FAULT_STATUS is zero");
  alive_close(0);
  alive_close(1);

  // the next fault is the new first
  alive_open(2, 1, 0, 32'hFF_FFFF);
  alive_sampled(2, 8'd30, sample_edge);
  repeat (10) @(posedge clk);
  alive_sampled(2, 8'd33, sample_edge);
  repeat (10) @(posedge clk);
  reg_check(RegFaultFirst, 32'h8000_0000 | 32'(FsAliveJump), 32'h8000_0F1F,
            "FAULT_FIRST of the next fault");
  alive_close(2);
  clear_all_faults();
endtask

task automatic test_ctrl_safety();
  hd_scene scene;
  release_watch = 1;
  bring_up(0, 4);
  consumer_run = 1;
  own_watch = 1;
  reg_write(RegIrqEnable, 32'h100);

  // a disabled source moves neither the pair, the interrupt nor the safe state
  reg_write(RegFaultEnable, EverySource & ~32'(1 << FsAliveStall));
  set_class(FsAliveStall, 2);
  reg_write(RegPoisonRings, 32'h2);
  pair_left_idle = 0;
  alive_open(0, 1, 0, 32'hFF_FFFF);
  alive_stall(0, 8'd40);
  repeat (40) @(posedge clk);
  reg_check(alive_reg(0, OffAliveStatus), 32'h1, 32'hF, "ALIVE_STATUS of a disabled source");
  if (pair_left_idle) fail("disabled source moved the fault pair");
  if (irq_error !== 1'b0) fail("disabled source raised irq_error_o");
  reg_check(RegIrqStatus, 32'h0, 32'h100, "IRQ_STATUS.error of a disabled source");
  reg_check(RegSafeStatus, 32'h0, 32'h1, "safe state of a disabled source");

  // poisoning follows ALIVE_STATUS alone
  scene = take_scene();
  submit(1, scene_desc(scene), scene, FaultAlive);
  wait_records(100_000);
  alive_close(0);
  reg_write(RegPoisonRings, 32'h0);
  reg_write(RegFaultEnable, EverySource);
  restore_classes();
  clear_all_faults();

  // class 3 acts as class 2, and a bit left set through the engine reset stays out of the safe state
  set_class(FsAliveStall, 3);
  alive_open(0, 1, 0, 32'hFF_FFFF);
  alive_stall(0, 8'd60);
  reg_check(RegSafeStatus, 32'h1, 32'h1, "safe state from class 3");
  if (fault_pair != FaultPairFault) fail("class 3: fault pair idle");
  alive_close(0);
  reg_write(RegFaultStatus, EverySource & ~32'(1 << FsAliveStall));
  reg_check(RegFaultStatus, 32'(1 << FsAliveStall), EverySource, "stall bit left set");
  engine_reset_wait("class 3");
  repeat (200) @(posedge clk);
  reg_check(RegSafeStatus, 32'h0, 32'h1, "safe state after the engine reset with the bit set");
  reg_check(RegStatus, 32'h0, 32'h2, "STATUS.SAFE after the engine reset with the bit set");
  reg_check(RegFaultStatus, 32'(1 << FsAliveStall), 32'(1 << FsAliveStall),
            "stall bit kept by the engine reset");
  recover_after_reset(0);

  // raising the class of a set bit to 2 enters the safe state
  restore_classes();
  reg_check(RegSafeStatus, 32'h0, 32'h1, "class 1 with the bit set");
  set_class(FsAliveStall, 2);
  repeat (10) @(posedge clk);
  reg_check(RegSafeStatus, 32'h1, 32'h1, "safe state after raising the class of a set bit");
  restore_classes();
  clear_all_faults();
  engine_reset_wait("class raised");
  reg_check(RegSafeStatus, 32'h0, 32'h1, "safe state after the second engine reset");
  recover_after_reset(0);

  first_source_checks();

  // a clear that meets a new event on the same bit leaves it set
  consumer_run = 0;
  repeat (100) @(posedge clk);
  alive_open(0, 1, 0, 32'hFF_FFFF);
  alive_stall(0, 8'd50);
  clear_sweep(0);
  clear_sweep(1);
  alive_close(0);
  clear_all_faults();
  consumer_run = 1;

  for (int r = 0; r < 4; r++) begin
    scene = take_scene();
    submit(r, scene_desc(scene), scene, FaultBankInvalid);
  end
  wait_records(100_000);
  check_rings_done();
  if (own_steps < 5) fail($sformatf("only %0d own alive strobes seen", own_steps));
  own_watch = 0;
endtask

// alive window edges, measured on the fault pair against a stall of known timing
task automatic pair_delay(int source, output longint unsigned delay);
  longint unsigned sample_edge, fault_edge;
  clear_all_faults();
  alive_sampled(source, 8'd100, sample_edge);
  repeat (30) @(posedge clk);
  alive_sampled(source, 8'd100, sample_edge);
  wait_pair_fault(100, "stall", fault_edge);
  delay = fault_edge - sample_edge;
  $display("alive: fault pair %0d cycles after a stall strobe", delay);
endtask

task automatic expiry_delay(int source, int win_max, int widen, output longint unsigned delay);
  longint unsigned sample_edge, fault_edge;
  clear_all_faults();
  reg_write(alive_reg(source, OffAliveWinMax), 32'(win_max));
  alive_sampled(source, 8'd7, sample_edge);
  repeat (20) @(posedge clk);
  alive_sampled(source, 8'd8, sample_edge);
  if (widen > 0) begin
    repeat (win_max / 2) @(posedge clk);
    reg_write(alive_reg(source, OffAliveWinMax), 32'(widen));
  end
  wait_pair_fault(win_max + widen + 100, "expiry", fault_edge);
  delay = fault_edge - sample_edge;
  reg_check(alive_reg(source, OffAliveStatus), 32'h8, 32'hF, "ALIVE_STATUS after an expiry");
endtask

task automatic test_ctrl_alive();
  longint unsigned stall_delay, delay, sample_edge;
  logic [7:0] value;
  release_watch = 1;
  quiet_block();
  own_watch = 1;

  for (int s = 0; s < 4; s++) begin
    string what = $sformatf("source %0d", s);
    alive_open(s, 1, 0, 32'hFF_FFFF);
    pair_delay(s, stall_delay);

    // no strobe by WIN_MAX + 1 is an expiry in that cycle
    reg_write(alive_reg(s, OffAliveCtrl), 32'h0100);
    reg_write(alive_reg(s, OffAliveCtrl), 32'h0101);
    expiry_delay(s, 150, 0, delay);
    if (delay - stall_delay != 151) begin
      fail($sformatf(
           "%s: expiry after %0d cycles at WIN_MAX 150, expected 151", what, delay - stall_delay));
    end

    // a wider window applies to the interval already running
    reg_write(alive_reg(s, OffAliveCtrl), 32'h0100);
    reg_write(alive_reg(s, OffAliveCtrl), 32'h0101);
    expiry_delay(s, 150, 400, delay);
    if (delay - stall_delay != 401) begin
      fail($sformatf(
           "%s: expiry after %0d cycles with WIN_MAX widened to 400, expected 401",
           what,
           delay - stall_delay
           ));
    end

    // strobe exactly at WIN_MIN passes, an early repeat is stall and early
    clear_all_faults();
    reg_write(alive_reg(s, OffAliveCtrl), 32'h0100);
    alive_open(s, 3, 20, 300);
    value = 8'hF7;
    alive_pulse(s, value, 1);
    for (int i = 0; i < 4; i++) begin
      value += 8'd3;
      alive_pulse(s, value, 20);
    end
    repeat (10) @(posedge clk);
    reg_check(alive_reg(s, OffAliveStatus), 32'h0, 32'hF, {
              what, ": strobes at WIN_MIN, count wrapping by 3"});
    // the register read lies inside this interval, so one more good strobe starts the early one
    value += 8'd3;
    alive_pulse(s, value, 20);
    alive_pulse(s, value, 10);
    repeat (10) @(posedge clk);
    reg_check(alive_reg(s, OffAliveStatus), 32'h5, 32'hF, {what, ": early repeat"});
    reg_check(RegFaultStatus, 32'h5 << FsAliveStall, EverySource, {what, ": early repeat sources"});
    clear_all_faults();
    alive_pulse(s, value, 30);
    alive_pulse(s, value + 8'd3, 20);
    alive_pulse(s, value + 8'd9, 10);
    repeat (10) @(posedge clk);
    reg_check(alive_reg(s, OffAliveStatus), 32'h6, 32'hF, {what, ": early jump"});

    // the first strobe after enable arms without a check, even early and with any count
    alive_close(s);
    clear_all_faults();
    alive_open(s, 3, 20, 300);
    alive_pulse(s, 8'h10, 1);
    reg_write(alive_reg(s, OffAliveCtrl), 32'h0300);
    reg_write(alive_reg(s, OffAliveCtrl), 32'h0301);
    alive_pulse(s, 8'h99, 1);
    alive_pulse(s, 8'h9C, 20);
    repeat (10) @(posedge clk);
    reg_check(alive_reg(s, OffAliveStatus), 32'h0, 32'hF, {what, ": first strobe after enable"});
    alive_close(s);
    clear_all_faults();
  end
  // a disabled source never expires, and a new increment applies to the running interval
  clear_all_faults();
  pair_left_idle = 0;
  alive_open(1, 1, 0, 100);
  alive_pulse(1, 8'd5, 1);
  reg_write(alive_reg(1, OffAliveCtrl), 32'h0100);
  repeat (300) @(posedge clk);
  reg_check(alive_reg(1, OffAliveStatus), 32'h0, 32'hF, "disabled source after WIN_MAX");
  if (pair_left_idle) fail("disabled source moved the fault pair");
  alive_open(1, 1, 0, 300);
  alive_pulse(1, 8'd5, 1);
  alive_pulse(1, 8'd6, 30);
  repeat (10) @(posedge clk);
  reg_write(alive_reg(1, OffAliveCtrl), 32'h0201);
  alive_pulse(1, 8'd8, 30);
  repeat (10) @(posedge clk);
  reg_check(alive_reg(1, OffAliveStatus), 32'h0, 32'hF, "strobe with the increment changed");
  alive_close(1);
  if (own_steps < 2) fail($sformatf("only %0d own alive strobes seen", own_steps));
  own_watch = 0;

  // first own strobe OWN_ALIVE cycles after the synchronized release, and a new period at once
  if (own_strobe_edges.size() == 0) begin
    fail("no own alive strobe after rst_ni");
  end else if (own_strobe_edges[0] - release_edge < 1000 ||
               own_strobe_edges[0] - release_edge > 1004) begin
    fail($sformatf(
         "first own alive strobe %0d cycles after the release of rst_ni, period 1000",
         own_strobe_edges[0] - release_edge
         ));
  end
  wait (own_alive_strobe === 1'b1);
  repeat (20) @(posedge clk);
  reg_write(RegOwnAlive, 32'd300);
  begin
    int first = own_strobe_edges.size();
    repeat (1000) @(posedge clk);
    if (own_strobe_edges.size() < first + 3) begin
      fail($sformatf(
           "%0d own alive strobes in 1,000 cycles at period 300", own_strobe_edges.size() - first));
    end else begin
      if (own_strobe_edges[first] - own_strobe_edges[first-1] > 300) begin
        fail($sformatf(
             "own alive strobe %0d cycles after the one before the new period 300",
             own_strobe_edges[first] - own_strobe_edges[first-1]
             ));
      end
      for (int i = first + 1; i < own_strobe_edges.size(); i++) begin
        if (own_strobe_edges[i] - own_strobe_edges[i-1] != 300) begin
          fail($sformatf(
               "own alive strobes %0d cycles apart at period 300",
               own_strobe_edges[i] - own_strobe_edges[i-1]
               ));
        end
      end
    end
  end
  reg_write(RegOwnAlive, 32'h3E8);
endtask

// rings: prefetch depth, index wrap, a completion ring of two entries
task automatic test_ctrl_rings();
  logic [31:0] data;
  hd_scene scene;
  release_watch = 1;
  bring_up(1, 0);
  consumer_run = 1;
  cpl_watch = 1;

  // prefetch only below DESC_PROD and at most two ahead
  reg_write(RegCtrl, 32'h0);
  setup_ring(0);
  for (int j = 0; j < 5; j++) begin
    scene = take_scene();
    submit(0, scene_desc(scene), scene, FaultNone, CorruptNone, CorruptNone, -1, -1, 0);
  end
  desc_slots_read[0] = 0;
  repeat (2000) @(posedge clk);
  if (desc_slots_read[0] != 0)
    fail($sformatf("%0d descriptors read at DESC_PROD 0", desc_slots_read[0]));
  reg_check(ring_reg(0, OffRingStatus), 32'h05, 32'hF7, "RING_STATUS at DESC_PROD 0");
  reg_write(ring_reg(0, OffDescProd), 32'h1);
  repeat (2000) @(posedge clk);
  if (desc_slots_read[0] != 1)
    fail($sformatf("%0d descriptors read at DESC_PROD 1", desc_slots_read[0]));
  reg_check(ring_reg(0, OffRingStatus), 32'h15, 32'hF7, "RING_STATUS at DESC_PROD 1");
  reg_write(ring_reg(0, OffDescProd), 32'h5);
  repeat (3000) @(posedge clk);
  if (desc_slots_read[0] != 2)
    fail($sformatf("%0d descriptors read with 5 published", desc_slots_read[0]));
  reg_check(ring_reg(0, OffRingStatus), 32'h25, 32'hF7, "RING_STATUS with 5 published");
  reg_write(RegCtrl, 32'h1);
  wait_records(200_000);
  if (desc_slots_read[0] != 5)
    fail($sformatf("%0d descriptor reads for 5 jobs", desc_slots_read[0]));

  // ring 1 of two entries across the index wrap, ring 2 of four across the counter wrap
  setup_ring(1, 1, 0, 16'hFFFE, 16'hFFFF);
  setup_ring(2, 2, 0, 16'hFFF9, 16'hFFFD);
  consume_enable[1] = 0;
  submit_scene(1);
  submit_scene(1);
  for (int j = 0; j < 6; j++) submit_scene(2);
  wait_records(200_000);
  reg_check(ring_reg(1, OffCplProd), 32'h0, 32'hFFFF, "CPL_PROD of ring 1 at the wrap");

  // index 0 meets a full completion ring, since 0 - FFFE is 2
  host_cons[1] += 16'd1;
  scene = take_scene();
  submit(1, scene_desc(scene), scene, FaultNone);
  host_cons[1] -= 16'd1;
  repeat (20_000) @(posedge clk);
  if (model.rings[1].accepted.exists(0)) fail("ring 1 wrote index 0 into a full completion ring");
  reg_check(ring_reg(1, OffDescCons), 32'h0, 32'hFFFF, "DESC_CONS of ring 1 while full");
  consume_enable[1] = 1;
  for (int j = 0; j < 4; j++) submit_scene(1);
  wait_records(200_000);
  check_rings_done();
  reg_check(ring_reg(1, OffRecCounter), 32'h6, 32'hFFFF, "REC_COUNTER of ring 1");
  reg_check(ring_reg(2, OffRecCounter), 32'h3, 32'hFFFF, "REC_COUNTER of ring 2");
  reg_check(ring_reg(1, OffRingStatus), 32'h05, 32'hF7, "RING_STATUS of ring 1 at the end");
  for (int r = 0; r < 3; r++) check_cpl_prod(r, "end");
  cpl_watch = 0;
endtask

// record write retries against RETRY
longint unsigned behind_addr = '1;
longint unsigned behind_aw_starts[$];
longint unsigned aw_valid_since = 0;
bit aw_waiting = 0;
int unsigned behind_held = 0;

// the edge on which each AW to the watched slot first showed its valid
always @(posedge clk) begin
  if (!rst_n) begin
    aw_waiting = 0;
  end else if (axi_req.aw_valid) begin
    if (!aw_waiting) aw_valid_since = edge_now();
    aw_waiting = !axi_rsp.aw_ready;
    if (axi_rsp.aw_ready && 64'(axi_req.aw.addr) == behind_addr) begin
      behind_aw_starts.push_back(aw_valid_since);
    end
  end
end

task automatic stop_ring(int ring, int errors, string what);
  longint unsigned slot;
  logic [15:0] index = desc_prod[ring];
  int unsigned accepted;
  int unsigned errors_before = write_errors_seen;
  longint unsigned start = cycle;
  longint unsigned stop_edge, recovery_edge;
  logic [31:0] data;
  slot = record_slot(ring, index);
  record_writes.delete(slot);
  mem.write_errors[slot] = errors;
  behind_addr = record_slot(ring, index + 16'd1);
  behind_aw_starts.delete();
  submit_scene(ring);

  // the job behind is published once the first write has failed, and W is held until it has
  // been admitted, so that its record is assembled after the stop
  while (write_errors_seen == errors_before && cycle - start < 200_000) @(posedge clk);
  if (errors > 1) mem.w_ready_percent = 0;
  submit_scene(ring);
  if (errors > 1) begin
    wait_admitted(ring, index + 16'd1);
    mem.w_ready_percent = 70;
  end
  while (write_errors_seen < errors_before + errors && cycle - start < 200_000) @(posedge clk);
  stop_edge = edge_now();
  reg_poll(ring_reg(ring, OffRingStatus), 32'h3, 32'h2, 200_000, {what, ": ring stopped"});
  reg_check(RegFaultStatus, 32'(1 << FsRecRetry) | 32'(1 << FsAxiWrite),
            32'(1 << FsRecRetry) | 32'(1 << FsAxiWrite), {what, ": sources"});
  reg_check(ring_reg(ring, OffCplProd), 32'(index), 32'hFFFF, {what, ": CPL_PROD at the stop"});

  // no later record, and no more attempts at the stopped one
  accepted = model.rings[ring].accepted.size();
  submit_scene(ring);
  repeat (10_000) @(posedge clk);
  if (writes_to(slot) != errors) begin
    fail($sformatf("%s: %0d writes of the record, expected %0d", what, writes_to(slot), errors));
  end
  if (model.rings[ring].accepted.size() != accepted) fail({what, ": stopped ring wrote a record"});
  if (writes_to(record_slot(ring, desc_prod[ring] - 16'd1)) != 0) begin
    fail({what, ": write to the slot of a job behind the stop"});
  end

  // the job right behind the failed record: never written while stopped, run again after recovery
  foreach (behind_aw_starts[i]) begin
    if (behind_aw_starts[i] > stop_edge) begin
      fail($sformatf(
           "%s: record of index %0d started %0d cycles after the ring stopped",
           what,
           index + 16'd1,
           behind_aw_starts[i] - stop_edge
           ));
    end
  end
  reg_read(ring_reg(ring, OffDescCons), data);
  if (behind_aw_starts.size() == 0 && 16'(data[15:0] - index) >= 16'd2) behind_held++;
  else if (errors > 1) fail({what, ": the job behind was not admitted and held while stopped"});
  recovery_edge = edge_now();
  recover_ring(ring);
  reg_check(ring_reg(ring, OffRingStatus), 32'h1, 32'h3, {what, ": ENABLE clears STOPPED"});
  wait_records(200_000);
  if (behind_aw_starts.size() == 0 || behind_aw_starts[$] < recovery_edge) begin
    fail($sformatf("%s: index %0d not written after the recovery", what, index + 16'd1));
  end
  behind_addr = '1;
  clear_faults();
endtask

task automatic test_ctrl_retry();
  longint unsigned slot;
  logic [15:0] index;
  release_watch = 1;
  bring_up(1, 4);
  consumer_run = 1;
  cpl_watch = 1;
  mem.b_delay_max = 200;
  for (int r = 0; r < 4; r++) submit_scene(r);
  wait_records(200_000);

  // one retry allowed: one error is mended, the record behind it may land first
  reg_write(RegRetry, 32'h1);
  index = desc_prod[0];
  slot  = record_slot(0, index);
  record_writes.delete(slot);
  mem.write_errors[slot] = 1;
  for (int j = 0; j < 3; j++) submit_scene(0);
  wait_records(200_000);
  check_cpl_prod(0, "one error at RETRY 1");
  if (writes_to(slot) != 2)
    fail($sformatf("%0d writes of a record with one error", writes_to(slot)));
  reg_check(ring_reg(0, OffRingStatus), 32'h1, 32'h3, "ring 0 running after one error");
  clear_faults();

  stop_ring(1, 2, "two errors at RETRY 1");
  reg_write(RegRetry, 32'h0);
  stop_ring(2, 1, "one error at RETRY 0");
  reg_write(RegRetry, 32'h3);
  stop_ring(3, 4, "four errors at RETRY 3");
  $display("%0d of 3 jobs behind a stopped ring admitted and held until the recovery", behind_held);
  for (int r = 0; r < 4; r++) submit_scene(r);
  wait_records(200_000);

  // rst_ni with writes open and reads outstanding, under the release check
  cpl_watch = 0;
  mem.aw_ready_percent = 20;
  mem.w_ready_percent = 20;
  for (int j = 0; j < 8; j++) submit_scene(j % 4);
  wait_busy_bus();
  consumer_run = 0;
  reset_block(3);
  recover_after_reset(1);
  wait_records(300_000);
  check_rings_done();
endtask

// admission credit and fetch delay, seen on the snapshot reads
typedef struct {
  int ring;
  logic [15:0] index;
  longint unsigned first_read;
  longint unsigned last_beat;
} fetch_t;

task automatic fetch_times(int rings, int jobs, output fetch_t fetches[$]);
  fetch_t spans[$];
  int first[4];
  for (int r = 0; r < rings; r++) first[r] = desc_prod[r];
  for (int j = 0; j < jobs; j++) submit_scene(j % rings);
  wait_records(400_000);
  for (int r = 0; r < rings; r++) begin
    for (logic [15:0] i = 16'(first[r]); i != desc_prod[r]; i++) begin
      fetch_t span;
      longint unsigned key = snap_addr(r, i);
      longint unsigned beat = model.rings[r].expected[int'(i)].snap_last_beat;
      span.ring  = r;
      span.index = i;
      if (!snap_first_ar.exists(key) || !mem.beat_cycle.exists(beat)) begin
        fail($sformatf("ring %0d index %0d: snapshot read not seen", r, i));
        continue;
      end
      span.first_read = snap_first_ar[key];
      span.last_beat  = mem.beat_cycle[beat];
      spans.push_back(span);
    end
  end
  spans.sort(s) with (s.first_read);
  fetches = spans;
endtask

task automatic test_ctrl_credit();
  fetch_t fetches[$];
  int overlaps = 0;
  int judged;
  longint unsigned write_cycle;
  release_watch = 1;
  bring_up(1, 4);
  consumer_run = 1;

  // the reset credit lets fetches overlap
  snap_first_ar.delete();
  fetch_times(4, 8, fetches);
  for (int i = 1; i < fetches.size(); i++)
    if (fetches[i].first_read < fetches[i-1].last_beat) overlaps++;
  $display("credit: %0d of %0d fetches overlap the one before at the reset credit", overlaps,
           fetches.size() - 1);
  if (overlaps == 0) fail("reset credit: no fetch overlaps the job before it");

  // one credit: a fetch starts only after the job before it has entered the match engine
  reg_write(RegCredit, 32'h1);
  snap_first_ar.delete();
  fetch_times(2, 6, fetches);
  for (int i = 1; i < fetches.size(); i++) begin
    if (fetches[i].first_read <= fetches[i-1].last_beat) begin
      fail($sformatf(
           "credit 1: ring %0d index %0d fetched at %0d, before the last beat of the job before at %0d",
           fetches[i].ring,
           fetches[i].index,
           fetches[i].first_read,
           fetches[i-1].last_beat
           ));
    end
  end

  // fetch delay after every credit return
  reg_write(RegCredit, 32'h0BB8_0001);
  snap_first_ar.delete();
  fetch_times(2, 4, fetches);
  for (int i = 1; i < fetches.size(); i++) begin
    if (fetches[i].first_read < fetches[i-1].last_beat + 3000) begin
      fail($sformatf(
           "fetch delay 3000: fetch at %0d, the last beat of the job before at %0d",
           fetches[i].first_read,
           fetches[i-1].last_beat
           ));
    end
  end

  // credit lowered with jobs in flight: later admissions wait until none is in use
  reg_write(RegCredit, ResetCredit);
  snap_first_ar.delete();
  mem.latency_min = 400;
  mem.latency_max = 400;
  fork
    fetch_times(4, 8, fetches);
    begin
      while (snap_first_ar.size() < 2) @(posedge clk);
      write_cycle = mem.cycle;
      reg_write(RegCredit, 32'h1);
    end
  join
  judged = 0;
  for (int i = 1; i < fetches.size(); i++) begin
    if (fetches[i].first_read < write_cycle + 200) continue;
    judged++;
    for (int j = 0; j < i; j++) begin
      if (fetches[j].last_beat >= fetches[i].first_read) begin
        fail($sformatf(
             "credit lowered to 1: fetch at %0d while the job fetched at %0d ends at %0d",
             fetches[i].first_read,
             fetches[j].first_read,
             fetches[j].last_beat
             ));
      end
    end
  end
  if (judged == 0) fail("credit lowered to 1: no fetch started after the write");
  mem.latency_min = 100;
  reg_write(RegCredit, ResetCredit);
  check_rings_done();
endtask

// engine reset: what it clears and what it keeps
task automatic wait_ring_records(int ring, int unsigned limit);
  longint unsigned start = cycle;
  while (model.rings[ring].accepted.size() < model.rings[ring].expected.size()) begin
    if (cycle - start > limit) begin
      fail($sformatf("ring %0d: records missing after %0d cycles", ring, limit));
      break;
    end
    repeat (16) @(posedge clk);
  end
endtask

task automatic test_ctrl_engreset();
  logic [31:0] data;
  logic [15:0] held;
  int unsigned loads;
  int records[4];
  hd_scene scene;
  release_watch = 1;
  bring_up(2, 4);
  consumer_run = 1;
  mem.b_delay_max = 100;

  // settings that the engine reset keeps
  reg_write(RegCredit, 32'h0007_0003);
  reg_write(RegWatchdog, 32'h9000);
  reg_write(RegSkipLimit, 32'h0C);
  reg_write(stream_reg(5, OffStreamCtrl), 32'h103);
  reg_write(RegFaultEnable, EverySource & ~32'(1 << FsStSkip));
  reg_write(RegFaultClass1, 32'h154);
  reg_write(RegIrqEnable, 32'h10F);
  reg_write(RegPoisonRings, 32'h8000);
  reg_write(alive_reg(2, OffAliveWinMin), 32'h33);
  reg_write(alive_reg(2, OffAliveWinMax), 32'h4444);
  reg_write(alive_reg(2, OffAliveCtrl), 32'h0300);
  reg_write(RegCalBase + RegCalSetStride + 12'hC, 32'h0001_3FFF);
  reg_write(RegStInterval, 32'h1_2345);
  reg_write(RegStAddrLo, 32'h0000_4000);
  reg_write(RegStShape, 32'h0101_0104);
  reg_write(ring_reg(2, OffRingCtrl), 32'h51);
  reg_write(ring_reg(0, OffRecCounter), 32'h55, 1'b1);

  // rings 1 and 2 finish, ring 3 stops on its first write error
  for (int j = 0; j < 4; j++) submit_scene(1 + j % 2);
  reg_write(RegRetry, 32'h0);
  mem.write_errors[record_slot(3, desc_prod[3])] = 1;
  submit_scene(3);
  reg_poll(ring_reg(3, OffRingStatus), 32'h3, 32'h2, 200_000, "ring 3 stopped");
  for (int r = 1; r < 3; r++) wait_ring_records(r, 200_000);
  for (int r = 1; r < 3; r++) records[r] = model.rings[r].accepted.size();

  // a job holds bank 1, so its load stays queued
  mem.latency_min = 3000;
  mem.latency_max = 3000;
  scene = take_scene();
  begin
    hd_desc_t desc = scene_desc(scene);
    desc.bank = 8'd1;
    submit(0, desc, scene, FaultNone);
  end
  held = desc_prod[0] - 16'd1;
  wait_admitted(0, held);
  loads = cb_reads;
  start_codebook(1);
  reg_check(RegCbCmd, 32'h4000_0001, 32'h4000_0003, "load queued behind the job");
  reg_check(RegBankStatus, 32'h2, 32'hF, "bank 1 INVALID while its load is queued");
  reg_check(RegStatus, 32'h1, 32'h9, "STATUS.IDLE clear with a job and a load queued");
  reg_check(ring_reg(0, OffRingStatus), 32'h1, 32'h5,
            "RING_STATUS.IDLE clear with a job in flight");

  consumer_run = 0;
  repeat (200) @(posedge clk);
  reg_write(RegCtrl, 32'h3);
  reg_check(RegCtrl, 32'h3, 32'h3, "CTRL.ENG_RESET while the engine reset runs");
  reg_check(RegStatus, 32'h4, 32'h5, "STATUS while the engine reset runs");
  reg_poll(RegStatus, 32'h5, 32'h1, 200_000, "engine reset");
  mem.latency_min = 100;
  mem.latency_max = 400;

  // cleared
  reg_check(RegCtrl, 32'h1, 32'h3, "CTRL after the engine reset");
  reg_check(RegCbCmd, 32'h0, 32'h4000_0000, "queued load dropped");
  reg_check(RegBankStatus, 32'h2, 32'hF, "bank 0 VALID, bank 1 INVALID");
  for (int s = 0; s < NumStreams; s++) begin
    reg_check(stream_reg(s, OffStreamStatus), 32'h0, 32'h1FF_FFFF, $sformatf(
              "stream %0d STATUS after the engine reset", s));
  end
  for (int r = 0; r < 4; r++) begin
    string what = $sformatf("ring %0d after the engine reset", r);
    reg_check(ring_reg(r, OffRingStatus), 32'h04, 32'hF7, {what, ": RING_STATUS"});
    reg_check(ring_reg(r, OffRingCtrl), (r == 2) ? 32'h50 : 32'h0, 32'h71, {what, ": RING_CTRL"});
    reg_check(ring_reg(r, OffDescCons), 32'h0, 32'hFFFF, {what, ": DESC_CONS"});
    reg_check(ring_reg(r, OffCplProd), 32'h0, 32'hFFFF, {what, ": CPL_PROD"});
    reg_check(ring_reg(r, OffDescProd), 32'(desc_prod[r]), 32'hFFFF, {what, ": DESC_PROD"});
    reg_check(ring_reg(r, OffCplHostCons), 32'(host_cons[r]), 32'hFFFF, {what, ": CPL_HOST_CONS"});
    reg_check(ring_reg(r, OffRingSize), 32'h4, 32'hF, {what, ": RING_SIZE"});
    reg_check(ring_reg(r, OffRecDataId), record_id(r), '1, {what, ": REC_DATA_ID"});
    reg_check(ring_reg(r, OffDescBaseLo), 32'(desc_base(r)), '1, {what, ": DESC_BASE_LO"});
    reg_check(ring_reg(r, OffCplBaseHi), 32'(cpl_base(r) >> 32), 32'hFF, {what, ": CPL_BASE_HI"});
  end
  for (int r = 1; r < 3; r++) begin
    reg_check(ring_reg(r, OffRecCounter), 32'(records[r]), 32'hFFFF, $sformatf(
              "ring %0d REC_COUNTER kept", r));
  end

  // kept
  reg_check(RegCredit, 32'h0007_0003, 32'hFFFF_000F, "CREDIT kept");
  reg_check(RegWatchdog, 32'h9000, 32'hFF_FFFF, "WATCHDOG kept");
  reg_check(RegRetry, 32'h0, 32'hF, "RETRY kept");
  reg_check(RegSkipLimit, 32'h0C, 32'hFF, "SKIP_LIMIT kept");
  reg_check(stream_reg(5, OffStreamCtrl), 32'h103, 32'h1FF, "stream CTRL kept");
  reg_check(stream_reg(6, OffStreamDataId), stream_id(6), '1, "stream DATA_ID kept");
  reg_check(RegCbAddrLo, 32'(cb_addr(1)), '1, "CB_ADDR_LO kept");
  reg_check(RegFaultEnable, EverySource & ~32'(1 << FsStSkip), EverySource, "FAULT_ENABLE kept");
  reg_check(RegFaultClass1, 32'h154, 32'h3FF, "FAULT_CLASS1 kept");
  reg_check(RegIrqEnable, 32'h10F, 32'h10F, "IRQ_ENABLE kept");
  reg_check(RegPoisonRings, 32'h8000, 32'hFFFF, "POISON_RINGS kept");
  reg_check(alive_reg(2, OffAliveWinMin), 32'h33, 32'hFF_FFFF, "WIN_MIN kept");
  reg_check(alive_reg(2, OffAliveWinMax), 32'h4444, 32'hFF_FFFF, "WIN_MAX kept");
  reg_check(alive_reg(2, OffAliveCtrl), 32'h0300, 32'hFF01, "ALIVE_CTRL kept");
  reg_check(RegCalBase + RegCalSetStride + 12'hC, 32'h0001_3FFF, '1, "calibration kept");
  reg_check(RegStInterval, 32'h1_2345, '1, "ST_INTERVAL kept");
  reg_check(RegStAddrLo, 32'h0000_4000, '1, "ST_ADDR_LO kept");
  reg_check(RegStShape, 32'h0101_0104, '1, "ST_SHAPE kept");
  reg_check(RegProgError, 32'h1, 32'h7F, "PROG_ERROR kept");
  reg_check(RegFaultStatus, 32'(1 << FsRecRetry) | 32'(1 << FsAxiWrite) | 32'(1 << FsProgError),
            32'(1 << FsRecRetry) | 32'(1 << FsAxiWrite) | 32'(1 << FsProgError),
            "FAULT_STATUS kept");
  reg_check(RegEccCorr, 32'h0, '1, "ECC_CORR kept");
  repeat (5000) @(posedge clk);
  if (cb_reads != loads) fail("the dropped load read its object");
  reg_check(RegBankStatus, 32'h2, 32'hF, "bank 1 still INVALID");

  // back to work on reloaded banks
  reg_write(RegRetry, 32'h3);
  reg_write(RegCredit, ResetCredit);
  reg_write(RegProgError, 32'h7F);
  clear_faults();
  load_codebook(1);
  recover_after_reset(0);
  for (int r = 0; r < 4; r++) submit_scene(r);
  wait_records(300_000);
  check_rings_done();
endtask

// self-test timer and its control bits, with admission off so that nothing runs
task automatic st_status_at(longint unsigned start_edge, logic [31:0] mask, logic [31:0] value,
                            logic [11:0] addr, string what);
  logic [31:0] data;
  read_at(start_edge, addr, data);
  if ((data & mask) != value) begin
    fail($sformatf(
         "%s: %03x reads %08x at edge %0d, expected %08x", what, addr, data, start_edge, value));
  end
endtask

task automatic test_ctrl_timer();
  logic [31:0] rdata;
  bit error;
  longint unsigned write_edge;
  localparam int unsigned Interval = 300;
  localparam int unsigned Margin = 10;
  release_watch = 1;
  quiet_block();

  // count restarts on ENABLE and expires every ST_INTERVAL cycles
  reg_write(RegStInterval, Interval);
  apb_transfer(1'b1, RegStCtrl, 32'h1, 4'hF, rdata, error, write_edge);
  st_status_at(write_edge + Interval - Margin, 32'h3, 32'h0, RegStStatus,
               "before the first expiry");
  st_status_at(write_edge + Interval + Margin, 32'h3, 32'h1, RegStStatus, "after the first expiry");
  st_status_at(write_edge + 2 * Interval - Margin, '1, 32'h0, RegStOverrun,
               "before the second expiry");
  st_status_at(write_edge + 2 * Interval + Margin, '1, 32'h1, RegStOverrun,
               "after the second expiry");

  // an ST_INTERVAL write restarts the count
  repeat (Interval / 2) @(posedge clk);
  apb_transfer(1'b1, RegStInterval, 32'(2 * Interval), 4'hF, rdata, error, write_edge);
  st_status_at(write_edge + 2 * Interval - Margin, '1, 32'h1, RegStOverrun,
               "before the expiry after an ST_INTERVAL write");
  st_status_at(write_edge + 2 * Interval + Margin, '1, 32'h2, RegStOverrun,
               "after the expiry after an ST_INTERVAL write");

  // clearing ENABLE stops the timer, and TRIGGER works without it
  reg_write(RegStCtrl, 32'h0);
  repeat (5 * Interval) @(posedge clk);
  reg_check(RegStOverrun, 32'h2, '1, "ST_OVERRUN with the timer off");
  reg_write(RegStCtrl, 32'h2);
  reg_check(RegStOverrun, 32'h3, '1, "ST_OVERRUN after a trigger meets a pending self-test");
  reg_check(RegStCtrl, 32'h0, 32'h7, "ST_CTRL reads TRIGGER and CANCEL as 0");

  // cancel, a trigger in the same write ignored, and no outcome counted
  reg_write(RegStCtrl, 32'h6);
  reg_check(RegStStatus, 32'h0, 32'hF, "ST_STATUS after CANCEL with TRIGGER");
  reg_check(RegStOverrun, 32'h3, '1, "ST_OVERRUN after CANCEL with TRIGGER");
  reg_write(RegStCtrl, 32'h6);
  reg_check(RegStStatus, 32'h0, 32'hF, "ST_STATUS after CANCEL with TRIGGER and none pending");
  reg_write(RegStCtrl, 32'h2);
  reg_check(RegStStatus, 32'h1, 32'hF, "ST_STATUS after TRIGGER");
  reg_write(RegStCtrl, 32'h4);
  reg_check(RegStStatus, 32'h0, 32'hF, "ST_STATUS after CANCEL");
  reg_check(RegStPass, 32'h0, '1, "ST_PASS after cancelled self-tests");
  reg_check(RegStMismatch, 32'h0, '1, "ST_MISMATCH after cancelled self-tests");
  reg_check(RegStSkip, 32'h0, '1, "ST_SKIP after cancelled self-tests");

  // a write of any value clears a count
  reg_write(RegStOverrun, 32'h1234_5678);
  reg_check(RegStOverrun, 32'h0, '1, "ST_OVERRUN after a write");

  // the setup registers take writes again once nothing is pending
  reg_write(RegStExpSig, 32'h0BAD_CAFE);
  reg_check(RegStExpSig, 32'h0BAD_CAFE, '1, "ST_EXP_SIG with nothing pending");
  reg_check(RegProgError, 32'h0, 32'h7F, "PROG_ERROR after the timer checks");
endtask

// stage watchdog on a read or a record write that the bus holds
typedef enum int {
  HoldSnapshot,
  HoldDescriptor,
  HoldWrite
} hold_e;

// the descriptor read of ring 1 is answered at the usual latency and every later read is held
task automatic hold_after_descriptor(int unsigned slots_before);
  while (desc_slots_read[1] == slots_before) @(posedge clk);
  @(negedge clk);
  mem.latency_min = 30_000;
  mem.latency_max = 30_000;
endtask

task automatic watchdog_hang(hold_e hold);
  string what;
  logic [31:0] data;
  longint unsigned start;
  longint unsigned snapshot_key;
  int held;
  int unsigned slots_before;
  case (hold)
    HoldSnapshot: what = "snapshot read held";
    HoldDescriptor: what = "descriptor read held";
    default: what = "record write held";
  endcase
  release_watch = 1;
  bring_up(1, 4);
  consumer_run = 1;
  reg_write(RegOwnAlive, 32'd200);
  reg_write(RegWatchdog, 32'd600);
  submit_scene(0);
  wait_records(200_000);
  clear_faults();

  snapshot_key = snap_addr(1, desc_prod[1]) & ~64'h1FFF;
  snap_first_ar.delete(snapshot_key);
  slots_before = desc_slots_read[1];
  case (hold)
    HoldSnapshot: begin
      fork
        hold_after_descriptor(slots_before);
        submit_scene(1);
      join
    end
    HoldDescriptor: begin
      mem.latency_min = 30_000;
      mem.latency_max = 30_000;
      submit_scene(1);
    end
    default: begin
      mem.aw_ready_percent = 0;
      submit_scene(1);
    end
  endcase
  start = cycle;
  forever begin
    reg_read(RegFaultStatus, data);
    if (data[FsWatchdog]) break;
    if (cycle - start > 20_000) begin
      fail($sformatf("%s: no stage watchdog after 20,000 cycles at WATCHDOG 600", what));
      break;
    end
    repeat (20) @(posedge clk);
  end
  reg_check(RegSafeStatus, 32'h2, 32'h2, {what, ": SAFE_STATUS own counter held"});

  // the read that hangs is the one the case names
  if (hold != HoldWrite && mem.reads_outstanding == 0) fail({what, ": no read outstanding at the trip"});
  if (hold == HoldSnapshot && !snap_first_ar.exists(snapshot_key)) begin
    fail({what, ": the job's snapshot read was never issued"});
  end
  if (hold == HoldDescriptor && snap_first_ar.exists(snapshot_key)) begin
    fail({what, ": the job read its snapshot before the descriptor landed"});
  end
  if (hold == HoldDescriptor && desc_slots_read[1] != slots_before + 1) begin
    fail($sformatf("%s: %0d descriptor slots read", what, desc_slots_read[1] - slots_before));
  end

  // the own counter stands still and the source fires once per hang
  repeat (50) @(posedge clk);
  held = own_strobe_edges.size();
  reg_write(RegFaultStatus, 32'(1 << FsWatchdog));
  repeat (2000) @(posedge clk);
  if (own_strobe_edges.size() != held) begin
    fail($sformatf(
         "%s: %0d own alive strobes during a watchdog hang", what, own_strobe_edges.size() - held));
  end
  reg_check(RegFaultStatus, 32'h0, 32'(1 << FsWatchdog), {
            what, ": watchdog raised again in one hang"});

  // the job finishes once the bus lets it go
  mem.aw_ready_percent = 70;
  mem.latency_min = 100;
  mem.latency_max = 400;
  wait_records(200_000);
  check_rings_done();
  reg_write(RegOwnAlive, 32'h3E8);
endtask

task automatic test_ctrl_watchdog();
  watchdog_hang(HoldSnapshot);
  watchdog_hang(HoldDescriptor);
endtask

task automatic test_ctrl_watchdog_write();
  watchdog_hang(HoldWrite);
endtask

// a pending self-test goes before every ring and ignores ring poisoning
int first_snapshot_id = -1;
bit snapshot_order_watch = 0;

always @(posedge clk) begin
  if (rst_n && snapshot_order_watch && first_snapshot_id < 0 && axi_req.ar_valid &&
      axi_rsp.ar_ready && axi_req.ar.id >= AxiIdW'(StreamSnap0) &&
      axi_req.ar.id != AxiIdW'(StreamCodebook)) begin
    first_snapshot_id = int'(axi_req.ar.id);
  end
end

task automatic st_wait_ended(int unsigned runs, string what);
  logic [31:0] pass, mismatch;
  longint unsigned start = cycle;
  forever begin
    reg_read(RegStPass, pass);
    reg_read(RegStMismatch, mismatch);
    if (pass + mismatch >= runs) break;
    if (cycle - start > 100_000) begin
      fail($sformatf("%s: %0d self-tests ran, expected %0d", what, pass + mismatch, runs));
      break;
    end
    repeat (50) @(posedge clk);
  end
  reg_check(RegStSkip, 32'h0, '1, {what, ": ST_SKIP"});
endtask

task automatic test_ctrl_st_admit();
  hd_scene scene;
  release_watch = 1;
  bring_up(1, 4);
  consumer_run = 1;
  st_place(cases.scenes[0]);
  st_program(cases.scenes[0], 0);
  // the expected signature is left at zero, so keep the mismatch off the pair
  reg_write(RegFaultEnable, EverySource & ~32'(1 << FsStMismatch));

  // checked descriptors on every ring and a pending self-test meet when admission opens
  reg_write(RegCtrl, 32'h0);
  reg_write(RegCredit, 32'h1);
  for (int r = 0; r < 4; r++) submit_scene(r);
  for (int r = 0; r < 4; r++) wait_prefetched(r);
  reg_write(RegStCtrl, 32'h2);
  reg_check(RegStStatus, 32'h1, 32'h3, "self-test pending before admission opens");
  snapshot_order_watch = 1;
  reg_write(RegCtrl, 32'h1);
  wait_records(200_000);
  st_wait_ended(1, "self-test against four rings");
  if (first_snapshot_id != int'(StreamSelfTest)) begin
    fail($sformatf("first snapshot read on id %0d, not the self-test's", first_snapshot_id));
  end

  // every ring poisoned by an alive fault, the self-test still runs
  reg_write(RegCredit, ResetCredit);
  reg_write(RegPoisonRings, 32'hF);
  alive_open(0, 1, 0, 32'hFF_FFFF);
  alive_stall(0, 8'd70);
  reg_check(alive_reg(0, OffAliveStatus), 32'h1, 32'hF, "stall that poisons every ring");
  reg_write(RegStCtrl, 32'h2);
  scene = take_scene();
  submit(2, scene_desc(scene), scene, FaultAlive);
  st_wait_ended(2, "self-test with every ring poisoned");
  wait_records(200_000);
  alive_close(0);
  reg_write(RegPoisonRings, 32'h0);
  for (int r = 0; r < 4; r++) submit_scene(r);
  wait_records(200_000);
  check_rings_done();
endtask

string ctrl_test_names[$] = '{
    "ctrl_watchdog",
    "ctrl_watchdog_write",
    "ctrl_st_admit",
    "ctrl_regs",
    "ctrl_safety",
    "ctrl_alive",
    "ctrl_rings",
    "ctrl_retry",
    "ctrl_credit",
    "ctrl_engreset",
    "ctrl_timer"
};

`HD_TB_TEST(ctrl_regs)
`HD_TB_TEST(ctrl_safety)
`HD_TB_TEST(ctrl_alive)
`HD_TB_TEST(ctrl_rings)
`HD_TB_TEST(ctrl_retry)
`HD_TB_TEST(ctrl_credit)
`HD_TB_TEST(ctrl_engreset)
`HD_TB_TEST(ctrl_watchdog)
`HD_TB_TEST(ctrl_watchdog_write)
`HD_TB_TEST(ctrl_st_admit)
`HD_TB_TEST(ctrl_timer)
