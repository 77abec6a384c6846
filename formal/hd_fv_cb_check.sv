module hd_fv_cb_check
  import hd_pkg::*;
#(
    parameter hd_cfg_t Cfg = HdCfgSmall
) (
    input logic clk_i,
    input logic rst_ni,
    input logic verdict_valid_i,
    input hd_verdict_t verdict_i,
    input hd_bank_state_e [Cfg.NumBanks-1:0] bank_state_o
);

  logic [Cfg.NumBanks-1:0] ok_verdict;
  logic [Cfg.NumBanks-1:0] bad_verdict;
  logic [Cfg.NumBanks-1:0] bank_write;

  // the bank write enables are read upward, so this checker works only
  // when bound into hd_cb
  for (genvar b = 0; b < Cfg.NumBanks; b++) begin : g_write
    assign bank_write[b] = g_bank[b].u_ram.en_i && g_bank[b].u_ram.we_i;
  end

  always_comb begin
    for (int b = 0; b < Cfg.NumBanks; b++) begin
      logic hit;
      hit = verdict_valid_i && (verdict_i.stream == StreamCodebook) &&
            (32'(verdict_i.land) == b) && (bank_state_o[b] == BankLoading);
      ok_verdict[b] = hit && (verdict_i.kind == E2eOk);
      bad_verdict[b] = hit && (verdict_i.kind != E2eOk);
    end
  end

`ifdef FORMAL
  logic [Cfg.NumBanks-1:0] ok_verdict_q;
  logic [Cfg.NumBanks-1:0] bad_verdict_q;
  hd_bank_state_e [Cfg.NumBanks-1:0] bank_state_q;
  logic init_q = 1'b1;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ok_verdict_q  <= '0;
      bad_verdict_q <= '0;
      bank_state_q  <= {Cfg.NumBanks{BankInvalid}};
    end else begin
      ok_verdict_q  <= ok_verdict;
      bad_verdict_q <= bad_verdict;
      bank_state_q  <= bank_state_o;
    end
  end

  always_ff @(posedge clk_i) init_q <= 1'b0;

  always_comb begin
    if (!init_q && rst_ni) begin
      for (int b = 0; b < Cfg.NumBanks; b++) begin
        if ((bank_state_o[b] == BankValid) && (bank_state_q[b] != BankValid)) begin
          assert (ok_verdict_q[b]);
        end
        if (bad_verdict_q[b]) assert (bank_state_o[b] == BankInvalid);
        if (bank_write[b]) assert (bank_state_o[b] == BankLoading);
        cover ((bank_state_o[b] == BankValid) && (bank_state_q[b] != BankValid));
        cover (bank_write[b]);
      end
    end
  end
`endif

`ifndef SYNTHESIS
  for (genvar b = 0; b < Cfg.NumBanks; b++) begin : g_sva
    a_valid_after_good_load :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      (bank_state_o[b] != BankValid) ##1 (bank_state_o[b] == BankValid) |-> $past(
        ok_verdict[b]
    ));

    a_failed_load_invalid :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      bad_verdict[b] |=> bank_state_o[b] == BankInvalid);

    a_write_only_loading :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      bank_write[b] |-> bank_state_o[b] == BankLoading);
  end
`endif

endmodule
