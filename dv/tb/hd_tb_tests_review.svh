// a codebook load started while the engine reset drains
task automatic test_review_cb_drain();
  hd_scene scene;
  hd_desc_t desc;
  int unsigned loads;
  bring_up(2, 4);
  consumer_run = 1;
  wait_records(100_000);

  // a descriptor read held for 3,000 cycles keeps the engine reset draining
  mem.latency_min = 3000;
  mem.latency_max = 3000;
  submit_scene(0);
  repeat (200) @(posedge clk);
  if (mem.reads_outstanding == 0) fail("no read outstanding before the engine reset");
  consumer_run = 0;
  loads = cb_reads;
  reg_write(RegCtrl, 32'h3);
  start_codebook(1);
  reg_check(RegStatus, 32'h4, 32'h5, "engine reset still draining after the load command");
  reg_poll(RegStatus, 32'h5, 32'h1, 200_000, "engine reset");
  mem.latency_min = 100;
  mem.latency_max = 400;

  reg_check(RegCbCmd, 32'h0, 32'h4000_0000, "load dropped by the engine reset");
  reg_check(RegBankStatus, 32'h2, 32'hF, "bank of the dropped load INVALID");
  if (cb_reads != loads) fail("the dropped load read its object");

  // the bank of the dropped load is not selectable
  recover_after_reset(0);
  scene = take_scene();
  desc = scene_desc(scene);
  desc.bank = 8'd1;
  submit(1, desc, scene, FaultBankInvalid);
  submit_scene(2);
  wait_records(200_000);
  check_rings_done();
endtask

// a stray R or B beat on the bus in the cycle of the engine clear
task automatic review_stray_at_clear(bit on_write);
  string what = on_write ? "stray B in the clear cycle" : "stray R in the clear cycle";
  int unsigned sent;
  bit seen = 0;
  wait_records(100_000);
  while (!bus_quiet(1'b1)) @(posedge clk);
  wait_pair_idle();
  reg_check(RegFaultStatus, 32'h0, 32'(1 << FsAxiStray), {what, ": stray source before"});
  sent = mem.strays_sent;
`ifndef HD_NETLIST
  fork
    begin
      // the clear follows the first drain cycle in which the bus is idle
      do @(negedge clk); while (!(dut.drain && !dut.clear && dut.axi_idle));
      if (on_write) mem.stray_b = 1;
      else mem.stray_r = 1;
      @(negedge clk);
      seen = dut.clear && (on_write ? axi_rsp.b_valid : axi_rsp.r_valid);
    end
  join_none
`endif
  reg_write(RegCtrl, 32'h3);
  reg_poll(RegStatus, 32'h5, 32'h1, 10_000, "engine reset");
  repeat (20) @(posedge clk);
  if (!seen) fail({what, ": beat not on the bus in the clear cycle"});
  if (mem.strays_sent != sent + 1) fail({what, ": beat not sent"});
  reg_check(RegFaultStatus, 32'(1 << FsAxiStray), 32'(1 << FsAxiStray), {what, ": stray source"});
endtask

task automatic test_review_stray_clear();
  bring_up(1, 4);
  consumer_run = 1;
  for (int r = 0; r < 4; r++) submit_scene(r);
  review_stray_at_clear(1'b0);
  recover_after_reset(0);
  for (int r = 0; r < 4; r++) submit_scene(r);
  review_stray_at_clear(1'b1);
  recover_after_reset(0);
  for (int r = 0; r < 4; r++) submit_scene(r);
  wait_records(200_000);
  check_rings_done();
endtask

// a descriptor whose CRC fails on its last beat, with an engine reset written as that beat arrives
task automatic test_review_crc_clear();
  hd_scene scene;
  int unsigned marks;
  bring_up(1, 4);
  consumer_run = 1;
  for (int r = 0; r < 4; r++) submit_scene(r);
  wait_records(200_000);
  consumer_run = 0;
  while (!bus_quiet(1'b1)) @(posedge clk);
  wait_pair_idle();
  mem.latency_min = 200;
  mem.latency_max = 200;
  scene = take_scene();
  marks = mem.mark_count;
  fork
    begin
      while (mem.mark_count == marks) @(negedge clk);
      reg_write(RegCtrl, 32'h3);
    end
    expect_pair(marks, "descriptor CRC on the beat before an engine reset");
  join_none
  submit(0, scene_desc(scene), scene, 8'h11, CorruptCrc);
  while (mem.mark_count == marks) @(posedge clk);
  repeat (40) @(posedge clk);
  reg_poll(RegStatus, 32'h5, 32'h1, 10_000, "engine reset");
  reg_check(RegFaultStatus, 32'(1 << FsE2eCrc), 32'(1 << FsE2eCrc), "E2E CRC source");
  mem.latency_min = 100;
  mem.latency_max = 400;

  // the descriptor is read again after the recovery and fails once more
  wait_pair_idle();
  recover_after_reset(0);
  for (int r = 1; r < 4; r++) submit_scene(r);
  wait_records(200_000);
  check_rings_done();
endtask

// the first AR or AW handshake and the first fault cycle of the pair, on one cycle count
longint unsigned review_cycle = 0;
bit review_watch = 0;
bit review_on_write = 0;
longint unsigned review_accept_cycle = 0;
longint unsigned review_pair_cycle = 0;

always @(posedge clk) begin
  if (review_watch) begin
    if (review_accept_cycle == 0 &&
        (review_on_write ? axi_req.aw_valid && axi_rsp.aw_ready :
                           axi_req.ar_valid && axi_rsp.ar_ready))
      review_accept_cycle = review_cycle;
    if (review_pair_cycle == 0 && fault_pair == FaultPairFault) review_pair_cycle = review_cycle;
  end
  review_cycle++;
end

// An AR or AW is held with more requests queued behind it, and ready returns a given number of
// cycles after the safe state is requested. The offset is the cycle of the handshake less the
// cycle of the enter condition, two cycles before the pair leaves idle.
task automatic safe_accept_trial(bit on_write, int delay, output int offset);
  string what = $sformatf(
      "safe state with %s released after %0d cycles", on_write ? "aw_ready" : "ar_ready", delay
  );
  wait_records(300_000);
  release_quiet(what);
  release_pair_idle(what);
  consumer_run = 0;
  if (on_write) begin
    mem.aw_ready_percent = 100;
    mem.hold_aw_ready = 1;
  end else begin
    mem.ar_ready_percent = 100;
    mem.hold_ar_ready = 1;
  end
  for (int r = 0; r < 4; r++) submit_scene(r);
  for (int waited = 0; !(on_write ? axi_req.aw_valid : axi_req.ar_valid); waited++) begin
    @(posedge clk);
    if (waited > 200_000) begin
      fail({what, ": no request waiting"});
      break;
    end
  end
  // the records of the other rings queue behind a held AW
  repeat (on_write ? 3000 : 20) @(posedge clk);

  review_on_write = on_write;
  review_accept_cycle = 0;
  review_pair_cycle = 0;
  review_watch = 1;
  fork
    raise_safe(what);
    begin
      repeat (delay) @(posedge clk);
      mem.hold_ar_ready = 0;
      mem.hold_aw_ready = 0;
    end
  join
  repeat (8) @(posedge clk);
  review_watch = 0;
  offset = int'(review_accept_cycle) - int'(review_pair_cycle) + 2;
  if (review_accept_cycle == 0 || review_pair_cycle == 0) begin
    fail({what, ": no handshake or no fault on the pair"});
    offset = -1000;
  end
  $display("%s: handshake %0d cycles after the enter cycle", what, offset);
  mem.ar_ready_percent = 90;
  mem.aw_ready_percent = 70;
  check_safe_bus(what);
  leave_safe(what);
endtask

// the trial at delay 0 places the handshake, and the sweep steps it across the enter cycle
task automatic safe_accept_sweep(bit on_write);
  int offset;
  int first;
  bit met = 0;
  safe_accept_trial(on_write, 0, first);
  for (int step = -3; step <= 4; step++) begin
    if (step - first < 0) continue;
    safe_accept_trial(on_write, step - first, offset);
    if (offset == 0) met = 1;
  end
  if (!met) fail($sformatf("%s never accepted in the enter cycle", on_write ? "AW" : "AR"));
endtask

task automatic test_review_safe_accept();
  bring_up(1, 4);
  consumer_run = 1;
  safe_accept_sweep(1'b0);
  safe_accept_sweep(1'b1);
  for (int r = 0; r < 4; r++) submit_scene(r);
  wait_records(300_000);
  check_rings_done();
endtask

// first valid and last handshake of a lone read or write, on the cycle count above
bit bound_watch = 0;
bit bound_on_write = 0;
longint unsigned bound_first = 0;
longint unsigned bound_last = 0;

always @(posedge clk) begin
  if (bound_watch) begin
    if (bound_first == 0 && (bound_on_write ? axi_req.aw_valid : axi_req.ar_valid))
      bound_first = review_cycle;
    if (bound_on_write ? axi_rsp.b_valid && axi_req.b_ready :
                         axi_rsp.r_valid && axi_req.r_ready && axi_rsp.r_last)
      bound_last = review_cycle;
  end
end

// A descriptor read with a fixed latency, or a record write whose B is released a fixed time
// after its AW rises, with nothing else on the bus. Its length counts the first cycle of the
// valid as 1 and ends with the cycle of its last R beat or its B response.
task automatic bound_trial(bit on_write, int ring, logic [31:0] bound, output int length);
  string what = $sformatf("%s at BUS_TIMEOUT %0d", on_write ? "write" : "read", bound);
  wait_records(300_000);
  while (!bus_quiet(1'b1)) @(posedge clk);
  // clear_faults leaves source 21 set
  reg_write(RegFaultStatus, 32'h3F_FFFF);
  wait_pair_idle();
  reg_write(RegBusTimeout, bound);
  bound_on_write = on_write;
  bound_first = 0;
  bound_last = 0;
  bound_watch = 1;
  if (on_write) begin
    reg_write(RegCtrl, 32'h1);
    mem.hold_b = 1;
    submit_scene(ring);
    while (bound_first == 0) @(posedge clk);
    repeat (1000) @(posedge clk);
    mem.release_b();
  end else begin
    reg_write(RegCtrl, 32'h0);
    mem.set_read_latency(desc_base(ring) + 64 * longint'(desc_prod[ring] % 16), 64, 1000);
    submit_scene(ring);
  end
  while (bound_last == 0) @(posedge clk);
  repeat (20) @(posedge clk);
  bound_watch = 0;
  length = int'(bound_last - bound_first) + 1;
  $display("%s: %0d cycles", what, length);
  mem.clear_read_latency();
  reg_write(RegCtrl, 32'h1);
endtask

task automatic bound_case(bit on_write);
  int length;
  int again;
  logic [31:0] status;
  bound_trial(on_write, 0, 32'h1_0000, length);
  reg_read(RegFaultStatus, status);
  if (status[FsBusTimeout]) fail("bus timeout at the reset bound");

  // the last handshake in cycle BUS_TIMEOUT does not fire
  bound_trial(on_write, 1, 32'(length), again);
  if (again != length) fail($sformatf("length %0d, first measured %0d", again, length));
  reg_read(RegFaultStatus, status);
  if (status[FsBusTimeout]) begin
    fail($sformatf("bus timeout with the last handshake in cycle %0d", again));
  end

  // still open in cycle BUS_TIMEOUT + 1 fires
  bound_trial(on_write, 2, 32'(length - 1), again);
  if (again != length) fail($sformatf("length %0d, first measured %0d", again, length));
  reg_read(RegFaultStatus, status);
  if (!status[FsBusTimeout]) fail($sformatf("no bus timeout at BUS_TIMEOUT %0d", length - 1));
  reg_write(RegBusTimeout, 32'h1_0000);
  reg_write(RegFaultStatus, 32'h3F_FFFF);
endtask

task automatic test_review_bus_bound();
  bring_up(1, 4);
  consumer_run = 1;
  mem.ar_ready_percent = 100;
  mem.aw_ready_percent = 100;
  mem.w_ready_percent = 100;
  bound_case(1'b0);
  bound_case(1'b1);
  mem.ar_ready_percent = 90;
  mem.aw_ready_percent = 70;
  mem.w_ready_percent = 70;
  wait_pair_idle();
  for (int r = 0; r < 4; r++) submit_scene(r);
  wait_records(300_000);
  check_rings_done();
endtask

// A descriptor read of ring 0 is dropped by a DESC_CONS write of the same index, either with
// every beat after the write or with its header checked before it. Only the sources in expected
// may rise, the stream table stays as it was, and the ring then reads the descriptor again.
task automatic desc_drop_trial(bit header_first, corrupt_e kind, logic [7:0] fault,
                               logic [31:0] expected);
  string what = $sformatf(
      "descriptor read dropped %s, %s", header_first ? "after its header" : "whole", kind.name()
  );
  logic [31:0] stream_before;
  logic [31:0] data;
  hd_scene scene;
  wait_records(300_000);
  while (!bus_quiet(1'b1)) @(posedge clk);
  reg_write(RegFaultStatus, 32'h3F_FFFF);
  wait_pair_idle();
  reg_read(stream_reg(StreamDesc0, OffStreamStatus), stream_before);
  reg_write(RegCtrl, 32'h0);
  if (header_first) begin
    mem.hold_read_id = int'(StreamDesc0);
    mem.hold_read_after = 1;
    mem.hold_read_arm = 1;
  end else begin
    mem.set_read_latency(desc_base(0) + 64 * longint'(desc_prod[0] % 16), 64, 2000);
  end
  scene = take_scene();
  submit(0, scene_desc(scene), scene, fault, kind);
  if (header_first) begin
    while (!mem.held_read_stopped()) @(posedge clk);
    // the header's faults are raised 6 cycles after its beat
    repeat (30) @(posedge clk);
  end else begin
    while (mem.reads_outstanding == 0) @(posedge clk);
  end

  reg_write(ring_reg(0, OffRingCtrl), 32'h0);
  reg_read(ring_reg(0, OffDescCons), data);
  reg_write(ring_reg(0, OffDescCons), data);
  mem.release_read();
  while (mem.reads_outstanding > 0) @(posedge clk);
  repeat (50) @(posedge clk);
  mem.clear_read_latency();
  reg_check(RegFaultStatus, expected, 32'h3F_FFFF, {what, ": FAULT_STATUS"});
  reg_check(stream_reg(StreamDesc0, OffStreamStatus), stream_before, '1, {
            what, ": stream status"});
  reg_check(ring_reg(0, OffRingStatus), 32'h04, 32'hF5, {what, ": ring status"});

  reg_write(RegFaultStatus, 32'h3F_FFFF);
  reg_write(ring_reg(0, OffRingCtrl), 32'h1);
  reg_write(RegCtrl, 32'h1);
endtask

// first R beat of a watched read and the pready of a DESC_CONS write of ring 0, on one count
bit cons_watch = 0;
longint unsigned cons_beat_cycle = 0;
longint unsigned cons_pready_cycle = 0;

always @(posedge clk) begin
  if (cons_watch) begin
    if (cons_beat_cycle == 0 && axi_rsp.r_valid && axi_req.r_ready &&
        axi_rsp.r_id == 4'(StreamDesc0))
      cons_beat_cycle = review_cycle;
    if (cons_pready_cycle == 0 && apb_req.psel && apb_req.penable && apb_req.pwrite &&
        apb_req.paddr == ring_reg(0, OffDescCons) && apb_rsp.pready)
      cons_pready_cycle = review_cycle;
  end
end

// A descriptor with a wrong data ID, read with a fixed latency, and a DESC_CONS write whose
// pready falls a swept distance after its header beat. A header taken two or more cycles
// before the pready raises the data ID source, a later one raises nothing.
task automatic cons_boundary_trial(int delay, output int distance);
  string what;
  logic [31:0] data;
  bit checked;
  hd_scene scene;
  wait_records(300_000);
  while (!bus_quiet(1'b1)) @(posedge clk);
  reg_write(RegFaultStatus, 32'h3F_FFFF);
  wait_pair_idle();
  consumer_run = 0;
  reg_write(RegCtrl, 32'h0);
  mem.ar_ready_percent = 100;
  mem.set_read_latency(desc_base(0) + 64 * longint'(desc_prod[0] % 16), 64, 300);
  cons_beat_cycle = 0;
  cons_pready_cycle = 0;
  cons_watch = 1;
  scene = take_scene();
  submit(0, scene_desc(scene), scene, 8'h13, CorruptId);
  while (mem.reads_outstanding == 0) @(posedge clk);
  reg_write(ring_reg(0, OffRingCtrl), 32'h0);
  repeat (delay) @(posedge clk);
  reg_read(ring_reg(0, OffDescCons), data);
  reg_write(ring_reg(0, OffDescCons), data);
  while (mem.reads_outstanding > 0) @(posedge clk);
  repeat (50) @(posedge clk);
  cons_watch = 0;
  mem.clear_read_latency();
  mem.ar_ready_percent = 90;
  distance = int'(cons_pready_cycle) - int'(cons_beat_cycle);
  what = $sformatf("DESC_CONS pready %0d cycles after the header beat", distance);
  reg_read(RegFaultStatus, data);
  checked = data[FsE2eId];
  $display("%s: data ID source %0d", what, checked);
  if (checked != (distance >= 2)) fail({what, ": header checked against the rule"});
  if ((data & ~32'(1 << FsE2eId) & 32'h3F) != 0) fail({what, ": another E2E or AXI source"});
  reg_write(RegFaultStatus, 32'h3F_FFFF);
  reg_write(ring_reg(0, OffRingCtrl), 32'h1);
  reg_write(RegCtrl, 32'h1);
  consumer_run = 1;
endtask

task automatic cons_boundary_sweep();
  int distance;
  int first;
  bit met[2] = '{0, 0};
  cons_boundary_trial(0, first);
  for (int step = -3; step <= 3; step++) begin
    if (step - first + 1 < 0) continue;
    cons_boundary_trial(step - first + 1, distance);
    if (distance == 1) met[0] = 1;
    if (distance == 2) met[1] = 1;
  end
  if (!met[0] || !met[1]) fail("DESC_CONS sweep missed the boundary of the header check");
endtask

task automatic test_review_desc_drop();
  bring_up(1, 4);
  consumer_run = 1;
  for (int r = 0; r < 4; r++) submit_scene(r);
  // the error beat is dropped, so the read of the recovery is clean and its job runs
  desc_drop_trial(1'b0, CorruptReadError, 8'h00, 32'(1 << FsAxiRead));
  desc_drop_trial(1'b1, CorruptReadError, 8'h00, 32'(1 << FsAxiRead));
  desc_drop_trial(1'b1, CorruptId, 8'h13, 32'(1 << FsE2eId));
  desc_drop_trial(1'b1, CorruptCrc, 8'h11, 32'h0);
  desc_drop_trial(1'b0, CorruptNone, 8'h00, 32'h0);
  cons_boundary_sweep();
  for (int r = 0; r < 4; r++) submit_scene(r);
  wait_records(300_000);
  check_rings_done();
endtask

string review_test_names[$] = '{
    "review_cb_drain",
    "review_stray_clear",
    "review_crc_clear",
    "review_safe_accept",
    "review_bus_bound",
    "review_desc_drop"
};

`HD_TB_TEST(review_cb_drain)
`HD_TB_TEST(review_stray_clear)
`HD_TB_TEST(review_crc_clear)
`HD_TB_TEST(review_safe_accept)
`HD_TB_TEST(review_bus_bound)
`HD_TB_TEST(review_desc_drop)
