module hd_fv_e2e_check
  import hd_pkg::*;
#(
    parameter hd_cfg_t Cfg = HdCfgSmall,
    parameter int unsigned PendDepth = 16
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
    input logic [7:0] skip_limit_i,
    input logic verdict_valid_i,
    input hd_verdict_t verdict_i,
    input logic [Cfg.NumSlots-1:0] slot_done_i,
    input hd_e2e_kind_e [Cfg.NumSlots-1:0] slot_kind_i,
    output logic [NumStreams-1:0] open_o,
    output logic [NumStreams-1:0][9:0] beat_index_o,
    output hd_rd_tag_t [NumStreams-1:0] open_tag_o,
    output logic [$clog2(PendDepth):0] pending_o
);

  localparam int unsigned BusBytes = Cfg.AxiDataW / 8;
  localparam int unsigned CountW = $clog2(BusBytes + 1);
  localparam int unsigned PendIdxW = $clog2(PendDepth);

  function automatic logic [7:0] cap(logic [8:0] value, logic [7:0] limit);
    return (value > {1'b0, limit}) ? limit : value[7:0];
  endfunction

  function automatic logic is_slot_stream(logic [StreamW-1:0] stream);
    return ((stream >= StreamSnap0) && (stream < StreamCodebook)) || (stream == StreamSelfTest);
  endfunction

  typedef struct packed {
    logic open;
    logic [9:0] beat;
    hd_rd_tag_t tag;
    logic [31:0] crc;
    logic [31:0] hdr_crc;
    logic [15:0] counter;
    logic id_ok;
    logic len_ok;
    logic cnt_ok;
    logic jump;
    logic err;
    logic unsure;
    logic [7:0] skip;
    logic [15:0] ref_cnt;
    logic ref_valid;
  } track_t;

  typedef struct packed {
    logic [StreamW-1:0] stream;
    logic [1:0] land;
    logic crc_ok;
    logic good;
    logic unsure;
  } pend_t;

  track_t [NumStreams-1:0] track_q;
  pend_t [PendDepth-1:0] pend_q;
  logic [PendIdxW:0] pend_count_q;
  logic [Cfg.NumSlots-1:0] slot_good_q;

  // model of the stream that has a beat
  logic [StreamW-1:0] stream;
  track_t cur;
  track_t next;
  logic [CountW-1:0] last_bytes;
  logic [31:0] crc_start;
  logic [Cfg.AxiDataW-1:0] crc_data;
  logic [31:0] crc_next;
  logic [15:0] hdr_counter;
  logic [15:0] diff;
  logic [8:0] lim;
  logic [7:0] skip_now;
  logic drop;
  logic crc_ok;
  logic checks_ok;
  logic good;
  logic push;
  logic pop;
  // verilator lint_off UNUSEDSIGNAL
  // the crc field of the queue is read by the proof harness only
  pend_t head;
  // verilator lint_on UNUSEDSIGNAL

  // crc over the beat, split as in the pipeline: the running state advanced
  // over the byte count, and the data term over the valid bytes moved to the
  // top of a zero beat
  logic [CountW-1:0] crc_count;
  logic [Cfg.AxiDataW-1:0] crc_aligned;
  logic [31:0] crc_adv[BusBytes/4];
  logic [31:0] crc_term;

  always_comb begin
    stream = beat_i.tag.stream;
    cur = track_q[stream];
    drop = (stream < StreamW'(NumRings)) && desc_drop_i[stream[RingW-1:0]][beat_i.tag.land[0]];
    last_bytes = CountW'((ObjHeaderBytes + 32'(beat_i.tag.exp_len)) % BusBytes);
    if (last_bytes == '0) last_bytes = CountW'(BusBytes);
    crc_data = beat_data_i;
    if (beat_i.first) crc_data[96+:32] = '0;
    crc_start   = beat_i.first ? 32'hFFFF_FFFF : cur.crc;
    crc_count   = beat_i.last ? last_bytes : CountW'(BusBytes);
    crc_aligned = '0;
    for (int i = 0; i < BusBytes; i++) begin
      if (CountW'(i) < crc_count) crc_aligned[8*i+:8] = crc_data[8*i+:8];
    end
    crc_aligned = crc_aligned << (8 * (BusBytes - 32'(crc_count)));
  end

  for (genvar k = 0; k < BusBytes / 4; k++) begin : g_adv
    hd_crc32 #(
        .Bytes(4 * (k + 1))
    ) u_adv (
        .crc_i (crc_start),
        .data_i('0),
        .crc_o (crc_adv[k])
    );
  end

  hd_crc32 #(
      .Bytes(BusBytes)
  ) u_term (
      .crc_i (32'h0),
      .data_i(crc_aligned),
      .crc_o (crc_term)
  );

  always_comb begin
    crc_next = crc_term;
    for (int k = 0; k < BusBytes / 4; k++) begin
      if (32'(crc_count) == 4 * (k + 1)) crc_next = crc_adv[k] ^ crc_term;
    end
    hdr_counter = beat_data_i[32+:16];
    diff = hdr_counter - cur.ref_cnt;
    skip_now = cap({1'b0, cur.skip} + {1'b0, beat_i.tag.skip_add}, skip_limit_i);
    lim = {1'b0, stream_cfg_i[stream].window} + {1'b0, skip_now};

    next = cur;
    if (beat_i.first) begin
      next.open = 1'b1;
      next.beat = 10'd1;
      next.tag = beat_i.tag;
      next.hdr_crc = beat_data_i[96+:32];
      next.counter = hdr_counter;
      next.id_ok = (beat_data_i[31:0] == stream_cfg_i[stream].data_id);
      next.len_ok = (beat_data_i[48+:16] == beat_i.tag.exp_len);
      next.cnt_ok = !stream_cfg_i[stream].cnt_en || !cur.ref_valid ||
                    ((diff != '0) && (17'(diff) <= 17'(lim)));
      next.jump = stream_cfg_i[stream].cnt_en && cur.ref_valid && (17'(diff) > 17'(lim)) &&
                  (diff < 16'h8000);
      next.err = beat_i.err;
      next.unsure = 1'b0;
      next.skip = skip_now;
    end else begin
      next.beat = cur.beat + 10'd1;
      next.err  = cur.err || beat_i.err;
    end
    next.crc = crc_next;

    // object end, commit or forward jump
    crc_ok = (~crc_next == next.hdr_crc);
    checks_ok = !next.err && crc_ok && next.id_ok && next.len_ok;
    good = checks_ok && next.cnt_ok;
    if (beat_i.last) begin
      next.open = 1'b0;
      if (good || (checks_ok && next.jump)) begin
        next.ref_cnt = next.counter;
        next.ref_valid = 1'b1;
        next.skip = '0;
      end else begin
        next.skip = cap({1'b0, next.skip} + 9'd1, skip_limit_i);
      end
    end

    // a dropped descriptor read leaves the stream state alone
    if (drop) begin
      next.skip = cur.skip;
      next.ref_cnt = cur.ref_cnt;
      next.ref_valid = cur.ref_valid;
    end

    push = beat_valid_i && beat_i.last;
    pop  = verdict_valid_i && (pend_count_q != '0);
    head = pend_q[0];
  end

  // a resync lands in the checker pipeline at a time of its own, so objects
  // open or pending across one are not judged
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      track_q      <= '0;
      pend_q       <= '0;
      pend_count_q <= '0;
      slot_good_q  <= '0;
    end else if (clear_i) begin
      track_q      <= '0;
      pend_q       <= '0;
      pend_count_q <= '0;
      slot_good_q  <= '0;
    end else begin
      if (beat_valid_i) track_q[stream] <= next;
      for (int s = 0; s < NumStreams; s++) begin
        if (stream_resync_i[s]) begin
          track_q[s].ref_valid <= 1'b0;
          track_q[s].skip <= '0;
          track_q[s].unsure <= 1'b1;
        end
      end

      if (pop) begin
        for (int p = 0; p < PendDepth - 1; p++) pend_q[p] <= pend_q[p+1];
      end
      if (push) begin
        pend_q[pend_count_q-(PendIdxW+1)'(pop)] <= '{
            stream: stream,
            land: beat_i.tag.land,
            crc_ok: crc_ok,
            good: good,
            unsure: next.unsure || (stream_resync_i != '0)
        };
      end
      if (stream_resync_i != '0) begin
        for (int p = 0; p < PendDepth; p++) pend_q[p].unsure <= 1'b1;
      end
      pend_count_q <= pend_count_q + (PendIdxW + 1)'(push) - (PendIdxW + 1)'(pop);

      if (pop && is_slot_stream(verdict_i.stream) && (32'(verdict_i.land) < Cfg.NumSlots)) begin
        slot_good_q[verdict_i.land[$clog2(Cfg.NumSlots)-1:0]] <= head.good || head.unsure;
      end
    end
  end

  always_comb begin
    for (int s = 0; s < NumStreams; s++) begin
      open_o[s] = track_q[s].open;
      beat_index_o[s] = track_q[s].beat;
      open_tag_o[s] = track_q[s].tag;
    end
  end

  assign pending_o = pend_count_q;

  // checks
  logic verdict_ok;
  logic judged;
  logic [Cfg.NumSlots-1:0] slot_ok;

  assign verdict_ok = verdict_valid_i && (verdict_i.kind == E2eOk);
  assign judged = verdict_valid_i && !head.unsure;

  always_comb begin
    for (int s = 0; s < Cfg.NumSlots; s++) slot_ok[s] = slot_done_i[s] && (slot_kind_i[s] == E2eOk);
  end

`ifdef FORMAL
  logic init_q = 1'b1;

  always_ff @(posedge clk_i) init_q <= 1'b0;

  always_comb begin
    if (!init_q && rst_ni) begin
      if (verdict_valid_i) begin
        assert (pend_count_q != '0);
        assert ((verdict_i.stream == head.stream) && (verdict_i.land == head.land));
      end
      if (judged) begin
        assert (!verdict_ok || head.good);
        assert (verdict_ok || !head.good);
      end
      for (int s = 0; s < Cfg.NumSlots; s++) begin
        if (slot_ok[s]) assert (slot_good_q[s]);
      end
    end
  end
`endif

`ifndef SYNTHESIS
  a_verdict_expected :
  assert property (@(posedge clk_i) disable iff (!rst_ni || clear_i)
    verdict_valid_i |-> (pend_count_q != '0) && (verdict_i.stream == head.stream) &&
    (verdict_i.land == head.land));

  a_ok_only_if_good :
  assert property (@(posedge clk_i) disable iff (!rst_ni || clear_i)
    judged && (verdict_i.kind == E2eOk) |-> head.good);

  a_good_is_ok :
  assert property (@(posedge clk_i) disable iff (!rst_ni || clear_i)
    judged && head.good |-> verdict_i.kind == E2eOk);

  for (genvar s = 0; s < Cfg.NumSlots; s++) begin : g_slot
    a_slot_ok_only_if_good :
    assert property (@(posedge clk_i) disable iff (!rst_ni || clear_i)
      !slot_ok[s] ##1 slot_ok[s] |-> $past(
        verdict_ok
    ) && ($past(
        verdict_i.land
    ) == 2'(s)) && slot_good_q[s]);
  end
`endif

endmodule
