module hd_fv_cond
  import hd_pkg::*;
#(
    parameter hd_cfg_t Cfg = HdCfgSmall,
    localparam int unsigned SlotIdxW = 2
) (
    input logic clk_i,
    input logic rst_ni,
    input logic clear_i,
    input hd_reg_req_t reg_req_i,
    input logic job_valid_i,
    input hd_job_t job_i,
    input logic [Cfg.NumSlots-1:0] slot_done_i,
    input hd_e2e_kind_e [Cfg.NumSlots-1:0] slot_kind_i,
    input logic [Cfg.AxiDataW-1:0] slot_rd_data_i,
    input logic vec_ready_i
);

  localparam int unsigned SlotWords = Cfg.SlotSamples * 32 / Cfg.AxiDataW;
  localparam int unsigned SlotAddrW = $clog2(SlotWords);

  logic job_ready;
  logic slot_rd_en;
  logic [SlotIdxW-1:0] slot_rd_idx;
  logic slot_release;
  logic [SlotIdxW-1:0] slot_release_idx;

  hd_cond #(
      .Cfg(Cfg)
  ) u_cond (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .clear_i           (clear_i),
      .reg_req_i         (reg_req_i),
      .reg_rsp_o         (),
      .job_valid_i       (job_valid_i),
      .job_ready_o       (job_ready),
      .job_i             (job_i),
      .slot_done_i       (slot_done_i),
      .slot_kind_i       (slot_kind_i),
      .slot_rd_en_o      (slot_rd_en),
      .slot_rd_idx_o     (slot_rd_idx),
      .slot_rd_addr_o    (),
      .slot_rd_data_i    (slot_rd_data_i),
      .slot_release_o    (slot_release),
      .slot_release_idx_o(slot_release_idx),
      .cal_release_o     (),
      .cal_release_set_o (),
      .vec_valid_o       (),
      .vec_ready_i       (vec_ready_i),
      .vec_job_o         (),
      .vec_o             (),
      .vec_first_o       (),
      .vec_last_o        (),
      .stage_mon_o       ()
  );

  // reset in the first cycle
  logic init_q = 1'b1;

  always_ff @(posedge clk_i) init_q <= 1'b0;

  // a done slot keeps its kind until it is released, cleared or reset
  logic [Cfg.NumSlots-1:0] held_q;
  hd_e2e_kind_e [Cfg.NumSlots-1:0] held_kind_q;

  always_ff @(posedge clk_i) begin
    for (int s = 0; s < Cfg.NumSlots; s++) begin
      held_q[s] <= rst_ni && !clear_i && slot_done_i[s] &&
                   !(slot_release && (32'(slot_release_idx) == s));
      held_kind_q[s] <= slot_kind_i[s];
    end
  end

  // environment
  always_comb begin
    if (init_q) assume (!rst_ni);
    if (job_valid_i) assume (32'(job_i.slot) < Cfg.NumSlots);
    for (int s = 0; s < Cfg.NumSlots; s++) begin
      if (!init_q && held_q[s] && rst_ni) begin
        assume (slot_done_i[s] && (slot_kind_i[s] == held_kind_q[s]));
      end
    end
  end

  bind hd_cond hd_fv_cond_check #(
      .Cfg(Cfg)
  ) u_fv_check (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .slot_done_i  (slot_done_i),
      .slot_kind_i  (slot_kind_i),
      .slot_rd_en_o (slot_rd_en_o),
      .slot_rd_idx_o(slot_rd_idx_o)
  );

endmodule
