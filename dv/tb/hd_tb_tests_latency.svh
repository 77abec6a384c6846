// latency at its limit: two rings admitted back to back from idle
localparam int unsigned LatencyLimit = 3000;
localparam int unsigned SlowReadCycles = 400;
localparam int unsigned FastReadCycles = 100;

// bus events of the pair, sampled at the falling edge where every output is settled
bit latency_watch = 0;
int latency_beats[4];
int latency_object_beats[4];
longint unsigned latency_first_ar[4];
longint unsigned latency_first_r[4];
longint unsigned latency_read_end[4];
longint unsigned latency_write_end[4];
longint unsigned latency_aw[$];
longint unsigned latency_w_last[$];

always @(negedge clk) begin
  if (latency_watch && rst_n) begin
    if (axi_req.ar_valid && axi_rsp.ar_ready && axi_req.ar.id >= StreamSnap0 &&
        axi_req.ar.id < StreamSnap0 + NumRings) begin
      automatic int ring = int'(axi_req.ar.id - StreamSnap0);
      if (latency_first_ar[ring] == 0) latency_first_ar[ring] = cycle;
    end

    if (axi_rsp.r_valid && axi_req.r_ready && axi_rsp.r_id >= StreamSnap0 &&
        axi_rsp.r_id < StreamSnap0 + NumRings) begin
      automatic int ring = int'(axi_rsp.r_id - StreamSnap0);
      if (latency_beats[ring] == 0) latency_first_r[ring] = cycle;
      latency_beats[ring]++;
      if (latency_beats[ring] == latency_object_beats[ring]) latency_read_end[ring] = cycle;
    end

    // W follows AW order, so the n-th last beat belongs to the n-th address
    if (axi_req.aw_valid && axi_rsp.aw_ready) latency_aw.push_back(64'(axi_req.aw.addr));
    if (axi_req.w_valid && axi_rsp.w_ready && axi_req.w_last) latency_w_last.push_back(cycle);
    while (latency_aw.size() > 0 && latency_w_last.size() > 0) begin
      automatic longint unsigned addr = latency_aw.pop_front();
      automatic longint unsigned last = latency_w_last.pop_front();
      for (int r = 0; r < 4; r++) begin
        if (model != null && model.rings[r].owns(addr)) latency_write_end[r] = last;
      end
    end
  end
end

task automatic latency_idle();
  longint unsigned start;
  wait_records(200_000);
  reg_poll(RegStatus, 32'h8, 32'h8, 100_000, "engine idle between pairs");
  start = cycle;
  while (!bus_quiet(
      1'b1
  )) begin
    @(posedge clk);
    if (cycle - start > 20_000) begin
      fail("bus still busy between pairs");
      return;
    end
  end
endtask

task automatic latency_one_pair(int pair, int slow_ring, int fast_ring,
                                inout longint unsigned worst_slow,
                                inout longint unsigned worst_fast);
  hd_scene scene[2];
  int ring[2] = '{slow_ring, fast_ring};
  longint unsigned latency[2];

  latency_idle();
  reg_write(RegCtrl, 32'h0);
  reg_write(ring_reg(slow_ring, OffRingCtrl), 32'h61);
  reg_write(ring_reg(fast_ring, OffRingCtrl), 32'h21);

  // both descriptors checked before admission opens
  for (int j = 0; j < 2; j++) begin
    scene[j] = take_scene();
    mem.set_read_latency(snap_addr(ring[j], desc_prod[ring[j]]), object_size(scene_desc(scene[j])),
                         j == 0 ? SlowReadCycles : FastReadCycles);
    latency_object_beats[ring[j]] = (object_size(scene_desc(scene[j])) + BusBytes - 1) / BusBytes;
    submit_scene(ring[j], scene[j]);
  end
  for (int j = 0; j < 2; j++) begin
    reg_poll(ring_reg(ring[j], OffRingStatus), 32'hF0, 32'h10, 100_000, "descriptor prefetched");
  end

  latency_aw.delete();
  latency_w_last.delete();
  for (int r = 0; r < 4; r++) begin
    latency_beats[r] = 0;
    latency_first_ar[r] = 0;
    latency_first_r[r] = 0;
    latency_read_end[r] = 0;
    latency_write_end[r] = 0;
  end
  latency_watch = 1;
  reg_write(RegCtrl, 32'h1);
  wait_records(100_000);
  latency_idle();
  latency_watch = 0;
  mem.clear_read_latency();

  for (int j = 0; j < 2; j++) begin
    int r = ring[j];
    if (latency_read_end[r] == 0 || latency_write_end[r] <= latency_read_end[r]) begin
      fail($sformatf(
           "pair %0d ring %0d: last snapshot beat at %0d, last record beat at %0d",
           pair,
           r,
           latency_read_end[r],
           latency_write_end[r]
           ));
      latency[j] = 0;
      continue;
    end
    latency[j] = latency_write_end[r] - latency_read_end[r];
    $display("latency: pair %0d ring %0d %s job, first beat %0d cycles after its AR, %0d cycles",
             pair, r, j == 0 ? "first" : "second", latency_first_r[r] - latency_first_ar[r],
             latency[j]);
    if (latency[j] > LatencyLimit) begin
      fail($sformatf(
           "pair %0d ring %0d: latency %0d cycles above %0d", pair, r, latency[j], LatencyLimit));
    end
  end

  // records leave in admission order, and the higher priority is admitted first
  if (latency_first_ar[slow_ring] == 0 || latency_first_ar[fast_ring] == 0 ||
      latency_first_ar[slow_ring] > latency_first_ar[fast_ring]) begin
    fail($sformatf(
         "pair %0d: snapshot fetch of ring %0d at %0d, of ring %0d at %0d",
         pair,
         slow_ring,
         latency_first_ar[slow_ring],
         fast_ring,
         latency_first_ar[fast_ring]
         ));
  end
  if (latency_write_end[slow_ring] > latency_write_end[fast_ring]) begin
    fail($sformatf(
         "pair %0d: record of ring %0d after the record of ring %0d", pair, slow_ring, fast_ring));
  end
  if (latency[0] > worst_slow) worst_slow = latency[0];
  if (latency[1] > worst_fast) worst_fast = latency[1];
endtask

task automatic test_latency_pair();
  int pairs = 3;
  longint unsigned worst_slow = 0;
  longint unsigned worst_fast = 0;
  void'($value$plusargs("PAIRS=%d", pairs));
  if (Cfg.NumCh != 16) begin
    fail("the latency target holds for the large build only");
    return;
  end
  bring_up(1, 2);
  consumer_run = 1;
  mem.aw_ready_percent = 60;
  mem.w_ready_percent = 60;

  // ring 0 first, then the priorities swapped
  for (int p = 0; p < 2 * pairs; p++) begin
    if (p < pairs) latency_one_pair(p, 0, 1, worst_slow, worst_fast);
    else latency_one_pair(p, 1, 0, worst_slow, worst_fast);
  end
  check_rings_done();
  $display("latency: worst %0d cycles for the first job, %0d for the second (limit %0d)",
           worst_slow, worst_fast, LatencyLimit);
endtask

// latency under the write back-pressure that the latency target absorbs
localparam int unsigned RecordStallCycles = 50;
localparam int unsigned ResponseDelayCycles = 400;
localparam int unsigned RecordWriteBeats = 64 / BusBytes;
localparam int unsigned PairStreamJobs = 40;
localparam int unsigned MixedStreamJobs = 64;

typedef enum int {
  StallAddress,
  StallFirstBeat,
  StallLastBeat
} stall_e;

// every record is held once, on its address, its first or its last data beat in turn
bit stall_run = 0;
int unsigned stall_aw_records = 0;
int unsigned stall_w_records = 0;
int unsigned stall_w_beat = 0;
int unsigned stall_aw_waited = 0;
int unsigned stall_w_waited = 0;
int unsigned stall_seen[int];
int unsigned responses_seen = 0;
int unsigned writes_waiting_worst = 0;

function automatic stall_e stall_kind(int unsigned record);
  return stall_e'(record % 3);
endfunction

function automatic int unsigned address_hold(int unsigned record);
  return stall_kind(record) == StallAddress ? RecordStallCycles : 0;
endfunction

function automatic int unsigned data_hold(int unsigned record, int unsigned beat);
  if (stall_kind(record) == StallFirstBeat && beat == 0) return RecordStallCycles;
  if (stall_kind(record) == StallLastBeat && beat == RecordWriteBeats - 1) return RecordStallCycles;
  return 0;
endfunction

function automatic void note_stall(int unsigned record);
  stall_seen[record] = stall_seen.exists(record) ? stall_seen[record] + 1 : 1;
endfunction

// The ready of the memory model is registered, so the decision for the next cycle is made at the
// falling edge. The beat budget is raised by one for a beat taken now, which the model counts off.
always @(negedge clk) begin
  if (rst_n && stall_run) begin
    automatic bit aw_wait = axi_req.aw_valid && !axi_rsp.aw_ready;
    automatic bit w_wait = axi_req.w_valid && !axi_rsp.w_ready;
    automatic bit w_taken = axi_req.w_valid && axi_rsp.w_ready;
    automatic bit aw_ready_next;
    automatic bit w_ready_next;

    // cycles each record waits at the port, once a cycle
    if (aw_wait) note_stall(stall_aw_records);
    if (w_wait && !(aw_wait && stall_w_records == stall_aw_records)) note_stall(stall_w_records);

    if (axi_req.aw_valid && axi_rsp.aw_ready) begin
      stall_aw_records++;
      stall_aw_waited = 0;
    end else if (aw_wait) begin
      stall_aw_waited++;
    end
    if (w_taken) begin
      stall_w_waited = 0;
      if (axi_req.w_last) begin
        stall_w_records++;
        stall_w_beat = 0;
      end else begin
        stall_w_beat++;
      end
    end else if (w_wait) begin
      stall_w_waited++;
    end
    if (axi_rsp.b_valid && axi_req.b_ready) responses_seen++;
    if (stall_aw_records - responses_seen > writes_waiting_worst)
      writes_waiting_worst = stall_aw_records - responses_seen;

    aw_ready_next = stall_aw_waited >= address_hold(stall_aw_records);
    w_ready_next = stall_w_waited >= data_hold(stall_w_records, stall_w_beat);
    mem.hold_aw_ready = !aw_ready_next;
    mem.w_beat_budget = (w_ready_next ? 1 : 0) + (w_taken ? 1 : 0);
  end
end

// every job's snapshot fetch and record write, keyed by ring and job number
bit job_watch = 0;
int job_object_beats = 0;
int job_first_ring = -1;
int job_beats[4];
int job_fetches[4];
int job_reads[4];
int job_writes[4];
int job_checked[4];
longint unsigned job_read_end[int];
longint unsigned job_write_end[int];
longint unsigned job_write_addr[int];
longint unsigned job_aw[$];
longint unsigned job_w_last[$];

function automatic int job_key(int ring, int job);
  return ring * 65536 + job;
endfunction

always @(negedge clk) begin
  if (job_watch && rst_n) begin
    if (axi_req.ar_valid && axi_rsp.ar_ready && axi_req.ar.id >= StreamSnap0 &&
        axi_req.ar.id < StreamSnap0 + NumRings && axi_req.ar.addr[12:0] == 0) begin
      automatic int ring = int'(axi_req.ar.id - StreamSnap0);
      if (64'(axi_req.ar.addr) != snap_addr(ring, 16'(job_fetches[ring]))) begin
        fail($sformatf(
             "ring %0d: snapshot fetch at %010x, expected job %0d at %010x",
             ring,
             axi_req.ar.addr,
             job_fetches[ring],
             snap_addr(
                 ring, 16'(job_fetches[ring])
             )
             ));
      end
      if (job_first_ring < 0) job_first_ring = ring;
      job_fetches[ring]++;
    end

    if (axi_rsp.r_valid && axi_req.r_ready && axi_rsp.r_id >= StreamSnap0 &&
        axi_rsp.r_id < StreamSnap0 + NumRings) begin
      automatic int ring = int'(axi_rsp.r_id - StreamSnap0);
      job_beats[ring]++;
      if (job_beats[ring] == job_object_beats) begin
        job_read_end[job_key(ring, job_reads[ring])] = cycle;
        job_reads[ring]++;
        job_beats[ring] = 0;
      end
    end

    // W follows AW order, so the n-th last beat belongs to the n-th address
    if (axi_req.aw_valid && axi_rsp.aw_ready) job_aw.push_back(64'(axi_req.aw.addr));
    if (axi_req.w_valid && axi_rsp.w_ready && axi_req.w_last) job_w_last.push_back(cycle);
    while (job_aw.size() > 0 && job_w_last.size() > 0) begin
      automatic longint unsigned addr = job_aw.pop_front();
      automatic longint unsigned last = job_w_last.pop_front();
      automatic int owner = -1;
      for (int r = 0; r < 4; r++) if (model != null && model.rings[r].owns(addr)) owner = r;
      if (owner < 0) begin
        fail($sformatf("write to %010x outside every completion ring", addr));
        continue;
      end
      job_write_end[job_key(owner, job_writes[owner])]  = last;
      job_write_addr[job_key(owner, job_writes[owner])] = addr;
      job_writes[owner]++;
    end
  end
end

// judge every job finished since the last call, one record each in ring order
task automatic judge_jobs(string phase, inout longint unsigned worst_all);
  longint unsigned worst = 0;
  int worst_ring = -1;
  int worst_job = -1;
  int jobs = 0;
  for (int r = 0; r < 4; r++) begin
    if (job_reads[r] != int'(desc_prod[r]) || job_writes[r] != int'(desc_prod[r])) begin
      fail($sformatf(
           "%s: ring %0d has %0d jobs, %0d snapshot blocks read and %0d records written",
           phase,
           r,
           desc_prod[r],
           job_reads[r],
           job_writes[r]
           ));
    end
    for (int k = job_checked[r]; k < job_reads[r] && k < job_writes[r]; k++) begin
      automatic int key = job_key(r, k);
      automatic longint unsigned slot = cpl_base(r) + 64 * longint'(k % (1 << ring_size_log2[r]));
      automatic longint unsigned latency;
      if (job_write_addr[key] != slot) begin
        fail($sformatf(
             "%s: ring %0d record %0d written to %010x, slot of job %0d is %010x",
             phase,
             r,
             k,
             job_write_addr[key],
             k,
             slot
             ));
      end
      if (job_write_end[key] <= job_read_end[key]) begin
        fail($sformatf(
             "%s: ring %0d job %0d record ends at %0d, snapshot at %0d",
             phase,
             r,
             k,
             job_write_end[key],
             job_read_end[key]
             ));
        continue;
      end
      latency = job_write_end[key] - job_read_end[key];
      jobs++;
      if (latency > LatencyLimit) begin
        fail($sformatf(
             "%s: ring %0d job %0d latency %0d cycles above %0d", phase, r, k, latency, LatencyLimit
             ));
      end
      if (latency > worst) begin
        worst = latency;
        worst_ring = r;
        worst_job = k;
      end
    end
    job_checked[r] = job_writes[r];
  end
  $display("latency: %s, %0d jobs, worst %0d cycles (ring %0d job %0d)", phase, jobs, worst,
           worst_ring, worst_job);
  if (worst > worst_all) worst_all = worst;
endtask

// A stream from idle, where admission opens once rings 0 and 1 hold a checked descriptor each.
// Round-robin starts after the ring admitted last, which is ring 0 at the end of the pairs.
task automatic stream_jobs(int count, int rings, bit fixed_reads);
  reg_write(RegCtrl, 32'h0);
  for (int j = 0; j < count; j++) begin
    automatic int ring = j % rings;
    automatic hd_scene scene = cases.scenes[next_scene%cases.scenes.size()];
    if (fixed_reads) begin
      mem.set_read_latency(snap_addr(ring, desc_prod[ring]), object_size(scene_desc(scene)),
                           ring == 1 ? SlowReadCycles : FastReadCycles);
    end
    submit_scene(ring);
    if (j == 1) begin
      for (int r = 0; r < 2; r++) begin
        reg_poll(ring_reg(r, OffRingStatus), 32'hF0, 32'h10, 100_000, "descriptor prefetched");
      end
      job_first_ring = -1;
      reg_write(RegCtrl, 32'h1);
    end
  end
  wait_records(100_000 + count * 2000);
  if (job_first_ring != 1) fail($sformatf("stream started on ring %0d", job_first_ring));
  latency_idle();
  mem.clear_read_latency();
endtask

task automatic test_latency_wbp();
  int pairs = 3;
  longint unsigned worst_slow = 0;
  longint unsigned worst_fast = 0;
  longint unsigned worst = 0;
  int unsigned stall_worst = 0;
  int unsigned response_delay = ResponseDelayCycles;
  void'($value$plusargs("PAIRS=%d", pairs));
  if (Cfg.NumCh != 16) begin
    fail("the latency target holds for the large build only");
    return;
  end
  foreach (cases.scenes[i]) begin
    automatic hd_scene scene = cases.scenes[i];
    if (scene.num_ch != 16 || scene.num_basis != 8 || scene.num_snap != 32 ||
        scene.cw_count != 256 || scene.num_sub != 1) begin
      fail($sformatf("scene %0d is not a target job", scene.id));
      return;
    end
  end
  job_object_beats = (object_size(scene_desc(cases.scenes[0])) + BusBytes - 1) / BusBytes;

  bring_up(1, 4);
  consumer_run = 1;
  mem.aw_ready_percent = 100;
  mem.w_ready_percent = 100;
  void'($value$plusargs("RESPONSE_DELAY=%d", response_delay));
  mem.b_delay_max = response_delay;
  stall_run = 1;
  job_watch = 1;

  // back-to-back pairs from idle, ring 0 first, then the priorities swapped
  for (int p = 0; p < 2 * pairs; p++) begin
    if (p < pairs) latency_one_pair(p, 0, 1, worst_slow, worst_fast);
    else latency_one_pair(p, 1, 0, worst_slow, worst_fast);
  end
  judge_jobs("pairs from idle", worst);

  // two rings in turn from idle, reads of 400 cycles on ring 1 and 100 on ring 0
  latency_idle();
  for (int r = 0; r < 4; r++) reg_write(ring_reg(r, OffRingCtrl), 32'h1);
  stream_jobs(PairStreamJobs, 2, 1'b1);
  judge_jobs("rings 1 and 0, reads of 400 and 100 cycles", worst);

  // four rings at the target's reads of 100 to 400 cycles
  stream_jobs(MixedStreamJobs, 4, 1'b0);
  judge_jobs("four rings, reads of 100 to 400 cycles", worst);

  check_rings_done();
  stall_run = 0;
  job_watch = 0;
  mem.hold_aw_ready = 0;
  mem.w_beat_budget = -1;

  // the stimulus itself stays within the bound
  foreach (stall_seen[record])
    if (stall_seen[record] > stall_worst) stall_worst = stall_seen[record];
  if (stall_worst != RecordStallCycles) begin
    fail($sformatf(
         "records waited %0d cycles at most, the hold is %0d", stall_worst, RecordStallCycles));
  end
  $display("latency: %0d records, each held %0d cycles at most, up to %0d waiting for B",
           stall_w_records, stall_worst, writes_waiting_worst);
  $display("latency: worst %0d cycles under write back-pressure (limit %0d)", worst, LatencyLimit);
endtask

string latency_test_names[$] = '{"latency_pair", "latency_wbp"};

`HD_TB_TEST(latency_pair)
`HD_TB_TEST(latency_wbp)
