module hd_jobs_ring_regs
  import hd_pkg::*;
  import hd_reg_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic clear_i,

    // decoded access
    input  logic                      write_i,
    input  logic [         RingW-1:0] ring_i,
    input  logic [RingRegOffsetW-1:0] offset_i,
    input  logic [      RegDataW-1:0] wdata_i,
    output logic [      RegDataW-1:0] rdata_o,
    output logic                      addr_ok_o,
    output logic                      read_only_o,

    // ring settings
    output logic [NumRings-1:0]                ring_enable_o,
    output logic [NumRings-1:0]                ring_stopped_o,
    output logic [NumRings-1:0]                ring_weights_o,
    output logic [NumRings-1:0][RingPrioW-1:0] ring_prio_o,
    output logic [NumRings-1:0][ AxiAddrW-1:0] desc_base_o,
    output logic [NumRings-1:0][RingSizeW-1:0] ring_size_o,
    output logic [NumRings-1:0][ RingPtrW-1:0] desc_prod_o,
    output logic [NumRings-1:0][ AxiAddrW-1:0] cpl_base_o,
    output logic [NumRings-1:0][ RingPtrW-1:0] cpl_host_cons_o,
    output logic [NumRings-1:0][  DataIdW-1:0] rec_data_id_o,

    // ring positions held elsewhere
    output logic [NumRings-1:0]                     cons_wr_o,
    output logic [NumRings-1:0]                     counter_wr_o,
    output logic [RingPtrW-1:0]                     position_wdata_o,
    input  logic [NumRings-1:0][      RingPtrW-1:0] desc_cons_i,
    input  logic [NumRings-1:0][      RingPtrW-1:0] cpl_prod_i,
    input  logic [NumRings-1:0][       ObjCntW-1:0] rec_counter_i,
    input  logic [NumRings-1:0]                     ring_idle_i,
    input  logic [NumRings-1:0][PrefetchCountW-1:0] ring_held_i,
    input  logic [NumRings-1:0]                     ring_stop_i
);

  logic [NumRings-1:0]       ring_enable_q;
  logic [NumRings-1:0]       ring_stopped_q;
  logic [NumRings-1:0]       ring_weights_q;
  logic [NumRings-1:0][ 2:0] ring_prio_q;
  logic [NumRings-1:0][31:6] desc_base_lo_q;
  logic [NumRings-1:0][ 7:0] desc_base_hi_q;
  logic [NumRings-1:0][ 3:0] ring_size_q;
  logic [NumRings-1:0][15:0] desc_prod_q;
  logic [NumRings-1:0][31:6] cpl_base_lo_q;
  logic [NumRings-1:0][ 7:0] cpl_base_hi_q;
  logic [NumRings-1:0][15:0] cpl_host_cons_q;
  logic [NumRings-1:0][31:0] rec_data_id_q;
  logic [NumRings-1:0]       cons_wr_q;
  logic [NumRings-1:0]       counter_wr_q;
  logic [        15:0]       position_wdata_q;
  logic [        31:0]       rdata;
  logic                      addr_ok;
  logic                      read_only;

  // read data and access rights
  always_comb begin
    rdata = '0;
    addr_ok = 1'b1;
    read_only = 1'b0;
    unique case (offset_i)
      OffRingCtrl[5:0]: begin
        rdata[0] = ring_enable_q[ring_i];
        rdata[6:4] = ring_prio_q[ring_i];
        rdata[RingCtrlWeights] = ring_weights_q[ring_i];
      end
      OffDescBaseLo[5:0]: rdata = {desc_base_lo_q[ring_i], 6'b0};
      OffDescBaseHi[5:0]: rdata = {24'b0, desc_base_hi_q[ring_i]};
      OffRingSize[5:0]: rdata = {28'b0, ring_size_q[ring_i]};
      OffDescProd[5:0]: rdata = {16'b0, desc_prod_q[ring_i]};
      OffDescCons[5:0]: rdata = {16'b0, desc_cons_i[ring_i]};
      OffCplBaseLo[5:0]: rdata = {cpl_base_lo_q[ring_i], 6'b0};
      OffCplBaseHi[5:0]: rdata = {24'b0, cpl_base_hi_q[ring_i]};
      OffCplHostCons[5:0]: rdata = {16'b0, cpl_host_cons_q[ring_i]};
      OffCplProd[5:0]: begin
        rdata = {16'b0, cpl_prod_i[ring_i]};
        read_only = 1'b1;
      end
      OffRecDataId[5:0]: rdata = rec_data_id_q[ring_i];
      OffRecCounter[5:0]: rdata = {16'b0, rec_counter_i[ring_i]};
      OffRingStatus[5:0]: begin
        rdata = {
          26'b0,
          ring_held_i[ring_i],
          1'b0,
          ring_idle_i[ring_i],
          ring_stopped_q[ring_i],
          ring_enable_q[ring_i]
        };
        read_only = 1'b1;
      end
      default: addr_ok = 1'b0;
    endcase
  end

  // ring registers
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ring_enable_q <= '0;
      ring_stopped_q <= '0;
      ring_weights_q <= '0;
      ring_prio_q <= '0;
      desc_base_lo_q <= '0;
      desc_base_hi_q <= '0;
      ring_size_q <= {NumRings{4'd4}};
      desc_prod_q <= '0;
      cpl_base_lo_q <= '0;
      cpl_base_hi_q <= '0;
      cpl_host_cons_q <= '0;
      rec_data_id_q <= '0;
      cons_wr_q <= '0;
      counter_wr_q <= '0;
      position_wdata_q <= '0;
    end else begin
      cons_wr_q <= '0;
      counter_wr_q <= '0;
      if (write_i) begin
        position_wdata_q <= wdata_i[15:0];
        unique case (offset_i)
          OffRingCtrl[5:0]: begin
            ring_enable_q[ring_i] <= wdata_i[0];
            ring_prio_q[ring_i] <= wdata_i[6:4];
            ring_weights_q[ring_i] <= wdata_i[RingCtrlWeights];
          end
          OffDescBaseLo[5:0]: desc_base_lo_q[ring_i] <= wdata_i[31:6];
          OffDescBaseHi[5:0]: desc_base_hi_q[ring_i] <= wdata_i[7:0];
          OffRingSize[5:0]: ring_size_q[ring_i] <= wdata_i[3:0];
          OffDescProd[5:0]: desc_prod_q[ring_i] <= wdata_i[15:0];
          // only the recovery's consumer write lets a stopped ring be enabled again
          OffDescCons[5:0]: begin
            cons_wr_q[ring_i] <= 1'b1;
            ring_stopped_q[ring_i] <= 1'b0;
          end
          OffCplBaseLo[5:0]: cpl_base_lo_q[ring_i] <= wdata_i[31:6];
          OffCplBaseHi[5:0]: cpl_base_hi_q[ring_i] <= wdata_i[7:0];
          OffCplHostCons[5:0]: cpl_host_cons_q[ring_i] <= wdata_i[15:0];
          OffRecDataId[5:0]: rec_data_id_q[ring_i] <= wdata_i;
          OffRecCounter[5:0]: counter_wr_q[ring_i] <= 1'b1;
          default: ;
        endcase
      end

      // a failed record stops its ring, and the engine clear returns every ring to reset
      for (int r = 0; r < NumRings; r++) begin
        if (ring_stop_i[r]) begin
          ring_enable_q[r]  <= 1'b0;
          ring_stopped_q[r] <= 1'b1;
        end
      end
      if (clear_i) begin
        ring_enable_q  <= '0;
        ring_stopped_q <= '0;
      end
    end
  end

  // outputs
  always_comb begin
    for (int r = 0; r < NumRings; r++) begin
      desc_base_o[r] = {desc_base_hi_q[r], desc_base_lo_q[r], 6'b0};
      cpl_base_o[r]  = {cpl_base_hi_q[r], cpl_base_lo_q[r], 6'b0};
    end
  end

  assign rdata_o = rdata;
  assign addr_ok_o = addr_ok;
  assign read_only_o = read_only;
  assign ring_enable_o = ring_enable_q;
  assign ring_stopped_o = ring_stopped_q;
  assign ring_weights_o = ring_weights_q;
  assign ring_prio_o = ring_prio_q;
  assign ring_size_o = ring_size_q;
  assign desc_prod_o = desc_prod_q;
  assign cpl_host_cons_o = cpl_host_cons_q;
  assign rec_data_id_o = rec_data_id_q;
  assign cons_wr_o = cons_wr_q;
  assign counter_wr_o = counter_wr_q;
  assign position_wdata_o = position_wdata_q;

`ifndef SYNTHESIS
  a_cons_wr_pulse :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(cons_wr_o));

  a_counter_wr_pulse :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(counter_wr_o));

  a_stopped_disabled :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (ring_enable_o & ring_stopped_o) == '0);
`endif

endmodule
