module hd_secded_enc #(
    localparam int unsigned DataW  = 32,
    localparam int unsigned CheckW = 7
) (
    input  logic [ DataW-1:0] data_i,
    output logic [CheckW-1:0] check_o
);

  // Hsiao (39,32) rows. Every data column has weight three and the rows carry
  // 13 or 14 ones, so each check bit is an XOR of at most 14 data bits.
  localparam logic [CheckW-1:0][DataW-1:0] RowMask = {
    32'hfa691888, 32'hd5549644, 32'hacb24d22, 32'h638e2311, 32'h1f81e0f0, 32'h007fe00f, 32'h00001fff
  };

  for (genvar i = 0; i < CheckW; i++) begin : g_check
    assign check_o[i] = ^(data_i & RowMask[i]);
  end

endmodule
