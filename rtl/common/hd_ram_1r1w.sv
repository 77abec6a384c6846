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

`ifndef SYNTHESIS
  // Behavioral model, one cycle read latency, read before write on a collision. The testbench
  // backdoor writes the array too, so the model is a plain always block rather than always_ff.
  logic [Width-1:0] mem_q[Words];

  always @(posedge clk_i) begin
    if (we_i) begin
      mem_q[waddr_i] <= wdata_i;
    end
    if (re_i) begin
      rdata_o <= mem_q[raddr_i];
    end
  end

  // testbench backdoor, indexed by plain integers from the testbench
  // verilator lint_off UNUSEDSIGNAL
  function automatic void flip_bit(int unsigned addr, int unsigned bit_index);
    mem_q[addr][bit_index] = ~mem_q[addr][bit_index];
  endfunction

  function automatic logic [Width-1:0] peek(int unsigned addr);
    return mem_q[addr];
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  a_waddr_range :
  assert property (@(posedge clk_i) we_i |-> 32'(waddr_i) < Words);

  a_raddr_range :
  assert property (@(posedge clk_i) re_i |-> 32'(raddr_i) < Words);

`else
  localparam int unsigned FlopMaxBits = 4096;
  localparam int unsigned Bits = Words * Width;

  if (Bits <= FlopMaxBits) begin : g_flops
    // a whole power of two of words, so that no read passes the end of the array
    logic [Width-1:0] mem_q[1 << AddrW];

    always_ff @(posedge clk_i) begin
      if (we_i) begin
        mem_q[waddr_i] <= wdata_i;
      end
      if (re_i) begin
        rdata_o <= mem_q[raddr_i];
      end
    end

  end else begin : g_macro
    // tiles of 128 x 64 register files, write mask held at all ones
    localparam int unsigned MacroAddrW = 7;
    localparam int unsigned MacroWords = 128;
    localparam int unsigned MacroW = 64;
    localparam int unsigned Rows = (Words + MacroWords - 1) / MacroWords;
    localparam int unsigned Cols = (Width + MacroW - 1) / MacroW;
    localparam int unsigned RowW = (Rows > 1) ? $clog2(Rows) : 1;
    localparam int unsigned RowSlots = 1 << RowW;

    logic [Cols*MacroW-1:0] wdata_pad;
    logic [RowSlots-1:0][Cols*MacroW-1:0] rdata_pad;
    logic [MacroAddrW-1:0] macro_waddr;
    logic [MacroAddrW-1:0] macro_raddr;
    logic [RowW-1:0] wr_row;
    logic [RowW-1:0] rd_row;
    logic [RowW-1:0] rd_row_q;

    assign wdata_pad = (Cols * MacroW)'(wdata_i);
    assign macro_waddr = MacroAddrW'(waddr_i);
    assign macro_raddr = MacroAddrW'(raddr_i);
    assign rdata_o = rdata_pad[rd_row_q][Width-1:0];

    if (Rows > 1) begin : g_row_sel
      assign wr_row = waddr_i[AddrW-1:MacroAddrW];
      assign rd_row = raddr_i[AddrW-1:MacroAddrW];
    end else begin : g_row_one
      assign wr_row = '0;
      assign rd_row = '0;
    end

    // read row select, data path only
    always_ff @(posedge clk_i) begin
      if (re_i) begin
        rd_row_q <= rd_row;
      end
    end

    // the read select spans a power of two, and rows without macros read zero
    for (genvar r = Rows; r < RowSlots; r++) begin : g_row_none
      assign rdata_pad[r] = '0;
    end

    for (genvar r = 0; r < Rows; r++) begin : g_row
      for (genvar col = 0; col < Cols; col++) begin : g_col
        fakeregfile_128x64 u_macro (
            .wclk     (clk_i),
            .wen_in   (we_i && (wr_row == RowW'(r))),
            .waddr_in (macro_waddr),
            .wdata_in (wdata_pad[col*MacroW+:MacroW]),
            .wmask_in ({MacroW{1'b1}}),
            .rclk     (clk_i),
            .ren_in   (re_i && (rd_row == RowW'(r))),
            .raddr_in (macro_raddr),
            .rdata_out(rdata_pad[r][col*MacroW+:MacroW])
        );
      end
    end
  end
`endif

`ifndef SYNTHESIS
  // The model reads before it writes, which the macros need not do, so no read may meet a write
  // of its own word.
  a_no_collision :
  assert property (@(posedge clk_i) we_i && re_i |-> waddr_i != raddr_i);
`endif

endmodule
