module hd_cb
  import hd_pkg::*;
#(
    parameter hd_cfg_t Cfg = HdCfgLarge,
    localparam int unsigned WordsPerCw = Cfg.NumCh / Cfg.MatchElems,
    localparam int unsigned BankWords = Cfg.BankCodewords * WordsPerCw,
    localparam int unsigned BankAddrW = $clog2(BankWords)
) (
    input logic clk_i,
    input logic rst_ni,
    input logic clear_i,
    input logic drain_i,

    // load sequencing
    input logic load_req_valid_i,
    input logic [BankW-1:0] load_req_bank_i,
    output logic load_req_ready_o,
    input logic land_valid_i,
    input hd_land_t land_i,
    input logic [Cfg.AxiDataW-1:0] land_data_i,
    input logic verdict_valid_i,
    input hd_verdict_t verdict_i,
    output hd_bank_state_e [Cfg.NumBanks-1:0] bank_state_o,

    // ownership
    input logic use_inc_i,
    input logic [BankW-1:0] use_inc_bank_i,
    input logic use_dec_i,
    input logic [BankW-1:0] use_dec_bank_i,
    input logic wuse_dec_i,
    input logic [BankW-1:0] wuse_dec_bank_i,

    // read port, data CbReadLatency cycles after the request
    input logic rd_en_i,
    input logic [BankW-1:0] rd_bank_i,
    input logic [BankAddrW-1:0] rd_addr_i,
    output logic [Cfg.AxiDataW-1:0] rd_data_o,
    output logic rd_uncorr_o,

    // no read requested, in the decoders or waiting for its report
    output logic idle_o,

    output hd_cb_fault_t fault_o
);

  localparam int unsigned LaneW = 32;
  localparam int unsigned LaneCheckW = 7;
  localparam int unsigned Lanes = Cfg.AxiDataW / LaneW;
  localparam int unsigned CheckW = Lanes * LaneCheckW;
  localparam int unsigned RamW = Cfg.AxiDataW + CheckW;
  localparam int unsigned LocStages = CbReadLatency;
  localparam int unsigned UseW = 8;
  localparam int unsigned BankIdxW = (Cfg.NumBanks > 1) ? $clog2(Cfg.NumBanks) : 1;

  hd_bank_state_e [Cfg.NumBanks-1:0] state_q;
  logic [Cfg.NumBanks-1:0] queued_q;
  logic [Cfg.NumBanks-1:0][UseW-1:0] use_q;

  logic req_in_range;
  logic [BankIdxW-1:0] req_bank;
  logic req_fire;
  logic land_write;
  logic [BankIdxW-1:0] land_bank;
  logic verdict_hit;
  logic [BankIdxW-1:0] verdict_bank;
  logic load_fail;
  logic word_valid;
  logic word_corr;
  logic word_uncorr;
  logic [BankIdxW-1:0] word_bank;
  logic [BankAddrW-1:0] word_addr;
  logic ecc_kill;

  // decode
  assign req_in_range = (32'(load_req_bank_i) < Cfg.NumBanks);
  assign req_bank = BankIdxW'(load_req_bank_i);
  assign land_bank = BankIdxW'(land_i.land);
  assign verdict_bank = BankIdxW'(verdict_i.land);

  assign land_write = land_valid_i && (land_i.stream == StreamCodebook) &&
                      (32'(land_i.land) < Cfg.NumBanks) &&
                      (32'(land_i.addr) < BankWords) &&
                      (state_q[land_bank] == BankLoading);

  assign verdict_hit = verdict_valid_i && (verdict_i.stream == StreamCodebook) &&
                       (32'(verdict_i.land) < Cfg.NumBanks) &&
                       (state_q[verdict_bank] == BankLoading);

  assign load_fail = verdict_hit && (verdict_i.kind != E2eOk);

  // A word that cannot be corrected takes its bank out of selection until the
  // next load. Only a VALID bank is touched, because a LOADING bank gets its
  // state from the verdict of its own load.
  assign ecc_kill = word_uncorr && (state_q[word_bank] == BankValid);

  // the load is granted one cycle after it was queued at the earliest, so an
  // admission that still saw the bank VALID is already in the count. A load queued
  // during an engine-reset drain stays queued, and so INVALID, until the clear drops it
  assign load_req_ready_o = load_req_valid_i && req_in_range && queued_q[req_bank] &&
                            !drain_i && (use_q[req_bank] == '0) &&
                            !(use_inc_i && (use_inc_bank_i == load_req_bank_i));
  assign req_fire = load_req_ready_o;

  // bank states
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q  <= {Cfg.NumBanks{BankInvalid}};
      queued_q <= '0;
    end else if (clear_i) begin
      for (int b = 0; b < Cfg.NumBanks; b++) begin
        if (state_q[b] == BankLoading) state_q[b] <= BankInvalid;
      end
      queued_q <= '0;
    end else begin
      if (ecc_kill) state_q[word_bank] <= BankInvalid;
      if (load_req_valid_i && req_in_range && !queued_q[req_bank] &&
          (state_q[req_bank] != BankLoading)) begin
        queued_q[req_bank] <= 1'b1;
        state_q[req_bank]  <= BankInvalid;
      end
      if (req_fire) begin
        queued_q[req_bank] <= 1'b0;
        state_q[req_bank]  <= BankLoading;
      end
      if (verdict_hit) begin
        state_q[verdict_bank] <= (verdict_i.kind == E2eOk) ? BankValid : BankInvalid;
      end
    end
  end

  assign bank_state_o = state_q;

  // in-use counts, with two decrement ports that may name one bank in one cycle
  logic [Cfg.NumBanks-1:0] use_inc;
  logic [Cfg.NumBanks-1:0][1:0] use_dec;

  always_comb begin
    for (int b = 0; b < Cfg.NumBanks; b++) begin
      use_inc[b] = use_inc_i && (32'(use_inc_bank_i) == b);
      use_dec[b] = 2'(use_dec_i && (32'(use_dec_bank_i) == b)) +
                   2'(wuse_dec_i && (32'(wuse_dec_bank_i) == b));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      use_q <= '0;
    end else if (clear_i) begin
      use_q <= '0;
    end else begin
      for (int b = 0; b < Cfg.NumBanks; b++) begin
        use_q[b] <= use_q[b] + UseW'(use_inc[b]) - UseW'(use_dec[b]);
      end
    end
  end

  // bank memories
  logic [Cfg.NumBanks-1:0][RamW-1:0] ram_rdata;
  logic [CheckW-1:0] write_check;

  // one code word per sample, check bits above the data
  for (genvar e = 0; e < Lanes; e++) begin : g_enc
    hd_secded_enc u_enc (
        .data_i (land_data_i[e*LaneW+:LaneW]),
        .check_o(write_check[e*LaneCheckW+:LaneCheckW])
    );
  end

  for (genvar b = 0; b < Cfg.NumBanks; b++) begin : g_bank
    logic write_en;
    logic read_en;
    logic [BankAddrW-1:0] addr;

    assign write_en = land_write && (32'(land_bank) == b);
    assign read_en = rd_en_i && (32'(rd_bank_i) == b);
    assign addr = write_en ? BankAddrW'(land_i.addr) : rd_addr_i;

    hd_ram_sp #(
        .Words(BankWords),
        .Width(RamW)
    ) u_ram (
        .clk_i  (clk_i),
        .en_i   (write_en || read_en),
        .we_i   (write_en),
        .addr_i (addr),
        .wdata_i({write_check, land_data_i}),
        .rdata_o(ram_rdata[b])
    );
  end

  // read location, carried along the decoders
  logic [LocStages-1:0] rd_valid_q;
  logic [LocStages-1:0][BankIdxW-1:0] rd_bank_q;
  logic [LocStages-1:0][BankAddrW-1:0] rd_addr_q;
  logic [RamW-1:0] raw_word;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_valid_q <= '0;
    end else if (clear_i) begin
      rd_valid_q <= '0;
    end else begin
      rd_valid_q <= {rd_valid_q[LocStages-2:0], rd_en_i};
    end
  end

  always_ff @(posedge clk_i) begin
    rd_bank_q <= {rd_bank_q[LocStages-2:0], BankIdxW'(rd_bank_i)};
    rd_addr_q <= {rd_addr_q[LocStages-2:0], rd_addr_i};
  end

  assign raw_word = ram_rdata[rd_bank_q[0]];

  // decoders
  logic [Lanes-1:0] lane_valid;
  logic [Lanes-1:0] lane_corr;
  logic [Lanes-1:0] lane_uncorr;

  for (genvar e = 0; e < Lanes; e++) begin : g_dec
    hd_secded_dec u_dec (
        .clk_i   (clk_i),
        .rst_ni  (rst_ni),
        .clear_i (clear_i),
        .valid_i (rd_valid_q[0]),
        .data_i  (raw_word[e*LaneW+:LaneW]),
        .check_i (raw_word[Cfg.AxiDataW+e*LaneCheckW+:LaneCheckW]),
        .valid_o (lane_valid[e]),
        .data_o  (rd_data_o[e*LaneW+:LaneW]),
        .corr_o  (lane_corr[e]),
        .uncorr_o(lane_uncorr[e])
    );
  end

  assign word_valid  = rd_valid_q[LocStages-1];
  assign word_bank   = rd_bank_q[LocStages-1];
  assign word_addr   = rd_addr_q[LocStages-1];
  assign word_uncorr = |lane_uncorr;
  assign word_corr   = (|lane_corr) && !word_uncorr;
  assign rd_uncorr_o = word_uncorr;

  // faults, one pulse per word read
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fault_o <= '0;
    end else begin
      fault_o.load_fail  <= load_fail && !clear_i;
      fault_o.ecc_corr   <= word_corr;
      fault_o.ecc_uncorr <= word_uncorr;
      if (word_corr || word_uncorr) begin
        fault_o.ecc_bank <= BankW'(word_bank);
        fault_o.ecc_addr <= EccAddrW'(word_addr);
      end
    end
  end

  // The request of this cycle counts as busy, because the engine clear follows
  // the first idle cycle by one and would drop a read taken in between. A read
  // requested in the clear cycle itself belongs to a dropped job and is not taken.
  assign idle_o = !rd_en_i && (rd_valid_q == '0) && !fault_o.ecc_corr && !fault_o.ecc_uncorr;

`ifndef SYNTHESIS
  for (genvar b = 0; b < Cfg.NumBanks; b++) begin : g_assert
    a_use_no_underflow :
    assert property (@(posedge clk_i) disable iff (!rst_ni || clear_i)
      (use_dec[b] != '0) |-> (UseW + 1)'(use_q[b]) + (UseW + 1)'(use_inc[b]) >=
        (UseW + 1)'(use_dec[b]));

    a_use_no_overflow :
    assert property (@(posedge clk_i) disable iff (!rst_ni || clear_i)
      use_inc[b] && (use_dec[b] == '0) |-> use_q[b] != '1);

    a_land_not_in_use :
    assert property (@(posedge clk_i) disable iff (!rst_ni || clear_i)
      land_valid_i && (land_i.stream == StreamCodebook) && (32'(land_i.land) == b)
      |-> use_q[b] == '0);

    a_loading_not_queued :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      state_q[b] == BankLoading |-> !queued_q[b]);

    a_valid_only_from_loading :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      (state_q[b] != BankValid) ##1 (state_q[b] == BankValid) |-> $past(
        state_q[b] == BankLoading
    ));

    a_loading_only_when_idle :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      (state_q[b] != BankLoading) ##1 (state_q[b] == BankLoading) |-> $past(
        queued_q[b] && (use_q[b] == '0)
    ));

    a_uncorr_invalidates :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      word_uncorr && (32'(word_bank) == b) && (state_q[b] == BankValid)
      |=> state_q[b] == BankInvalid);
  end

  a_read_reported :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    rd_en_i && !clear_i |-> ##LocStages word_valid);

  a_event_reported :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    word_corr || word_uncorr |=> fault_o.ecc_corr || fault_o.ecc_uncorr);

  a_clear_when_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    clear_i |-> (rd_valid_q == '0) && !fault_o.ecc_corr && !fault_o.ecc_uncorr);

  a_lanes_aligned :
  assert property (@(posedge clk_i) disable iff (!rst_ni) lane_valid == {Lanes{word_valid}});

  a_uncorr_only_on_read :
  assert property (@(posedge clk_i) disable iff (!rst_ni) word_uncorr || word_corr |-> word_valid);

  a_ecc_pulses_exclusive :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(fault_o.ecc_corr && fault_o.ecc_uncorr));

  a_read_not_loading :
  assert property (@(posedge clk_i) disable iff (!rst_ni || clear_i)
    rd_en_i |-> (32'(rd_bank_i) < Cfg.NumBanks) && (state_q[rd_bank_i] != BankLoading));

  a_req_bank_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni || clear_i)
    load_req_valid_i |-> req_in_range);

  a_req_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni || clear_i)
    !clear_i && load_req_valid_i && !load_req_ready_o |=> load_req_valid_i && $stable(
      load_req_bank_i
  ));

  a_ready_one_cycle :
  assert property (@(posedge clk_i) disable iff (!rst_ni || clear_i)
    !clear_i && load_req_ready_o |=> !load_req_ready_o);
`endif

endmodule
