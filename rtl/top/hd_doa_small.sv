module hd_doa_small
  import hd_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input  hd_apb_req_t apb_req_i,
    output hd_apb_rsp_t apb_rsp_o,

    output hd_axi128_req_t axi_req_o,
    input  hd_axi128_rsp_t axi_rsp_i,

    input logic [3:0] alive_strobe_i,
    input logic [3:0][7:0] alive_count_i,

    output logic [7:0] own_alive_count_o,
    output logic own_alive_strobe_o,

    output logic [1:0] fault_pair_o,
    output logic irq_done_o,
    output logic irq_error_o
);

  hd_doa #(
      .Cfg      (HdCfgSmall),
      .apb_req_t(hd_apb_req_t),
      .apb_rsp_t(hd_apb_rsp_t),
      .axi_req_t(hd_axi128_req_t),
      .axi_rsp_t(hd_axi128_rsp_t)
  ) u_doa (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .apb_req_i         (apb_req_i),
      .apb_rsp_o         (apb_rsp_o),
      .axi_req_o         (axi_req_o),
      .axi_rsp_i         (axi_rsp_i),
      .alive_strobe_i    (alive_strobe_i),
      .alive_count_i     (alive_count_i),
      .own_alive_count_o (own_alive_count_o),
      .own_alive_strobe_o(own_alive_strobe_o),
      .fault_pair_o      (fault_pair_o),
      .irq_done_o        (irq_done_o),
      .irq_error_o       (irq_error_o)
  );

endmodule
