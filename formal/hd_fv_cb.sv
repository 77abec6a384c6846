module hd_fv_cb
  import hd_pkg::*;
#(
    parameter hd_cfg_t Cfg = HdCfgSmall,
    localparam int unsigned WordsPerCw = Cfg.NumCh / Cfg.MatchElems,
    localparam int unsigned BankWords = Cfg.BankCodewords * WordsPerCw,
    localparam int unsigned BankAddrW = $clog2(BankWords)
) (
    input logic clk_i,
    input logic rst_ni,
    input logic clear_i,
    input logic drain_i,
    input logic load_req_valid_i,
    input logic [1:0] load_req_bank_i,
    input logic land_valid_i,
    input hd_land_t land_i,
    input logic [Cfg.AxiDataW-1:0] land_data_i,
    input logic verdict_valid_i,
    input hd_verdict_t verdict_i,
    input logic use_inc_i,
    input logic [1:0] use_inc_bank_i,
    input logic use_dec_i,
    input logic [1:0] use_dec_bank_i,
    input logic rd_en_i,
    input logic [1:0] rd_bank_i,
    input logic [BankAddrW-1:0] rd_addr_i
);


  hd_cb #(
      .Cfg(Cfg)
  ) u_cb (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .clear_i         (clear_i),
      .drain_i         (drain_i),
      .load_req_valid_i(load_req_valid_i),
      .load_req_bank_i (load_req_bank_i),
      .load_req_ready_o(),
      .land_valid_i    (land_valid_i),
      .land_i          (land_i),
      .land_data_i     (land_data_i),
      .verdict_valid_i (verdict_valid_i),
      .verdict_i       (verdict_i),
      .bank_state_o    (),
      .use_inc_i       (use_inc_i),
      .use_inc_bank_i  (use_inc_bank_i),
      .use_dec_i       (use_dec_i),
      .use_dec_bank_i  (use_dec_bank_i),
      .rd_en_i         (rd_en_i),
      .rd_bank_i       (rd_bank_i),
      .rd_addr_i       (rd_addr_i),
      .rd_data_o       (),
      .rd_uncorr_o     (),
      .fault_o         ()
  );

  // reset in the first cycle
  logic init_q = 1'b1;

  always_ff @(posedge clk_i) init_q <= 1'b0;

  always_comb begin
    if (init_q) assume (!rst_ni);
  end

  bind hd_cb hd_fv_cb_check #(
      .Cfg(Cfg)
  ) u_fv_check (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .verdict_valid_i(verdict_valid_i),
      .verdict_i      (verdict_i),
      .bank_state_o   (bank_state_o)
  );

endmodule
