module hd_fv_e2e
  import hd_pkg::*;
#(
    parameter hd_cfg_t Cfg = HdCfgSmall,
    parameter bit CrcOnly = 1'b0,
    parameter int unsigned Length = 0,
    localparam int unsigned SlotIdxW = 2
) (
    input logic clk_i,
    input logic clear_i,
    input logic beat_valid_i,
    input hd_rd_beat_t beat_i,
    input logic [Cfg.AxiDataW-1:0] beat_data_i,
    input hd_stream_cfg_t [NumStreams-1:0] stream_cfg_i,
    input logic [NumStreams-1:0] stream_resync_i,
    input logic [7:0] skip_limit_i,
    input logic slot_claim_i,
    input logic [SlotIdxW-1:0] slot_claim_idx_i,
    input logic slot_release_i,
    input logic [SlotIdxW-1:0] slot_release_idx_i
);

  localparam int unsigned BusBytes = Cfg.AxiDataW / 8;
  localparam int unsigned NumTracked = 2;
  localparam logic [StreamW-1:0] TrackedStream[NumTracked] = '{StreamSnap0, StreamCodebook};

  localparam int unsigned CrcBeats = (ObjHeaderBytes + Length + BusBytes - 1) / BusBytes;

  // reset in the first cycle only
  logic init_q = 1'b1;
  logic [3:0] cycle_q = '0;
  logic rst_n;

  always_ff @(posedge clk_i) begin
    init_q  <= 1'b0;
    cycle_q <= (cycle_q != '1) ? cycle_q + 4'd1 : cycle_q;
  end

  assign rst_n = !init_q;

  // the crc tasks drive one object on constant control inputs, so that only
  // the data stays symbolic and equal terms fold together
  logic clear;
  logic [NumStreams-1:0] resync;
  logic beat_valid;
  hd_rd_beat_t beat;

  always_comb begin
    clear = clear_i;
    resync = stream_resync_i;
    beat_valid = beat_valid_i;
    beat = beat_i;
    if (CrcOnly) begin
      clear = 1'b0;
      resync = '0;
      beat_valid = (cycle_q != '0) && (32'(cycle_q) <= CrcBeats);
      beat = '0;
      beat.tag.stream = StreamSnap0;
      beat.tag.exp_len = 16'(Length);
      beat.first = (cycle_q == 4'd1);
      beat.last = (32'(cycle_q) == CrcBeats);
    end
  end

  logic verdict_valid;
  hd_verdict_t verdict;
  logic [Cfg.NumSlots-1:0] slot_free;
  logic [Cfg.NumSlots-1:0] slot_done;
  hd_e2e_kind_e [Cfg.NumSlots-1:0] slot_kind;

  hd_e2e #(
      .Cfg(Cfg)
  ) u_e2e (
      .clk_i             (clk_i),
      .rst_ni            (rst_n),
      .clear_i           (clear),
      .beat_valid_i      (beat_valid),
      .beat_i            (beat),
      .beat_data_i       (beat_data_i),
      .desc_drop_i       ('0),
      .stream_cfg_i      (stream_cfg_i),
      .stream_resync_i   (resync),
      .skip_limit_i      (skip_limit_i),
      .stream_sts_o      (),
      .land_valid_o      (),
      .land_o            (),
      .land_data_o       (),
      .verdict_valid_o   (verdict_valid),
      .verdict_o         (verdict),
      .slot_free_o       (slot_free),
      .slot_claim_i      (slot_claim_i),
      .slot_claim_idx_i  (slot_claim_idx_i),
      .slot_done_o       (slot_done),
      .slot_kind_o       (slot_kind),
      .slot_rd_en_i      (1'b0),
      .slot_rd_idx_i     ('0),
      .slot_rd_addr_i    ('0),
      .slot_rd_data_o    (),
      .slot_release_i    (slot_release_i),
      .slot_release_idx_i(slot_release_idx_i),
      .rec_valid_i       (1'b0),
      .rec_ready_o       (),
      .rec_cmd_i         ('0),
      .rec_hdr_i         ('0),
      .rec_payload_i     ('0),
      .wr_valid_o        (),
      .wr_ready_i        (1'b0),
      .wr_cmd_o          (),
      .wr_data_o         (),
      .fault_o           ()
  );

  localparam int unsigned PendDepth = 4;
  localparam int unsigned QuietCycles = 12;

  logic [NumStreams-1:0] open;
  logic [NumStreams-1:0][9:0] beat_index;
  hd_rd_tag_t [NumStreams-1:0] open_tag;
  logic [$clog2(PendDepth):0] pending;

  hd_fv_e2e_check #(
      .Cfg      (Cfg),
      .PendDepth(PendDepth)
  ) u_check (
      .clk_i          (clk_i),
      .rst_ni         (rst_n),
      .clear_i        (clear),
      .beat_valid_i   (beat_valid),
      .beat_i         (beat),
      .beat_data_i    (beat_data_i),
      .desc_drop_i    ('0),
      .stream_cfg_i   (stream_cfg_i),
      .stream_resync_i(resync),
      .skip_limit_i   (skip_limit_i),
      .verdict_valid_i(verdict_valid),
      .verdict_i      (verdict),
      .slot_done_i    (slot_done),
      .slot_kind_i    (slot_kind),
      .open_o         (open),
      .beat_index_o   (beat_index),
      .open_tag_o     (open_tag),
      .pending_o      (pending)
  );

  // settings hold still, resync and clear come only when the checker is idle
  hd_stream_cfg_t [NumStreams-1:0] stream_cfg_q;
  logic [7:0] skip_limit_q;
  logic [4:0] quiet_q;
  logic idle;

  always_ff @(posedge clk_i) begin
    stream_cfg_q <= stream_cfg_i;
    skip_limit_q <= skip_limit_i;
    quiet_q <= (init_q || beat_valid || (pending != '0)) ? 5'(QuietCycles) :
               (quiet_q != '0) ? quiet_q - 5'd1 : '0;
  end

  assign idle = (quiet_q == '0) && (pending == '0) && (open == '0);

  logic [StreamW-1:0] stream;
  logic [1:0] total_beats;

  assign stream = beat.tag.stream;
  assign total_beats = 2'((32'(ObjHeaderBytes) + 32'(beat.tag.exp_len) + BusBytes - 1) / BusBytes);

  // the crc result of each object as it leaves the last check stage, matched
  // to the checker queue by counting objects past that stage
  logic [$clog2(PendDepth):0] staged_q;
  logic stage_last;
  logic stage_crc_ok;
  logic model_crc_ok;

  assign stage_last   = u_e2e.u_check.s4_valid_q && u_e2e.u_check.s4_ctl_q.last;
  assign stage_crc_ok = u_e2e.u_check.s4_crc_ok_q;
  assign model_crc_ok = u_check.pend_q[staged_q[$clog2(PendDepth)-1:0]].crc_ok;

  always_ff @(posedge clk_i) begin
    if (init_q) staged_q <= '0;
    else
      staged_q <= staged_q + ($clog2(
          PendDepth
      ) + 1)'(stage_last) - ($clog2(
          PendDepth
      ) + 1)'(verdict_valid);
  end

  always_comb begin
    if (!init_q) begin
      assume (stream_cfg_i == stream_cfg_q);
      assume (skip_limit_i == skip_limit_q);
    end
    if (clear || (resync != '0)) assume (idle && !beat_valid);
    if (beat_valid) begin
      assume ((stream == TrackedStream[0]) || (stream == TrackedStream[1]));
      if (Length != 0)
        assume (beat.tag.exp_len == 16'(Length));
        else
          assume ((beat.tag.exp_len != '0) && (beat.tag.exp_len <= 16'(2 * BusBytes)) &&
                   (beat.tag.exp_len[1:0] == 2'b00));
      assume (beat.first == !open[stream]);
      if (!beat.first) assume (beat.tag == open_tag[stream]);
      assume (beat.last == (2'(beat.first ? 10'd0 : beat_index[stream]) == total_beats - 2'd1));
      if (stream == StreamSnap0) assume (32'(beat.tag.land) < Cfg.NumSlots);
      if (beat.first) assume (32'(pending) < PendDepth - 1);
    end
    if (slot_claim_i) begin
      assume (32'(slot_claim_idx_i) < Cfg.NumSlots);
      assume (slot_free[slot_claim_idx_i[0]]);
    end
    if (slot_release_i) begin
      assume (32'(slot_release_idx_i) < Cfg.NumSlots);
      assume (slot_done[slot_release_idx_i[0]]);
    end

    // the crc lemma is proven by the crc tasks on one object sent back to
    // back and assumed by the verdict tasks
    if (!CrcOnly && stage_last) begin
      assume (stage_crc_ok == model_crc_ok);
    end
  end

  always_comb begin
    if (CrcOnly && !init_q && stage_last) assert (stage_crc_ok == model_crc_ok);
  end

  always_comb begin
    if (!init_q) begin
      cover (verdict_valid && (verdict.kind == E2eOk) && (verdict.stream == StreamSnap0));
      cover (verdict_valid && (verdict.kind == E2eOk) && (verdict.stream == StreamCodebook) &&
             u_check.track_q[StreamCodebook].ref_valid);
    end
  end

endmodule
