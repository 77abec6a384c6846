module hd_e2e_check
  import hd_pkg::*;
#(
    parameter hd_cfg_t Cfg = HdCfgLarge
) (
    input logic clk_i,
    input logic rst_ni,
    input logic clear_i,

    input logic beat_valid_i,
    input hd_rd_beat_t beat_i,
    input logic [Cfg.AxiDataW-1:0] beat_data_i,
    input logic [NumRings-1:0][NumDescBuffers-1:0] desc_drop_i,

    input hd_stream_cfg_t [NumStreams-1:0] stream_cfg_i,
    input logic [NumStreams-1:0] stream_resync_i,
    input logic [SkipW-1:0] skip_limit_i,
    output hd_stream_sts_t [NumStreams-1:0] stream_sts_o,

    output logic word_valid_o,
    output hd_land_t word_o,
    output logic [Cfg.AxiDataW-1:0] word_data_o,

    output logic verdict_valid_o,
    output hd_verdict_t verdict_o,

    output hd_e2e_fault_t fault_o,

    output logic idle_o
);

  localparam int unsigned DataW = Cfg.AxiDataW;
  localparam int unsigned BusBytes = DataW / 8;
  localparam int unsigned ByteIdxW = $clog2(BusBytes);
  localparam int unsigned HalfW = DataW / 2;
  localparam bit SplitHeader = (ObjHeaderBytes % BusBytes) != 0;
  localparam int unsigned BeatIdxW = 11;
  localparam int unsigned WordIdxW = $bits(hd_land_t) - StreamW - 2;
  localparam int unsigned MarkW = 6;
  localparam int unsigned WordFifoDepth = NumStreams + 2;
  localparam int unsigned VerdictFifoDepth = 16;
  localparam int unsigned CrcFieldByte = ($bits(hd_obj_hdr_t) - CrcW) / 8;
  localparam int unsigned WordBytes = CrcW / 8;
  localparam int unsigned WordShift = $clog2(WordBytes);
  localparam logic [CrcW-1:0] CrcInit = '1;
  localparam int unsigned LenW = ObjLenW;
  localparam int unsigned CntW = ObjCntW;

  typedef struct packed {
    logic [StreamW-1:0] stream;
    logic [LandW-1:0] land;
    logic [SkipW-1:0] skip_add;
    logic [LenW-1:0] exp_len;
    logic first;
    logic last;
    logic err;
    logic drop;
    logic [ByteIdxW:0] last_bytes;
    logic [CntW-1:0] hdr_cnt;
    logic [CrcW-1:0] hdr_crc;
    logic id_ok;
    logic len_ok;
    logic [CntW-1:0] cnt_less_window;
    logic [MarkW-1:0] mark;
  } ctl_t;

  typedef struct packed {
    logic [StreamW-1:0] stream;
    logic [LandW-1:0] land;
    logic main_valid;
    logic [WordIdxW-1:0] main_idx;
    logic [DataW-1:0] main_data;
    logic tail_valid;
    logic [WordIdxW-1:0] tail_idx;
    logic [DataW-1:0] tail_data;
  } word_pair_t;

  typedef struct packed {
    hd_verdict_t verdict;
    logic [MarkW-1:0] mark;
  } verdict_entry_t;

  typedef struct packed {
    logic err;
    logic id_ok;
    logic len_ok;
    logic cnt_ok;
    logic jump;
    logic [CntW-1:0] hdr_cnt;
  } obj_t;

  function automatic logic [DataW-1:0] keep_bytes(logic [DataW-1:0] data,
                                                  logic [BusBytes-1:0] keep);
    logic [DataW-1:0] result;
    for (int unsigned b = 0; b < BusBytes; b++) begin
      result[b*8+:8] = keep[b] ? data[b*8+:8] : 8'h00;
    end
    return result;
  endfunction

  function automatic logic [SkipW-1:0] saturate(logic [SkipW:0] value, logic [SkipW-1:0] limit);
    return (value >= {1'b0, limit}) ? limit : value[SkipW-1:0];
  endfunction

  logic s0_valid_q;
  hd_rd_beat_t s0_beat_q;
  logic s0_drop_q;
  logic [DataW-1:0] s0_data_q;
  // verilator lint_off UNUSEDSIGNAL
  // the header flags are not checked
  hd_obj_hdr_t s0_header;
  // verilator lint_on UNUSEDSIGNAL
  logic beat_drop;
  logic [BeatIdxW-1:0] beat_count_q[NumStreams];
  logic [BeatIdxW-1:0] s0_beat_idx;
  logic [NumStreams-1:0] open_q;

  logic s1_valid_q;
  ctl_t s1_ctl_q;
  logic [DataW-1:0] s1_crc_data_q;
  logic [DataIdW-1:0] s1_data_id_q;
  logic [LenW-1:0] s1_length_q;
  word_pair_t s1_words_q;
  logic [HalfW-1:0] hold_q[NumStreams];

  logic s2_valid_q;
  ctl_t s2_ctl_q;
  logic [CrcW-1:0] s2_term_q;

  logic [CrcW-1:0] crc_state_q[NumStreams];
  logic s3_valid_q;
  ctl_t s3_ctl_q;
  logic [CrcW-1:0] s3_state_q;
  logic [CrcW-1:0] s3_term_q;

  logic [CrcW-1:0] hdr_crc_q[NumStreams];
  logic s4_valid_q;
  // verilator lint_off UNUSEDSIGNAL
  // the last stage needs only part of the control word
  ctl_t s4_ctl_q;
  // verilator lint_on UNUSEDSIGNAL
  logic s4_crc_ok_q;

  hd_stream_sts_t [NumStreams-1:0] table_q;
  obj_t [NumStreams-1:0] obj_q;

  // input register
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s0_valid_q <= 1'b0;
    end else if (clear_i) begin
      s0_valid_q <= 1'b0;
    end else begin
      s0_valid_q <= beat_valid_i;
    end
  end

  // a descriptor read dropped by a DESC_CONS write lands in a stale buffer, and from the
  // first beat that arrives after the write it is carried through without its stream checks
  assign beat_drop = (beat_i.tag.stream < StreamW'(NumRings)) &&
      desc_drop_i[beat_i.tag.stream[RingW-1:0]][beat_i.tag.land[0]];

  always_ff @(posedge clk_i) begin
    if (beat_valid_i) begin
      s0_beat_q <= beat_i;
      s0_drop_q <= beat_drop;
      s0_data_q <= beat_data_i;
    end
  end

  assign s0_header = s0_data_q[$bits(hd_obj_hdr_t)-1:0];

  // beat position within the object
  assign s0_beat_idx = s0_beat_q.first ? '0 :
      (s0_beat_q.tag.stream < StreamW'(NumStreams)) ? beat_count_q[s0_beat_q.tag.stream] : '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned s = 0; s < NumStreams; s++) beat_count_q[s] <= '0;
      open_q <= '0;
    end else if (clear_i) begin
      for (int unsigned s = 0; s < NumStreams; s++) beat_count_q[s] <= '0;
      open_q <= '0;
    end else if (s0_valid_q) begin
      beat_count_q[s0_beat_q.tag.stream] <= s0_beat_idx + 1'b1;
      open_q[s0_beat_q.tag.stream] <= !s0_beat_q.last;
    end
  end

  // stage 1: crc masking and realignment
  logic [ByteIdxW-1:0] last_partial;
  logic [ByteIdxW:0] last_bytes;
  logic [BusBytes-1:0] crc_keep;
  logic [DataW-1:0] crc_data;
  word_pair_t words;
  logic [LenW+BeatIdxW-1:0] tail_start;
  logic [HalfW-1:0] held;

  assign last_partial = ByteIdxW'(ObjHeaderBytes) + s0_beat_q.tag.exp_len[ByteIdxW-1:0];
  assign last_bytes   = (last_partial == '0) ? (ByteIdxW + 1)'(BusBytes) : {1'b0, last_partial};

  always_comb begin
    for (int unsigned b = 0; b < BusBytes; b++) begin
      crc_keep[b] = 1'b1;
      if (s0_beat_q.first && b >= CrcFieldByte && b < ObjHeaderBytes) crc_keep[b] = 1'b0;
      if (s0_beat_q.last && (ByteIdxW + 1)'(b) >= last_bytes) crc_keep[b] = 1'b0;
    end
  end

  // the valid bytes of a last beat move to the top, because leading zero
  // bytes leave a zero crc register unchanged
  always_comb begin
    crc_data = keep_bytes(s0_data_q, crc_keep);
    if (s0_beat_q.last) begin
      crc_data = crc_data << (8 * ((ByteIdxW + 1)'(BusBytes) - last_bytes));
    end
  end

  assign tail_start = (LenW + BeatIdxW)'(s0_beat_idx) << ByteIdxW;

  always_comb begin
    words.stream = s0_beat_q.tag.stream;
    words.land = s0_beat_q.tag.land;
    words.main_valid = !s0_beat_q.first;
    words.main_idx = WordIdxW'(s0_beat_idx - 1'b1);
    words.tail_idx = WordIdxW'(s0_beat_idx);
    held = '0;
    if (SplitHeader) begin
      if (s0_beat_q.tag.stream < StreamW'(NumStreams)) held = hold_q[s0_beat_q.tag.stream];
      words.main_data = {s0_data_q[HalfW-1:0], held};
      words.tail_data = {{HalfW{1'b0}}, s0_data_q[DataW-1:HalfW]};
      words.tail_valid = s0_beat_q.last && ((LenW + BeatIdxW)'(s0_beat_q.tag.exp_len) > tail_start);
    end else begin
      words.main_data  = s0_data_q;
      words.tail_data  = '0;
      words.tail_valid = 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (s0_valid_q && SplitHeader) begin
      hold_q[s0_beat_q.tag.stream] <= s0_data_q[DataW-1:HalfW];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_valid_q <= 1'b0;
    end else if (clear_i) begin
      s1_valid_q <= 1'b0;
    end else begin
      s1_valid_q <= s0_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (s0_valid_q) begin
      s1_ctl_q.stream <= s0_beat_q.tag.stream;
      s1_ctl_q.land <= s0_beat_q.tag.land;
      s1_ctl_q.skip_add <= s0_beat_q.tag.skip_add;
      s1_ctl_q.exp_len <= s0_beat_q.tag.exp_len;
      s1_ctl_q.first <= s0_beat_q.first;
      s1_ctl_q.last <= s0_beat_q.last;
      s1_ctl_q.err <= s0_beat_q.err;
      s1_ctl_q.drop <= s0_drop_q;
      s1_ctl_q.last_bytes <= last_bytes;
      s1_ctl_q.hdr_cnt <= s0_header.counter;
      s1_ctl_q.hdr_crc <= s0_header.crc;
      s1_ctl_q.id_ok <= 1'b0;
      s1_ctl_q.len_ok <= 1'b0;
      s1_ctl_q.cnt_less_window <= '0;
      s1_ctl_q.mark <= '0;
      s1_data_id_q <= s0_header.data_id;
      s1_length_q <= s0_header.length;
      s1_crc_data_q <= crc_data;
      s1_words_q <= words;
    end
  end

  // stage 2: data term, header compares, payload tail mask
  logic [CrcW-1:0] data_term;
  logic [LenW+BeatIdxW-1:0] main_start;
  logic [LenW+BeatIdxW:0] main_left;
  logic [LenW+BeatIdxW-1:0] tail_start_word;
  logic [LenW+BeatIdxW:0] tail_left;
  logic [BusBytes-1:0] main_keep;
  logic [BusBytes-1:0] tail_keep;
  word_pair_t masked_words;
  logic word_push;
  logic word_push_ready;
  logic [MarkW-1:0] push_count_q;
  logic [MarkW-1:0] push_count_next;
  logic [DataIdW-1:0] s1_data_id;
  logic [WindowW-1:0] s1_window;

  hd_crc32 #(
      .Bytes(BusBytes)
  ) u_data_term (
      .crc_i ('0),
      .data_i(s1_crc_data_q),
      .crc_o (data_term)
  );

  always_comb begin
    s1_data_id = '0;
    s1_window  = '0;
    if (s1_ctl_q.stream < StreamW'(NumStreams)) begin
      s1_data_id = stream_cfg_i[s1_ctl_q.stream].data_id;
      s1_window  = stream_cfg_i[s1_ctl_q.stream].window;
    end
  end

  assign main_start = (LenW + BeatIdxW)'(s1_words_q.main_idx) << ByteIdxW;
  assign main_left = (LenW + BeatIdxW + 1)'(s1_ctl_q.exp_len) - {1'b0, main_start};
  assign tail_start_word = (LenW + BeatIdxW)'(s1_words_q.tail_idx) << ByteIdxW;
  assign tail_left = (LenW + BeatIdxW + 1)'(s1_ctl_q.exp_len) - {1'b0, tail_start_word};

  // bytes past the payload length are zero in the landed word
  always_comb begin
    for (int unsigned b = 0; b < BusBytes; b++) begin
      main_keep[b] = !main_left[LenW+BeatIdxW] && (main_left > (LenW + BeatIdxW + 1)'(b));
      tail_keep[b] = !tail_left[LenW+BeatIdxW] && (tail_left > (LenW + BeatIdxW + 1)'(b));
    end
    masked_words = s1_words_q;
    masked_words.main_data = keep_bytes(s1_words_q.main_data, main_keep);
    masked_words.tail_data = keep_bytes(s1_words_q.tail_data, tail_keep);
    masked_words.main_valid = s1_words_q.main_valid && main_keep[0];
  end

  assign word_push = s1_valid_q && (masked_words.main_valid || masked_words.tail_valid);
  assign push_count_next = push_count_q + MarkW'(word_push);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s2_valid_q   <= 1'b0;
      push_count_q <= '0;
    end else if (clear_i) begin
      s2_valid_q   <= 1'b0;
      push_count_q <= '0;
    end else begin
      s2_valid_q   <= s1_valid_q;
      push_count_q <= push_count_next;
    end
  end

  always_ff @(posedge clk_i) begin
    if (s1_valid_q) begin
      s2_ctl_q <= s1_ctl_q;
      s2_ctl_q.id_ok <= (s1_data_id_q == s1_data_id);
      s2_ctl_q.len_ok <= (s1_length_q == s1_ctl_q.exp_len);
      s2_ctl_q.cnt_less_window <= s1_ctl_q.hdr_cnt - CntW'(s1_window);
      s2_ctl_q.mark <= push_count_next;
      s2_term_q <= data_term;
    end
  end

  // stage 3: crc state update, the only single-cycle loop
  logic [CrcW-1:0] state_sel;
  logic [CrcW-1:0] state_adv;

  assign state_sel = s2_ctl_q.first ? CrcInit :
      (s2_ctl_q.stream < StreamW'(NumStreams)) ? crc_state_q[s2_ctl_q.stream] : '0;

  hd_crc32 #(
      .Bytes(BusBytes)
  ) u_state_adv (
      .crc_i (state_sel),
      .data_i('0),
      .crc_o (state_adv)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned s = 0; s < NumStreams; s++) crc_state_q[s] <= CrcInit;
    end else if (clear_i) begin
      for (int unsigned s = 0; s < NumStreams; s++) crc_state_q[s] <= CrcInit;
    end else if (s2_valid_q && !s2_ctl_q.last) begin
      crc_state_q[s2_ctl_q.stream] <= state_adv ^ s2_term_q;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s3_valid_q <= 1'b0;
    end else if (clear_i) begin
      s3_valid_q <= 1'b0;
    end else begin
      s3_valid_q <= s2_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (s2_valid_q) begin
      s3_ctl_q   <= s2_ctl_q;
      s3_state_q <= state_sel;
      s3_term_q  <= s2_term_q;
    end
  end

  // stage 4: finish the last beat over its own byte count
  localparam int unsigned NumWordCounts = BusBytes / WordBytes;

  logic [CrcW-1:0] state_last[NumWordCounts];
  logic [CrcW-1:0] crc_final;
  logic [CrcW-1:0] crc_expected;

  for (genvar k = 0; k < NumWordCounts; k++) begin : g_last_adv
    hd_crc32 #(
        .Bytes(WordBytes * (k + 1))
    ) u_last_adv (
        .crc_i (s3_state_q),
        .data_i('0),
        .crc_o (state_last[k])
    );
  end

  always_comb begin
    crc_final = '0;
    for (int unsigned k = 0; k < NumWordCounts; k++) begin
      if (s3_ctl_q.last_bytes[ByteIdxW:WordShift] == (ByteIdxW - 1)'(k + 1)) begin
        crc_final = ~(state_last[k] ^ s3_term_q);
      end
    end
  end

  assign crc_expected = s3_ctl_q.first ? s3_ctl_q.hdr_crc :
      (s3_ctl_q.stream < StreamW'(NumStreams)) ? hdr_crc_q[s3_ctl_q.stream] : '0;

  always_ff @(posedge clk_i) begin
    if (s3_valid_q && s3_ctl_q.first) begin
      hdr_crc_q[s3_ctl_q.stream] <= s3_ctl_q.hdr_crc;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s4_valid_q <= 1'b0;
    end else if (clear_i) begin
      s4_valid_q <= 1'b0;
    end else begin
      s4_valid_q <= s3_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (s3_valid_q) begin
      s4_ctl_q <= s3_ctl_q;
      s4_crc_ok_q <= (crc_final == crc_expected);
    end
  end

  // stage 5: stream table, the only place that reads or writes it
  logic [WindowW-1:0] window;
  logic cnt_en;
  hd_stream_sts_t entry;
  hd_stream_sts_t entry_next;
  obj_t obj_stored;
  obj_t obj;
  obj_t obj_next;
  logic [SkipW-1:0] skip_cur;
  logic [CntW-1:0] diff;
  logic [CntW-1:0] diff_past_window;
  logic in_window;
  hd_e2e_kind_e kind;
  logic commit;
  logic moved;
  logic verdict_push;
  verdict_entry_t verdict_entry;
  logic resync_pulse;
  hd_e2e_fault_t fault_next;

  always_comb begin
    window = '0;
    cnt_en = 1'b0;
    entry = '0;
    obj_stored = '0;
    if (s4_ctl_q.stream < StreamW'(NumStreams)) begin
      window = stream_cfg_i[s4_ctl_q.stream].window;
      cnt_en = stream_cfg_i[s4_ctl_q.stream].cnt_en;
      entry = table_q[s4_ctl_q.stream];
      obj_stored = obj_q[s4_ctl_q.stream];
    end
  end

  always_comb begin
    skip_cur = entry.skip;
    obj = obj_stored;
    diff = s4_ctl_q.hdr_cnt - entry.ref_cnt;
    diff_past_window = s4_ctl_q.cnt_less_window - entry.ref_cnt;
    in_window = 1'b0;

    // header beat: skip_add first, then the window
    if (s4_ctl_q.first) begin
      skip_cur = saturate({1'b0, entry.skip} + {1'b0, s4_ctl_q.skip_add}, skip_limit_i);
      in_window = (diff != '0)
                  && ((diff <= CntW'(window)) || (diff_past_window <= CntW'(skip_cur)));
      obj.err = s4_ctl_q.err;
      obj.id_ok = s4_ctl_q.id_ok;
      obj.len_ok = s4_ctl_q.len_ok;
      obj.cnt_ok = !cnt_en || !entry.ref_valid || in_window;
      obj.jump = cnt_en && entry.ref_valid && (diff != '0) && !in_window && !diff[CntW-1];
      obj.hdr_cnt = s4_ctl_q.hdr_cnt;
    end else begin
      obj.err = obj.err || s4_ctl_q.err;
    end

    // verdict, first failing check wins
    if (obj.err) kind = E2eAxi;
    else if (!s4_crc_ok_q) kind = E2eCrc;
    else if (!obj.id_ok) kind = E2eId;
    else if (!obj.len_ok) kind = E2eLength;
    else if (!obj.cnt_ok) kind = E2eCounter;
    else kind = E2eOk;

    commit = s4_ctl_q.last && (kind == E2eOk);
    moved = s4_ctl_q.last && (kind == E2eCounter) && obj.jump;

    entry_next = entry;
    entry_next.skip = skip_cur;
    if (commit || moved) begin
      entry_next.ref_cnt = obj.hdr_cnt;
      entry_next.ref_valid = entry.ref_valid || commit;
      entry_next.skip = '0;
    end else if (s4_ctl_q.last) begin
      entry_next.skip = saturate({1'b0, skip_cur} + (SkipW + 1)'(1), skip_limit_i);
    end

    obj_next = obj;
    // raised where a header adds the skipped jobs or a failed end adds one, so a one-beat
    // object that commits still raises what its header added
    resync_pulse = ((skip_cur == skip_limit_i) && (entry.skip != skip_limit_i)) ||
        ((entry_next.skip == skip_limit_i) && (skip_cur != skip_limit_i));

    fault_next = '0;
    fault_next.stream = s4_ctl_q.stream;
    if (s4_valid_q && !s4_ctl_q.drop) begin
      fault_next.id = s4_ctl_q.first && !s4_ctl_q.err && !obj.id_ok;
      fault_next.length = s4_ctl_q.first && !s4_ctl_q.err && !obj.len_ok;
      fault_next.counter = s4_ctl_q.first && !s4_ctl_q.err && !obj.cnt_ok;
      fault_next.crc = s4_ctl_q.last && !obj.err && !s4_crc_ok_q;
      fault_next.resync = resync_pulse;
    end

    verdict_push = s4_valid_q && s4_ctl_q.last;
    verdict_entry.verdict.stream = s4_ctl_q.stream;
    verdict_entry.verdict.land = s4_ctl_q.land;
    verdict_entry.verdict.kind = kind;
    verdict_entry.mark = s4_ctl_q.mark;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      table_q <= '0;
      obj_q   <= '0;
      fault_o <= '0;
    end else if (clear_i) begin
      table_q <= '0;
      obj_q   <= '0;
      fault_o <= '0;
    end else begin
      if (s4_valid_q) begin
        if (!s4_ctl_q.drop) table_q[s4_ctl_q.stream] <= entry_next;
        obj_q[s4_ctl_q.stream] <= obj_next;
      end
      for (int unsigned s = 0; s < NumStreams; s++) begin
        if (stream_resync_i[s]) begin
          table_q[s].ref_valid <= 1'b0;
          table_q[s].skip <= '0;
        end
      end
      fault_o <= fault_next;
    end
  end

  assign stream_sts_o = table_q;

  // landing words, at most two per beat, drained one per cycle
  word_pair_t word_head;
  logic word_head_valid;
  logic word_pop;
  logic second_q;
  logic send_main;
  logic [MarkW-1:0] pop_count_q;
  // verilator lint_off UNUSEDSIGNAL
  // occupancy is bounded by the open objects, checked by a_word_fifo_room
  logic [$clog2(WordFifoDepth+1)-1:0] word_fifo_count;
  // verilator lint_on UNUSEDSIGNAL

  hd_fifo #(
      .T    (word_pair_t),
      .Depth(WordFifoDepth)
  ) u_word_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clear_i    (clear_i),
      .in_valid_i (word_push),
      .in_ready_o (word_push_ready),
      .in_data_i  (masked_words),
      .out_valid_o(word_head_valid),
      .out_ready_i(word_pop),
      .out_data_o (word_head),
      .count_o    (word_fifo_count)
  );

  assign send_main = word_head.main_valid && !second_q;
  assign word_pop  = word_head_valid && (!send_main || !word_head.tail_valid);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      second_q <= 1'b0;
      pop_count_q <= '0;
      word_valid_o <= 1'b0;
      word_o <= '0;
    end else if (clear_i) begin
      second_q <= 1'b0;
      pop_count_q <= '0;
      word_valid_o <= 1'b0;
      word_o <= '0;
    end else begin
      word_valid_o <= word_head_valid;
      if (word_head_valid) begin
        word_o.stream <= word_head.stream;
        word_o.land   <= word_head.land;
        word_o.addr   <= send_main ? word_head.main_idx : word_head.tail_idx;
      end
      second_q <= word_head_valid && !word_pop;
      pop_count_q <= pop_count_q + MarkW'(word_pop);
    end
  end

  always_ff @(posedge clk_i) begin
    if (word_head_valid) begin
      word_data_o <= send_main ? word_head.main_data : word_head.tail_data;
    end
  end

  // verdicts wait until the landing words ahead of them are out
  verdict_entry_t verdict_head;
  logic verdict_head_valid;
  logic verdict_pop;
  logic verdict_push_ready;
  logic [MarkW-1:0] mark_gap;
  // verilator lint_off UNUSEDSIGNAL
  // occupancy is bounded by the open objects, checked by a_verdict_fifo_room
  logic [$clog2(VerdictFifoDepth+1)-1:0] verdict_fifo_count;
  // verilator lint_on UNUSEDSIGNAL

  hd_fifo #(
      .T    (verdict_entry_t),
      .Depth(VerdictFifoDepth)
  ) u_verdict_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clear_i    (clear_i),
      .in_valid_i (verdict_push),
      .in_ready_o (verdict_push_ready),
      .in_data_i  (verdict_entry),
      .out_valid_o(verdict_head_valid),
      .out_ready_i(verdict_pop),
      .out_data_o (verdict_head),
      .count_o    (verdict_fifo_count)
  );

  assign mark_gap = verdict_head.mark - pop_count_q;
  assign verdict_pop = verdict_head_valid && (mark_gap == '0 || mark_gap[MarkW-1]);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      verdict_valid_o <= 1'b0;
      verdict_o <= '0;
    end else if (clear_i) begin
      verdict_valid_o <= 1'b0;
      verdict_o <= '0;
    end else begin
      verdict_valid_o <= verdict_pop;
      if (verdict_pop) verdict_o <= verdict_head.verdict;
    end
  end

  // no beat, word, verdict or fault report left in the checker
  assign idle_o = !(s0_valid_q || s1_valid_q || s2_valid_q || s3_valid_q || s4_valid_q ||
                    word_head_valid || word_valid_o || verdict_head_valid || verdict_valid_o) &&
                  !(fault_o.crc || fault_o.counter || fault_o.id || fault_o.length || fault_o.resync);

`ifndef SYNTHESIS
  // the CRC finish advances whole words only, so lengths must be word multiples
  a_len_words :
  assert property (@(posedge clk_i) disable iff (!rst_ni) beat_valid_i |-> beat_i.tag.exp_len[WordShift-1:0] == '0);

  a_word_fifo_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) word_push |-> word_push_ready);

  a_verdict_fifo_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) verdict_push |-> verdict_push_ready);

  a_header_when_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni || clear_i)
    s0_valid_q |-> s0_beat_q.first == !open_q[s0_beat_q.tag.stream]);

  a_word_index_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    s0_valid_q && !s0_beat_q.first |-> s0_beat_idx <= BeatIdxW'(2 ** WordIdxW));

  a_marks_in_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (push_count_q - pop_count_q) <= MarkW'(2 * WordFifoDepth));

  a_stream_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    beat_valid_i |-> beat_i.tag.stream < StreamW'(NumStreams));

  // a descriptor read that starts to be dropped stays dropped to its last beat
  logic [NumRings-1:0] drop_open_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      drop_open_q <= '0;
    end else if (clear_i) begin
      drop_open_q <= '0;
    end else if (s0_valid_q && (s0_beat_q.tag.stream < StreamW'(NumRings))) begin
      drop_open_q[s0_beat_q.tag.stream[RingW-1:0]] <= s0_drop_q && !s0_beat_q.last;
    end
  end

  a_drop_to_last :
  assert property (@(posedge clk_i) disable iff (!rst_ni || clear_i)
    s0_valid_q && (s0_beat_q.tag.stream < StreamW'(NumRings)) &&
        drop_open_q[s0_beat_q.tag.stream[RingW-1:0]] |-> s0_drop_q);
`endif

endmodule
