module hd_jobs_cbload
  import hd_pkg::*;
#(
    parameter hd_cfg_t Cfg = HdCfgLarge
) (
    input logic clk_i,
    input logic rst_ni,
    input logic clear_i,

    // host command
    input  logic                start_i,
    input  logic [   BankW-1:0] bank_i,
    input  logic [AxiAddrW-1:0] addr_i,
    output logic                busy_o,
    output logic [   BankW-1:0] bank_o,

    // bank hand-over
    output logic             load_req_valid_o,
    output logic [BankW-1:0] load_req_bank_o,
    input  logic             load_req_ready_i,

    // load read
    output logic       cmd_valid_o,
    output hd_rd_cmd_t cmd_o,
    input  logic       cmd_grant_i,

    input logic done_i
);

  localparam int unsigned BusBytes = Cfg.AxiDataW / 8;
  localparam int unsigned LoadBytes = Cfg.BankCodewords * Cfg.NumCh * 4;
  localparam logic [ReadBeatsW-1:0] LoadBeats =
      ReadBeatsW'((ObjHeaderBytes + LoadBytes + BusBytes - 1) / BusBytes);

  typedef enum logic [2:0] {
    CbIdle,
    CbQueued,
    CbRequest,
    CbFetch,
    CbWait
  } cb_state_e;

  cb_state_e state_q;
  logic [BankW-1:0] bank_q;
  logic [AxiAddrW-1:0] addr_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= CbIdle;
      bank_q  <= '0;
      addr_q  <= '0;
    end else if (clear_i) begin
      state_q <= CbIdle;
    end else begin
      unique case (state_q)
        CbIdle: begin
          if (start_i) begin
            state_q <= CbQueued;
            bank_q  <= bank_i;
            addr_q  <= addr_i;
          end
        end
        // one queued cycle lets admission see the bank as busy before hd_cb counts its users.
        // the request goes on during an engine-reset drain, so that hd_cb marks the bank
        // INVALID and the clear drops the load before its read is issued
        CbQueued:  state_q <= CbRequest;
        CbRequest: if (load_req_ready_i) state_q <= CbFetch;
        CbFetch:   if (cmd_grant_i) state_q <= CbWait;
        CbWait: begin
          if (done_i) state_q <= CbIdle;
        end
        default:   state_q <= CbIdle;
      endcase
    end
  end

  assign busy_o = state_q != CbIdle;
  assign bank_o = bank_q;
  assign load_req_valid_o = state_q == CbRequest;
  assign load_req_bank_o = bank_q;
  assign cmd_valid_o = state_q == CbFetch;

  always_comb begin
    cmd_o = '0;
    cmd_o.tag.stream = StreamCodebook;
    cmd_o.tag.land = bank_q;
    cmd_o.tag.exp_len = ObjLenW'(LoadBytes);
    cmd_o.addr = addr_q;
    cmd_o.beats = LoadBeats;
  end

`ifndef SYNTHESIS
  a_req_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni || clear_i)
    !clear_i && load_req_valid_o && !load_req_ready_i |=> load_req_valid_o && $stable(
      load_req_bank_o
  ));

  a_start_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) start_i |-> state_q == CbIdle);

  a_grant_requested :
  assert property (@(posedge clk_i) disable iff (!rst_ni || clear_i) cmd_grant_i |-> cmd_valid_o);
`endif

endmodule
