// the response is read by the host class only
/* verilator lint_off UNUSEDSIGNAL */
interface hd_tb_apb_if (
    input logic clk_i
);
  hd_pkg::hd_apb_req_t req;
  hd_pkg::hd_apb_rsp_t rsp;
  int unsigned reset_age;
endinterface
