module tb;
  import hd_pkg::*;

`ifdef HD_SMALL
  localparam hd_cfg_t Cfg = HdCfgSmall;
`else
  localparam hd_cfg_t Cfg = HdCfgLarge;
`endif

  localparam int unsigned DataW = Cfg.AxiDataW;
  localparam int unsigned SlotIdxW = 2;
  localparam int unsigned SlotWords = Cfg.SlotSamples * 32 / Cfg.AxiDataW;
  localparam int unsigned SlotAddrW = $clog2(SlotWords);
  localparam int unsigned RecordW = RecordBytes * 8;
  localparam int unsigned MaxCycles = 400000;
  localparam int unsigned DrainCycles = 2000;
  localparam int unsigned FaultDelay = 12;
  localparam int unsigned BusBytes = DataW / 8;
  localparam int unsigned LongBytes = weights_rec_bytes(Cfg.NumAngles, Cfg.NumCh);
  localparam int unsigned LongBeats = (LongBytes + BusBytes - 1) / BusBytes;
  localparam int unsigned ExtBeats = LongBeats - RecordBytes / BusBytes;

  typedef struct {
    logic [1:0] land;
    logic [3:0] kind;
  } verdict_exp_t;

  typedef struct {
    logic [1:0] land;
    int unsigned addr;
    logic [DataW-1:0] data;
  } word_exp_t;

  typedef struct {
    hd_wr_cmd_t cmd;
    logic [RecordW-1:0] data;
    hd_weights_t weights;
    logic [ExtBeats-1:0][DataW-1:0] ext;
  } record_t;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic clear = 1'b0;

  logic beat_valid = 1'b0;
  hd_rd_beat_t beat = '0;
  logic [DataW-1:0] beat_data = '0;
  logic [NumRings-1:0][NumDescBuffers-1:0] desc_drop = '0;
  hd_stream_cfg_t [NumStreams-1:0] stream_cfg = '0;
  logic [NumStreams-1:0] stream_resync = '0;
  logic [7:0] skip_limit = 8'd4;
  hd_stream_sts_t [NumStreams-1:0] stream_sts;

  logic land_valid;
  hd_land_t land;
  logic [DataW-1:0] land_data;
  logic verdict_valid;
  hd_verdict_t verdict;

  logic [Cfg.NumSlots-1:0] slot_free;
  logic slot_claim = 1'b0;
  logic [SlotIdxW-1:0] slot_claim_idx = '0;
  logic [Cfg.NumSlots-1:0] slot_done;
  hd_e2e_kind_e [Cfg.NumSlots-1:0] slot_kind;
  logic slot_rd_en = 1'b0;
  logic [SlotIdxW-1:0] slot_rd_idx = '0;
  logic [SlotAddrW-1:0] slot_rd_addr = '0;
  logic [DataW-1:0] slot_rd_data;
  logic slot_release = 1'b0;
  logic [SlotIdxW-1:0] slot_release_idx = '0;

  logic rec_valid = 1'b0;
  logic rec_ready;
  hd_wr_cmd_t rec_cmd = '0;
  hd_obj_hdr_t rec_hdr = '0;
  hd_rec_payload_t rec_payload = '0;
  hd_weights_t rec_weights = '0;
  logic wr_ext_valid;
  logic [DataW-1:0] wr_ext_data;
  logic wr_ext_last;
  logic wr_valid;
  logic wr_ready = 1'b0;
  hd_wr_cmd_t wr_cmd;
  logic [RecordW-1:0] wr_data;

  hd_e2e_fault_t fault;

  hd_e2e #(
      .Cfg(Cfg)
  ) u_dut (
      .clk_i             (clk),
      .rst_ni            (rst_n),
      .clear_i           (clear),
      .beat_valid_i      (beat_valid),
      .beat_i            (beat),
      .beat_data_i       (beat_data),
      .desc_drop_i       (desc_drop),
      .stream_cfg_i      (stream_cfg),
      .stream_resync_i   (stream_resync),
      .skip_limit_i      (skip_limit),
      .stream_sts_o      (stream_sts),
      .land_valid_o      (land_valid),
      .land_o            (land),
      .land_data_o       (land_data),
      .verdict_valid_o   (verdict_valid),
      .verdict_o         (verdict),
      .slot_free_o       (slot_free),
      .slot_claim_i      (slot_claim),
      .slot_claim_idx_i  (slot_claim_idx),
      .slot_done_o       (slot_done),
      .slot_kind_o       (slot_kind),
      .slot_rd_en_i      (slot_rd_en),
      .slot_rd_idx_i     (slot_rd_idx),
      .slot_rd_addr_i    (slot_rd_addr),
      .slot_rd_data_o    (slot_rd_data),
      .slot_release_i    (slot_release),
      .slot_release_idx_i(slot_release_idx),
      .rec_valid_i       (rec_valid),
      .rec_ready_o       (rec_ready),
      .rec_cmd_i         (rec_cmd),
      .rec_hdr_i         (rec_hdr),
      .rec_payload_i     (rec_payload),
      .rec_weights_i     (rec_weights),
      .wr_valid_o        (wr_valid),
      .wr_ready_i        (wr_ready),
      .wr_cmd_o          (wr_cmd),
      .wr_data_o         (wr_data),
      .wr_ext_valid_o    (wr_ext_valid),
      .wr_ext_data_o     (wr_ext_data),
      .wr_ext_last_o     (wr_ext_last),
      .fault_o           (fault)
  );

  always #1 clk = ~clk;

  verdict_exp_t verdict_q[NumStreams][$];
  word_exp_t word_q[NumStreams][$];
  logic [4:0] fault_q[NumStreams][$];
  record_t record_in_q[$];
  record_t record_out_q[$];
  int unsigned cycle = 0;
  int unsigned last_beat_cycle[NumStreams];
  int unsigned errors = 0;
  int unsigned verdicts_seen = 0;
  int unsigned words_seen = 0;
  int unsigned faults_seen = 0;
  int unsigned records_seen = 0;
  int unsigned long_seen = 0;
  logic [DataW-1:0] ext_q[$];

  // watchdog
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > MaxCycles) begin
      $error("watchdog: test hung after %0d cycles", cycle);
      $finish;
    end
  end

  // verdict, landing and fault monitors
  always @(posedge clk) begin
    if (rst_n && verdict_valid) begin
      verdicts_seen++;
      if (verdict_q[verdict.stream].size() == 0) begin
        $error("unexpected verdict stream %0d kind %0d", verdict.stream, verdict.kind);
        errors++;
      end else begin
        verdict_exp_t exp_verdict;
        exp_verdict = verdict_q[verdict.stream].pop_front();
        if (exp_verdict.kind != verdict.kind || exp_verdict.land != verdict.land) begin
          $error("verdict stream %0d: kind %0d land %0d, expected kind %0d land %0d",
                 verdict.stream, verdict.kind, verdict.land, exp_verdict.kind, exp_verdict.land);
          errors++;
        end
      end
    end

    if (rst_n && land_valid) begin
      words_seen++;
      if (word_q[land.stream].size() == 0) begin
        $error("unexpected landing word stream %0d addr %0d", land.stream, land.addr);
        errors++;
      end else begin
        word_exp_t exp_word;
        exp_word = word_q[land.stream].pop_front();
        if (exp_word.addr != land.addr || exp_word.land != land.land
            || exp_word.data !== land_data) begin
          $error("landing word stream %0d addr %0d: %h, expected addr %0d %h", land.stream,
                 land.addr, land_data, exp_word.addr, exp_word.data);
          errors++;
        end
      end
      if (verdict_q[land.stream].size() == 0) begin
        $error("landing word of stream %0d after its verdict", land.stream);
        errors++;
      end
    end

    if (rst_n && (fault.crc || fault.counter || fault.id || fault.length || fault.resync)) begin
      logic [4:0] bits;
      faults_seen++;
      bits = {fault.crc, fault.counter, fault.id, fault.length, fault.resync};
      if (cycle - last_beat_cycle[fault.stream] > FaultDelay) begin
        $error("fault of stream %0d came %0d cycles after its beat", fault.stream,
               cycle - last_beat_cycle[fault.stream]);
        errors++;
      end
      if (fault_q[fault.stream].size() == 0) begin
        $error("unexpected fault %b stream %0d", bits, fault.stream);
        errors++;
      end else if (fault_q[fault.stream][0] != bits) begin
        $error("fault stream %0d: %b, expected %b", fault.stream, bits, fault_q[fault.stream][0]);
        void'(fault_q[fault.stream].pop_front());
        errors++;
      end else begin
        void'(fault_q[fault.stream].pop_front());
      end
    end
  end

  // record source and sink, with write back-pressure
  logic rec_fire = 1'b0;

  initial begin
    record_t item;
    forever begin
      @(negedge clk);
      wr_ready = ($urandom_range(0, 3) != 0);
      if (rec_fire) rec_valid = 1'b0;
      if (!rec_valid && record_in_q.size() > 0) begin
        item = record_in_q.pop_front();
        rec_valid = 1'b1;
        rec_cmd = item.cmd;
        {rec_payload, rec_hdr} = item.data;
        rec_weights = item.weights;
      end
    end
  end

  always @(posedge clk) begin
    rec_fire = rst_n && rec_valid && rec_ready;
    if (rst_n && wr_valid && wr_ready) begin
      records_seen++;
      if (record_out_q.size() == 0) begin
        $error("unexpected record");
        errors++;
      end else begin
        record_t exp_record;
        exp_record = record_out_q.pop_front();
        if (exp_record.data !== wr_data || exp_record.cmd !== wr_cmd) begin
          $error("record %h\n expected %h", wr_data, exp_record.data);
          errors++;
        end
        if (ext_q.size() != 0) begin
          $error("record before the last beats of a long record");
          errors++;
        end
        if (exp_record.cmd.weights) begin
          long_seen++;
          for (int b = 0; b < ExtBeats; b++) ext_q.push_back(exp_record.ext[b]);
        end
      end
    end

    // the beats of a long record follow its handshake one a cycle
    if (rst_n && wr_ext_valid) begin
      if (ext_q.size() == 0) begin
        $error("beat of no long record");
        errors++;
      end else begin
        logic [DataW-1:0] exp_beat;
        exp_beat = ext_q.pop_front();
        if (exp_beat !== wr_ext_data || wr_ext_last !== (ext_q.size() == 0)) begin
          $error("long record beat %h last %b\n expected %h", wr_ext_data, wr_ext_last, exp_beat);
          errors++;
        end
      end
    end else if (rst_n && ext_q.size() != 0 && !(wr_valid && wr_ready)) begin
      $error("gap in the beats of a long record");
      errors++;
    end
  end

  function automatic bit queues_empty();
    for (int s = 0; s < NumStreams; s++) begin
      if (verdict_q[s].size() != 0 || word_q[s].size() != 0 || fault_q[s].size() != 0) begin
        return 1'b0;
      end
    end
    return record_in_q.size() == 0 && record_out_q.size() == 0 && ext_q.size() == 0;
  endfunction

  function automatic void fields(int parsed, int expected, string code);
    if (parsed != expected) begin
      $error("vector %s: %0d of %0d fields read", code, parsed, expected);
      errors++;
    end
  endfunction

  task automatic next_cycle();
    @(negedge clk);
    beat_valid = 1'b0;
    stream_resync = '0;
    clear = 1'b0;
    slot_claim = 1'b0;
    slot_release = 1'b0;
    slot_rd_en = 1'b0;
  endtask

  task automatic drain();
    int unsigned waited = 0;
    next_cycle();
    while (!queues_empty()) begin
      next_cycle();
      waited++;
      if (waited > DrainCycles) begin
        $error("drain timed out with expectations outstanding");
        errors++;
        for (int s = 0; s < NumStreams; s++) begin
          verdict_q[s].delete();
          word_q[s].delete();
          fault_q[s].delete();
        end
        break;
      end
    end
    repeat (4) next_cycle();
  endtask

  // vector player
  initial begin
    string path;
    string code;
    int fd;
    int unsigned stream;
    int unsigned land_idx;
    int unsigned value;
    int unsigned first;
    int unsigned last;
    int unsigned err;
    int unsigned skip_add;
    int unsigned exp_len;
    int unsigned addr;
    logic [31:0] data_id;
    logic [DataW-1:0] data;
    logic [4:0] bits;
    int unsigned flag[5];
    logic [47:0] cmd;
    logic [RecordW-1:0] record_in;
    logic [RecordW-1:0] record_out;
    hd_weights_t weights;
    logic [ExtBeats*DataW-1:0] ext;
    verdict_exp_t exp_verdict;
    word_exp_t exp_word;

    if (!$value$plusargs("vectors=%s", path)) path = "vectors.txt";
    fd = $fopen(path, "r");
    if (fd == 0) begin
      $error("cannot open %s", path);
      $finish;
    end
    for (int s = 0; s < NumStreams; s++) last_beat_cycle[s] = 0;

    repeat (5) @(negedge clk);
    rst_n = 1'b1;
    repeat (3) next_cycle();

    while ($fscanf(
        fd, "%s", code
    ) == 1) begin
      case (code)
        "S": begin
          fields($fscanf(fd, "%d %h %d %d", stream, data_id, value, first), 4, code);
          stream_cfg[stream].data_id = data_id;
          stream_cfg[stream].window  = 8'(value);
          stream_cfg[stream].cnt_en  = first[0];
        end
        "L": begin
          fields($fscanf(fd, "%d", value), 1, code);
          skip_limit = 8'(value);
        end
        "T": begin
          fields($fscanf(fd, "%d %d %d", stream, land_idx, value), 3, code);
          next_cycle();
          desc_drop[stream][land_idx] = value[0];
        end
        "R": begin
          fields($fscanf(fd, "%d", stream), 1, code);
          next_cycle();
          stream_resync[stream] = 1'b1;
          next_cycle();
        end
        "X": begin
          next_cycle();
          clear = 1'b1;
          next_cycle();
        end
        "Y": begin
          next_cycle();
          rst_n = 1'b0;
          repeat (3) next_cycle();
          rst_n = 1'b1;
        end
        "I": begin
          fields($fscanf(fd, "%d", value), 1, code);
          repeat (value) next_cycle();
        end
        "D": drain();
        "B": begin
          fields($fscanf(
                 fd,
                 "%d %d %d %d %d %d %d %h",
                 stream,
                 land_idx,
                 exp_len,
                 skip_add,
                 first,
                 last,
                 err,
                 data
                 ), 8, code);
          next_cycle();
          beat_valid = 1'b1;
          beat.tag.stream = StreamW'(stream);
          beat.tag.land = 2'(land_idx);
          beat.tag.exp_len = 16'(exp_len);
          beat.tag.skip_add = 8'(skip_add);
          beat.first = first[0];
          beat.last = last[0];
          beat.err = err[0];
          beat_data = data;
          last_beat_cycle[stream] = cycle;
        end
        "V": begin
          fields($fscanf(fd, "%d %d %d", stream, land_idx, value), 3, code);
          exp_verdict.land = 2'(land_idx);
          exp_verdict.kind = 4'(value);
          verdict_q[stream].push_back(exp_verdict);
        end
        "W": begin
          fields($fscanf(fd, "%d %d %d %h", stream, land_idx, addr, data), 4, code);
          exp_word.land = 2'(land_idx);
          exp_word.addr = addr;
          exp_word.data = data;
          word_q[stream].push_back(exp_word);
        end
        "F": begin
          fields($fscanf(
                 fd, "%d %d %d %d %d %d", flag[4], flag[3], flag[2], flag[1], flag[0], stream), 6,
                 code);
          for (int k = 0; k < 5; k++) bits[k] = flag[k][0];
          fault_q[stream].push_back(bits);
        end
        "Q": begin
          fields($fscanf(fd, "%d %h %d %d", stream, addr, value, first), 4, code);
          next_cycle();
          if (stream_sts[stream].ref_valid != first[0]
              || (first[0] && stream_sts[stream].ref_cnt != 16'(addr))
              || stream_sts[stream].skip != 8'(value)) begin
            $error("stream %0d status ref %h skip %0d valid %0d, expected %h %0d %0d", stream,
                   stream_sts[stream].ref_cnt, stream_sts[stream].skip,
                   stream_sts[stream].ref_valid, addr, value, first);
            errors++;
          end
        end
        "C": begin
          fields($fscanf(fd, "%d", land_idx), 1, code);
          next_cycle();
          if (!slot_free[land_idx]) begin
            $error("slot %0d not free at claim", land_idx);
            errors++;
          end
          slot_claim = 1'b1;
          slot_claim_idx = SlotIdxW'(land_idx);
          next_cycle();
          if (slot_free[land_idx] || slot_done[land_idx]) begin
            $error("slot %0d not claimed after claim", land_idx);
            errors++;
          end
        end
        "G": begin
          fields($fscanf(fd, "%d", land_idx), 1, code);
          next_cycle();
          if (!slot_free[land_idx]) begin
            $error("slot %0d not free", land_idx);
            errors++;
          end
        end
        "O": begin
          fields($fscanf(fd, "%d %d %d", land_idx, first, value), 3, code);
          next_cycle();
          if (slot_done[land_idx] != first[0] || slot_kind[land_idx] != hd_e2e_kind_e'(value)) begin
            $error("slot %0d done %0d kind %0d, expected %0d %0d", land_idx, slot_done[land_idx],
                   slot_kind[land_idx], first, value);
            errors++;
          end
        end
        "K": begin
          fields($fscanf(fd, "%d %d %h", land_idx, addr, data), 3, code);
          next_cycle();
          slot_rd_en   = 1'b1;
          slot_rd_idx  = SlotIdxW'(land_idx);
          slot_rd_addr = SlotAddrW'(addr);
          next_cycle();
          if (slot_rd_data !== data) begin
            $error("slot %0d word %0d: %h, expected %h", land_idx, addr, slot_rd_data, data);
            errors++;
          end
        end
        "E": begin
          fields($fscanf(fd, "%d", land_idx), 1, code);
          next_cycle();
          slot_release = 1'b1;
          slot_release_idx = SlotIdxW'(land_idx);
          next_cycle();
          if (!slot_free[land_idx]) begin
            $error("slot %0d not free after release", land_idx);
            errors++;
          end
        end
        "P": begin
          record_t item;
          fields($fscanf(fd, "%h %h %h", cmd, record_in, record_out), 3, code);
          item.cmd = hd_wr_cmd_t'(cmd[$bits(hd_wr_cmd_t)-1:0]);
          item.data = record_in;
          item.weights = '0;
          item.ext = '0;
          record_in_q.push_back(item);
          item.data = record_out;
          record_out_q.push_back(item);
        end
        "N": begin
          record_t item;
          fields($fscanf(fd, "%h %h %h %h %h", cmd, record_in, weights, record_out, ext), 5, code);
          item.cmd = hd_wr_cmd_t'(cmd[$bits(hd_wr_cmd_t)-1:0]);
          item.data = record_in;
          item.weights = weights;
          item.ext = ext;
          record_in_q.push_back(item);
          item.data = record_out;
          record_out_q.push_back(item);
        end
        "Z": drain();
        default: begin
          $error("unknown vector line %s", code);
          errors++;
        end
      endcase
    end
    $fclose(fd);

    if (!queues_empty()) begin
      $error("expectations left after the last vector");
      errors++;
    end
    if (verdicts_seen == 0 || words_seen == 0 || faults_seen == 0 || records_seen == 0 ||
        long_seen == 0) begin
      $error("a monitor saw nothing: %0d verdicts %0d words %0d faults %0d records", verdicts_seen,
             words_seen, faults_seen, records_seen);
      errors++;
    end
    $display(
        "e2e unit test: %0d verdicts, %0d words, %0d faults, %0d records (%0d long), %0d errors",
        verdicts_seen, words_seen, faults_seen, records_seen, long_seen, errors);
    if (errors != 0) $fatal(1, "FAIL");
    $display("PASS");
    $finish;
  end

endmodule
