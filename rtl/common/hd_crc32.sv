module hd_crc32 #(
    parameter int unsigned Bytes = 4
) (
    input  logic [       31:0] crc_i,
    input  logic [Bytes*8-1:0] data_i,
    output logic [       31:0] crc_o
);

  // reflected ieee 802.3 polynomial, byte 0 in bits 7:0 goes first
  localparam logic [31:0] Poly = 32'hEDB88320;
  localparam int unsigned InW = 32 + Bytes * 8;

  typedef logic [InW-1:0] mask_t;
  typedef mask_t [31:0] matrix_t;

  // The serial loop is unrolled into a constant matrix at elaboration, because synthesis builds
  // the loop itself as one long XOR chain instead of a tree.
  function automatic matrix_t crc_matrix();
    matrix_t state;
    mask_t   feedback;
    for (int unsigned j = 0; j < 32; j++) state[j] = mask_t'(1) << j;
    for (int unsigned i = 0; i < Bytes * 8; i++) begin
      feedback = state[0] ^ (mask_t'(1) << (32 + i));
      for (int unsigned j = 0; j < 31; j++) state[j] = state[j+1];
      state[31] = '0;
      for (int unsigned j = 0; j < 32; j++) if (Poly[j]) state[j] = state[j] ^ feedback;
    end
    return state;
  endfunction

  localparam matrix_t Matrix = crc_matrix();

  for (genvar j = 0; j < 32; j++) begin : g_bit
    assign crc_o[j] = ^(Matrix[j] &{data_i, crc_i});
  end

`ifndef SYNTHESIS
  // The block has no clock, so the matrix is checked once at start. Data equal to the register
  // must clear the bits it covers, and four bytes of ones fed last into a zero register must
  // leave the CRC-32 residue.
  localparam logic [31:0] Residue = 32'hDEBB20E3;

  initial begin
    for (int unsigned j = 0; j < 32; j++) begin
      for (int unsigned k = 0; k < 32 && k < Bytes * 8; k++) begin
        assert (Matrix[j][k] == Matrix[j][32+k])
        else $fatal(1, "crc matrix pairs data and register bits wrongly");
      end
      if (Bytes >= 4) begin
        assert (^Matrix[j][InW-1-:32] == Residue[j])
        else $fatal(1, "crc matrix misses the crc-32 residue");
      end
    end
  end
`endif

endmodule
