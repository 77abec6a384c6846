module hd_qr_shadow
  import hd_pkg::*;
  import hd_qr_pkg::*;
#(
    parameter hd_cfg_t Cfg = HdCfgLarge,
    parameter int unsigned TokenDepth = 4
) (
    input logic clk_i,
    input logic rst_ni,
    input logic clear_i,

    input hd_qr_shadow_wr_t [Cfg.QrProcs-1:0] shadow_i,

    input logic reserve_i,
    input logic reserve_bank_i,
    output logic [NumBanks-1:0] reserved_o,

    input logic token_valid_i,
    output logic token_ready_o,
    input hd_job_t token_i,

    output logic qh_valid_o,
    input logic qh_ready_i,
    output hd_job_t qh_job_o,
    output hd_cplx_qh_t [Cfg.NumCh-1:0] qh_row_o,
    output logic [QrW-1:0] qh_rdiag_o,
    output logic qh_row_valid_o,
    output logic qh_first_o,
    output logic qh_last_o,

    output logic busy_o
);

  localparam int unsigned Procs = Cfg.QrProcs;
  localparam int unsigned PtrW = $clog2(Procs);
  localparam int unsigned TokenCountW = $clog2(TokenDepth + 1);
  localparam int unsigned RankW = KbW;

  typedef enum logic [1:0] {
    RankCollect,
    RankScale,
    RankCompare,
    RankReady
  } rank_step_e;

  // entry rounded to the output word
  localparam logic signed [QrW:0] QhMax = (QrW + 1)'((1 << (QhW - 1)) - 1);
  localparam logic signed [QrW:0] QhRound = (QrW + 1)'(QhHalf);

  function automatic logic signed [QhW-1:0] round_qh(logic signed [QrW-1:0] value);
    logic signed [QrW:0] rounded;
    rounded = ((QrW + 1)'(value) + QhRound) >>> QhDrop;
    if (rounded > QhMax) begin
      return QhW'(QhMax);
    end else if (rounded < -QhMax) begin
      return QhW'(-QhMax);
    end
    return QhW'(rounded);
  endfunction

  // shadow rows, one bank per job in flight
  logic [Procs-1:0] full_q[NumBanks];
  logic [Procs-1:0] ok_q[NumBanks];
  logic [QrW-1:0] rdiag_q[NumBanks][Procs];
  hd_cplx_qh_t [Cfg.NumCh-1:0] row_q[NumBanks][Procs];
  logic [NumBanks-1:0] reserved_q;
  logic pop;
  logic release_bank;
  logic [PtrW-1:0] ptr_q;
  logic bank_q;

  for (genvar b = 0; b < NumBanks; b++) begin : gen_bank
    for (genvar k = 0; k < Procs; k++) begin : gen_row
      logic selected;

      assign selected = (shadow_i[k].bank == 1'(b));

      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          full_q[b][k]  <= 1'b0;
          ok_q[b][k]    <= 1'b0;
          rdiag_q[b][k] <= '0;
          row_q[b][k]   <= '0;
        end else if (clear_i) begin
          full_q[b][k] <= 1'b0;
        end else begin
          if (selected && shadow_i[k].start) begin
            ok_q[b][k]    <= shadow_i[k].row_ok;
            rdiag_q[b][k] <= shadow_i[k].rdiag;
            row_q[b][k]   <= '0;
          end
          if (selected && shadow_i[k].write && shadow_i[k].row_ok
              && (shadow_i[k].index < ColW'(Cfg.NumCh))) begin
            row_q[b][k][shadow_i[k].index] <= '{
                re: round_qh(shadow_i[k].value.re),
                im: round_qh(shadow_i[k].value.im)
            };
          end
          if (selected && shadow_i[k].done) begin
            full_q[b][k] <= 1'b1;
          end else if (pop && (bank_q == 1'(b)) && (ptr_q == PtrW'(k))) begin
            full_q[b][k] <= 1'b0;
          end
        end
      end
    end

    // a bank is held from the last basis row of its job until the last row of Q^H leaves
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        reserved_q[b] <= 1'b0;
      end else if (clear_i) begin
        reserved_q[b] <= 1'b0;
      end else if (reserve_i && (reserve_bank_i == 1'(b))) begin
        reserved_q[b] <= 1'b1;
      end else if (release_bank && (bank_q == 1'(b))) begin
        reserved_q[b] <= 1'b0;
      end
    end
  end

  assign reserved_o = reserved_q;

  // job tokens in order
  logic head_valid;
  logic head_pop;
  hd_job_t head;
  logic [TokenCountW-1:0] token_count;

  hd_fifo #(
      .T    (hd_job_t),
      .Depth(TokenDepth)
  ) u_tokens (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clear_i    (clear_i),
      .in_valid_i (token_valid_i),
      .in_ready_o (token_ready_o),
      .in_data_i  (token_i),
      .out_valid_o(head_valid),
      .out_ready_i(head_pop),
      .out_data_o (head),
      .count_o    (token_count)
  );

  // drain sequence
  logic head_fault;
  logic [PtrW:0] head_kb;
  logic is_last;
  logic row_ready;
  logic source_valid;
  logic load;
  logic out_valid_q;
  rank_step_e step_q;

  assign head_fault = (head.fault != FaultNone);

  always_comb begin
    head_kb = (PtrW + 1)'(head.num_basis);
    if (head.num_basis == '0) begin
      head_kb = 1;
    end else if (int'(head.num_basis) > int'(Procs)) begin
      head_kb = (PtrW + 1)'(Procs);
    end
  end

  assign is_last = ({1'b0, ptr_q} == head_kb - 1'b1);
  assign row_ready = full_q[bank_q][ptr_q];
  assign source_valid = head_valid
      && (head_fault || (row_ready && (!is_last || (step_q == RankReady))));
  assign load = source_valid && (!out_valid_q || qh_ready_i);
  assign pop = load && !head_fault;
  assign head_pop = load && (head_fault || is_last);
  assign release_bank = head_pop && !head_fault;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ptr_q  <= '0;
      bank_q <= 1'b0;
    end else if (clear_i) begin
      ptr_q  <= '0;
      bank_q <= 1'b0;
    end else if (head_pop) begin
      ptr_q <= '0;
      if (release_bank) begin
        bank_q <= !bank_q;
      end
    end else if (load) begin
      ptr_q <= ptr_q + 1'b1;
    end
  end

  // rank of the job, formed before its last row leaves
  logic [QrW-1:0] rank_diag_q[Procs];
  logic [QrW-1:0] max_q;
  logic [QrW-1:0] max_final_q;
  logic [QrW-1:0] threshold_q;
  logic [Procs-1:0] counted_q;
  logic [QrW-1:0] threshold;
  logic [RankW-1:0] rank;
  logic [QrW-1:0] head_rdiag;
  logic [RatioW-1:0] rank_frac_q;
  logic [QrW-1:0] rank_floor_q;

  assign head_rdiag = rdiag_q[bank_q][ptr_q];
  assign threshold  = QrW'(((QrW + RatioW)'(rank_frac_q) * (QrW + RatioW)'(max_final_q)) >> RatioW);

  always_comb begin
    rank = '0;
    for (int k = 0; k < Procs; k++) begin
      rank = rank + RankW'(counted_q[k]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      step_q       <= RankCollect;
      max_q        <= '0;
      max_final_q  <= '0;
      rank_frac_q  <= '0;
      rank_floor_q <= '0;
      threshold_q  <= '0;
      counted_q    <= '0;
      for (int k = 0; k < Procs; k++) begin
        rank_diag_q[k] <= '0;
      end
    end else if (clear_i) begin
      step_q <= RankCollect;
      max_q  <= '0;
    end else begin
      if (head_pop) begin
        step_q <= RankCollect;
        max_q  <= '0;
      end else if (pop) begin
        if (head_rdiag > max_q) begin
          max_q <= head_rdiag;
        end
        rank_diag_q[ptr_q] <= head_rdiag;
      end

      if (head_valid && !head_fault && is_last && row_ready) begin
        unique case (step_q)
          RankCollect: begin
            max_final_q <= (head_rdiag > max_q) ? head_rdiag : max_q;
            rank_frac_q <= head.rank_frac;
            rank_floor_q <= head.rank_floor;
            rank_diag_q[ptr_q] <= head_rdiag;
            step_q <= RankScale;
          end
          RankScale: begin
            threshold_q <= threshold;
            step_q <= RankCompare;
          end
          RankCompare: begin
            for (int k = 0; k < Procs; k++) begin
              counted_q[k] <= ((PtrW + 1)'(k) < head_kb)
                  && (rank_diag_q[k] >= rank_floor_q)
                  && (rank_diag_q[k] >= threshold_q);
            end
            step_q <= RankReady;
          end
          default: ;
        endcase
      end
    end
  end

  // output register
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q    <= 1'b0;
      qh_job_o       <= '0;
      qh_row_o       <= '0;
      qh_rdiag_o     <= '0;
      qh_row_valid_o <= 1'b0;
      qh_first_o     <= 1'b0;
      qh_last_o      <= 1'b0;
    end else if (clear_i) begin
      out_valid_q <= 1'b0;
    end else if (load) begin
      out_valid_q <= 1'b1;
      qh_job_o    <= head;
      qh_first_o  <= head_fault || (ptr_q == '0);
      qh_last_o   <= head_fault || is_last;
      if (head_fault) begin
        qh_row_o       <= '0;
        qh_rdiag_o     <= '0;
        qh_row_valid_o <= 1'b0;
      end else begin
        qh_row_o       <= row_q[bank_q][ptr_q];
        qh_rdiag_o     <= head_rdiag;
        qh_row_valid_o <= ok_q[bank_q][ptr_q];
        if (is_last) begin
          qh_job_o.rank     <= rank;
          qh_job_o.low_rank <= ((PtrW + 1)'(rank) < head_kb);
        end
      end
    end else if (qh_ready_i) begin
      out_valid_q <= 1'b0;
    end
  end

  assign qh_valid_o = out_valid_q;
  assign busy_o = (token_count != '0) || out_valid_q;

`ifndef SYNTHESIS
  a_qh_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni || clear_i)
    !clear_i && qh_valid_o && !qh_ready_i |=> qh_valid_o && $stable(
      {qh_job_o, qh_row_o, qh_rdiag_o, qh_row_valid_o, qh_first_o, qh_last_o}
  ));

  a_qh_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(
      {qh_valid_o, qh_job_o, qh_row_o, qh_rdiag_o, qh_row_valid_o, qh_first_o, qh_last_o}
  ));

  a_rank_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni || clear_i)
    qh_valid_o && qh_last_o |-> (PtrW + 1)'(qh_job_o.rank) <= (PtrW + 1)'(Procs));

  a_token_push :
  assert property (@(posedge clk_i) disable iff (!rst_ni || clear_i)
    token_valid_i |-> token_ready_o);

  a_reserve_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni || clear_i)
    reserve_i |-> !reserved_q[reserve_bank_i]);

  a_drain_full :
  assert property (@(posedge clk_i) disable iff (!rst_ni || clear_i)
    pop |-> reserved_q[bank_q] && full_q[bank_q][ptr_q]);

  // every shadow row receives each Q^H entry of its row exactly once before it is marked full
  for (genvar k = 0; k < Procs; k++) begin : gen_check
    logic [ColW:0] written_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        written_q <= '0;
      end else if (shadow_i[k].start) begin
        written_q <= '0;
      end else if (shadow_i[k].write) begin
        written_q <= written_q + 1'b1;
      end
    end

    a_no_overwrite :
    assert property (@(posedge clk_i) disable iff (!rst_ni || clear_i)
      shadow_i[k].start || shadow_i[k].write || shadow_i[k].done
      |-> !full_q[shadow_i[k].bank][k] && reserved_q[shadow_i[k].bank]);

    a_row_complete :
    assert property (@(posedge clk_i) disable iff (!rst_ni || clear_i)
      shadow_i[k].done |-> shadow_i[k].write && (written_q == (ColW + 1)'(shadow_i[k].index)));
  end
`endif

endmodule
