module hd_jobs_check
  import hd_pkg::*;
#(
    parameter hd_cfg_t Cfg = HdCfgLarge
) (
    input logic clk_i,
    input logic rst_ni,
    input logic clear_i,

    // checked descriptor
    input logic         in_valid_i,
    input logic         in_buffer_i,
    input hd_e2e_kind_e in_kind_i,
    // verilator lint_off UNUSEDSIGNAL
    // only the fields that have limits are read here
    input hd_desc_t     in_desc_i,
    // verilator lint_on UNUSEDSIGNAL

    // verdict with derived sizes
    output logic                  out_valid_o,
    output logic                  out_buffer_o,
    output logic [FaultCodeW-1:0] out_fault_o,
    output logic [   ObjLenW-1:0] out_exp_len_o,
    output logic [ReadBeatsW-1:0] out_beats_o
);

  localparam int unsigned BusBytes = Cfg.AxiDataW / 8;
  localparam int unsigned BusShift = $clog2(BusBytes);
  // products of two descriptor bytes
  localparam int unsigned ProductW = 2 * DescFieldW;
  localparam int unsigned SubLimitW = DescFieldW + 2;
  localparam logic [DescFieldW-1:0] MaxCh = DescFieldW'(Cfg.NumCh);
  localparam logic [DescFieldW-1:0] MaxBasis = DescFieldW'(Cfg.NumBasis);
  localparam logic [DescFieldW-1:0] MaxAngles = DescFieldW'(Cfg.NumAngles);
  localparam logic [DescFieldW-1:0] MaxSnap = DescFieldW'(Cfg.MaxSnap);
  localparam logic [DescFieldW-1:0] MaxVirt = DescFieldW'(Cfg.MaxVirt);
  localparam logic [DescFieldW-1:0] NumBanks = DescFieldW'(Cfg.NumBanks);
  localparam logic [DescCountW-1:0] MaxCodewords = DescCountW'(Cfg.BankCodewords);
  localparam logic [ProductW-1:0] SlotSamples = ProductW'(Cfg.SlotSamples);
  localparam logic [ProductW-1:0] SmoothLimit = ProductW'(256);
  localparam logic [ObjLenW:0] HeaderRound = (ObjLenW + 1)'(ObjHeaderBytes + BusBytes - 1);

  typedef struct packed {
    logic                  buffer;
    hd_e2e_kind_e          kind;
    logic [DescFieldW-1:0] num_ch;
    logic [DescFieldW-1:0] num_basis;
    logic [DescFieldW-1:0] num_angles;
    logic [DescFieldW-1:0] num_sub;
    logic [DescFieldW-1:0] num_snap;
    logic [DescFieldW-1:0] num_virt;
    logic [DescCountW-1:0] cw_count;
    logic [DescFieldW-1:0] bank;
    logic [BusShift-1:0]   addr_low;
  } fields_t;

  typedef struct packed {
    logic                        buffer;
    hd_e2e_kind_e                kind;
    logic                        range_bad;
    logic                        basis_bad;
    logic                        align_bad;
    logic [ProductW-1:0]         virt_snap;
    logic [ProductW-1:0]         snap_sub;
    logic signed [SubLimitW-1:0] sub_limit;
    logic [DescFieldW-1:0]       num_sub;
  } products_t;

  logic                       fields_valid_q;
  fields_t                    fields_q;
  logic                       products_valid_q;
  products_t                  products_q;
  products_t                  products_d;

  logic                       slot_bad;
  logic                       smooth_bad;
  logic                       subarray_bad;
  logic      [FaultCodeW-1:0] fault_d;
  logic      [   ObjLenW-1:0] exp_len_d;
  logic      [     ObjLenW:0] beats_sum;

  // capture
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fields_valid_q <= 1'b0;
      fields_q <= '0;
    end else if (clear_i) begin
      fields_valid_q <= 1'b0;
      fields_q <= '0;
    end else begin
      fields_valid_q <= in_valid_i;
      if (in_valid_i) begin
        fields_q.buffer <= in_buffer_i;
        fields_q.kind <= in_kind_i;
        fields_q.num_ch <= in_desc_i.num_ch;
        fields_q.num_basis <= in_desc_i.num_basis;
        fields_q.num_angles <= in_desc_i.num_angles;
        fields_q.num_sub <= in_desc_i.num_sub;
        fields_q.num_snap <= in_desc_i.num_snap;
        fields_q.num_virt <= in_desc_i.num_virt;
        fields_q.cw_count <= in_desc_i.cw_count;
        fields_q.bank <= in_desc_i.bank;
        fields_q.addr_low <= in_desc_i.snap_addr_lo[BusShift-1:0];
      end
    end
  end

  // limits and products
  always_comb begin
    products_d.buffer = fields_q.buffer;
    products_d.kind = fields_q.kind;
    products_d.range_bad = (fields_q.num_ch == '0) || (fields_q.num_ch > MaxCh) ||
        (fields_q.num_basis == '0) || (fields_q.num_basis > MaxBasis) ||
        (fields_q.num_angles == '0) || (fields_q.num_angles > MaxAngles) ||
        (fields_q.num_snap == '0) || (fields_q.num_snap > MaxSnap) ||
        (fields_q.num_virt == '0) || (fields_q.num_virt > MaxVirt) ||
        (fields_q.num_sub == '0) ||
        (fields_q.cw_count == '0) || (fields_q.cw_count > MaxCodewords) ||
        (fields_q.bank >= NumBanks);
    products_d.basis_bad = fields_q.num_basis > fields_q.num_ch;
    products_d.align_bad = fields_q.addr_low != '0;
    products_d.virt_snap = fields_q.num_virt * fields_q.num_snap;
    products_d.snap_sub = fields_q.num_snap * fields_q.num_sub;
    products_d.sub_limit = $signed({2'b00, fields_q.num_virt}) - $signed({2'b00, fields_q.num_ch}) +
        SubLimitW'(1);
    products_d.num_sub = fields_q.num_sub;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      products_valid_q <= 1'b0;
      products_q <= '0;
    end else if (clear_i) begin
      products_valid_q <= 1'b0;
      products_q <= '0;
    end else begin
      products_valid_q <= fields_valid_q;
      if (fields_valid_q) products_q <= products_d;
    end
  end

  // first failing rule
  assign slot_bad = products_q.virt_snap > SlotSamples;
  assign smooth_bad = products_q.snap_sub > SmoothLimit;
  assign subarray_bad = $signed({2'b00, products_q.num_sub}) > products_q.sub_limit;

  always_comb begin
    if (products_q.kind != E2eOk) fault_d = {FaultClassDesc, products_q.kind};
    else if (products_q.range_bad) fault_d = FaultCfgRange;
    else if (products_q.basis_bad) fault_d = FaultCfgBasis;
    else if (slot_bad) fault_d = FaultCfgSlot;
    else if (smooth_bad) fault_d = FaultCfgSmooth;
    else if (subarray_bad) fault_d = FaultCfgSubarray;
    else if (products_q.align_bad) fault_d = FaultCfgAlign;
    else fault_d = FaultNone;
  end

  assign exp_len_d = {products_q.virt_snap[ObjLenW-3:0], 2'b00};
  assign beats_sum = {1'b0, exp_len_d} + HeaderRound;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_o   <= 1'b0;
      out_buffer_o  <= 1'b0;
      out_fault_o   <= '0;
      out_exp_len_o <= '0;
      out_beats_o   <= '0;
    end else if (clear_i) begin
      out_valid_o   <= 1'b0;
      out_buffer_o  <= 1'b0;
      out_fault_o   <= '0;
      out_exp_len_o <= '0;
      out_beats_o   <= '0;
    end else begin
      out_valid_o <= products_valid_q;
      if (products_valid_q) begin
        out_buffer_o  <= products_q.buffer;
        out_fault_o   <= fault_d;
        out_exp_len_o <= exp_len_d;
        out_beats_o   <= ReadBeatsW'(beats_sum >> BusShift);
      end
    end
  end

`ifndef SYNTHESIS
  a_fault_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) out_valid_o |-> !$isunknown(out_fault_o));
`endif

endmodule
