module hd_fv_crc32 #(
    parameter int unsigned Bytes = 16,
    parameter int unsigned BusBytes = 16
) (
    input logic [31:0] state_i,
    input logic [Bytes*8-1:0] data_i
);

  localparam logic [31:0] Poly = 32'hEDB88320;

  // bit-serial crc-32 (ieee 802.3, reflected), byte 0 first
  function automatic logic [31:0] serial(logic [31:0] state, logic [Bytes*8-1:0] data);
    logic [31:0] result;
    result = state;
    for (int i = 0; i < Bytes * 8; i++) begin
      if (result[0] ^ data[i]) result = (result >> 1) ^ Poly;
      else result = result >> 1;
    end
    return result;
  endfunction

  logic [31:0] whole;
  logic [31:0] state_adv;
  logic [31:0] data_term;
  logic [BusBytes*8-1:0] aligned;

  hd_crc32 #(
      .Bytes(Bytes)
  ) u_whole (
      .crc_i (state_i),
      .data_i(data_i),
      .crc_o (whole)
  );

  // the pipeline split: state advanced over the byte count, data term over a
  // full beat with the valid bytes moved to the top
  hd_crc32 #(
      .Bytes(Bytes)
  ) u_state_adv (
      .crc_i (state_i),
      .data_i('0),
      .crc_o (state_adv)
  );

  assign aligned = {data_i, {(BusBytes - Bytes) * 8{1'b0}}};

  hd_crc32 #(
      .Bytes(BusBytes)
  ) u_data_term (
      .crc_i (32'h0),
      .data_i(aligned),
      .crc_o (data_term)
  );

  // one assertion per bit keeps each miter output a single parity, so a
  // mismatch gives a small bdd and a quick counterexample
  logic [31:0] reference;

  assign reference = serial(state_i, data_i);

  always_comb begin
    for (int j = 0; j < 32; j++) begin
      assert (whole[j] == reference[j]);
      assert ((state_adv[j] ^ data_term[j]) == reference[j]);
    end
  end

endmodule
