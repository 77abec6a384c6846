module hd_e2e
  import hd_pkg::*;
#(
    parameter hd_cfg_t Cfg = HdCfgLarge,
    localparam int unsigned SlotIdxW = 2,
    localparam int unsigned SlotWords = Cfg.SlotSamples * 32 / Cfg.AxiDataW,
    localparam int unsigned SlotAddrW = $clog2(SlotWords)
) (
    input logic clk_i,
    input logic rst_ni,
    input logic clear_i,

    // read beats
    input logic beat_valid_i,
    input hd_rd_beat_t beat_i,
    input logic [Cfg.AxiDataW-1:0] beat_data_i,
    input logic [NumRings-1:0][NumDescBuffers-1:0] desc_drop_i,

    // stream settings and status
    input hd_stream_cfg_t [NumStreams-1:0] stream_cfg_i,
    input logic [NumStreams-1:0] stream_resync_i,
    input logic [SkipW-1:0] skip_limit_i,
    output hd_stream_sts_t [NumStreams-1:0] stream_sts_o,

    // landing writes and verdicts
    output logic land_valid_o,
    output hd_land_t land_o,
    output logic [Cfg.AxiDataW-1:0] land_data_o,
    output logic verdict_valid_o,
    output hd_verdict_t verdict_o,

    // staging slots
    output logic [Cfg.NumSlots-1:0] slot_free_o,
    input logic slot_claim_i,
    input logic [SlotIdxW-1:0] slot_claim_idx_i,
    output logic [Cfg.NumSlots-1:0] slot_done_o,
    output hd_e2e_kind_e [Cfg.NumSlots-1:0] slot_kind_o,
    input logic slot_rd_en_i,
    input logic [SlotIdxW-1:0] slot_rd_idx_i,
    input logic [SlotAddrW-1:0] slot_rd_addr_i,
    output logic [Cfg.AxiDataW-1:0] slot_rd_data_o,
    input logic slot_release_i,
    input logic [SlotIdxW-1:0] slot_release_idx_i,

    // records
    input logic rec_valid_i,
    output logic rec_ready_o,
    input hd_wr_cmd_t rec_cmd_i,
    input hd_obj_hdr_t rec_hdr_i,
    input hd_rec_payload_t rec_payload_i,
    input hd_weights_t rec_weights_i,
    output logic wr_valid_o,
    input logic wr_ready_i,
    output hd_wr_cmd_t wr_cmd_o,
    output logic [RecordBytes*8-1:0] wr_data_o,
    output logic wr_ext_valid_o,
    output logic [Cfg.AxiDataW-1:0] wr_ext_data_o,
    output logic wr_ext_last_o,

    output hd_e2e_fault_t fault_o,
    output logic idle_o
);

  logic word_valid;
  hd_land_t word;
  logic [Cfg.AxiDataW-1:0] word_data;
  logic check_verdict_valid;
  hd_verdict_t check_verdict;
  logic word_to_slot;
  logic verdict_to_slot;

  function automatic logic is_slot_stream(logic [StreamW-1:0] stream);
    return (stream >= StreamSnap0 && stream < StreamCodebook) || stream == StreamSelfTest;
  endfunction

  hd_e2e_check #(
      .Cfg(Cfg)
  ) u_check (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .clear_i        (clear_i),
      .beat_valid_i   (beat_valid_i),
      .beat_i         (beat_i),
      .beat_data_i    (beat_data_i),
      .desc_drop_i    (desc_drop_i),
      .stream_cfg_i   (stream_cfg_i),
      .stream_resync_i(stream_resync_i),
      .skip_limit_i   (skip_limit_i),
      .stream_sts_o   (stream_sts_o),
      .word_valid_o   (word_valid),
      .word_o         (word),
      .word_data_o    (word_data),
      .verdict_valid_o(check_verdict_valid),
      .verdict_o      (check_verdict),
      .fault_o        (fault_o),
      .idle_o         (idle_o)
  );

  // snapshot and self-test payloads go to the staging slots
  assign word_to_slot = word_valid && is_slot_stream(word.stream);
  assign verdict_to_slot = check_verdict_valid && is_slot_stream(check_verdict.stream);

  assign land_valid_o = word_valid && !is_slot_stream(word.stream);
  assign land_o = word;
  assign land_data_o = word_data;
  assign verdict_valid_o = check_verdict_valid;
  assign verdict_o = check_verdict;

  hd_e2e_slots #(
      .Cfg(Cfg)
  ) u_slots (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .clear_i           (clear_i),
      .wr_valid_i        (word_to_slot && (word.addr < $bits(word.addr)'(SlotWords))),
      .wr_idx_i          (word.land),
      .wr_addr_i         (word.addr[SlotAddrW-1:0]),
      .wr_data_i         (word_data),
      .verdict_valid_i   (verdict_to_slot),
      .verdict_idx_i     (check_verdict.land),
      .verdict_kind_i    (check_verdict.kind),
      .slot_free_o       (slot_free_o),
      .slot_claim_i      (slot_claim_i),
      .slot_claim_idx_i  (slot_claim_idx_i),
      .slot_done_o       (slot_done_o),
      .slot_kind_o       (slot_kind_o),
      .slot_rd_en_i      (slot_rd_en_i),
      .slot_rd_idx_i     (slot_rd_idx_i),
      .slot_rd_addr_i    (slot_rd_addr_i),
      .slot_rd_data_o    (slot_rd_data_o),
      .slot_release_i    (slot_release_i),
      .slot_release_idx_i(slot_release_idx_i)
  );

  hd_e2e_rec #(
      .Cfg(Cfg)
  ) u_rec (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .clear_i       (clear_i),
      .rec_valid_i   (rec_valid_i),
      .rec_ready_o   (rec_ready_o),
      .rec_cmd_i     (rec_cmd_i),
      .rec_hdr_i     (rec_hdr_i),
      .rec_payload_i (rec_payload_i),
      .rec_weights_i (rec_weights_i),
      .wr_valid_o    (wr_valid_o),
      .wr_ready_i    (wr_ready_i),
      .wr_cmd_o      (wr_cmd_o),
      .wr_data_o     (wr_data_o),
      .wr_ext_valid_o(wr_ext_valid_o),
      .wr_ext_data_o (wr_ext_data_o),
      .wr_ext_last_o (wr_ext_last_o)
  );

`ifndef SYNTHESIS
  a_slot_word_in_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) word_to_slot |-> word.addr < $bits(
      word.addr
  )'(SlotWords));
`endif

endmodule
