module hd_axi_wr
  import hd_pkg::*;
#(
    parameter hd_cfg_t Cfg = HdCfgLarge
) (
    input logic clk_i,
    input logic rst_ni,
    input logic clear_i,

    // records
    input  logic                            rec_valid_i,
    output logic                            rec_ready_o,
    input  hd_wr_cmd_t                      rec_cmd_i,
    input  logic        [RecordBytes*8-1:0] rec_data_i,
    input  logic                            rec_ext_valid_i,
    input  logic        [ Cfg.AxiDataW-1:0] rec_ext_data_i,
    input  logic                            rec_ext_last_i,
    output logic                            done_valid_o,
    output hd_wr_done_t                     done_o,
    input  logic        [  RetryLimitW-1:0] retry_limit_i,

    // AW channel
    output hd_axi_ax_t aw_o,
    output logic       aw_valid_o,
    input  logic       aw_ready_i,

    // W channel
    output logic [  Cfg.AxiDataW-1:0] w_data_o,
    output logic [Cfg.AxiDataW/8-1:0] w_strb_o,
    output logic                      w_last_o,
    output logic                      w_valid_o,
    input  logic                      w_ready_i,

    // B channel
    input  logic                b_valid_i,
    output logic                b_ready_o,
    input  logic [  AxiIdW-1:0] b_id_i,
    input  logic [AxiRespW-1:0] b_resp_i,

    // age tracking of each write, by record slot
    output logic                     age_start_o,
    output logic [AxiWriteSlotW-1:0] age_start_idx_o,
    output logic                     age_end_o,
    output logic [AxiWriteSlotW-1:0] age_end_idx_o,

    // control and status
    input  logic drain_i,
    input  logic safe_state_i,
    input  logic safe_enter_i,
    output logic idle_o,
    output logic wr_err_o,
    output logic stray_o
);

  localparam int unsigned BusBytes = Cfg.AxiDataW / 8;
  localparam int unsigned SizeW = $clog2(BusBytes);
  localparam int unsigned RecBits = RecordBytes * 8;
  localparam int unsigned BeatsPerRec = RecBits / Cfg.AxiDataW;
  localparam int unsigned ShortBeatW = $clog2(BeatsPerRec);
  localparam int unsigned LongBytes = weights_rec_bytes(Cfg.NumAngles, Cfg.NumCh);
  localparam int unsigned LongBeats = (LongBytes + BusBytes - 1) / BusBytes;
  localparam int unsigned ExtBeats = LongBeats - BeatsPerRec;
  localparam int unsigned ExtBeatW = $clog2(ExtBeats);
  localparam int unsigned ExtWords = AxiWriteSlots << ExtBeatW;
  localparam int unsigned BeatW = $clog2(LongBeats);
  localparam int unsigned NumSlots = AxiWriteSlots;
  localparam int unsigned SlotW = $clog2(NumSlots);
  localparam int unsigned RetryW = $bits(retry_limit_i);
  localparam logic [1:0] AxiBurstIncr = 2'b01;

  typedef enum logic [1:0] {
    SlotFree,
    SlotQueued,
    SlotIssued
  } slot_state_e;

  typedef logic [SlotW-1:0] slot_idx_t;

  logic                             run_q;
  logic                             issue_en;

  // record slots
  slot_state_e                      slot_state_q    [NumSlots];
  hd_wr_cmd_t                       slot_cmd_q      [NumSlots];
  logic        [       RecBits-1:0] slot_data_q     [NumSlots];
  logic        [        RetryW-1:0] slot_retry_q    [NumSlots];
  logic        [      NumSlots-1:0] slot_free;
  logic        [      NumSlots-1:0] slot_issued;
  slot_idx_t                        alloc_idx;
  logic                             accept;

  // beats of long records past their first 64 bytes, by slot
  logic                             fill_q;
  slot_idx_t                        fill_slot_q;
  logic        [      ExtBeatW-1:0] fill_beat_q;
  logic                             fill_end;
  logic                             fresh_in_valid;
  slot_idx_t                        fresh_in;
  logic                             ext_re;
  logic        [ExtBeatW+SlotW-1:0] ext_raddr;
  logic        [  Cfg.AxiDataW-1:0] ext_rdata;

  // issue queues
  logic                             fresh_in_ready;
  logic                             fresh_out_valid;
  logic                             fresh_out_ready;
  slot_idx_t                        fresh_out;
  logic                             retry_in_valid;
  logic                             retry_in_ready;
  logic                             retry_out_valid;
  logic                             retry_out_ready;
  slot_idx_t                        retry_out;
  logic                             issue;
  slot_idx_t                        issue_idx;
  logic        [               1:0] issue_ring;

  // AW register
  hd_axi_ax_t                       aw_q;
  logic                             aw_valid_q;
  slot_idx_t                        aw_slot_q;
  logic                             aw_free;

  // handshakes seen by the B lookup
  logic                             aw_sent_q;
  slot_idx_t                        aw_sent_slot_q;
  logic                             w_sent_q;
  slot_idx_t                        w_sent_slot_q;
  logic        [      NumSlots-1:0] slot_aw_done_q;
  logic        [      NumSlots-1:0] slot_w_done_q;

  // W order and beats
  logic                             wq_in_ready;
  logic                             wq_out_valid;
  logic                             wq_out_ready;
  slot_idx_t                        wq_out;
  logic                             w_active_q;
  slot_idx_t                        w_slot_q;
  logic        [         BeatW-1:0] w_beat_q;
  logic                             w_valid_q;
  logic        [  Cfg.AxiDataW-1:0] w_data_q;
  logic                             w_last_q;
  logic                             w_load;
  slot_idx_t                        w_slot;
  logic        [         BeatW-1:0] w_beat;
  logic        [         BeatW-1:0] w_final;
  logic        [         BeatW-1:0] w_next;

  // B order per ring
  logic        [      NumRings-1:0] ring_in_valid;
  logic        [      NumRings-1:0] ring_in_ready;
  logic        [      NumRings-1:0] ring_out_valid;
  logic        [      NumRings-1:0] ring_out_ready;
  slot_idx_t                        ring_out        [NumRings];

  // B input stage
  logic                             b_valid_q;
  logic        [        AxiIdW-1:0] b_id_q;
  logic        [      AxiRespW-1:0] b_resp_q;
  logic        [               1:0] b_ring;
  logic                             b_hit;
  slot_idx_t                        b_slot;
  logic                             b_err;
  logic                             b_retry;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      run_q <= 1'b0;
    end else begin
      run_q <= 1'b1;
    end
  end

  // the cycle before the safe state issues nothing either, so that no address rises in it
  assign issue_en = run_q && !clear_i && !drain_i && !safe_state_i && !safe_enter_i;

  // slot allocation
  always_comb begin
    alloc_idx = '0;
    for (int i = NumSlots - 1; i >= 0; i--) begin
      if (slot_free[i]) begin
        alloc_idx = SlotW'(i);
      end
    end
  end

  for (genvar i = 0; i < NumSlots; i++) begin : g_slot_flags
    assign slot_free[i]   = (slot_state_q[i] == SlotFree);
    assign slot_issued[i] = (slot_state_q[i] == SlotIssued);
  end

  assign rec_ready_o = issue_en && (|slot_free) && !fill_q;
  assign accept = rec_valid_i && rec_ready_o;

  // a long record joins the queue once its last beat is stored
  assign fill_end = rec_ext_valid_i && rec_ext_last_i;
  assign fresh_in_valid = (accept && !rec_cmd_i.weights) || fill_end;
  assign fresh_in = fill_end ? fill_slot_q : alloc_idx;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fill_q      <= 1'b0;
      fill_slot_q <= '0;
      fill_beat_q <= '0;
    end else if (clear_i) begin
      fill_q      <= 1'b0;
      fill_beat_q <= '0;
    end else if (accept && rec_cmd_i.weights) begin
      fill_q      <= 1'b1;
      fill_slot_q <= alloc_idx;
      fill_beat_q <= '0;
    end else if (rec_ext_valid_i) begin
      fill_q      <= !rec_ext_last_i;
      fill_beat_q <= fill_beat_q + 1'b1;
    end
  end

  hd_ram_1r1w #(
      .Words(ExtWords),
      .Width(Cfg.AxiDataW)
  ) u_ext_ram (
      .clk_i  (clk_i),
      .we_i   (rec_ext_valid_i),
      .waddr_i({fill_slot_q, fill_beat_q}),
      .wdata_i(rec_ext_data_i),
      .re_i   (ext_re),
      .raddr_i(ext_raddr),
      .rdata_o(ext_rdata)
  );

  // every queue holds at most one entry per slot, so it cannot overflow, and its
  // ready is read only by the assertions below
  // verilator lint_off PINCONNECTEMPTY

  // new records in arrival order
  hd_fifo #(
      .T    (slot_idx_t),
      .Depth(NumSlots)
  ) u_fresh_queue (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clear_i    (clear_i || drain_i),
      .in_valid_i (fresh_in_valid),
      .in_ready_o (fresh_in_ready),
      .in_data_i  (fresh_in),
      .out_valid_o(fresh_out_valid),
      .out_ready_i(fresh_out_ready),
      .out_data_o (fresh_out),
      .count_o    ()
  );

  // records waiting for another attempt
  hd_fifo #(
      .T    (slot_idx_t),
      .Depth(NumSlots)
  ) u_retry_queue (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clear_i    (clear_i || drain_i),
      .in_valid_i (retry_in_valid),
      .in_ready_o (retry_in_ready),
      .in_data_i  (b_slot),
      .out_valid_o(retry_out_valid),
      .out_ready_i(retry_out_ready),
      .out_data_o (retry_out),
      .count_o    ()
  );

  // verilator lint_on PINCONNECTEMPTY

  // AW issue, retries first
  assign aw_free = !aw_valid_q || aw_ready_i;
  assign issue = issue_en && aw_free && wq_in_ready && (retry_out_valid || fresh_out_valid);
  assign issue_idx = retry_out_valid ? retry_out : fresh_out;
  assign issue_ring = slot_cmd_q[issue_idx].ring;
  assign retry_out_ready = issue && retry_out_valid;
  assign fresh_out_ready = issue && !retry_out_valid;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aw_valid_q <= 1'b0;
      aw_q       <= '0;
      aw_slot_q  <= '0;
    end else if (clear_i) begin
      aw_valid_q <= 1'b0;
    end else if (issue) begin
      aw_valid_q <= 1'b1;
      aw_slot_q  <= issue_idx;
      aw_q.id    <= AxiIdW'(issue_ring);
      aw_q.addr  <= slot_cmd_q[issue_idx].addr;
      aw_q.len   <= slot_cmd_q[issue_idx].weights ? 8'(LongBeats - 1) : 8'(BeatsPerRec - 1);
      aw_q.size  <= 3'(SizeW);
      aw_q.burst <= AxiBurstIncr;
      aw_q.lock  <= 1'b0;
      aw_q.cache <= 4'b0000;
      aw_q.prot  <= 3'b000;
      aw_q.qos   <= 4'b0000;
    end else if (aw_ready_i) begin
      aw_valid_q <= 1'b0;
    end
  end

  assign aw_o = aw_q;
  assign aw_valid_o = aw_valid_q;

  // W bursts in AW order
  // verilator lint_off PINCONNECTEMPTY
  hd_fifo #(
      .T    (slot_idx_t),
      .Depth(NumSlots)
  ) u_w_queue (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clear_i    (clear_i),
      .in_valid_i (issue),
      .in_ready_o (wq_in_ready),
      .in_data_i  (issue_idx),
      .out_valid_o(wq_out_valid),
      .out_ready_i(wq_out_ready),
      .out_data_o (wq_out),
      .count_o    ()
  );
  // verilator lint_on PINCONNECTEMPTY

  assign w_load = run_q && (!w_valid_q || w_ready_i) && (w_active_q || wq_out_valid);
  assign w_slot = w_active_q ? w_slot_q : wq_out;
  assign w_beat = w_active_q ? w_beat_q : '0;
  assign wq_out_ready = w_load && !w_active_q;
  assign w_final = slot_cmd_q[w_slot].weights ? BeatW'(LongBeats - 1) : BeatW'(BeatsPerRec - 1);
  assign w_next = w_beat + 1'b1;

  // the RAM beat is read one load ahead, so it waits in the RAM's output for its load
  assign ext_re = w_load && (w_beat != w_final) && (w_next >= BeatW'(BeatsPerRec));
  assign ext_raddr = {w_slot, ExtBeatW'(w_next - BeatW'(BeatsPerRec))};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      w_active_q <= 1'b0;
      w_slot_q   <= '0;
      w_beat_q   <= '0;
      w_valid_q  <= 1'b0;
      w_last_q   <= 1'b0;
    end else if (clear_i) begin
      w_active_q <= 1'b0;
      w_valid_q  <= 1'b0;
      w_last_q   <= 1'b0;
    end else if (w_load) begin
      w_valid_q  <= 1'b1;
      w_last_q   <= (w_beat == w_final);
      w_active_q <= (w_beat != w_final);
      w_slot_q   <= w_slot;
      w_beat_q   <= w_next;
    end else if (w_ready_i) begin
      w_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (w_load) begin
      if (w_beat < BeatW'(BeatsPerRec)) begin
        w_data_q <= slot_data_q[w_slot][w_beat[ShortBeatW-1:0]*Cfg.AxiDataW+:Cfg.AxiDataW];
      end else begin
        w_data_q <= ext_rdata;
      end
    end
  end

  // A write is outstanding for its B once its AW and its last W beat have been accepted. Both
  // handshakes reach the slot flags one cycle late, in step with the B input register, so that a
  // B response sent before or with either handshake finds no write and is stray.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aw_sent_q      <= 1'b0;
      aw_sent_slot_q <= '0;
      w_sent_q       <= 1'b0;
      w_sent_slot_q  <= '0;
    end else if (clear_i) begin
      aw_sent_q <= 1'b0;
      w_sent_q  <= 1'b0;
    end else begin
      aw_sent_q      <= aw_valid_q && aw_ready_i;
      aw_sent_slot_q <= aw_slot_q;
      w_sent_q       <= w_valid_q && w_ready_i && w_last_q;
      w_sent_slot_q  <= w_slot_q;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_aw_done_q <= '0;
      slot_w_done_q  <= '0;
    end else if (clear_i) begin
      slot_aw_done_q <= '0;
      slot_w_done_q  <= '0;
    end else begin
      if (aw_sent_q) begin
        slot_aw_done_q[aw_sent_slot_q] <= 1'b1;
      end
      if (w_sent_q) begin
        slot_w_done_q[w_sent_slot_q] <= 1'b1;
      end
      if (issue) begin
        slot_aw_done_q[issue_idx] <= 1'b0;
        slot_w_done_q[issue_idx]  <= 1'b0;
      end
    end
  end

  assign w_data_o  = w_data_q;
  assign w_strb_o  = '1;
  assign w_last_o  = w_last_q;
  assign w_valid_o = w_valid_q;

  // B order per ring
  for (genvar r = 0; r < NumRings; r++) begin : g_ring
    assign ring_in_valid[r]  = issue && (issue_ring == 2'(r));
    assign ring_out_ready[r] = b_hit && (b_ring == 2'(r));

    // verilator lint_off PINCONNECTEMPTY
    hd_fifo #(
        .T    (slot_idx_t),
        .Depth(NumSlots)
    ) u_ring_queue (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .clear_i    (clear_i),
        .in_valid_i (ring_in_valid[r]),
        .in_ready_o (ring_in_ready[r]),
        .in_data_i  (issue_idx),
        .out_valid_o(ring_out_valid[r]),
        .out_ready_i(ring_out_ready[r]),
        .out_data_o (ring_out[r]),
        .count_o    ()
    );
    // verilator lint_on PINCONNECTEMPTY
  end

  // B input stage
  assign b_ready_o = run_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      b_valid_q <= 1'b0;
      b_id_q    <= '0;
      b_resp_q  <= '0;
    end else begin
      b_valid_q <= b_valid_i && b_ready_o;
      b_id_q    <= b_id_i;
      b_resp_q  <= b_resp_i;
    end
  end

  assign b_ring = b_id_q[1:0];
  assign b_hit = b_valid_q && (b_id_q < AxiIdW'(NumRings)) && ring_out_valid[b_ring] &&
      slot_aw_done_q[b_slot] && slot_w_done_q[b_slot];
  assign b_slot = ring_out[b_ring];
  assign b_err = (b_resp_q != AxiRespOkay);
  assign b_retry = b_hit && b_err && !drain_i && (slot_retry_q[b_slot] < retry_limit_i);
  assign retry_in_valid = b_retry;

  // slot states, where records left queued by a drain wait for the clear that ends it
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int i = 0; i < NumSlots; i++) begin
        slot_state_q[i] <= SlotFree;
        slot_cmd_q[i]   <= '0;
        slot_retry_q[i] <= '0;
      end
    end else if (clear_i) begin
      for (int i = 0; i < NumSlots; i++) begin
        slot_state_q[i] <= SlotFree;
      end
    end else begin
      if (accept) begin
        slot_state_q[alloc_idx] <= SlotQueued;
        slot_cmd_q[alloc_idx]   <= rec_cmd_i;
        slot_retry_q[alloc_idx] <= '0;
      end

      if (issue) begin
        slot_state_q[issue_idx] <= SlotIssued;
      end

      if (b_hit) begin
        if (b_retry) begin
          slot_state_q[b_slot] <= SlotQueued;
          slot_retry_q[b_slot] <= slot_retry_q[b_slot] + 1'b1;
        end else begin
          slot_state_q[b_slot] <= SlotFree;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (accept) begin
      slot_data_q[alloc_idx] <= rec_data_i;
    end
  end

  // done reports and faults
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      done_valid_o <= 1'b0;
      done_o       <= '0;
      wr_err_o     <= 1'b0;
    end else if (clear_i) begin
      done_valid_o <= 1'b0;
      wr_err_o     <= 1'b0;
    end else begin
      done_valid_o <= b_hit && !b_retry && !drain_i;
      done_o.ring  <= slot_cmd_q[b_slot].ring;
      done_o.tag   <= slot_cmd_q[b_slot].tag;
      done_o.ok    <= !b_err;
      wr_err_o     <= b_hit && b_err;
    end
  end

  // a response of no outstanding write, also around the clear
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stray_o <= 1'b0;
    end else begin
      stray_o <= b_valid_q && !b_hit;
    end
  end

  assign idle_o = !(|slot_issued) && !w_active_q && !w_valid_q && !wq_out_valid && !fill_q;

  assign age_start_o = issue;
  assign age_start_idx_o = issue_idx;
  assign age_end_o = b_hit;
  assign age_end_idx_o = b_slot;

`ifndef SYNTHESIS
  logic [7:0] w_count_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      w_count_q <= '0;
    end else if (clear_i) begin
      w_count_q <= '0;
    end else if (w_valid_o && w_ready_i) begin
      w_count_q <= w_last_o ? '0 : w_count_q + 1'b1;
    end
  end

  a_aw_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni || clear_i)
    !clear_i && aw_valid_o && !aw_ready_i |=> aw_valid_o && $stable(
      aw_o
  ));

  a_w_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni || clear_i)
    !clear_i && w_valid_o && !w_ready_i |=> w_valid_o && $stable(
      w_data_o
  ) && $stable(
      w_last_o
  ));

  a_w_count :
  assert property (@(posedge clk_i) disable iff (!rst_ni || clear_i)
    w_valid_o && w_ready_i |-> (w_last_o == (w_count_q == (slot_cmd_q[w_slot_q].weights ?
        8'(LongBeats - 1) : 8'(BeatsPerRec - 1)))));

  a_rec_aligned :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    accept |-> (rec_cmd_i.addr[SizeW-1:0] == '0));

  a_issue_queued :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    issue |-> (slot_state_q[issue_idx] == SlotQueued));

  a_b_slot_issued :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    b_hit |-> (slot_state_q[b_slot] == SlotIssued));

  a_w_queue_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) issue |-> wq_in_ready);

  a_fresh_queue_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) fresh_in_valid |-> fresh_in_ready);

  a_one_fresh_source :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(accept && fill_end));

  a_ext_in_fill :
  assert property (@(posedge clk_i) disable iff (!rst_ni || clear_i) rec_ext_valid_i |-> fill_q);

  a_ext_last_beat :
  assert property (@(posedge clk_i) disable iff (!rst_ni || clear_i)
    rec_ext_valid_i |-> rec_ext_last_i == (fill_beat_q == ExtBeatW'(ExtBeats - 1)));

  a_ext_read_issued :
  assert property (@(posedge clk_i) disable iff (!rst_ni || clear_i)
    ext_re |-> slot_state_q[w_slot] == SlotIssued && slot_cmd_q[w_slot].weights);

  a_fill_slot_queued :
  assert property (@(posedge clk_i) disable iff (!rst_ni || clear_i)
    fill_q |-> slot_state_q[fill_slot_q] == SlotQueued);

  a_long_fits :
  assert property (@(posedge clk_i) 1'b1 |-> (LongBeats <= AxiMaxBurstBeats) && (ExtBeats >= 1));

  a_retry_queue_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) retry_in_valid |-> retry_in_ready);

  a_ring_queue_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (ring_in_valid & ~ring_in_ready) == '0);
`endif

endmodule
