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

`ifndef SYNTHESIS
  // Behavioral model, one cycle read latency. The testbench backdoor writes the array too, so
  // the model is a plain always block rather than always_ff.
  logic [Width-1:0] mem_q[Words];

  always @(posedge clk_i) begin
    if (en_i) begin
      if (we_i) begin
        mem_q[addr_i] <= wdata_i;
      end else begin
        rdata_o <= mem_q[addr_i];
      end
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

  a_addr_range :
  assert property (@(posedge clk_i) en_i |-> 32'(addr_i) < Words);

`else
  localparam int unsigned FlopMaxBits = 4096;
  localparam int unsigned Bits = Words * Width;

  if (Bits <= FlopMaxBits) begin : g_flops
    logic [Width-1:0] mem_q[Words];

    always_ff @(posedge clk_i) begin
      if (en_i) begin
        if (we_i) begin
          mem_q[addr_i] <= wdata_i;
        end else begin
          rdata_o <= mem_q[addr_i];
        end
      end
    end

  end else if (Words <= 128) begin : g_macro_128
    // columns of 128 x 64 macros, unused words and bits left open
    localparam int unsigned MacroAddrW = 7;
    localparam int unsigned MacroW = 64;
    localparam int unsigned Cols = (Width + MacroW - 1) / MacroW;

    logic [Cols*MacroW-1:0] wdata_pad;
    logic [Cols*MacroW-1:0] rdata_pad;
    logic [ MacroAddrW-1:0] macro_addr;

    assign wdata_pad = (Cols * MacroW)'(wdata_i);
    assign macro_addr = MacroAddrW'(addr_i);
    assign rdata_o = rdata_pad[Width-1:0];

    for (genvar col = 0; col < Cols; col++) begin : g_col
      fakeram7_128x64 u_macro (
          .clk    (clk_i),
          .ce_in  (en_i),
          .we_in  (we_i),
          .addr_in(macro_addr),
          .wd_in  (wdata_pad[col*MacroW+:MacroW]),
          .rd_out (rdata_pad[col*MacroW+:MacroW])
      );
    end

  end else begin : g_macro_256
    // rows of 256 words, each row a set of 256, 128, 64 and 32 bit wide slices
    localparam int unsigned MacroAddrW = 8;
    localparam int unsigned MacroWords = 256;
    localparam int unsigned Rows = (Words + MacroWords - 1) / MacroWords;
    localparam int unsigned RowW = (Rows > 1) ? $clog2(Rows) : 1;
    localparam int unsigned RowSlots = 1 << RowW;
    localparam int unsigned Num256 = Width / 256;
    localparam int unsigned Num128 = (Width % 256) / 128;
    localparam int unsigned Rest = Width % 128;
    localparam int unsigned Num64 = (Rest + 31) / 64;
    localparam int unsigned Num32 = (Rest > Num64 * 64) ? 1 : 0;
    localparam int unsigned Base128 = Num256 * 256;
    localparam int unsigned Base64 = Base128 + Num128 * 128;
    localparam int unsigned Base32 = Base64 + Num64 * 64;
    localparam int unsigned PadW = Base32 + Num32 * 32;

    logic [PadW-1:0] wdata_pad;
    logic [RowSlots-1:0][PadW-1:0] rdata_pad;
    logic [MacroAddrW-1:0] macro_addr;
    logic [RowW-1:0] row;
    logic [RowW-1:0] rd_row_q;

    assign wdata_pad = PadW'(wdata_i);
    assign macro_addr = addr_i[MacroAddrW-1:0];
    assign rdata_o = rdata_pad[rd_row_q][Width-1:0];

    if (Rows > 1) begin : g_row_sel
      assign row = addr_i[AddrW-1:MacroAddrW];
    end else begin : g_row_one
      assign row = '0;
    end

    // read row select, data path only
    always_ff @(posedge clk_i) begin
      if (en_i && !we_i) begin
        rd_row_q <= row;
      end
    end

    // the read select spans a power of two, and rows without macros read zero
    for (genvar r = Rows; r < RowSlots; r++) begin : g_row_none
      assign rdata_pad[r] = '0;
    end

    for (genvar r = 0; r < Rows; r++) begin : g_row
      logic row_en;

      assign row_en = en_i && (row == RowW'(r));

      for (genvar s = 0; s < Num256; s++) begin : g_w256
        fakeram7_256x256 u_macro (
            .clk    (clk_i),
            .ce_in  (row_en),
            .we_in  (we_i),
            .addr_in(macro_addr),
            .wd_in  (wdata_pad[s*256+:256]),
            .rd_out (rdata_pad[r][s*256+:256])
        );
      end

      for (genvar s = 0; s < Num128; s++) begin : g_w128
        fakeram_256x128 u_macro (
            .clk    (clk_i),
            .ce_in  (row_en),
            .we_in  (we_i),
            .addr_in(macro_addr),
            .wd_in  (wdata_pad[Base128+s*128+:128]),
            .rd_out (rdata_pad[r][Base128+s*128+:128])
        );
      end

      for (genvar s = 0; s < Num64; s++) begin : g_w64
        fakeram_256x64 u_macro (
            .clk    (clk_i),
            .ce_in  (row_en),
            .we_in  (we_i),
            .addr_in(macro_addr),
            .wd_in  (wdata_pad[Base64+s*64+:64]),
            .rd_out (rdata_pad[r][Base64+s*64+:64])
        );
      end

      for (genvar s = 0; s < Num32; s++) begin : g_w32
        fakeram7_256x32 u_macro (
            .clk    (clk_i),
            .ce_in  (row_en),
            .we_in  (we_i),
            .addr_in(macro_addr),
            .wd_in  (wdata_pad[Base32+s*32+:32]),
            .rd_out (rdata_pad[r][Base32+s*32+:32])
        );
      end
    end
  end
`endif

endmodule
