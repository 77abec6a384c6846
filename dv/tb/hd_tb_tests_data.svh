// header fields of one object as the host writes it
typedef struct packed {
  int counter;
  logic [31:0] id_xor;
  int length_delta;
  logic [31:0] flags;
  int flip_byte;
  bit tail;
  int error_beat;
} object_edit_t;

// counter -1 takes the host's next counter
function automatic object_edit_t plain_edit();
  object_edit_t edit = '0;
  edit.counter = -1;
  edit.flip_byte = -1;
  edit.error_beat = -1;
  return edit;
endfunction

function automatic bytes_t edited_object(logic [31:0] data_id, logic [15:0] counter,
                                         const ref bytes_t payload, input object_edit_t edit);
  bytes_t object;
  for (int i = 0; i < 16; i++) object.push_back(8'h00);
  put_le(object, 0, data_id ^ edit.id_xor, 4);
  put_le(object, 4, 32'(counter), 2);
  put_le(object, 6, 32'(int'(payload.size()) + edit.length_delta), 2);
  put_le(object, 8, edit.flags, 4);
  foreach (payload[i]) object.push_back(payload[i]);
  put_le(object, 12, crc32(object), 4);
  if (edit.flip_byte >= 0) object[edit.flip_byte] ^= 8'h10;
  // the rest of the last beat, which the crc does not cover
  if (edit.tail) begin
    while (object.size() % BusBytes != 0) object.push_back(8'(8'h81 + 8'(object.size())));
  end
  return object;
endfunction

// last beat of a scene's snapshot block, whose shape is the build's target job
localparam int SnapLastBeat = (16 + 4 * Cfg.NumCh * (Cfg.NumCh == 16 ? 32 : 16) - 1) / BusBytes;

// first failing check in the order AXI error, CRC, data ID, length; the counter comes last
function automatic corrupt_e first_failure(object_edit_t edit);
  if (edit.error_beat >= 0) return CorruptReadError;
  if (edit.flip_byte >= 0) return CorruptCrc;
  if (edit.id_xor != 0) return CorruptId;
  if (edit.length_delta != 0) return CorruptLength;
  return CorruptNone;
endfunction

// stream state of every ring as the host predicts it
hd_stream_model data_desc[4];
hd_stream_model data_snap[4];
bit data_counter_off[4];
bit w_x_check = 0;

always @(posedge clk) begin
  if (w_x_check && rst_n && axi_req.w_valid && $isunknown(axi_req.w_data)) begin
    fail("record write data unknown");
  end
end

task automatic data_bring_up(int bank_count);
  bring_up(bank_count, 4);
  consumer_run = 1;
  for (int r = 0; r < 4; r++) begin
    data_desc[r] = new();
    data_snap[r] = new();
    data_counter_off[r] = 0;
  end
endtask

function automatic void place_object(longint unsigned addr, logic [31:0] data_id,
                                     logic [15:0] counter, const ref bytes_t payload,
                                     input object_edit_t edit, input bit mark);
  bytes_t object = edited_object(data_id, counter, payload, edit);
  int beats = (object.size() + BusBytes - 1) / BusBytes;
  for (int b = 0; b < beats; b++) begin
    mem.read_error.delete(addr + longint'(b * BusBytes));
    mem.marked_beats.delete(addr + longint'(b * BusBytes));
  end
  mem.write_bytes(addr, object);
  if (edit.error_beat >= 0) begin
    mem.set_read_error(addr + longint'(edit.error_beat * BusBytes), AxiRespSlvErr);
  end
  if (!mark) return;
  // a crc fault shows after the last beat, the header checks after the first
  if (first_failure(edit) == CorruptCrc) mem.mark_beat(addr + longint'((beats - 1) * BusBytes));
  else mem.mark_beat(addr);
endfunction

// one job with its objects edited, its fault code predicted by the stream models
task automatic place_edited(int ring, hd_desc_t desc, hd_scene scene, logic [7:0] config_fault,
                            object_edit_t desc_edit, object_edit_t snap_edit, bit mark = 0,
                            logic [23:0] addr_hi_junk = '0, int misalign = 0);
  logic [15:0] index = desc_prod[ring];
  longint unsigned slot_addr = desc_base(ring) + 64 * longint'(index % (1 << ring_size_log2[ring]));
  longint unsigned block_addr = snap_addr(ring, index);
  logic [15:0] desc_count, snap_count;
  logic [7:0] fault = FaultNone;
  bytes_t payload;
  bit counter_fails;
  int code;
  hd_expect job = new();

  while (16'(index - host_cons[ring]) >= 16'(1 << ring_size_log2[ring])) @(posedge clk);

  desc.tag = {8'(ring), 8'hDA, index};
  desc.snap_addr_lo = 32'(block_addr) + 32'(misalign);
  desc.snap_addr_hi = {addr_hi_junk, 8'(block_addr >> 32)};
  desc_count = desc_counter[ring];
  snap_count = snap_counter[ring];
  if (desc_edit.counter >= 0) desc_count = 16'(desc_edit.counter);
  else desc_counter[ring]++;
  if (snap_edit.counter >= 0) snap_count = 16'(snap_edit.counter);
  else snap_counter[ring]++;

  // fault code
  code = data_desc[ring].check(desc_count, first_failure(desc_edit), counter_fails);
  if (code != 0) fault = {4'h1, 4'(code)};
  else fault = config_fault;
  if (fault != FaultNone) begin
    data_snap[ring].pending++;
  end else begin
    if (data_counter_off[ring]) data_snap[ring].valid = 0;
    code = data_snap[ring].check(snap_count, first_failure(snap_edit), counter_fails);
    if (code != 0) fault = {4'h2, 4'(code)};
  end

  // objects
  payload = scene_payload(scene, desc.num_virt, desc.num_snap);
  place_object(block_addr, stream_id(StreamSnap0 + ring), snap_count, payload, snap_edit,
               mark && fault[7:4] == 4'h2);
  payload.delete();
  for (int b = 0; b < 48; b++) payload.push_back(desc[8*b+:8]);
  place_object(slot_addr, stream_id(StreamDesc0 + ring), desc_count, payload, desc_edit,
               mark && fault[7:4] == 4'h1);

  job.ring  = ring;
  job.index = index;
  job.tag   = desc.tag;
  job.fault = fault;
  if (fault == FaultNone) begin
    job.scene = scene;
    job.num_basis = desc.num_basis;
    job.num_angles = desc.num_angles;
    job.cw_count = desc.cw_count;
  end
  model.expect_job(job);
  $display("ring %0d index %0d: counters %04x %04x, fault %02x expected", ring, index, desc_count,
           snap_count, fault);
  desc_prod[ring]++;
  submitted++;
  reg_write(ring_reg(ring, OffDescProd), 32'(desc_prod[ring]));
endtask

task automatic place_scene(int ring, object_edit_t desc_edit, object_edit_t snap_edit,
                           bit mark = 0);
  hd_scene scene = take_scene();
  place_edited(ring, scene_desc(scene), scene, FaultNone, desc_edit, snap_edit, mark);
endtask

task automatic place_plain(int ring);
  place_scene(ring, plain_edit(), plain_edit());
endtask

// a job of the given shape whose record is checked for its structure only
task automatic place_shape(int ring, logic [7:0] config_fault, int num_ch, int num_basis,
                           int num_angles, int num_sub, int num_snap, int num_virt, int bank = 0,
                           int misalign = 0);
  hd_desc_t desc = '0;
  object_edit_t snap_edit = plain_edit();
  desc.num_ch = 8'(num_ch);
  desc.num_basis = 8'(num_basis);
  desc.num_angles = 8'(num_angles);
  desc.num_sub = 8'(num_sub);
  desc.num_snap = 8'(num_snap);
  desc.num_virt = 8'(num_virt);
  desc.cw_count = 16'(Cfg.BankCodewords);
  desc.bank = 8'(bank);
  desc.flags = 8'h02;
  desc.thr_frac = 16'h2000;
  snap_edit.tail = 1;
  place_edited(ring, desc, take_scene(), config_fault, plain_edit(), snap_edit, 0, '0, misalign);
  model.rings[ring].expected[int'(desc_prod[ring]-16'd1)].scene = null;
endtask

// stream STATUS against the model: reference, skip count and valid
task automatic check_stream(int ring, bit snapshot, string what);
  hd_stream_model stream = snapshot ? data_snap[ring] : data_desc[ring];
  int number = snapshot ? StreamSnap0 + ring : StreamDesc0 + ring;
  logic [31:0] expected = {7'h0, stream.valid, 8'(stream.skip), stream.reference};
  logic [31:0] mask = (stream.pending == 0) ? 32'h1FF_FFFF : 32'h100_FFFF;
  if (!stream.valid) mask = 32'h100_0000;
  reg_check(stream_reg(number, OffStreamStatus), expected, mask, $sformatf(
            "%s: stream %0d STATUS", what, number));
endtask

task automatic data_wait(string what);
  wait_records(400_000);
  repeat (100) @(posedge clk);
  $display("%s: records in", what);
endtask

// fields the engine must ignore, and bytes the crc must not cover
task automatic format_ignored();
  object_edit_t desc_edit = plain_edit();
  object_edit_t snap_edit = plain_edit();
  hd_scene scene;
  hd_desc_t desc;

  desc_edit.flags = 32'hFFFF_FFFF;
  snap_edit.flags = 32'hA5A5_5A5A;
  place_scene(0, desc_edit, snap_edit);

  scene = take_scene();
  desc = scene_desc(scene);
  desc.reserved = {6{32'hC3A5_9617}};
  place_edited(1, desc, scene, FaultNone, plain_edit(), plain_edit(), 0, 24'hABCDEF);

  // a block whose last beat is part filled, and one that a scene gives
  place_shape(2, FaultNone, 4, 2, 1, 1, 5, 5);
  snap_edit = plain_edit();
  snap_edit.tail = 1;
  place_scene(2, plain_edit(), snap_edit);

  scene = take_scene();
  desc = scene_desc(scene);
  desc.reserved = {6{32'h0F1E_2D3C}};
  desc_edit.flags = 32'h8000_0003;
  snap_edit.flags = 32'h0000_0100;
  place_edited(3, desc, scene, FaultNone, desc_edit, snap_edit, 0, 24'hFFFFFF);
  data_wait("ignored fields");
  reg_check(RegFaultStatus, 32'h0, EverySource, "FAULT_STATUS after objects with ignored fields");
endtask

// bytes of the header changed after the crc was computed
task automatic format_header_crc();
  object_edit_t edit = plain_edit();
  int unsigned  marks;
  wait_pair_idle();

  edit.flip_byte = 8;
  marks = mem.mark_count;
  place_scene(1, plain_edit(), edit, 1);
  expect_pair(marks, "snapshot flags changed after the crc");
  place_plain(1);
  place_scene(0, edit, plain_edit());
  place_plain(0);
  edit.flip_byte = 13;
  place_scene(2, edit, plain_edit());
  place_plain(2);
  edit.flip_byte = 4;
  place_scene(3, plain_edit(), edit);
  place_plain(3);
  data_wait("header bytes");
  for (int r = 0; r < 4; r++) begin
    check_stream(r, 0, "header bytes");
    check_stream(r, 1, "header bytes");
  end
endtask

// objects failing several checks at once name the first in the order of the specification
task automatic format_order();
  object_edit_t edit;
  logic [31:0] data;
  wait_pair_idle();

  for (int object = 0; object < 2; object++) begin
    int ring = object;
    for (int variant = 0; variant < 4; variant++) begin
      hd_stream_model stream = (object == 0) ? data_desc[ring] : data_snap[ring];
      edit = plain_edit();
      edit.counter = int'(stream.reference);
      if (variant < 3) edit.length_delta = -4;
      if (variant < 2) edit.id_xor = 32'h0001_0000;
      if (variant < 1) edit.flip_byte = 20;
      if (object == 0) place_scene(ring, edit, plain_edit());
      else place_scene(ring, plain_edit(), edit);
    end
    place_plain(ring);
  end
  data_wait("fault order");

  // an AXI error on the header beat hides every other fault of its object, one on the last beat
  // only the CRC fault, because the header's faults were signalled before it
  for (int variant = 0; variant < 4; variant++) begin
    logic [31:0] expected;
    int object = variant % 2;
    int ring = 2 + object;
    int last_beat = (object == 0) ? 64 / BusBytes - 1 : SnapLastBeat;
    clear_faults();
    edit = plain_edit();
    edit.error_beat = (variant < 2) ? 0 : last_beat;
    edit.flip_byte = 20;
    edit.id_xor = 32'h0000_0001;
    edit.length_delta = 4;
    edit.counter = int'((object == 0) ? data_desc[ring].reference : data_snap[ring].reference);
    if (object == 0) place_scene(ring, edit, plain_edit());
    else place_scene(ring, plain_edit(), edit);
    data_wait("AXI error with other faults");
    expected = 32'(1 << FsAxiRead);
    if (edit.error_beat != 0) begin
      expected |= 32'(1 << FsE2eCounter) | 32'(1 << FsE2eId) | 32'(1 << FsE2eLength);
    end
    reg_read(RegFaultStatus, data);
    if ((data & 32'h3F) != expected) begin
      fail($sformatf(
           "AXI error on beat %0d of a %s with other faults: FAULT_STATUS %08x, expected %08x",
           edit.error_beat,
           object == 0 ? "descriptor" : "snapshot",
           data,
           expected
           ));
    end
    place_plain(ring);
  end

  // SLVERR on the last beat of a snapshot block poisons that job alone
  edit = plain_edit();
  edit.error_beat = SnapLastBeat;
  place_scene(1, plain_edit(), edit);
  place_plain(1);
  for (int r = 0; r < 4; r++) if (r != 1) place_plain(r);
  place_plain(1);
  data_wait("SLVERR on the last beat");
  for (int r = 0; r < 4; r++) begin
    check_stream(r, 0, "fault order");
    check_stream(r, 1, "fault order");
  end
endtask

// the jump and age rules at their boundary of 2^15, a jump on an object that also fails its crc,
// and a wrap inside a window of 4
task automatic format_counters();
  object_edit_t edit;
  logic [15:0] base;

  // snapshot stream of ring 2, then descriptor stream of ring 3
  for (int object = 0; object < 2; object++) begin
    int ring = 2 + object;
    hd_stream_model stream = (object == 0) ? data_snap[ring] : data_desc[ring];
    for (int step = 0; step < 6; step++) begin
      logic [15:0] offsets[6] = '{16'h7FFF, 16'h8000, 16'h8000, 16'h0001, 16'h0064, 16'h0002};
      edit = plain_edit();
      edit.counter = int'(16'(stream.reference + offsets[step]));
      if (step == 4) edit.flip_byte = 40;
      if (object == 0) place_scene(ring, plain_edit(), edit);
      else place_scene(ring, edit, plain_edit());
      data_wait($sformatf("counter step %0d of stream %0d", step, object == 0 ? 6 : 3));
      check_stream(ring, object == 0, $sformatf("counter step %0d", step));
    end
    if (object == 0) snap_counter[ring] = stream.reference + 16'd1;
    else desc_counter[ring] = stream.reference + 16'd1;
  end

  // ring 0 with a window of 4 after a resync near the wrap
  reg_write(stream_reg(StreamDesc0, OffStreamCtrl), 32'h8000_0104);
  reg_write(stream_reg(StreamSnap0, OffStreamCtrl), 32'h8000_0104);
  data_desc[0].clear();
  data_snap[0].clear();
  data_desc[0].window = 4;
  data_snap[0].window = 4;
  base = 16'hFFFE;
  for (int step = 0; step < 4; step++) begin
    logic [15:0] offsets[4] = '{16'h0000, 16'h0004, 16'h0009, 16'h000A};
    object_edit_t snap_edit = plain_edit();
    edit = plain_edit();
    edit.counter = int'(16'(base + offsets[step]));
    snap_edit.counter = int'(16'(base + 16'd1 + offsets[step]));
    place_scene(0, edit, snap_edit);
    data_wait($sformatf("window 4 step %0d", step));
    check_stream(0, 0, $sformatf("window 4 step %0d", step));
    check_stream(0, 1, $sformatf("window 4 step %0d", step));
  end
  desc_counter[0] = data_desc[0].reference + 16'd1;
  snap_counter[0] = data_snap[0].reference + 16'd1;
  place_plain(0);

  // counter check off on the snapshot stream of ring 1: a repeat, an older counter and a jump pass
  reg_write(stream_reg(StreamSnap0 + 1, OffStreamCtrl), 32'h001);
  data_counter_off[1] = 1;
  base = data_snap[1].reference;
  for (int step = 0; step < 3; step++) begin
    logic [15:0] offsets[3] = '{16'h0000, 16'hFFFD, 16'h0064};
    edit = plain_edit();
    edit.counter = int'(16'(base + offsets[step]));
    place_scene(1, plain_edit(), edit);
  end
  data_wait("counter check off");
  check_stream(1, 1, "counter check off");
  reg_write(stream_reg(StreamSnap0 + 1, OffStreamCtrl), 32'h101);
  data_counter_off[1] = 0;
  edit = plain_edit();
  edit.counter = int'(16'(base + 16'h0065));
  place_scene(1, plain_edit(), edit);
  place_scene(1, plain_edit(), edit);
  snap_counter[1] = base + 16'h0066;
  place_plain(1);
  data_wait("counter check on again");
  check_stream(1, 1, "counter check on again");
endtask

// a skip count held at SKIP_LIMIT raises the resync source and widens the window no further
task automatic format_skip_limit();
  object_edit_t edit = plain_edit();
  logic [31:0] data;
  for (int r = 0; r < 4; r++) begin
    data_desc[r].skip_limit = 3;
    data_snap[r].skip_limit = 3;
  end
  reg_write(RegSkipLimit, 32'h3);
  clear_faults();
  edit.flip_byte = 40;
  for (int j = 0; j < 4; j++) begin
    place_scene(2, plain_edit(), edit);
    if (j == 2) begin
      data_wait("skip count at the limit");
      reg_read(RegFaultStatus, data);
      if (!data[FsE2eResync]) fail("skip count at SKIP_LIMIT raised no resync fault");
      check_stream(2, 1, "skip count at the limit");
    end
  end
  place_plain(2);
  place_plain(2);
  data_wait("after the skip limit");
  check_stream(2, 1, "after the skip limit");

  // five jobs poisoned before their fetch count as no more than the limit
  edit = plain_edit();
  edit.flip_byte = 40;
  for (int j = 0; j < 5; j++) place_scene(3, edit, plain_edit());
  place_plain(3);
  place_plain(3);
  data_wait("poisoned jobs above the limit");
  check_stream(3, 1, "poisoned jobs above the limit");

  // a RESYNC clears a skip count held at the limit, and any counter then commits
  edit = plain_edit();
  edit.flip_byte = 40;
  for (int j = 0; j < 3; j++) place_scene(1, plain_edit(), edit);
  data_wait("skip count before the resync");
  check_stream(1, 1, "skip count before the resync");
  reg_write(stream_reg(StreamSnap0 + 1, OffStreamCtrl), 32'h8000_0101);
  data_snap[1].clear();
  reg_check(stream_reg(StreamSnap0 + 1, OffStreamStatus), 32'h0, 32'h1FF_0000,
            "skip count and valid after the resync");
  snap_counter[1] = data_snap[1].reference - 16'h1234;
  place_plain(1);
  place_plain(1);
  data_wait("after the resync");
  check_stream(1, 1, "after the resync");
  reg_write(RegSkipLimit, 32'h10);
  for (int r = 0; r < 4; r++) begin
    data_desc[r].skip_limit = 16;
    data_snap[r].skip_limit = 16;
  end
endtask

// descriptor at a limit runs, one past it or breaking two rules gets the first code in order
task automatic format_limits();
  int n = Cfg.NumCh;
  int slot_virt = (Cfg.NumCh == 16) ? 25 : 13;
  int slot_snap = (Cfg.NumCh == 16) ? 41 : 20;

  // at the slot capacity with L at its maximum, and the smallest product above it
  place_shape(0, FaultNone, 1, 1, 1, 1, Cfg.MaxSnap, Cfg.SlotSamples / Cfg.MaxSnap);
  place_shape(0, FaultCfgSlot, 1, 1, 1, 1, slot_snap, slot_virt);

  // S at V - N + 1 with V above N, and one more
  place_shape(1, FaultNone, n / 2, 1, 1, 9, 16, n / 2 + 8);
  place_shape(1, FaultCfgSubarray, n / 2, 1, 1, 10, 16, n / 2 + 8);

  // two rules broken at once
  place_shape(2, FaultCfgRange, Cfg.NumBasis, Cfg.NumBasis + 1, 1, 1, 4, Cfg.NumBasis);
  place_shape(2, FaultCfgBasis, 2, 3, 1, 1, Cfg.SlotSamples / Cfg.MaxVirt + 1, Cfg.MaxVirt);
  place_shape(2, FaultCfgSlot, 1, 1, 1, 16, Cfg.SlotSamples / Cfg.MaxVirt + 1, Cfg.MaxVirt);
  place_shape(3, FaultCfgBasis, 2, 3, 1, 1, 4, 4, 1);
  place_shape(3, FaultCfgSubarray, 4, 1, 1, 2, 4, 4, 1);
  place_shape(3, FaultCfgSubarray, 4, 1, 1, 2, 4, 4, 0, 4);
  place_shape(3, FaultCfgAlign, 4, 1, 1, 1, 4, 4, 1, 4);
  place_shape(3, FaultBankInvalid, 4, 1, 1, 1, 4, 4, 1);
  for (int r = 0; r < 4; r++) place_plain(r);
  data_wait("limits");
endtask

task automatic test_format();
  data_bring_up(1);
  for (int r = 0; r < 4; r++) place_plain(r);
  data_wait("first jobs");
  format_ignored();
  format_header_crc();
  format_order();
  format_counters();
  format_skip_limit();
  format_limits();
  for (int r = 0; r < 4; r++) place_plain(r);
  data_wait("last jobs");
  check_rings_done();
endtask

// plateaus of equal codewords and peaks at the codebook edge, against the model
bytes_t corner_words;

task automatic start_codebook_object(int bank, bytes_t payload);
  object_edit_t edit = plain_edit();
  bytes_t object;
  edit.flags = 32'h5A5A_0001;
  edit.tail = 1;
  object = edited_object(stream_id(StreamCodebook), cb_counter, payload, edit);
  cb_counter++;
  mem.write_bytes(cb_addr(bank), object);
  reg_write(RegCbAddrLo, 32'(cb_addr(bank)));
  reg_write(RegCbAddrHi, 32'(cb_addr(bank) >> 32));
  reg_write(RegCbCmd, 32'h8000_0000 | 32'(bank));
endtask

task automatic load_bank(int bank, hd_case_file source);
  corner_words = words_to_bytes(source.codebook);
  mem.latency_min = 2000;
  mem.latency_max = 2000;
  start_codebook_object(bank, corner_words);
  reg_poll(RegBankStatus, 32'(3 << (2 * bank)), 32'(1 << (2 * bank)), 20_000, "bank LOADING");
  mem.latency_min = 100;
  mem.latency_max = 400;
  finish_codebook(bank, 1'b1);
  reg_check(RegCbCmd, 32'(bank), 32'h4000_0003, "CB_CMD names the last bank");
endtask

// the strongest peak exactly as the model gives it, offsets included
task automatic check_corner(int ring, logic [15:0] record_index, hd_scene scene);
  string  where = $sformatf("corner scene %0d", scene.id);
  bytes_t data;
  int index, offset;
  if (!model.rings[ring].accepted.exists(int'(record_index))) return;
  data = model.rings[ring].accepted[int'(record_index)];
  if (data[22] != 8'h00) return;
  index  = int'(get_le(data, 32, 2));
  offset = int'($signed(16'(get_le(data, 34, 2))));
  $display("%s: peak %0d offset %0d edge %0d, model %0d %0d %0d", where, index, offset,
           data[27][0], scene.peak_index[0], scene.peak_offset[0], scene.peak_edge[0]);
  if (data[25] != 8'(scene.peak_count)) begin
    fail($sformatf("%s: %0d peaks, model %0d", where, data[25], scene.peak_count));
  end else if (index != scene.peak_index[0] || offset != scene.peak_offset[0] ||
               data[27][0] != scene.peak_edge[0][0]) begin
    fail($sformatf(
         "%s: peak %0d offset %0d edge %0d, model %0d %0d %0d",
         where,
         index,
         offset,
         data[27][0],
         scene.peak_index[0],
         scene.peak_offset[0],
         scene.peak_edge[0]
         ));
  end
endtask

task automatic submit_corner(int ring, hd_scene scene, logic [7:0] fault,
                             output logic [15:0] index);
  hd_desc_t desc = scene_desc(scene);
  desc.bank = 8'd1;
  index = desc_prod[ring];
  submit(ring, desc, scene, fault);
endtask

// A single flip is corrected on every read, since nothing writes it back. A double flip read
// while a reload of its bank is queued leaves that load queued, and the bank ends VALID.
task automatic corner_ecc_queued(hd_scene scene);
  int address = WordsPerCodeword * 10;
  logic [15:0] first, second;
  logic [15:0] held;

  wait_quiet();
  clear_faults();
  reg_write(RegEccCorr, 32'h0);
  reg_write(RegEccUncorr, 32'h0);
  flip_checked(1, address, 9);
  submit_corner(2, scene, FaultNone, first);
  submit_corner(3, scene, FaultNone, second);
  wait_quiet();
  check_corner(2, first, scene);
  check_corner(3, second, scene);
  reg_check(RegEccCorr, 32'h2, '1, "single flip read twice: ECC_CORR");
  reg_check(RegEccLast, ecc_location(1, address, 0), EccLastMask, "single flip: ECC_LAST");
  flip_checked(1, address, 9);

  // the job is admitted, then the load is queued behind it, then the job reads the word
  clear_faults();
  flip_checked(1, address, 32 + 2);
  flip_checked(1, address, 32 + 20);
  mem.latency_min = 3000;
  mem.latency_max = 3000;
  submit_corner(0, scene, FaultEccUncorr, held);
  wait_admitted(0, held);
  start_codebook_object(1, corner_words);
  reg_check(RegCbCmd, 32'h4000_0000, 32'h4000_0000, "reload queued behind the job");
  reg_check(RegBankStatus, 32'h0, 32'hC, "bank 1 not VALID once the reload is queued");
  mem.latency_min = 100;
  mem.latency_max = 400;
  wait_quiet();
  finish_codebook(1, 1'b1);
  reg_check(RegEccUncorr, 32'h1, '1, "double flip with a queued load: ECC_UNCORR");
  reg_check(RegEccLast, ecc_location(1, address, 1), EccLastMask,
            "double flip with a queued load: ECC_LAST");
  submit_corner(1, scene, FaultNone, first);
  wait_quiet();
  check_corner(1, first, scene);
  check_rings_done();
endtask

// a load with an AXI error on a middle beat raises no CRC fault, but its header's data ID fault stands
task automatic corner_load_axi_error(hd_scene scene);
  object_edit_t edit = plain_edit();
  bytes_t object;
  logic [15:0] index;
  wait_quiet();
  clear_faults();
  edit.flip_byte = 100;
  edit.id_xor = 32'h0000_0100;
  edit.error_beat = 7;
  object = edited_object(stream_id(StreamCodebook), cb_counter, corner_words, edit);
  cb_counter++;
  mem.write_bytes(cb_addr(1), object);
  mem.set_read_error(cb_addr(1) + longint'(7 * BusBytes), AxiRespSlvErr);
  reg_write(RegCbAddrLo, 32'(cb_addr(1)));
  reg_write(RegCbAddrHi, 32'(cb_addr(1) >> 32));
  reg_write(RegCbCmd, 32'h8000_0001);
  finish_codebook(1, 1'b0);
  reg_check(RegFaultStatus, 32'(1 << FsAxiRead) | 32'(1 << FsCbLoad) | 32'(1 << FsE2eId), 32'h23F,
            "load with an AXI error: sources");
  submit_corner(0, scene, FaultBankInvalid, index);
  wait_quiet();
  clear_faults();
  start_codebook_object(1, corner_words);
  finish_codebook(1, 1'b1);
  submit_corner(1, scene, FaultNone, index);
  wait_quiet();
  check_corner(1, index, scene);
  check_rings_done();
endtask

// a word with a single flip in one sample and a double flip in another reports one uncorrectable
// read, and a job admitted with it that does not read the word finishes clean
task automatic corner_ecc(hd_scene scene);
  int codeword = Cfg.BankCodewords - 8;
  int address = WordsPerCodeword * codeword;
  hd_desc_t desc = scene_desc(scene);
  logic [15:0] index;

  wait_quiet();
  clear_faults();
  reg_write(RegEccCorr, 32'h0);
  reg_write(RegEccUncorr, 32'h0);
  check_layout(0, address, 0);
  flip_checked(0, address, 5);
  flip_checked(0, address, 32 + 3);
  flip_checked(0, address, 32 + 17);
  submit(0, desc, scene, FaultEccUncorr);
  desc.cw_count = 16'(codeword);
  submit(1, desc, scene, FaultNone);
  index = desc_prod[1] - 16'd1;
  model.rings[1].expected[int'(index)].scene = null;
  model.rings[1].expected[int'(index)].num_basis = desc.num_basis;
  model.rings[1].expected[int'(index)].num_angles = desc.num_angles;
  model.rings[1].expected[int'(index)].cw_count = desc.cw_count;
  wait_quiet();
  reg_check(RegEccUncorr, 32'h1, '1, "mixed flips: ECC_UNCORR");
  reg_check(RegEccCorr, 32'h0, '1, "mixed flips: ECC_CORR");
  reg_check(RegEccLast, ecc_location(0, address, 1), EccLastMask, "mixed flips: ECC_LAST");
  reg_check(RegFaultStatus, 32'(1 << FsEccUncorr), 32'(1 << FsEccUncorr) | 32'(1 << FsEccCorr),
            "mixed flips: sources");
  reg_check(RegBankStatus, 32'h0, 32'h3, "mixed flips: bank 0 INVALID");
  submit(2, scene_desc(scene), scene, FaultBankInvalid);
  wait_quiet();
  check_rings_done();
endtask

task automatic test_corner();
  hd_case_file corner_cases = new();
  hd_case_file rank_cases = new();
  string corner_path = {"dv/tests/cases/corner_", BuildName, ".txt"};
  int ring_of[$];
  logic [15:0] index_of[$];

  void'($value$plusargs("CORNER_CASES=%s", corner_path));
  if (corner_cases.load(corner_path) == 0) fail("no corner scenes");
  void'(rank_cases.load({"dv/tests/cases/rank_", BuildName, ".txt"}));
  bring_up(1, 4);
  consumer_run = 1;
  w_x_check = 1;
  load_bank(1, corner_cases);

  foreach (corner_cases.scenes[i]) begin
    hd_scene  scene = corner_cases.scenes[i];
    hd_desc_t desc = scene_desc(scene);
    desc.bank = 8'd1;
    ring_of.push_back(i % 4);
    index_of.push_back(desc_prod[i%4]);
    submit(i % 4, desc, scene, FaultNone);
  end
  foreach (rank_cases.scenes[i]) submit_scene(i % 4, rank_cases.scenes[i]);
  wait_records(400_000);
  check_rings_done();

  foreach (corner_cases.scenes[i]) begin
    check_corner(ring_of[i], index_of[i], corner_cases.scenes[i]);
  end
  w_x_check = 0;
  // a zero channel gives a low rank, which the uncorrectable record must not show
  corner_ecc(rank_cases.scenes[1]);
  corner_ecc_queued(corner_cases.scenes[1]);
  corner_load_axi_error(corner_cases.scenes[1]);
endtask

`HD_TB_TEST(format)
`HD_TB_TEST(corner)
