module hd_e2e_rec
  import hd_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic clear_i,

    input logic rec_valid_i,
    output logic rec_ready_o,
    input hd_wr_cmd_t rec_cmd_i,
    input hd_obj_hdr_t rec_hdr_i,
    input hd_rec_payload_t rec_payload_i,

    output logic wr_valid_o,
    input logic wr_ready_i,
    output hd_wr_cmd_t wr_cmd_o,
    output logic [RecordBytes*8-1:0] wr_data_o
);

  localparam int unsigned RecordW = RecordBytes * 8;
  localparam int unsigned HalfBytes = RecordBytes / 2;
  localparam int unsigned HalfW = RecordW / 2;
  localparam int unsigned CrcLsb = $bits(hd_obj_hdr_t) - 32;

  logic s1_valid_q;
  hd_wr_cmd_t s1_cmd_q;
  logic [RecordW-1:0] s1_data_q;
  logic [31:0] s1_low_q;
  logic [31:0] s1_high_q;
  logic s1_move;
  logic out_move;

  hd_obj_hdr_t header;
  logic [RecordW-1:0] record;
  logic [31:0] low_state;
  logic [31:0] high_term;
  logic [31:0] low_adv;

  assign out_move = !wr_valid_o || wr_ready_i;
  assign s1_move = s1_valid_q && out_move;
  assign rec_ready_o = !s1_valid_q || out_move;

  // record with the crc field zero
  always_comb begin
    header = rec_hdr_i;
    header.crc = '0;
    record = {rec_payload_i, header};
  end

  // first half from the initial value, second half as a zero-start term
  hd_crc32 #(
      .Bytes(HalfBytes)
  ) u_low (
      .crc_i (32'hFFFF_FFFF),
      .data_i(record[HalfW-1:0]),
      .crc_o (low_state)
  );

  hd_crc32 #(
      .Bytes(HalfBytes)
  ) u_high (
      .crc_i (32'h0),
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
      if (rec_ready_o) s1_valid_q <= rec_valid_i;
      if (out_move) wr_valid_o <= s1_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (rec_valid_i && rec_ready_o) begin
      s1_cmd_q  <= rec_cmd_i;
      s1_data_q <= record;
      s1_low_q  <= low_state;
      s1_high_q <= high_term;
    end
    if (s1_move) begin
      wr_cmd_o <= s1_cmd_q;
      wr_data_o <= s1_data_q;
      wr_data_o[CrcLsb+:32] <= ~(low_adv ^ s1_high_q);
    end
  end

`ifndef SYNTHESIS
  a_wr_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni || clear_i)
    !clear_i && wr_valid_o && !wr_ready_i |=> wr_valid_o && $stable(
      wr_data_o
  ) && $stable(
      wr_cmd_o
  ));
`endif

endmodule
