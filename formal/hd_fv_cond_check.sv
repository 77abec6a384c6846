module hd_fv_cond_check
  import hd_pkg::*;
#(
    parameter hd_cfg_t Cfg = HdCfgSmall,
    localparam int unsigned SlotIdxW = 2
) (
    input logic clk_i,
    input logic rst_ni,
    input logic [Cfg.NumSlots-1:0] slot_done_i,
    input hd_e2e_kind_e [Cfg.NumSlots-1:0] slot_kind_i,
    input logic slot_rd_en_o,
    input logic [SlotIdxW-1:0] slot_rd_idx_o
);

  localparam int unsigned SlotSelW = (Cfg.NumSlots > 1) ? $clog2(Cfg.NumSlots) : 1;

  logic [SlotSelW-1:0] slot;
  logic read_ok;

  assign slot = slot_rd_idx_o[SlotSelW-1:0];
  assign read_ok = (32'(slot_rd_idx_o) < Cfg.NumSlots) && slot_done_i[slot] &&
                   (slot_kind_i[slot] == E2eOk);

`ifdef FORMAL
  logic init_q = 1'b1;

  always_ff @(posedge clk_i) init_q <= 1'b0;

  always_comb begin
    if (!init_q && rst_ni) begin
      if (slot_rd_en_o) assert (read_ok);
      cover (slot_rd_en_o);
    end
  end
`endif

`ifndef SYNTHESIS
  a_read_committed_slot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) slot_rd_en_o |-> read_ok);
`endif

endmodule
