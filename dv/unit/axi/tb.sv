module tb;
  import hd_pkg::*;

`ifdef HD_SMALL
  localparam hd_cfg_t Cfg = HdCfgSmall;
  typedef hd_axi128_req_t axi_req_t;
  typedef hd_axi128_rsp_t axi_rsp_t;
`else
  localparam hd_cfg_t Cfg = HdCfgLarge;
  typedef hd_axi256_req_t axi_req_t;
  typedef hd_axi256_rsp_t axi_rsp_t;
`endif

  localparam int unsigned DataW = Cfg.AxiDataW;
  localparam int unsigned Bytes = DataW / 8;
  localparam int unsigned RecBits = RecordBytes * 8;
  localparam int unsigned BeatsPerRec = RecBits / DataW;
  localparam int unsigned NumIds = 2 ** AxiIdW;
  localparam int unsigned UsedStreams = 10;
  localparam int unsigned PageBytes = 4096;
  localparam longint unsigned ReadBase = 64'hA5_0000_0000;
  localparam longint unsigned WriteBase = 64'h3C_8000_0000;
  localparam longint unsigned WatchdogCycles = 400_000;
  localparam int unsigned MaxErrors = 20;

  typedef logic [RecBits-1:0] record_t;

  // clock, reset and dut ports
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic clear = 1'b0;
  axi_req_t axi_req;
  axi_rsp_t axi_rsp;
  logic rd_cmd_valid = 1'b0;
  logic rd_cmd_ready;
  hd_rd_cmd_t rd_cmd = '0;
  logic beat_valid;
  hd_rd_beat_t beat;
  logic [DataW-1:0] beat_data;
  logic wr_valid = 1'b0;
  logic wr_ready;
  hd_wr_cmd_t wr_cmd = '0;
  record_t wr_data = '0;
  logic wr_done_valid;
  hd_wr_done_t wr_done;
  logic [RetryLimitW-1:0] retry_limit = 4'd3;
  logic drain = 1'b0;
  logic safe_state = 1'b0;
  logic safe_enter = 1'b0;
  logic [BusTimeoutW-1:0] bus_timeout = 24'h01_0000;
  logic idle;
  hd_axi_fault_t fault;

  always #1 clk = ~clk;

  hd_axi #(
      .Cfg      (Cfg),
      .axi_req_t(axi_req_t),
      .axi_rsp_t(axi_rsp_t)
  ) u_dut (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .clear_i        (clear),
      .axi_req_o      (axi_req),
      .axi_rsp_i      (axi_rsp),
      .rd_cmd_valid_i (rd_cmd_valid),
      .rd_cmd_ready_o (rd_cmd_ready),
      .rd_cmd_i       (rd_cmd),
      .beat_valid_o   (beat_valid),
      .beat_o         (beat),
      .beat_data_o    (beat_data),
      .wr_valid_i     (wr_valid),
      .wr_ready_o     (wr_ready),
      .wr_cmd_i       (wr_cmd),
      .wr_data_i      (wr_data),
      .wr_done_valid_o(wr_done_valid),
      .wr_done_o      (wr_done),
      .retry_limit_i  (retry_limit),
      .drain_i        (drain),
      .safe_state_i   (safe_state),
      .safe_enter_i   (safe_enter),
      .bus_timeout_i  (bus_timeout),
      .idle_o         (idle),
      .fault_o        (fault)
  );

  // errors and random numbers
  int unsigned errors = 0;
  longint unsigned cycle = 0;
  longint unsigned rng_state = 64'h9E37_79B9_7F4A_7C15;

  function automatic void fail(string msg);
    errors++;
    $error("cycle %0d: %s", cycle, msg);
    if (errors >= MaxErrors) begin
      $fatal(1, "too many errors");
    end
  endfunction

  function automatic int unsigned rnd(int unsigned n);
    rng_state ^= rng_state << 13;
    rng_state ^= rng_state >> 7;
    rng_state ^= rng_state << 17;
    return (n == 0) ? 0 : int'(rng_state % longint'(n));
  endfunction

  function automatic bit chance(int unsigned percent);
    return rnd(100) < percent;
  endfunction

  // memory contents seen by reads
  function automatic logic [7:0] mem_byte(longint unsigned addr);
    longint unsigned hash;
    hash = addr * 64'h0000_0000_9E37_79B1 + (addr >> 11);
    return hash[15:8] ^ hash[31:24] ^ addr[7:0];
  endfunction

  // a write on this ID between its AW handshake and its last W beat, or with its AW still waiting
  function automatic bit write_open(logic [AxiIdW-1:0] id);
    if (axi_req.aw_valid && (axi_req.aw.id == id)) return 1'b1;
    foreach (aw_wait[i]) begin
      if (aw_wait[i].id == id) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic logic [DataW-1:0] mem_word(longint unsigned addr);
    logic [DataW-1:0] word;
    for (int i = 0; i < Bytes; i++) begin
      word[i*8+:8] = mem_byte(addr + longint'(i));
    end
    return word;
  endfunction

  // memory model settings
  int unsigned lat_min = 2;
  int unsigned lat_max = 60;
  int unsigned ar_ready_pct = 80;
  int unsigned aw_ready_pct = 60;
  int unsigned w_ready_pct = 60;
  int unsigned r_idle_pct = 10;
  int unsigned b_lat_max = 30;
  int unsigned stray_pct = 1;
  bit stray_on_streams = 1'b0;
  int unsigned stray_window_pct = 0;
  int hold_r_id = -1;
  int hold_b_id = -1;
  bit hold_ar = 1'b0;
  bit hold_aw = 1'b0;
  bit hold_w = 1'b0;

  // memory model state
  typedef struct {
    logic [AxiIdW-1:0] id;
    longint unsigned addr;
    int unsigned beats;
    int unsigned sent;
    longint unsigned ready_at;
    int serial;
  } rd_burst_t;

  typedef struct {
    logic [AxiIdW-1:0] id;
    longint unsigned addr;
    int serial;
  } aw_entry_t;

  typedef struct {
    logic [1:0] resp;
    longint unsigned ready_at;
    int serial;
  } b_entry_t;

  rd_burst_t rd_queue[NumIds][$];
  bit err_beat[longint unsigned];
  aw_entry_t aw_wait[$];
  record_t w_done_bursts[$];
  record_t w_cur;
  int unsigned w_count;
  b_entry_t b_queue[NumIds][$];
  int unsigned attempts[longint unsigned];
  int unsigned fail_count[longint unsigned];
  logic [1:0] fail_resp[longint unsigned];
  record_t sent_record[longint unsigned];
  record_t written[longint unsigned];
  int unsigned stray_sent = 0;
  int unsigned stray_seen = 0;
  int unsigned stray_r_free = 0;
  int unsigned stray_r_window = 0;
  int unsigned stray_b_free = 0;
  int unsigned stray_b_window = 0;
  int unsigned rd_err_expected = 0;
  int unsigned rd_err_seen = 0;
  int unsigned wr_err_expected = 0;
  int unsigned wr_err_seen = 0;
  int unsigned bursts_split = 0;
  int unsigned max_reads_open = 0;
  int unsigned max_writes_open = 0;
  int unsigned interleaved = 0;
  logic [AxiIdW-1:0] last_r_id;
  logic last_r_mid;

  // previous cycle, for the stop rules
  logic prev_stop = 1'b0;
  logic prev_ar_valid = 1'b0;
  logic prev_ar_ready = 1'b0;
  logic prev_aw_valid = 1'b0;
  logic prev_aw_ready = 1'b0;
  hd_axi_ax_t prev_ar = '0;
  hd_axi_ax_t prev_aw = '0;

  // Reference of the bus timeout. A transaction is open from the first cycle of its address
  // valid to the cycle in which its last R beat or its B response is on the port. The design
  // sees the end one cycle later and skips the oldest transaction in that cycle, and its
  // timeout pulse comes three cycles after the cycle that shows the age past the bound.
  localparam longint TimeoutDelay = 3;

  typedef struct {
    longint start;
    longint end_at;
    bit ended;
    bit fired;
    int id;
  } txn_t;

  txn_t rd_txn[int];
  txn_t wr_txn[int];
  int rd_order[$];
  int wr_order[$];
  int rd_serial = 0;
  int wr_serial = 0;
  int ar_serial = -1;
  int aw_serial = -1;
  int rd_ar_serials[NumIds][$];
  int r_end_serial = -1;
  int r_end_serial_next = -1;
  int b_end_serial = -1;
  int b_end_serial_next = -1;
  bit exp_timeout[longint];
  int unsigned timeouts_seen = 0;
  int unsigned rd_fired = 0;
  int unsigned wr_fired = 0;
  int unsigned rd_fired_on[NumIds];
  int unsigned wr_fired_on[NumIds];
  int unsigned rd_ends = 0;
  int unsigned wr_ends = 0;

  function automatic void age_reset();
    rd_txn.delete();
    wr_txn.delete();
    rd_order.delete();
    wr_order.delete();
    for (int i = 0; i < NumIds; i++) rd_ar_serials[i].delete();
    ar_serial = -1;
    aw_serial = -1;
    r_end_serial_next = -1;
    b_end_serial_next = -1;
    exp_timeout.delete();
  endfunction

  // one cycle of the oldest transaction of one direction, returns 1 when it must fire
  function automatic int age_step(ref txn_t txns[int], ref int order[$], input longint now);
    int oldest;
    for (int i = order.size() - 1; i >= 0; i--) begin
      if (txns[order[i]].ended && (now > txns[order[i]].end_at + 1)) begin
        txns.delete(order[i]);
        order.delete(i);
      end
    end
    if (order.size() == 0) return -1;
    oldest = order[0];
    if (txns[oldest].ended && (now == txns[oldest].end_at + 1)) return -1;
    if ((now - txns[oldest].start + 1 > longint'(bus_timeout)) && !txns[oldest].fired) begin
      txns[oldest].fired = 1'b1;
      return oldest;
    end
    return -1;
  endfunction

  function automatic void model_reset();
    for (int i = 0; i < NumIds; i++) begin
      rd_queue[i].delete();
      b_queue[i].delete();
    end
    aw_wait.delete();
    w_done_bursts.delete();
    w_count = 0;
    last_r_mid = 1'b0;
  endfunction

  function automatic void check_ax(hd_axi_ax_t ax, string name);
    longint unsigned span;
    span = (longint'(ax.len) + 1) * Bytes;
    if (ax.size != 3'($clog2(Bytes))) fail($sformatf("%s size %0d", name, ax.size));
    if (ax.burst != 2'b01) fail($sformatf("%s burst type %0d", name, ax.burst));
    if (ax.len >= 8'(AxiMaxBurstBeats)) fail($sformatf("%s len %0d", name, ax.len));
    if (ax.lock || (ax.cache != '0) || (ax.prot != '0) || (ax.qos != '0)) begin
      fail($sformatf("%s attributes not zero", name));
    end
    if ((ax.addr % Bytes) != 0) fail($sformatf("%s address %h unaligned", name, ax.addr));
    if ((ax.addr % PageBytes) + span > PageBytes) begin
      fail($sformatf("%s at %h, %0d beats, crosses 4 KB", name, ax.addr, ax.len + 1));
    end
  endfunction

  // AXI subordinate, sampled mid-cycle and driven at the next edge
  axi_rsp_t rsp_next = '0;

  always @(posedge clk) begin
    cycle        <= cycle + 1;
    axi_rsp      <= rsp_next;
    r_end_serial <= r_end_serial_next;
    b_end_serial <= b_end_serial_next;
  end

  always @(negedge clk) begin
    bit r_sent;
    bit stray_now;
    bit b_sent;
    logic [AxiIdW-1:0] candidates[$];
    logic [AxiIdW-1:0] id;
    longint unsigned addr;
    record_t data;

    if (!rst_n) begin
      model_reset();
      age_reset();
      rsp_next = '0;
      if (axi_req.r_ready || axi_req.b_ready || rd_cmd_ready || wr_ready) begin
        fail("ready asserted in reset");
      end
      if (axi_req.ar_valid || axi_req.aw_valid || axi_req.w_valid) begin
        fail("valid asserted in reset");
      end
      prev_stop = 1'b0;
    end else begin
      // no new AR or AW after a cycle of drain, nor from the first cycle of the safe state
      if (prev_stop && axi_req.ar_valid && (!prev_ar_valid || prev_ar_ready)) begin
        fail("new AR while stopped");
      end
      if (prev_stop && axi_req.aw_valid && (!prev_aw_valid || prev_aw_ready)) begin
        fail("new AW while stopped");
      end
      if (safe_state && axi_req.ar_valid &&
          (!prev_ar_valid || prev_ar_ready || (axi_req.ar != prev_ar))) begin
        fail("AR presented in the safe state");
      end
      if (safe_state && axi_req.aw_valid &&
          (!prev_aw_valid || prev_aw_ready || (axi_req.aw != prev_aw))) begin
        fail("AW presented in the safe state");
      end
      if (safe_state && (!axi_req.r_ready || !axi_req.b_ready)) fail("ready low in the safe state");

      // transaction ages
      if (axi_req.ar_valid && (!prev_ar_valid || prev_ar_ready)) begin
        ar_serial = rd_serial++;
        rd_txn[ar_serial] = '{
            start: longint'(cycle),
            end_at: 0,
            ended: 0,
            fired: 0,
            id: int'(axi_req.ar.id)
        };
        rd_order.push_back(ar_serial);
      end
      if (axi_req.aw_valid && (!prev_aw_valid || prev_aw_ready)) begin
        aw_serial = wr_serial++;
        wr_txn[aw_serial] = '{
            start: longint'(cycle),
            end_at: 0,
            ended: 0,
            fired: 0,
            id: int'(axi_req.aw.id)
        };
        wr_order.push_back(aw_serial);
      end
      if (axi_rsp.r_valid && axi_req.r_ready && (r_end_serial >= 0)) begin
        rd_txn[r_end_serial].ended  = 1'b1;
        rd_txn[r_end_serial].end_at = longint'(cycle);
        rd_ends++;
      end
      if (axi_rsp.b_valid && axi_req.b_ready && (b_end_serial >= 0)) begin
        wr_txn[b_end_serial].ended  = 1'b1;
        wr_txn[b_end_serial].end_at = longint'(cycle);
        wr_ends++;
      end
      begin
        int rd_pick;
        int wr_pick;
        rd_pick = age_step(rd_txn, rd_order, longint'(cycle));
        wr_pick = age_step(wr_txn, wr_order, longint'(cycle));
        if (rd_pick >= 0) begin
          rd_fired++;
          rd_fired_on[rd_txn[rd_pick].id]++;
        end
        if (wr_pick >= 0) begin
          wr_fired++;
          wr_fired_on[wr_txn[wr_pick].id]++;
        end
        if ((rd_pick >= 0) || (wr_pick >= 0)) exp_timeout[longint'(cycle)+TimeoutDelay] = 1'b1;
      end
      if (fault.timeout) timeouts_seen++;
      if (fault.timeout != exp_timeout.exists(longint'(cycle))) begin
        fail($sformatf("bus timeout %0d, expected %0d", fault.timeout, !fault.timeout));
      end
      if (exp_timeout.exists(longint'(cycle))) exp_timeout.delete(longint'(cycle));

      prev_stop = drain;
      prev_ar_valid = axi_req.ar_valid;
      prev_ar_ready = axi_rsp.ar_ready;
      prev_aw_valid = axi_req.aw_valid;
      prev_aw_ready = axi_rsp.aw_ready;
      prev_ar = axi_req.ar;
      prev_aw = axi_req.aw;

      // AR
      if (axi_req.ar_valid && axi_rsp.ar_ready) begin
        check_ax(axi_req.ar, "AR");
        if (axi_req.ar.len != '0) bursts_split++;
        rd_queue[axi_req.ar.id].push_back(
            '{id: axi_req.ar.id, addr: longint'(axi_req.ar.addr),
            beats: int'(axi_req.ar.len) + 1, sent: 0,
            ready_at: cycle + longint'(lat_min + rnd(lat_max - lat_min + 1)), serial: ar_serial});
      end
      rsp_next.ar_ready = !hold_ar && chance(ar_ready_pct);

      // R, one ready burst head chosen at random so that IDs interleave
      if (axi_rsp.r_valid && !axi_req.r_ready) fail("r_ready low");
      r_sent = 1'b0;
      stray_now = 1'b0;
      r_end_serial_next = -1;
      candidates.delete();
      for (int i = 0; i < NumIds; i++) begin
        if ((rd_queue[i].size() != 0) && (rd_queue[i][0].ready_at <= cycle) && (i != hold_r_id))
        begin
          candidates.push_back(AxiIdW'(i));
        end
      end
      if (!axi_req.r_ready) begin
        // nothing is sent until the port opens
      end else if ((candidates.size() != 0) && !chance(r_idle_pct)) begin
        id   = candidates[rnd(candidates.size())];
        addr = rd_queue[id][0].addr + longint'(rd_queue[id][0].sent * Bytes);
        if (last_r_mid && (id != last_r_id)) interleaved++;
        rsp_next.r_valid = 1'b1;
        rsp_next.r_id = id;
        rsp_next.r_data = mem_word(addr);
        rsp_next.r_resp = err_beat.exists(addr) ? (addr[6] ? AxiRespDecErr : AxiRespSlvErr) :
            AxiRespOkay;
        rd_queue[id][0].sent++;
        rsp_next.r_last = (rd_queue[id][0].sent == rd_queue[id][0].beats);
        last_r_id = id;
        last_r_mid = (rd_queue[id][0].sent != rd_queue[id][0].beats);
        if (rd_queue[id][0].sent == rd_queue[id][0].beats) begin
          r_end_serial_next = rd_queue[id][0].serial;
          void'(rd_queue[id].pop_front());
        end
        r_sent = 1'b1;
      end else if (axi_req.ar_valid && (rd_queue[axi_req.ar.id].size() == 0) && chance(
              stray_window_pct
          )) begin
        // a beat on the ID of an AR that waits for its handshake, or is accepted in this cycle
        id = axi_req.ar.id;
        rsp_next.r_valid = 1'b1;
        rsp_next.r_id = id;
        rsp_next.r_data = mem_word(longint'(axi_req.ar.addr));
        rsp_next.r_resp = AxiRespOkay;
        rsp_next.r_last = (axi_req.ar.len == '0);
        stray_sent++;
        stray_r_window++;
        stray_now = 1'b1;
      end else if (chance(stray_pct)) begin
        // strays use IDs that no stream uses, or any ID with no burst open at the memory
        candidates.delete();
        for (int i = 0; i < NumIds; i++) begin
          if (stray_on_streams ? (rd_queue[i].size() == 0) : (i >= UsedStreams)) begin
            candidates.push_back(AxiIdW'(i));
          end
        end
        if (candidates.size() != 0) begin
          id = candidates[rnd(candidates.size())];
          rsp_next.r_valid = 1'b1;
          rsp_next.r_id = id;
          rsp_next.r_data = '0;
          rsp_next.r_resp = chance(50) ? AxiRespOkay : AxiRespSlvErr;
          rsp_next.r_last = 1'b1;
          stray_sent++;
          if (id < UsedStreams) stray_r_free++;
          stray_now = 1'b1;
        end
      end
      if (!r_sent && !stray_now) begin
        rsp_next.r_valid = 1'b0;
      end

      // occupancy seen by the memory
      begin
        int unsigned reads_open;
        int unsigned writes_open;
        reads_open  = 0;
        writes_open = aw_wait.size();
        for (int i = 0; i < NumIds; i++) begin
          reads_open += rd_queue[i].size();
          writes_open += b_queue[i].size();
        end
        if (reads_open > max_reads_open) max_reads_open = reads_open;
        if (writes_open > max_writes_open) max_writes_open = writes_open;
        if (reads_open > AxiMaxOutstanding) fail("more reads outstanding than the table holds");
      end

      // AW
      if (axi_req.aw_valid && axi_rsp.aw_ready) begin
        check_ax(axi_req.aw, "AW");
        if (axi_req.aw.len != 8'(BeatsPerRec - 1)) fail("AW len is not one record");
        if (axi_req.aw.id >= AxiIdW'(NumRings)) fail("AW id is not a ring");
        addr = longint'(axi_req.aw.addr);
        if (!attempts.exists(addr)) attempts[addr] = 0;
        attempts[addr]++;
        aw_wait.push_back('{id: axi_req.aw.id, addr: addr, serial: aw_serial});
      end
      rsp_next.aw_ready = !hold_aw && chance(aw_ready_pct);

      // W, in AW order
      if (axi_req.w_valid && axi_rsp.w_ready) begin
        if (axi_req.w_strb != '1) fail("write strobes not full");
        w_cur[w_count*DataW+:DataW] = axi_req.w_data;
        w_count++;
        if (axi_req.w_last != (w_count == BeatsPerRec)) fail("w_last off the burst length");
        if (axi_req.w_last || (w_count == BeatsPerRec)) begin
          w_done_bursts.push_back(w_cur);
          w_count = 0;
        end
      end
      rsp_next.w_ready = !hold_w && chance(w_ready_pct);

      while ((aw_wait.size() != 0) && (w_done_bursts.size() != 0)) begin
        aw_entry_t aw;
        logic [1:0] resp;
        aw   = aw_wait.pop_front();
        data = w_done_bursts.pop_front();
        if (!sent_record.exists(aw.addr)) begin
          fail($sformatf("write to %h, which no record names", aw.addr));
        end else if (data != sent_record[aw.addr]) begin
          fail($sformatf("write data at %h differs from the record", aw.addr));
        end
        resp = AxiRespOkay;
        if (fail_count.exists(aw.addr) && (attempts[aw.addr] <= fail_count[aw.addr])) begin
          resp = fail_resp[aw.addr];
        end
        if (resp == AxiRespOkay) written[aw.addr] = data;
        b_queue[aw.id].push_back('{resp: resp, ready_at: cycle + 1 + longint'(rnd(b_lat_max)),
                                 serial: aw.serial});
      end

      // B, out of order across IDs
      if (axi_rsp.b_valid && !axi_req.b_ready) fail("b_ready low");
      b_sent = 1'b0;
      b_end_serial_next = -1;
      candidates.delete();
      for (int i = 0; i < NumIds; i++) begin
        if ((b_queue[i].size() != 0) && (b_queue[i][0].ready_at <= cycle) && (i != hold_b_id)) begin
          candidates.push_back(AxiIdW'(i));
        end
      end
      if (!axi_req.b_ready) begin
        // nothing is sent until the port opens
      end else if ((candidates.size() != 0) && chance(70)) begin
        b_entry_t b;
        id = candidates[rnd(candidates.size())];
        b = b_queue[id].pop_front();
        rsp_next.b_valid = 1'b1;
        rsp_next.b_id = id;
        rsp_next.b_resp = b.resp;
        b_end_serial_next = b.serial;
        if (b.resp != AxiRespOkay) wr_err_expected++;
        b_sent = 1'b1;
      end else if (!stray_now && (stray_window_pct != 0) && chance(stray_window_pct)) begin
        // a response on a ring whose write still waits for its AW handshake or its last W beat
        candidates.delete();
        for (int i = 0; i < NumRings; i++) begin
          if ((b_queue[i].size() == 0) && write_open(AxiIdW'(i))) candidates.push_back(AxiIdW'(i));
        end
        if (candidates.size() != 0) begin
          id = candidates[rnd(candidates.size())];
          rsp_next.b_valid = 1'b1;
          rsp_next.b_id = id;
          rsp_next.b_resp = AxiRespOkay;
          stray_sent++;
          stray_b_window++;
          b_sent = 1'b1;
        end
      end else if (!stray_now && chance(stray_pct)) begin
        // a ring ID is used only while no response of it is waiting at the memory
        candidates.delete();
        for (int i = 0; i < NumIds; i++) begin
          if (stray_on_streams ? (b_queue[i].size() == 0) : (i >= NumRings)) begin
            candidates.push_back(AxiIdW'(i));
          end
        end
        if (candidates.size() != 0) begin
          id = candidates[rnd(candidates.size())];
          rsp_next.b_valid = 1'b1;
          rsp_next.b_id = id;
          rsp_next.b_resp = chance(50) ? AxiRespOkay : AxiRespSlvErr;
          stray_sent++;
          if (id < NumRings) begin
            if (write_open(id)) stray_b_window++;
            else stray_b_free++;
          end
          b_sent = 1'b1;
        end
      end
      if (!b_sent) begin
        rsp_next.b_valid = 1'b0;
      end
    end
  end

  // expected beats per stream, filled when a command is accepted
  typedef struct {
    longint unsigned addr;
    hd_rd_tag_t tag;
    bit first;
    bit last;
  } exp_beat_t;

  typedef struct {
    logic [1:0] ring;
    logic [3:0] tag;
    longint unsigned addr;
    int unsigned fails;
  } exp_rec_t;

  exp_beat_t exp_beats[NumIds][$];
  exp_rec_t exp_recs[int];
  int unsigned beats_checked = 0;
  int unsigned err_beats_checked = 0;
  int unsigned first_last_checked = 0;
  int unsigned recs_ok = 0;
  int unsigned recs_failed = 0;
  int unsigned recs_retried = 0;

  function automatic bit expectations_empty();
    for (int i = 0; i < NumIds; i++) begin
      if (exp_beats[i].size() != 0) return 1'b0;
    end
    return exp_recs.num() == 0;
  endfunction

  function automatic void flush_expectations();
    for (int i = 0; i < NumIds; i++) exp_beats[i].delete();
    exp_recs.delete();
  endfunction

  function automatic void zero_counts();
    stray_sent = 0;
    stray_seen = 0;
    rd_err_expected = 0;
    rd_err_seen = 0;
    wr_err_expected = 0;
    wr_err_seen = 0;
  endfunction

  // delivered beats and done reports
  always @(negedge clk) begin
    if (rst_n && !clear) begin
      if (fault.stray) stray_seen++;
      if (fault.rd_err) rd_err_seen++;
      if (fault.wr_err) wr_err_seen++;

      if (beat_valid) begin
        logic [AxiIdW-1:0] stream;
        exp_beat_t exp;
        bit exp_err;
        stream = beat.tag.stream;
        if (exp_beats[stream].size() == 0) begin
          fail($sformatf("beat on stream %0d with nothing expected", stream));
        end else begin
          exp = exp_beats[stream].pop_front();
          exp_err = err_beat.exists(exp.addr);
          if (beat.tag != exp.tag)
            fail($sformatf("stream %0d tag %h, expected %h", stream, beat.tag, exp.tag));
          if (beat.first != exp.first) fail($sformatf("stream %0d first at %h", stream, exp.addr));
          if (beat.last != exp.last) fail($sformatf("stream %0d last at %h", stream, exp.addr));
          if (beat.err != exp_err) fail($sformatf("stream %0d err at %h", stream, exp.addr));
          if (beat_data != mem_word(exp.addr))
            fail($sformatf("stream %0d data at %h", stream, exp.addr));
          if (exp_err) rd_err_expected++;
          if (exp_err) err_beats_checked++;
          if (exp.first || exp.last) first_last_checked++;
          beats_checked++;
        end
      end

      if (wr_done_valid) begin
        int key;
        exp_rec_t exp;
        bit exp_ok;
        key = {wr_done.ring, wr_done.tag};
        if (!exp_recs.exists(key)) begin
          fail($sformatf("done for ring %0d tag %0d not expected", wr_done.ring, wr_done.tag));
        end else begin
          exp = exp_recs[key];
          exp_recs.delete(key);
          exp_ok = exp.fails <= retry_limit;
          if (wr_done.ok != exp_ok) fail($sformatf("record at %h ok %0d", exp.addr, wr_done.ok));
          if (attempts[exp.addr] != (exp_ok ? exp.fails + 1 : retry_limit + 1)) begin
            fail($sformatf(
                 "record at %h written %0d times with %0d failures, limit %0d",
                 exp.addr,
                 attempts[exp.addr],
                 exp.fails,
                 retry_limit
                 ));
          end
          if (exp_ok && (written[exp.addr] != sent_record[exp.addr])) begin
            fail($sformatf("record at %h not in memory", exp.addr));
          end
          if (exp_ok) recs_ok++;
          else recs_failed++;
          if (exp.fails != 0) recs_retried++;
        end
      end
    end
  end

  // idle means no open burst and nothing outstanding at the memory
  always @(negedge clk) begin
    if (rst_n && idle && !clear) begin
      if ((aw_wait.size() != 0) || (w_count != 0) || (w_done_bursts.size() != 0)) begin
        fail("idle with a write open at the memory");
      end
      for (int i = 0; i < NumIds; i++) begin
        if ((rd_queue[i].size() != 0) || (b_queue[i].size() != 0)) begin
          fail($sformatf("idle with ID %0d outstanding at the memory", i));
        end
      end
    end
  end

  always @(posedge clk) begin
    if (cycle > WatchdogCycles) $fatal(1, "watchdog: test hung");
  end

  // stimulus
  bit abort = 1'b0;
  bit one_stream = 1'b0;
  longint unsigned read_page = 0;
  int unsigned record_seq = 0;

  function automatic hd_rd_cmd_t random_cmd();
    hd_rd_cmd_t cmd;
    longint unsigned offset;
    int unsigned beats;
    read_page++;
    case (rnd(
        4
    ))
      0: offset = PageBytes - Bytes * (1 + rnd(20));
      1: offset = Bytes * rnd(PageBytes / Bytes);
      default: offset = PageBytes - Bytes * (1 + rnd(PageBytes / Bytes));
    endcase
    case (rnd(
        6
    ))
      0: beats = 17 + rnd(64);
      1: beats = 100 + rnd(200);
      default: beats = 1 + rnd(16);
    endcase
    if (one_stream) beats = 1 + rnd(2);
    cmd.addr = AxiAddrW'(ReadBase + read_page * 4 * PageBytes + offset);
    cmd.beats = 10'(beats);
    cmd.tag.stream = one_stream ? StreamW'(3) : StreamW'(rnd(UsedStreams));
    cmd.tag.land = 2'(rnd(4));
    cmd.tag.exp_len = 16'(rnd(65536));
    cmd.tag.skip_add = 8'(rnd(256));
    if (chance(20)) begin
      err_beat[longint'(cmd.addr)+longint'(rnd(beats)*Bytes)] = 1'b1;
    end
    return cmd;
  endfunction

  // Drivers drop valid only before a gap, because a valid cleared and set again in one
  // time step was seen to stay low in Verilator. Ready is sampled mid-cycle and the
  // transfer takes place at the next edge.
  task automatic drive_reads(int unsigned count, bit start_now = 1'b0);
    for (int unsigned n = 0; n < count && !abort; n++) begin
      hd_rd_cmd_t  cmd;
      int unsigned gap;
      gap = (start_now && (n == 0)) ? 0 : rnd(4);
      if (gap != 0) begin
        rd_cmd_valid <= 1'b0;
        repeat (gap) @(posedge clk);
      end
      cmd = random_cmd();
      rd_cmd <= cmd;
      rd_cmd_valid <= 1'b1;
      do @(negedge clk); while (!rd_cmd_ready && !abort);
      @(posedge clk);
      if (!abort) begin
        for (int unsigned i = 0; i < cmd.beats; i++) begin
          exp_beats[cmd.tag.stream].push_back('{addr: longint'(cmd.addr) + longint'(i * Bytes),
                                              tag: cmd.tag, first: i == 0,
                                              last: i == cmd.beats - 1});
        end
      end
    end
    rd_cmd_valid <= 1'b0;
  endtask

  task automatic drive_writes(int unsigned count, int unsigned fail_pct, bit start_now = 1'b0);
    for (int unsigned n = 0; n < count && !abort; n++) begin
      exp_rec_t rec;
      record_t data;
      int key;
      int unsigned gap;
      gap = (start_now && (n == 0)) ? 0 : rnd(8);
      if (gap != 0) begin
        wr_valid <= 1'b0;
        repeat (gap) @(posedge clk);
      end
      rec.ring = 2'(rnd(NumRings));
      do begin
        rec.tag = 4'(rnd(16));
        key = {rec.ring, rec.tag};
      end while (exp_recs.exists(
          key
      ));
      rec.addr = WriteBase + longint'(record_seq) * RecordBytes;
      record_seq++;
      rec.fails = 0;
      if (chance(fail_pct)) begin
        rec.fails = chance(50) ? 1 + rnd(retry_limit + 1) : retry_limit + 1 + rnd(2);
        fail_count[rec.addr] = rec.fails;
        fail_resp[rec.addr] = chance(50) ? AxiRespSlvErr : AxiRespDecErr;
      end
      for (int i = 0; i < RecBits / 32; i++) data[i*32+:32] = 32'(rnd(32'hFFFF_FFFF) ^ rnd(7));
      sent_record[rec.addr] = data;
      wr_cmd   <= '{weights: 1'b0, ring: rec.ring, tag: rec.tag, addr: AxiAddrW'(rec.addr)};
      wr_data  <= data;
      wr_valid <= 1'b1;
      do @(negedge clk); while (!wr_ready && !abort);
      @(posedge clk);
      if (!abort) exp_recs[key] = rec;
    end
    wr_valid <= 1'b0;
  endtask

  task automatic wait_done(string phase);
    longint unsigned start;
    start = cycle;
    while (!(expectations_empty() && idle)) begin
      @(posedge clk);
      if (cycle - start > 100_000) $fatal(1, "%s: not done after 100000 cycles", phase);
    end
    repeat (5) @(posedge clk);
  endtask

  task automatic check_counts(string phase);
    int unsigned saved_pct;
    saved_pct = stray_pct;
    stray_pct = 0;
    repeat (8) @(posedge clk);
    stray_pct = saved_pct;
    if (stray_seen != stray_sent) begin
      fail($sformatf("%s: %0d stray beats sent, %0d reported", phase, stray_sent, stray_seen));
    end
    if (rd_err_seen != rd_err_expected) begin
      fail($sformatf(
           "%s: %0d read errors delivered, %0d reported", phase, rd_err_expected, rd_err_seen));
    end
    if (wr_err_seen != wr_err_expected) begin
      fail($sformatf(
           "%s: %0d write errors returned, %0d reported", phase, wr_err_expected, wr_err_seen));
    end
    $display(
        "%s: %0d beats (%0d with err, %0d first or last), %0d records ok, %0d failed, %0d retried, %0d strays",
        phase, beats_checked, err_beats_checked, first_last_checked, recs_ok, recs_failed,
        recs_retried, stray_sent);
  endtask

  task automatic traffic(string phase, int unsigned reads, int unsigned writes,
                         int unsigned fail_pct, bit start_now = 1'b0);
    fork
      drive_reads(reads, start_now);
      drive_writes(writes, fail_pct, start_now);
    join
    wait_done(phase);
    check_counts(phase);
  endtask

  // the safety unit raises its enter signal in the cycle before the safe state
  task automatic enter_safe();
    safe_enter <= 1'b1;
    @(posedge clk);
    safe_enter <= 1'b0;
    safe_state <= 1'b1;
  endtask

  // an engine reset ends the safe state: drain, wait for idle, clear
  task automatic engine_reset(string phase);
    longint unsigned start;
    start = cycle;
    drain <= 1'b1;
    @(posedge clk);
    @(negedge clk);
    while (!idle) begin
      if (cycle - start > 20_000) $fatal(1, "%s: drain not idle after 20000 cycles", phase);
      @(negedge clk);
    end
    @(posedge clk);
    clear <= 1'b1;
    @(posedge clk);
    clear <= 1'b0;
    drain <= 1'b0;
    safe_state <= 1'b0;
    @(posedge clk);
    flush_expectations();
    zero_counts();
  endtask

  // Safe state entered at each cycle around a held AR. The command needs three bursts, so that
  // the design would issue the next AR in the cycle of the event if it could.
  task automatic safe_sweep_read(int unsigned offsets);
    int unsigned held_at_entry;
    held_at_entry = 0;
    lat_min = 2;
    lat_max = 20;
    ar_ready_pct = 100;
    for (int unsigned k = 0; k < offsets; k++) begin
      hd_rd_cmd_t cmd;
      read_page++;
      cmd.addr = AxiAddrW'(ReadBase + read_page * 4 * PageBytes);
      cmd.beats = 10'(2 * AxiMaxBurstBeats + 3);
      cmd.tag = '0;
      cmd.tag.stream = StreamW'(k % UsedStreams);
      hold_ar = 1'b1;
      rd_cmd <= cmd;
      rd_cmd_valid <= 1'b1;
      do @(negedge clk); while (!rd_cmd_ready);
      @(posedge clk);
      rd_cmd_valid <= 1'b0;
      // the bursts issued before the safe state deliver a prefix of these beats
      for (int unsigned i = 0; i < cmd.beats; i++) begin
        exp_beats[cmd.tag.stream].push_back('{addr: longint'(cmd.addr) + longint'(i * Bytes),
                                            tag: cmd.tag, first: i == 0, last: i == cmd.beats - 1
                                            });
      end
      fork
        begin
          repeat (6) @(posedge clk);
          hold_ar = 1'b0;
        end
        begin
          repeat (k) @(posedge clk);
          enter_safe();
          @(negedge clk);
          if (axi_req.ar_valid) held_at_entry++;
        end
      join
      repeat (200) @(posedge clk);
      if (!idle) fail($sformatf("safe sweep read %0d: not idle in the safe state", k));
      engine_reset("safe sweep read");
    end
    if (held_at_entry == 0) fail("safe sweep never met a held AR");
    $display("safe sweep read: %0d entries, %0d with an AR held", offsets, held_at_entry);
    lat_max = 60;
    ar_ready_pct = 80;
  endtask

  // Safe state entered at each cycle of two back-pressured record writes. Every accepted AW must
  // still send its W beats and get its B before the design is idle.
  task automatic safe_sweep_write(int unsigned offsets);
    int unsigned open_at_entry;
    open_at_entry = 0;
    for (int unsigned k = 0; k < offsets; k++) begin
      hold_aw = 1'b1;
      hold_w  = 1'b1;
      drive_writes(2, 0, 1'b1);
      fork
        begin
          repeat (4) @(posedge clk);
          hold_aw = 1'b0;
          repeat (6) @(posedge clk);
          hold_w = 1'b0;
        end
        begin
          repeat (k) @(posedge clk);
          enter_safe();
          @(negedge clk);
          if (axi_req.aw_valid || axi_req.w_valid) open_at_entry++;
        end
      join
      repeat (200) @(posedge clk);
      if (!idle) fail($sformatf("safe sweep write %0d: not idle in the safe state", k));
      engine_reset("safe sweep write");
    end
    if (open_at_entry == 0) fail("safe sweep never met an open write");
    $display("safe sweep write: %0d entries, %0d with a write open", offsets, open_at_entry);
  endtask

  // One kind of stall held for hold_cycles while other traffic moves. The reference model
  // predicts every timeout pulse, and the stalled transaction must be among those that fire.
  task automatic timeout_case(string phase, int unsigned kind, int unsigned hold_cycles);
    int unsigned rd_fired_before;
    int unsigned wr_fired_before;
    int unsigned held_fired_before;
    int held_id;
    int unsigned rd_ends_held;
    int unsigned wr_ends_held;
    rd_fired_before = rd_fired;
    wr_fired_before = wr_fired;
    held_id = -1;
    fork
      traffic(phase, 150, 60, 0);
      begin
        repeat (50) @(posedge clk);
        // a held response is chosen on an ID that has a burst open at the memory
        while ((kind <= 1) && (held_id < 0)) begin
          @(negedge clk);
          for (int i = 0; i < NumIds; i++) begin
            if ((kind == 0) && (rd_queue[i].size() != 0)) held_id = i;
            if ((kind == 1) && (i < NumRings) && ((b_queue[i].size() != 0) || write_open(
                    AxiIdW'(i)
                ))) begin
              held_id = i;
            end
          end
        end
        if (kind == 0) held_fired_before = rd_fired_on[held_id];
        if (kind == 1) held_fired_before = wr_fired_on[held_id];
        case (kind)
          0: hold_r_id = held_id;
          1: hold_b_id = held_id;
          2: hold_ar = 1'b1;
          3: hold_aw = 1'b1;
          default: hold_w = 1'b1;
        endcase
        rd_ends_held = rd_ends;
        wr_ends_held = wr_ends;
        repeat (hold_cycles) @(posedge clk);
        rd_ends_held = rd_ends - rd_ends_held;
        wr_ends_held = wr_ends - wr_ends_held;
        hold_r_id = -1;
        hold_b_id = -1;
        hold_ar = 1'b0;
        hold_aw = 1'b0;
        hold_w = 1'b0;
      end
    join
    case (kind)
      0: begin
        if (rd_fired_on[held_id] == held_fired_before) begin
          fail($sformatf("%s: held read on ID %0d did not fire", phase, held_id));
        end
        if (rd_ends_held + wr_ends_held == 0) begin
          fail($sformatf("%s: no other transaction ended during the hold", phase));
        end
      end
      1: begin
        if (wr_fired_on[held_id] == held_fired_before) begin
          fail($sformatf("%s: held write on ring %0d did not fire", phase, held_id));
        end
        if (rd_ends_held == 0) fail($sformatf("%s: no read ended during the hold", phase));
      end
      2: begin
        if (rd_fired == rd_fired_before) fail($sformatf("%s: no read fired", phase));
        if (wr_ends_held == 0) fail($sformatf("%s: no write ended during the hold", phase));
      end
      default: begin
        if (wr_fired == wr_fired_before) fail($sformatf("%s: no write fired", phase));
        if (rd_ends_held == 0) fail($sformatf("%s: no read ended during the hold", phase));
      end
    endcase
    $display("%s: %0d read and %0d write timeouts, %0d reads and %0d writes ended during the hold",
             phase, rd_fired - rd_fired_before, wr_fired - wr_fired_before, rd_ends_held,
             wr_ends_held);
  endtask

  initial begin
    int unsigned seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    rng_state ^= longint'(seed) * 64'h0000_0001_0000_01B3;
    axi_rsp = '0;
    model_reset();

    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (3) @(posedge clk);

    // mixed traffic with errors, retries and strays on unused IDs
    traffic("mixed", 300, 120, 25);

    // long latency, heavy write back-pressure
    lat_min = 50;
    lat_max = 400;
    aw_ready_pct = 20;
    w_ready_pct = 25;
    traffic("slow", 120, 40, 25);
    lat_min = 2;
    lat_max = 60;
    aw_ready_pct = 60;
    w_ready_pct = 60;

    // one stream, short commands and short latency, so that a burst is issued as the
    // last one of its ID retires
    one_stream = 1'b1;
    lat_min = 1;
    lat_max = 4;
    ar_ready_pct = 100;
    traffic("one stream", 400, 0, 0);
    one_stream = 1'b0;
    lat_min = 2;
    lat_max = 60;
    ar_ready_pct = 80;

    // strays on stream and ring IDs while nothing is outstanding
    stray_on_streams = 1'b1;
    stray_pct = 20;
    repeat (300) @(posedge clk);
    stray_pct = 1;
    stray_on_streams = 1'b0;
    repeat (10) @(posedge clk);
    check_counts("stray");

    // strays in traffic on every ID with nothing outstanding, and R beats on the ID of an AR
    // before its handshake, with slow AR and AW handshakes to widen that window
    stray_on_streams = 1'b1;
    stray_pct = 6;
    stray_window_pct = 30;
    ar_ready_pct = 30;
    aw_ready_pct = 30;
    traffic("stray in traffic", 300, 120, 20);
    stray_on_streams = 1'b0;
    stray_pct = 1;
    stray_window_pct = 0;
    ar_ready_pct = 80;
    aw_ready_pct = 60;
    $display(
        "stray kinds: %0d R on free stream IDs, %0d R before the AR handshake, %0d B on free ring IDs, %0d B before the write completed",
        stray_r_free, stray_r_window, stray_b_free, stray_b_window);
    if (stray_r_free == 0) fail("no stray R beat on a stream ID in traffic");
    if (stray_r_window == 0) fail("no stray R beat before an AR handshake");
    if (stray_b_free == 0) fail("no stray B response on a free ring ID");
    if (stray_b_window == 0) fail("no stray B response before its write completed");

    // no retries
    retry_limit <= 4'd0;
    @(posedge clk);
    traffic("no retry", 40, 40, 40);
    retry_limit <= 4'd3;
    @(posedge clk);

    // safe state in mid traffic, then back
    fork
      begin
        traffic("safe state", 150, 60, 20);
      end
      begin
        repeat (300) @(posedge clk);
        enter_safe();
        @(posedge clk);
        @(negedge clk);
        while (!idle) begin
          if (rd_cmd_ready || wr_ready) fail("port open in safe state");
          @(negedge clk);
        end
        repeat (100) begin
          @(negedge clk);
          if (!idle) fail("not idle in safe state");
        end
        @(posedge clk);
        safe_state <= 1'b0;
      end
    join

    // safe state at each cycle of a held AR and of a back-pressured write
    stray_pct = 0;
    safe_sweep_read(16);
    safe_sweep_write(24);
    stray_pct = 1;

    // bus timeout with one kind of stall at a time and other traffic moving
    bus_timeout <= 24'd800;
    @(posedge clk);
    timeout_case("held read response", 0, 2400);
    timeout_case("held write response", 1, 2400);
    timeout_case("ARREADY low", 2, 2400);
    timeout_case("AWREADY low", 3, 2400);
    timeout_case("WREADY low", 4, 2400);
    bus_timeout <= 24'h01_0000;
    @(posedge clk);
    if (timeouts_seen == 0) fail("no bus timeout seen");

    // drain in mid traffic, then clear
    fork
      begin
        fork
          drive_reads(200);
          drive_writes(80, 30);
        join
      end
      begin
        repeat (250) @(posedge clk);
        stray_pct = 0;
        drain <= 1'b1;
        abort = 1'b1;
        @(posedge clk);
        @(negedge clk);
        while (!idle) begin
          if (rd_cmd_ready || wr_ready) fail("port open in drain");
          @(negedge clk);
        end
        @(posedge clk);
        repeat (20) @(posedge clk);
        clear <= 1'b1;
        @(posedge clk);
        clear <= 1'b0;
        drain <= 1'b0;
      end
    join
    abort = 1'b0;
    flush_expectations();
    zero_counts();
    @(posedge clk);
    stray_pct = 1;
    traffic("after drain", 100, 40, 25);

    // reset in mid traffic, then requests from the first cycle after it
    fork
      begin
        fork
          drive_reads(200);
          drive_writes(80, 30);
        join
      end
      begin
        repeat (200) @(posedge clk);
        abort = 1'b1;
        stray_pct = 0;
        rst_n <= 1'b0;
        repeat (4) @(posedge clk);
      end
    join
    flush_expectations();
    zero_counts();
    abort = 1'b0;
    stray_pct = 1;
    rst_n <= 1'b1;
    traffic("after reset", 100, 40, 25, 1'b1);

    if (bursts_split == 0) fail("no multi-beat burst seen");
    if (max_reads_open != AxiMaxOutstanding)
      fail($sformatf("at most %0d reads open", max_reads_open));
    if (max_writes_open != 4) fail($sformatf("at most %0d writes open", max_writes_open));
    if (interleaved == 0) fail("no interleaved R beats seen");
    if (beats_checked == 0 || recs_ok == 0) fail("no beat or record checked");
    if (errors != 0) $fatal(1, "FAIL: %0d errors", errors);
    $display("%0d reads and %0d writes open at most, %0d interleaved beats", max_reads_open,
             max_writes_open, interleaved);
    $display("PASS after %0d cycles", cycle);
    $finish;
  end

endmodule
