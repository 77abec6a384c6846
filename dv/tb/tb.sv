// test code widens indices into 64-bit addresses and runs blocking processes on the clock
/* verilator lint_off WIDTHEXPAND */
/* verilator lint_off WIDTHTRUNC */
/* verilator lint_off BLKSEQ */
/* verilator lint_off PROCASSINIT */
/* verilator lint_off UNUSEDSIGNAL */
/* verilator lint_off UNUSEDPARAM */
/* verilator lint_off SYNCASYNCNET */
module tb;
  import hd_pkg::*;
  import hd_reg_pkg::*;
  import hd_tb_pkg::*;

`ifdef HD_SMALL
  localparam hd_cfg_t Cfg = HdCfgSmall;
  typedef hd_axi128_req_t axi_req_t;
  typedef hd_axi128_rsp_t axi_rsp_t;
  localparam string BuildName = "small";
  localparam logic [31:0] ResetCredit = 32'h5;
  localparam logic [31:0] ResetAdmitWindow = 32'h03B0_FFFF;
`else
  localparam hd_cfg_t Cfg = HdCfgLarge;
  typedef hd_axi256_req_t axi_req_t;
  typedef hd_axi256_rsp_t axi_rsp_t;
  localparam string BuildName = "large";
  localparam logic [31:0] ResetCredit = 32'h4;
  localparam logic [31:0] ResetAdmitWindow = 32'h06E0_0834;
`endif
  localparam logic [31:0] ResetRankFloor = 32'h40;
  localparam logic [31:0] EverySource = 32'h3F_FFFF;

  localparam int unsigned BusBytes = Cfg.AxiDataW / 8;
  localparam int unsigned LongRecordBeats = 11;
  localparam int unsigned LongRecordBytes = 64 + 4 * Cfg.NumAngles * (Cfg.NumCh + 1);
  localparam int unsigned LongSlotBytes = Cfg.NumCh == 16 ? 512 : 256;
  localparam int unsigned CodebookBytes = Cfg.BankCodewords * Cfg.NumCh * 4;


  // clock, reset and cycle count
  logic clk = 1'b0;
  logic rst_n = 1'b1;

  // a falling edge before the first clock edge, so the reset acts asynchronously from the start
  initial #1 rst_n = 1'b0;
  longint unsigned cycle = 0;
  longint unsigned timeout_cycles = 2_000_000;

  always #5 clk = ~clk;

  always @(posedge clk) begin
    cycle++;
    if (cycle > timeout_cycles) begin
      $display("ERROR: watchdog expired after %0d cycles", cycle);
      $display("TEST FAILED");
      $fatal(1, "watchdog");
    end
  end

  // design under test
  hd_apb_req_t apb_req;
  hd_apb_rsp_t apb_rsp;
  axi_req_t axi_req;
  axi_rsp_t axi_rsp;
  logic [3:0] alive_strobe;
  logic [3:0][7:0] alive_count;
  logic [7:0] own_alive_count;
  logic own_alive_strobe;
  logic [1:0] fault_pair;
  logic irq_done;
  logic irq_error;

`ifdef HD_NETLIST
  // The cell models run without delays, so their flops change in the same step as the clock
  // edge. The outputs reach the testbench one nanosecond later to keep its sampling free of races.
  localparam realtime NetlistOutputDelay = 1ns;

  hd_apb_rsp_t apb_rsp_gate;
  axi_req_t axi_req_gate;
  logic [7:0] own_alive_count_gate;
  logic own_alive_strobe_gate;
  logic [1:0] fault_pair_gate;
  logic irq_done_gate;
  logic irq_error_gate;

  assign #(NetlistOutputDelay) apb_rsp = apb_rsp_gate;
  assign #(NetlistOutputDelay) axi_req = axi_req_gate;
  assign #(NetlistOutputDelay) own_alive_count = own_alive_count_gate;
  assign #(NetlistOutputDelay) own_alive_strobe = own_alive_strobe_gate;
  assign #(NetlistOutputDelay) fault_pair = fault_pair_gate;
  assign #(NetlistOutputDelay) irq_done = irq_done_gate;
  assign #(NetlistOutputDelay) irq_error = irq_error_gate;

  hd_doa_small dut (
      .clk_i             (clk),
      .rst_ni            (rst_n),
      .apb_req_i         (apb_req),
      .apb_rsp_o         (apb_rsp_gate),
      .axi_req_o         (axi_req_gate),
      .axi_rsp_i         (axi_rsp),
      .alive_strobe_i    (alive_strobe),
      .alive_count_i     (alive_count),
      .own_alive_count_o (own_alive_count_gate),
      .own_alive_strobe_o(own_alive_strobe_gate),
      .fault_pair_o      (fault_pair_gate),
      .irq_done_o        (irq_done_gate),
      .irq_error_o       (irq_error_gate)
  );
`else
  hd_doa #(
      .Cfg      (Cfg),
      .axi_req_t(axi_req_t),
      .axi_rsp_t(axi_rsp_t)
  ) dut (
      .clk_i             (clk),
      .rst_ni            (rst_n),
      .apb_req_i         (apb_req),
      .apb_rsp_o         (apb_rsp),
      .axi_req_o         (axi_req),
      .axi_rsp_i         (axi_rsp),
      .alive_strobe_i    (alive_strobe),
      .alive_count_i     (alive_count),
      .own_alive_count_o (own_alive_count),
      .own_alive_strobe_o(own_alive_strobe),
      .fault_pair_o      (fault_pair),
      .irq_done_o        (irq_done),
      .irq_error_o       (irq_error)
  );
`endif

  hd_tb_axi_mem #(
      .DataW    (Cfg.AxiDataW),
      .axi_req_t(axi_req_t),
      .axi_rsp_t(axi_rsp_t)
  ) mem (
      .clk_i (clk),
      .rst_ni(rst_n),
      .req_i (axi_req),
      .rsp_o (axi_rsp)
  );

  // bus protocol and the safe-state bus rule
  logic safe_watch = 1'b0;

  hd_tb_axi_check #(
      .axi_req_t(axi_req_t),
      .axi_rsp_t(axi_rsp_t)
  ) axi_check (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .req_i       (axi_req),
      .rsp_i       (axi_rsp),
      .fault_pair_i(fault_pair),
      .safe_watch_i(safe_watch)
  );

  hd_ref_model model;
  hd_case_file cases;

  // records decoded by the model, one a cycle, for the cover points
  typedef struct {
    int ring;
    logic [15:0] index;
    logic [7:0] fault;
    logic [7:0] status;
    logic [7:0] edge_mask;
    bit even_plateau;
    bit counter_wrap;
  } record_event_t;

  record_event_t record_events[$];
  bit wrapped_jobs[int];
  logic cover_valid = 1'b0;
  record_event_t cover_record;

  always @(posedge clk) begin
    cover_valid <= 1'b0;
    if (record_events.size() > 0) begin
      cover_valid  <= 1'b1;
      cover_record <= record_events.pop_front();
    end
  end

  hd_tb_cover #(
      .axi_req_t(axi_req_t),
      .axi_rsp_t(axi_rsp_t)
  ) cover_points (
      .clk_i                (clk),
      .rst_ni               (rst_n),
      .apb_req_i            (apb_req),
      .apb_rsp_i            (apb_rsp),
      .axi_req_i            (axi_req),
      .axi_rsp_i            (axi_rsp),
      .record_valid_i       (cover_valid),
      .record_ring_i        (2'(cover_record.ring)),
      .record_index_i       (cover_record.index),
      .record_fault_i       (cover_record.fault),
      .record_status_i      (cover_record.status),
      .record_edge_i        (cover_record.edge_mask),
      .record_even_plateau_i(cover_record.even_plateau),
      .record_counter_wrap_i(cover_record.counter_wrap)
  );

  function automatic void note_record(int ring, int index, const ref bytes_t data);
    record_event_t event_data;
    event_data.ring = ring;
    event_data.index = 16'(index);
    event_data.fault = data[22];
    event_data.status = data[23];
    event_data.edge_mask = data[27];
    event_data.even_plateau = 0;
    for (int p = 0; p < int'(data[25]) && p < 4; p++) begin
      if (!data[27][p] && get_le(data, 34 + 8 * p, 2) == 32'd16384) event_data.even_plateau = 1;
    end
    event_data.counter_wrap = wrapped_jobs.exists(ring * 65536 + index) && data[22] == 8'h00;
    record_events.push_back(event_data);
  endfunction

  // safety manager
  int unsigned reset_age = 0;
  int unsigned pair_faults = 0;
  bit check_outputs = 1;

  logic [20:0] control_outputs;
  logic apb_read_done;
  int unsigned reset_ends_checked = 0;

  assign control_outputs = {
    fault_pair,
    irq_done,
    irq_error,
    own_alive_count,
    own_alive_strobe,
    apb_rsp.pready,
    apb_rsp.pslverr,
    axi_req.ar_valid,
    axi_req.r_ready,
    axi_req.aw_valid,
    axi_req.w_valid,
    axi_req.w_last,
    axi_req.b_ready
  };

  assign apb_read_done = apb_req.psel && apb_req.penable && !apb_req.pwrite && apb_rsp.pready === 1'b1;

  always @(posedge clk) begin
    reset_age <= rst_n ? reset_age + 1 : 0;

    // known from the first edge after every reset
    if (rst_n && check_outputs) begin
      if ($isunknown(control_outputs)) begin
        fail($sformatf(
             "unknown control output %b, %0d cycles after reset", control_outputs, reset_age));
      end
      if (reset_age == 0) reset_ends_checked++;
    end

    // read data of every completed read
    if (rst_n && check_outputs && apb_read_done && $isunknown(apb_rsp.prdata)) begin
      fail($sformatf("unknown read data %h from %03x", apb_rsp.prdata, apb_req.paddr));
    end

    if (rst_n && reset_age > 4 && check_outputs) begin
      if (fault_pair != FaultPairIdle && fault_pair != FaultPairFault) begin
        fail($sformatf("fault pair shows invalid code %b", fault_pair));
      end
    end

    if (!rst_n && cycle > 3 &&
        ((apb_rsp.pready || axi_req.ar_valid || axi_req.aw_valid || axi_req.w_valid) !== 1'b0)) begin
      fail("output active or unknown in reset");
    end
  end

  // host on apb
  hd_tb_apb_if apb_bus (.clk_i(clk));
  hd_apb_host host;

  assign apb_req = apb_bus.req;
  assign apb_bus.rsp = apb_rsp;
  assign apb_bus.reset_age = reset_age;

  task automatic reg_write(logic [11:0] addr, logic [31:0] data, bit expect_error = 0);
    host.write(addr, data, expect_error);
  endtask

  task automatic reg_read(logic [11:0] addr, output logic [31:0] data, input bit expect_error = 0);
    host.read(addr, data, expect_error);
  endtask

  task automatic reg_check(logic [11:0] addr, logic [31:0] expected, logic [31:0] mask = '1,
                           string name = "");
    host.check(addr, expected, mask, name);
  endtask

  task automatic reg_poll(logic [11:0] addr, logic [31:0] mask, logic [31:0] value,
                          int unsigned limit, string what);
    host.poll(addr, mask, value, limit, what);
  endtask

  // register addresses
  function automatic logic [11:0] stream_reg(int stream, logic [11:0] offset);
    /* verilator no_inline_task */
    return RegStreamBase + 12'(stream) * RegStreamStride + offset;
  endfunction

  function automatic logic [11:0] ring_reg(int ring, logic [11:0] offset);
    /* verilator no_inline_task */
    return RegRingBase + 12'(ring) * RegRingStride + offset;
  endfunction

  function automatic logic [11:0] alive_reg(int source, logic [11:0] offset);
    /* verilator no_inline_task */
    return RegAliveBase + 12'(source) * RegAliveStride + offset;
  endfunction

  // memory map
  function automatic longint unsigned desc_base(int ring);
    /* verilator no_inline_task */
    return (longint'(ring) << 32) | 64'h0010_0000;
  endfunction

  function automatic longint unsigned cpl_base(int ring);
    /* verilator no_inline_task */
    return (longint'(ring) << 32) | 64'h0020_0000;
  endfunction

  function automatic longint unsigned snap_addr(int ring, logic [15:0] index);
    /* verilator no_inline_task */
    return (longint'(ring) << 32) | 64'h0100_0000 | (longint'(index[7:0]) << 13);
  endfunction

  function automatic longint unsigned cb_addr(int bank);
    /* verilator no_inline_task */
    return 64'h0800_0000 + longint'(bank) * 64'h1_0000;
  endfunction

  function automatic logic [31:0] stream_id(int stream);
    /* verilator no_inline_task */
    return 32'hD0A0_0000 | 32'(stream);
  endfunction

  function automatic logic [31:0] record_id(int ring);
    /* verilator no_inline_task */
    return 32'hEC00_0000 | 32'(ring << 8);
  endfunction

  // host state
  logic [15:0] desc_prod[4];
  logic [15:0] host_cons[4];
  logic [15:0] desc_counter[4];
  logic [15:0] last_desc_counter[4];
  logic [15:0] snap_counter[4];
  logic [15:0] cb_counter;
  int ring_size_log2[4];
  bit consume_enable[4];
  bit consumer_run = 0;
  int next_scene = 0;
  int submitted = 0;

  // alive sources
  task automatic alive_strobe_once(int source, logic [7:0] value);
    @(posedge clk);
    alive_strobe[source] <= 1'b1;
    alive_count[source]  <= value;
    @(posedge clk);
    alive_strobe[source] <= 1'b0;
  endtask

  // scoreboard feed
  int unsigned write_errors_seen = 0;
  int admission_log[$];
  int admission_start = 0;
  bit measure_latency = 0;
  longint unsigned record_cycles[$];
  longint unsigned worst_latency = 0;
  longint unsigned worst_ring_latency[4] = '{0, 0, 0, 0};

  initial begin
    forever begin
      @(posedge clk);
      while (mem.records.size() > 0) begin
        take_write();
      end
    end
  end

  function automatic void take_write();
    bytes_t data = mem.records[0].data;
    longint unsigned addr = mem.records[0].addr;
    logic [1:0] resp = mem.records[0].resp;
    int owner = -1;
    int record_index = int'(get_le(data, 20, 2));
    bit fresh;
    int burst_bytes = 64;
    mem.records_cycle = mem.records[0].cycle;
    void'(mem.records.pop_front());
    if (model != null && model.max_ch == 0) begin
      model.max_angles = Cfg.NumAngles;
      model.max_ch = Cfg.NumCh;
      model.codebook = cases.codebook;
      model.cb_nmax = cases.cb_nmax;
    end
    if (model != null) for (int r = 0; r < 4; r++) if (model.rings[r].owns(addr)) owner = r;

    // a weights record fills its last beat with bytes that its crc does not cover
    if (owner >= 0 && model.rings[owner].weights) burst_bytes = LongRecordBeats * BusBytes;
    if (data.size() != burst_bytes) begin
      fail($sformatf("write of %0d bytes to %010x, expected %0d", data.size(), addr, burst_bytes));
      return;
    end
    if (owner >= 0) data = data[0:model.record_bytes(owner)-1];
    if (resp != AxiRespOkay) begin
      write_errors_seen++;
      return;
    end
    if (model == null) return;
    fresh = owner >= 0 && !model.rings[owner].accepted.exists(record_index);
    for (int r = 0; r < 4; r++) begin
      int index = int'(get_le(data, 20, 2));
      if (!model.rings[r].owns(addr)) continue;
      if (model.rings[r].accepted.exists(index)) break;
      admission_log.push_back(r);
      record_cycles.push_back(mem.records_cycle);
      if (measure_latency && model.rings[r].expected.exists(index)) begin
        longint unsigned beat = model.rings[r].expected[index].snap_last_beat;
        if (mem.beat_cycle.exists(
                beat
            ) && mem.records_cycle > mem.beat_cycle[beat] &&
                mem.records_cycle - mem.beat_cycle[beat] > worst_latency) begin
          worst_latency = mem.records_cycle - mem.beat_cycle[beat];
        end
        if (mem.beat_cycle.exists(
                beat
            ) && mem.records_cycle > mem.beat_cycle[beat] &&
                mem.records_cycle - mem.beat_cycle[beat] > worst_ring_latency[r]) begin
          worst_ring_latency[r] = mem.records_cycle - mem.beat_cycle[beat];
        end
      end
    end
    model.check_record(addr, data);
    if (fresh && model.rings[owner].accepted.exists(record_index)) begin
      note_record(owner, record_index, data);
    end
  endfunction

  // object writers
  function automatic bytes_t scene_payload(hd_scene scene, int num_virt, int num_snap);
    /* verilator no_inline_task */
    bytes_t payload;
    int count = num_virt * num_snap;
    if (count > 1024) count = 1024;
    for (int i = 0; i < count; i++) begin
      logic [31:0] word = (scene != null && i < scene.samples.size()) ? scene.samples[i] : 32'h0;
      for (int b = 0; b < 4; b++) payload.push_back(word[8*b+:8]);
    end
    return payload;
  endfunction

  // header and crc, corrupted on request
  function automatic bytes_t build_object(logic [31:0] data_id, logic [15:0] counter,
                                          const ref bytes_t payload, input corrupt_e corrupt,
                                          output int mark_offset);
    /* verilator no_inline_task */
    bytes_t object;
    logic [15:0] length = 16'(payload.size());
    mark_offset = 0;
    case (corrupt)
      CorruptId: data_id ^= 32'h0000_0100;
      CorruptLength: length += 16'd4;
      default: ;
    endcase
    object = make_object(data_id, counter, length, payload);
    if (corrupt == CorruptCrc) begin
      // flip a bit of the last payload byte, outside the tag and the shape fields
      object[object.size()-1] ^= 8'h01;
      mark_offset = ((object.size() - 1) / BusBytes) * BusBytes;
    end
    return object;
  endfunction

  function automatic logic [7:0] corrupt_fault(corrupt_e corrupt, logic [3:0] object);
    /* verilator no_inline_task */
    case (corrupt)
      CorruptCrc: return {object, 4'h1};
      CorruptReplay: return {object, 4'h2};
      CorruptId: return {object, 4'h3};
      CorruptLength: return {object, 4'h4};
      CorruptReadError: return {object, 4'h5};
      default: return 8'h00;
    endcase
  endfunction

  function automatic int object_size(hd_desc_t desc);
    /* verilator no_inline_task */
    return 16 + 4 * int'(desc.num_virt) * int'(desc.num_snap);
  endfunction

  function automatic hd_desc_t scene_desc(hd_scene scene);
    /* verilator no_inline_task */
    hd_desc_t desc = '0;
    desc.num_ch = 8'(scene.num_ch);
    desc.num_basis = 8'(scene.num_basis);
    desc.num_angles = 8'(scene.num_angles);
    desc.num_sub = 8'(scene.num_sub);
    desc.num_snap = 8'(scene.num_snap);
    desc.num_virt = 8'(scene.num_virt);
    desc.bank = 8'(scene.bank);
    desc.flags = scene.fb_en ? 8'h02 : 8'h00;
    desc.cw_count = 16'(scene.cw_count);
    desc.thr_frac = scene.thr_frac;
    return desc;
  endfunction

  function automatic hd_scene take_scene();
    hd_scene scene = cases.scenes[next_scene%cases.scenes.size()];
    next_scene++;
    return scene;
  endfunction

  // write the descriptor and the snapshot block of the ring's next job
  // every submission runs through one worker to keep the generated model small
  hd_submit_request submit_queue[$];
  hd_scene submit_scenes[$];
  hd_weights_entry submit_expect[$];
  bit submit_busy = 0;
  // expectation of the next submission's weights, taken by submit
  hd_weights_entry next_weights = null;

  task automatic submit(int ring, hd_desc_t desc, hd_scene scene, logic [7:0] expect_fault,
                        corrupt_e desc_corrupt = CorruptNone, corrupt_e snap_corrupt = CorruptNone,
                        int desc_counter_set = -1, int snap_counter_set = -1, bit publish = 1,
                        int snap_misalign = 0);
    hd_submit_request request = new();
    request.ring = ring;
    request.desc = desc;
    request.expect_fault = expect_fault;
    request.desc_corrupt = desc_corrupt;
    request.snap_corrupt = snap_corrupt;
    request.desc_counter_set = desc_counter_set;
    request.snap_counter_set = snap_counter_set;
    request.publish = publish;
    request.snap_misalign = snap_misalign;
    submit_queue.push_back(request);
    submit_scenes.push_back(scene);
    submit_expect.push_back(next_weights);
    next_weights = null;
    wait (submit_queue.size() == 0 && !submit_busy);
  endtask

  initial begin
    forever begin
      wait (submit_queue.size() > 0);
      submit_busy = 1;
      begin
        automatic hd_submit_request request = submit_queue.pop_front();
        automatic hd_scene scene = submit_scenes.pop_front();
        automatic hd_weights_entry weights = submit_expect.pop_front();
        place_job(request.ring, request.desc, scene, request.expect_fault, request.desc_corrupt,
                  request.snap_corrupt, request.desc_counter_set, request.snap_counter_set,
                  request.publish, request.snap_misalign, weights);
      end
      submit_busy = 0;
    end
  end

  task automatic place_job(int ring, hd_desc_t desc, hd_scene scene, logic [7:0] expect_fault,
                           corrupt_e desc_corrupt, corrupt_e snap_corrupt, int desc_counter_set,
                           int snap_counter_set, bit publish, int snap_misalign,
                           hd_weights_entry weights = null);
    logic [15:0] index = desc_prod[ring];
    longint unsigned slot_addr = desc_base(
        ring
    ) + 64 * longint'(index % (1 << ring_size_log2[ring]));
    longint unsigned block_addr = snap_addr(ring, index);
    bytes_t payload, object;
    logic [15:0] counter;
    int mark_offset;
    hd_expect job = new();

    // room in the completion ring
    while (16'(index - host_cons[ring]) >= 16'(1 << ring_size_log2[ring])) @(posedge clk);

    desc.tag = {8'(ring), 8'h5A, index};
    desc.snap_addr_lo = 32'(block_addr) + 32'(snap_misalign);
    desc.snap_addr_hi = 32'(block_addr >> 32);

    // snapshot block
    payload = scene_payload(scene, desc.num_virt, desc.num_snap);
    counter = snap_counter[ring];
    if (snap_corrupt == CorruptReplay) counter = snap_counter[ring] - 16'd1;
    else snap_counter[ring]++;
    if (snap_counter_set >= 0) counter = 16'(snap_counter_set);
    object =
        build_object(stream_id(StreamSnap0 + ring), counter, payload, snap_corrupt, mark_offset);
    mem.write_bytes(block_addr, object);
    if (snap_counter_set >= 0 && expect_fault[7:4] == 4'h2) mem.mark_beat(block_addr);
    if (snap_corrupt == CorruptReadError) begin
      mem.set_read_error(block_addr + longint'(BusBytes), AxiRespSlvErr);
    end else if (snap_corrupt != CorruptNone) begin
      mem.mark_beat(block_addr + longint'(mark_offset));
    end

    // descriptor
    payload.delete();
    for (int b = 0; b < 48; b++) payload.push_back(desc[8*b+:8]);
    counter = desc_counter[ring];
    if (desc_corrupt == CorruptReplay) counter = desc_counter[ring] - 16'd1;
    else desc_counter[ring]++;
    if (desc_counter_set >= 0) counter = 16'(desc_counter_set);
    if (counter < last_desc_counter[ring] && 16'(counter - last_desc_counter[ring]) < 16'd256) begin
      wrapped_jobs[ring*65536+int'(index)] = 1;
    end
    last_desc_counter[ring] = counter;
    object =
        build_object(stream_id(StreamDesc0 + ring), counter, payload, desc_corrupt, mark_offset);
    mem.write_bytes(slot_addr, object);
    if (desc_counter_set >= 0 && expect_fault[7:4] == 4'h1) mem.mark_beat(slot_addr);
    if (desc_corrupt == CorruptReadError) begin
      mem.set_read_error(slot_addr + longint'(BusBytes), AxiRespSlvErr);
    end else if (desc_corrupt != CorruptNone) begin
      mem.mark_beat(slot_addr + longint'(mark_offset));
    end

    job.ring = ring;
    job.index = index;
    job.tag = desc.tag;
    job.fault = expect_fault;
    job.snap_last_beat = block_addr + longint'(((object_size(desc) - 1) / BusBytes) * BusBytes);
    job.scene = (expect_fault == 8'h00) ? scene : null;
    job.wexp = (expect_fault == 8'h00) ? weights : null;
    model.expect_job(job);
    desc_prod[ring]++;
    submitted++;
    if (publish) reg_write(ring_reg(ring, OffDescProd), 32'(desc_prod[ring]));
  endtask

  task automatic submit_scene(int ring, hd_scene scene = null);
    if (scene == null) scene = take_scene();
    submit(ring, scene_desc(scene), scene, 8'h00);
  endtask

  // block setup after rst_ni
  function automatic bytes_t codebook_payload(bit mirrored);
    logic [31:0] words[$];
    if (!mirrored) return words_to_bytes(cases.codebook);
    for (int c = cases.cb_codewords - 1; c >= 0; c--) begin
      for (int n = 0; n < cases.cb_nmax; n++) words.push_back(cases.codebook[c*cases.cb_nmax+n]);
    end
    return words_to_bytes(words);
  endfunction

  task automatic start_codebook(int bank, corrupt_e corrupt = CorruptNone, bit mirrored = 0);
    bytes_t payload = codebook_payload(mirrored);
    bytes_t object;
    int mark_offset;
    if (corrupt == CorruptReplay) begin
      object = build_object(stream_id(StreamCodebook), cb_counter - 16'd1, payload, corrupt,
                            mark_offset);
    end else begin
      object = build_object(stream_id(StreamCodebook), cb_counter, payload, corrupt, mark_offset);
      cb_counter++;
    end
    mem.write_bytes(cb_addr(bank), object);
    if (corrupt != CorruptNone) mem.mark_beat(cb_addr(bank) + longint'(mark_offset));
    reg_write(RegCbAddrLo, 32'(cb_addr(bank)));
    reg_write(RegCbAddrHi, 32'(cb_addr(bank) >> 32));
    reg_write(RegCbCmd, 32'h8000_0000 | 32'(bank));
  endtask

  task automatic finish_codebook(int bank, bit expect_valid);
    reg_poll(RegCbCmd, 32'h4000_0000, 32'h0, 200_000, "codebook load");
    reg_check(RegBankStatus, expect_valid ? 32'(2 << (2 * bank)) : 32'h0, 32'(3 << (2 * bank)),
              "bank state after load");
  endtask

  task automatic load_codebook(int bank, bit expect_valid = 1, corrupt_e corrupt = CorruptNone,
                               bit mirrored = 0);
    start_codebook(bank, corrupt, mirrored);
    finish_codebook(bank, expect_valid);
  endtask

  task automatic setup_ring(int ring, int size_log2 = 4, int priority_level = 0,
                            logic [15:0] first_index = 16'h0, logic [15:0] first_counter = 16'h0,
                            bit weights = 0);
    ring_size_log2[ring] = size_log2;
    model.rings[ring].weights = weights;
    model.rings[ring].slot_bytes = weights ? LongSlotBytes : 64;
    desc_prod[ring] = first_index;
    host_cons[ring] = first_index;
    model.rings[ring].size_log2 = size_log2;
    model.rings[ring].cpl_base = cpl_base(ring);
    model.rings[ring].rec_data_id = record_id(ring);
    model.rings[ring].first_index = first_index;
    model.rings[ring].first_counter = first_counter;
    reg_write(ring_reg(ring, OffDescBaseLo), 32'(desc_base(ring)));
    reg_write(ring_reg(ring, OffDescBaseHi), 32'(desc_base(ring) >> 32));
    reg_write(ring_reg(ring, OffCplBaseLo), 32'(cpl_base(ring)));
    reg_write(ring_reg(ring, OffCplBaseHi), 32'(cpl_base(ring) >> 32));
    reg_write(ring_reg(ring, OffRingSize), 32'(size_log2));
    reg_write(ring_reg(ring, OffDescCons), 32'(first_index));
    reg_write(ring_reg(ring, OffDescProd), 32'(first_index));
    reg_write(ring_reg(ring, OffCplHostCons), 32'(first_index));
    reg_write(ring_reg(ring, OffRecDataId), record_id(ring));
    reg_write(ring_reg(ring, OffRecCounter), 32'(first_counter));
    reg_write(ring_reg(ring, OffRingCtrl),
              32'(weights) << RingCtrlWeights | 32'(priority_level << 4) | 32'h1);
  endtask

  task automatic setup_streams();
    for (int s = 0; s < NumStreams; s++) reg_write(stream_reg(s, OffStreamDataId), stream_id(s));
  endtask

  // fresh block: reset, streams, codebook banks, rings, admission
  task automatic bring_up(int banks = 1, int rings = 4);
    model = new();
    for (int r = 0; r < 4; r++) begin
      // start the descriptor counters near the wrap to cross it inside the window
      desc_counter[r] = 16'hFFFC + 16'(r);
      last_desc_counter[r] = desc_counter[r] - 16'd1;
      snap_counter[r] = 16'(r * 1000);
      consume_enable[r] = 1;
      ring_size_log2[r] = 4;
      desc_prod[r] = 0;
      host_cons[r] = 0;
    end
    cb_counter = 16'h0100;
    reset_block(20);
    setup_streams();
    for (int b = 0; b < banks; b++) load_codebook(b);
    for (int r = 0; r < rings; r++) setup_ring(r);
    reg_write(RegCtrl, 32'h1);
  endtask

  task automatic reset_block(int cycles);
    host.lock.get(1);
    @(negedge clk);
    $display("rst_ni asserted at %0t", $time);
    rst_n = 1'b0;
    repeat (cycles) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    host.lock.put(1);
  endtask

  // host consumer of completion records
  initial begin
    logic [31:0] data;
    forever begin
      repeat (64) @(posedge clk);
      if (!consumer_run || !rst_n) continue;
      for (int r = 0; r < 4; r++) begin
        if (!consume_enable[r] || !consumer_run) continue;
        reg_read(ring_reg(r, OffCplProd), data);
        if (16'(data) != host_cons[r] && consumer_run) begin
          host_cons[r] = 16'(data);
          reg_write(ring_reg(r, OffCplHostCons), 32'(host_cons[r]));
        end
      end
    end
  end

  task automatic wait_records(int unsigned limit = 400_000);
    longint unsigned start = cycle;
    forever begin
      int missing = 0;
      for (int r = 0; r < 4; r++)
      missing += model.rings[r].expected.size() - model.rings[r].accepted.size();
      if (missing == 0) break;
      if (cycle - start > limit) begin
        fail($sformatf("%0d records missing after %0d cycles", missing, limit));
        break;
      end
      repeat (16) @(posedge clk);
    end
  endtask

  task automatic check_rings_done();
    for (int r = 0; r < 4; r++) begin
      model.check_complete(r);
      if (model.rings[r].expected.size() > 0) begin
        reg_poll(ring_reg(r, OffCplProd), 32'hFFFF, 32'(desc_prod[r]), 100_000, "CPL_PROD");
      end
    end
  endtask

  // DESC_CONS has passed the job, so its bank was judged at admission
  task automatic wait_admitted(int ring, logic [15:0] index, int unsigned limit = 200_000);
    logic [31:0] data;
    longint unsigned start = cycle;
    forever begin
      reg_read(ring_reg(ring, OffDescCons), data);
      if (16'(data[15:0] - index - 16'd1) < 16'h8000) break;
      if (cycle - start > limit) begin
        fail($sformatf("ring %0d index %0d not admitted after %0d cycles", ring, index, limit));
        break;
      end
    end
  endtask

  task automatic clear_faults();
    reg_write(RegFaultStatus, EverySource);
    reg_write(RegIrqStatus, 32'h10F);
  endtask

  // fault pair must leave idle within 32 cycles of the marked beat
  task automatic expect_pair(int unsigned marks_before, string what);
    longint unsigned start = cycle;
    while (mem.mark_count == marks_before) begin
      @(posedge clk);
      if (cycle - start > 500_000) begin
        fail($sformatf("%s: offending beat never sent", what));
        return;
      end
    end
    start = mem.cycle;
    while (fault_pair != FaultPairFault) begin
      @(posedge clk);
      if (mem.cycle - mem.mark_cycle > 32) begin
        fail($sformatf(
             "%s: fault pair still idle %0d cycles after the beat", what, mem.cycle - mem.mark_cycle
             ));
        return;
      end
    end
    $display("%s: fault pair after %0d cycles", what, mem.cycle - mem.mark_cycle);
  endtask

  task automatic finish_test(string name);
    repeat (100) @(posedge clk);
    // accuracy is a statistical target, so only the accuracy run judges it
    if (model != null) model.check_accuracy(name == "accuracy");
    if (model != null)
      model.check_weights_accuracy(name == "mvdr_accuracy", name inside {"mvdr_accuracy",
                                                                         "mvdr_accuracy0"});
    if (reset_ends_checked == 0) fail("no reset ended under the output check");
    $display("%0d reset ends checked for unknown control outputs", reset_ends_checked);
    $display("%0d records checked, %0d write errors answered, %0d errors",
             model == null ? 0 : model.records_checked, write_errors_seen, error_count);
    if (error_count == 0) begin
      $display("TEST PASSED %s", name);
      $finish;
    end else begin
      // end with $finish after $error so that coverage data is still written
      $display("TEST FAILED %s", name);
      $error("%0d errors", error_count);
      $finish;
    end
  endtask

  `include "hd_tb_tests.svh"
  `include "hd_tb_tests_st.svh"
  `include "hd_tb_tests_random.svh"
  `include "hd_tb_tests_ctrl.svh"
  `include "hd_tb_tests_data.svh"
  `include "hd_tb_tests_review.svh"
  `include "hd_tb_tests_meet.svh"
  `include "hd_tb_tests_latency.svh"
  `include "hd_tb_tests_release.svh"
  `include "hd_tb_tests_mvdr.svh"

  initial begin
    automatic string test_name = "smoke";
    automatic string case_path = "";
    apb_bus.req = '0;
    alive_strobe = '0;
    alive_count = '0;
    host = new(apb_bus);
    cases = new();
    void'($value$plusargs("TEST=%s", test_name));
    void'($value$plusargs("TIMEOUT=%d", timeout_cycles));
    if (!$value$plusargs("CASES=%s", case_path))
      case_path = {"dv/tests/cases/frame_", BuildName, ".txt"};
    if (cases.load(case_path) == 0) begin
      $display("TEST FAILED no scenes");
      $fatal(1, "no scenes");
    end
    $display("test %s, build %s, %0d scenes from %s", test_name, BuildName, cases.scenes.size(),
             case_path);
    if (!(test_name inside {test_names, ctrl_test_names, review_test_names, meet_test_names,
                            latency_test_names, release_test_names, mvdr_test_names})) begin
      $display("TEST FAILED unknown test %s", test_name);
      $fatal(1, "unknown test");
    end
    selected_test = test_name;
  end

endmodule
