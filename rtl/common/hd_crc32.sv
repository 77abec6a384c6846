module hd_crc32 #(
    parameter int unsigned Bytes = 4
) (
    input  logic [       31:0] crc_i,
    input  logic [Bytes*8-1:0] data_i,
    output logic [       31:0] crc_o
);

  // reflected ieee 802.3 polynomial, byte 0 in bits 7:0 goes first
  localparam logic [31:0] Poly = 32'hEDB88320;

  always_comb begin
    logic [31:0] state;
    logic feedback;
    state = crc_i;
    for (int unsigned i = 0; i < Bytes * 8; i++) begin
      feedback = state[0] ^ data_i[i];
      state = state >> 1;
      if (feedback) state = state ^ Poly;
    end
    crc_o = state;
  end

endmodule
