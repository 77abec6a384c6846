interface hd_tb_apb_if (
    input logic clk_i
);
  hd_pkg::hd_apb_req_t req;
  hd_pkg::hd_apb_rsp_t rsp;
  int unsigned reset_age;
endinterface
