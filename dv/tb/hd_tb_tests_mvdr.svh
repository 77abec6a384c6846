// MVDR weights rings
localparam logic [11:0] RegStMvdrAddr = 12'h098;
localparam logic [31:0] StMvdrWeights = 32'h8000_0000;
localparam logic [31:0] RingWeights = 32'(1) << RingCtrlWeights;
localparam int unsigned MvdrProcs = Cfg.QrProcs;
localparam int unsigned WeightsLatencyTarget = 5000;
localparam int unsigned WeightsStreamTarget = Cfg.NumCh == 16 ? 1536 : 768;

// load fractions that the weights file holds for every scene of the directed tests
localparam int LoadNone = 0;
localparam int LoadLight = 'h0148;
localparam int LoadHeavy = 'h1000;

// the directed shapes: N below P, N at P, N one above P (one recirculated row) and a short basis
localparam int ShapeCount = 4;
localparam int ShapeCh[ShapeCount] = '{
    MvdrProcs - 2, MvdrProcs, MvdrProcs + 1, Cfg.NumCh
};
localparam int ShapeBasis[ShapeCount] = '{MvdrProcs / 2, MvdrProcs / 2, MvdrProcs / 2, 2};

hd_weights_file wfile;
hd_case_file rank_cases;

task automatic mvdr_files();
  string path;
  wfile = new();
  if (!$value$plusargs("WEIGHTS=%s", path)) path = {"dv/tests/cases/weights_", BuildName, ".txt"};
  if (wfile.load(path) == 0) fail({"no expected weights in ", path});
  if (wfile.max_angles != Cfg.NumAngles || wfile.max_ch != Cfg.NumCh) begin
    fail($sformatf("weights file %s is for K %0d N %0d", path, wfile.max_angles, wfile.max_ch));
  end
  rank_cases = new();
  void'(rank_cases.load({"dv/tests/cases/rank_", BuildName, ".txt"}));
endtask

// a weights ring from scratch, with a completion base that is not on a slot boundary
task automatic setup_weights_ring(int ring, int size_log2 = 4, int priority_level = 0);
  logic [31:0] data;
  setup_ring(ring, size_log2, priority_level, 16'h0, 16'h0, 1'b1);
  reg_write(ring_reg(ring, OffCplBaseLo), 32'(cpl_base(ring)) + 32'h40);
  model.rings[ring].cpl_base = cpl_base(ring) + 64'h40;
  reg_read(ring_reg(ring, OffRingCtrl), data);
  if (data[RingCtrlWeights] !== 1'b1 || data[0] !== 1'b1) begin
    fail($sformatf("ring %0d: RING_CTRL reads %08x after WEIGHTS and ENABLE", ring, data));
  end
endtask

// One job with its expected record. A shaped job uses the scene's block with another N and Kb,
// so the emulation's entry alone gives its angles.
task automatic submit_weights(int ring, string source, hd_scene scene, int load_frac,
                              int num_ch = 0, int num_basis = 0, logic [7:0] fault = FaultNone,
                              corrupt_e snap_corrupt = CorruptNone, int bank = -1);
  hd_desc_t desc = scene_desc(scene);
  hd_weights_entry entry = null;
  hd_expect job;
  if (num_ch > 0) begin
    desc.num_ch = 8'(num_ch);
    desc.num_basis = 8'(num_basis);
  end
  if (bank >= 0) desc.bank = 8'(bank);
  desc.load_frac = 16'(load_frac);
  if (model.rings[ring].weights && fault == FaultNone) begin
    entry = wfile.find(source, scene.id, desc.num_ch, desc.num_basis, desc.num_sub, scene.fb_en,
                       load_frac);
  end
  next_weights = entry;
  submit(ring, desc, scene, fault, CorruptNone, snap_corrupt);
  if (num_ch > 0 || source != "frame") begin
    job = model.rings[ring].expected[int'(desc_prod[ring]-16'd1)];
    job.scene = null;
    job.num_basis = int'(desc.num_basis);
    job.num_angles = int'(desc.num_angles);
    job.cw_count = int'(desc.cw_count);
  end
endtask

function automatic hd_scene rank_scene(int number);
  return rank_cases.scenes[number];
endfunction

// scene of the rank file with the given content, by the generator's order of kinds
localparam int RankZero = 0;
localparam int RankZeroChannel = 1;
localparam int RankSameChannels = 2;

// rings whose bit is set in the mask write weights records
task automatic mvdr_bring_up(logic [3:0] weights_rings, int bank_count = 1, int wrap_ring = -1);
  bring_up(bank_count, 0);
  mvdr_files();
  for (int r = 0; r < 4; r++) begin
    if (weights_rings[r]) setup_weights_ring(r, r == wrap_ring ? 2 : 4);
    else setup_ring(r);
  end
  consumer_run = 1;
endtask

function automatic int bank_word(int codeword);
  return codeword * int'(WordsPerCodeword);
endfunction

function automatic hd_weights_entry frame_entry(int scene_number, int load_frac);
  hd_scene scene = cases.scenes[scene_number];
  return wfile.find("frame", scene.id, scene.num_ch, scene.num_basis, scene.num_sub, scene.fb_en,
                    load_frac);
endfunction

function automatic logic [7:0] weight_status_of(int ring, logic [15:0] index);
  bytes_t data;
  if (!model.rings[ring].accepted.exists(int'(index))) return 8'hFF;
  data = model.rings[ring].accepted[int'(index)];
  return 8'(data[23][3:2]);
endfunction

// reads of one word of bank 0, by the job's match pass and then by its codeword fetch
int unsigned watch_reads = 0;
int watch_address = -1;

`ifndef HD_NETLIST
always @(posedge clk) begin
  if (rst_n && watch_address >= 0 && dut.u_cb.g_bank[0].u_ram.en_i === 1'b1 &&
      dut.u_cb.g_bank[0].u_ram.we_i === 1'b0 &&
      int'(dut.u_cb.g_bank[0].u_ram.addr_i) == watch_address) begin
    watch_reads++;
  end
end
`endif

task automatic watch_word(int address);
  watch_address = address;
  watch_reads = 0;
endtask

// record format and slots of two weights rings beside two rings without WEIGHTS, one of them
// small enough to wrap
task automatic test_mvdr_format();
  int loads[3] = '{LoadNone, LoadLight, LoadHeavy};
  int count = cases.scenes.size();
  mvdr_bring_up(4'b0110, 1, 2);
  for (int i = 0; i < count; i++) begin
    hd_scene scene = cases.scenes[i];
    submit_weights(1, "frame", scene, LoadLight);
    submit_weights(2, "frame", scene, loads[i%3]);
    submit_scene(0, scene);
    submit_scene(3, scene);
  end
  wait_records(100_000 + 8_000 * count);
  check_rings_done();
  if (model.weight_records != 2 * count) begin
    fail($sformatf("%0d weights records checked, %0d submitted", model.weight_records, 2 * count));
  end
endtask

// N below, at and one above the array's processors, and a basis shorter than N
task automatic test_mvdr_shapes();
  mvdr_bring_up(4'b0001);
  for (int i = 0; i < ShapeCount; i++) begin
    for (int j = 0; j < 2; j++) begin
      submit_weights(0, "frame", cases.scenes[j], LoadLight, ShapeCh[i], ShapeBasis[i]);
    end
    submit_weights(0, "frame", cases.scenes[i], LoadLight);
  end
  wait_records(300_000);
  check_rings_done();
endtask

// Poisoned and peakless jobs between good ones. Every good record must carry the weights of
// its own scene, which fails if a factor is left behind or taken twice.
task automatic test_mvdr_poison();
  hd_scene scenes[$] = cases.scenes;
  hd_desc_t desc;
  logic [15:0] peakless;
  int address = bank_word(10);
  mvdr_bring_up(4'b0001, 2);
  reg_write(RegEccCorr, 32'h0);
  reg_write(RegEccUncorr, 32'h0);

  submit_weights(0, "frame", scenes[0], LoadLight);

  // poisoned at admission
  desc = scene_desc(scenes[1]);
  desc.num_ch = 8'd2;
  desc.num_basis = 8'd3;
  desc.load_frac = 16'(LoadLight);
  submit(0, desc, scenes[1], FaultCfgBasis);
  submit_weights(0, "frame", scenes[2], LoadLight);

  // poisoned at the snapshot check
  submit_weights(0, "frame", scenes[3], LoadLight, 0, 0, FaultSnapCrc, CorruptCrc);
  submit_weights(0, "frame", scenes[4], LoadHeavy);

  // poisoned in the match pass by a double flip in bank 1
  check_layout(1, address, 0);
  flip_checked(1, address, 3);
  flip_checked(1, address, 17);
  submit_weights(0, "frame", scenes[5], LoadLight, 0, 0, FaultEccUncorr, CorruptNone, 1);
  submit_weights(0, "frame", scenes[6], LoadLight);

  // no peaks
  peakless = desc_prod[0];
  submit_weights(0, "rank", rank_scene(RankZero), LoadLight);
  submit_weights(0, "frame", scenes[7], LoadLight);
  submit_scene(1, scenes[0]);
  submit_weights(0, "frame", scenes[0], LoadNone);

  wait_records(400_000);
  check_rings_done();
  if (weight_status_of(0, peakless) !== 8'(WeightsNone))
    fail("peakless job: weight status not none");
  reg_check(RegEccUncorr, 32'h1, '1, "ECC_UNCORR after the double flip");
  reg_check(RegBankStatus, 32'h0, 32'hC, "bank 1 INVALID after the double flip");

  // every bank count came back, so the reload of bank 1 runs and its next job reads it
  load_codebook(1);
  submit_weights(0, "frame", scenes[5], LoadLight, 0, 0, FaultNone, CorruptNone, 1);
  wait_records(100_000);
  check_rings_done();
endtask

// Single flips in a fetched codeword are corrected in the fetch as in the pass. A double flip
// made after the pass has read the word is found by the fetch alone.
task automatic test_mvdr_ecc();
  hd_weights_entry entry;
  int peak;
  int quiet = -1;
  int address;
  logic [31:0] plain;
  mvdr_bring_up(4'b0001);
  entry = frame_entry(0, LoadLight);
  if (entry == null || entry.peak_count == 0) begin
    fail("frame scene 0 has no peak to fetch");
    return;
  end
  peak = entry.peak_index[0];
  reg_write(RegEccCorr, 32'h0);
  reg_write(RegEccUncorr, 32'h0);

  // a peak codeword is read by the pass and by the fetch
  address = bank_word(peak);
  check_layout(0, address, 0);
  flip_checked(0, address, 9);
  submit_weights(0, "frame", cases.scenes[0], LoadLight);
  wait_records(100_000);
  repeat (200) @(posedge clk);
  reg_check(RegEccCorr, 32'h2, '1, "single flip in a peak codeword: ECC_CORR");
  reg_check(RegEccUncorr, 32'h0, '1, "single flip in a peak codeword: ECC_UNCORR");
  reg_check(RegEccLast, ecc_location(0, address, 0), EccLastMask, "single flip: ECC_LAST");
  flip_checked(0, address, 9);

  // a codeword two steps away from every peak is read by the pass only
  for (int c = 2; c < cases.scenes[0].cw_count - 2 && quiet < 0; c++) begin
    bit near = 0;
    for (int p = 0; p < entry.peak_count; p++) begin
      if (c >= entry.peak_index[p] - 2 && c <= entry.peak_index[p] + 2) near = 1;
    end
    if (!near) quiet = c;
  end
  address = bank_word(quiet);
  flip_checked(0, address, 32 + 4);
  submit_weights(0, "frame", cases.scenes[0], LoadLight);
  wait_records(100_000);
  repeat (200) @(posedge clk);
  reg_check(RegEccCorr, 32'h3, '1, "single flip in a codeword that is no peak: ECC_CORR");
  flip_checked(0, address, 32 + 4);
  clear_faults();

  // double flip between the pass's read and the fetch's
  address = bank_word(peak);
  watch_word(address);
  submit_weights(0, "frame", cases.scenes[0], LoadLight, 0, 0, FaultEccUncorr);
  `HD_TB_WAIT(watch_reads >= 1, 200_000, "read of the peak codeword in the match pass")
  @(negedge clk);
  flip_checked(0, address, 3);
  flip_checked(0, address, 17);
  `HD_TB_WAIT(watch_reads >= 2, 200_000, "read of the peak codeword in the fetch")
  wait_records(100_000);
  repeat (200) @(posedge clk);
  watch_word(-1);
  reg_check(RegEccUncorr, 32'h1, '1, "double flip in the fetch: ECC_UNCORR");
  reg_check(RegEccCorr, 32'h3, '1, "double flip in the fetch: ECC_CORR");
  reg_check(RegEccLast, ecc_location(0, address, 1), EccLastMask, "double flip: ECC_LAST");
  reg_check(RegFaultStatus, 32'(1 << FsEccUncorr), 32'(1 << FsEccUncorr), "double flip: source");
  reg_check(RegBankStatus, 32'h0, 32'h3, "bank 0 INVALID after the fetch");
  clear_faults();

  // the reload of that bank runs, then a weights self-test and a job on it
  load_codebook(0);
  plain = st_model_signature();
  selftest = new();
  st_place(cases.scenes[0]);
  st_program(cases.scenes[0], 0);
  reg_write(RegStMvdrAddr, StMvdrWeights | 32'(LoadLight));
  selftest.signature = st_weights_signature(plain, entry, -1);
  selftest.signature_known = 1;
  reg_write(RegStExpSig, selftest.signature);
  st_run(StPass, "weights self-test on the reloaded bank");
  submit_weights(0, "frame", cases.scenes[0], LoadLight);
  wait_records(100_000);
  check_rings_done();
endtask

// zero-channel and all-zero blocks, with and without loading
task automatic test_mvdr_singular();
  int kinds[3] = '{RankZero, RankZeroChannel, RankSameChannels};
  int loads[2] = '{LoadNone, LoadLight};
  logic [15:0] first;
  mvdr_bring_up(4'b0001);
  first = desc_prod[0];
  foreach (kinds[k]) foreach (loads[l]) submit_weights(0, "rank", rank_scene(kinds[k]), loads[l]);
  wait_records(300_000);
  check_rings_done();

  // weight status by the rules, beside the emulation's
  if (weight_status_of(0, first) !== 8'(WeightsNone)) fail("all-zero block, no loading: status");
  if (weight_status_of(0, first + 16'd1) !== 8'(WeightsNone)) fail("all-zero block, loaded: status");
  if (weight_status_of(0, first + 16'd2) !== 8'(WeightsSingular))
    fail("zero channel, no loading: status not singular");
  if (weight_status_of(0, first + 16'd3) !== 8'(WeightsOk)) fail("zero channel, loaded: status");
  if (weight_status_of(0, first + 16'd4) !== 8'(WeightsSingular))
    fail("identical channels, no loading: status not singular");

  // the counts of the peakless and singular jobs came back
  load_codebook(0);
  submit_weights(0, "frame", cases.scenes[0], LoadLight);
  wait_records(100_000);
  check_rings_done();
endtask

// refused WEIGHTS writes on a live ring and with ENABLE cleared in the same write
task automatic weights_write_refused(logic [31:0] data, string what);
  logic [31:0] earlier;
  reg_read(ring_reg(1, OffRingCtrl), earlier);
  refused_write(ring_reg(1, OffRingCtrl), data, 1, what);
  reg_check(ring_reg(1, OffRingCtrl), earlier, '1, {what, ": RING_CTRL unchanged"});
endtask

task automatic test_mvdr_weights_reg();
  logic [31:0] data;
  bit error;
  int unsigned polls;
  bring_up(1, 4);
  mvdr_files();
  consumer_run = 1;

  reg_check(RegStMvdrAddr, 32'h0, '1, "ST_MVDR reset value");
  reg_write(RegStMvdrAddr, 32'hFFFF_FFFF);
  reg_check(RegStMvdrAddr, 32'h8000_FFFF, '1, "ST_MVDR fields");
  reg_write(RegStMvdrAddr, 32'h0);
  reg_write(ring_reg(0, OffRingCtrl), 32'h0);
  reg_write(ring_reg(0, OffRingCtrl), RingWeights | 32'h0FF);
  reg_check(ring_reg(0, OffRingCtrl), RingWeights | 32'h71, '1, "RING_CTRL fields");
  reg_write(ring_reg(0, OffRingCtrl), RingWeights);
  reg_poll(ring_reg(0, OffRingStatus), 32'h5, 32'h4, 10_000, "ring 0 disabled and idle");
  reg_write(ring_reg(0, OffRingCtrl), 32'h1);
  reg_check(ring_reg(0, OffRingCtrl), 32'h1, '1, "RING_CTRL with WEIGHTS cleared");
  reg_check(RegProgError, 32'h0, 32'h7F, "RING_CTRL writes on an idle ring: PROG_ERROR");

  // live ring with jobs in flight
  for (int j = 0; j < 4; j++) submit_scene(1, cases.scenes[j]);
  weights_write_refused(RingWeights | 32'h1, "WEIGHTS set on an enabled ring");
  weights_write_refused(RingWeights | 32'h70, "WEIGHTS set in the write that clears ENABLE");

  // disabled with jobs still in flight, every one admitted first, because clearing ENABLE stops
  // admission and a job not yet admitted would wait for the ring's next enable
  for (int j = 0; j < 4; j++) submit_scene(1, cases.scenes[j+4]);
  wait_admitted(1, desc_prod[1] - 16'd1);
  reg_write(ring_reg(1, OffRingCtrl), 32'h0);
  clear_faults();
  host.poll_then_access(ring_reg(1, OffRingStatus), 32'h5, 32'h0, 20_000, 1'b1,
                        ring_reg(1, OffRingCtrl), RingWeights, data, error, polls);
  if (!error) fail("WEIGHTS set on a disabled ring with jobs in flight: no pslverr");
  repeat (8) @(posedge clk);
  reg_check(RegProgError, 32'h2, 32'h7F, "WEIGHTS with jobs in flight: PROG_ERROR");
  reg_check(ring_reg(1, OffRingCtrl), 32'h0, '1, "WEIGHTS with jobs in flight: RING_CTRL");
  reg_write(RegProgError, 32'h7F);
  clear_faults();

  // idle and disabled, the write is taken and later jobs write long records
  reg_poll(ring_reg(1, OffRingStatus), 32'h5, 32'h4, 400_000, "ring 1 idle");
  wait_records(100_000);
  reg_write(ring_reg(1, OffRingCtrl), RingWeights);
  reg_check(ring_reg(1, OffRingCtrl), RingWeights, '1, "WEIGHTS taken on an idle ring");
  reg_check(RegProgError, 32'h0, 32'h7F, "WEIGHTS taken: PROG_ERROR");
  model.rings[1].weights = 1;
  model.rings[1].slot_bytes = LongSlotBytes;
  reg_write(ring_reg(1, OffRingCtrl), RingWeights | 32'h1);
  for (int j = 0; j < 4; j++) submit_weights(1, "frame", cases.scenes[j], LoadLight);
  weights_write_refused(32'h1, "WEIGHTS cleared on an enabled ring");
  wait_records(200_000);

  // disabled and idle, one write sets ENABLE and clears WEIGHTS
  reg_write(ring_reg(1, OffRingCtrl), RingWeights);
  reg_poll(ring_reg(1, OffRingStatus), 32'h5, 32'h4, 400_000, "ring 1 idle again");
  reg_write(ring_reg(1, OffRingCtrl), 32'h1);
  model.rings[1].weights = 0;
  model.rings[1].slot_bytes = 64;
  reg_check(ring_reg(1, OffRingCtrl), 32'h1, '1, "ENABLE set with WEIGHTS cleared in one write");
  for (int j = 0; j < 2; j++) submit_scene(1, cases.scenes[j]);

  // ST_MVDR is a setup register
  st_program(cases.scenes[0], 1);
  st_control(0, 1);
  reg_check(RegStStatus, 32'h1, 32'h3, "self-test pending on an invalid bank");
  refused_write(RegStMvdrAddr, StMvdrWeights, 5, "ST_MVDR while a self-test is pending");
  reg_check(RegStMvdrAddr, 32'h0, '1, "ST_MVDR after the refused write");
  st_control(0, 0, 1);
  reg_write(RegStMvdrAddr, StMvdrWeights | 32'(LoadLight));
  reg_check(RegStMvdrAddr, StMvdrWeights | 32'(LoadLight), '1, "ST_MVDR after the cancel");

  wait_records(200_000);
  check_rings_done();
endtask

// long record writes answered with SLVERR and DECERR, each written again whole
task automatic test_mvdr_slverr();
  longint unsigned base;
  mvdr_bring_up(4'b0001);
  base = model.rings[0].slot_base();
  mem.write_errors[base+LongSlotBytes] = 2;
  mem.write_errors[base+3*LongSlotBytes] = 1;
  mem.write_error_resp[base+3*LongSlotBytes] = AxiRespDecErr;
  for (int j = 0; j < 5; j++) submit_weights(0, "frame", cases.scenes[j], LoadLight);
  wait_records(200_000);
  check_rings_done();
  if (write_errors_seen != 3) fail($sformatf("%0d failed record writes, expected 3", write_errors_seen));
  reg_check(RegFaultStatus, 32'(1 << FsAxiWrite), 32'(1 << FsAxiWrite) | 32'(1 << FsRecRetry),
            "record write errors: sources");
  reg_check(ring_reg(0, OffRingStatus), 32'h5, 32'h7, "ring 0 enabled, not stopped, idle");
endtask

// the safe state entered five W beats into a long record
task automatic test_mvdr_safe();
  int unsigned reads_before;
  mvdr_bring_up(4'b0001);
  submit_weights(0, "frame", cases.scenes[0], LoadLight);
  wait_records(100_000);
  mem.w_beat_budget = 5;
  submit_weights(0, "frame", cases.scenes[1], LoadLight);
  `HD_TB_WAIT(mem.burst_data.size() >= 5, 200_000, "five W beats of a long record")
  raise_safe("safe state in a long record");
  repeat (100) @(posedge clk);
  mem.w_beat_budget = -1;
  `HD_TB_WAIT(mem.burst_data.size() == 0 && axi_check.open_writes() == 0, 10_000,
              "the held long record completed")
  reads_before = mem.reads_accepted;
  submit_weights(0, "frame", cases.scenes[2], LoadLight);
  repeat (3000) @(posedge clk);
  if (mem.reads_accepted != reads_before) fail("reads started in the safe state");
  leave_safe("safe state in a long record");
  wait_records(200_000);
  check_rings_done();
endtask

// engine reset or rst_ni in the MVDR pass, in the codeword fetch and in a long record write
task automatic mvdr_reset_trial(bit full_reset, int phase);
  string what = $sformatf("%s in %s", full_reset ? "rst_ni" : "engine reset",
                          phase == 0 ? "the MVDR pass" : phase == 1 ? "the fetch" : "a record write");
  hd_scene scene = cases.scenes[phase];
  hd_weights_entry entry = frame_entry(phase, LoadLight);
  logic [15:0] index;
  longint unsigned slot;
  if (entry == null || entry.peak_count == 0) begin
    fail({what, ": the scene has no peak to fetch"});
    return;
  end
  wait_records(300_000);
  `HD_TB_WAIT(bus_quiet(1'b1), 100_000, {what, ": quiet bus"})
  watch_word(bank_word(entry.peak_index[0]));
  submit_weights(0, "frame", scene, LoadLight);
  index = desc_prod[0] - 16'd1;
  submit_weights(1, "frame", cases.scenes[phase+3], LoadLight);
  slot = model.rings[0].slot_base() +
      longint'(LongSlotBytes) * longint'(index % (1 << ring_size_log2[0]));
  case (phase)
    // the array's MVDR pass follows the basis pass and runs beside the match pass
    0: begin
      `HD_TB_WAIT(watch_reads >= 1, 200_000, {what, ": match pass"})
      repeat (200) @(posedge clk);
    end
    1: `HD_TB_WAIT(watch_reads >= 2, 200_000, {what, ": fetch"})
    default: begin
      `HD_TB_WAIT(axi_req.aw_valid && axi_rsp.aw_ready && 64'(axi_req.aw.addr) == slot, 200_000,
                  {what, ": record address"})
      repeat (3) @(posedge clk);
    end
  endcase
  watch_word(-1);
  if (model.rings[0].accepted.exists(int'(index))) fail({what, ": record written before the reset"});
  consumer_run = 0;
  if (full_reset) begin
    reset_block(3);
  end else begin
    reg_write(RegCtrl, 32'h3);
    access_after_service();
  end
  recover_after_reset(full_reset);
  wait_records(300_000);
  check_rings_done();
endtask

task automatic test_mvdr_reset();
  mvdr_bring_up(4'b0011);
  mem.aw_ready_percent = 40;
  mem.w_ready_percent = 40;
  for (int full = 0; full < 2; full++) begin
    for (int phase = 0; phase < 3; phase++) mvdr_reset_trial(full[0], phase);
  end
  for (int r = 0; r < 4; r++) submit_weights(r % 2, "frame", cases.scenes[r], LoadHeavy);
  wait_records(300_000);
  check_rings_done();
endtask

// zlib's crc-32 carried on over more bytes
function automatic logic [31:0] crc32_more(logic [31:0] crc, const ref bytes_t data);
  logic [31:0] state = ~crc;
  foreach (data[i]) begin
    state ^= 32'(data[i]);
    for (int bit_index = 0; bit_index < 8; bit_index++) begin
      state = state[0] ? ((state >> 1) ^ 32'hEDB8_8320) : (state >> 1);
    end
  end
  return ~state;
endfunction

// The weights signature continues the plain one over the weights of the reported angles.
// A flipped word index changes that word's lowest bit in the expectation.
function automatic logic [31:0] st_weights_signature(logic [31:0] plain, hd_weights_entry entry,
                                                     int flipped);
  bytes_t data;
  if (entry == null || entry.status != int'(WeightsOk)) return plain;
  for (int i = 0; i < entry.peak_count * (Cfg.NumCh + 1); i++) begin
    logic [31:0] word = entry.words[i];
    if (i == flipped) word[0] = ~word[0];
    for (int b = 0; b < 4; b++) data.push_back(word[8*b+:8]);
  end
  return crc32_more(plain, data);
endfunction

task automatic test_mvdr_selftest();
  hd_weights_entry entry;
  logic [31:0] plain;
  mvdr_bring_up(4'b0010);
  entry = frame_entry(0, LoadLight);
  plain = st_model_signature();
  selftest = new();
  st_place(cases.scenes[0]);
  st_program(cases.scenes[0], 0);
  if (entry == null || entry.status != int'(WeightsOk)) begin
    fail("frame scene 0 gives no weights for the self-test");
    return;
  end
  for (int j = 0; j < 4; j++) submit_weights(1, "frame", cases.scenes[j+1], LoadLight);

  // with WEIGHTS
  reg_write(RegStMvdrAddr, StMvdrWeights | 32'(LoadLight));
  selftest.signature = st_weights_signature(plain, entry, -1);
  selftest.signature_known = 1;
  reg_write(RegStExpSig, selftest.signature);
  st_run(StPass, "self-test with WEIGHTS");

  // the expectation with weight 0 of angle 0 flipped
  reg_write(RegStExpSig, st_weights_signature(plain, entry, 1));
  st_run(StMismatch, "self-test with WEIGHTS against a flipped weight");
  clear_faults();

  // without WEIGHTS the load fraction changes nothing
  reg_write(RegStMvdrAddr, 32'(LoadHeavy));
  selftest.signature = plain;
  reg_write(RegStExpSig, plain);
  st_run(StPass, "self-test without WEIGHTS");
  wait_records(200_000);
  check_rings_done();
endtask

// weights of the generated scenes against the float model
task automatic mvdr_accuracy_run(bit loaded);
  int jobs = 200;
  void'($value$plusargs("JOBS=%d", jobs));
  bring_up(1, 0);
  mvdr_files();
  for (int r = 0; r < 4; r++) setup_weights_ring(r);
  consumer_run = 1;
  for (int j = 0; j < jobs; j++) begin
    hd_scene scene = cases.scenes[j%cases.scenes.size()];
    string name = $sformatf("run/%0d", scene.id);
    int load_frac = -1;
    if (wfile.by_scene.exists(name)) begin
      foreach (wfile.by_scene[name][i]) begin
        if ((wfile.by_scene[name][i].load_frac > 0) == loaded)
          load_frac = wfile.by_scene[name][i].load_frac;
      end
    end
    if (load_frac < 0) begin
      fail($sformatf("no expected weights for generated scene %0d", scene.id));
      break;
    end
    submit_weights(j % 4, "run", scene, load_frac);
  end
  wait_records(100_000 + jobs * 4000);
  check_rings_done();
endtask

task automatic test_mvdr_accuracy();
  mvdr_accuracy_run(1);
endtask

task automatic test_mvdr_accuracy0();
  mvdr_accuracy_run(0);
endtask

// slope of a least-squares fit of record times over the records after the fill
function automatic real record_rate();
  int count = record_cycles.size() - 4;
  longint unsigned first = record_cycles[4];
  real mean_index = 0.0, mean_cycle = 0.0, covariance = 0.0, variance = 0.0;
  for (int i = 4; i < record_cycles.size(); i++) begin
    mean_index += real'(i) / real'(count);
    mean_cycle += real'(record_cycles[i] - first) / real'(count);
  end
  for (int i = 4; i < record_cycles.size(); i++) begin
    covariance += (real'(i) - mean_index) * (real'(record_cycles[i] - first) - mean_cycle);
    variance += (real'(i) - mean_index) * (real'(i) - mean_index);
  end
  return covariance / variance;
endfunction

task automatic mvdr_stream(logic [3:0] weights_rings);
  int jobs = 400;
  void'($value$plusargs("JOBS=%d", jobs));
  mvdr_bring_up(weights_rings);
  mem.aw_ready_percent = 60;
  mem.w_ready_percent = 60;
  measure_latency = 1;
  for (int j = 0; j < jobs; j++) begin
    int ring = j % 4;
    hd_scene scene = cases.scenes[(j/4)%cases.scenes.size()];
    if (weights_rings[ring]) submit_weights(ring, "frame", scene, LoadLight);
    else submit_scene(ring, scene);
  end
  wait_records(100_000 + jobs * 4000);
  check_rings_done();
endtask

task automatic test_mvdr_throughput();
  real rate;
  mvdr_stream(4'b1111);
  if (record_cycles.size() <= 8) begin
    fail("too few records for a rate");
    return;
  end
  rate = record_rate();
  $display("throughput: %.4f cycles per weights record (target %0d)", rate, WeightsStreamTarget);
  $display("latency: worst %0d cycles from the last snapshot beat to a weights record",
           worst_latency);
  if (rate > real'(WeightsStreamTarget) + 0.001)
    fail($sformatf("weights stream at %.4f cycles per record", rate));
  if (Cfg.NumCh == 16 && worst_latency > WeightsLatencyTarget)
    fail($sformatf("weights latency %0d cycles", worst_latency));
endtask

// one weights ring and three rings without WEIGHTS, admitted in turn
task automatic test_mvdr_mixed();
  longint unsigned doa_latency = 0;
  mvdr_stream(4'b0001);
  for (int r = 1; r < 4; r++) if (worst_ring_latency[r] > doa_latency) doa_latency = worst_ring_latency[r];
  if (record_cycles.size() > 8) begin
    $display("throughput: %.4f cycles per record in the 1:3 mix", record_rate());
  end
  $display("latency: worst %0d cycles for a DoA record and %0d for a weights record in the 1:3 mix",
           doa_latency, worst_ring_latency[0]);
  if (Cfg.NumCh == 16 && doa_latency > 3000)
    fail($sformatf("DoA latency %0d cycles in the 1:3 mix", doa_latency));
endtask

string mvdr_test_names[$] = '{
    "mvdr_format",
    "mvdr_shapes",
    "mvdr_poison",
    "mvdr_ecc",
    "mvdr_singular",
    "mvdr_weights_reg",
    "mvdr_slverr",
    "mvdr_safe",
    "mvdr_reset",
    "mvdr_selftest",
    "mvdr_accuracy",
    "mvdr_accuracy0",
    "mvdr_throughput",
    "mvdr_mixed"
};

`HD_TB_TEST(mvdr_format)
`HD_TB_TEST(mvdr_shapes)
`HD_TB_TEST(mvdr_poison)
`HD_TB_TEST(mvdr_ecc)
`HD_TB_TEST(mvdr_singular)
`HD_TB_TEST(mvdr_weights_reg)
`HD_TB_TEST(mvdr_slverr)
`HD_TB_TEST(mvdr_safe)
`HD_TB_TEST(mvdr_reset)
`HD_TB_TEST(mvdr_selftest)
`HD_TB_TEST(mvdr_accuracy)
`HD_TB_TEST(mvdr_accuracy0)
`HD_TB_TEST(mvdr_throughput)
`HD_TB_TEST(mvdr_mixed)
