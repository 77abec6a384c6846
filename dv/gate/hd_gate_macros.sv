module fakeram7_128x64 (
    input  logic        clk,
    input  logic        ce_in,
    input  logic        we_in,
    input  logic [ 6:0] addr_in,
    input  logic [63:0] wd_in,
    output logic [63:0] rd_out
);

  hd_gate_ram #(
      .Words(128),
      .Width(64)
  ) u_ram (
      .clk    (clk),
      .ce_in  (ce_in),
      .we_in  (we_in),
      .addr_in(addr_in),
      .wd_in  (wd_in),
      .rd_out (rd_out)
  );

endmodule

module fakeram_256x128 (
    input  logic         clk,
    input  logic         ce_in,
    input  logic         we_in,
    input  logic [  7:0] addr_in,
    input  logic [127:0] wd_in,
    output logic [127:0] rd_out
);

  hd_gate_ram #(
      .Words(256),
      .Width(128)
  ) u_ram (
      .clk    (clk),
      .ce_in  (ce_in),
      .we_in  (we_in),
      .addr_in(addr_in),
      .wd_in  (wd_in),
      .rd_out (rd_out)
  );

endmodule

module fakeram7_256x32 (
    input  logic        clk,
    input  logic        ce_in,
    input  logic        we_in,
    input  logic [ 7:0] addr_in,
    input  logic [31:0] wd_in,
    output logic [31:0] rd_out
);

  hd_gate_ram #(
      .Words(256),
      .Width(32)
  ) u_ram (
      .clk    (clk),
      .ce_in  (ce_in),
      .we_in  (we_in),
      .addr_in(addr_in),
      .wd_in  (wd_in),
      .rd_out (rd_out)
  );

endmodule

module fakeregfile_128x64 (
    input  logic        wclk,
    input  logic        wen_in,
    input  logic [ 6:0] waddr_in,
    input  logic [63:0] wdata_in,
    input  logic [63:0] wmask_in,
    input  logic        rclk,
    input  logic        ren_in,
    input  logic [ 6:0] raddr_in,
    output logic [63:0] rdata_out
);

  localparam int unsigned Words = 128;
  localparam int unsigned Width = 64;

  logic [Width-1:0] mem[Words];

  // sampled inputs, as in hd_gate_ram
  always @(posedge wclk) begin
    logic write_maybe;
    logic write_sure;
    logic [6:0] write_addr;
    logic [Width-1:0] data;
    logic [Width-1:0] mask;
    write_maybe = ($sampled(wen_in) !== 1'b0);
    write_sure = ($sampled(wen_in) === 1'b1) && !$isunknown($sampled(waddr_in));
    write_addr = $sampled(waddr_in);
    data = $sampled(wdata_in);
    mask = $sampled(wmask_in);

    if (write_maybe) begin
      if ($isunknown(write_addr)) begin
        for (int w = 0; w < Words; w++) mem[w] <= 'x;
      end else begin
        for (int b = 0; b < Width; b++) begin
          if (mask[b] !== 1'b0) begin
            mem[write_addr][b] <= (write_sure && (mask[b] === 1'b1)) ? data[b] : 1'bx;
          end
        end
      end
    end
  end

  // A read of the word being written returns X, because the register file gives no order. The
  // read data is X after every cycle without a read.
  always @(posedge rclk) begin
    logic [6:0] read_addr;
    logic write_hits;
    read_addr = $sampled(raddr_in);
    write_hits = ($sampled(wen_in) !== 1'b0) && ($isunknown($sampled(waddr_in)) || $isunknown(
                                                 read_addr) || ($sampled(waddr_in) == read_addr));

    if (($sampled(ren_in) !== 1'b1) || $isunknown(read_addr) || write_hits) begin
      rdata_out <= 'x;
    end else begin
      rdata_out <= mem[read_addr];
    end
  end

endmodule
