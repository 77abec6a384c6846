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

string latency_test_names[$] = '{"latency_pair"};

`HD_TB_TEST(latency_pair)
