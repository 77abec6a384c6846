module hd_gate_ram #(
    parameter  int unsigned Words = 256,
    parameter  int unsigned Width = 32,
    localparam int unsigned AddrW = $clog2(Words)
) (
    input  logic             clk,
    input  logic             ce_in,
    input  logic             we_in,
    input  logic [AddrW-1:0] addr_in,
    input  logic [Width-1:0] wd_in,
    output logic [Width-1:0] rd_out
);

  logic [Width-1:0] mem[Words];

  // The inputs are taken at their sampled values, because the cell flops that drive them change
  // in the same step as the clock edge.
  always @(posedge clk) begin
    logic enable;
    logic write;
    logic [AddrW-1:0] addr;
    logic [Width-1:0] data;
    enable = $sampled(ce_in);
    write  = $sampled(we_in);
    addr   = $sampled(addr_in);
    data   = $sampled(wd_in);

    // a write to an unknown word can hit any of them
    if ((enable !== 1'b0) && (write !== 1'b0)) begin
      if ($isunknown(addr)) begin
        for (int w = 0; w < Words; w++) mem[w] <= 'x;
      end else begin
        mem[addr] <= ((enable === 1'b1) && (write === 1'b1)) ? data : 'x;
      end
    end

    // the macro holds no read data, so it is X after every cycle without a read
    if ((enable === 1'b1) && (write === 1'b0) && !$isunknown(addr)) begin
      rd_out <= mem[addr];
    end else begin
      rd_out <= 'x;
    end
  end

endmodule
