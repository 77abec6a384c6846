// a behavioral model: byte addresses are 64-bit, and its processes use blocking assignments
/* verilator lint_off WIDTHEXPAND */
/* verilator lint_off WIDTHTRUNC */
/* verilator lint_off BLKSEQ */
/* verilator lint_off PROCASSINIT */
/* verilator lint_off UNUSEDSIGNAL */
/* verilator lint_off VARHIDDEN */
module hd_tb_axi_mem #(
    parameter int unsigned DataW = 128,
    parameter type axi_req_t = hd_pkg::hd_axi128_req_t,
    parameter type axi_rsp_t = hd_pkg::hd_axi128_rsp_t
) (
    input  logic     clk_i,
    input  logic     rst_ni,
    input  axi_req_t req_i,
    output axi_rsp_t rsp_o
);
  import hd_pkg::*;
  import hd_tb_pkg::*;

  localparam int unsigned Bytes = DataW / 8;
  localparam int unsigned NumIds = 16;

  typedef struct {
    logic [3:0] id;
    longint unsigned addr;
    int unsigned beats;
    int unsigned sent;
    longint unsigned ready_at;
  } read_t;

  typedef struct {
    logic [3:0] id;
    longint unsigned addr;
    int unsigned beats;
  } write_t;

  typedef struct {
    logic [3:0] id;
    logic [1:0] resp;
    longint unsigned ready_at;
  } resp_t;

  typedef struct {
    longint unsigned addr;
    logic [1:0] resp;
    longint unsigned cycle;
    bytes_t data;
  } record_t;

  // storage, one bus word per entry
  logic [DataW-1:0] mem[longint unsigned];

  // settings
  int unsigned latency_min = 100;
  int unsigned latency_max = 400;
  int unsigned ar_ready_percent = 90;
  int unsigned aw_ready_percent = 70;
  int unsigned w_ready_percent = 70;
  int unsigned b_delay_max = 20;
  logic [1:0] read_error[longint unsigned];
  int write_errors[longint unsigned];
  // response of the failing writes to an address, SLVERR when not given
  logic [1:0] write_error_resp[longint unsigned];
  bit marked_beats[longint unsigned];

  // observations
  longint unsigned cycle = 0;
  longint unsigned mark_cycle = 0;
  int unsigned mark_count = 0;
  longint unsigned mark_queue[$];
  bit mark_queue_on = 0;
  int unsigned reads_outstanding = 0;
  int unsigned reads_accepted = 0;
  int unsigned writes_accepted = 0;
  longint unsigned last_ar_cycle = 0;
  longint unsigned last_aw_cycle = 0;
  longint unsigned last_r_cycle[NumIds];
  record_t records[$];
  longint unsigned records_cycle = 0;
  longint unsigned beat_cycle[longint unsigned];
  int unsigned stray_r = 0;
  int unsigned stray_b = 0;
  int unsigned stray_window = 0;
  int stray_id = 15;
  int unsigned strays_sent = 0;

  // stray beats, on a chosen id or on any id with nothing outstanding when stray_id is negative
  bit [NumIds-1:0] read_ids_seen = '0;
  bit [NumIds-1:0] write_ids_seen = '0;
  int window_state = 0;
  logic [3:0] window_id = '0;

  read_t reads[$];
  write_t writes[$];
  logic [DataW-1:0] wdata[$];
  int unsigned wlengths[$];
  resp_t responses[$];
  logic [DataW-1:0] burst_data[$];

  // holds set by the safety and bus-timeout tests
  localparam longint unsigned HeldCycle = 64'hFFFF_FFFF_FFFF_FFFF;
  bit hold_ar_ready = 0;
  bit hold_aw_ready = 0;
  bit hold_b = 0;
  int w_beat_budget = -1;
  bit hold_read_arm = 0;
  int hold_read_id = -1;
  int unsigned hold_read_after = 0;
  bit held_read_active = 0;
  logic [3:0] held_read_id = '0;
  longint unsigned held_read_addr = 0;

  // the held read has sent its beats, or all but its last when it is shorter
  function automatic bit held_read_stopped();
    if (!held_read_active) return 0;
    foreach (reads[i]) begin
      if (reads[i].id == held_read_id && reads[i].addr == held_read_addr)
        return reads[i].ready_at == HeldCycle;
    end
    return 0;
  endfunction

  // One transfer held for timed_cycles. AR, AW or W beat timed_beat of the next burst gets its
  // ready only after that many cycles of valid, and R beat timed_beat of the next read on
  // timed_id, or the next B, comes that many idle cycles after the beat before it.
  timed_hold_e timed_channel = TimedNone;
  int unsigned timed_beat = 0;
  int unsigned timed_id = 0;
  int unsigned timed_cycles = 0;
  int unsigned timed_waited = 0;
  int unsigned timed_beats_done = 0;
  bit timed_read_active = 0;
  longint unsigned timed_read_addr = 0;

  function automatic void arm_timed(timed_hold_e channel, int unsigned beat, int unsigned id,
                                    int unsigned cycles);
    timed_channel = channel;
    timed_beat = beat;
    timed_id = id;
    timed_cycles = cycles;
    timed_waited = 0;
    timed_beats_done = 0;
    timed_read_active = 0;
  endfunction

  function automatic void release_read();
    foreach (reads[i]) begin
      if (held_read_active && reads[i].id == held_read_id && reads[i].addr == held_read_addr)
        reads[i].ready_at = cycle;
    end
    held_read_active = 0;
    hold_read_arm = 0;
  endfunction

  function automatic void release_b();
    hold_b = 0;
    foreach (responses[i]) if (responses[i].ready_at == HeldCycle) responses[i].ready_at = cycle;
  endfunction


  function automatic void write_bytes(longint unsigned addr, bytes_t data);
    foreach (data[i]) begin
      longint unsigned byte_addr = addr + longint'(i);
      longint unsigned word = byte_addr / Bytes;
      int lane = int'(byte_addr % Bytes);
      logic [DataW-1:0] value = mem.exists(word) ? mem[word] : '0;
      value[8*lane+:8] = data[i];
      mem[word] = value;
    end
  endfunction

  function automatic byte unsigned read_byte(longint unsigned addr);
    longint unsigned word = addr / Bytes;
    if (!mem.exists(word)) return 8'h00;
    return mem[word][8*(addr%Bytes)+:8];
  endfunction

  function automatic bytes_t read_bytes(longint unsigned addr, int count);
    bytes_t data;
    for (int i = 0; i < count; i++) data.push_back(read_byte(addr + longint'(i)));
    return data;
  endfunction

  function automatic void flip_byte(longint unsigned addr, byte unsigned mask);
    bytes_t data;
    data.push_back(read_byte(addr) ^ mask);
    write_bytes(addr, data);
  endfunction

  function automatic void mark_beat(longint unsigned addr);
    marked_beats[addr&~longint'(Bytes-1)] = 1;
  endfunction

  function automatic void set_read_error(longint unsigned addr, logic [1:0] resp);
    read_error[addr&~longint'(Bytes-1)] = resp;
  endfunction

  function automatic int unsigned outstanding();
    return writes.size() + responses.size() + reads.size();
  endfunction

  function automatic int unsigned writes_pending();
    return writes.size() + responses.size() + wlengths.size() + burst_data.size();
  endfunction

  function automatic void drop_all();
    reads.delete();
    writes.delete();
    wdata.delete();
    wlengths.delete();
    burst_data.delete();
    responses.delete();
    reads_outstanding = 0;
  endfunction

  function automatic logic [DataW-1:0] word_at(longint unsigned addr);
    return mem.exists(addr / Bytes) ? mem[addr/Bytes] : '0;
  endfunction

  function automatic bit chance(int unsigned percent);
    return $urandom_range(99) < percent;
  endfunction

  function automatic int free_id(bit [NumIds-1:0] busy, bit [NumIds-1:0] seen);
    int choices[$];
    if (stray_id >= 0) return busy[stray_id] ? -1 : stray_id;
    for (int id = 0; id < NumIds; id++) if (!busy[id] && seen[id]) choices.push_back(id);
    if (choices.size() == 0)
      for (int id = 0; id < NumIds; id++) if (!busy[id]) choices.push_back(id);
    if (choices.size() == 0) return -1;
    return choices[$urandom_range(choices.size()-1)];
  endfunction

  function automatic void note_mark();
    mark_cycle = cycle;
    mark_count++;
    if (mark_queue_on) mark_queue.push_back(cycle);
  endfunction

  function automatic void note_stray();
    note_mark();
    strays_sent++;
  endfunction

  function automatic bit read_busy(logic [3:0] id);
    foreach (reads[i]) if (reads[i].id == id) return 1'b1;
    return 1'b0;
  endfunction

  function automatic void check_ax(hd_axi_ax_t ax, string channel);
    longint unsigned last = ax.addr + longint'((ax.len + 1) * Bytes) - 1;
    if (ax.burst != 2'b01) fail($sformatf("%s burst type %0d", channel, ax.burst));
    if (ax.size != 3'($clog2(Bytes))) fail($sformatf("%s size %0d", channel, ax.size));
    if (ax.len >= AxiMaxBurstBeats) fail($sformatf("%s length %0d beats", channel, ax.len + 1));
    if (ax.addr % Bytes != 0) fail($sformatf("%s address %010x unaligned", channel, ax.addr));
    if ((ax.addr >> 12) != (last >> 12))
      fail($sformatf("%s burst at %010x crosses 4 KB", channel, ax.addr));
    if ($isunknown(ax)) fail($sformatf("%s with unknown fields %p", channel, ax));
    if (ax.lock || ax.cache != 0 || ax.prot != 0 || ax.qos != 0)
      fail($sformatf("%s attributes", channel));
  endfunction

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp_o <= '0;
      drop_all();
      window_state = 0;
    end else begin
      automatic logic r_taken, b_taken, window_open;
      cycle++;

      // read addresses
      if (req_i.ar_valid && rsp_o.ar_ready) begin
        automatic read_t read;
        check_ax(req_i.ar, "AR");
        read.id = req_i.ar.id;
        read.addr = req_i.ar.addr;
        read.beats = req_i.ar.len + 1;
        read.sent = 0;
        read.ready_at = cycle + read_latency(read.addr);
        read_ids_seen[read.id] = 1'b1;
        reads.push_back(read);
        reads_outstanding++;
        reads_accepted++;
        last_ar_cycle = cycle;
        if (reads_outstanding > AxiMaxOutstanding)
          fail($sformatf("%0d reads outstanding", reads_outstanding));
      end
      // hold ARREADY low until an AR waits on an idle id, send a stray beat on that id, then
      // release, so the beat falls between ARVALID and ARREADY
      window_open = window_state == 0 && stray_window > 0 && req_i.ar_valid && !rsp_o.ar_ready;
      if (window_open && !read_busy(req_i.ar.id)) begin
        window_state = 1;
        window_id = req_i.ar.id;
      end
      if (window_state > 0 || (stray_window > 0 && window_state == 0)) rsp_o.ar_ready <= 1'b0;
      else rsp_o.ar_ready <= chance(ar_ready_percent);

      // read data, interleaved across ids
      r_taken = rsp_o.r_valid && req_i.r_ready;
      if (rsp_o.r_valid && !req_i.r_ready)
        fail($sformatf(
             "r_ready low while r_valid (id %0d, %0d reads outstanding)",
             rsp_o.r_id,
             reads_outstanding
             ));
      if (window_state == 2 && r_taken) begin
        window_state = 0;
        stray_window--;
      end
      if (!rsp_o.r_valid || r_taken) begin
        automatic int ready[$];
        automatic bit [NumIds-1:0] stray_busy = '0;
        automatic bit [NumIds-1:0] id_seen = '0;
        automatic int stray_pick = -1;
        rsp_o.r_valid <= 1'b0;
        foreach (reads[i]) begin
          stray_busy[reads[i].id] = 1'b1;
          if (!id_seen[reads[i].id]) begin
            id_seen[reads[i].id] = 1'b1;
            if (reads[i].ready_at <= cycle) ready.push_back(i);
          end
        end
        if (req_i.ar_valid) stray_busy[req_i.ar.id] = 1'b1;
        if (window_state == 1) stray_pick = window_id;
        else if (stray_r > 0) stray_pick = free_id(stray_busy, read_ids_seen);
        if (stray_pick >= 0) begin
          if (window_state == 1) window_state = 2;
          else stray_r--;
          note_stray();
          rsp_o.r_valid <= 1'b1;
          rsp_o.r_id <= 4'(stray_pick);
          rsp_o.r_resp <= AxiRespOkay;
          rsp_o.r_last <= 1'($urandom_range(1));
          for (int w = 0; w < DataW / 32; w++) rsp_o.r_data[32*w+:32] <= $urandom;
        end else if (ready.size() > 0) begin
          automatic int pick = ready[$urandom_range(ready.size()-1)];
          automatic read_t read = reads[pick];
          automatic longint unsigned addr = read.addr + longint'(read.sent * Bytes);
          automatic logic [1:0] resp = read_error.exists(addr) ? read_error[addr] : AxiRespOkay;
          rsp_o.r_valid <= 1'b1;
          rsp_o.r_id <= read.id;
          rsp_o.r_data <= word_at(addr);
          rsp_o.r_resp <= resp;
          rsp_o.r_last <= read.sent + 1 == read.beats;
          if (resp != AxiRespOkay || marked_beats.exists(addr)) begin
            note_mark();
            read_error.delete(addr);
            marked_beats.delete(addr);
          end
          last_r_cycle[read.id] = cycle;
          if (read.id >= StreamSnap0 && read.id < StreamSnap0 + NumRings) beat_cycle[addr] = cycle;
          read.sent++;
          if (read.sent == read.beats) begin
            reads.delete(pick);
            reads_outstanding--;
          end else begin
            reads[pick] = read;
          end
        end
      end

      // write address and data
      if (req_i.aw_valid && rsp_o.aw_ready) begin
        automatic write_t write;
        check_ax(req_i.aw, "AW");
        write.id = req_i.aw.id;
        write.addr = req_i.aw.addr;
        write.beats = req_i.aw.len + 1;
        write_ids_seen[write.id] = 1'b1;
        writes.push_back(write);
        writes_accepted++;
        last_aw_cycle = cycle;
      end
      rsp_o.aw_ready <= chance(aw_ready_percent);

      if (req_i.w_valid && rsp_o.w_ready) begin
        if ($isunknown({req_i.w_data, req_i.w_strb, req_i.w_last}))
          fail($sformatf("W beat with unknown data or strobes %h", req_i.w_data));
        if (!(&req_i.w_strb)) fail("write strobes not all set");
        burst_data.push_back(req_i.w_data);
        if (req_i.w_last) begin
          foreach (burst_data[i]) wdata.push_back(burst_data[i]);
          wlengths.push_back(burst_data.size());
          burst_data.delete();
        end
      end
      rsp_o.w_ready <= chance(w_ready_percent);

      // pair a complete burst with its address
      if (writes.size() > 0 && wlengths.size() > 0) begin
        automatic write_t write = writes.pop_front();
        automatic int unsigned length = wlengths.pop_front();
        automatic record_t record;
        automatic resp_t response;
        if (length != write.beats)
          fail($sformatf("W burst of %0d beats for AW of %0d", length, write.beats));
        for (int i = 0; i < length; i++) begin
          automatic logic [DataW-1:0] beat = wdata.pop_front();
          for (int b = 0; b < Bytes; b++) record.data.push_back(beat[8*b+:8]);
        end
        record.addr  = write.addr;
        record.cycle = cycle;
        record.resp  = AxiRespOkay;
        if (write_errors.exists(write.addr) && write_errors[write.addr] > 0) begin
          write_errors[write.addr]--;
          record.resp = write_error_resp.exists(write.addr) ? write_error_resp[write.addr] :
              AxiRespSlvErr;
        end
        if (record.resp == AxiRespOkay) write_bytes(write.addr, record.data);
        records.push_back(record);
        response.id = write.id;
        response.resp = record.resp;
        response.ready_at = cycle + $urandom_range(b_delay_max, 1);
        responses.push_back(response);
      end

      // write responses, in order
      b_taken = rsp_o.b_valid && req_i.b_ready;
      if (!rsp_o.b_valid || b_taken) begin
        automatic bit [NumIds-1:0] write_busy = '0;
        automatic int stray_pick = -1;
        foreach (writes[i]) write_busy[writes[i].id] = 1'b1;
        foreach (responses[i]) write_busy[responses[i].id] = 1'b1;
        if (req_i.aw_valid) write_busy[req_i.aw.id] = 1'b1;
        if (stray_b > 0) stray_pick = free_id(write_busy, write_ids_seen);
        rsp_o.b_valid <= 1'b0;
        if (stray_pick >= 0) begin
          stray_b--;
          note_stray();
          rsp_o.b_valid <= 1'b1;
          rsp_o.b_id <= 4'(stray_pick);
          rsp_o.b_resp <= AxiRespOkay;
        end else if (responses.size() > 0) begin
          if (responses[0].ready_at <= cycle) begin
            automatic resp_t response = responses.pop_front();
            rsp_o.b_valid <= 1'b1;
            rsp_o.b_id <= response.id;
            rsp_o.b_resp <= response.resp;
            if (response.resp != AxiRespOkay) note_mark();
          end
        end
      end

      // test holds
      if (hold_ar_ready) rsp_o.ar_ready <= 1'b0;
      if (hold_aw_ready) rsp_o.aw_ready <= 1'b0;
      if (w_beat_budget >= 0) begin
        if (req_i.w_valid && rsp_o.w_ready && w_beat_budget > 0) w_beat_budget--;
        if (w_beat_budget == 0) rsp_o.w_ready <= 1'b0;
      end
      if (hold_read_arm && req_i.ar_valid && rsp_o.ar_ready &&
          (hold_read_id < 0 || int'(req_i.ar.id) == hold_read_id)) begin
        hold_read_arm = 0;
        held_read_active = 1;
        held_read_id = req_i.ar.id;
        held_read_addr = req_i.ar.addr;
      end
      if (held_read_active) begin
        foreach (reads[i]) begin
          if (reads[i].id == held_read_id && reads[i].addr == held_read_addr &&
              (reads[i].sent >= hold_read_after || reads[i].sent + 1 >= reads[i].beats))
            reads[i].ready_at = HeldCycle;
        end
      end
      if (hold_b) foreach (responses[i]) responses[i].ready_at = HeldCycle;

      // timed hold
      case (timed_channel)
        TimedAr: begin
          if (req_i.ar_valid && rsp_o.ar_ready) timed_channel = TimedNone;
          else if (req_i.ar_valid) timed_waited++;
          if (timed_channel == TimedAr && timed_waited < timed_cycles) rsp_o.ar_ready <= 1'b0;
        end
        TimedAw: begin
          if (req_i.aw_valid && rsp_o.aw_ready) timed_channel = TimedNone;
          else if (req_i.aw_valid) timed_waited++;
          if (timed_channel == TimedAw && timed_waited < timed_cycles) rsp_o.aw_ready <= 1'b0;
        end
        TimedW: begin
          if (req_i.w_valid && rsp_o.w_ready) timed_beats_done++;
          else if (req_i.w_valid && timed_beats_done == timed_beat) timed_waited++;
          if (timed_beats_done > timed_beat) timed_channel = TimedNone;
          else if (timed_beats_done == timed_beat && timed_waited < timed_cycles)
            rsp_o.w_ready <= 1'b0;
        end
        TimedR: begin
          if (!timed_read_active && req_i.ar_valid && rsp_o.ar_ready && req_i.ar.id == timed_id)
          begin
            timed_read_active = 1;
            timed_read_addr   = req_i.ar.addr;
          end
          foreach (reads[i]) begin
            if (timed_read_active && reads[i].id == timed_id && reads[i].addr == timed_read_addr &&
                reads[i].sent == timed_beat) begin
              reads[i].ready_at = cycle + timed_cycles + 1;
              timed_channel = TimedNone;
            end
          end
        end
        TimedB: begin
          if (responses.size() > 0) begin
            responses[responses.size()-1].ready_at = cycle + timed_cycles;
            timed_channel = TimedNone;
          end
        end
        default: ;
      endcase
    end
  end

  // fixed read latency over address ranges, ahead of the random latency
  typedef struct {
    longint unsigned first;
    longint unsigned last;
    int unsigned cycles;
  } latency_range_t;

  latency_range_t latency_ranges[$];

  function automatic void set_read_latency(longint unsigned addr, longint unsigned bytes,
                                           int unsigned cycles);
    latency_range_t range;
    range.first  = addr;
    range.last   = addr + bytes - 1;
    range.cycles = cycles;
    latency_ranges.push_back(range);
  endfunction

  function automatic void clear_read_latency();
    latency_ranges.delete();
  endfunction

  function automatic int unsigned read_latency(longint unsigned addr);
    foreach (latency_ranges[i]) begin
      if (addr >= latency_ranges[i].first && addr <= latency_ranges[i].last)
        return latency_ranges[i].cycles;
    end
    return $urandom_range(latency_max, latency_min);
  endfunction

endmodule
