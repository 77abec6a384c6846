module hd_ram_1r1w #(
    parameter  int unsigned Words = 256,
    parameter  int unsigned Width = 64,
    localparam int unsigned AddrW = $clog2(Words)
) (
    input logic clk_i,
    input logic we_i,
    input logic [AddrW-1:0] waddr_i,
    input logic [Width-1:0] wdata_i,
    input logic re_i,
    input logic [AddrW-1:0] raddr_i,
    output logic [Width-1:0] rdata_o
);

  // read data is left undriven and made free by the proof script, because the pairing does not
  // depend on the factor values
  logic [Width-1:0] free_data;

  always_ff @(posedge clk_i) begin
    if (re_i) rdata_o <= free_data;
  end

endmodule
