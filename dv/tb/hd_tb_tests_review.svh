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
  if (status[FsBusTimeout]) fail($sformatf("bus timeout with the last handshake in cycle %0d", again));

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

string review_test_names[$] = '{
    "review_cb_drain",
    "review_stray_clear",
    "review_crc_clear",
    "review_safe_accept",
    "review_bus_bound"
};

`HD_TB_TEST(review_cb_drain)
`HD_TB_TEST(review_stray_clear)
`HD_TB_TEST(review_crc_clear)
`HD_TB_TEST(review_safe_accept)
`HD_TB_TEST(review_bus_bound)
