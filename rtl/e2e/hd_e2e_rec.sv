module hd_e2e_rec
  import hd_pkg::*;
#(
    parameter hd_cfg_t Cfg = HdCfgLarge
) (
    input logic clk_i,
    input logic rst_ni,
    input logic clear_i,

    input logic rec_valid_i,
    output logic rec_ready_o,
    input hd_wr_cmd_t rec_cmd_i,
    input hd_obj_hdr_t rec_hdr_i,
    input hd_rec_payload_t rec_payload_i,
    // verilator lint_off UNUSEDSIGNAL
    // a build below the largest N and K leaves entries unread
    input hd_weights_t rec_weights_i,
    // verilator lint_on UNUSEDSIGNAL

    output logic wr_valid_o,
    input logic wr_ready_i,
    output hd_wr_cmd_t wr_cmd_o,
    output logic [RecordBytes*8-1:0] wr_data_o,

    // beats of a long record after its first 64 bytes
    output logic wr_ext_valid_o,
    output logic [Cfg.AxiDataW-1:0] wr_ext_data_o,
    output logic wr_ext_last_o
);

  localparam int unsigned RecordW = RecordBytes * 8;
  localparam int unsigned HalfBytes = RecordBytes / 2;
  localparam int unsigned HalfW = RecordW / 2;
  localparam int unsigned CrcLsb = $bits(hd_obj_hdr_t) - CrcW;
  localparam logic [CrcW-1:0] CrcInit = '1;

  // long record layout
  localparam int unsigned DataW = Cfg.AxiDataW;
  localparam int unsigned BusBytes = DataW / 8;
  localparam int unsigned WordW = $bits(hd_cplx16_t);
  localparam int unsigned AngleWords = 1 + Cfg.NumCh;
  localparam int unsigned LongBytes = weights_rec_bytes(Cfg.NumAngles, Cfg.NumCh);
  localparam int unsigned LongBeats = (LongBytes + BusBytes - 1) / BusBytes;
  localparam int unsigned ShortBeats = RecordBytes / BusBytes;
  localparam int unsigned ExtBeats = LongBeats - ShortBeats;
  localparam int unsigned LastBytes = LongBytes - (LongBeats - 1) * BusBytes;
  localparam int unsigned PadW = (BusBytes - LastBytes) * 8;
  localparam int unsigned WeightsW = (LongBytes - RecordBytes) * 8;
  localparam int unsigned BeatW = $clog2(LongBeats);
  localparam logic [ObjLenW-1:0] LongLength = ObjLenW'(LongBytes - ObjHeaderBytes);

  typedef enum logic [2:0] {
    LongIdle,
    LongCrc,
    LongFinish,
    LongSend,
    LongHand,
    LongExt
  } long_state_e;

  function automatic logic [WeightsW-1:0] weight_words(hd_weights_t weights);
    logic [WeightsW-1:0] words;
    words = '0;
    for (int unsigned k = 0; k < Cfg.NumAngles; k++) begin
      words[k*AngleWords*WordW+:WordW] = WordW'(weights.exponent[k]);
      for (int unsigned n = 0; n < Cfg.NumCh; n++) begin
        words[(k*AngleWords+1+n)*WordW+:WordW] = weights.weight[k][n];
      end
    end
    if (weights.status != WeightsOk) words = '0;
    return words;
  endfunction

  logic s1_valid_q;
  hd_wr_cmd_t s1_cmd_q;
  logic [RecordW-1:0] s1_data_q;
  logic [CrcW-1:0] s1_low_q;
  logic [CrcW-1:0] s1_high_q;
  logic s1_move;
  logic out_move;
  logic short_ready;

  hd_obj_hdr_t header;
  logic [RecordW-1:0] record;
  logic [CrcW-1:0] low_state;
  logic [CrcW-1:0] high_term;
  logic [CrcW-1:0] low_adv;

  // long record state
  long_state_e long_q;
  logic [BeatW-1:0] long_beat_q;
  logic long_start;
  logic long_load;
  logic long_done;
  logic [LongBeats-1:0][DataW-1:0] long_record;
  logic [(1 << BeatW)-1:0][DataW-1:0] long_words;
  logic beat_load;
  logic [BeatW-1:0] beat_idx;
  logic [DataW-1:0] beat_q;
  logic beat_crc_q;
  logic beat_first_q;
  logic beat_last_q;
  logic ext_valid_q;
  logic ext_last_q;
  logic [DataW-1:0] term_data;
  logic [CrcW-1:0] term;
  logic term_valid_q;
  logic term_first_q;
  logic term_last_q;
  logic [CrcW-1:0] term_q;
  logic [CrcW-1:0] long_sel;
  logic [CrcW-1:0] long_adv;
  logic [CrcW-1:0] long_adv_last;
  logic [CrcW-1:0] long_state_q;
  logic [CrcW-1:0] long_crc_q;
  logic long_crc_valid_q;

  assign out_move = !wr_valid_o || wr_ready_i;
  assign s1_move = s1_valid_q && out_move;
  assign short_ready = !s1_valid_q || out_move;

  // a long record is taken from the input at its last beat, which it holds until then
  assign rec_ready_o = long_done || (short_ready && (long_q == LongIdle) && !rec_cmd_i.weights);

  // record with the crc field zero
  always_comb begin
    header = rec_hdr_i;
    header.crc = '0;
    if (rec_cmd_i.weights) header.length = LongLength;
    record = {rec_payload_i, header};
  end

  // first half from the initial value, second half as a zero-start term
  hd_crc32 #(
      .Bytes(HalfBytes)
  ) u_low (
      .crc_i (CrcInit),
      .data_i(record[HalfW-1:0]),
      .crc_o (low_state)
  );

  hd_crc32 #(
      .Bytes(HalfBytes)
  ) u_high (
      .crc_i ('0),
      .data_i(record[RecordW-1:HalfW]),
      .crc_o (high_term)
  );

  hd_crc32 #(
      .Bytes(HalfBytes)
  ) u_adv (
      .crc_i (s1_low_q),
      .data_i('0),
      .crc_o (low_adv)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_valid_q <= 1'b0;
      wr_valid_o <= 1'b0;
    end else if (clear_i) begin
      s1_valid_q <= 1'b0;
      wr_valid_o <= 1'b0;
    end else begin
      if (short_ready) s1_valid_q <= rec_valid_i && rec_ready_o && !rec_cmd_i.weights;
      if (long_load) wr_valid_o <= 1'b1;
      else if (out_move) wr_valid_o <= s1_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (rec_valid_i && rec_ready_o && !rec_cmd_i.weights) begin
      s1_cmd_q  <= rec_cmd_i;
      s1_data_q <= record;
      s1_low_q  <= low_state;
      s1_high_q <= high_term;
    end
    if (long_load) begin
      wr_cmd_o <= rec_cmd_i;
      wr_data_o <= record;
      wr_data_o[CrcLsb+:CrcW] <= long_crc_q;
    end else if (s1_move) begin
      wr_cmd_o <= s1_cmd_q;
      wr_data_o <= s1_data_q;
      wr_data_o[CrcLsb+:CrcW] <= ~(low_adv ^ s1_high_q);
    end
  end

  // The long record is read a bus beat a cycle for its CRC. Its first 64 bytes then go out like
  // a short record, and its other beats follow their handshake.
  assign long_record = (LongBeats * DataW)'({weight_words(rec_weights_i), record});
  // the beat index reaches a whole power of two, so the words past the record read zero
  assign long_words = ((1 << BeatW) * DataW)'(long_record);

  assign long_start  = (long_q == LongIdle) && rec_valid_i && rec_cmd_i.weights;
  assign long_load   = (long_q == LongSend) && !s1_valid_q && out_move;
  assign long_done   = (long_q == LongExt) && (long_beat_q == BeatW'(ExtBeats - 1));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      long_q <= LongIdle;
      long_beat_q <= '0;
    end else if (clear_i) begin
      long_q <= LongIdle;
      long_beat_q <= '0;
    end else begin
      unique case (long_q)
        LongIdle: begin
          long_beat_q <= '0;
          if (long_start) long_q <= LongCrc;
        end
        LongCrc: begin
          long_beat_q <= long_beat_q + 1'b1;
          if (long_beat_q == BeatW'(LongBeats - 1)) long_q <= LongFinish;
        end
        LongFinish: if (long_crc_valid_q) long_q <= LongSend;
        LongSend: if (long_load) long_q <= LongHand;
        LongHand: begin
          long_beat_q <= '0;
          if (wr_valid_o && wr_ready_i) long_q <= LongExt;
        end
        LongExt: begin
          long_beat_q <= long_beat_q + 1'b1;
          if (long_done) long_q <= LongIdle;
        end
        default: long_q <= LongIdle;
      endcase
    end
  end

  // one beat register serves the CRC and the beats sent after the handshake
  always_comb begin
    beat_load = 1'b0;
    beat_idx  = long_beat_q;
    unique case (long_q)
      LongCrc: beat_load = 1'b1;
      LongHand: begin
        beat_load = wr_valid_o && wr_ready_i;
        beat_idx  = BeatW'(ShortBeats);
      end
      LongExt: begin
        beat_load = !long_done;
        beat_idx  = BeatW'(ShortBeats + 1) + long_beat_q;
      end
      default: ;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beat_crc_q   <= 1'b0;
      beat_first_q <= 1'b0;
      beat_last_q  <= 1'b0;
      ext_valid_q  <= 1'b0;
      ext_last_q   <= 1'b0;
    end else if (clear_i) begin
      beat_crc_q   <= 1'b0;
      beat_first_q <= 1'b0;
      beat_last_q  <= 1'b0;
      ext_valid_q  <= 1'b0;
      ext_last_q   <= 1'b0;
    end else begin
      beat_crc_q   <= long_q == LongCrc;
      beat_first_q <= long_beat_q == '0;
      beat_last_q  <= long_beat_q == BeatW'(LongBeats - 1);
      ext_valid_q  <= beat_load && (long_q != LongCrc);
      ext_last_q   <= beat_idx == BeatW'(LongBeats - 1);
    end
  end

  always_ff @(posedge clk_i) begin
    if (beat_load) beat_q <= long_words[beat_idx];
  end

  // the valid bytes of the last beat move to the top, because leading zero bytes leave a zero
  // crc register unchanged
  assign term_data = beat_last_q ? (beat_q << PadW) : beat_q;

  hd_crc32 #(
      .Bytes(BusBytes)
  ) u_long_term (
      .crc_i ('0),
      .data_i(term_data),
      .crc_o (term)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      term_valid_q <= 1'b0;
      term_first_q <= 1'b0;
      term_last_q <= 1'b0;
      term_q <= '0;
    end else if (clear_i) begin
      term_valid_q <= 1'b0;
      term_first_q <= 1'b0;
      term_last_q  <= 1'b0;
    end else begin
      term_valid_q <= beat_crc_q;
      term_first_q <= beat_first_q;
      term_last_q  <= beat_last_q;
      if (beat_crc_q) term_q <= term;
    end
  end

  assign long_sel = term_first_q ? CrcInit : long_state_q;

  hd_crc32 #(
      .Bytes(BusBytes)
  ) u_long_adv (
      .crc_i (long_sel),
      .data_i('0),
      .crc_o (long_adv)
  );

  hd_crc32 #(
      .Bytes(LastBytes)
  ) u_long_adv_last (
      .crc_i (long_sel),
      .data_i('0),
      .crc_o (long_adv_last)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      long_state_q <= CrcInit;
      long_crc_q <= '0;
      long_crc_valid_q <= 1'b0;
    end else if (clear_i) begin
      long_state_q <= CrcInit;
      long_crc_valid_q <= 1'b0;
    end else begin
      if (term_valid_q && !term_last_q) long_state_q <= long_adv ^ term_q;
      if (term_valid_q && term_last_q) long_crc_q <= ~(long_adv_last ^ term_q);
      if (term_valid_q && term_last_q) long_crc_valid_q <= 1'b1;
      else if (long_load) long_crc_valid_q <= 1'b0;
    end
  end

  assign wr_ext_valid_o = ext_valid_q;
  assign wr_ext_data_o  = beat_q;
  assign wr_ext_last_o  = ext_last_q;

`ifndef SYNTHESIS
  a_wr_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni || clear_i)
    !clear_i && wr_valid_o && !wr_ready_i |=> wr_valid_o && $stable(
      wr_data_o
  ) && $stable(
      wr_cmd_o
  ));

  // the long record is read from the input over many cycles
  a_long_input_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni || clear_i)
    (long_q != LongIdle) |-> rec_valid_i && rec_cmd_i.weights && $stable(
      rec_hdr_i
  ) && $stable(
      rec_payload_i
  ) && $stable(
      rec_weights_i
  ));

  a_long_beats_fit :
  assert property (@(posedge clk_i) 1'b1 |-> (ExtBeats >= 2) && (LongBeats <= AxiMaxBurstBeats));

  a_ext_after_handshake :
  assert property (@(posedge clk_i) disable iff (!rst_ni || clear_i)
    wr_ext_valid_o |-> !wr_valid_o);

  a_ext_beats_back_to_back :
  assert property (@(posedge clk_i) disable iff (!rst_ni || clear_i)
    wr_ext_valid_o && !wr_ext_last_o |=> wr_ext_valid_o);

  a_one_record_path :
  assert property (@(posedge clk_i) disable iff (!rst_ni || clear_i)
    (long_q != LongIdle) |-> !s1_valid_q || (long_q == LongCrc) || (long_q == LongFinish) ||
        (long_q == LongSend));
`endif

endmodule
