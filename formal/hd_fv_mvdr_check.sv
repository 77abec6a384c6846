module hd_fv_mvdr_check
  import hd_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic clear_i,
    input logic fac_valid_i,
    input logic fac_ready_o,
    input hd_fac_t fac_i,
    input logic result_valid_i,
    input logic result_ready_o,
    input hd_job_t result_job_i,
    input logic wres_valid_o,
    input logic wres_ready_i,
    input hd_job_t wres_job_o,
    input logic head_pop,
    input logic fac_release,
    input logic fac_empty,
    input logic [WeightSeqW-1:0] fac_seq,
    input logic fac_rd_en
);

  // the input queue, the job at work and the result register hold four tokens
  localparam int unsigned TokenDepth = 4;
  localparam int unsigned TokenPtrW = $clog2(TokenDepth);
  localparam int unsigned TokenCountW = $clog2(TokenDepth + 1);
  localparam int unsigned FactorDepth = 2;

  logic fac_take;
  logic fac_done;
  logic token_take;
  logic token_leave;

  assign fac_take = fac_valid_i && fac_ready_o;
  assign fac_done = fac_take && fac_i.last;
  assign token_take = result_valid_i && result_ready_o;
  assign token_leave = wres_valid_o && wres_ready_i;

  // complete factors in arrival order
  logic [FactorDepth-1:0][WeightSeqW-1:0] factor_seq_q;
  logic [FactorDepth-1:0] factor_empty_q;
  logic factor_head_q;
  logic [1:0] factor_count_q;
  logic factor_tail;

  assign factor_tail = factor_head_q ^ factor_count_q[0];

  // tokens in arrival order, the first decided_q of them past their decision
  logic [TokenDepth-1:0] token_weights_q;
  logic [TokenDepth-1:0][WeightSeqW-1:0] token_wseq_q;
  logic [TokenDepth-1:0] token_popped_q;
  logic [TokenDepth-1:0][WeightSeqW-1:0] token_pair_q;
  logic [TokenPtrW-1:0] token_head_q;
  logic [TokenCountW-1:0] token_count_q;
  logic [TokenCountW-1:0] decided_q;
  logic [TokenPtrW-1:0] token_tail;
  logic [TokenPtrW-1:0] decide_ptr;
  logic [TokenPtrW-1:0] owner_ptr;
  logic owner_valid;

  assign token_tail  = token_head_q + TokenPtrW'(token_count_q);
  assign decide_ptr  = token_head_q + TokenPtrW'(decided_q);

  // a factor pop belongs to the token decided last, which may be decided in the same cycle
  assign owner_ptr   = head_pop ? decide_ptr : decide_ptr - 1'b1;
  assign owner_valid = head_pop || (decided_q != '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      factor_seq_q    <= '0;
      factor_empty_q  <= '0;
      factor_head_q   <= 1'b0;
      factor_count_q  <= '0;
      token_weights_q <= '0;
      token_wseq_q    <= '0;
      token_popped_q  <= '0;
      token_pair_q    <= '0;
      token_head_q    <= '0;
      token_count_q   <= '0;
      decided_q       <= '0;
    end else if (clear_i) begin
      factor_seq_q    <= '0;
      factor_empty_q  <= '0;
      factor_head_q   <= 1'b0;
      factor_count_q  <= '0;
      token_weights_q <= '0;
      token_wseq_q    <= '0;
      token_popped_q  <= '0;
      token_pair_q    <= '0;
      token_head_q    <= '0;
      token_count_q   <= '0;
      decided_q       <= '0;
    end else begin
      // factors
      if (fac_done) begin
        factor_seq_q[factor_tail]   <= fac_i.seq;
        factor_empty_q[factor_tail] <= fac_i.empty;
      end
      if (fac_release) factor_head_q <= !factor_head_q;
      factor_count_q <= factor_count_q + 2'(fac_done) - 2'(fac_release);

      // tokens
      if (token_take) begin
        token_weights_q[token_tail] <= result_job_i.weights;
        token_wseq_q[token_tail]    <= result_job_i.wseq;
        token_popped_q[token_tail]  <= 1'b0;
      end
      if (fac_release) begin
        token_popped_q[owner_ptr] <= 1'b1;
        token_pair_q[owner_ptr]   <= factor_seq_q[factor_head_q];
      end
      if (token_leave) token_head_q <= token_head_q + 1'b1;
      token_count_q <= token_count_q + TokenCountW'(token_take) - TokenCountW'(token_leave);
      decided_q <= decided_q + TokenCountW'(head_pop) - TokenCountW'(token_leave);
    end
  end

  // checks
  logic fac_ok;
  logic take_ok;
  logic decide_ok;
  logic pair_ok;
  logic pop_ok;
  logic read_ok;
  logic leave_ok;
  logic leave_pair_ok;

  // no beat is taken while both halves hold a factor
  assign fac_ok = 32'(factor_count_q) < FactorDepth;
  assign take_ok = (32'(token_count_q) < TokenDepth) || token_leave;
  assign decide_ok = decided_q < token_count_q;

  // the factor at the head has the deciding token's tag, and the buffer agrees on it
  assign pair_ok = (factor_count_q != '0) &&
      (factor_seq_q[factor_head_q] == token_wseq_q[decide_ptr]) &&
      (fac_seq == factor_seq_q[factor_head_q]) && (fac_empty == factor_empty_q[factor_head_q]);

  // only a weights token pops, exactly once, and only a factor that is there
  assign pop_ok = owner_valid && token_weights_q[owner_ptr] && !token_popped_q[owner_ptr] &&
      (factor_count_q != '0);
  assign read_ok = owner_valid && token_weights_q[owner_ptr] && !token_popped_q[owner_ptr] &&
      (factor_count_q != '0) && !factor_empty_q[factor_head_q];

  // tokens leave in order, each weights token with the factor of its own tag
  assign leave_ok = (decided_q != '0) && (wres_job_o.weights == token_weights_q[token_head_q]) &&
      (wres_job_o.wseq == token_wseq_q[token_head_q]);
  assign leave_pair_ok = token_popped_q[token_head_q] &&
      (token_pair_q[token_head_q] == wres_job_o.wseq);

`ifdef FORMAL
  logic init_q = 1'b1;

  always_ff @(posedge clk_i) init_q <= 1'b0;

  always_comb begin
    if (!init_q && rst_ni && !clear_i) begin
      if (fac_take) assert (fac_ok);
      if (token_take) assert (take_ok);
      if (head_pop) assert (decide_ok);
      if (head_pop && token_weights_q[decide_ptr]) assert (pair_ok);
      if (fac_release) assert (pop_ok);
      if (fac_rd_en) assert (read_ok);
      if (token_leave) assert (leave_ok);
      if (token_leave && wres_job_o.weights) assert (leave_pair_ok);

      cover (factor_count_q == 2'd2);
      cover (fac_release && head_pop);
      cover (fac_release && !head_pop && !fac_rd_en);
      cover (fac_release && fac_rd_en);
      cover (token_leave && wres_job_o.weights && (wres_job_o.fault == FaultEccUncorr));
      cover (token_leave && wres_job_o.weights && (wres_job_o.wseq == 4'd1));
      cover (token_leave && !wres_job_o.weights && (token_count_q == 3'd4));
    end
  end
`endif

`ifndef SYNTHESIS
  a_factor_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni || clear_i) fac_take |-> fac_ok);

  a_token_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni || clear_i) token_take |-> take_ok);

  a_decide_token :
  assert property (@(posedge clk_i) disable iff (!rst_ni || clear_i) head_pop |-> decide_ok);

  a_decide_pair :
  assert property (@(posedge clk_i) disable iff (!rst_ni || clear_i)
    head_pop && token_weights_q[decide_ptr] |-> pair_ok);

  a_pop_owner :
  assert property (@(posedge clk_i) disable iff (!rst_ni || clear_i) fac_release |-> pop_ok);

  a_read_owner :
  assert property (@(posedge clk_i) disable iff (!rst_ni || clear_i) fac_rd_en |-> read_ok);

  a_leave_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni || clear_i) token_leave |-> leave_ok);

  a_leave_paired :
  assert property (@(posedge clk_i) disable iff (!rst_ni || clear_i)
    token_leave && wres_job_o.weights |-> leave_pair_ok);
`endif

endmodule
