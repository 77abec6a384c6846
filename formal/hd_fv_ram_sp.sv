module hd_ram_sp #(
    parameter  int unsigned Words = 256,
    parameter  int unsigned Width = 64,
    localparam int unsigned AddrW = $clog2(Words)
) (
    input logic clk_i,
    input logic en_i,
    input logic we_i,
    input logic [AddrW-1:0] addr_i,
    input logic [Width-1:0] wdata_i,
    output logic [Width-1:0] rdata_o
);

  // read data is left undriven and made free by the proof script, because no
  // property here depends on stored values and the macros have no model
  logic [Width-1:0] free_data;

  always_ff @(posedge clk_i) begin
    if (en_i && !we_i) rdata_o <= free_data;
  end

endmodule
