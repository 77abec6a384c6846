module hd_axi_rd
  import hd_pkg::*;
#(
    parameter hd_cfg_t Cfg = HdCfgLarge
) (
    input logic clk_i,
    input logic rst_ni,
    input logic clear_i,

    // commands
    input  logic       cmd_valid_i,
    output logic       cmd_ready_o,
    input  hd_rd_cmd_t cmd_i,

    // AR channel
    output hd_axi_ax_t ar_o,
    output logic       ar_valid_o,
    input  logic       ar_ready_i,

    // R channel
    input  logic                    r_valid_i,
    output logic                    r_ready_o,
    input  logic [      AxiIdW-1:0] r_id_i,
    input  logic [Cfg.AxiDataW-1:0] r_data_i,
    input  logic [    AxiRespW-1:0] r_resp_i,
    input  logic                    r_last_i,

    // routed beats
    output logic                           beat_valid_o,
    output hd_rd_beat_t                    beat_o,
    output logic        [Cfg.AxiDataW-1:0] beat_data_o,

    // age tracking of each burst
    input  logic [AxiOutIdxW-1:0] age_idx_i,
    output logic                  age_start_o,
    output logic                  age_end_o,
    output logic [AxiOutIdxW-1:0] age_end_idx_o,

    // control and status
    input  logic drain_i,
    input  logic safe_state_i,
    input  logic safe_enter_i,
    output logic idle_o,
    output logic rd_err_o,
    output logic stray_o
);

  localparam int unsigned BusBytes = Cfg.AxiDataW / 8;
  localparam int unsigned SizeW = $clog2(BusBytes);
  localparam int unsigned PageBytes = 4096;
  localparam int unsigned PageW = $clog2(PageBytes);
  localparam int unsigned PageBeatW = PageW - SizeW + 1;
  localparam int unsigned BeatsW = $bits(cmd_i.beats);
  localparam int unsigned LenW = $clog2(AxiMaxBurstBeats);
  localparam int unsigned NumEntries = AxiMaxOutstanding;
  localparam int unsigned EntryW = $clog2(NumEntries);
  localparam int unsigned NumIds = 2 ** AxiIdW;
  localparam int unsigned CountW = $clog2(NumEntries + 1);
  localparam logic [1:0] AxiBurstIncr = 2'b01;

  typedef struct packed {
    hd_rd_tag_t tag;
    logic [AxiOutIdxW-1:0] age_idx;
    logic cmd_first;
    logic cmd_last;
    logic [LenW-1:0] len;
  } entry_t;

  logic                          run_q;
  logic                          issue_en;

  // command queue
  logic                          queue_in_valid;
  logic                          queue_in_ready;
  logic                          queue_out_valid;
  logic                          queue_out_ready;
  hd_rd_cmd_t                    queue_out;

  // burst splitter
  logic                          cur_valid_q;
  hd_rd_tag_t                    cur_tag_q;
  logic       [    AxiAddrW-1:0] cur_addr_q;
  logic       [      BeatsW-1:0] cur_left_q;
  logic                          cur_first_q;
  logic       [   PageBeatW-1:0] page_left;
  logic       [      BeatsW-1:0] burst_beats;
  logic                          burst_last;
  logic                          issue;

  // AR register and accepted burst
  hd_axi_ax_t                    ar_q;
  logic                          ar_valid_q;
  entry_t                        ar_entry_q;
  logic                          ar_free;
  logic                          ar_accept;
  logic                          grant_valid_q;
  entry_t                        grant_entry_q;

  // outstanding table
  logic       [  NumEntries-1:0] entry_valid_q;
  entry_t                        entry_q         [NumEntries];
  logic       [      EntryW-1:0] entry_next_q    [NumEntries];
  logic       [      EntryW-1:0] head_q          [    NumIds];
  logic       [      EntryW-1:0] tail_q          [    NumIds];
  logic       [      CountW-1:0] id_count_q      [    NumIds];
  logic       [        LenW-1:0] beat_count_q    [    NumIds];
  logic       [      CountW-1:0] held_q;
  logic                          table_full;
  logic       [      EntryW-1:0] alloc_idx;
  logic       [      AxiIdW-1:0] alloc_id;

  // R input stage
  logic                          r_valid_q;
  logic       [      AxiIdW-1:0] r_id_q;
  logic       [Cfg.AxiDataW-1:0] r_data_q;
  logic       [    AxiRespW-1:0] r_resp_q;
  logic                          r_last_q;

  // lookup
  logic                          hit;
  logic       [      EntryW-1:0] hit_idx;
  entry_t                        hit_entry;
  logic       [        LenW-1:0] hit_beat;
  logic                          burst_end;
  logic                          pop;
  logic                          beat_err;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      run_q <= 1'b0;
    end else begin
      run_q <= 1'b1;
    end
  end

  // the cycle before the safe state issues nothing either, so that no address rises in it
  assign issue_en = run_q && !clear_i && !drain_i && !safe_state_i && !safe_enter_i;

  // command queue
  assign queue_in_valid = cmd_valid_i && issue_en;
  assign cmd_ready_o = queue_in_ready && issue_en;

  // the fill level is not needed
  // verilator lint_off PINCONNECTEMPTY
  hd_fifo #(
      .T    (hd_rd_cmd_t),
      .Depth(2)
  ) u_cmd_queue (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clear_i    (clear_i || drain_i),
      .in_valid_i (queue_in_valid),
      .in_ready_o (queue_in_ready),
      .in_data_i  (cmd_i),
      .out_valid_o(queue_out_valid),
      .out_ready_i(queue_out_ready),
      .out_data_o (queue_out),
      .count_o    ()
  );
  // verilator lint_on PINCONNECTEMPTY

  // burst length, limited by the command, the burst cap and the 4 KB page
  assign page_left = PageBeatW'(PageBytes / BusBytes) - PageBeatW'(cur_addr_q[PageW-1:SizeW]);

  always_comb begin
    burst_beats = cur_left_q;
    if (burst_beats > BeatsW'(AxiMaxBurstBeats)) begin
      burst_beats = BeatsW'(AxiMaxBurstBeats);
    end
    if (burst_beats > BeatsW'(page_left)) begin
      burst_beats = BeatsW'(page_left);
    end
  end

  assign burst_last = (burst_beats == cur_left_q);
  assign ar_free = !ar_valid_q || ar_ready_i;
  assign issue = cur_valid_q && issue_en && ar_free && !table_full;
  assign queue_out_ready = !cur_valid_q || (issue && burst_last);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cur_valid_q <= 1'b0;
      cur_tag_q   <= '0;
      cur_addr_q  <= '0;
      cur_left_q  <= '0;
      cur_first_q <= 1'b0;
    end else if (clear_i || drain_i) begin
      cur_valid_q <= 1'b0;
      cur_first_q <= 1'b0;
    end else if (queue_out_valid && queue_out_ready) begin
      cur_valid_q <= 1'b1;
      cur_tag_q   <= queue_out.tag;
      cur_addr_q  <= queue_out.addr;
      cur_left_q  <= queue_out.beats;
      cur_first_q <= 1'b1;
    end else if (issue) begin
      cur_valid_q <= !burst_last;
      cur_addr_q  <= cur_addr_q + (AxiAddrW'(burst_beats) << SizeW);
      cur_left_q  <= cur_left_q - burst_beats;
      cur_first_q <= 1'b0;
    end
  end

  // AR register
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ar_valid_q <= 1'b0;
      ar_q       <= '0;
      ar_entry_q <= '0;
    end else if (clear_i) begin
      ar_valid_q <= 1'b0;
    end else if (issue) begin
      ar_valid_q <= 1'b1;
      ar_entry_q <= '{
          tag: cur_tag_q,
          age_idx: age_idx_i,
          cmd_first: cur_first_q,
          cmd_last: burst_last,
          len: LenW'(burst_beats - 1'b1)
      };
      ar_q.id <= cur_tag_q.stream;
      ar_q.addr <= cur_addr_q;
      ar_q.len <= 8'(burst_beats - 1'b1);
      ar_q.size <= 3'(SizeW);
      ar_q.burst <= AxiBurstIncr;
      ar_q.lock <= 1'b0;
      ar_q.cache <= 4'b0000;
      ar_q.prot <= 3'b000;
      ar_q.qos <= 4'b0000;
    end else if (ar_ready_i) begin
      ar_valid_q <= 1'b0;
    end
  end

  assign ar_o = ar_q;
  assign ar_valid_o = ar_valid_q;
  assign ar_accept = ar_valid_q && ar_ready_i;

  // An accepted burst enters the table one cycle after its handshake, in step with the R input
  // register, so that an R beat sent before or with the handshake finds no entry and is stray.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      grant_valid_q <= 1'b0;
      grant_entry_q <= '0;
    end else if (clear_i) begin
      grant_valid_q <= 1'b0;
    end else begin
      grant_valid_q <= ar_accept;
      if (ar_accept) begin
        grant_entry_q <= ar_entry_q;
      end
    end
  end

  // bursts held in the table, the AR register and the grant stage
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_q <= '0;
    end else if (clear_i) begin
      held_q <= '0;
    end else if (issue && !pop) begin
      held_q <= held_q + 1'b1;
    end else if (pop && !issue) begin
      held_q <= held_q - 1'b1;
    end
  end

  assign table_full = (held_q == CountW'(NumEntries));

  // free entry

  always_comb begin
    alloc_idx = '0;
    for (int i = NumEntries - 1; i >= 0; i--) begin
      if (!entry_valid_q[i]) begin
        alloc_idx = EntryW'(i);
      end
    end
  end

  assign alloc_id  = grant_entry_q.tag.stream;

  // R input stage
  assign r_ready_o = run_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      r_valid_q <= 1'b0;
      r_id_q    <= '0;
      r_resp_q  <= '0;
      r_last_q  <= 1'b0;
    end else begin
      r_valid_q <= r_valid_i && r_ready_o;
      r_id_q    <= r_id_i;
      r_resp_q  <= r_resp_i;
      r_last_q  <= r_last_i;
    end
  end

  always_ff @(posedge clk_i) begin
    r_data_q <= r_data_i;
  end

  // lookup by ID, oldest burst of the ID first
  assign hit = r_valid_q && (id_count_q[r_id_q] != '0);
  assign hit_idx = head_q[r_id_q];
  assign hit_entry = entry_q[hit_idx];
  assign hit_beat = beat_count_q[r_id_q];
  assign burst_end = (hit_beat == hit_entry.len);
  assign pop = hit && burst_end;
  assign beat_err = (r_resp_q != AxiRespOkay);

  // outstanding table
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      entry_valid_q <= '0;
      for (int i = 0; i < NumEntries; i++) begin
        entry_q[i]      <= '0;
        entry_next_q[i] <= '0;
      end
      for (int i = 0; i < NumIds; i++) begin
        head_q[i]       <= '0;
        tail_q[i]       <= '0;
        id_count_q[i]   <= '0;
        beat_count_q[i] <= '0;
      end
    end else if (clear_i) begin
      entry_valid_q <= '0;
      for (int i = 0; i < NumIds; i++) begin
        id_count_q[i]   <= '0;
        beat_count_q[i] <= '0;
      end
    end else begin
      // retire a beat
      if (hit) begin
        beat_count_q[r_id_q] <= burst_end ? '0 : hit_beat + 1'b1;
      end
      if (pop) begin
        entry_valid_q[hit_idx] <= 1'b0;
        head_q[r_id_q] <= entry_next_q[hit_idx];
      end

      // allocate after the handshake, linked behind the last burst of the same ID
      if (grant_valid_q) begin
        entry_valid_q[alloc_idx] <= 1'b1;
        entry_q[alloc_idx] <= grant_entry_q;
        tail_q[alloc_id] <= alloc_idx;
        // when the only burst of the ID retires in this cycle, its next pointer is stale, so
        // the new entry becomes the head directly
        if ((id_count_q[alloc_id] == '0) ||
            (pop && (r_id_q == alloc_id) && (id_count_q[alloc_id] == CountW'(1)))) begin
          head_q[alloc_id] <= alloc_idx;
        end else begin
          entry_next_q[tail_q[alloc_id]] <= alloc_idx;
        end
      end

      // per-ID counts
      for (int i = 0; i < NumIds; i++) begin
        if (grant_valid_q && (alloc_id == AxiIdW'(i)) && !(pop && (r_id_q == AxiIdW'(i)))) begin
          id_count_q[i] <= id_count_q[i] + 1'b1;
        end else if (pop && (r_id_q == AxiIdW'(i)) &&
                     !(grant_valid_q && (alloc_id == AxiIdW'(i)))) begin
          id_count_q[i] <= id_count_q[i] - 1'b1;
        end
      end
    end
  end

  // routed beat and faults
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beat_valid_o <= 1'b0;
      beat_o       <= '0;
      rd_err_o     <= 1'b0;
    end else if (clear_i) begin
      beat_valid_o <= 1'b0;
      rd_err_o     <= 1'b0;
    end else begin
      beat_valid_o <= hit && !drain_i;
      beat_o.tag   <= hit_entry.tag;
      beat_o.first <= hit_entry.cmd_first && (hit_beat == '0);
      beat_o.last  <= hit_entry.cmd_last && burst_end;
      beat_o.err   <= beat_err;
      rd_err_o     <= hit && beat_err;
    end
  end

  // a beat of no outstanding burst, or an R_LAST off the requested length, also around the clear
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stray_o <= 1'b0;
    end else begin
      stray_o <= (r_valid_q && !hit) || (hit && (r_last_q != burst_end));
    end
  end

  always_ff @(posedge clk_i) begin
    beat_data_o <= r_data_q;
  end

  assign idle_o = !(|entry_valid_q) && !ar_valid_q && !grant_valid_q;

  assign age_start_o = issue;
  assign age_end_o = pop;
  assign age_end_idx_o = hit_entry.age_idx;

`ifndef SYNTHESIS
  a_ar_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni || clear_i)
    !clear_i && ar_valid_o && !ar_ready_i |=> ar_valid_o && $stable(
      ar_o
  ));

  a_ar_in_page :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    ar_valid_o |-> (32'(ar_o.addr[PageW-1:0]) + (32'(ar_o.len) + 32'd1) * BusBytes) <= PageBytes);

  a_ar_aligned :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    ar_valid_o |-> (ar_o.addr[SizeW-1:0] == '0));

  a_ar_max_len :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    ar_valid_o |-> (ar_o.len < 8'(AxiMaxBurstBeats)));

  a_table_no_overflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni) grant_valid_q |-> !(&entry_valid_q));

  a_held_count :
  assert property (@(posedge clk_i) disable iff (!rst_ni) held_q == CountW'($countones(
      entry_valid_q
  ) + 32'(ar_valid_q) + 32'(grant_valid_q)));

  a_cmd_not_empty :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    cmd_valid_i && cmd_ready_o |-> (cmd_i.beats != '0));

  a_cmd_aligned :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    cmd_valid_i && cmd_ready_o |-> (cmd_i.addr[SizeW-1:0] == '0));

  a_cmd_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni || clear_i || drain_i)
    cmd_valid_i && !cmd_ready_o && issue_en |=> cmd_valid_i);
`endif

endmodule
