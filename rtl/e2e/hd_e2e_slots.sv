module hd_e2e_slots
  import hd_pkg::*;
#(
    parameter hd_cfg_t Cfg = HdCfgLarge,
    localparam int unsigned SlotIdxW = 2,
    localparam int unsigned SlotWords = Cfg.SlotSamples * 32 / Cfg.AxiDataW,
    localparam int unsigned SlotAddrW = $clog2(SlotWords)
) (
    input logic clk_i,
    input logic rst_ni,
    input logic clear_i,

    input logic wr_valid_i,
    input logic [SlotIdxW-1:0] wr_idx_i,
    input logic [SlotAddrW-1:0] wr_addr_i,
    input logic [Cfg.AxiDataW-1:0] wr_data_i,

    input logic verdict_valid_i,
    input logic [SlotIdxW-1:0] verdict_idx_i,
    input hd_e2e_kind_e verdict_kind_i,

    output logic [Cfg.NumSlots-1:0] slot_free_o,
    input logic slot_claim_i,
    input logic [SlotIdxW-1:0] slot_claim_idx_i,
    output logic [Cfg.NumSlots-1:0] slot_done_o,
    output hd_e2e_kind_e [Cfg.NumSlots-1:0] slot_kind_o,
    input logic slot_rd_en_i,
    input logic [SlotIdxW-1:0] slot_rd_idx_i,
    input logic [SlotAddrW-1:0] slot_rd_addr_i,
    output logic [Cfg.AxiDataW-1:0] slot_rd_data_o,
    input logic slot_release_i,
    input logic [SlotIdxW-1:0] slot_release_idx_i
);

  typedef enum logic [1:0] {
    SlotFree    = 2'd0,
    SlotClaimed = 2'd1,
    SlotDone    = 2'd2
  } slot_state_e;

  slot_state_e [Cfg.NumSlots-1:0] state_q;
  hd_e2e_kind_e [Cfg.NumSlots-1:0] kind_q;
  logic [Cfg.AxiDataW-1:0] rd_data[Cfg.NumSlots];
  logic [SlotIdxW-1:0] rd_idx_q;

  // slot states
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= {Cfg.NumSlots{SlotFree}};
      kind_q  <= {Cfg.NumSlots{E2eOk}};
    end else if (clear_i) begin
      state_q <= {Cfg.NumSlots{SlotFree}};
      kind_q  <= {Cfg.NumSlots{E2eOk}};
    end else begin
      for (int unsigned i = 0; i < Cfg.NumSlots; i++) begin
        if (slot_claim_i && slot_claim_idx_i == SlotIdxW'(i)) state_q[i] <= SlotClaimed;
        if (verdict_valid_i && verdict_idx_i == SlotIdxW'(i)) begin
          state_q[i] <= SlotDone;
          kind_q[i]  <= verdict_kind_i;
        end
        if (slot_release_i && slot_release_idx_i == SlotIdxW'(i)) state_q[i] <= SlotFree;
      end
    end
  end

  for (genvar i = 0; i < Cfg.NumSlots; i++) begin : g_slot
    logic write;
    logic read;

    assign slot_free_o[i] = (state_q[i] == SlotFree);
    assign slot_done_o[i] = (state_q[i] == SlotDone);
    assign slot_kind_o[i] = kind_q[i];
    assign write = wr_valid_i && (wr_idx_i == SlotIdxW'(i));
    assign read = slot_rd_en_i && (slot_rd_idx_i == SlotIdxW'(i));

    // one port per slot, the checker fills one slot while another is read
    hd_ram_sp #(
        .Words(SlotWords),
        .Width(Cfg.AxiDataW)
    ) u_ram (
        .clk_i  (clk_i),
        .en_i   (write || read),
        .we_i   (write),
        .addr_i (write ? wr_addr_i : slot_rd_addr_i),
        .wdata_i(wr_data_i),
        .rdata_o(rd_data[i])
    );
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_idx_q <= '0;
    end else if (slot_rd_en_i) begin
      rd_idx_q <= slot_rd_idx_i;
    end
  end

  always_comb begin
    slot_rd_data_o = '0;
    for (int unsigned i = 0; i < Cfg.NumSlots; i++) begin
      if (rd_idx_q == SlotIdxW'(i)) slot_rd_data_o = rd_data[i];
    end
  end

`ifndef SYNTHESIS
  a_claim_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni || clear_i)
    slot_claim_i |-> slot_claim_idx_i < SlotIdxW'(Cfg.NumSlots)
                     && state_q[slot_claim_idx_i] == SlotFree);

  a_write_claimed :
  assert property (@(posedge clk_i) disable iff (!rst_ni || clear_i)
    wr_valid_i |-> wr_idx_i < SlotIdxW'(Cfg.NumSlots) && state_q[wr_idx_i] == SlotClaimed);

  a_verdict_claimed :
  assert property (@(posedge clk_i) disable iff (!rst_ni || clear_i)
    verdict_valid_i |-> state_q[verdict_idx_i] == SlotClaimed);

  a_read_done :
  assert property (@(posedge clk_i) disable iff (!rst_ni || clear_i)
    slot_rd_en_i |-> state_q[slot_rd_idx_i] == SlotDone && kind_q[slot_rd_idx_i] == E2eOk);

  a_release_done :
  assert property (@(posedge clk_i) disable iff (!rst_ni || clear_i)
    slot_release_i |-> state_q[slot_release_idx_i] == SlotDone);

  a_no_port_clash :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !(wr_valid_i && slot_rd_en_i && wr_idx_i == slot_rd_idx_i));
`endif

endmodule
