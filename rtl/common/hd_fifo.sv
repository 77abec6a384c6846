module hd_fifo #(
    parameter type T = logic,
    parameter int unsigned Depth = 2,
    localparam int unsigned PtrW = (Depth > 1) ? $clog2(Depth) : 1,
    localparam int unsigned CountW = $clog2(Depth + 1)
) (
    input logic clk_i,
    input logic rst_ni,
    input logic clear_i,

    input  logic in_valid_i,
    output logic in_ready_o,
    input  T     in_data_i,

    output logic out_valid_o,
    input  logic out_ready_i,
    output T     out_data_o,

    output logic [CountW-1:0] count_o
);

  T [Depth-1:0] mem_q;
  logic [PtrW-1:0] rd_ptr_q;
  logic [PtrW-1:0] wr_ptr_q;
  logic [CountW-1:0] count_q;
  logic push;
  logic pop;

  assign in_ready_o = (count_q != CountW'(Depth));
  assign out_valid_o = (count_q != '0);
  assign count_o = count_q;
  assign push = in_valid_i && in_ready_o;
  assign pop = out_valid_o && out_ready_i;

  function automatic logic [PtrW-1:0] next_ptr(logic [PtrW-1:0] ptr);
    return (ptr == PtrW'(Depth - 1)) ? '0 : ptr + 1'b1;
  endfunction

  // pointers
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_ptr_q <= '0;
      wr_ptr_q <= '0;
      count_q  <= '0;
    end else if (clear_i) begin
      rd_ptr_q <= '0;
      wr_ptr_q <= '0;
      count_q  <= '0;
    end else begin
      if (push) wr_ptr_q <= next_ptr(wr_ptr_q);
      if (pop) rd_ptr_q <= next_ptr(rd_ptr_q);
      if (push && !pop) count_q <= count_q + 1'b1;
      else if (pop && !push) count_q <= count_q - 1'b1;
    end
  end

  // read select built from the entries, so no pointer value can read past the last one
  always_comb begin
    out_data_o = '0;
    for (int unsigned i = 0; i < Depth; i++) begin
      out_data_o |= {$bits(T) {rd_ptr_q == PtrW'(i)}} & mem_q[i];
    end
  end

  // storage, data only
  always_ff @(posedge clk_i) begin
    if (push) mem_q[wr_ptr_q] <= in_data_i;
  end

`ifndef SYNTHESIS
  property p_out_stable;
    @(posedge clk_i) disable iff (!rst_ni || clear_i)
      !clear_i && out_valid_o && !out_ready_i |=> out_valid_o && $stable(
        out_data_o
    );
  endproperty
  a_out_stable :
  assert property (p_out_stable);

  a_count_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) count_q <= CountW'(Depth));

  a_no_overflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni) count_q == CountW'(Depth) |-> !push);

  // the count is the pointer distance, and equal pointers mean empty or full
  logic [PtrW:0] distance;

  assign distance = (wr_ptr_q >= rd_ptr_q) ? (PtrW + 1)'(wr_ptr_q) - (PtrW + 1)'(rd_ptr_q) :
      (PtrW + 1)'(wr_ptr_q) + (PtrW + 1)'(Depth) - (PtrW + 1)'(rd_ptr_q);

  a_count_pointers :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (32'(count_q) == 32'(distance)) || ((count_q == CountW'(Depth)) && (distance == '0)));
`endif

endmodule
