module fakeram7_128x64 (
  input clk,
  input ce_in,
  input we_in,
  input [6:0] addr_in,
  input [63:0] wd_in,
  output [63:0] rd_out
);
endmodule

module fakeram7_256x256 (
  input clk,
  input ce_in,
  input we_in,
  input [7:0] addr_in,
  input [255:0] wd_in,
  output [255:0] rd_out
);
endmodule

module fakeram_256x128 (
  input clk,
  input ce_in,
  input we_in,
  input [7:0] addr_in,
  input [127:0] wd_in,
  output [127:0] rd_out
);
endmodule

module fakeram_256x64 (
  input clk,
  input ce_in,
  input we_in,
  input [7:0] addr_in,
  input [63:0] wd_in,
  output [63:0] rd_out
);
endmodule

module fakeram7_256x32 (
  input clk,
  input ce_in,
  input we_in,
  input [7:0] addr_in,
  input [31:0] wd_in,
  output [31:0] rd_out
);
endmodule

module fakeregfile_128x64 (
  input wclk,
  input wen_in,
  input [6:0] waddr_in,
  input [63:0] wdata_in,
  input [63:0] wmask_in,
  input rclk,
  input ren_in,
  input [6:0] raddr_in,
  output [63:0] rdata_out
);
endmodule
