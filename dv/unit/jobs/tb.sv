`timescale 1ns / 1ps

module tb;
  import hd_pkg::*;
  import hd_reg_pkg::*;

`ifdef HD_SMALL
  localparam hd_cfg_t Cfg = HdCfgSmall;
  localparam logic [31:0] ResetCredit = 32'h5;
  localparam logic [31:0] ResetAdmitWindow = 32'h03B0_FFFF;
  localparam int unsigned LongRecordBytes = 172;
  localparam int unsigned LongSlotBytes = 256;
  localparam int unsigned WeightsQrCycles = 680;
`else
  localparam hd_cfg_t Cfg = HdCfgLarge;
  localparam logic [31:0] ResetCredit = 32'h4;
  localparam logic [31:0] ResetAdmitWindow = 32'h06E0_0834;
  localparam int unsigned LongRecordBytes = 336;
  localparam int unsigned LongSlotBytes = 512;
  localparam int unsigned WeightsQrCycles = 1480;
`endif
  localparam int unsigned BasisQrCycles = Cfg.NumCh * 27;
  localparam logic [31:0] ResetRankFloor = 32'h40;

  localparam int unsigned DataW = Cfg.AxiDataW;
  localparam int unsigned BusBytes = DataW / 8;
  localparam longint unsigned WatchdogCycles = 400_000;
  localparam int unsigned MaxErrors = 20;
  localparam logic [39:0] DescBase0 = 40'h12_1000_0000;
  localparam logic [39:0] CplBase0 = 40'h34_2000_0000;
  localparam logic [39:0] SnapBase = 40'h56_0000_0000;
  localparam int unsigned InvalidBank = Cfg.NumBanks - 1;

  // clock, reset and ports
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  hd_apb_req_t apb_req = '0;
  hd_apb_rsp_t apb_rsp;
  hd_reg_req_t safety_req;
  hd_reg_rsp_t safety_rsp = '0;
  hd_reg_req_t cal_req;
  hd_reg_rsp_t cal_rsp = '0;
  logic clear;
  logic drain;
  logic axi_idle = 1'b1;
  hd_stream_cfg_t [NumStreams-1:0] stream_cfg;
  logic [NumStreams-1:0] stream_resync;
  logic [7:0] skip_limit;
  hd_stream_sts_t [NumStreams-1:0] stream_sts = '0;
  logic [3:0] retry_limit;
  logic [23:0] watchdog_bound;
  logic rd_cmd_valid;
  logic rd_cmd_ready = 1'b0;
  hd_rd_cmd_t rd_cmd;
  logic land_valid = 1'b0;
  hd_land_t land = '0;
  logic [DataW-1:0] land_data = '0;
  logic verdict_valid = 1'b0;
  hd_verdict_t verdict = '0;
  logic [NumRings-1:0][NumDescBuffers-1:0] desc_drop;
  logic [Cfg.NumSlots-1:0] slot_free = '1;
  logic slot_claim;
  logic [1:0] slot_claim_idx;
  logic job_valid;
  logic job_ready = 1'b0;
  hd_job_t job;
  logic cal_release = 1'b0;
  logic cal_release_set = 1'b0;
  logic credit_return = 1'b0;
  hd_bank_state_e [Cfg.NumBanks-1:0] bank_state;
  logic bank_use;
  logic [1:0] bank_use_idx;
  logic load_req_valid;
  logic [1:0] load_req_bank;
  logic load_req_ready = 1'b0;
  logic result_valid = 1'b0;
  logic result_ready;
  hd_job_t result_job = '0;
  hd_peak_t [Cfg.NumAngles-1:0] result_peaks = '0;
  logic [2:0] result_count = '0;
  hd_weights_t result_weights = '0;
  hd_weights_t rec_weights;
  logic rec_valid;
  logic rec_ready = 1'b0;
  hd_wr_cmd_t rec_cmd;
  hd_obj_hdr_t rec_hdr;
  hd_rec_payload_t rec_payload;
  logic wr_done_valid = 1'b0;
  hd_wr_done_t wr_done = '0;
  logic safe_state = 1'b0;
  logic [NumRings-1:0] poison_rings = '0;
  hd_jobs_fault_t jobs_fault;
  logic [NumRings-1:0] done_event;
  hd_stage_mon_t stage_mon;
  logic st_pending = 1'b0;
  logic st_busy = 1'b0;
  hd_desc_t st_desc = '0;
  logic st_weights = 1'b0;
  logic st_admit;

  always #1 clk = ~clk;

  hd_jobs #(
    .Cfg(Cfg)
  ) dut (
    .clk_i            (clk),
    .rst_ni           (rst_n),
    .apb_req_i        (apb_req),
    .apb_rsp_o        (apb_rsp),
    .safety_reg_req_o (safety_req),
    .safety_reg_rsp_i (safety_rsp),
    .cal_reg_req_o    (cal_req),
    .cal_reg_rsp_i    (cal_rsp),
    .clear_o          (clear),
    .drain_o          (drain),
    .axi_idle_i       (axi_idle),
    .e2e_idle_i       (1'b1),
    .cb_idle_i        (1'b1),
    .stream_cfg_o     (stream_cfg),
    .stream_resync_o  (stream_resync),
    .skip_limit_o     (skip_limit),
    .stream_sts_i     (stream_sts),
    .retry_limit_o    (retry_limit),
    .watchdog_bound_o (watchdog_bound),
    .rd_cmd_valid_o   (rd_cmd_valid),
    .rd_cmd_ready_i   (rd_cmd_ready),
    .rd_cmd_o         (rd_cmd),
    .land_valid_i     (land_valid),
    .land_i           (land),
    .land_data_i      (land_data),
    .verdict_valid_i  (verdict_valid),
    .verdict_i        (verdict),
    .desc_drop_o      (desc_drop),
    .slot_free_i      (slot_free),
    .slot_claim_o     (slot_claim),
    .slot_claim_idx_o (slot_claim_idx),
    .job_valid_o      (job_valid),
    .job_ready_i      (job_ready),
    .job_o            (job),
    .cal_release_i    (cal_release),
    .cal_release_set_i(cal_release_set),
    .credit_return_i  (credit_return),
    .bank_state_i     (bank_state),
    .bank_use_o       (bank_use),
    .bank_use_idx_o   (bank_use_idx),
    .load_req_valid_o (load_req_valid),
    .load_req_bank_o  (load_req_bank),
    .load_req_ready_i (load_req_ready),
    .result_valid_i   (result_valid),
    .result_ready_o   (result_ready),
    .result_job_i     (result_job),
    .result_peaks_i   (result_peaks),
    .result_count_i   (result_count),
    .result_weights_i (result_weights),
    .rec_valid_o      (rec_valid),
    .rec_ready_i      (rec_ready),
    .rec_cmd_o        (rec_cmd),
    .rec_hdr_o        (rec_hdr),
    .rec_payload_o    (rec_payload),
    .rec_weights_o    (rec_weights),
    .wr_done_valid_i  (wr_done_valid),
    .wr_done_i        (wr_done),
    .st_pending_i     (st_pending),
    .st_busy_i        (st_busy),
    .st_desc_i        (st_desc),
    .st_weights_i     (st_weights),
    .st_admit_o       (st_admit),
    .safe_state_i     (safe_state),
    .poison_rings_i   (poison_rings),
    .fault_o          (jobs_fault),
    .done_event_o     (done_event),
    .stage_mon_o      (stage_mon)
  );

  // bookkeeping
  int errors = 0;
  longint unsigned cycle = 0;

  task automatic fail(string msg);
    errors++;
    $error("%0t: %s", $time, msg);
    if (errors >= MaxErrors) $fatal(1, "too many errors");
  endtask

  // descriptors in memory, keyed by address, with the verdict each one gets
  hd_desc_t desc_mem[logic [39:0]];
  hd_e2e_kind_e kind_mem[logic [39:0]];

  // expected traffic per ring, built from the specification when descriptors are placed
  hd_job_t expect_job[NumRings][$];
  hd_job_t expect_st_job[$];
  hd_rd_cmd_t expect_st_snap[$];
  int unsigned st_skip_model = 0;
  hd_rd_cmd_t expect_snap[NumRings][$];
  int unsigned skip_model[NumRings];
  int unsigned ring_size_log2[NumRings];
  logic [39:0] desc_base_model[NumRings];
  logic [15:0] rec_counter_model[NumRings];
  logic [31:0] rec_id_model[NumRings];
  int unsigned records_seen[NumRings];
  int unsigned jobs_seen = 0;
  int unsigned fail_ring = NumRings;
  int unsigned fail_index = 0;
  bit hold_cal = 1'b0;
  bit cal_held_seen = 1'b0;
  int unsigned cfg_rejects = 0;
  int unsigned done_events[NumRings];
  bit ring_weights_model[NumRings];
  int unsigned wseq_model = 0;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WatchdogCycles) begin
      $display("jobs %0d, records %0d %0d %0d %0d", jobs_seen, records_seen[0], records_seen[1],
               records_seen[2], records_seen[3]);
      $fatal(1, "watchdog: test hung at cycle %0d", cycle);
    end
  end

  function automatic string job_str(hd_job_t t);
    return $sformatf(
        {
          "ring %0d idx %0d fault %02h tag %08h n %0d kb %0d k %0d s %0d l %0d v %0d ",
          "bank %0d/%0b cal %0d/%0b fb %0b cw %0d thr %04h frac %04h floor %05h slot %0d ",
          "weights %0b load %04h wseq %0d"
        },
        t.ring,
        t.ring_idx,
        t.fault,
        t.tag,
        t.num_ch,
        t.num_basis,
        t.num_angles,
        t.num_sub,
        t.num_snap,
        t.num_virt,
        t.bank,
        t.bank_held,
        t.cal_set,
        t.cal_held,
        t.fb_en,
        t.cw_count,
        t.thr_frac,
        t.rank_frac,
        t.rank_floor,
        t.slot,
        t.weights,
        t.load_frac,
        t.wseq
    );
  endfunction

  function automatic logic [7:0] expect_fault(hd_desc_t d, hd_e2e_kind_e kind, bit poisoned);
    int n = d.num_ch;
    int kb = d.num_basis;
    int l = d.num_snap;
    int v = d.num_virt;
    int s = d.num_sub;
    if (kind != E2eOk) return {4'h1, 4'(kind)};
    if (poisoned) return 8'h51;
    if (n < 1 || n > Cfg.NumCh || kb < 1 || kb > Cfg.NumBasis || d.num_angles < 1 ||
        d.num_angles > Cfg.NumAngles || l < 1 || l > Cfg.MaxSnap || v < 1 || v > Cfg.MaxVirt ||
        s < 1 || d.cw_count < 1 || d.cw_count > Cfg.BankCodewords || d.bank >= Cfg.NumBanks)
      return 8'h35;
    if (kb > n) return 8'h31;
    if (v * l > Cfg.SlotSamples) return 8'h32;
    if (l * s > 256) return 8'h33;
    if (s > v - n + 1) return 8'h34;
    if (d.snap_addr_lo % BusBytes != 0) return 8'h36;
    if (d.bank == InvalidBank) return 8'h41;
    return 8'h00;
  endfunction

  function automatic hd_desc_t good_desc(int unsigned ring, int unsigned index);
    hd_desc_t d = '0;
    d.snap_addr_lo = 32'h0010_0000 * ring + 32'h1000 * index;
    d.snap_addr_hi = 32'(SnapBase[39:32]);
    d.tag = 32'hC000_0000 + 32'h100 * ring + index;
    d.num_ch = 8'(Cfg.NumCh);
    d.num_basis = 8'(Cfg.NumBasis);
    d.num_angles = 8'(Cfg.NumAngles);
    d.num_sub = 8'd1;
    d.num_snap = 8'(Cfg.MaxSnap / 2);
    d.num_virt = 8'(Cfg.NumCh);
    d.bank = 8'(index % (Cfg.NumBanks - 1));
    d.flags = 8'(index % 4);
    d.cw_count = 16'(Cfg.BankCodewords);
    d.thr_frac = 16'h4000 + 16'(index);
    d.load_frac = 16'h0800 + 16'(index);
    return d;
  endfunction

  // token fields that follow from the descriptor and the register defaults
  function automatic void expect_fields(ref hd_job_t t, input hd_desc_t d, input logic [7:0] f);
    t.num_ch = 5'(d.num_ch);
    t.num_basis = 4'(d.num_basis);
    t.num_angles = 3'(d.num_angles);
    t.num_sub = 6'(d.num_sub);
    t.num_snap = 7'(d.num_snap);
    t.num_virt = 6'(d.num_virt);
    t.bank = 2'(d.bank);
    t.bank_held = f == 0;
    t.cal_set = d.flags[0];
    t.cal_held = f == 0;
    t.fb_en = d.flags[1];
    t.cw_count = 9'(d.cw_count);
    t.thr_frac = d.thr_frac;
    t.rank_frac = 16'h0100;
    t.rank_floor = QrW'(ResetRankFloor);
  endfunction

  // place one descriptor and predict its token and snapshot read
  task automatic place(int unsigned ring, int unsigned index, hd_desc_t d, hd_e2e_kind_e kind,
                       bit poisoned = 1'b0);
    logic [39:0] addr = desc_base_model[ring] + 64 * (index % (1 << ring_size_log2[ring]));
    hd_job_t t = '0;
    hd_rd_cmd_t c = '0;
    logic [7:0] f = expect_fault(d, kind, poisoned);
    int unsigned exp_len = 4 * d.num_virt * d.num_snap;
    desc_mem[addr] = d;
    kind_mem[addr] = kind;
    t.ring = 2'(ring);
    t.ring_idx = 16'(index);
    t.fault = f;
    t.tag = d.tag;
    expect_fields(t, d, f);
    t.weights = ring_weights_model[ring];
    if (t.weights) t.load_frac = d.load_frac;
    expect_job[ring].push_back(t);
    if (f == 0) begin
      c.tag.stream = 4'(4 + ring);
      c.tag.exp_len = 16'(exp_len);
      c.tag.skip_add = 8'(skip_model[ring]);
      c.addr = {d.snap_addr_hi[7:0], d.snap_addr_lo};
      c.beats = 10'((16 + exp_len + BusBytes - 1) / BusBytes);
      expect_snap[ring].push_back(c);
      skip_model[ring] = 0;
    end else begin
      skip_model[ring]++;
    end
  endtask

  // APB host
  task automatic apb_access(input logic [11:0] addr, input logic write, input logic [31:0] wdata,
                            output logic [31:0] rdata, output logic err,
                            input logic [3:0] strb = 4'hF);
    int unsigned waits = 0;
    @(posedge clk);
    apb_req.paddr <= addr;
    apb_req.pwrite <= write;
    apb_req.pwdata <= wdata;
    apb_req.pstrb <= write ? strb : 4'h0;
    apb_req.psel <= 1'b1;
    apb_req.penable <= 1'b0;
    @(posedge clk);
    apb_req.penable <= 1'b1;
    forever begin
      @(negedge clk);
      if (apb_rsp.pready) break;
      waits++;
    end
    rdata = apb_rsp.prdata;
    err   = apb_rsp.pslverr;
    if (waits < 1) fail($sformatf("APB access to %03h had no wait state", addr));
    @(posedge clk);
    apb_req.psel <= 1'b0;
    apb_req.penable <= 1'b0;
  endtask

  task automatic wr(logic [11:0] addr, logic [31:0] data, bit expect_err = 1'b0);
    logic [31:0] rdata;
    logic err;
    apb_access(addr, 1'b1, data, rdata, err);
    if (err !== expect_err)
      fail($sformatf("write %03h=%08h: pslverr %0b, expected %0b", addr, data, err, expect_err));
  endtask

  task automatic rd_check(logic [11:0] addr, logic [31:0] expected, logic [31:0] mask = '1,
                          bit expect_err = 1'b0);
    logic [31:0] rdata;
    logic err;
    apb_access(addr, 1'b0, '0, rdata, err);
    if (err !== expect_err)
      fail($sformatf("read %03h: pslverr %0b, expected %0b", addr, err, expect_err));
    if (!expect_err && ((rdata & mask) !== (expected & mask)))
      fail($sformatf("read %03h: %08h, expected %08h (mask %08h)", addr, rdata, expected, mask));
  endtask

  task automatic rd(logic [11:0] addr, output logic [31:0] rdata);
    logic err;
    apb_access(addr, 1'b0, '0, rdata, err);
  endtask

  function automatic logic [11:0] ring_reg(int unsigned ring, logic [11:0] offset);
    return RegRingBase + RegRingStride * 12'(ring) + offset;
  endfunction

  // forwarded register blocks answer one cycle after the request
  int unsigned st_forwards = 0;

  // coefficient v of either set is defined for v below Vmax, every other calibration address is not
  function automatic bit cal_defined(logic [11:0] addr);
    return addr[1:0] == 2'b00 && int'(addr[7:2]) < Cfg.MaxVirt;
  endfunction

  localparam logic [11:0] CalLastSet1 = RegCalBase + RegCalSetStride + 12'(4 * (Cfg.MaxVirt - 1));

  always @(posedge clk) begin
    safety_rsp <= '0;
    cal_rsp <= '0;
    if (safety_req.valid && safety_req.addr >= RegStCtrl && safety_req.addr <= RegStOverrun)
      st_forwards++;
    if (safety_req.valid) begin
      safety_rsp.valid <= 1'b1;
      safety_rsp.rdata <= {20'h5AFE0, safety_req.addr};
    end
    if (cal_req.valid) begin
      cal_rsp.valid <= 1'b1;
      cal_rsp.error <= !cal_defined(cal_req.addr);
      cal_rsp.rdata <= cal_defined(cal_req.addr) ? {20'hCA100, cal_req.addr} : '0;
    end
  end

  // read engine: descriptors land and get their verdict, snapshot reads are checked
  hd_rd_cmd_t cmd_fifo[$];
  int unsigned cb_reads = 0;

  bit always_ready = 1'b0;
  bit hold_done = 1'b0;
  bit hold_desc = 1'b0;
  bit desc_held = 1'b0;
  localparam int unsigned StOrder = 9;
  int unsigned admit_order[$];
  int unsigned expected_order[$] = '{3, 3, 0, 1, 0, 1};

  always @(posedge clk) begin
    rd_cmd_ready <= always_ready || ($urandom_range(0, 3) != 0);
    if (rst_n && rd_cmd_valid && rd_cmd_ready) cmd_fifo.push_back(rd_cmd);
  end

  initial begin : read_engine
    hd_rd_cmd_t c;
    forever begin
      wait (cmd_fifo.size() != 0);
      c = cmd_fifo.pop_front();
      if (c.tag.stream < 4) begin
        hd_desc_t d;
        logic [383:0] payload;
        int unsigned words;
        words = PayloadBytes * 8 / DataW + ((PayloadBytes * 8 % DataW) != 0);
        if (!desc_mem.exists(c.addr)) begin
          fail($sformatf("descriptor read at unknown address %010h", c.addr));
          continue;
        end
        if (c.tag.exp_len != 16'(PayloadBytes) || c.beats != 10'(DescBytes / BusBytes))
          fail($sformatf("descriptor read sizes %0d %0d", c.tag.exp_len, c.beats));
        d = desc_mem[c.addr];
        payload = d;
        if (hold_desc) begin
          desc_held = 1'b1;
          wait (!hold_desc);
          desc_held = 1'b0;
        end
        repeat ($urandom_range(2, 30)) @(posedge clk);
        for (int w = 0; w < words; w++) begin
          land_valid  <= 1'b1;
          land.stream <= c.tag.stream;
          land.land   <= c.tag.land;
          land.addr   <= 10'(w);
          land_data   <= DataW'(payload >> (w * DataW));
          @(posedge clk);
        end
        land_valid <= 1'b0;
        repeat (2) @(posedge clk);
        verdict_valid  <= 1'b1;
        verdict.stream <= c.tag.stream;
        verdict.land   <= c.tag.land;
        verdict.kind   <= kind_mem[c.addr];
        @(posedge clk);
        verdict_valid <= 1'b0;
      end else if (c.tag.stream < 8) begin
        int unsigned r;
        hd_rd_cmd_t  e;
        r = c.tag.stream - 4;
        if (expect_snap[r].size() == 0) begin
          fail($sformatf("unexpected snapshot read on ring %0d", r));
        end else begin
          e = expect_snap[r].pop_front();
          e.tag.land = c.tag.land;
          if (c !== e) fail($sformatf("snapshot read ring %0d: %p, expected %p", r, c, e));
        end
      end else if (c.tag.stream == StreamSelfTest) begin
        hd_rd_cmd_t e;
        if (expect_st_snap.size() == 0) begin
          fail("unexpected self-test snapshot read");
        end else begin
          e = expect_st_snap.pop_front();
          e.tag.land = c.tag.land;
          if (c !== e) fail($sformatf("self-test snapshot read: %p, expected %p", c, e));
        end
      end else if (c.tag.stream == StreamCodebook) begin
        cb_reads++;
        if (c.tag.exp_len != 16'(Cfg.BankCodewords * Cfg.NumCh * 4))
          fail($sformatf("codebook load length %0d", c.tag.exp_len));
        repeat (20) @(posedge clk);
        verdict_valid  <= 1'b1;
        verdict.stream <= StreamCodebook;
        verdict.land   <= c.tag.land;
        verdict.kind   <= E2eOk;
        @(posedge clk);
        verdict_valid <= 1'b0;
      end else begin
        fail($sformatf("read on unused stream %0d", c.tag.stream));
      end
    end
  end

  // staging slots
  always @(posedge clk) begin
    if (rst_n && slot_claim) begin
      if (!slot_free[slot_claim_idx]) fail("claim of a busy staging slot");
      slot_free[slot_claim_idx] <= 1'b0;
    end
  end

  // angles of a result: a weights job of tag 7 has none, and one with tag bit 1 has every angle
  function automatic int unsigned result_count_of(hd_job_t t);
    if (t.fault != 0) return 0;
    if (t.weights && t.tag[2:0] == 3'd7) return 0;
    if (t.weights && t.tag[1]) return Cfg.NumAngles;
    return Cfg.NumAngles - 1;
  endfunction

  // weights on every entry of the port, also on those that the record must leave zero
  function automatic hd_weights_t weights_pattern(hd_job_t t);
    hd_weights_t w;
    w.status = t.tag[0] ? WeightsSingular : WeightsOk;
    for (int k = 0; k < WeightsMaxAngles; k++) begin
      w.exponent[k] = t.tag[7:0] + 8'(3 * k + 1);
      for (int n = 0; n < WeightsMaxCh; n++) begin
        w.weight[k][n].re = t.tag[15:0] ^ 16'(256 * k + n + 1);
        w.weight[k][n].im = ~t.tag[15:0] + 16'(17 * n + k);
      end
    end
    return w;
  endfunction

  // pipeline stand-in: takes tokens, returns credits and slots, produces results in order
  hd_job_t pipe_q[$];

  always @(posedge clk) begin
    job_ready <= ($urandom_range(0, 2) != 0);
    if (rst_n && job_valid && job_ready) begin
      hd_job_t e;
      int unsigned r;
      r = job.ring;
      jobs_seen++;
      admit_order.push_back(job.self_test ? StOrder : r);
      if (job.self_test) begin
        if (expect_st_job.size() == 0) begin
          fail("unexpected self-test job");
        end else begin
          e = expect_st_job.pop_front();
          e.slot = job.slot;
          if (e.weights) e.wseq = WeightSeqW'(wseq_model++);
          if (job !== e)
            fail($sformatf("self-test job\n  got      %s\n  expected %s", job_str(job),
                           job_str(e)));
        end
      end else if (expect_job[r].size() == 0) begin
        fail($sformatf("unexpected job on ring %0d", r));
      end else begin
        e = expect_job[r].pop_front();
        e.slot = job.slot;
        if (e.weights) e.wseq = WeightSeqW'(wseq_model++);
        if (job !== e)
          fail($sformatf("job\n  got      %s\n  expected %s", job_str(job), job_str(e)));
      end
      pipe_q.push_back(job);
    end
  end

  initial begin : pipeline
    hd_job_t t;
    forever begin
      wait (pipe_q.size() != 0);
      t = pipe_q[0];
      repeat ($urandom_range(5, 40)) @(posedge clk);
      credit_return <= 1'b1;
      @(posedge clk);
      credit_return <= 1'b0;
      if (t.fault == 0) begin
        slot_free[t.slot] <= 1'b1;
        if (t.cal_set == 1'b0 && hold_cal) begin
          cal_held_seen = 1'b1;
          wait (!hold_cal);
        end
        cal_release <= 1'b1;
        cal_release_set <= t.cal_set;
        @(posedge clk);
        cal_release <= 1'b0;
      end
      t.rank = t.fault == 0 ? 4'd3 : 4'd0;
      t.exponent = t.fault == 0 ? -8'sd2 : 8'sd0;
      t.low_rank = t.fault == 0 && t.num_basis > 3;
      result_job   <= t;
      result_count <= 3'(result_count_of(t));
      result_weights <= weights_pattern(t);
      for (int p = 0; p < Cfg.NumAngles; p++) begin
        result_peaks[p].index <= CodeIdxW'(t.tag[7:0] + p);
        result_peaks[p].offset <= 16'(100 * p - 50);
        result_peaks[p].score <= 32'(1000 - p);
        result_peaks[p].edge_flag <= p == 1;
      end
      result_valid <= 1'b1;
      @(posedge clk);
      while (!result_ready) @(posedge clk);
      result_valid <= 1'b0;
      void'(pipe_q.pop_front());
    end
  end

  // expected record of a result
  function automatic void expect_record(hd_job_t t, hd_weights_t w, output hd_wr_cmd_t c,
                                        output hd_obj_hdr_t h, output hd_rec_payload_t p,
                                        output hd_weights_t ew);
    int unsigned r = t.ring;
    int unsigned count = result_count_of(t);
    int unsigned slot_bytes = t.weights ? LongSlotBytes : 64;
    logic [1:0] wstatus = (t.weights && t.fault == 0 && count != 0) ? w.status : 2'd0;
    c = '0;
    h = '0;
    p = '0;
    ew = '0;
    c.weights = t.weights;
    c.ring = t.ring;
    c.tag = t.ring_idx[3:0];
    c.addr = CplBase0 + 40'h100_0000 * r + slot_bytes * (t.ring_idx % (1 << ring_size_log2[r]));
    h.data_id = rec_id_model[r];
    h.counter = rec_counter_model[r];
    h.length = t.weights ? 16'(LongRecordBytes - 16) : 16'd48;
    h.flags = 32'(r);
    p.tag = t.tag;
    p.ring_index = t.ring_idx;
    p.fault = t.fault;
    p.status = {4'b0, wstatus, t.fault != 0, t.fault == 0 && t.num_basis > 3};
    ew.status = hd_wstatus_e'(wstatus);
    if (wstatus == WeightsOk) begin
      for (int k = 0; k < count; k++) begin
        ew.exponent[k] = w.exponent[k];
        for (int n = 0; n < t.num_ch; n++) ew.weight[k][n] = w.weight[k][n];
      end
    end
    if (t.fault == 0) begin
      p.rank = 8'd3;
      p.peak_count = 8'(count);
      p.exponent = 8'hFE;
      for (int k = 0; k < count; k++) begin
        p.peaks[k].index = 16'(t.tag[7:0] + k);
        p.peaks[k].offset = 16'(100 * k - 50);
        p.peaks[k].score = 32'(1000 - k);
        p.edge_mask[k] = k == 1;
      end
    end
  endfunction

  // record sink and write completions
  hd_job_t rec_expect[NumRings][$];
  hd_weights_t rec_wexpect[NumRings][$];
  hd_wr_cmd_t done_q[$];

  always @(posedge clk) begin
    if (rst_n && result_valid && result_ready && !result_job.self_test) begin
      rec_expect[result_job.ring].push_back(result_job);
      rec_wexpect[result_job.ring].push_back(result_weights);
    end
  end

  always @(posedge clk) begin
    rec_ready <= ($urandom_range(0, 3) != 0);
    if (rst_n && rec_valid && rec_ready) begin
      int unsigned r;
      hd_wr_cmd_t ec;
      hd_obj_hdr_t eh;
      hd_rec_payload_t ep;
      hd_weights_t ew;
      r = rec_cmd.ring;
      if (rec_expect[r].size() == 0) begin
        fail($sformatf("unexpected record on ring %0d", r));
      end else begin
        expect_record(rec_expect[r].pop_front(), rec_wexpect[r].pop_front(), ec, eh, ep, ew);
        if (rec_cmd !== ec) fail($sformatf("record cmd %p, expected %p", rec_cmd, ec));
        if (rec_hdr !== eh) fail($sformatf("record header %p, expected %p", rec_hdr, eh));
        if (rec_payload !== ep) fail($sformatf("record payload %p, expected %p", rec_payload, ep));
        if (rec_weights !== ew)
          fail($sformatf("record weights of ring %0d index %0d, status %0d expected %0d", r,
                         ep.ring_index, rec_weights.status, ew.status));
        rec_counter_model[r]++;
        records_seen[r]++;
      end
      done_q.push_back(rec_cmd);
    end
  end

  // completions come back in order, with the one chosen record failing
  initial begin : completions
    hd_wr_cmd_t c;
    forever begin
      wait (done_q.size() != 0);
      c = done_q.pop_front();
      repeat ($urandom_range(1, 10)) @(posedge clk);
      while (hold_done) @(posedge clk);
      wr_done_valid <= 1'b1;
      wr_done.ring <= c.ring;
      wr_done.tag <= c.tag;
      wr_done.ok <= !((fail_ring < NumRings) && (c.ring == 2'(fail_ring)) && (c.tag == 4'(fail_index)));
      @(posedge clk);
      wr_done_valid <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (rst_n && jobs_fault.cfg_reject) cfg_rejects++;
    for (int r = 0; r < NumRings; r++) if (rst_n && done_event[r]) done_events[r]++;
  end

  // engine clears and record retry faults
  int unsigned clear_pulses = 0;
  int unsigned retry_pulses = 0;
  int unsigned prog_pulses = 0;
  int unsigned st_admits = 0;

  always @(posedge clk) begin
    if (rst_n && clear) clear_pulses++;
    if (rst_n && jobs_fault.rec_retry) retry_pulses++;
    if (rst_n && jobs_fault.prog_error) prog_pulses++;
  end

  always @(posedge clk) if (rst_n && clear) wseq_model = 0;

  // Admission spacing against a model of the predicted backlog: the match pass of a DoA job, the
  // QR time of a weights job, and the basis pass of a DoA job while the QR time of a weights job
  // is still counted. A job is admitted only once its predicted start lies within the window, and
  // when the window is what holds it, within a few cycles of that.
  localparam int unsigned SpacingSlack = 32;
  localparam int unsigned WindowBound = 250;
  bit spacing_on = 1'b0;
  int unsigned spacing_checked = 0;
  longint z_match = 0;
  longint z_qr = 0;
  longint last_fire = -1;
  longint window_cycles = 0;
  longint fill_cycles = 0;
  longint spacings[$];
  logic job_valid_prev = 1'b0;

  always @(posedge clk) begin
    job_valid_prev <= job_valid;
    if (rst_n && spacing_on && job_valid && !job_valid_prev && job.fault == 0) begin
      longint fire, backlog, qr, base, pass, span;
      fire = longint'(cycle);
      backlog = (z_match > fire) ? z_match - fire : 0;
      qr = (z_qr > fire) ? z_qr - fire : 0;
      base = (backlog > fill_cycles) ? backlog : fill_cycles;
      pass = longint'(job.cw_count) * ((job.num_ch > Cfg.MatchElems) ? 2 : 1);
      span = pass;
      if (job.weights) span = WeightsQrCycles;
      else if (qr > 0 && pass < BasisQrCycles) span = BasisQrCycles;
      if (backlog > window_cycles)
        fail($sformatf("job of ring %0d admitted with a backlog of %0d", job.ring, backlog));
      if (last_fire >= 0) begin
        longint open;
        open = z_match - window_cycles;
        spacings.push_back(fire - last_fire);
        if (open > last_fire + WindowBound) begin
          spacing_checked++;
          if (fire > open + SpacingSlack)
            fail($sformatf("job of ring %0d admitted %0d cycles after the window opened",
                           job.ring, fire - open));
        end
      end
      z_match = fire + base + span;
      if (job.weights) z_qr = fire + base + WeightsQrCycles;
      else if (qr > 0) z_qr = fire + base + BasisQrCycles;
      last_fire = fire;
    end
  end

  task automatic spacing_start();
    repeat (8000) @(posedge clk);
    z_match = 0;
    z_qr = 0;
    last_fire = -1;
    spacings.delete();
    spacing_on = 1'b1;
  endtask

  task automatic wait_idle(int unsigned ring);
    logic [31:0] value;
    do rd(ring_reg(ring, OffRingStatus), value); while (!value[2]);
  endtask

  // the safety unit withdraws a self-test once it is admitted
  always @(posedge clk) begin
    if (rst_n && st_admit) begin
      if (!st_pending) fail("self-test admitted while not pending");
      st_pending <= 1'b0;
      st_admits++;
    end
  end

  task automatic check_prog(string step, logic [31:0] bits, int unsigned pulses);
    rd_check(RegProgError, bits);
    if (prog_pulses != pulses)
      fail($sformatf("%s: %0d programming error pulses, expected %0d", step, prog_pulses, pulses));
  endtask

  task automatic check_pulses(string step, int unsigned clears, int unsigned retries);
    if (clear_pulses != clears)
      fail($sformatf("%s: %0d engine clears, expected %0d", step, clear_pulses, clears));
    if (retry_pulses != retries)
      fail($sformatf("%s: %0d record retry faults, expected %0d", step, retry_pulses, retries));
  endtask

  function automatic logic [31:0] bank_status();
    logic [31:0] value = '0;
    for (int b = 0; b < Cfg.NumBanks; b++) value[2*b+:2] = bank_state[b];
    return value;
  endfunction

  task automatic wait_cpl(int unsigned ring, logic [15:0] index);
    logic [31:0] value;
    do begin
      repeat (50) @(posedge clk);
      rd(ring_reg(ring, OffCplProd), value);
    end while (value[15:0] != index);
  endtask

  task automatic setup_ring(int unsigned ring, int unsigned size_log2, int unsigned level);
    ring_size_log2[ring] = size_log2;
    desc_base_model[ring] = DescBase0 + 40'h100_0000 * ring;
    wr(ring_reg(ring, OffDescBaseLo), DescBase0[31:0] + 32'h100_0000 * ring);
    wr(ring_reg(ring, OffDescBaseHi), 32'(DescBase0[39:32]));
    wr(ring_reg(ring, OffCplBaseLo), CplBase0[31:0] + 32'h100_0000 * ring);
    wr(ring_reg(ring, OffCplBaseHi), 32'(CplBase0[39:32]));
    wr(ring_reg(ring, OffRingSize), size_log2);
    wr(ring_reg(ring, OffRecDataId), 32'hDA7A_0000 + ring);
    rec_id_model[ring] = 32'hDA7A_0000 + ring;
    wr(ring_reg(ring, OffRingCtrl), {level[2:0], 4'b0000});
  endtask

  // a self-test setup and the token and snapshot read it should give
  task automatic place_st(hd_desc_t d, bit weights = 1'b0);
    hd_job_t t = '0;
    hd_rd_cmd_t c = '0;
    logic [7:0] f = expect_fault(d, E2eOk, 1'b0);
    int unsigned exp_len = 4 * d.num_virt * d.num_snap;
    if (f == 8'h41) f = 8'h00;
    t.self_test = 1'b1;
    t.fault = f;
    expect_fields(t, d, f);
    t.weights = weights;
    if (weights) t.load_frac = d.load_frac;
    expect_st_job.push_back(t);
    if (f == 0) begin
      c.tag.stream = StreamSelfTest;
      c.tag.exp_len = 16'(exp_len);
      c.tag.skip_add = 8'(st_skip_model);
      c.addr = {d.snap_addr_hi[7:0], d.snap_addr_lo};
      c.beats = 10'((16 + exp_len + BusBytes - 1) / BusBytes);
      expect_st_snap.push_back(c);
      st_skip_model = 0;
    end else begin
      st_skip_model++;
    end
    st_desc <= d;
    st_weights <= weights;
  endtask

  function automatic hd_desc_t st_good_desc(int unsigned bank);
    hd_desc_t d = good_desc(3, 200);
    d.tag = '0;
    d.snap_addr_lo = 32'h00F0_0000;
    d.bank = 8'(bank);
    d.flags = 8'h1;
    return d;
  endfunction

  task automatic wait_prefetched(int unsigned ring, int unsigned count);
    logic [31:0] value;
    do rd(ring_reg(ring, OffRingStatus), value); while (value[7:4] != 4'(count));
  endtask

  initial begin : main
    logic [31:0] value;
    hd_desc_t d;
    for (int b = 0; b < Cfg.NumBanks; b++)
    bank_state[b] = (b == InvalidBank) ? BankInvalid : BankValid;
    for (int r = 0; r < NumRings; r++) begin
      skip_model[r] = 0;
      rec_counter_model[r] = '0;
      records_seen[r] = 0;
      done_events[r] = 0;
      ring_size_log2[r] = 4;
      desc_base_model[r] = DescBase0 + 40'h100_0000 * r;
    end
    repeat (4) @(posedge clk);

    // a read whose setup phase is the first cycle after reset ends
    fork
      begin
        @(posedge clk);
        rst_n <= 1'b1;
      end
    join_none
    rd_check(RegBuild2, {8'(Cfg.MaxVirt), 8'(Cfg.MaxSnap), 16'(Cfg.BankCodewords)});
    repeat (3) @(posedge clk);

    // reset values and access rules
    rd_check(RegId, 32'h4844_0100);
    rd_check(RegBuild, {
             3'b0,
             Cfg.AxiDataW == 256,
             4'(Cfg.NumSlots),
             4'(Cfg.NumBanks),
             4'(Cfg.NumAngles),
             8'(Cfg.NumBasis),
             8'(Cfg.NumCh)
             });
    rd_check(RegBuild2, {8'(Cfg.MaxVirt), 8'(Cfg.MaxSnap), 16'(Cfg.BankCodewords)});
    rd_check(RegStatus, 32'h9);
    rd_check(RegCredit, ResetCredit);
    rd_check(RegRankFrac, 32'h100);
    rd_check(RegRankFloor, ResetRankFloor);
    rd_check(RegAdmitWindow, ResetAdmitWindow);
    rd_check(RegWatchdog, 32'h10000);
    rd_check(RegRetry, 32'h3);
    rd_check(RegSkipLimit, 32'h10);
    rd_check(RegStreamBase + OffStreamCtrl, 32'h101);
    rd_check(RegStreamBase + 12'h90 + OffStreamCtrl, 32'h001);
    rd_check(ring_reg(2, OffRingSize), 32'h4);
    rd_check(ring_reg(2, OffRingStatus), 32'h4);
    rd_check(12'h00C, 0, '1, 1'b1);
    rd_check(12'h1A0, 0, '1, 1'b1);
    rd_check(ring_reg(1, 12'h34), 0, '1, 1'b1);
    rd_check(12'h011, 0, '1, 1'b1);
    wr(RegId, 32'h1, 1'b1);
    wr(ring_reg(0, OffCplProd), 32'h1, 1'b1);
    wr(RegCredit, 32'h0, 1'b1);
    rd_check(RegCredit, ResetCredit);
    wr(ring_reg(0, OffRingSize), 32'h0, 1'b1);
    wr(ring_reg(0, OffRingSize), 32'h10, 1'b1);
    if (Cfg.NumBanks < 4) wr(RegCbCmd, 32'h8000_0003, 1'b1);
    wr(RegCbAddrLo, 32'hFFFF_FFFF);
    rd_check(RegCbAddrLo, 32'hFFFF_FFFF & ~32'(BusBytes - 1));
    wr(ring_reg(3, OffDescBaseLo), 32'hFFFF_FFFF);
    rd_check(ring_reg(3, OffDescBaseLo), 32'hFFFF_FFC0);
    wr(RegStreamBase + 12'h30 + OffStreamDataId, 32'h1234_5678);
    if (stream_cfg[3].data_id !== 32'h1234_5678) fail("stream 3 data id not driven");
    wr(RegStreamBase + 12'h30 + OffStreamCtrl, 32'h0000_0103, 1'b0);
    rd_check(RegStreamBase + 12'h30 + OffStreamCtrl, 32'h0000_0103);
    begin
      logic [31:0] unused;
      logic err;
      apb_access(RegStreamBase + 12'h30 + OffStreamCtrl, 1'b1, 32'h0000_02FF, unused, err, 4'b0010);
      if (err) fail("byte write refused");
    end
    rd_check(RegStreamBase + 12'h30 + OffStreamCtrl, 32'h0000_0003);
    rd_check(12'h404, {20'h5AFE0, 12'h404});
    rd_check(CalLastSet1, {20'hCA100, CalLastSet1});
    rd_check(12'h9FC, 0, '1, 1'b1);
    stream_sts[5] = '{ref_cnt: 16'hBEEF, skip: 8'h07, ref_valid: 1'b1};
    rd_check(RegStreamBase + 12'h50 + OffStreamStatus, 32'h0107_BEEF);

    // every read-only register refuses a write and keeps its value
    rd_check(RegBankStatus, bank_status());
    wr(RegBuild, 32'h0, 1'b1);
    wr(RegBuild2, 32'h0, 1'b1);
    wr(RegStatus, 32'h0, 1'b1);
    wr(RegBankStatus, 32'hFFFF_FFFF, 1'b1);
    wr(RegStreamBase + 12'h50 + OffStreamStatus, 32'h0, 1'b1);
    for (int r = 0; r < NumRings; r++) begin
      wr(ring_reg(r, OffCplProd), 32'h5, 1'b1);
      wr(ring_reg(r, OffRingStatus), 32'h3, 1'b1);
      rd_check(ring_reg(r, OffCplProd), 32'h0);
      rd_check(ring_reg(r, OffRingStatus), 32'h4);
    end
    rd_check(RegStatus, 32'h9);
    rd_check(RegBankStatus, bank_status());
    check_pulses("registers", 0, 0);
    check_prog("registers", 32'h0, 0);
    $display("registers done");

    // ring 0: eight entries, mixed faults, ten descriptors so the completion ring fills
    setup_ring(0, 3, 2);
    setup_ring(1, 4, 2);
    setup_ring(2, 2, 5);
    wr(ring_reg(0, OffRecCounter), 32'd100);
    rec_counter_model[0] = 16'd100;
    for (int i = 0; i < 8; i++) begin
      d = good_desc(0, i);
      case (i)
        4: ;
        5: d.bank = 8'(InvalidBank);
        7: d.snap_addr_lo = d.snap_addr_lo + 32'h4;
        default: ;
      endcase
      if (i == 2) d.num_basis = 8'(Cfg.NumBasis);
      if (i == 2) d.num_ch = 8'(Cfg.NumBasis - 1);
      if (i == 2) d.num_virt = 8'(Cfg.NumBasis - 1);
      place(0, i, d, (i == 4) ? E2eCrc : E2eOk);
    end

    // ring 1 and ring 2 compete, ring 2 at a higher priority
    for (int i = 0; i < 6; i++) begin
      d = good_desc(1, i);
      if (i == 3) d.num_snap = 8'd64;
      if (i == 3) d.num_virt = 8'd32;
      if (i == 4) d.num_sub = 8'd3;
      if (i == 4) d.num_virt = 8'(Cfg.NumCh + 1);
      place(1, i, d, (i == 1) ? E2eId : E2eOk);
    end
    for (int i = 0; i < 4; i++) place(2, i, good_desc(2, i), E2eOk);

    wr(ring_reg(0, OffDescProd), 32'd8);
    wr(ring_reg(1, OffDescProd), 32'd6);
    wr(ring_reg(2, OffDescProd), 32'd4);
    wr(ring_reg(0, OffRingCtrl), 32'h21);
    wr(ring_reg(1, OffRingCtrl), 32'h21);
    wr(ring_reg(2, OffRingCtrl), 32'h51);
    wr(ring_reg(0, OffRingSize), 32'h4, 1'b1);
    wr(ring_reg(0, OffDescCons), 32'h4, 1'b1);
    wr(ring_reg(0, OffRecCounter), 32'h4, 1'b1);
    hold_cal = 1'b1;
    wr(RegCtrl, 32'h1);

    // a calibration write to a set in use is refused until the job releases it
    wait (cal_held_seen);
    wr(12'h800, 32'h4000, 1'b1);
    hold_cal = 1'b0;

    // descriptors 8 and 9 reuse ring slots 0 and 1 once those are admitted
    do rd(ring_reg(0, OffDescCons), value); while (value[15:0] < 2);
    for (int i = 8; i < 10; i++) begin
      d = good_desc(0, i);
      if (i == 8) d.num_snap = 8'(Cfg.MaxSnap + 1);
      place(0, i, d, E2eOk);
    end
    wr(ring_reg(0, OffDescProd), 32'd10);

    wait_cpl(2, 16'd4);
    wait_cpl(1, 16'd6);
    wait_cpl(0, 16'd8);
    rd(ring_reg(0, OffDescCons), value);
    if (value != 8) fail($sformatf("ring 0 admitted past its completion space: %0d", value));
    wr(ring_reg(0, OffCplHostCons), 32'd8);
    wait_cpl(0, 16'd10);
    rd_check(ring_reg(0, OffRecCounter), 32'd110);
    rd_check(ring_reg(0, OffRingStatus), 32'h5);
    if (cfg_rejects != 5) fail($sformatf("%0d configuration rejects, expected 5", cfg_rejects));
    wr(12'h800, 32'h4000, 1'b0);
    wr(CalLastSet1, 32'h4000, 1'b0);
    if (done_events[0] != 10 || done_events[1] != 6) fail("done events miscounted");
    check_prog("rings", 32'h41, 4);
    $display("rings done");

    // a record that fails its retries stops ring 1, later records are dropped
    fail_ring  = 1;
    fail_index = 7;
    for (int i = 6; i < 10; i++) place(1, i, good_desc(1, i), E2eOk);
    wr(ring_reg(1, OffDescProd), 32'd10);
    do begin
      repeat (50) @(posedge clk);
      rd(ring_reg(1, OffRingStatus), value);
    end while ((value & 32'h7) != 32'h6);
    rd_check(ring_reg(1, OffCplProd), 32'd7);
    if (records_seen[1] < 8) fail("records before the failure were not written");
    for (int r = 0; r < NumRings; r++) begin
      rec_expect[r].delete();
      rec_wexpect[r].delete();
      expect_job[r].delete();
      expect_snap[r].delete();
    end
    fail_ring = NumRings;

    // recovery: the host restarts the ring at the failed record with its counter
    wr(ring_reg(1, OffDescCons), 32'd7);
    rd_check(ring_reg(1, OffCplProd), 32'd7);
    wr(ring_reg(1, OffRecCounter), 32'd7);
    rec_counter_model[1] = 16'd7;
    for (int i = 7; i < 10; i++) place(1, i, good_desc(1, i), E2eOk);
    wr(ring_reg(1, OffRingCtrl), 32'h21);
    rd_check(ring_reg(1, OffRingStatus), 32'h1, 32'h3);
    wait_cpl(1, 16'd10);
    rd_check(ring_reg(1, OffRecCounter), 32'd10);
    check_pulses("stop and recovery", 0, 1);
    $display("stop and recovery done");

    // codebook load
    wr(RegCbAddrHi, 32'h77);
    wr(RegCbCmd, 32'h8000_0001);
    rd_check(RegCbCmd, 32'h4000_0001);
    wr(RegCbCmd, 32'h8000_0000, 1'b1);

    // a write that leaves the START byte unwritten is no START, whatever that lane carries
    begin
      logic [31:0] unused;
      logic err;
      int unsigned pulses;
      repeat (2) @(posedge clk);
      pulses = prog_pulses;
      apb_access(RegCbCmd, 1'b1, 32'h8000_0001, unused, err, 4'b0001);
      if (err) fail("CB_CMD write of byte 0 during a load refused");
      repeat (4) @(posedge clk);
      if (prog_pulses != pulses)
        fail("CB_CMD write of byte 0 during a load raised a programming error");
      rd_check(RegCbCmd, 32'h4000_0001);
    end
    wait (load_req_valid);
    repeat (5) @(posedge clk);
    load_req_ready <= 1'b1;
    @(posedge clk);
    load_req_ready <= 1'b0;
    wait (cb_reads == 1);
    repeat (40) @(posedge clk);
    rd_check(RegCbCmd, 32'h0000_0001);
    rd_check(RegStatus, 32'h9);
    $display("codebook done");

    // engine reset while the bus is busy
    axi_idle <= 1'b0;
    wr(RegCtrl, 32'h3);
    rd_check(RegStatus, 32'h4, 32'h5);
    rd_check(RegCtrl, 32'h3);
    repeat (20) @(posedge clk);
    if (!drain || clear) fail("drain not held while the bus is busy");
    axi_idle <= 1'b1;
    wait (clear);
    @(negedge clk);
    @(negedge clk);
    if (clear) fail("clear longer than one cycle");
    if (drain) fail("drain held after the clear");
    rd_check(RegStatus, 32'h9);
    rd_check(RegCtrl, 32'h1);
    rd_check(ring_reg(0, OffDescCons), 32'h0);
    rd_check(ring_reg(0, OffCplProd), 32'h0);
    rd_check(ring_reg(1, OffRingStatus), 32'h4);
    rd_check(ring_reg(0, OffRecCounter), 32'd110);
    rd_check(ring_reg(0, OffRingSize), 32'h3);
    check_pulses("engine reset", 1, 1);
    $display("engine reset done");

    // priority, round-robin and alive poisoning, with the admission window open so that a
    // running job never waits for it and the turns stay those of the arbiter alone
    setup_ring(3, 4, 7);
    wr(RegCtrl, 32'h0);
    wr(RegAdmitWindow, 32'h0000_FFFF);
    for (int r = 0; r < NumRings; r++) begin
      wr(ring_reg(r, OffRecCounter), 32'h8000 + r);
      wr(ring_reg(r, OffCplHostCons), 32'h0);
      rec_counter_model[r] = 16'h8000 + 16'(r);
    end
    poison_rings <= 4'b0010;
    always_ready = 1'b1;
    for (int i = 0; i < 2; i++) begin
      place(0, i, good_desc(0, i), E2eOk);
      place(1, i, good_desc(1, i), (i == 1) ? E2eCrc : E2eOk, 1'b1);
      d = good_desc(3, i);
      d.num_basis = d.num_ch + 1;
      place(3, i, d, E2eOk);
    end
    for (int r = 0; r < NumRings; r++) if (r != 2) wr(ring_reg(r, OffDescProd), 32'd2);
    wr(ring_reg(0, OffRingCtrl), 32'h11);
    wr(ring_reg(1, OffRingCtrl), 32'h11);
    wr(ring_reg(3, OffRingCtrl), 32'h71);
    for (int r = 0; r < NumRings; r++) begin
      if (r == 2) continue;
      do rd(ring_reg(r, OffRingStatus), value); while (value[7:4] != 4'd2);
    end
    admit_order.delete();
    wr(RegCtrl, 32'h1);
    wait_cpl(0, 16'd2);
    wait_cpl(1, 16'd2);
    wait_cpl(3, 16'd2);
    if (admit_order != expected_order) fail($sformatf("admission order %p", admit_order));
    wr(RegAdmitWindow, ResetAdmitWindow);
    rd_check(ring_reg(1, OffRecCounter), 32'h8003);
    poison_rings <= '0;
    $display("priority done");

    // validation limits, each exactly at and one above its bound
    wr(ring_reg(2, OffRingSize), 32'd4);
    ring_size_log2[2] = 4;
    begin
      hd_desc_t base;
      base = good_desc(2, 0);
      base.num_snap = 8'(Cfg.MaxSnap);
      base.num_sub = 8'(256 / Cfg.MaxSnap);
      base.num_virt = 8'(Cfg.SlotSamples / Cfg.MaxSnap);
      base.num_ch = base.num_virt - base.num_sub + 8'd1;
      base.num_basis = (base.num_ch < Cfg.NumBasis) ? base.num_ch : 8'(Cfg.NumBasis);
      for (int i = 0; i < 8; i++) begin
        d = base;
        d.tag = 32'hB000_0000 + i;
        case (i)
          1: d.num_sub = d.num_sub + 8'd1;
          2: begin
            d.num_virt = d.num_virt + 8'd1;
            d.num_ch   = d.num_ch + 8'd1;
          end
          3: d.num_ch = d.num_ch + 8'd1;
          4: d.num_ch = 8'(Cfg.NumCh + 1);
          5: d.cw_count = 16'(Cfg.BankCodewords + 1);
          6: d.num_sub = 8'd0;
          7: d.num_angles = 8'(Cfg.NumAngles + 1);
          default: ;
        endcase
        place(2, i, d, E2eOk);
      end
    end
    cfg_rejects = 0;
    wr(ring_reg(2, OffDescProd), 32'd8);
    wr(ring_reg(2, OffRingCtrl), 32'h01);
    wait_cpl(2, 16'd8);
    if (cfg_rejects != 7) fail($sformatf("%0d configuration rejects, expected 7", cfg_rejects));
    $display("limits done");

    check_prog("limits", 32'h51, 5);
    wr(RegProgError, 32'h0000_0040);
    rd_check(RegProgError, 32'h11);
    wr(RegProgError, 32'hFFFF_FFFF);
    rd_check(RegProgError, 32'h0);

    // ring positions refused while the ring is disabled with a job in flight
    hold_done = 1'b1;
    for (int i = 8; i < 10; i++) place(2, i, good_desc(2, i), E2eOk);
    wr(ring_reg(2, OffDescProd), 32'd10);
    do rd(ring_reg(2, OffDescCons), value); while (value[15:0] != 16'd10);
    wr(ring_reg(2, OffRingCtrl), 32'h0);
    rd_check(ring_reg(2, OffRingStatus), 32'h0, 32'h7);
    wr(ring_reg(2, OffDescCons), 32'd3, 1'b1);
    wr(ring_reg(2, OffRecCounter), 32'd3, 1'b1);
    wr(ring_reg(2, OffRingSize), 32'd5, 1'b1);
    rd_check(ring_reg(2, OffDescCons), 32'd10);
    rd_check(ring_reg(2, OffRingSize), 32'd4);
    check_prog("ring not idle", 32'h4, 8);
    hold_done = 1'b0;
    wait_cpl(2, 16'd10);
    rd_check(ring_reg(2, OffRingStatus), 32'h4, 32'h7);
    wr(ring_reg(2, OffDescCons), 32'd10);
    wr(ring_reg(2, OffRecCounter), rec_counter_model[2]);
    rd_check(ring_reg(2, OffCplProd), 32'd10);
    check_prog("ring idle", 32'h4, 8);
    wr(RegProgError, 32'h4);

    // self-test setup writes are refused while a self-test is pending or busy
    st_forwards = 0;
    st_busy <= 1'b1;
    wr(RegStAddrLo, 32'h100, 1'b1);
    wr(RegStExpSig, 32'h1, 1'b1);
    wr(RegStCtrl, 32'h0);
    wr(RegStPass, 32'h0);
    rd_check(RegStShape, {20'h5AFE0, RegStShape});
    if (st_forwards != 3)
      fail($sformatf("%0d self-test accesses forwarded, expected 3", st_forwards));
    check_prog("self-test busy", 32'h20, 10);
    st_busy <= 1'b0;
    wr(RegStAddrLo, 32'h100);
    wr(RegStExpSig, 32'h1);
    if (st_forwards != 5)
      fail($sformatf("%0d self-test accesses forwarded, expected 5", st_forwards));
    begin
      logic [31:0] unused;
      logic err;
      apb_access(RegProgError, 1'b1, 32'h0000_2020, unused, err, 4'b0010);
      if (err) fail("PROG_ERROR byte write refused");
    end
    rd_check(RegProgError, 32'h20);
    wr(RegProgError, 32'h20);
    check_prog("cleared", 32'h0, 10);
    $display("refused writes done");

    // an eligible self-test is admitted ahead of waiting rings
    wr(RegCtrl, 32'h0);
    always_ready = 1'b1;
    for (int r = 0; r < 2; r++) begin
      for (int i = 2; i < 4; i++) place(r, i, good_desc(r, i), E2eOk);
      wr(ring_reg(r, OffDescProd), 32'd4);
      wr(ring_reg(r, OffRingCtrl), 32'h11);
    end
    wait_prefetched(0, 2);
    wait_prefetched(1, 2);
    place_st(st_good_desc(0));
    st_pending <= 1'b1;
    repeat (10) @(posedge clk);
    admit_order.delete();
    wr(RegCtrl, 32'h1);
    wait_cpl(0, 16'd4);
    wait_cpl(1, 16'd4);
    if (admit_order.size() != 5 || admit_order[0] != StOrder)
      fail($sformatf("admission order with a self-test %p", admit_order));
    if (st_admits != 1 || st_pending) fail("self-test not admitted once");
    $display("eligible self-test done");

    // a self-test on an invalid bank waits and the rings run on
    place_st(st_good_desc(InvalidBank));
    expect_st_job.delete();
    expect_st_snap.delete();
    st_pending <= 1'b1;
    for (int i = 4; i < 6; i++) place(0, i, good_desc(0, i), E2eOk);
    wr(ring_reg(0, OffDescProd), 32'd6);
    wait_cpl(0, 16'd6);
    if (st_admits != 1 || !st_pending) fail("self-test on an invalid bank was admitted");
    place_st(st_good_desc(InvalidBank));
    bank_state[InvalidBank] = BankValid;
    wait (st_admits == 2);
    @(posedge clk);
    bank_state[InvalidBank] = BankInvalid;
    $display("ineligible self-test done");

    // a queued load of the self-test's bank keeps it pending
    wr(RegCbCmd, 32'h8000_0000);
    place_st(st_good_desc(0));
    expect_st_job.delete();
    expect_st_snap.delete();
    st_pending <= 1'b1;
    repeat (200) @(posedge clk);
    if (st_admits != 2) fail("self-test admitted while its bank had a load queued");
    place_st(st_good_desc(0));
    wait (load_req_valid);
    load_req_ready <= 1'b1;
    @(posedge clk);
    load_req_ready <= 1'b0;
    wait (st_admits == 3);
    rd_check(RegCbCmd, 32'h0000_0000, 32'h4000_0003);
    $display("self-test behind a load done");

    // a setup that breaks a rule is admitted at once, poisoned, whatever its bank
    begin
      hd_desc_t d;
      d = st_good_desc(InvalidBank);
      d.num_basis = d.num_ch + 8'd1;
      cfg_rejects = 0;
      place_st(d);
      st_pending <= 1'b1;
      wait (st_admits == 4);
      place_st(st_good_desc(0));
      st_pending <= 1'b1;
      wait (st_admits == 5);
      repeat (100) @(posedge clk);
      if (cfg_rejects != 1) fail($sformatf("%0d configuration rejects, expected 1", cfg_rejects));
      if (expect_st_job.size() != 0 || expect_st_snap.size() != 0)
        fail("self-test traffic missing");
    end
    $display("poisoned self-test done");

    repeat (20) @(posedge clk);
    check_pulses("end", 1, 1);

    // an undefined calibration address is an address error, also in a set that a job holds
    begin
      int unsigned pulses;
      hold_cal = 1'b1;
      cal_held_seen = 1'b0;
      place(0, 6, good_desc(0, 6), E2eOk);
      wr(ring_reg(0, OffDescProd), 32'd7);
      wait (cal_held_seen);
      pulses = prog_pulses;
      wr(RegCalBase + 12'(4 * Cfg.MaxVirt), 32'h4000, 1'b1);
      wr(RegCalBase + 12'h2, 32'h4000, 1'b1);
      repeat (4) @(posedge clk);
      if (prog_pulses != pulses)
        fail("a write to an undefined calibration address raised a programming error");
      rd_check(RegProgError, 32'h0);
      wr(RegCalBase, 32'h4000, 1'b1);
      repeat (4) @(posedge clk);
      if (prog_pulses != pulses + 1) fail("calibration of a set in use not reported");
      rd_check(RegProgError, 32'h40);
      wr(RegProgError, 32'h40);
      hold_cal = 1'b0;
      wait_cpl(0, 16'd7);
    end
    $display("undefined calibration address done");

    // RING_SIZE is refused while descriptors read under the old size are held
    begin
      int unsigned pulses;
      wr(RegCtrl, 32'h0);
      wr(ring_reg(2, OffDescCons), 32'd20);
      wr(ring_reg(2, OffCplHostCons), 32'd20);
      for (int i = 20; i < 22; i++) begin
        logic [39:0] addr = DescBase0 + 40'h100_0000 * 2 + 64 * (i % (1 << ring_size_log2[2]));
        d = good_desc(2, i);
        d.tag = 32'hBAD0_0000 + i;
        desc_mem[addr] = d;
        kind_mem[addr] = E2eOk;
      end
      wr(ring_reg(2, OffDescProd), 32'd22);
      wr(ring_reg(2, OffRingCtrl), 32'h01);
      wait_prefetched(2, 2);
      wr(ring_reg(2, OffRingCtrl), 32'h00);
      pulses = prog_pulses;
      wr(ring_reg(2, OffRingSize), 32'd5, 1'b1);
      rd_check(ring_reg(2, OffRingSize), 32'd4);
      repeat (4) @(posedge clk);
      if (prog_pulses != pulses + 1) fail("RING_SIZE refusal not reported");
      rd_check(RegProgError, 32'h4);
      wr(RegProgError, 32'h4);

      // DESC_CONS drops them, and they are read again from the slots of the new size
      wr(ring_reg(2, OffDescCons), 32'd20);
      rd_check(ring_reg(2, OffRingStatus), 32'h4, 32'hF7);
      wr(ring_reg(2, OffRingSize), 32'd5);
      ring_size_log2[2] = 5;
      for (int i = 20; i < 22; i++) place(2, i, good_desc(2, i), E2eOk);
      wr(ring_reg(2, OffRingCtrl), 32'h01);
      wr(RegCtrl, 32'h1);
      wait_cpl(2, 16'd22);
      if (prog_pulses != pulses + 1) fail("RING_SIZE of an idle ring with no prefetch refused");
    end
    $display("ring size with prefetched descriptors done");

    // a stopped ring takes ENABLE only after DESC_CONS
    begin
      int unsigned pulses;
      logic [15:0] counter;
      counter = rec_counter_model[1];
      fail_ring = 1;
      fail_index = 5;
      for (int i = 4; i < 7; i++) place(1, i, good_desc(1, i), E2eOk);
      wr(ring_reg(1, OffDescProd), 32'd7);
      do begin
        repeat (50) @(posedge clk);
        rd(ring_reg(1, OffRingStatus), value);
      end while ((value & 32'h7) != 32'h6);
      rd_check(ring_reg(1, OffCplProd), 32'd5);
      for (int r = 0; r < NumRings; r++) begin
        rec_expect[r].delete();
        rec_wexpect[r].delete();
        expect_job[r].delete();
        expect_snap[r].delete();
      end
      fail_ring = NumRings;

      pulses = prog_pulses;
      wr(ring_reg(1, OffRingCtrl), 32'h31, 1'b1);
      rd_check(ring_reg(1, OffRingStatus), 32'h6, 32'h7);
      rd_check(ring_reg(1, OffRingCtrl), 32'h10);
      repeat (4) @(posedge clk);
      if (prog_pulses != pulses + 1) fail("ENABLE of a stopped ring not reported");
      rd_check(RegProgError, 32'h2);
      wr(RegProgError, 32'h2);
      wr(ring_reg(1, OffRingCtrl), 32'h10);

      // recovery from the failed record
      wr(ring_reg(1, OffDescCons), 32'd5);
      rd_check(ring_reg(1, OffRingStatus), 32'h4, 32'h7);
      wr(ring_reg(1, OffRecCounter), 32'(counter + 16'd1));
      rec_counter_model[1] = counter + 16'd1;
      for (int i = 5; i < 7; i++) place(1, i, good_desc(1, i), E2eOk);
      wr(ring_reg(1, OffRingCtrl), 32'h11);
      rd_check(ring_reg(1, OffRingStatus), 32'h1, 32'h3);
      wait_cpl(1, 16'd7);
      rd_check(ring_reg(1, OffRecCounter), 32'(counter + 16'd3));
    end
    $display("stopped ring done");

    // DESC_BASE is refused while the ring is enabled or has a descriptor read outstanding
    begin
      int unsigned pulses;
      logic [39:0] old_base;
      logic [39:0] new_base;
      old_base = desc_base_model[2];
      new_base = old_base + 40'h10_0000;
      wr(RegCtrl, 32'h0);
      hold_desc = 1'b1;
      place(2, 22, good_desc(2, 22), E2eOk);
      wr(ring_reg(2, OffDescProd), 32'd23);
      wait (desc_held);
      pulses = prog_pulses;
      wr(ring_reg(2, OffDescBaseLo), new_base[31:0], 1'b1);
      wr(ring_reg(2, OffRingCtrl), 32'h0);
      wr(ring_reg(2, OffDescBaseLo), new_base[31:0], 1'b1);
      wr(ring_reg(2, OffDescBaseHi), 32'(new_base[39:32]) + 32'h1, 1'b1);
      rd_check(ring_reg(2, OffDescBaseLo), old_base[31:0]);
      rd_check(ring_reg(2, OffDescBaseHi), 32'(old_base[39:32]));
      repeat (4) @(posedge clk);
      if (prog_pulses != pulses + 3) fail("DESC_BASE refusals not reported");
      rd_check(RegProgError, 32'h4);
      wr(RegProgError, 32'h4);
      if (desc_drop[2] != '0) fail("a live descriptor read marked as dropped");

      // once the read has landed the write is taken, and the prefetched descriptor keeps the old base
      hold_desc = 1'b0;
      wait_prefetched(2, 1);
      wr(ring_reg(2, OffDescBaseLo), new_base[31:0]);
      wr(ring_reg(2, OffDescBaseHi), 32'(new_base[39:32]));
      desc_base_model[2] = new_base;
      rd_check(ring_reg(2, OffDescBaseLo), new_base[31:0]);
      rd_check(ring_reg(2, OffRingStatus), 32'h14, 32'hF7);
      place(2, 23, good_desc(2, 23), E2eOk);
      wr(ring_reg(2, OffDescProd), 32'd24);
      wr(ring_reg(2, OffRingCtrl), 32'h01);
      wr(RegCtrl, 32'h1);
      wait_cpl(2, 16'd24);
      if (prog_pulses != pulses + 3) fail("DESC_BASE of a disabled ring with no read out refused");
    end
    $display("descriptor base done");

    // a read dropped by DESC_CONS is outstanding until it lands, and is never admitted
    begin
      int unsigned pulses;
      logic [39:0] addr;
      addr = desc_base_model[2] + 64 * (24 % (1 << ring_size_log2[2]));
      wr(RegCtrl, 32'h0);
      hold_desc = 1'b1;
      d = good_desc(2, 24);
      d.tag = 32'hBAD0_0024;
      desc_mem[addr] = d;
      kind_mem[addr] = E2eOk;
      wr(ring_reg(2, OffDescProd), 32'd25);
      wait (desc_held);
      wr(ring_reg(2, OffRingCtrl), 32'h00);
      wr(ring_reg(2, OffDescCons), 32'd24);
      @(negedge clk);
      if (desc_drop[2] == '0) fail("the read dropped by DESC_CONS is not marked");
      pulses = prog_pulses;
      wr(ring_reg(2, OffDescBaseLo), desc_base_model[2][31:0], 1'b1);
      wr(ring_reg(2, OffRingSize), 32'd4, 1'b1);
      rd_check(ring_reg(2, OffRingStatus), 32'h04, 32'hF7);
      hold_desc = 1'b0;
      wait (desc_drop[2] == '0);
      wr(ring_reg(2, OffDescBaseLo), desc_base_model[2][31:0]);
      rd_check(ring_reg(2, OffRingStatus), 32'h04, 32'hF7);
      repeat (4) @(posedge clk);
      if (prog_pulses != pulses + 2) fail("refusals during a dropped read not reported");
      rd_check(RegProgError, 32'h4);
      wr(RegProgError, 32'h4);
      place(2, 24, good_desc(2, 24), E2eOk);
      wr(ring_reg(2, OffRingCtrl), 32'h01);
      wr(RegCtrl, 32'h1);
      wait_cpl(2, 16'd25);
    end
    $display("dropped descriptor read done");

    // WEIGHTS is refused on a live ring, in the write that disables it and with a job in flight,
    // and taken on a disabled idle ring, also in a write that enables it
    begin
      int unsigned pulses;
      int unsigned clears;
      int unsigned admits;
      wr(ring_reg(3, OffRingCtrl), 32'h0);
      wait_idle(3);
      wr(RegProgError, 32'h7F);
      wr(ring_reg(3, OffDescProd), 32'd0);
      wr(ring_reg(3, OffDescCons), 32'd0);
      wr(ring_reg(3, OffCplHostCons), 32'd0);
      wr(ring_reg(3, OffRecCounter), 32'h300);
      rec_counter_model[3] = 16'h300;
      pulses = prog_pulses;
      wr(ring_reg(3, OffRingCtrl), 32'h31);
      wr(ring_reg(3, OffRingCtrl), 32'h131, 1'b1);
      rd_check(ring_reg(3, OffRingCtrl), 32'h31);
      wr(ring_reg(3, OffRingCtrl), 32'h130, 1'b1);
      rd_check(ring_reg(3, OffRingCtrl), 32'h31);
      hold_done = 1'b1;
      place(3, 0, good_desc(3, 0), E2eOk);
      wr(ring_reg(3, OffDescProd), 32'd1);
      do rd(ring_reg(3, OffDescCons), value); while (value[15:0] != 16'd1);
      wr(ring_reg(3, OffRingCtrl), 32'h30);
      rd_check(ring_reg(3, OffRingStatus), 32'h0, 32'h7);
      wr(ring_reg(3, OffRingCtrl), 32'h130, 1'b1);
      rd_check(ring_reg(3, OffRingCtrl), 32'h30);
      hold_done = 1'b0;
      wait_cpl(3, 16'd1);
      rd_check(ring_reg(3, OffRingStatus), 32'h4, 32'h7);
      wr(ring_reg(3, OffRingCtrl), 32'h131);
      ring_weights_model[3] = 1'b1;
      rd_check(ring_reg(3, OffRingCtrl), 32'h131);
      repeat (4) @(posedge clk);
      if (prog_pulses != pulses + 3)
        fail($sformatf("%0d refused WEIGHTS writes reported, expected 3", prog_pulses - pulses));
      rd_check(RegProgError, 32'h8);
      wr(RegProgError, 32'h8);
      wr(ring_reg(3, OffRingCtrl), 32'h130);
      wait_idle(3);
      rd_check(ring_reg(3, OffRingCtrl), 32'h130);
      repeat (4) @(posedge clk);
      if (prog_pulses != pulses + 3) fail("WEIGHTS taken on an idle ring raised a programming error");
      $display("weights refusal done");

      // tokens and long records of a weights ring, with poisoned jobs, a job without peaks and
      // one with fewer channels, beside a self-test with WEIGHTS
      for (int i = 1; i < 11; i++) begin
        d = good_desc(3, i);
        case (i)
          3: d.num_basis = d.num_ch + 1;
          4: d.num_ch = 8'(Cfg.NumCh - 3);
          6: d.bank = 8'(InvalidBank);
          default: ;
        endcase
        place(3, i, d, (i == 2) ? E2eCrc : E2eOk);
      end
      admits = st_admits;
      d = st_good_desc(0);
      place_st(d, 1'b1);
      st_pending <= 1'b1;
      wait (st_admits == admits + 1);
      wr(ring_reg(3, OffDescProd), 32'd11);
      wr(ring_reg(3, OffRingCtrl), 32'h131);
      wait_cpl(3, 16'd11);
      st_weights <= 1'b0;
      rd_check(ring_reg(3, OffRingCtrl), 32'h131);
      if (wseq_model != 11) fail($sformatf("%0d weights tokens, expected 11", wseq_model));
      $display("weights records done");

      // the engine clear restarts the sequence of weights tokens, and WEIGHTS stays set
      clears = clear_pulses;
      wr(RegCtrl, 32'h3);
      wait (clear_pulses == clears + 1);
      rd_check(RegCtrl, 32'h1);
      rd_check(ring_reg(3, OffRingCtrl), 32'h130);
      if (wseq_model != 0) fail("weights sequence model not cleared");
      wr(ring_reg(3, OffDescCons), 32'd11);
      wr(ring_reg(3, OffCplHostCons), 32'd11);
      wr(ring_reg(2, OffDescCons), 32'd25);
      for (int i = 11; i < 13; i++) place(3, i, good_desc(3, i), E2eOk);
      wr(ring_reg(3, OffDescProd), 32'd13);
      wr(ring_reg(3, OffRingCtrl), 32'h131);
      wait_cpl(3, 16'd13);
      if (wseq_model != 2) fail($sformatf("%0d weights tokens after the clear", wseq_model));
      $display("weights sequence done");

      // admission spacing: DoA jobs alone, weights jobs alone, then both in turn with short DoA
      // passes that the basis pass after a weights job outlasts
      fill_cycles = longint'(ResetAdmitWindow[31:16]);
      window_cycles = fill_cycles + 340;
      wr(RegAdmitWindow, {16'(fill_cycles), 16'(window_cycles)});
      wr(ring_reg(2, OffCplHostCons), 32'd25);
      wr(ring_reg(2, OffRingCtrl), 32'h31);
      spacing_start();
      for (int i = 25; i < 30; i++) place(2, i, good_desc(2, i), E2eOk);
      wr(ring_reg(2, OffDescProd), 32'd30);
      wait_cpl(2, 16'd30);
      spacing_on = 1'b0;
      $display("DoA spacing %p", spacings);

      wr(ring_reg(3, OffCplHostCons), 32'd13);
      spacing_start();
      for (int i = 13; i < 18; i++) place(3, i, good_desc(3, i), E2eOk);
      wr(ring_reg(3, OffDescProd), 32'd18);
      wait_cpl(3, 16'd18);
      spacing_on = 1'b0;
      $display("weights spacing %p", spacings);
      if (spacings.size() != 4 || spacings[3] < WeightsQrCycles ||
          spacings[3] > WeightsQrCycles + SpacingSlack)
        fail($sformatf("weights jobs not admitted every %0d cycles", WeightsQrCycles));

      wr(ring_reg(2, OffCplHostCons), 32'd30);
      wr(ring_reg(3, OffCplHostCons), 32'd18);
      spacing_start();
      for (int i = 30; i < 34; i++) begin
        d = good_desc(2, i);
        if (i % 2 == 0) d.cw_count = 16'(Cfg.BankCodewords / 4);
        place(2, i, d, E2eOk);
      end
      for (int i = 18; i < 22; i++) place(3, i, good_desc(3, i), E2eOk);
      wr(ring_reg(2, OffDescProd), 32'd34);
      wr(ring_reg(3, OffDescProd), 32'd22);
      wait_cpl(2, 16'd34);
      wait_cpl(3, 16'd22);
      spacing_on = 1'b0;
      $display("mixed spacing %p", spacings);
      if (spacing_checked < 10)
        fail($sformatf("%0d admissions held by the window checked, expected 10 or more",
                       spacing_checked));
      wr(RegAdmitWindow, ResetAdmitWindow);
      $display("weights spacing done");
    end

    if (jobs_seen == 0) fail("no job checked");
    for (int r = 0; r < NumRings; r++) begin
      if (expect_job[r].size() != 0 || expect_snap[r].size() != 0) begin
        fail($sformatf("ring %0d: %0d jobs and %0d snapshots expected but never seen", r,
                       expect_job[r].size(), expect_snap[r].size()));
      end
    end
    if (expect_st_job.size() != 0 || expect_st_snap.size() != 0) fail("self-test traffic missing");
    if (errors == 0) $display("PASS jobs");
    else $display("FAIL jobs with %0d errors", errors);
    $finish;
  end

endmodule
