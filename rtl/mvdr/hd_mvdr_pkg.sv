package hd_mvdr_pkg;

  import hd_pkg::*;

  // words of the weights arithmetic
  localparam int unsigned YDrop = 8;
  localparam int unsigned YW = 40;
  localparam int unsigned AccW = 40;
  localparam int unsigned HeadroomW = 6;
  localparam int unsigned MantW = 18;
  localparam int unsigned ZExpW = 10;
  localparam int unsigned RecipW = 18;
  localparam int unsigned DMantW = 18;
  localparam int unsigned CMantW = 18;

  // multiplier operands, the second one wide enough for an unsigned reciprocal
  localparam int unsigned MulXW = QrW + 1;
  localparam int unsigned MulZW = MantW + 1;
  localparam int unsigned ProdW = MulXW + MulZW;

  // a shifted product, a sum of two of them, and a product of the reciprocal step
  localparam int unsigned TermW = 38;
  localparam int unsigned PairW = TermW + 1;
  localparam int unsigned WideW = 2 * MantW + 1;

  // bounds of the product addends, in bits above their exponent
  localparam int unsigned UZBound = (QrW - 1) + (MantW - 1);
  localparam int unsigned AZBound = (SampleW - 1) + MantW;

  // exponents inside the unit
  localparam int unsigned ExpW = 13;
  localparam int unsigned LenW = 7;
  localparam logic signed [ExpW-1:0] ZExpMin = -(ExpW'(1) << (ZExpW - 1));
  localparam logic signed [ExpW-1:0] ZExpMax = (ExpW'(1) << (ZExpW - 1)) - 1;

  // record weights
  localparam int unsigned OutPartW = SampleW;
  localparam int signed OutMax = 32767;
  localparam logic signed [ExpW-1:0] OutExpMin = -128;
  localparam logic signed [ExpW-1:0] OutExpMax = 127;

  // divider of the reciprocals
  localparam int unsigned DivW = 35;

  typedef logic signed [MulXW-1:0] hd_mvdr_mulx_t;
  typedef logic signed [MulZW-1:0] hd_mvdr_mulz_t;
  typedef logic signed [ProdW-1:0] hd_mvdr_prod_t;
  typedef logic signed [TermW-1:0] hd_mvdr_term_t;

  typedef struct packed {
    logic signed [MantW-1:0] im;
    logic signed [MantW-1:0] re;
  } hd_mvdr_mant_t;

  typedef struct packed {
    hd_mvdr_mant_t mant;
    logic signed [ExpW-1:0] exponent;
  } hd_mvdr_float_t;

  typedef enum logic [2:0] {
    OpY,
    OpB,
    OpD,
    OpSq,
    OpCm,
    OpW,
    OpQ
  } hd_mvdr_op_e;

  typedef struct packed {
    logic valid;
    hd_mvdr_op_e kind;
    logic [ChIdxW-1:0] row;
    logic [ChIdxW-1:0] col;
    logic first;
    logic last;
    logic zero;
  } hd_mvdr_op_t;

  // Issue distances of the sequencer. A row of the back substitution needs the exponent of the
  // z written by the row before it, and every later step reads a result of the step before.
  // LatQ also covers the register between the sequencer and the lanes, because the result is
  // handed on once the last weight is written.
  localparam int unsigned LatY = 7;
  localparam int unsigned LatZ = 13;
  localparam int unsigned LatD = 9;
  localparam int unsigned LatC = 8;
  localparam int unsigned LatW = 9;
  localparam int unsigned LatQ = 9;

  // signed constant of the exponent width
  // verilator lint_off UNUSEDSIGNAL
  function automatic logic signed [ExpW-1:0] exp_const(int value);
    return value[ExpW-1:0];
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  // bit length of a magnitude, zero for zero
  function automatic logic [LenW-1:0] bit_length(logic [63:0] value);
    logic [LenW-1:0] length;
    length = '0;
    for (int unsigned i = 0; i < 64; i++) begin
      if (value[i]) length = LenW'(i + 1);
    end
    return length;
  endfunction

endpackage
