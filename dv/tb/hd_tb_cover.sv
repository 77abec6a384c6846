// test plan cover points, from the ports and the records that the reference model decoded
/* verilator lint_off WIDTHEXPAND */
/* verilator lint_off WIDTHTRUNC */
/* verilator lint_off BLKSEQ */
/* verilator lint_off UNUSEDSIGNAL */
module hd_tb_cover #(
    parameter type axi_req_t = hd_pkg::hd_axi128_req_t,
    parameter type axi_rsp_t = hd_pkg::hd_axi128_rsp_t
) (
    input logic clk_i,
    input logic rst_ni,
    input hd_pkg::hd_apb_req_t apb_req_i,
    input hd_pkg::hd_apb_rsp_t apb_rsp_i,
    input axi_req_t axi_req_i,
    input axi_rsp_t axi_rsp_i,

    // first acceptance of a record by the reference model
    input logic        record_valid_i,
    input logic [ 1:0] record_ring_i,
    input logic [15:0] record_index_i,
    input logic [ 7:0] record_fault_i,
    input logic [ 7:0] record_status_i,
    input logic [ 7:0] record_edge_i,
    input logic        record_even_plateau_i,
    input logic        record_counter_wrap_i
);
  import hd_pkg::*;
  import hd_reg_pkg::*;

  typedef enum int {
    PhaseIdle,
    PhaseFetch,
    PhaseCompute,
    PhaseWrite,
    PhaseHeld
  } phase_e;

  // apb transfers
  logic apb_done;
  logic apb_write_ok;
  logic apb_read_ok;
  logic [11:0] apb_addr;
  logic [31:0] apb_wdata;
  logic [31:0] apb_rdata;

  assign apb_done = apb_req_i.psel && apb_req_i.penable && apb_rsp_i.pready;
  assign apb_write_ok = apb_done && apb_req_i.pwrite && !apb_rsp_i.pslverr;
  assign apb_read_ok = apb_done && !apb_req_i.pwrite && !apb_rsp_i.pslverr;
  assign apb_addr = apb_req_i.paddr;
  assign apb_wdata = apb_req_i.pwdata;
  assign apb_rdata = apb_rsp_i.prdata;

  function automatic logic [11:0] cover_ring_reg(int ring, logic [11:0] offset);
    return RegRingBase + 12'(ring) * RegRingStride + offset;
  endfunction

  // ring state as programmed by the host
  logic [2:0] ring_priority[NumRings];
  logic ring_enable[NumRings];
  logic [15:0] produced[NumRings];
  logic [15:0] next_index[NumRings];
  longint unsigned published_at[NumRings][int];
  logic admission_enable;
  int last_record_ring;
  longint unsigned cycle;

  // transfers outstanding on the bus
  int unsigned reads_open[16];
  int unsigned writes_open[16];
  logic w_open;
  int unsigned reads_total;
  int unsigned writes_total;
  int unsigned jobs_pending;
  phase_e phase;

  // bank states seen from commands, codebook reads and BANK_STATUS
  hd_bank_state_e bank_seen[4];
  int load_bank;
  // low at the start, so the reset that opens every test is not counted in a phase
  logic rst_seen;

  initial rst_seen = 1'b0;

  // events of this cycle
  logic ev_priority;
  logic ev_round_robin;
  logic [3:0] ev_bank_valid_invalid;
  logic [3:0] ev_bank_invalid_loading;
  logic [3:0] ev_bank_loading_valid;
  logic [3:0] ev_bank_loading_invalid;
  logic ev_rst;
  logic ev_eng_rst;
  logic ev_selftest_pass;
  logic ev_selftest_mismatch;
  logic ev_selftest_skip;

  always_comb begin
    reads_total  = 0;
    writes_total = 0;
    jobs_pending = 0;
    for (int id = 0; id < 16; id++) begin
      reads_total += reads_open[id];
      writes_total += writes_open[id];
    end
    for (int r = 0; r < NumRings; r++) begin
      if (ring_enable[r] && 16'(produced[r] - next_index[r]) < 16'h8000)
        jobs_pending += 16'(produced[r] - next_index[r]);
    end
    if (writes_total > 0 || w_open || axi_req_i.aw_valid || axi_req_i.w_valid) phase = PhaseWrite;
    else if (reads_total > 0 || axi_req_i.ar_valid) phase = PhaseFetch;
    else if (jobs_pending > 0 && admission_enable) phase = PhaseCompute;
    else if (jobs_pending == 0) phase = PhaseIdle;
    else phase = PhaseHeld;
  end

  // ring arbitration seen at each new record
  function automatic longint unsigned publish_time(int ring, logic [15:0] index);
    return published_at[ring].exists(int'(index)) ? published_at[ring][int'(index)] : 0;
  endfunction

  function automatic logic waiting(int ring);
    return ring_enable[ring] && produced[ring] != next_index[ring] &&
        16'(produced[ring] - next_index[ring]) < 16'h8000;
  endfunction

  longint unsigned own_time;
  longint unsigned other_time;

  always_comb begin
    own_time = 0;
    other_time = 0;
    ev_priority = 1'b0;
    ev_round_robin = 1'b0;
    if (record_valid_i) begin
      own_time = publish_time(record_ring_i, record_index_i);
      for (int q = 0; q < NumRings; q++) begin
        if (q == int'(record_ring_i) || !waiting(q)) continue;
        other_time = publish_time(q, next_index[q]);
        if (ring_priority[q] < ring_priority[record_ring_i] && other_time < own_time)
          ev_priority = 1'b1;
        if (ring_priority[q] == ring_priority[record_ring_i] && last_record_ring == q)
          ev_round_robin = 1'b1;
      end
    end
  end

  // bank transitions
  hd_bank_state_e state_read;

  always_comb begin
    state_read = BankInvalid;
    ev_bank_valid_invalid = '0;
    ev_bank_invalid_loading = '0;
    ev_bank_loading_valid = '0;
    ev_bank_loading_invalid = '0;
    if (apb_write_ok && apb_addr == RegCbCmd && apb_wdata[31] && bank_seen[apb_wdata[1:0]] == BankValid)
      ev_bank_valid_invalid[apb_wdata[1:0]] = 1'b1;
    if (load_bank >= 0 && bank_seen[load_bank] == BankInvalid && axi_req_i.ar_valid &&
        axi_rsp_i.ar_ready && axi_req_i.ar.id == StreamCodebook)
      ev_bank_invalid_loading[load_bank] = 1'b1;
    if (apb_read_ok && apb_addr == RegBankStatus) begin
      for (int b = 0; b < 4; b++) begin
        state_read = hd_bank_state_e'(apb_rdata[2*b+:2]);
        if (bank_seen[b] == BankLoading && state_read == BankValid) ev_bank_loading_valid[b] = 1'b1;
        if (bank_seen[b] == BankLoading && state_read == BankInvalid)
          ev_bank_loading_invalid[b] = 1'b1;
        if (bank_seen[b] == BankInvalid && state_read == BankLoading)
          ev_bank_invalid_loading[b] = 1'b1;
        if (bank_seen[b] == BankValid && state_read == BankInvalid) ev_bank_valid_invalid[b] = 1'b1;
      end
    end
  end

  // resets, and self-test outcomes from their counters and fault sources
  assign ev_rst = rst_seen && !rst_ni;
  assign ev_eng_rst = apb_write_ok && apb_addr == RegCtrl && apb_wdata[1];
  assign ev_selftest_pass = apb_read_ok && apb_addr == RegStPass && apb_rdata != 0;
  assign ev_selftest_mismatch = apb_read_ok && ((apb_addr == RegStMismatch && apb_rdata != 0) ||
      (apb_addr == RegFaultStatus && apb_rdata[FsStMismatch]));
  assign ev_selftest_skip = apb_read_ok && ((apb_addr == RegStSkip && apb_rdata != 0) ||
      (apb_addr == RegFaultStatus && apb_rdata[FsStSkip]));

  // Tracking state takes rst_ni synchronously, so the edge that sees rst_ni low still samples
  // the phase that the reset interrupted.
  logic [15:0] index;

  always @(posedge clk_i) begin
    rst_seen <= rst_ni;
    if (!rst_ni) begin
      for (int r = 0; r < NumRings; r++) begin
        ring_priority[r] = '0;
        ring_enable[r] = 1'b0;
        produced[r] = '0;
        next_index[r] = '0;
        published_at[r].delete();
      end
      for (int id = 0; id < 16; id++) begin
        reads_open[id]  = 0;
        writes_open[id] = 0;
      end
      for (int b = 0; b < 4; b++) bank_seen[b] = BankInvalid;
      w_open = 1'b0;
      admission_enable = 1'b0;
      last_record_ring = -1;
      load_bank = -1;
    end else begin
      cycle++;

      // host writes
      if (apb_write_ok) begin
        if (apb_addr == RegCtrl) admission_enable = apb_wdata[0];
        if (apb_addr == RegCbCmd && apb_wdata[31]) begin
          load_bank = int'(apb_wdata[1:0]);
          bank_seen[load_bank] = BankInvalid;
        end
        for (int r = 0; r < NumRings; r++) begin
          if (apb_addr == cover_ring_reg(r, OffRingCtrl)) begin
            ring_enable[r]   = apb_wdata[0];
            ring_priority[r] = apb_wdata[6:4];
          end
          if (apb_addr == cover_ring_reg(r, OffDescCons)) next_index[r] = apb_wdata[15:0];
          if (apb_addr == cover_ring_reg(r, OffDescProd)) begin
            index = produced[r];
            while (index != apb_wdata[15:0] && 16'(apb_wdata[15:0] - index) < 16'h8000) begin
              if (!published_at[r].exists(int'(index))) published_at[r][int'(index)] = cycle;
              index++;
            end
            produced[r] = apb_wdata[15:0];
          end
        end
      end

      // an engine reset clears the ring positions and the enables
      if (ev_eng_rst) begin
        admission_enable = 1'b0;
        load_bank = -1;
        for (int r = 0; r < NumRings; r++) begin
          ring_enable[r] = 1'b0;
          next_index[r]  = '0;
        end
      end

      // bus
      if (axi_req_i.ar_valid && axi_rsp_i.ar_ready) begin
        reads_open[axi_req_i.ar.id]++;
        if (axi_req_i.ar.id == StreamCodebook && load_bank >= 0 && bank_seen[load_bank] == BankInvalid)
          bank_seen[load_bank] = BankLoading;
      end
      if (axi_rsp_i.r_valid && axi_req_i.r_ready && axi_rsp_i.r_last &&
          reads_open[axi_rsp_i.r_id] > 0)
        reads_open[axi_rsp_i.r_id]--;
      if (axi_req_i.aw_valid && axi_rsp_i.aw_ready) writes_open[axi_req_i.aw.id]++;
      if (axi_rsp_i.b_valid && axi_req_i.b_ready && writes_open[axi_rsp_i.b_id] > 0)
        writes_open[axi_rsp_i.b_id]--;
      if (axi_req_i.w_valid && axi_rsp_i.w_ready) w_open = !axi_req_i.w_last;

      // bank states read back
      if (apb_read_ok && apb_addr == RegBankStatus) begin
        for (int b = 0; b < 4; b++) bank_seen[b] = hd_bank_state_e'(apb_rdata[2*b+:2]);
      end

      // records
      if (record_valid_i) begin
        if (16'(record_index_i + 16'd1 - next_index[record_ring_i]) < 16'h8000)
          next_index[record_ring_i] = record_index_i + 16'd1;
        last_record_ring = int'(record_ring_i);
      end
    end
  end

  // corner cases of the requirements
  cp_counter_wrap :
  cover property (@(posedge clk_i) record_valid_i && record_counter_wrap_i);
  cp_low_rank :
  cover property (@(posedge clk_i)
      record_valid_i && record_fault_i == 8'h00 && record_status_i[RecStatusLowRank]);
  cp_plateau :
  cover property (@(posedge clk_i)
      record_valid_i && record_fault_i == 8'h00 && record_even_plateau_i);
  cp_edge_peak :
  cover property (@(posedge clk_i)
      record_valid_i && record_fault_i == 8'h00 && record_edge_i != 8'h00);
  cp_kb_above_n :
  cover property (@(posedge clk_i) record_valid_i && record_fault_i == FaultCfgBasis);

  // record fault codes
  cp_fault_11 :
  cover property (@(posedge clk_i) record_valid_i && record_fault_i == 8'h11);
  cp_fault_12 :
  cover property (@(posedge clk_i) record_valid_i && record_fault_i == 8'h12);
  cp_fault_13 :
  cover property (@(posedge clk_i) record_valid_i && record_fault_i == 8'h13);
  cp_fault_14 :
  cover property (@(posedge clk_i) record_valid_i && record_fault_i == 8'h14);
  cp_fault_15 :
  cover property (@(posedge clk_i) record_valid_i && record_fault_i == 8'h15);
  cp_fault_21 :
  cover property (@(posedge clk_i) record_valid_i && record_fault_i == 8'h21);
  cp_fault_22 :
  cover property (@(posedge clk_i) record_valid_i && record_fault_i == 8'h22);
  cp_fault_23 :
  cover property (@(posedge clk_i) record_valid_i && record_fault_i == 8'h23);
  cp_fault_24 :
  cover property (@(posedge clk_i) record_valid_i && record_fault_i == 8'h24);
  cp_fault_25 :
  cover property (@(posedge clk_i) record_valid_i && record_fault_i == 8'h25);
  cp_fault_31 :
  cover property (@(posedge clk_i) record_valid_i && record_fault_i == 8'h31);
  cp_fault_32 :
  cover property (@(posedge clk_i) record_valid_i && record_fault_i == 8'h32);
  cp_fault_33 :
  cover property (@(posedge clk_i) record_valid_i && record_fault_i == 8'h33);
  cp_fault_34 :
  cover property (@(posedge clk_i) record_valid_i && record_fault_i == 8'h34);
  cp_fault_35 :
  cover property (@(posedge clk_i) record_valid_i && record_fault_i == 8'h35);
  cp_fault_36 :
  cover property (@(posedge clk_i) record_valid_i && record_fault_i == 8'h36);
  cp_fault_41 :
  cover property (@(posedge clk_i) record_valid_i && record_fault_i == 8'h41);
  cp_fault_42 :
  cover property (@(posedge clk_i) record_valid_i && record_fault_i == 8'h42);
  cp_fault_51 :
  cover property (@(posedge clk_i) record_valid_i && record_fault_i == 8'h51);

  // ring arbitration
  cp_ring_priority :
  cover property (@(posedge clk_i) ev_priority);
  cp_ring_round_robin :
  cover property (@(posedge clk_i) ev_round_robin);

  // bank state transitions, any bank
  cp_bank_invalid_loading :
  cover property (@(posedge clk_i) ev_bank_invalid_loading != '0);
  cp_bank_loading_valid :
  cover property (@(posedge clk_i) ev_bank_loading_valid != '0);
  cp_bank_loading_invalid :
  cover property (@(posedge clk_i) ev_bank_loading_invalid != '0);
  cp_bank_valid_invalid :
  cover property (@(posedge clk_i) ev_bank_valid_invalid != '0);

  // each reset in each phase
  cp_rst_idle :
  cover property (@(posedge clk_i) ev_rst && phase == PhaseIdle);
  cp_rst_fetching :
  cover property (@(posedge clk_i) ev_rst && phase == PhaseFetch);
  cp_rst_computing :
  cover property (@(posedge clk_i) ev_rst && phase == PhaseCompute);
  cp_rst_writing :
  cover property (@(posedge clk_i) ev_rst && phase == PhaseWrite);
  cp_eng_rst_idle :
  cover property (@(posedge clk_i) ev_eng_rst && phase == PhaseIdle);
  cp_eng_rst_fetching :
  cover property (@(posedge clk_i) ev_eng_rst && phase == PhaseFetch);
  cp_eng_rst_computing :
  cover property (@(posedge clk_i) ev_eng_rst && phase == PhaseCompute);
  cp_eng_rst_writing :
  cover property (@(posedge clk_i) ev_eng_rst && phase == PhaseWrite);

  // self-test outcomes
  cp_selftest_pass :
  cover property (@(posedge clk_i) ev_selftest_pass);
  cp_selftest_mismatch :
  cover property (@(posedge clk_i) ev_selftest_mismatch);
  cp_selftest_skip :
  cover property (@(posedge clk_i) ev_selftest_skip);

endmodule
