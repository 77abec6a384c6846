// random mix of the use cases, predicted job by job
localparam int unsigned DescBeats = 64 / BusBytes;
localparam logic [31:0] SourceMask = 32'((1 << NumFaultSrc) - 1);

hd_random_job random_jobs[4][int];
hd_stream_model desc_stream[4];
hd_stream_model snap_stream[4];
hd_counter_source desc_source[4];
hd_counter_source snap_source[4];
int stream_window[8];
int random_skip_limit = 16;
int ring_priority[4];

// bank content, -1 when not selectable
int bank_state[4];
bit bank_stable[4];
logic [15:0] bank_last_index[4][4];
bit bank_named[4][4];

// fault sources of the round
logic [31:0] sources_definite = '0;
logic [31:0] sources_possible = '0;
logic [31:0] sources_seen = '0;
logic [6:0] prog_expected = '0;
bit done_expected[4];

// resync raises of the round, as an upper bound on the ones the acknowledging host can see
int unsigned resync_raises = 0;
int unsigned resync_seen = 0;
int unsigned resync_held = 0;

// jobs waiting for the placement worker
hd_random_job random_queue[$];
bit random_busy = 0;
bit traffic_hold = 0;
logic [3:0] poisoned_rings = '0;

// knobs and state of random_full
bit random_full = 0;
int random_retry = 3;
logic [3:0] stopped_rings = '0;

// objects of random_full that fail a second check, by address
bit second_crc[longint unsigned];
bit second_error[longint unsigned];
int second_faults = 0;

// periodic self-test of random_full, on bank 0
bit st_active = 0;
bit st_running = 0;
int unsigned st_interval = 5000;
longint unsigned st_started = 0;
int unsigned st_expiries = 0;
int unsigned st_segments = 0;
int unsigned st_drops = 0;
int unsigned st_passes = 0;
int unsigned st_overruns = 0;
int unsigned st_total = 0;

// safety manager acknowledging every fault
bit ack_run = 0;
bit ack_busy = 0;
bit pair_watch = 0;

initial begin
  logic [31:0] data;
  forever begin
    @(posedge clk);
    if (!ack_run || !rst_n || fault_pair != FaultPairFault) continue;
    ack_busy = 1;
    reg_read(RegFaultStatus, data);
    sources_seen |= data & SourceMask;
    if (data[FsE2eResync]) resync_seen++;
    if ((data & SourceMask) != 0) reg_write(RegFaultStatus, data & SourceMask);
    ack_busy = 0;
  end
end

// every marked beat must see the pair at fault within 32 cycles
always @(posedge clk) begin
  mem.mark_queue_on <= pair_watch;
  if (!pair_watch || !rst_n) begin
    mem.mark_queue.delete();
  end else if (fault_pair == FaultPairFault) begin
    mem.mark_queue.delete();
  end else begin
    while (mem.mark_queue.size() > 0 && mem.cycle - mem.mark_queue[0] > 32) begin
      fail($sformatf(
           "fault pair still idle 32 cycles after the marked beat of cycle %0d", mem.mark_queue[0]
           ));
      void'(mem.mark_queue.pop_front());
    end
  end
end

// own alive counter period
longint unsigned own_last_strobe = 0;
logic [7:0] own_last_count = '0;
bit own_armed = 0;
int unsigned own_steps = 0;
bit own_watch = 0;

always @(posedge clk) begin
  if (!rst_n || !own_watch) begin
    own_armed <= 1'b0;
  end else if (own_alive_strobe) begin
    if (own_armed && cycle - own_last_strobe != 1000) begin
      fail($sformatf("own alive strobe after %0d cycles at period 1000", cycle - own_last_strobe));
    end
    if (own_armed && own_alive_count != own_last_count + 8'd1) begin
      fail($sformatf("own alive count %0d after %0d", own_alive_count, own_last_count));
    end
    own_armed <= 1'b1;
    own_last_strobe <= cycle;
    own_last_count <= own_alive_count;
    own_steps <= own_steps + 1;
  end else if (own_armed && cycle - own_last_strobe > 1000) begin
    fail("own alive counter stopped");
    own_armed <= 1'b0;
  end
end

// record order per ring, where only a slot answered with an error may be written again
int first_write_slot[4] = '{-1, -1, -1, -1};
int writes_due[4][int];
bit first_due[4][int];
bit random_order_check = 0;
bit random_trace = 0;
logic [15:0] traced_cons[4];

// record write trace
always @(posedge clk) begin
  if (random_trace && rst_n) begin
    if (axi_req.aw_valid && axi_rsp.aw_ready) begin
      $display("trace %0d: AW %010x id %0d", cycle, axi_req.aw.addr, axi_req.aw.id);
    end
    if (axi_rsp.b_valid && axi_req.b_ready) begin
      $display("trace %0d: B id %0d resp %0d", cycle, axi_rsp.b_id, axi_rsp.b_resp);
    end
    for (int r = 0; r < 4; r++) begin
      if (traced_cons[r] != host_cons[r])
        $display("trace %0d: ring %0d host consumer %0d", cycle, r, host_cons[r]);
      traced_cons[r] <= host_cons[r];
    end
  end
end

always @(posedge clk) begin
  if (!rst_n || !random_order_check) begin
    for (int r = 0; r < 4; r++) first_write_slot[r] = -1;
  end else if (axi_req.aw_valid && axi_rsp.aw_ready && model != null) begin
    for (int r = 0; r < 4; r++) begin
      int slot;
      int size;
      if (!model.rings[r].owns(64'(axi_req.aw.addr))) continue;
      size = 1 << model.rings[r].size_log2;
      slot = int'((64'(axi_req.aw.addr) - model.rings[r].cpl_base) / 64);
      if (first_due[r].exists(slot) && first_due[r][slot]) begin
        if (first_write_slot[r] >= 0 && slot != (first_write_slot[r] + 1) % size) begin
          fail($sformatf("ring %0d: record to slot %0d after slot %0d", r, slot, first_write_slot[r]
               ));
        end
        first_write_slot[r] = slot;
        first_due[r][slot]  = 0;
        writes_due[r][slot]--;
      end else if (writes_due[r].exists(slot) && writes_due[r][slot] > 0) begin
        writes_due[r][slot]--;
      end else begin
        fail($sformatf("ring %0d: record write to slot %0d, which has none due", r, slot));
      end
    end
  end
end

// validation rules in order
function automatic logic [7:0] validate(hd_desc_t desc, int misalign);
  int n = desc.num_ch;
  int kb = desc.num_basis;
  int k = desc.num_angles;
  int s = desc.num_sub;
  int l = desc.num_snap;
  int v = desc.num_virt;
  int cw = desc.cw_count;
  if (n < 1 || n > Cfg.NumCh || kb < 1 || kb > Cfg.NumBasis || k < 1 || k > Cfg.NumAngles ||
      l < 1 || l > Cfg.MaxSnap || v < 1 || v > Cfg.MaxVirt || s < 1 || cw < 1 ||
      cw > Cfg.BankCodewords || desc.bank >= Cfg.NumBanks) begin
    return FaultCfgRange;
  end
  if (kb > n) return FaultCfgBasis;
  if (v * l > Cfg.SlotSamples) return FaultCfgSlot;
  if (l * s > 256) return FaultCfgSmooth;
  if (s > v - n + 1) return FaultCfgSubarray;
  if (misalign % BusBytes != 0) return FaultCfgAlign;
  return FaultNone;
endfunction

function automatic int pick_max(int low, int high, int percent);
  if (high < low) return low;
  if ($urandom_range(99) < percent) return high;
  return $urandom_range(high, low);
endfunction

function automatic int min2(int a, int b);
  return a < b ? a : b;
endfunction

// shapes inside the limits
function automatic hd_desc_t random_shape(bit at_limits);
  hd_desc_t desc = '0;
  int percent = at_limits ? 60 : 10;
  int n = pick_max(1, Cfg.NumCh, percent);
  int v = pick_max(n, Cfg.MaxVirt, percent);
  int s = pick_max(1, min2(v - n + 1, 256), percent);
  int l = pick_max(1, min2(Cfg.MaxSnap, min2(Cfg.SlotSamples / v, 256 / s)), percent);
  desc.num_ch = 8'(n);
  desc.num_virt = 8'(v);
  desc.num_sub = 8'(s);
  desc.num_snap = 8'(l);
  desc.num_basis = 8'(pick_max(1, min2(n, Cfg.NumBasis), percent));
  desc.num_angles = 8'(pick_max(1, Cfg.NumAngles, percent));
  desc.cw_count = 16'(pick_max(1, Cfg.BankCodewords, at_limits ? 60 : 50));
  desc.flags = 8'($urandom_range(1) << DescFlagFbEn);
  desc.thr_frac = 16'($urandom_range(16'hC000, 16'h0800));
  return desc;
endfunction

// shapes breaking one rule
function automatic hd_desc_t broken_shape(output int misalign);
  hd_desc_t desc = random_shape($urandom_range(1));
  misalign = 0;
  case ($urandom_range(
      5
  ))
    0: begin
      desc.num_ch = 8'($urandom_range(Cfg.NumBasis - 1, 1));
      desc.num_basis = desc.num_ch + 8'd1;
    end
    1: begin
      desc.num_virt = 8'(Cfg.MaxVirt);
      desc.num_snap = 8'(Cfg.SlotSamples / Cfg.MaxVirt + $urandom_range(4, 1));
      desc.num_sub  = 8'd1;
    end
    2: begin
      desc.num_ch = 8'd1;
      desc.num_basis = 8'd1;
      desc.num_snap = 8'($urandom_range(16, 2));
      desc.num_virt = 8'(min2(Cfg.MaxVirt, Cfg.SlotSamples / desc.num_snap));
      desc.num_sub = 8'(256 / desc.num_snap + 1);
    end
    3: desc.num_sub = 8'(min2(255, desc.num_virt - desc.num_ch + 2));
    4: begin
      case ($urandom_range(
          12
      ))
        0: desc.num_ch = 8'd0;
        1: desc.num_ch = 8'(Cfg.NumCh + 1);
        2: desc.num_basis = 8'd0;
        3: desc.num_basis = 8'(Cfg.NumBasis + 1);
        4: desc.num_angles = 8'd0;
        5: desc.num_angles = 8'(Cfg.NumAngles + 1);
        6: desc.num_snap = 8'd0;
        7: desc.num_snap = 8'(Cfg.MaxSnap + 1);
        8: desc.num_virt = 8'd0;
        9: desc.num_virt = 8'(Cfg.MaxVirt + 1);
        10: desc.num_sub = 8'd0;
        11: desc.cw_count = $urandom_range(1) ? 16'd0 : 16'(Cfg.BankCodewords + 1);
        default: desc.bank = 8'($urandom_range(255, Cfg.NumBanks));
      endcase
    end
    default: misalign = 4 * $urandom_range(BusBytes / 4 - 1, 1);
  endcase
  return desc;
endfunction

function automatic int valid_bank();
  int choices[$];
  for (int b = 0; b < Cfg.NumBanks; b++)
  if (bank_stable[b] && bank_state[b] >= 0) choices.push_back(b);
  return choices[$urandom_range(choices.size()-1)];
endfunction

// a bank that stays INVALID
function automatic int invalid_bank();
  int choices[$];
  for (int b = 0; b < Cfg.NumBanks; b++)
  if (bank_stable[b] && bank_state[b] < 0) choices.push_back(b);
  if (choices.size() == 0) return Cfg.NumBanks;
  return choices[$urandom_range(choices.size()-1)];
endfunction

function automatic corrupt_e random_corruption(int percent);
  corrupt_e kinds[4] = '{CorruptCrc, CorruptId, CorruptLength, CorruptReadError};
  if ($urandom_range(99) >= percent) return CorruptNone;
  return kinds[$urandom_range(3)];
endfunction

function automatic hd_scene random_samples(int count);
  hd_scene scene = new();
  int amplitude = 1 << $urandom_range(15, 4);
  for (int i = 0; i < count; i++) begin
    logic [15:0] re = 16'($urandom_range(2 * amplitude - 1) - amplitude);
    logic [15:0] im = 16'($urandom_range(2 * amplitude - 1) - amplitude);
    scene.samples.push_back({im, re});
  end
  return scene;
endfunction

// job mix
function automatic hd_random_job make_random_job(int ring, bit plain, bit alive);
  hd_random_job job = new();
  int roll = plain ? 0 : $urandom_range(99);
  job.ring = ring;
  job.alive = alive;
  job.content = 0;
  job.misalign = 0;
  if (roll < 40) begin
    hd_scene scene = cases.scenes[$urandom_range(cases.scenes.size()-1)];
    int bank = plain ? 0 : valid_bank();
    job.desc = scene_desc(scene);
    job.desc.bank = 8'(bank);
    job.scene = scene;
    job.content = bank_state[bank];
  end else if (roll < 90) begin
    if (roll < 75) job.desc = random_shape(0);
    else if (roll < 82) job.desc = random_shape(1);
    else job.desc = broken_shape(job.misalign);
    if (job.desc.bank < Cfg.NumBanks) job.desc.bank = 8'(valid_bank());
  end else begin
    job.desc = random_shape(0);
    job.desc.bank = 8'(invalid_bank());
  end
  job.config_fault = validate(job.desc, job.misalign);
  job.desc_kind = plain ? CorruptNone : random_corruption(8);
  job.snap_kind = plain ? CorruptNone : random_corruption(8);
  job.desc_counter = desc_source[ring].pick(stream_window[StreamDesc0+ring], plain);
  job.snap_counter = snap_source[ring].pick(stream_window[StreamSnap0+ring], plain);
  job.write_errors = (!plain && random_retry > 0 && $urandom_range(99) < 6) ?
      $urandom_range(random_retry, 1) : 0;
  return job;
endfunction

// a read error is answered once, so a later read finds the object clean
function automatic corrupt_e live_kind(corrupt_e kind, longint unsigned error_addr);
  if (kind == CorruptReadError && !mem.read_error.exists(error_addr)) return CorruptNone;
  return kind;
endfunction

function automatic int fault_source(int code);
  case (code)
    1: return FsE2eCrc;
    2: return FsE2eCounter;
    3: return FsE2eId;
    4: return FsE2eLength;
    default: return FsAxiRead;
  endcase
endfunction

function automatic void note_source(int source, bit definite);
  sources_possible |= 32'(1 << source);
  if (definite) sources_definite |= 32'(1 << source);
endfunction

// A counter fault is signalled from the header beat, also on an object that fails another check,
// unless that header beat itself returned an AXI error.
function automatic bit counter_signalled(hd_stream_model stream, logic [15:0] counter,
                                         corrupt_e kind, longint unsigned error_addr,
                                         longint unsigned object_addr);
  int skip = stream.skip;
  logic [15:0] distance = counter - stream.reference;
  if (kind == CorruptReadError && error_addr == object_addr) return 0;
  if (!stream.valid) return 0;
  if (stream.pending > 0) skip = min2(skip + stream.pending, stream.skip_limit);
  return distance == 16'd0 || int'(distance) > stream.window + skip;
endfunction

int hidden_counter_faults = 0;

function automatic void note_stream(hd_stream_model stream, int code, bit counter_fails);
  if (code != 0) note_source(fault_source(code), 1);
  if (counter_fails) note_source(FsE2eCounter, 1);
  if (counter_fails && code != 2) hidden_counter_faults++;
  // a count already at the limit raises nothing again
  if (stream.resync) begin
    note_source(FsE2eResync, 1);
    resync_raises++;
  end
  if (stream.resync_maybe) resync_held++;
  stream.resync = 0;
  stream.resync_maybe = 0;
endfunction

// marked beats
function automatic void mark_object(longint unsigned addr, int beats, int code);
  for (int b = 0; b < beats; b++) mem.marked_beats.delete(addr + longint'(b * BusBytes));
  if (code == 1) mem.mark_beat(addr + longint'((beats - 1) * BusBytes));
  else if (code >= 2 && code <= 4) mem.mark_beat(addr);
endfunction

// A second fault on an object of random_full: a CRC error behind a bad data ID or length, or an
// AXI error on any beat of an object that fails its CRC, data ID or length.
function automatic void add_second_fault(corrupt_e kind, longint unsigned addr, int size,
                                         longint unsigned error_addr);
  second_crc.delete(addr);
  second_error.delete(addr);
  if (!random_full || kind == CorruptNone || kind == CorruptReadError) return;
  if (kind != CorruptCrc && $urandom_range(2) == 0) begin
    second_crc[addr] = 1;
    second_faults++;
    mem.flip_byte(addr + longint'(size - 1), 8'h01);
  end
  if ($urandom_range(3) == 0) begin
    second_error[addr] = 1;
    second_faults++;
    mem.set_read_error(error_addr, $urandom_range(1) ? AxiRespSlvErr : AxiRespDecErr);
  end
endfunction

// the check that names the fault, in the order AXI error, CRC, data ID, length, counter
function automatic corrupt_e first_fault(corrupt_e kind, longint unsigned addr,
                                         longint unsigned error_addr);
  if (second_error.exists(addr) && mem.read_error.exists(error_addr)) return CorruptReadError;
  if (kind != CorruptReadError && second_crc.exists(addr)) return CorruptCrc;
  return kind;
endfunction

// a data ID or length fault behind a CRC error, or behind an AXI error after the header beat
function automatic void note_header_fault(corrupt_e kind, corrupt_e first, longint unsigned addr,
                                          longint unsigned error_addr);
  if (first == kind || (first == CorruptReadError && error_addr == addr)) return;
  if (kind != CorruptId && kind != CorruptLength) return;
  note_source(kind == CorruptId ? FsE2eId : FsE2eLength, 1);
  mem.mark_beat(addr);
endfunction

// fault prediction
function automatic void predict_job(hd_random_job job);
  hd_expect expect_job = model.rings[job.ring].expected[int'(job.index)];
  bit counter_fails;
  bit counter_fault;
  int code;
  logic [7:0] fault = FaultNone;
  bit bank_invalid = job.desc.bank < Cfg.NumBanks && bank_state[job.desc.bank] < 0;
  corrupt_e kind = live_kind(job.desc_kind, job.desc_error_addr);
  corrupt_e first = first_fault(kind, job.desc_addr, job.desc_error_addr);

  counter_fault = counter_signalled(desc_stream[job.ring], job.desc_counter, first,
                                    job.desc_error_addr, job.desc_addr);
  if (random_trace) begin
    $display(
        "trace %0d: ring %0d index %0d descriptor counter %0d, reference %0d valid %0d skip %0d",
        cycle, job.ring, job.index, job.desc_counter, desc_stream[job.ring].reference,
        desc_stream[job.ring].valid, desc_stream[job.ring].skip);
  end
  code = desc_stream[job.ring].check(job.desc_counter, first, counter_fails);
  note_stream(desc_stream[job.ring], code, counter_fault);
  mark_object(job.desc_addr, job.desc_beats, code);
  if (counter_fault) mem.mark_beat(job.desc_addr);
  note_header_fault(kind, first, job.desc_addr, job.desc_error_addr);
  if (code != 0) fault = {4'h1, 4'(code)};
  else if (job.alive) fault = FaultAlive;
  else if (job.config_fault != FaultNone) fault = job.config_fault;
  else if (bank_invalid) fault = FaultBankInvalid;
  if (fault[7:4] == 4'h3) note_source(FsCfgReject, 1);

  if (fault != FaultNone) begin
    snap_stream[job.ring].pending++;
    mark_object(job.snap_addr, job.snap_beats, 0);
  end else begin
    kind = live_kind(job.snap_kind, job.snap_error_addr);
    first = first_fault(kind, job.snap_addr, job.snap_error_addr);
    counter_fault = counter_signalled(snap_stream[job.ring], job.snap_counter, first,
                                      job.snap_error_addr, job.snap_addr);
    code = snap_stream[job.ring].check(job.snap_counter, first, counter_fails);
    note_stream(snap_stream[job.ring], code, counter_fault);
    mark_object(job.snap_addr, job.snap_beats, code);
    if (counter_fault) mem.mark_beat(job.snap_addr);
    note_header_fault(kind, first, job.snap_addr, job.snap_error_addr);
    if (code != 0) fault = {4'h2, 4'(code)};
  end

  job.fault = fault;
  expect_job.fault = fault;
  expect_job.scene = null;
  expect_job.num_basis = 0;
  if (fault == FaultNone) begin
    if (job.scene != null)
      expect_job.scene = (job.content == 1) ? mirror_scene(job.scene) : job.scene;
    expect_job.num_basis  = job.desc.num_basis;
    expect_job.num_angles = job.desc.num_angles;
    expect_job.cw_count   = job.desc.cw_count;
  end
  if (mem.write_errors.exists(
          cpl_base(job.ring) + 64 * longint'(job.index % (1 << ring_size_log2[job.ring]))
      ) && mem.write_errors[cpl_base(
          job.ring
      )+64*longint'(job.index%(1<<ring_size_log2[job.ring]))] > 0) begin
    note_source(FsAxiWrite, 1);
  end
endfunction

// job placement
task automatic random_place(hd_random_job job);
  int ring = job.ring;
  logic [15:0] index = desc_prod[ring];
  longint unsigned slot_addr = desc_base(ring) + 64 * longint'(index % (1 << ring_size_log2[ring]));
  longint unsigned record_addr = cpl_base(
      ring
  ) + 64 * longint'(index % (1 << ring_size_log2[ring]));
  longint unsigned block_addr = snap_addr(ring, index);
  hd_scene samples = job.scene;
  hd_expect expect_job = new();
  bytes_t payload, object;
  int mark_offset;

  while (16'(index - host_cons[ring]) >= 16'(1 << ring_size_log2[ring])) @(posedge clk);

  job.index = index;
  job.desc.tag = {8'(ring), 8'hA5, index};
  job.desc.snap_addr_lo = 32'(block_addr) + 32'(job.misalign);
  job.desc.snap_addr_hi = 32'(block_addr >> 32);
  job.desc_addr = slot_addr;
  job.snap_addr = block_addr;
  job.desc_beats = DescBeats;

  // snapshot block
  if (samples == null) begin
    samples = random_samples(min2(int'(job.desc.num_virt) * int'(job.desc.num_snap), 1024));
  end
  payload = scene_payload(samples, job.desc.num_virt, job.desc.num_snap);
  object = build_object(
      stream_id(
          StreamSnap0 + ring
      ),
      job.snap_counter,
      payload,
      job.snap_kind == CorruptReadError ? CorruptNone : job.snap_kind,
      mark_offset
  );
  job.snap_beats = (object.size() + BusBytes - 1) / BusBytes;
  for (int b = 0; b < job.snap_beats; b++)
    mem.read_error.delete(block_addr + longint'(b * BusBytes));
  mem.write_bytes(block_addr, object);
  job.snap_error_addr = block_addr + longint'($urandom_range(job.snap_beats - 1) * BusBytes);
  if (job.snap_kind == CorruptReadError) begin
    mem.set_read_error(job.snap_error_addr, $urandom_range(1) ? AxiRespSlvErr : AxiRespDecErr);
  end
  add_second_fault(job.snap_kind, block_addr, object.size(), job.snap_error_addr);

  // descriptor
  payload.delete();
  for (int b = 0; b < 48; b++) payload.push_back(job.desc[8*b+:8]);
  object = build_object(
      stream_id(
          StreamDesc0 + ring
      ),
      job.desc_counter,
      payload,
      job.desc_kind == CorruptReadError ? CorruptNone : job.desc_kind,
      mark_offset
  );
  for (int b = 0; b < DescBeats; b++) mem.read_error.delete(slot_addr + longint'(b * BusBytes));
  mem.write_bytes(slot_addr, object);
  job.desc_error_addr = slot_addr + longint'($urandom_range(DescBeats - 1) * BusBytes);
  if (job.desc_kind == CorruptReadError) begin
    mem.set_read_error(job.desc_error_addr, $urandom_range(1) ? AxiRespSlvErr : AxiRespDecErr);
  end
  add_second_fault(job.desc_kind, slot_addr, object.size(), job.desc_error_addr);

  // record slot
  mem.write_errors.delete(record_addr);
  if (job.write_errors > 0) mem.write_errors[record_addr] = job.write_errors;
  if (random_full)
    mem.write_error_resp[record_addr] = $urandom_range(1) ? AxiRespSlvErr : AxiRespDecErr;
  writes_due[ring][int'(index%(1<<ring_size_log2[ring]))] = 1 + job.write_errors;
  first_due[ring][int'(index%(1<<ring_size_log2[ring]))]  = 1;
  if (random_trace) begin
    $display("trace %0d: ring %0d index %0d record %010x errors %0d", cycle, ring, index,
             record_addr, job.write_errors);
  end

  expect_job.ring  = ring;
  expect_job.index = index;
  expect_job.tag   = job.desc.tag;
  model.expect_job(expect_job);
  random_jobs[ring][int'(index)] = job;
  predict_job(job);
  if (job.fault == FaultNone && job.scene != null) begin
    bank_job_t entry;
    entry.ring = ring;
    entry.index = int'(index);
    entry.scene_id = job.scene.id;
    entry.content = job.content;
    bank_jobs.push_back(entry);
  end
  if (job.desc.bank < 4 && job.config_fault == FaultNone) begin
    bank_named[ring][job.desc.bank] = 1;
    bank_last_index[ring][job.desc.bank] = index;
  end
  done_expected[ring] = 1;
  desc_prod[ring]++;
  submitted++;
  reg_write(ring_reg(ring, OffDescProd), 32'(desc_prod[ring]));
endtask

// one worker places every job, which keeps the generated model small
initial begin
  forever begin
    wait (random_queue.size() > 0);
    random_busy = 1;
    random_place(random_queue.pop_front());
    random_busy = 0;
  end
end

task automatic place_random(hd_random_job job);
  random_queue.push_back(job);
  wait (random_queue.size() == 0 && !random_busy);
endtask

task automatic wait_placement_idle();
  wait (random_queue.size() == 0 && !random_busy);
endtask

function automatic int free_ring();
  int choices[$];
  for (int r = 0; r < 4; r++) if (!poisoned_rings[r] && !stopped_rings[r]) choices.push_back(r);
  return choices[$urandom_range(choices.size()-1)];
endfunction

// host traffic of one round
int traffic_jobs_left = 0;
int traffic_gap = 200;

task automatic random_traffic();
  while (traffic_jobs_left > 0) begin
    wait (!traffic_hold);
    place_random(make_random_job(free_ring(), 0, 0));
    traffic_jobs_left--;
    repeat ($urandom_range(traffic_gap)) @(posedge clk);
  end
endtask

// stream and ring setup
task automatic program_streams();
  setup_streams();
  for (int s = 0; s < 8; s++)
    reg_write(stream_reg(s, OffStreamCtrl), 32'h100 | 32'(stream_window[s]));
  reg_write(RegSkipLimit, 32'(random_skip_limit));
endtask

task automatic set_ring_priority(int ring, int priority_level);
  ring_priority[ring] = priority_level;
  reg_write(ring_reg(ring, OffRingCtrl), 32'(priority_level << 4) | 32'h1);
endtask

// recovery scan
task automatic random_recover_ring(int ring);
  hd_ring_model state = model.rings[ring];
  logic [15:0] index = host_cons[ring];
  logic [15:0] counter = 16'(state.first_counter + (index - state.first_index));
  int redone = 0;
  forever begin
    longint unsigned addr = cpl_base(ring) + 64 * longint'(index % (1 << ring_size_log2[ring]));
    bytes_t record = mem.read_bytes(addr, 64);
    bytes_t zeroed = record;
    logic [31:0] crc = get_le(record, 12, 4);
    put_le(zeroed, 12, 32'h0, 4);
    if (index == desc_prod[ring]) break;
    if (crc32(zeroed) != crc || 16'(get_le(record, 4, 2)) != counter) break;
    if (get_le(record, 0, 4) != record_id(ring) || 16'(get_le(record, 20, 2)) != index) break;
    index++;
    counter++;
  end

  desc_stream[ring].clear();
  snap_stream[ring].clear();
  for (logic [15:0] i = index; i != desc_prod[ring]; i++) begin
    hd_random_job job = random_jobs[ring][int'(i)];
    logic [7:0] earlier = job.fault;
    job.alive = 0;
    // a job that runs again reads the bank as it is loaded now
    if (job.desc.bank < Cfg.NumBanks && bank_state[job.desc.bank] >= 0 &&
        job.content != bank_state[job.desc.bank]) begin
      job.content = bank_state[job.desc.bank];
      foreach (bank_jobs[j]) begin
        if (bank_jobs[j].ring == ring && bank_jobs[j].index == int'(i))
          bank_jobs[j].content = job.content;
      end
    end
    predict_job(job);
    done_expected[ring] = 1;
    begin
      int slot = int'(i % (1 << ring_size_log2[ring]));
      longint unsigned addr = cpl_base(ring) + 64 * longint'(slot);
      writes_due[ring][slot] = 1 + (mem.write_errors.exists(addr) ? mem.write_errors[addr] : 0);
      first_due[ring][slot]  = 1;
    end
    if (state.accepted.exists(int'(i))) begin
      // a record already written is written again, and must be the same unless the verdict moved
      if (state.accepted[int'(i)][22] == job.fault) state.redo[int'(i)] = 1;
      else state.accepted.delete(int'(i));
      redone++;
    end
    if (job.fault != earlier) begin
      $display("ring %0d index %0d: fault %02x before the reset, %02x after", ring, i, earlier,
               job.fault);
    end
  end
  $display("ring %0d resumes at index %0d, counter %0d, %0d jobs again, %0d records rewritten",
           ring, index, counter, 16'(desc_prod[ring] - index), redone);

  reg_write(ring_reg(ring, OffRingCtrl), 32'h0);
  reg_write(ring_reg(ring, OffDescCons), 32'(index));
  reg_write(ring_reg(ring, OffRecCounter), 32'(counter));
  reg_write(ring_reg(ring, OffCplHostCons), 32'(index));
  host_cons[ring] = index;
  reg_write(stream_reg(StreamDesc0 + ring, OffStreamCtrl),
            32'h8000_0100 | 32'(stream_window[StreamDesc0+ring]));
  reg_write(stream_reg(StreamSnap0 + ring, OffStreamCtrl),
            32'h8000_0100 | 32'(stream_window[StreamSnap0+ring]));
  reg_write(ring_reg(ring, OffDescProd), 32'(desc_prod[ring]));
endtask

task automatic random_recover(bit full_reset);
  if (full_reset) begin
    reg_check(RegId, IdValue, '1, "ID in the first cycle after rst_ni");
    reg_check(RegFaultStatus, 32'h0, SourceMask, "FAULT_STATUS after rst_ni");
    program_streams();
    bank_state[0] = -1;
    load_codebook(0);
    bank_state[0] = 0;
    if (bank_state[1] >= 0) load_codebook(1, 1'b1, CorruptNone, bank_state[1] == 1);
    for (int r = 0; r < 4; r++) program_ring(r);
    if (random_full) st_setup();
  end
  if (random_full) reg_write(RegRetry, 32'(random_retry));
  // sources from here on come from the jobs that run again and from later ones
  sources_possible |= sources_definite;
  sources_definite = '0;
  for (int r = 0; r < 4; r++) random_recover_ring(r);
  pair_watch = 1;
  random_order_check = 1;
  for (int r = 0; r < 4; r++) set_ring_priority(r, ring_priority[r]);
  reg_write(RegIrqEnable, 32'h10F);
  reg_write(RegCtrl, 32'h1);
  consumer_run = 1;
endtask

// events under traffic
task automatic hold_traffic();
  traffic_hold = 1;
  wait_placement_idle();
endtask

// half the resets come after record k met SLVERR and record k + 1 landed, before the retry of k
task automatic hold_record_retry();
  int ring = free_ring();
  hd_random_job first = make_random_job(ring, 0, 0);
  hd_random_job second = make_random_job(ring, 0, 0);
  longint unsigned start = cycle;
  int b_delay = mem.b_delay_max;
  if ($urandom_range(1)) return;
  first.write_errors = random_retry;
  second.write_errors = 0;
  mem.b_delay_max = 300;
  place_random(first);
  place_random(second);
  while (cycle - start < 100_000) begin
    if (model.rings[ring].accepted.exists(int'(second.index))) break;
    @(posedge clk);
  end
  mem.b_delay_max = b_delay;
  if (model.rings[ring].accepted.exists(int'(first.index))) begin
    $display("random: record %0d of ring %0d landed before the reset", first.index, ring);
  end else begin
    $display("random: record %0d of ring %0d held by its retries at the reset", first.index, ring);
  end
endtask

task automatic engine_reset_event();
  hold_traffic();
  hold_record_retry();
  consumer_run = 0;
  pair_watch = 0;
  random_order_check = 0;
  $display("random: engine reset at %0t with %0d reads outstanding", $time, mem.reads_outstanding);
  reg_write(RegCtrl, 32'h3);
  access_after_service();
  reg_check(RegStatus, 32'h1, 32'h7, "STATUS after the engine reset");
  reg_check(RegProgError, 32'(prog_expected), 32'h7F, "PROG_ERROR kept by the engine reset");
  // a busy self-test is dropped by the clear
  if (st_running) st_drops++;
  random_recover(0);
  traffic_hold = 0;
endtask

task automatic rst_event();
  hold_traffic();
  hold_record_retry();
  consumer_run = 0;
  pair_watch = 0;
  random_order_check = 0;
  $display("random: rst_ni at %0t with %0d reads outstanding", $time, mem.reads_outstanding);
  // a pending or busy self-test is lost with the counts
  if (st_running) st_drops++;
  st_stop(0);
  reset_block(3);
  prog_expected = '0;
  for (int r = 0; r < 4; r++) done_expected[r] = 0;
  random_recover(1);
  st_start();
  traffic_hold = 0;
endtask

// bank 1 reload
task automatic reload_event();
  corrupt_e kinds[5] = '{CorruptNone, CorruptCrc, CorruptId, CorruptLength, CorruptReadError};
  corrupt_e kind = ($urandom_range(2) == 0) ? kinds[$urandom_range(4, 1)] : CorruptNone;
  bit mirrored = $urandom_range(1);
  bank_stable[1] = 0;
  wait_placement_idle();
  for (int r = 0; r < 4; r++) if (bank_named[r][1]) wait_admitted(r, bank_last_index[r][1]);
  for (int r = 0; r < 4; r++) bank_named[r][1] = 0;
  $display("random: bank 1 load %s, %s codewords", kind.name(), mirrored ? "reversed" : "plain");
  bank_state[1] = -1;
  if (kind == CorruptReadError) start_codebook_read_error(1, mirrored);
  else start_codebook(1, kind, mirrored);
  if ($urandom_range(1)) begin
    reg_write(RegCbCmd, 32'h8000_0001, 1'b1);
    prog_expected[4] = 1'b1;
    note_source(FsProgError, 1);
  end
  finish_codebook(1, kind == CorruptNone);
  if (kind == CorruptNone) begin
    bank_state[1] = mirrored ? 1 : 0;
  end else begin
    note_source(FsCbLoad, 1);
    note_source(load_source(kind), 1);
  end
  bank_stable[1] = 1;
endtask

// alive fault with ring poisoning
task automatic alive_event();
  int source = $urandom_range(3);
  int kind = $urandom_range(3);
  logic [3:0] rings = 4'(1 << $urandom_range(3));
  int win_min = $urandom_range(40, 20);
  int win_max = win_min + $urandom_range(120, 40);
  logic [7:0] value = 8'($urandom);
  logic [31:0] data;
  int poisoned = 0;
  if ($urandom_range(1)) rings |= 4'(1 << $urandom_range(3));
  if (rings == 4'hF) rings = 4'h5;
  poisoned_rings = rings;
  wait_placement_idle();
  for (int r = 0; r < 4; r++) begin
    if (rings[r] && random_jobs[r].exists(int'(desc_prod[r] - 16'd1))) begin
      wait_admitted(r, desc_prod[r] - 16'd1);
    end
  end
  $display("random: alive source %0d fault %0d poisons rings %b", source, kind, rings);
  reg_write(RegPoisonRings, 32'(rings) << (4 * source));
  reg_write(alive_reg(source, OffAliveWinMin), 32'(win_min));
  reg_write(alive_reg(source, OffAliveWinMax), 32'(win_max));
  reg_write(alive_reg(source, OffAliveCtrl), 32'h0101);

  // strobes up to the window maximum
  alive_pulse(source, value, 2);
  for (int i = 0; i < 3; i++) begin
    value++;
    alive_pulse(source, value, (i == 1) ? win_max : $urandom_range(win_max, win_min));
  end
  case (kind)
    0: alive_pulse(source, value, $urandom_range(win_max, win_min));
    1: alive_pulse(source, value + 8'd2, $urandom_range(win_max, win_min));
    2: alive_pulse(source, value + 8'd1, $urandom_range(win_min - 1, 1));
    default: repeat (win_max + 2) @(posedge clk);
  endcase
  mem.mark_queue.push_back(mem.cycle);
  reg_poll(alive_reg(source, OffAliveStatus), 32'hF, 32'(1 << kind), 1000, "alive fault");
  reg_write(alive_reg(source, OffAliveCtrl), 32'h0100);
  note_source(FsAliveStall + kind, 1);

  // jobs on the poisoned rings
  for (int r = 0; r < 4; r++) begin
    if (!rings[r]) continue;
    for (int j = $urandom_range(3, 1); j > 0; j--) begin
      place_random(make_random_job(r, 0, 1));
      poisoned++;
    end
    wait_admitted(r, desc_prod[r] - 16'd1);
  end
  reg_check(alive_reg(source, OffAliveStatus), 32'(1 << kind), 32'hF, "alive status held");
  reg_write(alive_reg(source, OffAliveStatus), 32'hF);
  reg_write(RegPoisonRings, 32'h0);
  poisoned_rings = '0;
  $display("random: %0d jobs placed on poisoned rings", poisoned);
endtask

// refused writes
task automatic refused_event();
  int ring = free_ring();
  logic [31:0] data;
  case ($urandom_range(
      3
  ))
    0: begin
      reg_read(ring_reg(ring, OffRingSize), data);
      reg_write(ring_reg(ring, OffRingSize), 32'(($urandom_range(14) + 1)), 1'b1);
      reg_check(ring_reg(ring, OffRingSize), data, 32'hF, "RING_SIZE after a refused write");
    end
    1: reg_write(ring_reg(ring, OffDescCons), $urandom, 1'b1);
    2: reg_write(ring_reg(ring, OffRecCounter), $urandom, 1'b1);
    default: begin
      // a calibration write to the set of a job admitted a few cycles ago
      hd_random_job job = make_random_job(ring, 1, 0);
      place_random(job);
      if (job.fault != FaultNone) return;
      wait_admitted(ring, job.index);
      reg_write(RegCalBase + 12'(4 * $urandom_range(Cfg.MaxVirt - 1)), 32'h0000_3000, 1'b1);
      mem.mark_queue.push_back(mem.cycle);
      prog_expected[6] = 1'b1;
      note_source(FsProgError, 1);
      reg_write(RegCalBase + RegCalSetStride, 32'h0000_4000);
      reg_check(RegCalBase, 32'h0000_4000, '1, "calibration after a refused write");
      return;
    end
  endcase
  mem.mark_queue.push_back(mem.cycle);
  prog_expected[ring] = 1'b1;
  note_source(FsProgError, 1);
endtask

task automatic priority_event();
  for (int r = 0; r < 4; r++) set_ring_priority(r, $urandom_range(7));
endtask

// ring pause and credit change
task automatic pause_event();
  int ring = free_ring();
  $display("random: ring %0d paused", ring);
  reg_write(ring_reg(ring, OffRingCtrl), 32'(ring_priority[ring] << 4));
  reg_write(RegCredit, (32'($urandom_range(64)) << 16) | 32'($urandom_range(6, 1)));
  if ($urandom_range(1)) begin
    reg_poll(ring_reg(ring, OffRingStatus), 32'h7, 32'h4, 100_000, "paused ring idle");
  end else begin
    repeat ($urandom_range(3000)) @(posedge clk);
  end
  set_ring_priority(ring, ring_priority[ring]);
endtask

// round end checks
task automatic random_wait_records(int unsigned limit);
  longint unsigned start = cycle;
  forever begin
    int missing = 0;
    for (int r = 0; r < 4; r++) begin
      missing += model.rings[r].expected.size() - model.rings[r].accepted.size();
      missing += model.rings[r].redo.size();
    end
    if (missing == 0) break;
    if (cycle - start > limit) begin
      fail($sformatf("%0d records missing after %0d cycles", missing, limit));
      for (int r = 0; r < 4; r++) begin
        foreach (model.rings[r].expected[i]) begin
          if (!model.rings[r].accepted.exists(i) || model.rings[r].redo.exists(i))
            $display(
                "  ring %0d index %0d fault %02x missing", r, i, model.rings[r].expected[i].fault
            );
        end
      end
      break;
    end
    repeat (64) @(posedge clk);
  end
endtask

task automatic random_checkpoint(int round);
  string what = $sformatf("round %0d", round);
  logic [31:0] data;
  logic [31:0] bank_expected = '0;
  longint unsigned start;

  st_stop();
  st_round_check(what);
  random_wait_records(400_000);
  start = cycle;
  while (!bus_quiet(1'b1) && cycle - start < 20_000) @(posedge clk);
  for (int r = 0; r < 4; r++) begin
    reg_poll(ring_reg(r, OffCplProd), 32'hFFFF, 32'(desc_prod[r]), 20_000, {what, ": CPL_PROD"});
  end
  ack_run = 0;
  wait (!ack_busy);
  repeat (20) @(posedge clk);

  // sticky status
  reg_read(RegFaultStatus, data);
  sources_seen |= data & SourceMask;
  if (data[FsE2eResync]) resync_seen++;
  if (resync_seen > resync_raises) begin
    fail($sformatf(
         "%s: resync source seen %0d times, %0d raises due", what, resync_seen, resync_raises));
  end
  if ((sources_definite & ~sources_seen) != 0 || (sources_seen & ~sources_possible) != 0) begin
    fail($sformatf(
         "%s: fault sources %06x, expected %06x and at most %06x",
         what,
         sources_seen,
         sources_definite,
         sources_possible
         ));
  end
  reg_check(RegProgError, 32'(prog_expected), 32'h7F, {what, ": PROG_ERROR"});
  $display("random: %s sources %06x, required %06x, allowed %06x, PROG_ERROR %02x", what,
           sources_seen, sources_definite, sources_possible, prog_expected);
  $display("random: %s resync raises %0d due, %0d seen, %0d failures at the limit", what,
           resync_raises, resync_seen, resync_held);
  reg_read(RegIrqStatus, data);
  if (irq_error !== data[8] || irq_done !== (data[3:0] != 0)) begin
    fail($sformatf("%s: interrupts %b %b with IRQ_STATUS %03x", what, irq_done, irq_error, data));
  end
  if (sources_definite != 0 && !data[8]) fail($sformatf("%s: IRQ_STATUS.error clear", what));
  if (sources_possible == 0 && data[8]) fail($sformatf("%s: IRQ_STATUS.error set", what));
  for (int r = 0; r < 4; r++) begin
    if (done_expected[r] && !data[r]) fail($sformatf("%s: done status of ring %0d clear", what, r));
  end

  // block, banks, rings and streams at rest
  reg_check(RegStatus, 32'h9, 32'hF, {what, ": STATUS"});
  reg_check(RegSafeStatus, 32'h0, 32'h3, {what, ": SAFE_STATUS"});
  reg_check(RegEccCorr, 32'h0, '1, {what, ": ECC_CORR"});
  reg_check(RegEccUncorr, 32'h0, '1, {what, ": ECC_UNCORR"});
  for (int a = 0; a < 4; a++)
    reg_check(alive_reg(a, OffAliveStatus), 32'h0, 32'hF, {what, ": ALIVE_STATUS"});
  for (int b = 0; b < Cfg.NumBanks; b++) if (bank_state[b] >= 0) bank_expected |= 32'(2 << (2 * b));
  reg_check(RegBankStatus, bank_expected, '1, {what, ": BANK_STATUS"});
  for (int r = 0; r < 4; r++) begin
    reg_check(ring_reg(r, OffDescCons), 32'(desc_prod[r]), 32'hFFFF, {what, ": DESC_CONS"});
    reg_check(ring_reg(r, OffRingStatus), 32'h5, 32'hF7, {what, ": RING_STATUS"});
    model.check_complete(r);
    foreach (model.rings[r].redo[i]) fail($sformatf("ring %0d index %0d: not rewritten", r, i));
    for (int s = 0; s < 2; s++) begin
      hd_stream_model stream = (s == 0) ? desc_stream[r] : snap_stream[r];
      int number = (s == 0) ? StreamDesc0 + r : StreamSnap0 + r;
      logic [31:0] mask = 32'h1FF_FFFF;
      logic [31:0] expected = {7'h0, stream.valid, 8'(stream.skip), stream.reference};
      if (!stream.valid) mask = 32'h100_0000;
      reg_check(stream_reg(number, OffStreamStatus), expected, mask, $sformatf(
                "%s: stream %0d STATUS", what, number));
    end
  end
  check_bank_jobs(1);

  // clear for the next round
  reg_write(RegFaultStatus, SourceMask);
  reg_write(RegProgError, 32'h7F);
  reg_write(RegIrqStatus, 32'h10F);
  repeat (8) @(posedge clk);
  if (fault_pair != FaultPairIdle) fail($sformatf("%s: fault pair not idle after clearing", what));
  sources_definite = '0;
  sources_possible = '0;
  sources_seen = '0;
  resync_raises = 0;
  resync_seen = 0;
  resync_held = 0;
  prog_expected = '0;
  for (int r = 0; r < 4; r++) done_expected[r] = 0;
  ack_run = 1;
endtask

// self-test timer, with the expiries of each span counted from the host's writes
task automatic st_setup();
  st_program(cases.scenes[0], 0);
  reg_write(RegStExpSig, selftest.signature);
  reg_write(RegStInterval, st_interval);
endtask

task automatic st_start();
  if (!st_active || st_running) return;
  reg_write(RegStCtrl, 32'h1);
  st_started = cycle;
  st_running = 1;
endtask

task automatic st_stop(bit wait_idle = 1);
  logic [31:0] pass, mismatch, skip, overrun;
  if (!st_running) return;
  reg_write(RegStCtrl, 32'h0);
  st_running = 0;
  st_expiries += int'((cycle - st_started) / st_interval);
  st_segments++;
  if (wait_idle) reg_poll(RegStStatus, 32'h3, 32'h0, 100_000, "self-test idle");
  reg_read(RegStPass, pass);
  reg_read(RegStMismatch, mismatch);
  reg_read(RegStSkip, skip);
  reg_read(RegStOverrun, overrun);
  if (mismatch != 0 || skip != 0) begin
    fail($sformatf("self-test under traffic: %0d mismatches and %0d skips", mismatch, skip));
  end
  if (pass != 0) reg_check(RegStLastSig, selftest.signature, '1, "ST_LAST_SIG under traffic");
  st_passes += pass;
  st_overruns += overrun;
  reg_write(RegStPass, 32'h0);
  reg_write(RegStMismatch, 32'h0);
  reg_write(RegStSkip, 32'h0);
  reg_write(RegStOverrun, 32'h0);
endtask

// Every expiry ends as a pass or an overrun. Each span may gain or lose one at its ends, and a
// reset may drop the self-test in flight.
task automatic st_round_check(string what);
  int low, high;
  if (!st_active) return;
  low  = int'(st_expiries) - int'(st_segments) - int'(st_drops);
  high = int'(st_expiries + st_segments);
  $display("random: %s self-test %0d passes, %0d overruns for %0d expiries in %0d spans", what,
           st_passes, st_overruns, st_expiries, st_segments);
  if (int'(st_passes + st_overruns) < low || int'(st_passes + st_overruns) > high) begin
    fail($sformatf(
         "%s: %0d self-test passes and %0d overruns for %0d expiries",
         what,
         st_passes,
         st_overruns,
         st_expiries
         ));
  end
  if (st_expiries >= 3 && st_passes == 0) fail($sformatf("%s: no self-test passed", what));
  st_total += st_passes;
  st_expiries = 0;
  st_segments = 0;
  st_drops = 0;
  st_passes = 0;
  st_overruns = 0;
endtask

// every placed job has its record, the bus is quiet and no self-test runs
task automatic random_settle();
  longint unsigned start;
  hold_traffic();
  random_wait_records(400_000);
  start = cycle;
  while (!bus_quiet(1'b1) && cycle - start < 20_000) @(posedge clk);
  st_stop();
endtask

function automatic void set_fault(hd_random_job job, logic [7:0] fault);
  hd_expect expect_job = model.rings[job.ring].expected[int'(job.index)];
  job.fault = fault;
  expect_job.fault = fault;
  expect_job.scene = null;
  expect_job.num_basis = 0;
endfunction

// A single flip in the first word of one codeword, read by the jobs of a stretch of traffic and
// by the self-test. A job poisoned before the match engine reads no codeword, so only the jobs
// that run and the self-tests that pass are counted. One more job on the bank is given a snapshot
// CRC fault to show that.
task automatic ecc_single_event();
  int banks_loaded[$];
  int bank;
  int codeword;
  int address;
  int index;
  int expected = 0;
  int unsigned passes;
  logic [15:0] first[4];
  logic [31:0] corrected;
  hd_random_job job;

  for (int b = 0; b < 2; b++) if (bank_stable[b] && bank_state[b] >= 0) banks_loaded.push_back(b);
  if (banks_loaded.size() == 0) return;
  bank = banks_loaded[$urandom_range(banks_loaded.size()-1)];
  codeword = ($urandom_range(1)) ? $urandom_range(7) : $urandom_range(Cfg.BankCodewords - 1);
  address = codeword * WordsPerCodeword;
  index = ($urandom_range(3) == 0) ? WordDataBits + $urandom_range(7 * Cfg.MatchElems - 1) :
      $urandom_range(WordDataBits - 1);
  random_settle();
  $display("random: single flip of bit %0d in bank %0d word %0d", index, bank, address);
  check_layout(bank, address, bank_state[bank] == 1);
  flip_checked(bank, address, index);
  for (int r = 0; r < 4; r++) first[r] = desc_prod[r];
  passes = st_passes;
  st_start();
  traffic_hold = 0;

  job = make_random_job(free_ring(), 1, 0);
  job.desc.bank = 8'(bank);
  job.content = bank_state[bank];
  place_random(job);
  job = make_random_job(free_ring(), 1, 0);
  job.desc.bank = 8'(bank);
  job.desc.cw_count = 16'(Cfg.BankCodewords);
  job.scene = null;
  job.snap_kind = CorruptCrc;
  place_random(job);
  for (int j = $urandom_range(6, 2); j > 0; j--) place_random(make_random_job(free_ring(), 0, 0));
  repeat ($urandom_range(8000, 1000)) @(posedge clk);
  random_settle();

  // reads of the word
  for (int r = 0; r < 4; r++) begin
    for (logic [15:0] i = first[r]; i != desc_prod[r]; i++) begin
      hd_random_job placed = random_jobs[r][int'(i)];
      if (placed.desc.bank != bank || placed.config_fault != FaultNone ||
          int'(placed.desc.cw_count) <= codeword) begin
        continue;
      end
      if (placed.fault == FaultNone) expected++;
    end
  end
  if (bank == 0 && cases.scenes[0].cw_count > codeword) expected += int'(st_passes - passes);
  reg_read(RegEccCorr, corrected);
  $display("random: %0d corrected reads, %0d expected", corrected, expected);
  if (int'(corrected) != expected) begin
    fail($sformatf(
         "single flip in bank %0d word %0d: ECC_CORR %0d, expected %0d",
         bank,
         address,
         corrected,
         expected
         ));
  end
  reg_check(RegEccUncorr, 32'h0, '1, "ECC_UNCORR after a single flip");
  if (corrected != 0) begin
    reg_check(RegEccLast, ecc_location(bank, address, 0), EccLastMask,
              "ECC_LAST after a single flip");
  end
  if (expected > 0) note_source(FsEccCorr, 1);
  flip_checked(bank, address, index);
  reg_write(RegEccCorr, 32'h0);
  st_start();
  traffic_hold = 0;
endtask

// A double flip in one sample of bank 1, and half the time a single flip in a later codeword.
// Two jobs of one ring are admitted together before the first reaches the match engine, so both
// are judged on their own reads. A job that meets the uncorrectable word still reads every
// codeword it names, and a second job poisoned by its snapshot reads none. A job admitted after
// the first read finds the bank INVALID until it is reloaded.
task automatic ecc_double_event();
  int ring = free_ring();
  hd_random_job first_job;
  hd_random_job second_job;
  int codeword;
  int address;
  int later = -1;
  int later_address;
  int sample;
  int low_bit;
  int high_bit;
  int poisoned = 1;
  int corrected = 0;
  int second_last = -1;
  logic [31:0] last_location;
  int index;
  longint unsigned start;

  if (!bank_stable[1]) return;
  if (bank_state[1] < 0) reload_event();
  if (bank_state[1] < 0) return;
  bank_stable[1] = 0;
  random_settle();

  // no held-back counter and a clean commit on both streams, so that both jobs run
  desc_source[ring].held = -1;
  snap_source[ring].held = -1;
  for (int tries = 0; tries < 4; tries++) begin
    hd_random_job job = make_random_job(ring, 1, 0);
    place_random(job);
    if (job.fault == FaultNone) break;
  end
  random_settle();
  first_job = make_random_job(ring, 1, 0);
  first_job.desc.bank = 8'd1;
  first_job.content = bank_state[1];
  codeword = $urandom_range(int'(first_job.desc.cw_count) - 1);
  address = codeword * WordsPerCodeword;
  second_job = make_random_job(ring, 1, 0);
  second_job.desc.bank = 8'd1;
  second_job.content = bank_state[1];
  case ($urandom_range(
      2
  ))
    0: begin
      if (codeword > 0) begin
        second_job.desc.cw_count = 16'($urandom_range(codeword, 1));
        second_job.scene = null;
      end
    end
    1: begin
      second_job.desc.cw_count = 16'(Cfg.BankCodewords);
      second_job.scene = null;
      second_job.snap_kind = CorruptCrc;
    end
    default: ;
  endcase
  sample   = $urandom_range(Cfg.MatchElems - 1);
  low_bit  = $urandom_range(30);
  high_bit = $urandom_range(31, low_bit + 1);
  if (codeword + 1 < int'(first_job.desc.cw_count) && $urandom_range(1)) begin
    later = $urandom_range(int'(first_job.desc.cw_count) - 1, codeword + 1);
  end
  later_address = later * WordsPerCodeword;
  $display("random: double flip in bank 1 word %0d, single flip in word %0d", address,
           later < 0 ? -1 : later_address);
  $display("random: ring %0d jobs score %0d and %0d codewords", ring, first_job.desc.cw_count,
           second_job.desc.cw_count);
  check_layout(1, address, bank_state[1] == 1);
  flip_checked(1, address, 32 * sample + low_bit);
  flip_checked(1, address, 32 * sample + high_bit);
  if (later >= 0) begin
    check_layout(1, later_address, bank_state[1] == 1);
    flip_checked(1, later_address, $urandom_range(WordDataBits - 1));
  end

  // both descriptors checked before admission opens, with credits and slots free
  reg_write(RegCtrl, 32'h0);
  reg_write(RegCredit, 32'h4);
  place_random(first_job);
  place_random(second_job);
  if (first_job.fault != FaultNone) begin
    fail($sformatf(
         "ring %0d index %0d: double-flip job predicted with fault %02x",
         ring,
         first_job.index,
         first_job.fault
         ));
  end
  set_fault(first_job, FaultEccUncorr);
  if (later >= 0) corrected = 1;

  // the second job reads after the first, so it gives ECC_LAST when it meets a flipped word
  if (second_job.fault == FaultNone && int'(second_job.desc.cw_count) > codeword) begin
    set_fault(second_job, FaultEccUncorr);
    poisoned = 2;
    second_last = 1;
    if (later >= 0 && int'(second_job.desc.cw_count) > later) begin
      corrected++;
      second_last = 0;
    end
  end
  if (second_last >= 0) begin
    last_location = ecc_location(1, second_last == 1 ? address : later_address, second_last == 1);
  end else begin
    last_location = ecc_location(1, later >= 0 ? later_address : address, later < 0);
  end
  note_source(FsEccUncorr, 1);
  if (corrected > 0) note_source(FsEccCorr, 1);
  reg_poll(ring_reg(ring, OffRingStatus), 32'hF0, 32'h20, 100_000, "two descriptors prefetched");
  reg_write(RegCtrl, 32'h1);
  wait_admitted(ring, second_job.index);
  st_start();
  traffic_hold = 0;

  start = cycle;
  index = int'(second_job.index);
  while (!model.rings[ring].accepted.exists(
      index
  )) begin
    if (cycle - start > 200_000) begin
      fail("records of the double-flip jobs missing");
      break;
    end
    repeat (64) @(posedge clk);
  end
  reg_check(RegEccUncorr, 32'(poisoned), '1, "ECC_UNCORR after a double flip");
  reg_check(RegEccCorr, 32'(corrected), '1, "ECC_CORR of the words after a double flip");
  reg_check(RegEccLast, last_location, EccLastMask, "ECC_LAST after a double flip");
  reg_check(RegBankStatus, 32'h0, 32'hC, "bank 1 INVALID after an uncorrectable word");
  bank_state[1]  = -1;
  bank_stable[1] = 1;
  for (int r = 0; r < 4; r++) bank_named[r][1] = 0;
  reg_write(RegEccUncorr, 32'h0);
  reg_write(RegEccCorr, 32'h0);

  // a later job on bank 1, then a reload under traffic on bank 0, then a job reading the word
  begin
    hd_random_job job = make_random_job(free_ring(), 1, 0);
    job.desc.bank = 8'd1;
    place_random(job);
  end
  reload_event();
  begin
    hd_random_job job = make_random_job(free_ring(), 1, 0);
    job.desc.bank = 8'd1;
    job.content   = bank_state[1];
    place_random(job);
  end
endtask

// Failed snapshots and jobs poisoned at admission on one ring, two more than the skip limit, so
// the skip count reaches SKIP_LIMIT and then fails twice more while held there. A clean job ends
// the burst.
task automatic skip_limit_event();
  int ring = free_ring();
  $display("random: skip limit burst on ring %0d", ring);
  for (int j = snap_stream[ring].skip_limit + 2; j > 0; j--) begin
    hd_random_job job = make_random_job(ring, 1, 0);
    if ($urandom_range(2) == 0) begin
      job.desc = broken_shape(job.misalign);
      job.config_fault = validate(job.desc, job.misalign);
      job.scene = null;
    end else begin
      job.snap_kind = CorruptCrc;
    end
    place_random(job);
  end
  place_random(make_random_job(ring, 1, 0));
endtask

// The record of one job meets an error on every write, so its ring stops. The other rings run on,
// and the host recovers the stopped ring from its completion ring.
task automatic retry_out_event();
  int ring = free_ring();
  hd_random_job job;
  longint unsigned start;
  int b_delay = mem.b_delay_max;
  stopped_rings[ring] = 1'b1;
  wait_placement_idle();
  start = cycle;
  while (model.rings[ring].accepted.size() < model.rings[ring].expected.size() ||
         model.rings[ring].redo.size() > 0) begin
    if (cycle - start > 400_000) begin
      fail($sformatf("ring %0d: records missing before the retry test", ring));
      break;
    end
    repeat (64) @(posedge clk);
  end

  // slow responses half the time, so that later records of the ring can land before the stop
  if ($urandom_range(1)) mem.b_delay_max = 300;
  job = make_random_job(ring, 1, 0);
  job.write_errors = random_retry + 1;
  place_random(job);
  for (int j = $urandom_range(2); j > 0; j--) place_random(make_random_job(ring, 1, 0));
  note_source(FsRecRetry, 1);
  $display("random: ring %0d index %0d gets %0d write errors at RETRY %0d", ring, job.index,
           job.write_errors, random_retry);
  reg_poll(ring_reg(ring, OffRingStatus), 32'h3, 32'h2, 300_000, "ring stopped by its retries");
  reg_check(ring_reg(ring, OffCplProd), 32'(job.index), 32'hFFFF, "CPL_PROD of the stopped ring");
  reg_poll(ring_reg(ring, OffRingStatus), 32'h7, 32'h6, 100_000, "stopped ring idle");
  mem.b_delay_max = b_delay;

  // recovery from the host's scan
  first_write_slot[ring] = -1;
  random_recover_ring(ring);
  if (host_cons[ring] != job.index) begin
    fail($sformatf("ring %0d: scan resumes at %0d, not %0d", ring, host_cons[ring], job.index));
  end
  set_ring_priority(ring, ring_priority[ring]);
  stopped_rings[ring] = 1'b0;
endtask

// round settings
task automatic random_knobs();
  mem.latency_min = $urandom_range(150, 60);
  mem.latency_max = mem.latency_min + $urandom_range(500);
  mem.ar_ready_percent = $urandom_range(100, 50);
  mem.aw_ready_percent = $urandom_range(100, 20);
  mem.w_ready_percent = $urandom_range(100, 20);
  mem.b_delay_max = $urandom_range(80, 1);
  traffic_gap = $urandom_range(600, 0);
  for (int s = 0; s < 8; s++) begin
    stream_window[s] = ($urandom_range(2) == 0) ? $urandom_range(4, 2) : 1;
    reg_write(stream_reg(s, OffStreamCtrl), 32'h100 | 32'(stream_window[s]));
  end
  for (int r = 0; r < 4; r++) begin
    desc_stream[r].window = stream_window[StreamDesc0+r];
    snap_stream[r].window = stream_window[StreamSnap0+r];
  end
  reg_write(RegCredit, (32'($urandom_range(64)) << 16) | 32'($urandom_range(6, 2)));
  priority_event();
  $display("random: reads %0d to %0d cycles, AW %0d%%, W %0d%%, windows %p", mem.latency_min,
           mem.latency_max, mem.aw_ready_percent, mem.w_ready_percent, stream_window);
endtask

task automatic random_run(bit full);
  int rounds = 12;
  int jobs = full ? 200 : 300;
  int engine_rounds[2];
  int rst_round;
  int forced_rounds[3];
  int skip_round;
  void'($value$plusargs("JOBS=%d", jobs));
  rounds = (jobs + 24) / 25;
  random_trace = $test$plusargs("TRACE");
  timeout_cycles = 20_000 * longint'(jobs) + 2_000_000;

  // block with bank 0 plain, bank 1 reversed and the other banks never loaded
  model = new();
  random_skip_limit = $urandom_range(16, 3);
  for (int r = 0; r < 4; r++) begin
    desc_source[r] = new(16'hFFF0 + 16'(r * 3));
    snap_source[r] = new(16'(r * 5000));
    desc_stream[r] = new();
    snap_stream[r] = new();
    desc_stream[r].skip_limit = random_skip_limit;
    snap_stream[r].skip_limit = random_skip_limit;
    consume_enable[r] = 1;
    desc_prod[r] = 0;
    host_cons[r] = 0;
    for (int b = 0; b < 4; b++) bank_named[r][b] = 0;
  end
  for (int s = 0; s < 8; s++) stream_window[s] = 1;
  for (int b = 0; b < 4; b++) begin
    bank_state[b]  = -1;
    bank_stable[b] = 1;
  end
  cb_counter = 16'h0100;
  reset_block(20);
  program_streams();
  load_codebook(0);
  bank_state[0] = 0;
  load_codebook(1, 1'b1, CorruptNone, 1'b1);
  bank_state[1] = 1;
  for (int r = 0; r < 4; r++) begin
    setup_ring(r, $urandom_range(5, 2), 0);
    ring_priority[r] = 0;
  end
  reg_write(RegIrqEnable, 32'h10F);
  reg_write(RegCtrl, 32'h1);
  // the self-test needs admission enabled
  if (full) begin
    random_full  = 1;
    random_retry = $urandom_range(3, 1);
    // half the seeds take an interval near the self-test's own latency, which gives overruns
    st_interval  = $urandom_range(1) ? $urandom_range(1500, 600) : $urandom_range(8000, 1500);
    reg_write(RegRetry, 32'(random_retry));
    selftest = new();
    st_place(cases.scenes[0]);
    st_program(cases.scenes[0], 0);
    st_learn("known answer");
    reg_write(RegStInterval, st_interval);
    // the first run of st_learn counts a mismatch
    reg_write(RegStPass, 32'h0);
    reg_write(RegStMismatch, 32'h0);
    st_active = 1;
    $display("random: RETRY %0d, self-test every %0d cycles on bank 0", random_retry, st_interval);
  end
  consumer_run = 1;
  own_watch = 1;
  ack_run = 1;
  pair_watch = 1;
  random_order_check = 1;
  $display("random: %0d jobs in %0d rounds, skip limit %0d, ring sizes %0d %0d %0d %0d", jobs,
           rounds, random_skip_limit, ring_size_log2[0], ring_size_log2[1], ring_size_log2[2],
           ring_size_log2[3]);

  engine_rounds[0] = $urandom_range(rounds - 2, 1);
  engine_rounds[1] = $urandom_range(rounds - 2, 1);
  rst_round = $urandom_range(rounds - 2, 1);
  // each new event of random_full runs at least once
  foreach (forced_rounds[i]) forced_rounds[i] = full ? $urandom_range(rounds - 1) : -1;
  skip_round = $urandom_range(rounds - 1);
  for (int round = 0; round < rounds; round++) begin
    int events = $urandom_range(3, 1);
    random_knobs();
    st_start();
    traffic_jobs_left = jobs / rounds;
    fork
      random_traffic();
      begin
        if (round == engine_rounds[0] || round == engine_rounds[1] || round == rst_round) begin
          repeat ($urandom_range(6000, 1000)) @(posedge clk);
          if (round == rst_round) rst_event();
          else engine_reset_event();
        end
        if (round == forced_rounds[0]) ecc_single_event();
        if (round == forced_rounds[1]) ecc_double_event();
        if (round == forced_rounds[2]) retry_out_event();
        if (round == skip_round) skip_limit_event();
        for (int e = 0; e < events; e++) begin
          repeat ($urandom_range(4000, 200)) @(posedge clk);
          case ($urandom_range(
              full ? 8 : 5
          ))
            0: reload_event();
            1: alive_event();
            2: refused_event();
            3: priority_event();
            4: pause_event();
            5: refused_event();
            6: ecc_single_event();
            7: ecc_double_event();
            default: retry_out_event();
          endcase
        end
      end
    join
    random_checkpoint(round);
    $display("random: round %0d done at %0t, %0d records checked, %0d errors", round, $time,
             model.records_checked, error_count);
  end

  // reversed codewords mirror every peak of a scene that ran on both contents
  foreach (cases.scenes[i]) begin
    if (bank_reference.exists(
            $sformatf("%0d:0", cases.scenes[i].id)
        ) && bank_reference.exists(
            $sformatf("%0d:1", cases.scenes[i].id)
        )) begin
      check_mirror(cases.scenes[i].id);
    end
  end
  if (own_steps == 0) fail("no own alive strobe seen");
  begin
    int tally[int];
    string line = "";
    for (int r = 0; r < 4; r++) begin
      int i;
      if (random_jobs[r].first(i)) begin
        do begin
          int code = int'(random_jobs[r][i].fault);
          tally[code] = tally.exists(code) ? tally[code] + 1 : 1;
        end while (random_jobs[r].next(i));
      end
    end
    foreach (tally[code]) line = {line, $sformatf(" %02x:%0d", code, tally[code])};
    $display("random: records by fault code%s", line);
    $display("random: %0d counter faults behind another fault of their object",
             hidden_counter_faults);
    $display("random: %0d objects placed with a second fault", second_faults);
  end
  if (full) begin
    $display("random: %0d self-tests passed under traffic", st_total);
    if (st_total == 0) fail("no self-test passed under traffic");
  end
endtask

task automatic test_random();
  random_run(0);
endtask

task automatic test_random_full();
  random_run(1);
endtask

`HD_TB_TEST(random)
`HD_TB_TEST(random_full)
