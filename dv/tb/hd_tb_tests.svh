// block code "HD" and version 1.0, as the specification gives them
localparam logic [31:0] ExpectedId = 32'h4844_0100;

// register reset values
task automatic check_reset_values();
  logic [31:0] build = 32'(Cfg.NumCh) | (32'(Cfg.NumBasis) << 8) | (32'(Cfg.NumAngles) << 16) |
        (32'(Cfg.NumBanks) << 20) | (32'(Cfg.NumSlots) << 24) | ((Cfg.AxiDataW == 256) ? 32'h1000_0000 : 32'h0);
  logic [31:0] build2 = 32'(Cfg.BankCodewords) | (32'(Cfg.MaxSnap) << 16) | (32'(Cfg.MaxVirt) << 24);

  reg_check(RegId, ExpectedId, '1, "ID");
  reg_check(RegBuild, build, '1, "BUILD");
  reg_check(RegBuild2, build2, '1, "BUILD2");
  reg_check(RegCtrl, 32'h0, 32'h3, "CTRL");
  reg_check(RegStatus, 32'h9, 32'hF, "STATUS");
  reg_check(RegCredit, ResetCredit, 32'hFFFF_000F, "CREDIT");
  reg_check(RegAdmitWindow, ResetAdmitWindow, '1, "ADMIT_WINDOW");
  reg_check(RegRankFrac, 32'h100, 32'hFFFF, "RANK_FRAC");
  reg_check(RegRankFloor, ResetRankFloor, 32'hFF_FFFF, "RANK_FLOOR");
  reg_check(RegWatchdog, 32'h1_0000, 32'hFF_FFFF, "WATCHDOG");
  reg_check(RegRetry, 32'h3, 32'hF, "RETRY");
  reg_check(RegSkipLimit, 32'h10, 32'hFF, "SKIP_LIMIT");
  reg_check(RegBankStatus, 32'h0, '1, "BANK_STATUS");
  reg_check(RegCbAddrLo, 32'h0, '1, "CB_ADDR_LO");
  reg_check(RegCbAddrHi, 32'h0, 32'hFF, "CB_ADDR_HI");
  reg_check(RegCbCmd, 32'h0, 32'h4000_0003, "CB_CMD");
  for (int s = 0; s < NumStreams; s++) begin
    reg_check(stream_reg(s, OffStreamDataId), 32'h0, '1, "stream DATA_ID");
    reg_check(stream_reg(s, OffStreamCtrl), (s == 9) ? 32'h001 : 32'h101, 32'h8000_01FF,
              "stream CTRL");
    reg_check(stream_reg(s, OffStreamStatus), 32'h0, 32'h1FF_FFFF, "stream STATUS");
  end
  for (int r = 0; r < NumRings; r++) begin
    reg_check(ring_reg(r, OffRingCtrl), 32'h0, 32'h71, "RING_CTRL");
    reg_check(ring_reg(r, OffDescBaseLo), 32'h0, '1, "DESC_BASE_LO");
    reg_check(ring_reg(r, OffDescBaseHi), 32'h0, 32'hFF, "DESC_BASE_HI");
    reg_check(ring_reg(r, OffRingSize), 32'h4, 32'hF, "RING_SIZE");
    reg_check(ring_reg(r, OffDescProd), 32'h0, 32'hFFFF, "DESC_PROD");
    reg_check(ring_reg(r, OffDescCons), 32'h0, 32'hFFFF, "DESC_CONS");
    reg_check(ring_reg(r, OffCplBaseLo), 32'h0, '1, "CPL_BASE_LO");
    reg_check(ring_reg(r, OffCplBaseHi), 32'h0, 32'hFF, "CPL_BASE_HI");
    reg_check(ring_reg(r, OffCplHostCons), 32'h0, 32'hFFFF, "CPL_HOST_CONS");
    reg_check(ring_reg(r, OffCplProd), 32'h0, 32'hFFFF, "CPL_PROD");
    reg_check(ring_reg(r, OffRecDataId), 32'h0, '1, "REC_DATA_ID");
    reg_check(ring_reg(r, OffRecCounter), 32'h0, 32'hFFFF, "REC_COUNTER");
    reg_check(ring_reg(r, OffRingStatus), 32'h4, 32'hF7, "RING_STATUS");
  end
  reg_check(RegFaultStatus, 32'h0, EverySource, "FAULT_STATUS");
  reg_check(RegFaultEnable, EverySource, EverySource, "FAULT_ENABLE");
  reg_check(RegFaultClass0, 32'h5545_5555, '1, "FAULT_CLASS0");
  reg_check(RegFaultClass1, 32'h155, 32'h3FF, "FAULT_CLASS1");
  reg_check(RegFaultFirst, 32'h0, 32'h8000_0F1F, "FAULT_FIRST");
  reg_check(RegIrqStatus, 32'h0, 32'h10F, "IRQ_STATUS");
  reg_check(RegIrqEnable, 32'h0, 32'h10F, "IRQ_ENABLE");
  reg_check(RegPoisonRings, 32'h0, 32'hFFFF, "POISON_RINGS");
  reg_check(RegOwnAlive, 32'h3E8, 32'hFF_FFFF, "OWN_ALIVE");
  reg_check(RegSafeStatus, 32'h0, 32'h3, "SAFE_STATUS");
  for (int s = 0; s < 4; s++) begin
    reg_check(alive_reg(s, OffAliveCtrl), 32'h100, 32'hFF01, "ALIVE_CTRL");
    reg_check(alive_reg(s, OffAliveWinMin), 32'h0, 32'hFF_FFFF, "WIN_MIN");
    reg_check(alive_reg(s, OffAliveWinMax), 32'hFF_FFFF, 32'hFF_FFFF, "WIN_MAX");
    reg_check(alive_reg(s, OffAliveStatus), 32'h0, 32'hF, "ALIVE_STATUS");
  end
  for (int set = 0; set < 2; set++) begin
    for (int v = 0; v < Cfg.MaxVirt; v++) begin
      reg_check(RegCalBase + 12'(set) * RegCalSetStride + 12'(4 * v), 32'h4000, '1, "calibration");
    end
  end
endtask

// pslverr cases and refused writes
task automatic check_access_rules();
  logic [31:0] data;
  logic [11:0] undefined[$] = '{
      12'h00C,
      12'h038,
      12'h03C,
      12'h050,
      12'h0FC,
      12'h10C,
      12'h1A0,
      12'h1FC,
      12'h234,
      12'h23C,
      12'h300,
      12'h3FC,
      12'h438,
      12'h43C,
      12'h480,
      12'h4FC,
      12'h5F0,
      12'h7FC,
      12'hA00,
      12'hFFC
  };
  logic [11:0] read_only[$] = '{
      RegId,
      RegBuild,
      RegBuild2,
      RegStatus,
      RegBankStatus,
      RegFaultFirst,
      RegSafeStatus,
      stream_reg(0, OffStreamStatus),
      stream_reg(9, OffStreamStatus),
      ring_reg(0, OffCplProd),
      ring_reg(3, OffRingStatus)
  };

  undefined.push_back(RegCalBase + 12'(4 * Cfg.MaxVirt));
  undefined.push_back(RegCalBase + RegCalSetStride + 12'(4 * Cfg.MaxVirt));
  foreach (undefined[i]) begin
    reg_read(undefined[i], data, 1'b1);
    reg_write(undefined[i], 32'hA5A5_A5A5, 1'b1);
  end
  foreach (read_only[i]) begin
    logic [31:0] original;
    reg_read(read_only[i], original);
    reg_write(read_only[i], ~original, 1'b1);
    reg_check(read_only[i], original, '1, "read-only after a refused write");
  end

  // refused values
  reg_write(RegCredit, 32'h0000_0000, 1'b1);
  reg_check(RegCredit, ResetCredit, 32'hFFFF_000F, "CREDIT after a refused write");
  reg_write(RegCredit, 32'h0020_0003);
  reg_check(RegCredit, 32'h0020_0003, 32'hFFFF_000F, "CREDIT");
  reg_write(RegCredit, ResetCredit);
  reg_write(RegOwnAlive, 32'h0, 1'b1);
  reg_check(RegOwnAlive, 32'h3E8, 32'hFF_FFFF, "OWN_ALIVE after a refused write");
  reg_write(ring_reg(1, OffRingSize), 32'h0, 1'b1);
  reg_check(ring_reg(1, OffRingSize), 32'h4, 32'hF, "RING_SIZE after a refused write");
  reg_write(ring_reg(1, OffRingSize), 32'h5);
  reg_check(ring_reg(1, OffRingSize), 32'h5, 32'hF, "RING_SIZE");
  // the bank field has two bits, so only a build with fewer than four banks can name a missing one
  if (Cfg.NumBanks < 4) begin
    reg_write(RegCbCmd, 32'h8000_0000 | 32'(Cfg.NumBanks), 1'b1);
    reg_check(RegCbCmd, 32'h0, 32'h4000_0000, "CB_CMD busy after a refused start");
  end

  // writes refused while the ring is enabled
  reg_write(ring_reg(1, OffRingCtrl), 32'h1);
  reg_write(ring_reg(1, OffRingSize), 32'h6, 1'b1);
  reg_write(ring_reg(1, OffDescCons), 32'h7, 1'b1);
  reg_write(ring_reg(1, OffRecCounter), 32'h7, 1'b1);
  reg_check(ring_reg(1, OffRingSize), 32'h5, 32'hF, "RING_SIZE while enabled");
  reg_check(ring_reg(1, OffDescCons), 32'h0, 32'hFFFF, "DESC_CONS while enabled");
  reg_check(ring_reg(1, OffRecCounter), 32'h0, 32'hFFFF, "REC_COUNTER while enabled");
  reg_check(ring_reg(1, OffRingStatus), 32'h1, 32'h3, "RING_STATUS enabled");
  reg_write(ring_reg(1, OffRingCtrl), 32'h0);
  reg_write(ring_reg(1, OffDescCons), 32'h7);
  reg_check(ring_reg(1, OffCplProd), 32'h7, 32'hFFFF, "CPL_PROD follows DESC_CONS");
  reg_write(ring_reg(1, OffDescCons), 32'h0);
  reg_write(ring_reg(1, OffRingSize), 32'h4);

  // masked address bits
  reg_write(ring_reg(2, OffDescBaseLo), 32'hFFFF_FFFF);
  reg_check(ring_reg(2, OffDescBaseLo), 32'hFFFF_FFC0, '1, "DESC_BASE_LO low bits");
  reg_write(ring_reg(2, OffCplBaseLo), 32'hFFFF_FFFF);
  reg_check(ring_reg(2, OffCplBaseLo), 32'hFFFF_FFC0, '1, "CPL_BASE_LO low bits");
  reg_write(RegCbAddrLo, 32'hFFFF_FFFF);
  reg_check(RegCbAddrLo, ~32'(BusBytes - 1), '1, "CB_ADDR_LO low bits");
  reg_write(stream_reg(3, OffStreamCtrl), 32'h8000_0105);
  reg_check(stream_reg(3, OffStreamCtrl), 32'h105, 32'h8000_01FF, "stream CTRL after RESYNC");
  reg_write(stream_reg(3, OffStreamCtrl), 32'h101);

  // write one to clear on an empty status
  reg_write(RegFaultStatus, EverySource);
  reg_check(RegFaultStatus, 32'h0, EverySource, "FAULT_STATUS");
  reg_write(RegCalBase + 12'h4, 32'h0000_4000);
endtask

task automatic test_smoke();
  bytes_t payload;
  bytes_t object;
  int mark_offset;

  model = new();
  reset_block(20);
  check_reset_values();
  check_access_rules();

  // a second start while a load runs is refused
  payload = words_to_bytes(cases.codebook);
  object  = build_object(32'h0, 16'h0, payload, CorruptNone, mark_offset);
  mem.write_bytes(cb_addr(0), object);
  reg_write(RegCbAddrLo, 32'(cb_addr(0)));
  reg_write(RegCbCmd, 32'h8000_0000);
  reg_write(RegCbCmd, 32'h8000_0000, 1'b1);
  reg_check(RegCbCmd, 32'h4000_0000, 32'h4000_0003, "CB_CMD busy");
  reg_poll(RegCbCmd, 32'h4000_0000, 32'h0, 100_000, "codebook load");

  bring_up(1, 1);
  consumer_run = 1;
  submit_scene(0);
  wait_records(200_000);
  check_rings_done();
  reg_check(RegStatus, 32'h9, 32'hF, "STATUS after the job");
  reg_check(RegFaultStatus, 32'h0, EverySource, "FAULT_STATUS after the job");
  reg_check(RegIrqStatus, 32'h1, 32'h10F, "IRQ_STATUS after the job");
endtask

task automatic test_frame();
  int jobs = 16;
  void'($value$plusargs("JOBS=%d", jobs));
  bring_up(1, 4);
  consumer_run = 1;
  mem.aw_ready_percent = 40;
  mem.w_ready_percent = 40;
  mem.b_delay_max = 60;
  for (int j = 0; j < jobs; j++) submit_scene($urandom_range(3));
  wait_records(20_000 + jobs * 4000);
  check_rings_done();
  reg_check(RegFaultStatus, 32'h0, EverySource, "FAULT_STATUS after the frame");
  reg_check(RegStatus, 32'h9, 32'hF, "STATUS after the frame");
  if (fault_pair != FaultPairIdle) fail("fault pair not idle after the frame");
endtask

// one corrupted object on ring 0, good traffic on the others
task automatic wait_pair_idle();
  clear_faults();
  repeat (8) @(posedge clk);
  if (fault_pair != FaultPairIdle) fail("fault pair not idle after clearing the status");
endtask

task automatic corrupt_job(int object, corrupt_e kind);
  int unsigned marks;
  hd_scene scene = take_scene();
  string name = $sformatf("%s %s", object == 1 ? "descriptor" : "snapshot", kind.name());
  wait_pair_idle();
  marks = mem.mark_count;
  if (object == 1) submit(0, scene_desc(scene), scene, corrupt_fault(kind, 4'h1), kind);
  else submit(0, scene_desc(scene), scene, corrupt_fault(kind, 4'h2), CorruptNone, kind);
  for (int r = 1; r < 4; r++) submit_scene(r);
  expect_pair(marks, name);
  submit_scene(0);
endtask

task automatic reorder_jobs(int ring, int object);
  int unsigned marks;
  hd_scene first = take_scene();
  hd_scene second = take_scene();
  logic [7:0] fault = (object == 1) ? 8'h12 : 8'h22;
  logic [15:0] counter = (object == 1) ? desc_counter[ring] : snap_counter[ring];
  wait_pair_idle();
  marks = mem.mark_count;
  if (object == 1) begin
    submit(ring, scene_desc(first), first, fault, CorruptNone, CorruptNone, int'(counter + 1));
    submit(ring, scene_desc(second), second, fault, CorruptNone, CorruptNone, int'(counter));
  end else begin
    submit(ring, scene_desc(first), first, fault, CorruptNone, CorruptNone, -1, int'(counter + 1));
    submit(ring, scene_desc(second), second, fault, CorruptNone, CorruptNone, -1, int'(counter));
  end
  expect_pair(marks, $sformatf("%s reordered", object == 1 ? "descriptor" : "snapshot"));
  submit_scene(ring);
  submit_scene(ring);
  // both objects fail, and the second can be read well after the first raised the pair
  wait_records();
endtask

task automatic corrupt_codebook(corrupt_e kind);
  int unsigned marks;
  hd_scene scene = take_scene();
  hd_desc_t desc = scene_desc(scene);
  wait_pair_idle();
  marks = mem.mark_count;
  fork
    load_codebook(1, 1'b0, kind);
    expect_pair(marks, $sformatf("codebook %s", kind.name()));
  join
  reg_check(RegFaultStatus, 32'(1 << FsCbLoad), 32'(1 << FsCbLoad), "codebook load source");
  desc.bank = 8'd1;
  submit(0, desc, scene, FaultBankInvalid);
  wait_admitted(0, desc_prod[0] - 16'd1);
  for (int r = 1; r < 4; r++) submit_scene(r);
endtask

task automatic test_e2e();
  corrupt_e kinds[4] = '{CorruptCrc, CorruptReplay, CorruptId, CorruptLength};
  bring_up(2, 4);
  consumer_run = 1;
  for (int r = 0; r < 4; r++) submit_scene(r);
  foreach (kinds[k]) corrupt_job(1, kinds[k]);
  foreach (kinds[k]) corrupt_job(2, kinds[k]);
  reorder_jobs(0, 1);
  reorder_jobs(0, 2);
  // the replay must follow a committed load, so it goes first
  corrupt_codebook(CorruptReplay);
  corrupt_codebook(CorruptCrc);
  corrupt_codebook(CorruptId);
  corrupt_codebook(CorruptLength);
  load_codebook(1);

  // a codebook load that jumps ahead, then the one it skipped
  begin
    int unsigned marks;
    wait_pair_idle();
    marks = mem.mark_count;
    cb_counter++;
    mem.mark_beat(cb_addr(1));
    fork
      load_codebook(1, 1'b0);
      expect_pair(marks, "codebook reordered");
    join
    cb_counter -= 16'd2;
    load_codebook(1, 1'b0);
    cb_counter++;
  end
  wait_pair_idle();
  load_codebook(1);
  begin
    hd_scene  scene = take_scene();
    hd_desc_t desc = scene_desc(scene);
    desc.bank = 8'd1;
    submit(0, desc, scene, 8'h00);
  end
  wait_records(400_000);

  // stray R and B beats on an id with nothing outstanding
  begin
    int unsigned marks;
    wait_pair_idle();
    marks = mem.mark_count;
    mem.stray_id = 4'd15;
    mem.stray_r = 1;
    expect_pair(marks, "stray R beat");
    reg_check(RegFaultStatus, 32'(1 << FsAxiStray), 32'(1 << FsAxiStray), "stray source after R");
    wait_pair_idle();
    marks = mem.mark_count;
    mem.stray_b = 1;
    expect_pair(marks, "stray B beat");
    reg_check(RegFaultStatus, 32'(1 << FsAxiStray), 32'(1 << FsAxiStray), "stray source after B");
    wait_pair_idle();
  end
  for (int r = 0; r < 4; r++) submit_scene(r);
  wait_records(400_000);
  check_rings_done();
endtask

// gap window 1 with faults that must cost exactly their own job
task automatic test_skip();
  hd_scene scene;
  logic [15:0] counter;
  bring_up(1, 4);
  consumer_run = 1;
  for (int r = 0; r < 4; r++) submit_scene(r);

  scene = take_scene();
  submit(0, scene_desc(scene), scene, FaultDescAxi, CorruptReadError);
  submit_scene(0);
  submit_scene(0);

  scene = take_scene();
  submit(1, scene_desc(scene), scene, FaultSnapCrc, CorruptNone, CorruptCrc);
  submit_scene(1);
  submit_scene(1);
  wait_records(200_000);

  // poisoned at admission while the ring's previous snapshot is still in flight
  mem.latency_min = 400;
  mem.latency_max = 400;
  submit_scene(2);
  scene = take_scene();
  submit(2, scene_desc(scene), scene, FaultDescCrc, CorruptCrc);
  submit_scene(2);
  submit_scene(2);
  wait_records(200_000);
  mem.latency_min = 100;

  // snapshot counters 12, 11, 13, 14 after 10
  counter = snap_counter[3];
  for (int j = 0; j < 4; j++) begin
    int order[4] = '{1, 0, 2, 3};
    scene = take_scene();
    submit(3, scene_desc(scene), scene, (j < 2) ? FaultSnapCounter : FaultNone, CorruptNone,
           CorruptNone, -1, int'(counter + 16'(order[j])));
  end
  submit_scene(3);
  wait_records(300_000);
  check_rings_done();
endtask

// host recovery by forward scan of the completion ring
task automatic program_ring(int ring, int priority_level = 0);
  reg_write(ring_reg(ring, OffDescBaseLo), 32'(desc_base(ring)));
  reg_write(ring_reg(ring, OffDescBaseHi), 32'(desc_base(ring) >> 32));
  reg_write(ring_reg(ring, OffCplBaseLo), 32'(cpl_base(ring)));
  reg_write(ring_reg(ring, OffCplBaseHi), 32'(cpl_base(ring) >> 32));
  reg_write(ring_reg(ring, OffRingSize), 32'(ring_size_log2[ring]));
  reg_write(ring_reg(ring, OffRecDataId), record_id(ring));
endtask

task automatic recover_ring(int ring, int priority_level = 0);
  hd_ring_model state = model.rings[ring];
  logic [15:0] index = host_cons[ring];
  logic [15:0] counter = 16'(state.first_counter + (index - state.first_index));
  logic [31:0] weights = 32'(state.weights) << RingCtrlWeights;
  forever begin
    longint unsigned addr = state.slot_base() +
        longint'(state.slot_bytes) * longint'(index % (1 << ring_size_log2[ring]));
    bytes_t record = mem.read_bytes(addr, model.record_bytes(ring));
    bytes_t zeroed = record;
    logic [31:0] crc = get_le(record, 12, 4);
    put_le(zeroed, 12, 32'h0, 4);
    if (index == desc_prod[ring]) break;
    if (crc32(zeroed) != crc || 16'(get_le(record, 4, 2)) != counter) break;
    if (get_le(record, 0, 4) != record_id(ring) || 16'(get_le(record, 20, 2)) != index) break;
    index++;
    counter++;
  end
  $display("ring %0d resumes at index %0d, counter %0d", ring, index, counter);
  state.rewrites_allowed = 1;
  reg_write(ring_reg(ring, OffRingCtrl), weights);
  reg_write(ring_reg(ring, OffDescCons), 32'(index));
  reg_write(ring_reg(ring, OffRecCounter), 32'(counter));
  reg_write(ring_reg(ring, OffCplHostCons), 32'(index));
  host_cons[ring] = index;
  reg_write(stream_reg(StreamDesc0 + ring, OffStreamCtrl), 32'h8000_0101);
  reg_write(stream_reg(StreamSnap0 + ring, OffStreamCtrl), 32'h8000_0101);
  reg_write(ring_reg(ring, OffDescProd), 32'(desc_prod[ring]));
  reg_write(ring_reg(ring, OffRingCtrl), weights | 32'(priority_level << 4) | 32'h1);
endtask

task automatic test_slverr();
  hd_scene scene;
  logic [31:0] data;
  int accepted;
  bring_up(1, 4);
  consumer_run = 1;
  for (int r = 0; r < 4; r++) submit_scene(r);

  // read error in the middle of a snapshot block
  scene = take_scene();
  submit(0, scene_desc(scene), scene, FaultSnapAxi, CorruptNone, CorruptReadError);
  submit_scene(0);
  submit_scene(1);

  // DECERR on the last beat of a descriptor
  scene = take_scene();
  mem.set_read_error(desc_base(3) + 64 * longint'(desc_prod[3] % 16) + 64 - BusBytes,
                     AxiRespDecErr);
  submit(3, scene_desc(scene), scene, FaultDescAxi);
  submit_scene(3);

  // one record write answered with SLVERR, then retried
  mem.write_errors[cpl_base(1)+64*longint'(desc_prod[1]%16)] = 1;
  submit_scene(1);
  submit_scene(1);
  wait_records(200_000);
  reg_check(RegFaultStatus, 32'(1 << FsAxiWrite), 32'(1 << FsAxiWrite), "AXI write error source");

  // retries run out and the ring stops
  clear_faults();
  mem.write_errors[cpl_base(2)+64*longint'(desc_prod[2]%16)] = 4;
  submit_scene(2);
  reg_poll(ring_reg(2, OffRingStatus), 32'h3, 32'h2, 200_000, "ring 2 stopped");
  reg_check(RegFaultStatus, 32'(1 << FsRecRetry), 32'(1 << FsRecRetry), "record retry source");
  accepted = model.rings[2].accepted.size();
  submit_scene(2);
  submit_scene(3);
  repeat (20_000) @(posedge clk);
  if (model.rings[2].accepted.size() != accepted) fail("stopped ring wrote a record");
  recover_ring(2);
  wait_records(300_000);
  check_rings_done();
endtask

// rst_ni and engine reset in mid-traffic
task automatic wait_busy_bus();
  longint unsigned start = cycle;
  while (!(mem.burst_data.size() > 0 && mem.reads_outstanding > 0)) begin
    @(posedge clk);
    if (cycle - start > 200_000) begin
      fail("no open W burst with reads outstanding");
      return;
    end
  end
endtask

task automatic recover_after_reset(bit full_reset);
  if (full_reset) begin
    // the first access right after the release
    reg_check(RegId, ExpectedId, '1, "ID in the first cycle after rst_ni");
    setup_streams();
    cb_counter = 16'h0300;
    load_codebook(0);
    for (int r = 0; r < 4; r++) program_ring(r);
  end
  for (int r = 0; r < 4; r++) recover_ring(r);
  reg_write(RegCtrl, 32'h1);
  consumer_run = 1;
endtask

// a write and a read in the first cycle after STATUS.IN_SERVICE returns
task automatic access_after_service();
  logic [31:0] data;
  bit error;
  int unsigned polls;
  host.poll_then_access(RegStatus, 32'h1, 32'h1, 200_000, 1'b1, RegRetry, 32'h5, data, error,
                        polls);
  if (error) fail("write in the first cycle after the engine reset got pslverr");
  $display("engine reset: back in service after %0d status reads", polls);
  reg_check(RegRetry, 32'h5, 32'hF, "RETRY written in the first cycle in service");
  reg_write(RegRetry, 32'h3);
endtask

function automatic bit bus_quiet(bit reads_too);
  if (axi_req.aw_valid || axi_req.w_valid || mem.writes_pending() > 0) return 0;
  return !reads_too || (!axi_req.ar_valid && mem.reads_outstanding == 0);
endfunction

// phase 0 idle, 1 descriptor or snapshot reads open, 2 snapshot read and no record yet
task automatic reset_in_phase(bit full_reset, int phase);
  string what = $sformatf("%s in phase %0d", full_reset ? "rst_ni" : "engine reset", phase);
  longint unsigned start;
  logic [15:0] index;
  longint unsigned beat;
  wait_records(300_000);
  start = cycle;
  while (!bus_quiet(1'b1) && cycle - start < 100_000) @(posedge clk);
  if (phase > 0) begin
    longint unsigned submitted_at = mem.cycle;
    submit_scene(0);
    index = desc_prod[0] - 16'd1;
    beat  = model.rings[0].expected[int'(index)].snap_last_beat;
    start = cycle;
    forever begin
      @(posedge clk);
      if (phase == 1 && mem.reads_outstanding > 0 && bus_quiet(1'b0)) break;
      if (phase == 2 && bus_quiet(1'b1) && mem.beat_cycle.exists(beat)) begin
        if (mem.beat_cycle[beat] > submitted_at) break;
      end
      if (cycle - start > 100_000 || model.rings[0].accepted.exists(int'(index))) begin
        fail($sformatf("%s: phase not reached", what));
        break;
      end
    end
  end else if (!bus_quiet(1'b1)) begin
    fail($sformatf("%s: bus not quiet", what));
  end
  consumer_run = 0;
  if (full_reset) begin
    reset_block(3);
  end else begin
    $display("%s requested at %0t", what, $time);
    reg_write(RegCtrl, 32'h3);
    access_after_service();
  end
  recover_after_reset(full_reset);
  submit_scene(1);
  wait_records(100_000);
endtask

task automatic test_reset();
  int jobs = 24;
  int k;
  bring_up(1, 4);
  consumer_run = 1;
  mem.aw_ready_percent = 20;
  mem.w_ready_percent = 20;

  // rst_ni
  for (int j = 0; j < jobs; j++) submit_scene(j % 4);
  wait_busy_bus();
  consumer_run = 0;
  reset_block(3);
  recover_after_reset(1);
  wait_records(jobs * 6000);

  // engine reset
  for (int j = 0; j < jobs; j++) submit_scene(j % 4);
  wait_busy_bus();
  consumer_run = 0;
  $display("engine reset requested at %0t", $time);
  reg_write(RegCtrl, 32'h3);
  reg_check(RegStatus, 32'h4, 32'h5, "STATUS during the engine reset");
  access_after_service();
  reg_check(RegStatus, 32'h1, 32'h7, "STATUS after the engine reset");
  for (int r = 0; r < 4; r++) begin
    reg_check(ring_reg(r, OffRingStatus), 32'h0, 32'h3, "ring enable after the engine reset");
    reg_check(ring_reg(r, OffDescCons), 32'h0, 32'hFFFF, "DESC_CONS after the engine reset");
    reg_check(ring_reg(r, OffRingSize), 32'(ring_size_log2[r]), 32'hF, "RING_SIZE kept");
  end
  reg_check(RegBankStatus, 32'h2, 32'h3, "bank 0 stays VALID");
  recover_after_reset(0);
  wait_records(jobs * 6000);

  // each reset with the block idle, fetching and computing
  for (int phase = 0; phase < 3; phase++) begin
    reset_in_phase(1'b1, phase);
    reset_in_phase(1'b0, phase);
  end

  // SLVERR on record k, OKAY on k + 1, then rst_ni before the retry of k
  k = desc_prod[0];
  mem.b_delay_max = 200;
  mem.write_errors[cpl_base(0)+64*longint'(k%16)] = 3;
  submit_scene(0);
  submit_scene(0);
  begin
    longint unsigned start = cycle;
    while (!model.rings[0].accepted.exists(k + 1) && cycle - start < 200_000) @(posedge clk);
  end
  if (model.rings[0].accepted.exists(k)) begin
    $display("note: the retry of record %0d landed before record %0d", k, k + 1);
  end
  consumer_run = 0;
  reset_block(3);
  mem.write_errors.delete();
  recover_after_reset(1);
  wait_records(100_000);
  check_rings_done();
endtask

// rank-deficient blocks
task automatic test_rank();
  hd_case_file rank_cases = new();
  void'(rank_cases.load({"dv/tests/cases/rank_", BuildName, ".txt"}));
  bring_up(1, 4);
  consumer_run = 1;
  foreach (rank_cases.scenes[i]) submit_scene(i % 4, rank_cases.scenes[i]);
  wait_records(200_000);
  check_rings_done();
endtask

task automatic test_fullscale();
  hd_case_file full_cases = new();
  void'(full_cases.load({"dv/tests/cases/fullscale_", BuildName, ".txt"}));
  bring_up(1, 4);
  consumer_run = 1;
  foreach (full_cases.scenes[i]) submit_scene(i % 4, full_cases.scenes[i]);
  wait_records(200_000);
  check_rings_done();
endtask

// descriptors at and one past each limit
task automatic submit_shape(int ring, logic [7:0] fault, int num_ch, int num_basis, int num_angles,
                            int num_sub, int num_snap, int num_virt,
                            int cw_count = Cfg.BankCodewords, int bank = 0, int misalign = 0);
  hd_desc_t desc = '0;
  desc.num_ch = 8'(num_ch);
  desc.num_basis = 8'(num_basis);
  desc.num_angles = 8'(num_angles);
  desc.num_sub = 8'(num_sub);
  desc.num_snap = 8'(num_snap);
  desc.num_virt = 8'(num_virt);
  desc.cw_count = 16'(cw_count);
  desc.bank = 8'(bank);
  desc.flags = 8'h02;
  desc.thr_frac = 16'h2000;
  submit(ring, desc, take_scene(), fault, CorruptNone, CorruptNone, -1, -1, 1, misalign);
  model.rings[ring].expected[int'(desc_prod[ring]-16'd1)].scene = null;
endtask

task automatic test_limits();
  int n = Cfg.NumCh;
  int kb = Cfg.NumBasis;
  int k = Cfg.NumAngles;
  int slot_snap = Cfg.SlotSamples / Cfg.MaxVirt;
  logic [15:0] single;
  bring_up(1, 4);
  consumer_run = 1;

  // basis
  submit_shape(0, FaultNone, 3, 3, 1, 1, 4, 3);
  submit_shape(0, FaultCfgBasis, 2, 3, 1, 1, 4, 2);
  // slot
  submit_shape(1, FaultNone, n, kb, k, 1, slot_snap, Cfg.MaxVirt);
  submit_shape(1, FaultCfgSlot, n, kb, k, 1, slot_snap + 1, Cfg.MaxVirt);
  // smoothing
  submit_shape(2, FaultNone, 1, 1, 1, 16, 16, 16);
  submit_shape(2, FaultCfgSmooth, 1, 1, 1, 129, 2, 1);
  // subarray
  submit_shape(3, FaultNone, n, kb, k, 1, 4, n);
  submit_shape(3, FaultCfgSubarray, n, kb, k, 2, 4, n);
  // range, each field at its maximum and one past it
  submit_shape(0, FaultNone, n, kb, k, 1, 4, Cfg.MaxVirt);
  submit_shape(0, FaultCfgRange, 0, 1, 1, 1, 4, 4);
  submit_shape(0, FaultCfgRange, n + 1, 1, 1, 1, 4, n + 1);
  submit_shape(0, FaultCfgRange, 4, 0, 1, 1, 4, 4);
  submit_shape(0, FaultCfgRange, n, kb + 1, 1, 1, 4, n);
  submit_shape(1, FaultCfgRange, 4, 1, 0, 1, 4, 4);
  submit_shape(1, FaultCfgRange, 4, 1, k + 1, 1, 4, 4);
  submit_shape(1, FaultNone, 1, 1, 1, 1, Cfg.MaxSnap, 1);
  submit_shape(1, FaultCfgRange, 1, 1, 1, 1, Cfg.MaxSnap + 1, 1);
  submit_shape(2, FaultCfgRange, 4, 1, 1, 1, 0, 4);
  submit_shape(2, FaultCfgRange, 4, 1, 1, 1, 4, 0);
  submit_shape(2, FaultCfgRange, 1, 1, 1, 1, 2, Cfg.MaxVirt + 1);
  submit_shape(2, FaultCfgRange, 4, 1, 1, 0, 4, 4);
  submit_shape(3, FaultNone, 4, 1, 1, 1, 4, 4, 1);
  single = desc_prod[3] - 16'd1;
  submit_shape(3, FaultCfgRange, 4, 1, 1, 1, 4, 4, 0);
  submit_shape(3, FaultCfgRange, 4, 1, 1, 1, 4, 4, Cfg.BankCodewords + 1);
  submit_shape(3, FaultCfgRange, 4, 1, 1, 1, 4, 4, Cfg.BankCodewords, Cfg.NumBanks);
  // alignment and bank
  submit_shape(0, FaultCfgAlign, 4, 1, 1, 1, 4, 4, Cfg.BankCodewords, 0, 4);
  submit_shape(1, FaultBankInvalid, 4, 1, 1, 1, 4, 4, Cfg.BankCodewords, 1);
  for (int r = 0; r < 4; r++) submit_scene(r);
  wait_records(400_000);
  check_rings_done();
  reg_check(RegFaultStatus, 32'(1 << FsCfgReject), 32'(1 << FsCfgReject),
            "configuration reject source");

  // one codeword: a plateau of width 1 with both neighbours outside the range, so a peak at the edge
  if (model.rings[3].accepted.exists(int'(single))) begin
    bytes_t data = model.rings[3].accepted[int'(single)];
    logic [31:0] peak = get_le(data, 32, 4);
    if (data[25] != 8'd1 || peak != 0 || data[27] != 8'h01) begin
      fail($sformatf(
           "one-codeword job: %0d peaks, index and offset %08x, edge mask %02x",
           data[25],
           peak,
           data[27]
           ));
    end
  end
endtask

// alive sources
task automatic alive_pulse(int source, logic [7:0] value, int unsigned gap);
  repeat (gap - 1) @(posedge clk);
  alive_strobe[source] <= 1'b1;
  alive_count[source]  <= value;
  @(posedge clk);
  alive_strobe[source] <= 1'b0;
endtask

task automatic alive_status(int source, logic [3:0] expected, string what);
  logic [31:0] data;
  reg_read(alive_reg(source, OffAliveStatus), data);
  if (data[3:0] != expected)
    fail($sformatf("source %0d %s: ALIVE_STATUS %h, expected %h", source, what, data[3:0], expected
         ));
  reg_write(alive_reg(source, OffAliveStatus), 32'hF);
endtask

task automatic test_alive();
  logic [ 7:0] value;
  logic [31:0] data;
  logic [ 7:0] own_before;
  bring_up(1, 4);
  consumer_run = 1;
  for (int s = 0; s < 4; s++) begin
    reg_write(alive_reg(s, OffAliveWinMin), 32'd20);
    reg_write(alive_reg(s, OffAliveWinMax), 32'd200);
    reg_write(alive_reg(s, OffAliveCtrl), 32'h0201);
    @(posedge clk);
    value = 8'(s * 40);
    alive_pulse(s, value, 1);
    for (int i = 0; i < 5; i++) begin
      value += 8'd2;
      alive_pulse(s, value, 100);
    end
    alive_pulse(s, value + 8'd2, 200);
    value += 8'd2;
    alive_status(s, 4'h0, "strobe at the window maximum");

    // stall, then re-arm on the next strobe
    alive_pulse(s, value, 50);
    alive_status(s, 4'h1, "stall");
    alive_pulse(s, value, 50);
    alive_pulse(s, value + 8'd3, 50);
    alive_status(s, 4'h2, "jump");
    value += 8'd3;
    alive_pulse(s, value, 50);
    alive_pulse(s, value + 8'd2, 19);
    alive_status(s, 4'h4, "early");
    value += 8'd2;
    alive_pulse(s, value, 50);
    alive_pulse(s, value + 8'd2, 201);
    alive_status(s, 4'h8, "strobe one past the window maximum");
    value += 8'd2;
    alive_pulse(s, value + 8'd2, 50);
    value += 8'd2;
    repeat (180) @(posedge clk);
    alive_status(s, 4'h0, "no strobe yet at the window maximum");
    repeat (40) @(posedge clk);
    alive_status(s, 4'h8, "expiry");
    reg_write(alive_reg(s, OffAliveCtrl), 32'h0200);
  end
  reg_check(RegFaultStatus, 32'hF000, 32'hF000, "alive sources");
  clear_faults();

  // reaction classes of the stall source
  for (int class_level = 0; class_level < 3; class_level++) begin
    clear_faults();
    reg_write(alive_reg(0, OffAliveStatus), 32'hF);
    reg_write(RegFaultClass0, 32'h5545_5555 & ~(32'h3 << 24) | (32'(class_level) << 24));
    reg_write(alive_reg(0, OffAliveCtrl), 32'h0201);
    alive_pulse(0, 8'd7, 30);
    alive_pulse(0, 8'd7, 30);
    repeat (40) @(posedge clk);
    if ((fault_pair == FaultPairFault) != (class_level > 0))
      fail($sformatf("class %0d: fault pair %b", class_level, fault_pair));
    reg_check(RegSafeStatus, (class_level == 2) ? 32'h1 : 32'h0, 32'h1, "safe state by class");
    reg_check(RegIrqStatus, 32'h100, 32'h100, "error interrupt status");
    reg_write(alive_reg(0, OffAliveCtrl), 32'h0200);
  end

  // own counter keeps counting in the safe state
  reg_write(RegOwnAlive, 32'd50);
  repeat (100) @(posedge clk);
  own_before = own_alive_count;
  repeat (5000) @(posedge clk);
  if (8'(own_alive_count - own_before - 8'd100) > 8'd1 && 8'(own_before + 8'd100 - own_alive_count) > 8'd1) begin
    fail($sformatf(
         "own counter moved from %0d to %0d in 5,000 cycles at period 50",
         own_before,
         own_alive_count
         ));
  end
  reg_write(RegFaultClass0, 32'h5545_5555);
  clear_faults();
  reg_check(RegSafeStatus, 32'h1, 32'h1, "safe state after the status is cleared");
  reg_write(RegCtrl, 32'h3);
  reg_poll(RegStatus, 32'h6, 32'h0, 200_000, "engine reset leaves the safe state");
  for (int r = 0; r < 4; r++) recover_ring(r);
  reg_write(RegCtrl, 32'h1);

  // a burst of poisoned jobs on ring 1, then recovery without a resync
  reg_write(RegPoisonRings, 32'h2);
  reg_write(alive_reg(0, OffAliveCtrl), 32'h0201);
  alive_pulse(0, 8'd9, 30);
  alive_pulse(0, 8'd9, 30);
  for (int j = 0; j < 5; j++) begin
    hd_scene scene = take_scene();
    submit(1, scene_desc(scene), scene, FaultAlive);
  end
  submit_scene(0);
  wait_records(200_000);
  reg_write(alive_reg(0, OffAliveStatus), 32'hF);
  reg_write(alive_reg(0, OffAliveCtrl), 32'h0200);
  for (int j = 0; j < 3; j++) submit_scene(1);
  wait_records(200_000);
  check_rings_done();
endtask

// safe state from a class-2 source
task automatic enter_safe();
  reg_write(RegFaultClass0, 32'h5545_5555 | (32'h2 << 24));
  reg_write(alive_reg(0, OffAliveCtrl), 32'h0201);
  alive_pulse(0, 8'd1, 30);
  alive_pulse(0, 8'd1, 30);
  reg_poll(RegSafeStatus, 32'h1, 32'h1, 1000, "safe state");
  reg_write(alive_reg(0, OffAliveCtrl), 32'h0200);
endtask

task automatic test_safe();
  int unsigned reads_before, writes_before, records_before;
  logic [7:0] own_before;
  bring_up(1, 4);
  consumer_run = 1;

  // jobs are still in the pipeline when the safe state stops their records
  reg_write(RegWatchdog, 32'd2000);
  for (int j = 0; j < 8; j++) submit_scene(j % 4);
  repeat (1500) @(posedge clk);
  enter_safe();
  reg_check(RegStatus, 32'h2, 32'h2, "STATUS.SAFE");
  repeat (3000) @(posedge clk);
  reads_before   = mem.reads_accepted;
  writes_before  = mem.writes_accepted;
  records_before = model.records_checked;
  for (int j = 0; j < 4; j++) submit_scene(j % 4);
  repeat (20_000) @(posedge clk);
  if (mem.reads_accepted != reads_before) fail("read request in the safe state");
  if (mem.writes_accepted != writes_before) fail("write request in the safe state");
  if (model.records_checked != records_before) fail("record written in the safe state");

  // held stages trip no watchdog, so the own counter keeps its period of 1,000 cycles
  reg_check(RegFaultStatus, 32'h0, 32'(1 << FsWatchdog), "no stage watchdog in the safe state");
  reg_check(RegSafeStatus, 32'h1, 32'h3, "own counter not held in the safe state");
  own_before = own_alive_count;
  repeat (10_000) @(posedge clk);
  if (8'(own_alive_count - own_before) < 8'd9 || 8'(own_alive_count - own_before) > 8'd11)
    fail($sformatf(
         "own counter moved by %0d in 10,000 cycles of the safe state",
         8'(own_alive_count - own_before)
         ));
  reg_write(RegWatchdog, 32'h1_0000);

  // leave by the engine reset
  consumer_run = 0;
  reg_write(RegFaultClass0, 32'h5545_5555);
  clear_faults();
  reg_write(RegCtrl, 32'h3);
  reg_poll(RegStatus, 32'h6, 32'h0, 200_000, "engine reset");
  reg_check(RegSafeStatus, 32'h0, 32'h1, "safe state after the engine reset");
  recover_after_reset(0);
  wait_records(300_000);

  // leave by rst_ni
  enter_safe();
  consumer_run = 0;
  reset_block(3);
  reg_check(RegSafeStatus, 32'h0, 32'h1, "safe state after rst_ni");
  recover_after_reset(1);
  for (int j = 0; j < 4; j++) submit_scene(j);
  wait_records(300_000);
  check_rings_done();
endtask

// admission: a full completion ring blocks only its own ring
task automatic test_admission();
  int order[$];
  bring_up(1, 4);
  consumer_run = 1;
  consume_enable[0] = 0;
  for (int j = 0; j < 16; j++) submit_scene(0);
  wait_records(400_000);

  // ring 0 is now full: its next job must wait while the others run
  begin
    hd_scene scene = take_scene();
    // the host writes the descriptor although its completion slot is still occupied
    host_cons[0] += 16'd1;
    submit(0, scene_desc(scene), scene, 8'h00);
    host_cons[0] -= 16'd1;
  end
  for (int j = 0; j < 8; j++) submit_scene(1 + j % 3);
  begin
    longint unsigned start = cycle;
    while (cycle - start < 300_000) begin
      int missing = 0;
      for (int r = 1; r < 4; r++)
      missing += model.rings[r].expected.size() - model.rings[r].accepted.size();
      if (missing == 0) break;
      repeat (16) @(posedge clk);
    end
  end
  if (model.rings[0].accepted.exists(16)) fail("ring 0 admitted a job without completion space");
  for (int r = 1; r < 4; r++) model.check_complete(r);
  consume_enable[0] = 1;
  wait_records(200_000);

  // priority: ring 2 highest, then round-robin among the rest
  reg_write(RegCtrl, 32'h0);
  reg_write(ring_reg(2, OffRingCtrl), 32'h71);
  for (int j = 0; j < 2; j++) for (int r = 0; r < 4; r++) submit_scene(r);
  repeat (3000) @(posedge clk);
  begin
    int ring_order[$];
    admission_start = admission_log.size();
    reg_write(RegCtrl, 32'h1);
    wait_records(300_000);
    foreach (admission_log[i]) if (i >= admission_start) ring_order.push_back(admission_log[i]);
    if (ring_order.size() >= 2 && (ring_order[0] != 2 || ring_order[1] != 2)) begin
      fail($sformatf("ring 2 of the highest priority was not admitted first (%p)", ring_order));
    end
    for (int group = 0; group < 2; group++) begin
      int first = 2 + 3 * group;
      if (ring_order.size() >= first + 3 &&
            (ring_order[first] == ring_order[first+1] || ring_order[first] == ring_order[first+2] ||
             ring_order[first+1] == ring_order[first+2])) begin
        fail($sformatf("rings of equal priority not taken in turn (%p)", ring_order));
      end
    end
  end
  check_rings_done();
endtask

// reaction classes on one source of each kind
bit pair_left_idle = 0;

always @(posedge clk) if (rst_n && fault_pair != FaultPairIdle) pair_left_idle <= 1'b1;

task automatic set_class(int source, int class_level);
  if (source < 16) begin
    reg_write(RegFaultClass0,
              32'h5545_5555 & ~(32'h3 << (2 * source)) | (32'(class_level) << (2 * source)));
  end else begin
    reg_write(RegFaultClass1,
              32'h155 & ~(32'h3 << (2 * (source - 16))) | (32'(class_level) << (2 * (source - 16))));
  end
endtask

task automatic restore_classes();
  reg_write(RegFaultClass0, 32'h5545_5555);
  reg_write(RegFaultClass1, 32'h155);
endtask

task automatic trigger_source(int source, output logic [15:0] index);
  hd_scene scene = take_scene();
  index = desc_prod[0];
  case (source)
    FsE2eCrc: submit(0, scene_desc(scene), scene, FaultDescCrc, CorruptCrc);
    FsAxiRead: submit(0, scene_desc(scene), scene, FaultSnapAxi, CorruptNone, CorruptReadError);
    FsCfgReject: submit_shape(0, FaultCfgBasis, 2, 3, 1, 1, 4, 2);
    default: begin
      reg_write(alive_reg(0, OffAliveCtrl), 32'h0201);
      alive_pulse(0, 8'd7, 30);
      alive_pulse(0, 8'd7, 30);
    end
  endcase
endtask

task automatic check_reaction(int source, int class_level);
  string what = $sformatf("source %0d class %0d", source, class_level);
  logic [15:0] index;
  logic [31:0] data;

  wait_pair_idle();
  set_class(source, class_level);
  pair_left_idle = 0;
  trigger_source(source, index);
  reg_poll(RegFaultStatus, 32'(1 << source), 32'(1 << source), 300_000, what);
  repeat (8) @(posedge clk);

  // fault pair, safe state and interrupts
  if (class_level == 0 && (pair_left_idle || fault_pair != FaultPairIdle))
    fail($sformatf("%s: fault pair left idle", what));
  if (class_level > 0 && fault_pair != FaultPairFault)
    fail($sformatf("%s: fault pair %b", what, fault_pair));
  if (irq_error !== 1'b1) fail($sformatf("%s: irq_error_o low", what));
  reg_check(RegIrqStatus, 32'h100, 32'h100, {what, " IRQ_STATUS.error"});
  reg_check(RegSafeStatus, (class_level == 2) ? 32'h1 : 32'h0, 32'h1, {what, " SAFE_STATUS"});
  reg_check(RegStatus, (class_level == 2) ? 32'h2 : 32'h0, 32'h2, {what, " STATUS.SAFE"});
  reg_check(RegFaultFirst, 32'h8000_0000 | 32'(source), 32'h8000_001F, {what, " FAULT_FIRST"});
  if (source == FsAliveStall) begin
    reg_write(alive_reg(0, OffAliveCtrl), 32'h0200);
    reg_write(alive_reg(0, OffAliveStatus), 32'hF);
  end

  // clearing the status returns the pair and the interrupt but not the safe state
  restore_classes();
  clear_faults();
  repeat (8) @(posedge clk);
  if (fault_pair != FaultPairIdle) fail($sformatf("%s: fault pair after clearing", what));
  if (irq_error !== 1'b0) fail($sformatf("%s: irq_error_o after clearing", what));
  reg_check(RegSafeStatus, (class_level == 2) ? 32'h1 : 32'h0, 32'h1, {
            what, " SAFE_STATUS after clearing"});
  if (class_level == 2) begin
    consumer_run = 0;
    reg_write(RegCtrl, 32'h3);
    reg_poll(RegStatus, 32'h6, 32'h0, 200_000, {what, " engine reset"});
    // the read error is answered once, so arm it again for a job that runs again
    if (source == FsAxiRead && !model.rings[0].accepted.exists(int'(index))) begin
      mem.set_read_error(snap_addr(0, index) + longint'(BusBytes), AxiRespSlvErr);
    end
    recover_after_reset(0);
  end
  wait_records(300_000);
  clear_faults();
endtask

task automatic test_classes();
  int sources[4] = '{FsE2eCrc, FsAxiRead, FsAliveStall, FsCfgReject};
  bring_up(1, 4);
  consumer_run = 1;
  reg_write(RegIrqEnable, 32'h100);
  for (int r = 0; r < 4; r++) submit_scene(r);
  wait_records(200_000);
  foreach (sources[i]) begin
    for (int class_level = 0; class_level < 3; class_level++) begin
      check_reaction(sources[i], class_level);
      for (int r = 0; r < 4; r++) submit_scene(r);
    end
  end
  wait_records(300_000);
  check_rings_done();
endtask

// bank reload while jobs run on the other bank
typedef struct {
  int ring;
  int index;
  int scene_id;
  int content;
} bank_job_t;

bank_job_t bank_jobs[$];
bytes_t bank_reference[string];
bit background_run = 0;
bit background_done = 1;

// bank content 1 holds the codewords in reverse order, which mirrors every peak
function automatic hd_scene mirror_scene(hd_scene scene);
  hd_scene copy = new();
  copy.id = scene.id;
  copy.num_ch = scene.num_ch;
  copy.num_basis = scene.num_basis;
  copy.num_angles = scene.num_angles;
  copy.num_sub = scene.num_sub;
  copy.num_snap = scene.num_snap;
  copy.num_virt = scene.num_virt;
  copy.fb_en = scene.fb_en;
  copy.cw_count = scene.cw_count;
  copy.bank = scene.bank;
  copy.thr_frac = scene.thr_frac;
  copy.samples = scene.samples;
  copy.exponent = scene.exponent;
  copy.rank = scene.rank;
  copy.rank_clear = scene.rank_clear;
  copy.peak_count = scene.peak_count;
  copy.qualifies = scene.qualifies;
  for (int p = 0; p < 4; p++) begin
    copy.peak_index[p]  = (p < scene.peak_count) ? scene.cw_count - 1 - scene.peak_index[p] : 0;
    copy.peak_offset[p] = -scene.peak_offset[p];
    copy.peak_edge[p]   = scene.peak_edge[p];
  end
  return copy;
endfunction

// content -1 expects the bank-invalid fault
task automatic bank_submit(int ring, hd_scene scene, int bank, int content);
  hd_desc_t  desc = scene_desc(scene);
  bank_job_t job;
  desc.bank = 8'(bank);
  if (content < 0) submit(ring, desc, scene, FaultBankInvalid);
  else submit(ring, desc, (content == 1) ? mirror_scene(scene) : scene, FaultNone);
  job.ring = ring;
  job.index = int'(desc_prod[ring] - 16'd1);
  job.scene_id = scene.id;
  job.content = content;
  bank_jobs.push_back(job);
endtask

function automatic bytes_t record_body(bytes_t data);
  bytes_t body;
  for (int i = 24; i < 64; i++) body.push_back(data[i]);
  return body;
endfunction

// every run of a scene on the same bank content gives the same record body
function automatic void check_bank_jobs(bit take_reference);
  foreach (bank_jobs[i]) begin
    bank_job_t job = bank_jobs[i];
    string key = $sformatf("%0d:%0d", job.scene_id, job.content);
    bytes_t body;
    if (job.content < 0 || !model.rings[job.ring].accepted.exists(job.index)) continue;
    // a wrong fault code is reported by the scoreboard
    if (model.rings[job.ring].accepted[job.index][22] != 8'h00) continue;
    body = record_body(model.rings[job.ring].accepted[job.index]);
    if (!bank_reference.exists(key)) begin
      if (take_reference) bank_reference[key] = body;
      else fail($sformatf("scene %0d content %0d has no reference", job.scene_id, job.content));
    end else if (bank_reference[key] != body) begin
      fail($sformatf(
           "ring %0d index %0d: scene %0d on bank content %0d differs from its quiet run",
           job.ring,
           job.index,
           job.scene_id,
           job.content
           ));
    end
  end
  bank_jobs.delete();
endfunction

// reversed codewords give the same scores, mirrored indices and negated offsets
function automatic void check_mirror(int scene_id);
  bytes_t plain = bank_reference[$sformatf("%0d:0", scene_id)];
  bytes_t mirrored = bank_reference[$sformatf("%0d:1", scene_id)];
  int count = plain[1];
  if (plain[0] != mirrored[0] || plain[1] != mirrored[1] || plain[2] != mirrored[2] ||
      plain[3] != mirrored[3]) begin
    fail($sformatf(
         "scene %0d: rank, count, exponent or edge mask differ on reversed codewords", scene_id));
    return;
  end
  for (int p = 0; p < count; p++) begin
    int index = int'(get_le(plain, 8 + 8 * p, 2));
    int offset = int'($signed(16'(get_le(plain, 10 + 8 * p, 2))));
    logic [31:0] score = get_le(plain, 12 + 8 * p, 4);
    bit found = 0;
    for (int q = 0; q < count; q++) begin
      if (int'(get_le(
              mirrored, 8 + 8 * q, 2
          )) == Cfg.BankCodewords - 1 - index && int'($signed(
              16'(get_le(mirrored, 10 + 8 * q, 2))
          )) == -offset && get_le(
              mirrored, 12 + 8 * q, 4
          ) == score) begin
        found = 1;
      end
    end
    if (!found)
      fail($sformatf("scene %0d: peak %0d has no mirror on reversed codewords", scene_id, index));
  end
endfunction

task automatic wait_prefetched(int ring);
  reg_poll(ring_reg(ring, OffRingStatus), 32'hF0, 32'h10, 200_000, "descriptor prefetch");
endtask

task automatic test_bank();
  int scenes = cases.scenes.size();
  logic [15:0] held;
  bring_up(1, 4);
  consumer_run = 1;
  load_codebook(1, 1'b1, CorruptNone, 1'b1);
  reg_check(RegBankStatus, 32'hA, 32'hF, "both banks VALID");

  // quiet runs give the reference of each scene and content
  for (int i = 0; i < scenes; i++) bank_submit(i % 4, cases.scenes[i], 0, 0);
  for (int i = 0; i < 4; i++) bank_submit(i, cases.scenes[i], 1, 1);
  wait_records(400_000);
  check_bank_jobs(1);
  for (int i = 0; i < 4; i++) check_mirror(cases.scenes[i].id);

  // bank 0 traffic on rings 2 and 3 throughout the reloads
  background_run  = 1;
  background_done = 0;
  fork
    begin
      int n = 0;
      while (background_run) begin
        bank_submit(2 + n % 2, cases.scenes[n%scenes], 0, 0);
        n++;
        repeat (200) @(posedge clk);
      end
      background_done = 1;
    end
  join_none

  // a job holds bank 1 while its reload is queued, and a job admitted meanwhile is poisoned
  bank_submit(0, cases.scenes[0], 1, 1);
  held = desc_prod[0] - 16'd1;
  wait_admitted(0, held);
  reg_write(RegCtrl, 32'h0);
  bank_submit(1, cases.scenes[1], 1, -1);
  wait_prefetched(1);
  start_codebook(1, CorruptNone, 1'b0);
  begin
    logic [31:0] data;
    reg_read(RegBankStatus, data);
    if (data[3:2] == 2'd2) fail("bank 1 still VALID after its load was started");
  end
  reg_write(RegCtrl, 32'h1);
  wait_admitted(1, desc_prod[1] - 16'd1);
  finish_codebook(1, 1'b1);
  bank_submit(0, cases.scenes[2], 1, 0);
  bank_submit(1, cases.scenes[3], 1, 0);

  // both must be admitted before the next load makes bank 1 INVALID again
  wait_admitted(0, desc_prod[0] - 16'd1);
  wait_admitted(1, desc_prod[1] - 16'd1);

  // a failed load leaves the bank unselectable
  start_codebook(1, CorruptCrc, 1'b1);
  finish_codebook(1, 1'b0);
  reg_check(RegFaultStatus, 32'(1 << FsCbLoad), 32'(1 << FsCbLoad), "codebook load source");
  bank_submit(0, cases.scenes[1], 1, -1);
  wait_admitted(0, desc_prod[0] - 16'd1);
  bank_submit(1, cases.scenes[2], 1, -1);
  wait_admitted(1, desc_prod[1] - 16'd1);
  reg_check(RegBankStatus, 32'h2, 32'hF, "bank 1 INVALID after the failed load");
  clear_faults();

  // a good load makes it selectable again
  load_codebook(1, 1'b1, CorruptNone, 1'b1);
  bank_submit(0, cases.scenes[3], 1, 1);
  bank_submit(1, cases.scenes[0], 1, 1);
  background_run = 0;
  wait (background_done);
  wait_records(400_000);
  check_bank_jobs(0);
  check_rings_done();
endtask

// register writes that meet running state
task automatic refused_write(logic [11:0] addr, logic [31:0] data, int bit_index, string what);
  wait_pair_idle();
  reg_write(addr, data, 1'b1);
  repeat (8) @(posedge clk);
  reg_check(RegProgError, 32'(1 << bit_index), 32'h7F, {what, ": PROG_ERROR"});
  reg_check(RegFaultStatus, 32'(1 << FsProgError), EverySource, {what, ": FAULT_STATUS"});
  if (fault_pair != FaultPairFault) fail($sformatf("%s: fault pair %b", what, fault_pair));
  reg_write(RegProgError, 32'h7F);
  reg_check(RegProgError, 32'h0, 32'h7F, {what, ": PROG_ERROR after clearing"});
  wait_pair_idle();
endtask

// value checks complete with pslverr but are no programming error
task automatic value_refused(logic [11:0] addr, logic [31:0] data, string what);
  reg_write(addr, data, 1'b1);
  repeat (8) @(posedge clk);
  reg_check(RegProgError, 32'h0, 32'h7F, {what, ": PROG_ERROR"});
  reg_check(RegFaultStatus, 32'h0, 32'(1 << FsProgError), {what, ": programming error source"});
endtask

task automatic test_progerr();
  logic [31:0] data;
  logic [15:0] cons;
  bit error;
  int unsigned polls;
  bring_up(2, 4);
  consumer_run = 1;
  reg_check(RegProgError, 32'h0, '1, "PROG_ERROR after setup");
  mem.latency_min = 300;
  mem.latency_max = 400;

  // ring-position writes to an enabled ring with jobs in flight
  for (int j = 0; j < 4; j++) submit_scene(0);
  wait_admitted(0, desc_prod[0] - 16'd4);
  reg_read(ring_reg(0, OffDescCons), data);
  cons = data[15:0];
  refused_write(ring_reg(0, OffDescCons), 32'(cons + 16'd5), 0, "DESC_CONS of an enabled ring");
  reg_read(ring_reg(0, OffDescCons), data);
  if (16'(data[15:0] - cons) > 16'(desc_prod[0] - cons))
    fail($sformatf(
         "DESC_CONS reads %0d after a refused write, admitted %0d to %0d",
         data[15:0],
         cons,
         desc_prod[0]
         ));
  refused_write(ring_reg(0, OffRingSize), 32'h5, 0, "RING_SIZE of an enabled ring");
  reg_check(ring_reg(0, OffRingSize), 32'h4, 32'hF, "RING_SIZE after a refused write");
  refused_write(ring_reg(0, OffRecCounter), 32'h1234, 0, "REC_COUNTER of an enabled ring");
  wait_records(200_000);
  reg_poll(ring_reg(0, OffCplProd), 32'hFFFF, 32'(desc_prod[0]), 200_000,
           "CPL_PROD after refused writes");

  // disabled with an admitted job in flight, then the first write after the ring goes idle
  for (int j = 0; j < 4; j++) submit_scene(0);
  wait_admitted(0, desc_prod[0] - 16'd4);
  reg_write(ring_reg(0, OffRingCtrl), 32'h0);
  reg_read(ring_reg(0, OffDescCons), data);
  cons = data[15:0];
  reg_check(ring_reg(0, OffRingStatus), 32'h0, 32'h5, "ring 0 disabled and busy");
  refused_write(ring_reg(0, OffDescCons), 32'(cons - 16'd1), 0, "DESC_CONS of a busy ring");
  refused_write(ring_reg(1, OffRecCounter), 32'h0, 1, "REC_COUNTER of an enabled idle ring");
  host.poll_then_access(ring_reg(0, OffRingStatus), 32'h4, 32'h4, 200_000, 1'b1, ring_reg(
                        0, OffDescCons), 32'(cons - 16'd1), data, error, polls);
  if (error) fail("DESC_CONS written in the first cycle after IDLE got pslverr");
  reg_check(RegProgError, 32'h0, 32'h7F, "PROG_ERROR after the write to an idle ring");
  reg_check(ring_reg(0, OffDescCons), 32'(cons - 16'd1), 32'hFFFF, "DESC_CONS taken when idle");
  reg_check(ring_reg(0, OffCplProd), 32'(cons - 16'd1), 32'hFFFF, "CPL_PROD follows DESC_CONS");

  // the job before cons runs again and rewrites its record bit for bit
  model.rings[0].rewrites_allowed = 1;
  reg_write(ring_reg(0, OffRecCounter), 32'(cons - 16'd1));
  host_cons[0] = cons - 16'd1;
  reg_write(ring_reg(0, OffCplHostCons), 32'(host_cons[0]));
  reg_write(stream_reg(StreamDesc0, OffStreamCtrl), 32'h8000_0101);
  reg_write(stream_reg(StreamSnap0, OffStreamCtrl), 32'h8000_0101);
  reg_write(ring_reg(0, OffRingCtrl), 32'h1);
  wait_records(200_000);
  reg_poll(ring_reg(0, OffCplProd), 32'hFFFF, 32'(desc_prod[0]), 200_000, "CPL_PROD after rewind");

  // a second load start while one runs
  start_codebook(1, CorruptNone, 1'b1);
  refused_write(RegCbCmd, 32'h8000_0001, 4, "CB_CMD START while a load runs");
  finish_codebook(1, 1'b1);

  // calibration set of an admitted job
  submit_scene(2);
  wait_admitted(2, desc_prod[2] - 16'd1);
  refused_write(RegCalBase, 32'h0000_3000, 6, "calibration of a set in use");
  reg_check(RegCalBase, 32'h0000_4000, '1, "calibration after a refused write");
  reg_write(RegCalBase + RegCalSetStride, 32'h0000_3000);
  reg_check(RegCalBase + RegCalSetStride, 32'h0000_3000, '1, "calibration of an unused set");
  reg_write(RegCalBase + RegCalSetStride, 32'h0000_4000);
  wait_records(200_000);

  // value checks
  value_refused(RegCredit, 32'h0, "CREDIT of 0");
  value_refused(RegOwnAlive, 32'h0, "OWN_ALIVE of 0");
  value_refused(RegStInterval, 32'h0, "ST_INTERVAL of 0");
  reg_write(ring_reg(3, OffRingCtrl), 32'h0);
  reg_poll(ring_reg(3, OffRingStatus), 32'h4, 32'h4, 200_000, "ring 3 idle");
  value_refused(ring_reg(3, OffRingSize), 32'h0, "RING_SIZE of 0");
  reg_write(ring_reg(3, OffRingCtrl), 32'h1);

  // an engine reset requested again while it drains completes once
  for (int j = 0; j < 8; j++) submit_scene(j % 4);
  wait_busy_bus();
  consumer_run = 0;
  reg_write(RegCtrl, 32'h3);
  reg_check(RegStatus, 32'h4, 32'h4, "STATUS.RESET_BUSY before the second request");
  reg_write(RegCtrl, 32'h2);
  reg_poll(RegStatus, 32'h5, 32'h1, 200_000, "engine reset");
  reg_check(RegCtrl, 32'h0, 32'h3, "CTRL after a second engine reset request");
  reg_check(RegProgError, 32'h0, 32'h7F, "PROG_ERROR after the engine reset");
  recover_after_reset(0);
  wait_records(300_000);

  // self-test setup while a self-test is pending
  reg_write(RegCtrl, 32'h0);
  reg_write(RegStCtrl, 32'h2);
  reg_check(RegStStatus, 32'h1, 32'h3, "self-test pending");
  refused_write(RegStAddrLo, 32'h0000_1000, 5, "self-test setup while pending");
  reg_check(RegStAddrLo, 32'h0, '1, "ST_ADDR_LO after a refused write");
  reg_write(RegStCtrl, 32'h4);
  reg_check(RegStStatus, 32'h0, 32'h3, "self-test cancelled");
  reg_write(RegStAddrLo, 32'h0000_1000);
  reg_check(RegStAddrLo, 32'h0000_1000, '1, "ST_ADDR_LO once idle");
  reg_write(RegCtrl, 32'h1);

  for (int r = 0; r < 4; r++) submit_scene(r);
  wait_records(200_000);
  check_rings_done();
endtask

// stray R and B beats under traffic
task automatic stray_phase(string what, int unsigned r_beats, int unsigned window_beats,
                           int unsigned b_beats);
  longint unsigned start = cycle;
  int unsigned marks;
  wait_pair_idle();
  marks = mem.mark_count;
  mem.stray_r = r_beats;
  mem.stray_window = window_beats;
  mem.stray_b = b_beats;
  fork
    expect_pair(marks, what);
    for (int j = 0; j < 8; j++) submit_scene(j % 4);
  join
  while (mem.stray_r + mem.stray_b + mem.stray_window > 0 && cycle - start < 400_000) begin
    @(posedge clk);
  end
  if (mem.stray_r + mem.stray_b + mem.stray_window > 0) fail($sformatf("%s: not all sent", what));
  wait_records(400_000);
  reg_check(RegFaultStatus, 32'(1 << FsAxiStray), '1, {what, ": FAULT_STATUS"});
  reg_check(RegFaultFirst, 32'h8000_0000 | 32'(FsAxiStray), 32'h8000_001F, {what, ": FAULT_FIRST"});
endtask

task automatic test_stray();
  bring_up(1, 4);
  consumer_run = 1;
  mem.aw_ready_percent = 50;
  mem.w_ready_percent = 50;
  mem.b_delay_max = 60;
  mem.stray_id = -1;
  for (int r = 0; r < 4; r++) submit_scene(r);
  wait_records(200_000);

  stray_phase("stray R beat on an idle id", 1, 0, 0);
  stray_phase("stray B beat on an idle id", 0, 0, 1);
  stray_phase("stray R and B beats on idle ids", 6, 0, 6);
  stray_phase("stray R beat before ARREADY", 0, 1, 0);
  stray_phase("stray beats of every kind", 6, 6, 6);
  $display("%0d stray beats sent", mem.strays_sent);
  check_rings_done();
endtask

// measurements
task automatic test_throughput();
  int jobs = 200;
  longint unsigned first = 0, last = 0;
  real per_job;
  int  target = (Cfg.NumCh == 16) ? 512 : 256;
  void'($value$plusargs("JOBS=%d", jobs));
  bring_up(1, 4);
  consumer_run = 1;
  mem.aw_ready_percent = 60;
  mem.w_ready_percent = 60;
  measure_latency = 1;
  for (int j = 0; j < jobs; j++) submit_scene(j % 4);
  wait_records(100_000 + jobs * 2000);
  check_rings_done();
  if (record_cycles.size() > 8) begin
    // the slope of a least-squares fit over every record after the fill, because the
    // random write back-pressure moves single record times by up to a few tens of cycles
    int count = record_cycles.size() - 4;
    real mean_index = 0.0, mean_cycle = 0.0, covariance = 0.0, variance = 0.0;
    first = record_cycles[4];
    last  = record_cycles[record_cycles.size()-1];
    for (int i = 4; i < record_cycles.size(); i++) begin
      mean_index += real'(i) / real'(count);
      mean_cycle += real'(record_cycles[i] - first) / real'(count);
    end
    for (int i = 4; i < record_cycles.size(); i++) begin
      covariance += (real'(i) - mean_index) * (real'(record_cycles[i] - first) - mean_cycle);
      variance += (real'(i) - mean_index) * (real'(i) - mean_index);
    end
    per_job = covariance / variance;
    $display("throughput: %.4f cycles per record over %0d records (target %0d), end points %.3f",
             per_job, count, target, real'(last - first) / real'(count - 1));
    // the fit resolves the rate to about 0.001 cycles per record, two cycles over 2,000 jobs
    if (per_job > real'(target) + 0.001)
      fail($sformatf("throughput %.4f cycles per record", per_job));
  end
  $display("latency: worst %0d cycles from the last snapshot beat to the record", worst_latency);
  if (Cfg.NumCh == 16 && worst_latency > 3000) fail($sformatf("latency %0d cycles", worst_latency));
endtask

task automatic test_accuracy();
  int jobs = 200;
  void'($value$plusargs("JOBS=%d", jobs));
  bring_up(1, 4);
  consumer_run = 1;
  for (int j = 0; j < jobs; j++) submit_scene(j % 4);
  wait_records(100_000 + jobs * 2000);
  check_rings_done();
endtask

// each test starts from its own process, which keeps the generated model in small pieces
string selected_test = "";
string test_names[$] = '{
    "smoke",
    "frame",
    "e2e",
    "limits",
    "skip",
    "slverr",
    "reset",
    "rank",
    "alive",
    "safe",
    "admission",
    "fullscale",
    "throughput",
    "accuracy",
    "classes",
    "bank",
    "reload",
    "selftest",
    "throughput_st",
    "stray",
    "progerr",
    "random",
    "random_full",
    "format",
    "corner"
};

`define HD_TB_TEST(name) \
  initial begin \
    wait (selected_test != ""); \
    if (selected_test == `"name`") begin \
      test_``name(); \
      finish_test(`"name`"); \
    end \
  end

`HD_TB_TEST(smoke)
`HD_TB_TEST(frame)
`HD_TB_TEST(e2e)
`HD_TB_TEST(limits)
`HD_TB_TEST(skip)
`HD_TB_TEST(slverr)
`HD_TB_TEST(reset)
`HD_TB_TEST(rank)
`HD_TB_TEST(alive)
`HD_TB_TEST(safe)
`HD_TB_TEST(admission)
`HD_TB_TEST(fullscale)
`HD_TB_TEST(throughput)
`HD_TB_TEST(accuracy)
`HD_TB_TEST(classes)
`HD_TB_TEST(bank)
`HD_TB_TEST(stray)
`HD_TB_TEST(progerr)
