// self-test object and bank
localparam longint unsigned StObjectAddr = 64'h0900_0000;
localparam int unsigned WordsPerCodeword = Cfg.NumCh / Cfg.MatchElems;
localparam int unsigned WordDataBits = 32 * Cfg.MatchElems;

hd_bank_model banks;
hd_selftest_model selftest;
bit st_enabled = 0;
int st_bank = 1;

// self-test fetches and record order on the bus
int unsigned st_fetches = 0;
bit order_check = 0;
int unsigned order_records = 0;
int last_slot[4] = '{-1, -1, -1, -1};

always @(posedge clk) begin
  if (rst_n && axi_req.ar_valid && axi_rsp.ar_ready && axi_req.ar.id == AxiIdW'(StreamSelfTest) &&
      axi_req.ar.addr == AxiAddrW'(StObjectAddr)) begin
    st_fetches++;
  end
  if (!order_check || !rst_n) begin
    for (int r = 0; r < 4; r++) last_slot[r] = -1;
  end else if (axi_req.aw_valid && axi_rsp.aw_ready && model != null) begin
    for (int r = 0; r < 4; r++) begin
      int slot;
      if (!model.rings[r].owns(64'(axi_req.aw.addr))) continue;
      slot = int'((64'(axi_req.aw.addr) - model.rings[r].cpl_base) / 64);
      if (last_slot[r] >= 0 && slot != (last_slot[r] + 1) % (1 << model.rings[r].size_log2)) begin
        fail($sformatf("ring %0d: record to slot %0d after slot %0d", r, slot, last_slot[r]));
      end
      last_slot[r] = slot;
      order_records++;
    end
  end
end

// ring traffic on bank 0
bit traffic_run = 0;
bit traffic_done = 1;

task automatic start_traffic(int unsigned gap, int rings = 4);
  traffic_run  = 1;
  traffic_done = 0;
  fork
    begin
      int n = 0;
      while (traffic_run) begin
        submit_scene(n % rings);
        n++;
        repeat (gap) @(posedge clk);
      end
      traffic_done = 1;
    end
  join_none
endtask

task automatic stop_traffic();
  traffic_run = 0;
  wait (traffic_done);
endtask

// codebook backdoor
`ifdef HD_NETLIST
// the netlist has no memory hierarchy to reach, so every test that flips or reads stored bits fails
function automatic void cb_flip(int bank, int address, int index);
  fail($sformatf("no backdoor into the netlist for bank %0d", bank));
endfunction

function automatic logic [511:0] cb_peek(int bank, int address);
  fail($sformatf("no backdoor into the netlist for bank %0d", bank));
  return '0;
endfunction
`else
function automatic void cb_flip(int bank, int address, int index);
  case (bank)
    0: dut.u_cb.g_bank[0].u_ram.flip_bit(address, index);
    1: dut.u_cb.g_bank[1].u_ram.flip_bit(address, index);
    default: fail($sformatf("no backdoor for bank %0d", bank));
  endcase
endfunction

function automatic logic [511:0] cb_peek(int bank, int address);
  logic [511:0] word = '0;
  case (bank)
    0: word = 512'(dut.u_cb.g_bank[0].u_ram.peek(address));
    1: word = 512'(dut.u_cb.g_bank[1].u_ram.peek(address));
    default: fail($sformatf("no backdoor for bank %0d", bank));
  endcase
  return word;
endfunction
`endif

// data bits of a bank word as loaded, plain or with codewords reversed
function automatic logic [511:0] cb_expected_data(int address, bit mirrored);
  logic [511:0] data = '0;
  int codeword = address / WordsPerCodeword;
  int first = (address % WordsPerCodeword) * Cfg.MatchElems;
  if (mirrored) codeword = cases.cb_codewords - 1 - codeword;
  for (int e = 0; e < Cfg.MatchElems; e++) begin
    data[32*e+:32] = cases.codebook[codeword*cases.cb_nmax+first+e];
  end
  return data;
endfunction

// the data part of the stored word must equal the loaded samples before a flip means anything
task automatic check_layout(int bank, int address, bit mirrored);
  logic [511:0] stored = cb_peek(bank, address);
  logic [511:0] expected = cb_expected_data(address, mirrored);
  logic [511:0] data_mask = (512'(1) << WordDataBits) - 1;
  if ((stored & data_mask) !== expected) begin
    fail($sformatf(
         "bank %0d word %0d: stored data %0h, loaded %0h",
         bank,
         address,
         stored & data_mask,
         expected
         ));
  end
endtask

task automatic flip_checked(int bank, int address, int index);
  logic [511:0] original = cb_peek(bank, address);
  logic [511:0] changed;
  cb_flip(bank, address, index);
  changed = cb_peek(bank, address);
  if ((original ^ changed) !== (512'(1) << index)) begin
    fail($sformatf(
         "bank %0d word %0d: flip of bit %0d changed %0h", bank, address, index, original ^ changed
         ));
  end
endtask

// ecc registers against the model
localparam logic [31:0] EccLastMask = 32'hC003_01FF;

function automatic logic [31:0] ecc_location(int bank, int address, bit uncorrectable);
  return 32'h8000_0000 | (32'(uncorrectable) << 30) | (32'(bank) << 16) | 32'(address);
endfunction

task automatic check_ecc(string what);
  reg_check(RegEccCorr, 32'(banks.ecc_corrected), '1, {what, ": ECC_CORR"});
  reg_check(RegEccUncorr, 32'(banks.ecc_uncorrectable), '1, {what, ": ECC_UNCORR"});
  if (banks.last_bank >= 0) begin
    logic [31:0] last = ecc_location(banks.last_bank, banks.last_address, banks.last_uncorrectable);
    reg_check(RegEccLast, last, EccLastMask, {what, ": ECC_LAST"});
  end else begin
    reg_check(RegEccLast, 32'h0, 32'h8000_0000, {what, ": ECC_LAST not valid"});
  end
endtask

task automatic wait_quiet();
  wait_records(400_000);
  repeat (200) @(posedge clk);
endtask

task automatic submit_on_bank(int ring, hd_scene scene, int bank, logic [7:0] fault);
  hd_desc_t desc = scene_desc(scene);
  desc.bank = 8'(bank);
  submit(ring, desc, scene, fault);
endtask

// a codebook load whose second beat is answered with SLVERR
task automatic start_codebook_read_error(int bank, bit mirrored);
  bytes_t payload = codebook_payload(mirrored);
  bytes_t object;
  int mark_offset;
  object = build_object(stream_id(StreamCodebook), cb_counter, payload, CorruptNone, mark_offset);
  cb_counter++;
  mem.write_bytes(cb_addr(bank), object);
  mem.set_read_error(cb_addr(bank) + longint'(BusBytes), AxiRespSlvErr);
  reg_write(RegCbAddrLo, 32'(cb_addr(bank)));
  reg_write(RegCbAddrHi, 32'(cb_addr(bank) >> 32));
  reg_write(RegCbCmd, 32'h8000_0000 | 32'(bank));
endtask

function automatic int load_source(corrupt_e kind);
  case (kind)
    CorruptCrc: return FsE2eCrc;
    CorruptReplay: return FsE2eCounter;
    CorruptId: return FsE2eId;
    CorruptLength: return FsE2eLength;
    default: return FsAxiRead;
  endcase
endfunction

// use case 4: bank 1 reloaded again and again under jobs that pick their bank at random
task automatic reload_round(int round, corrupt_e kind, bit mirrored);
  int rings_used[2] = '{0, 1};
  bit good = (kind == CorruptNone);
  string what = $sformatf("round %0d load %s", round, kind.name());

  // jobs that pick a bank, judged by the state of bank 1 now
  for (int j = 0; j < 4; j++) begin
    int bank = $urandom_range(1);
    int content = (bank == 0) ? 0 : banks.content[1];
    bank_submit(rings_used[j%2], cases.scenes[$urandom_range(cases.scenes.size()-1)], bank,
                content);
  end
  foreach (rings_used[i]) wait_admitted(rings_used[i], desc_prod[rings_used[i]] - 16'd1);

  // a job admitted while the load is queued or running
  clear_faults();
  reg_write(RegCtrl, 32'h0);
  bank_submit(1, cases.scenes[round%cases.scenes.size()], 1, -1);
  wait_prefetched(1);
  // slow reads keep the load running until the job has been admitted, whatever the credits do
  mem.latency_min = 3000;
  mem.latency_max = 3000;
  if (kind == CorruptReadError) start_codebook_read_error(1, mirrored);
  else start_codebook(1, kind, mirrored);
  reg_check(RegBankStatus, 32'h0, 32'h8, {what, ": bank 1 not VALID once started"});
  reg_write(RegCtrl, 32'h1);
  wait_admitted(1, desc_prod[1] - 16'd1);
  reg_check(RegCbCmd, 32'h4000_0000, 32'h4000_0000, {what, ": load still busy at admission"});
  mem.latency_min = 100;
  mem.latency_max = 400;
  finish_codebook(1, good);
  banks.load_done(1, mirrored ? 1 : 0, good);
  if (!good) begin
    reg_check(RegFaultStatus, 32'(1 << FsCbLoad) | 32'(1 << load_source(kind)),
              32'(1 << FsCbLoad) | 32'(1 << load_source(kind)), {what, ": fault sources"});
    bank_submit(0, cases.scenes[(round+1)%cases.scenes.size()], 1, -1);
    wait_admitted(0, desc_prod[0] - 16'd1);
  end
  clear_faults();
endtask

// first word of the strongest peak of a scene in its quiet run, where a flip would show
function automatic int peak_word(hd_scene scene, int content);
  bytes_t body = bank_reference[$sformatf("%0d:%0d", scene.id, content)];
  if (body[1] == 0) return 0;
  return int'(get_le(body, 8, 2)) * WordsPerCodeword;
endfunction

// single flips in data and check bits, counted per read of the word
task automatic ecc_single_quiet(int bank, int index, bit mirrored);
  hd_scene scene = cases.scenes[0];
  int address = peak_word(scene, banks.content[bank]);
  string what = $sformatf("single flip bank %0d word %0d bit %0d", bank, address, index);
  wait_quiet();
  clear_faults();
  check_layout(bank, address, mirrored);
  flip_checked(bank, address, index);
  bank_submit(0, scene, bank, banks.content[bank]);
  wait_quiet();
  banks.corrected(bank, address, 1);
  check_ecc(what);
  reg_check(RegFaultStatus, 32'(1 << FsEccCorr), 32'(1 << FsEccCorr) | 32'(1 << FsEccUncorr), {
            what, ": sources"});
  flip_checked(bank, address, index);
  clear_faults();
endtask

// a double flip poisons the one job that reads it and takes the bank out of use
task automatic ecc_double(int address, int sample);
  string   what = $sformatf("double flip bank 1 word %0d", address);
  hd_scene scene = cases.scenes[1];
  wait_quiet();
  clear_faults();
  check_layout(1, address, banks.content[1] == 1);
  flip_checked(1, address, 32 * sample + 3);
  flip_checked(1, address, 32 * sample + 17);
  for (int r = 2; r < 4; r++) bank_submit(r, cases.scenes[r], 0, 0);
  submit_on_bank(0, scene, 1, FaultEccUncorr);
  for (int r = 2; r < 4; r++) bank_submit(r, cases.scenes[r+1], 0, 0);
  wait_quiet();
  banks.uncorrectable(1, address);
  check_ecc(what);
  reg_check(RegFaultStatus, 32'(1 << FsEccUncorr), 32'(1 << FsEccUncorr), {what, ": source 11"});
  reg_check(RegBankStatus, 32'h0, 32'hC, {what, ": bank 1 INVALID"});
  bank_submit(1, scene, 1, -1);
  wait_quiet();
  clear_faults();
endtask

task automatic test_reload();
  corrupt_e failures[5] = '{CorruptCrc, CorruptId, CorruptLength, CorruptReadError, CorruptReplay};
  bring_up(1, 4);
  banks = new(Cfg.NumBanks);
  banks.load_done(0, 0, 1);
  consumer_run = 1;
  load_codebook(1, 1'b1, CorruptNone, 1'b1);
  banks.load_done(1, 1, 1);
  check_ecc("after the loads");

  // quiet references of every scene on both contents
  foreach (cases.scenes[i]) begin
    bank_submit(i % 4, cases.scenes[i], 0, 0);
    bank_submit((i + 1) % 4, cases.scenes[i], 1, 1);
  end
  wait_quiet();
  check_bank_jobs(1);
  foreach (cases.scenes[i]) check_mirror(cases.scenes[i].id);
  check_ecc("quiet runs");

  // single flips of a data bit and of a check bit, one job reading each
  ecc_single_quiet(0, 14, 0);
  ecc_single_quiet(1, 32 + 30, 1);
  ecc_single_quiet(1, WordDataBits + 1, 1);
  check_bank_jobs(0);
  ecc_double(WordsPerCodeword * 7, 1);
  load_codebook(1, 1'b1, CorruptNone, 1'b1);
  banks.load_done(1, 1, 1);
  bank_submit(0, cases.scenes[2], 1, 1);
  wait_quiet();
  check_bank_jobs(0);

  // reloads under traffic, with single flips in bank 0 as it runs
  reg_write(ring_reg(1, OffRingCtrl), 32'h71);
  order_check = 1;
  background_run = 1;
  background_done = 0;
  fork
    begin
      int n = 0;
      while (background_run) begin
        bank_submit(2 + n % 2, cases.scenes[n%cases.scenes.size()], 0, 0);
        n++;
        repeat (Cfg.NumCh == 16 ? 600 : 300) @(posedge clk);
      end
      background_done = 1;
    end
  join_none
  // every failed load follows a good one, which a replay needs in order to fail
  for (int round = 0; round < 12; round++) begin
    corrupt_e kind = (round % 2 == 1) ? failures[(round/2)%5] : CorruptNone;
    reload_round(round, kind, (round / 2) % 2 == 1);
    if (round == 4) begin
      int address = WordsPerCodeword * 6 - 1;
      logic [31:0] corrected;
      logic [31:0] data;
      reg_read(RegEccCorr, corrected);
      flip_checked(0, address, 7);
      repeat (6000) @(posedge clk);
      reg_read(RegEccCorr, data);
      if (data <= corrected) fail("no corrected read of a flipped bank 0 word under traffic");
      reg_check(RegEccUncorr, 32'(banks.ecc_uncorrectable), '1, "ECC_UNCORR under traffic");
      reg_check(RegEccLast, ecc_location(0, address, 0), EccLastMask, "ECC_LAST under traffic");
      flip_checked(0, address, 7);
    end
  end
  if (banks.content[1] < 0) begin
    load_codebook(1, 1'b1, CorruptNone, 1'b0);
    banks.load_done(1, 0, 1);
  end
  bank_submit(0, cases.scenes[0], 1, banks.content[1]);
  bank_submit(1, cases.scenes[1], 1, banks.content[1]);
  background_run = 0;
  wait (background_done);
  wait_quiet();
  order_check = 0;
  if (order_records == 0) fail("no record write seen by the order check");
  check_bank_jobs(0);
  check_rings_done();
  reg_check(RegFaultStatus, 32'h0, EverySource & ~32'(1 << FsEccCorr), "no fault left");
endtask

// self-test registers
function automatic bytes_t st_object(hd_scene scene, corrupt_e corrupt);
  bytes_t payload = scene_payload(scene, scene.num_virt, scene.num_snap);
  int mark_offset;
  return build_object(stream_id(StreamSelfTest), 16'h0, payload, corrupt, mark_offset);
endfunction

task automatic st_place(hd_scene scene, corrupt_e corrupt = CorruptNone);
  mem.write_bytes(StObjectAddr, st_object(scene, corrupt));
  if (corrupt == CorruptReadError) begin
    mem.set_read_error(StObjectAddr + longint'(BusBytes), AxiRespSlvErr);
  end
endtask

task automatic st_program(hd_scene scene, int bank, int num_ch = -1);
  hd_desc_t desc = scene_desc(scene);
  if (num_ch >= 0) desc.num_ch = 8'(num_ch);
  reg_write(RegStAddrLo, 32'(StObjectAddr));
  reg_write(RegStAddrHi, 32'(StObjectAddr >> 32));
  reg_write(RegStShape, {desc.num_sub, desc.num_angles, desc.num_basis, desc.num_ch});
  reg_write(RegStShape2, {desc.flags, 8'(bank), desc.num_virt, desc.num_snap});
  reg_write(RegStCodebook, {desc.thr_frac, desc.cw_count});
  st_bank = bank;
endtask

task automatic st_control(bit enable, bit trigger = 0, bit cancel = 0);
  st_enabled = enable;
  reg_write(RegStCtrl, {29'h0, cancel, trigger, enable});
endtask

task automatic st_read_runs(output int unsigned runs);
  logic [31:0] pass, mismatch, skip;
  reg_read(RegStPass, pass);
  reg_read(RegStMismatch, mismatch);
  reg_read(RegStSkip, skip);
  runs = pass + mismatch + skip;
endtask

task automatic st_wait_runs(int unsigned runs, string what, int unsigned limit = 100_000);
  longint unsigned start = cycle;
  int unsigned seen;
  forever begin
    st_read_runs(seen);
    if (seen >= runs) break;
    if (cycle - start > limit) begin
      fail($sformatf(
           "%s: %0d self-tests ended after %0d cycles, expected %0d", what, seen, limit, runs));
      break;
    end
    repeat (50) @(posedge clk);
  end
endtask

task automatic st_wait_idle(string what);
  reg_poll(RegStStatus, 32'h3, 32'h0, 50_000, {what, ": self-test idle"});
endtask

task automatic wait_fetch(int unsigned fetches, string what);
  longint unsigned start = cycle;
  while (st_fetches == fetches) begin
    @(posedge clk);
    if (cycle - start > 20_000) begin
      fail($sformatf("%s: no read of the self-test object", what));
      break;
    end
  end
endtask

task automatic st_check_counts(string what);
  reg_check(RegStPass, 32'(selftest.pass), '1, {what, ": ST_PASS"});
  reg_check(RegStMismatch, 32'(selftest.mismatch), '1, {what, ": ST_MISMATCH"});
  reg_check(RegStSkip, 32'(selftest.skip), '1, {what, ": ST_SKIP"});
  reg_check(RegStOverrun, 32'(selftest.overrun), '1, {what, ": ST_OVERRUN"});
endtask

// pending, busy, last outcome and, for a skip, its fault code
task automatic st_check_status(bit pending, bit busy, st_outcome_e outcome, logic [7:0] fault,
                               string what);
  logic [31:0] expected = {16'h0, fault, 4'h0, 2'(int'(outcome) + 1), busy, pending};
  reg_check(RegStStatus, expected, (outcome == StSkip) ? 32'hFF0F : 32'h000F, {what, ": ST_STATUS"
            });
endtask

// one triggered run with the outcome the model predicts
task automatic st_run(st_outcome_e outcome, string what, logic [7:0] fault = FaultNone);
  st_control(st_enabled, 1);
  selftest.count(outcome);
  st_wait_runs(selftest.runs(), what);
  repeat (20) @(posedge clk);
  st_check_counts(what);
  st_check_status(0, 0, outcome, fault, what);
  // a skipped run leaves the signature of the last run in place
  if (selftest.signature_known) begin
    reg_check(RegStLastSig, selftest.signature, '1, {what, ": ST_LAST_SIG"});
  end
endtask

// expected signature, written by the emulation into the file named by +ST_SIG
function automatic logic [31:0] st_model_signature();
  string path;
  int fd;
  logic [31:0] value = 32'h0;
  if (!$value$plusargs("ST_SIG=%s", path)) begin
    fail("no +ST_SIG file with the model's self-test signature");
    return value;
  end
  fd = $fopen(path, "r");
  if (fd == 0) begin
    fail({"cannot open the self-test signature file ", path});
    return value;
  end
  if ($fscanf(fd, "%h", value) != 1) fail({"no signature in ", path});
  $fclose(fd);
  return value;
endfunction

// known answer: the first run must give the model's signature, which then becomes ST_EXP_SIG
task automatic st_learn(string what);
  logic [31:0] enables, signature;
  logic [31:0] expected = st_model_signature();
  st_outcome_e first;
  reg_read(RegFaultEnable, enables);
  reg_write(RegFaultEnable, enables & ~32'(1 << FsStMismatch));
  reg_write(RegStExpSig, 32'h0);
  st_control(st_enabled, 1);
  st_wait_runs(selftest.runs() + 1, what);
  reg_read(RegStLastSig, signature);
  first = (signature == 32'h0) ? StPass : StMismatch;
  selftest.count(first);
  st_check_counts({what, " first run"});
  $display("self-test: signature %08x, model %08x, on bank %0d", signature, expected, st_bank);
  if (signature != expected) begin
    fail($sformatf("%s: ST_LAST_SIG %08x, model %08x", what, signature, expected));
  end
  selftest.signature = expected;
  selftest.signature_known = 1;
  reg_write(RegStExpSig, expected);
  reg_write(RegFaultEnable, enables);
  clear_faults();
  st_run(StPass, {what, " second run"});
endtask

// fault pair, safe state and interrupts after an outcome
task automatic st_check_reaction(st_outcome_e outcome, int class_level, string what);
  repeat (8) @(posedge clk);
  if (outcome == StPass) begin
    reg_check(RegFaultStatus, 32'h0, 32'(3 << FsStMismatch), {what, ": self-test sources"});
    reg_check(RegIrqStatus, 32'h0, 32'h100, {what, ": IRQ_STATUS.error"});
    if (fault_pair != FaultPairIdle) fail($sformatf("%s: fault pair %b", what, fault_pair));
    return;
  end
  reg_check(RegFaultStatus, 32'(1 << selftest.source(outcome)), 32'(3 << FsStMismatch), {
            what, ": self-test sources"});
  if (class_level == 0 && (pair_left_idle || fault_pair != FaultPairIdle))
    fail($sformatf("%s: fault pair left idle", what));
  if (class_level > 0 && fault_pair != FaultPairFault)
    fail($sformatf("%s: fault pair %b", what, fault_pair));
  if (irq_error !== 1'b1) fail($sformatf("%s: irq_error_o low", what));
  reg_check(RegIrqStatus, 32'h100, 32'h100, {what, ": IRQ_STATUS.error"});
  reg_check(RegSafeStatus, (class_level == 2) ? 32'h1 : 32'h0, 32'h1, {what, ": SAFE_STATUS"});
endtask

task automatic engine_reset(string what);
  order_check  = 0;
  consumer_run = 0;
  reg_write(RegCtrl, 32'h3);
  reg_poll(RegStatus, 32'h6, 32'h0, 200_000, {what, ": engine reset"});
endtask

task automatic resume_rings();
  recover_after_reset(0);
  order_check = 1;
endtask

task automatic st_outcome_classes(st_outcome_e outcome, hd_scene scene);
  for (int class_level = 0; class_level < 3; class_level++) begin
    string what = $sformatf("self-test %s class %0d", outcome.name(), class_level);
    wait_pair_idle();
    set_class(selftest.source(outcome), class_level);
    // the corrupted object also raises the e2e crc source, which must not move the pair
    if (outcome == StSkip) set_class(FsE2eCrc, 0);
    pair_left_idle = 0;
    if (outcome == StMismatch) reg_write(RegStExpSig, selftest.signature ^ 32'h0000_8001);
    else st_place(scene, CorruptCrc);
    st_run(outcome, what, (outcome == StSkip) ? FaultSnapCrc : FaultNone);
    st_check_reaction(outcome, class_level, what);
    reg_write(RegStExpSig, selftest.signature);
    st_place(scene);
    restore_classes();
    clear_faults();
    if (class_level == 2) begin
      engine_reset(what);
      resume_rings();
    end
    for (int r = 0; r < 4; r++) submit_scene(r);
    wait_records(300_000);
  end
endtask

// setup writes are refused while a self-test is pending
task automatic st_refused_write(string what);
  logic [31:0] program_errors;
  reg_write(RegStExpSig, ~selftest.signature, 1'b1);
  reg_check(RegStExpSig, selftest.signature, '1, {what, ": ST_EXP_SIG after a refused write"});
  reg_check(RegProgError, 32'h20, 32'h7F, {what, ": PROG_ERROR"});
  reg_check(RegFaultStatus, 32'(1 << FsProgError), 32'(1 << FsProgError), {
            what, ": programming error source"});
  reg_write(RegProgError, 32'h7F);
  reg_write(RegFaultStatus, 32'(1 << FsProgError));
  reg_read(RegProgError, program_errors);
  if (program_errors != 0)
    fail($sformatf("%s: PROG_ERROR %08x after clearing", what, program_errors));
endtask

task automatic test_selftest();
  hd_scene scene = cases.scenes[0];
  corrupt_e kinds[4] = '{CorruptCrc, CorruptId, CorruptLength, CorruptReadError};
  logic [7:0] codes[4] = '{FaultSnapCrc, FaultSnapId, FaultSnapLength, FaultSnapAxi};
  int unsigned fetches;
  bring_up(2, 4);
  selftest = new();
  consumer_run = 1;
  reg_write(RegIrqEnable, 32'h10F);

  // reset values
  reg_check(RegStCtrl, 32'h0, 32'h7, "ST_CTRL");
  reg_check(RegStInterval, 32'd450_000, '1, "ST_INTERVAL");
  reg_check(RegStStatus, 32'h0, 32'hFF0F, "ST_STATUS");
  st_check_counts("reset");
  reg_write(RegStInterval, 32'h0, 1'b1);
  reg_check(RegStInterval, 32'd450_000, '1, "ST_INTERVAL after a refused write");

  st_place(scene);
  st_program(scene, 1);
  st_learn("known answer");

  // the same scene as a ring job on the self-test bank, against the model
  submit_on_bank(0, scene, 1, FaultNone);
  wait_records(200_000);

  // one pass per expiry while every ring runs
  begin
    longint unsigned start;
    int unsigned interval = 20_000;
    logic [31:0] pass;
    int unsigned expiries;
    order_check = 1;
    reg_write(RegStInterval, interval);
    start = cycle;
    st_control(1);
    start_traffic(200);
    // the window ends halfway between two expiries, so its register accesses cannot move the count
    repeat (10 * interval + interval / 2) @(posedge clk);
    st_control(0);
    expiries = int'((cycle - start) / interval);
    stop_traffic();
    wait_quiet();
    st_wait_idle("interval runs");
    reg_read(RegStPass, pass);
    $display("self-test: %0d passes for %0d expiries with the rings running", pass - selftest.pass,
             expiries);
    if (pass - selftest.pass != expiries)
      fail($sformatf("%0d passes for %0d expiries", pass - selftest.pass, expiries));
    selftest.pass += expiries;
    st_check_counts("interval runs");
    st_check_reaction(StPass, 1, "interval runs");
    check_rings_done();
  end

  // another block of the same shape must change the signature
  begin
    logic [31:0] other;
    wait_pair_idle();
    st_place(cases.scenes[1]);
    st_control(0, 1);
    selftest.count(StMismatch);
    st_wait_runs(selftest.runs(), "another object");
    st_check_counts("another object");
    reg_read(RegStLastSig, other);
    if (other == selftest.signature) fail("another object gives the same signature");
    st_place(scene);
    clear_faults();
  end

  // mismatch and skip in every class
  st_outcome_classes(StMismatch, scene);
  st_outcome_classes(StSkip, scene);
  foreach (kinds[k]) begin
    string what = $sformatf("self-test object %s", kinds[k].name());
    wait_pair_idle();
    st_place(scene, kinds[k]);
    st_run(StSkip, what, codes[k]);
    st_check_reaction(StSkip, 1, what);
    reg_check(RegFaultFirst, 32'h8000_0000 | 32'(load_source(kinds[k])), 32'h8000_001F, {
              what, ": FAULT_FIRST"});
    if (kinds[k] != CorruptReadError) begin
      reg_check(RegFaultFirst, 32'(StreamSelfTest) << 8, 32'hF00, {what, ": stream of the fault"});
    end
    st_place(scene);
    clear_faults();
  end

  // a setup that breaks the basis rule is skipped with its configuration code
  wait_pair_idle();
  st_program(scene, 1, scene.num_basis - 1);
  st_run(StSkip, "self-test with Kb above N", FaultCfgBasis);
  reg_check(RegFaultStatus, 32'(1 << FsCfgReject) | 32'(1 << FsStSkip),
            32'(1 << FsCfgReject) | 32'(3 << FsStMismatch), "configuration reject source");
  st_program(scene, 1);
  clear_faults();
  st_run(StPass, "after the skips");

  // a load of the self-test bank waits for the self-test in flight
  wait_pair_idle();
  fetches = st_fetches;
  st_control(0, 1);
  wait_fetch(fetches, "self-test fetch");
  st_check_status(0, 1, StPass, FaultNone, "self-test in flight");
  // reversed codewords would change the signature of a run that met the load
  load_codebook(1, 1'b1, CorruptNone, 1'b1);
  selftest.count(StPass);
  st_wait_runs(selftest.runs(), "load behind a self-test");
  st_check_counts("load behind a self-test");
  load_codebook(1);
  st_check_reaction(StPass, 1, "load behind a self-test");

  // triggered during a reload of its bank it stays pending and runs after the load (DR7)
  start_traffic(250);
  mem.latency_min = 3000;
  mem.latency_max = 3000;
  start_codebook(1);
  st_control(0, 1);
  st_check_status(1, 0, StPass, FaultNone, "self-test during a reload");
  st_control(0, 1);
  selftest.overrun++;
  mem.latency_min = 100;
  mem.latency_max = 400;
  finish_codebook(1, 1'b1);
  selftest.count(StPass);
  st_wait_runs(selftest.runs(), "self-test during a reload");
  st_check_counts("self-test during a reload");
  st_check_reaction(StPass, 1, "self-test during a reload");

  // the timer running through repeated reloads
  reg_write(RegStInterval, 3000);
  st_control(1);
  for (int i = 0; i < 6; i++) load_codebook(1);
  st_control(0);
  stop_traffic();
  wait_quiet();
  st_wait_idle("timer through reloads");
  begin
    logic [31:0] pass, overrun;
    reg_read(RegStPass, pass);
    reg_read(RegStOverrun, overrun);
    if (pass <= selftest.pass) fail("no self-test passed through the reloads");
    $display("self-test: %0d passes and %0d overruns through six reloads", pass - selftest.pass,
             overrun - selftest.overrun);
    selftest.pass = pass;
    selftest.overrun = overrun;
  end
  st_check_counts("timer through reloads");
  st_check_reaction(StPass, 1, "timer through reloads");
  check_rings_done();

  // pending on an INVALID bank: no read, the rings run, setup writes refused, cancel
  load_codebook(1, 1'b0, CorruptCrc);
  clear_faults();
  fetches = st_fetches;
  st_control(0, 1);
  for (int j = 0; j < 12; j++) submit_scene(j % 4);
  wait_records(200_000);
  if (st_fetches != fetches) fail("self-test fetched while its bank is INVALID");
  st_check_status(1, 0, StPass, FaultNone, "pending on an INVALID bank");
  st_check_counts("pending on an INVALID bank");
  st_refused_write("pending on an INVALID bank");
  st_control(0, 0, 1);
  st_check_status(0, 0, StPass, FaultNone, "after CANCEL");
  st_control(0, 1);
  load_codebook(1);
  selftest.count(StPass);
  st_wait_runs(selftest.runs(), "pending self-test after the load");
  st_check_counts("pending self-test after the load");

  // an uncorrectable codebook word skips the self-test and takes the bank out of use
  wait_pair_idle();
  check_layout(1, 0, 0);
  flip_checked(1, 0, 1);
  flip_checked(1, 0, 6);
  st_run(StSkip, "uncorrectable word", FaultEccUncorr);
  reg_check(RegFaultStatus, 32'(1 << FsEccUncorr), 32'(1 << FsEccUncorr), "ECC source 11");
  reg_check(RegEccLast, ecc_location(1, 0, 1), EccLastMask, "ECC_LAST after the self-test");
  reg_check(RegBankStatus, 32'h0, 32'hC, "bank 1 INVALID after the uncorrectable word");
  load_codebook(1);
  clear_faults();
  st_run(StPass, "after the reload");

  // a busy self-test is dropped by the engine reset with no outcome
  fetches = st_fetches;
  // slow reads hold the self-test busy until the clear at the end of the drain
  mem.latency_min = 3000;
  mem.latency_max = 3000;
  st_control(0, 1);
  wait_fetch(fetches, "self-test before the engine reset");
  repeat (100) @(posedge clk);
  st_check_status(0, 1, StPass, FaultNone, "self-test busy at the engine reset");
  engine_reset("busy self-test");
  mem.latency_min = 100;
  mem.latency_max = 400;
  st_check_counts("busy self-test dropped");
  st_check_status(0, 0, StPass, FaultNone, "busy self-test dropped");
  resume_rings();

  // a trigger during the engine reset stays pending through it and then runs
  for (int j = 0; j < 8; j++) submit_scene(j % 4);
  wait_busy_bus();
  order_check  = 0;
  consumer_run = 0;
  reg_write(RegCtrl, 32'h3);
  st_control(0, 1);
  reg_check(RegStatus, 32'h4, 32'h4, "engine reset still draining at the trigger");
  reg_poll(RegStatus, 32'h6, 32'h0, 200_000, "engine reset with a trigger");
  selftest.count(StPass);
  st_wait_runs(selftest.runs(), "trigger during the engine reset");
  st_check_counts("trigger during the engine reset");
  resume_rings();
  wait_records(300_000);

  // in the safe state a pending self-test waits and later triggers overrun
  enter_safe();
  fetches = st_fetches;
  st_control(0, 1);
  st_control(0, 1);
  st_control(0, 1);
  selftest.overrun += 2;
  repeat (5000) @(posedge clk);
  if (st_fetches != fetches) fail("self-test fetched in the safe state");
  st_check_status(1, 0, StPass, FaultNone, "safe state");
  st_check_counts("safe state");
  restore_classes();
  clear_faults();
  engine_reset("safe state");
  selftest.count(StPass);
  st_wait_runs(selftest.runs(), "pending self-test after the safe state");
  st_check_counts("pending self-test after the safe state");
  resume_rings();

  // overrun: every expiry meets a pending or busy self-test or starts one
  begin
    longint unsigned start;
    logic [31:0] overrun, pass;
    int unsigned expiries;
    int unsigned interval = 500;
    reg_write(RegStInterval, interval);
    start = cycle;
    st_control(1);
    repeat (40 * interval + interval / 2) @(posedge clk);
    st_control(0);
    expiries = int'((cycle - start) / interval);
    st_wait_idle("overrun");
    reg_read(RegStOverrun, overrun);
    reg_read(RegStPass, pass);
    $display("self-test: %0d expiries, %0d passes, %0d overruns", expiries, pass - selftest.pass,
             overrun - selftest.overrun);
    if (overrun == selftest.overrun) fail("no overrun counted");
    if (pass - selftest.pass + overrun - selftest.overrun != expiries) begin
      fail($sformatf(
           "%0d passes and %0d overruns for %0d expiries",
           pass - selftest.pass,
           overrun - selftest.overrun,
           expiries
           ));
    end
    selftest.pass = pass;
    selftest.overrun = overrun;
    st_check_counts("overrun");
  end
  for (int r = 0; r < 4; r++) submit_scene(r);
  wait_records(200_000);
  order_check = 0;
  if (order_records == 0) fail("no record write seen by the order check");
  check_rings_done();
  reg_check(RegFaultStatus, 32'h0, EverySource, "no fault left");
endtask

// self-test cost at the reference interval
task automatic test_throughput_st();
  int  jobs = 200;
  real per_job = 0.0;
  int  target = (Cfg.NumCh == 16) ? 512 : 256;
  logic [31:0] pass, mismatch, skip;
  void'($value$plusargs("JOBS=%d", jobs));
  bring_up(1, 4);
  banks = new(Cfg.NumBanks);
  selftest = new();
  consumer_run = 1;
  st_place(cases.scenes[0]);
  st_program(cases.scenes[0], 0);
  st_learn("known answer");
  reg_write(RegStInterval, 450_000);
  st_control(1);

  mem.aw_ready_percent = 60;
  mem.w_ready_percent  = 60;
  for (int j = 0; j < jobs; j++) submit_scene(j % 4);
  wait_records(100_000 + jobs * 2000);
  check_rings_done();
  if (record_cycles.size() > 8) begin
    int count = record_cycles.size() - 4;
    longint unsigned first = record_cycles[4];
    longint unsigned last = record_cycles[record_cycles.size()-1];
    real mean_index = 0.0, mean_cycle = 0.0, covariance = 0.0, variance = 0.0;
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
  end else fail($sformatf("only %0d records", record_cycles.size()));
  st_control(0);
  st_wait_idle("throughput run");
  reg_read(RegStPass, pass);
  reg_read(RegStMismatch, mismatch);
  reg_read(RegStSkip, skip);
  $display("throughput: %0d self-tests passed during the run (%0d mismatch, %0d skipped)",
           pass - selftest.pass, mismatch - selftest.mismatch, skip - selftest.skip);

  // at most 1% of the target rate
  if (per_job > real'(target) * 1.01)
    fail($sformatf("throughput %.4f cycles per record with the self-test on", per_job));
  if (pass <= selftest.pass) fail("no self-test passed during the run");
  if (mismatch != selftest.mismatch || skip != selftest.skip) fail("self-test mismatch or skip");
endtask

`HD_TB_TEST(reload)
`HD_TB_TEST(selftest)
`HD_TB_TEST(throughput_st)
