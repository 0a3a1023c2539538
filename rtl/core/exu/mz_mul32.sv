// Two-stage 32x32 multiplier for MUL, MULH, MULHU, MULQ, MULW and MULWU.
module mz_mul32 #(
    parameter mz_pkg::mz_cfg_t Cfg = mz_pkg::MzDefaultCfg
) (
    input  logic               clk_i,
    // The assertions sample rst_ni in disable iff, which Verilator counts as a
    // synchronous use. No flop is built from it.
    // verilator lint_off SYNCASYNCNET
    input  logic               rst_ni,
    // verilator lint_on SYNCASYNCNET
    input  logic               advance_i,
    input  logic               valid_i,
    input  mz_pkg::mz_mul_fn_e fn_i,
    input  mz_pkg::word_t      a_i,
    input  mz_pkg::word_t      b_i,
    output mz_pkg::dword_t     result_o
);

  import mz_pkg::*;

  localparam int unsigned HalfWidth = XlenWidth / 2;
  localparam int unsigned PieceWidth = HalfWidth + 1;
  localparam int unsigned PartialWidth = 2 * PieceWidth - 1;
  localparam int unsigned QShift = XlenWidth - 1;
  localparam word_t QMin = {1'b1, {(XlenWidth - 1) {1'b0}}};
  localparam word_t QMax = {1'b0, {(XlenWidth - 1) {1'b1}}};

  // Cfg is unused. The execute units all take it to instantiate alike.
  // verilator lint_off UNUSEDPARAM
  localparam mz_cfg_t UnusedCfg = Cfg;
  // verilator lint_on UNUSEDPARAM

  // EX1 OPERAND PIECES
  logic operand_signed;
  logic signed [PieceWidth-1:0] a_high;
  logic signed [PieceWidth-1:0] a_low;
  logic signed [PieceWidth-1:0] b_high;
  logic signed [PieceWidth-1:0] b_low;

  assign operand_signed = !(fn_i inside {MulHiU, MulWideU});
  assign a_high = {operand_signed & a_i[XlenWidth-1], a_i[XlenWidth-1:HalfWidth]};
  assign a_low = {1'b0, a_i[HalfWidth-1:0]};
  assign b_high = {operand_signed & b_i[XlenWidth-1], b_i[XlenWidth-1:HalfWidth]};
  assign b_low = {1'b0, b_i[HalfWidth-1:0]};

  // EX1 PARTIAL PRODUCTS
  logic signed [PartialWidth-1:0] high_high;
  logic signed [PartialWidth-1:0] high_low;
  logic signed [PartialWidth-1:0] low_high;
  logic [2*HalfWidth-1:0] low_low;
  logic q_overflow;

  assign high_high = PartialWidth'(a_high) * PartialWidth'(b_high);
  assign high_low = PartialWidth'(a_high) * PartialWidth'(b_low);
  assign low_high = PartialWidth'(a_low) * PartialWidth'(b_high);
  assign low_low = a_i[HalfWidth-1:0] * b_i[HalfWidth-1:0];

  // The MULQ overflow is found here from the operands rather than from the top
  // bits of the sum in EX2, because only one operand pair overflows.
  assign q_overflow = (a_i == QMin) && (b_i == QMin);

  // EX1/EX2 REGISTER
  logic valid_q;
  mz_mul_fn_e fn_q;
  logic q_overflow_q;
  logic signed [PartialWidth-1:0] high_high_q;
  logic signed [PartialWidth-1:0] high_low_q;
  logic signed [PartialWidth-1:0] low_high_q;
  logic [2*HalfWidth-1:0] low_low_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= 1'b0;
      fn_q <= MulLo;
      q_overflow_q <= 1'b0;
    end else if (advance_i) begin
      valid_q <= valid_i;
      if (valid_i) begin
        fn_q <= fn_i;
        q_overflow_q <= q_overflow;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (advance_i && valid_i) begin
      high_high_q <= high_high;
      high_low_q  <= high_low;
      low_high_q  <= low_high;
      low_low_q   <= low_low;
    end
  end

  // EX2 SUM
  // The MULQ rounding constant is one more term of the same adder tree.
  dword_t round_term;
  dword_t product;
  word_t  q_result;

  assign round_term = (fn_q == MulQ31) ? (DwordWidth'(1) << (QShift - 1)) : '0;
  assign product = (DwordWidth'(high_high_q) << XlenWidth) +
      (DwordWidth'(high_low_q) << HalfWidth) + (DwordWidth'(low_high_q) << HalfWidth) +
      DwordWidth'(low_low_q) + round_term;
  assign q_result = q_overflow_q ? QMax : product[QShift+:XlenWidth];

  // EX2 RESULT
  always_comb begin
    unique case (fn_q)
      MulLo: result_o = DwordWidth'(product[XlenWidth-1:0]);
      MulHi, MulHiU: result_o = DwordWidth'(product[DwordWidth-1:XlenWidth]);
      MulQ31: result_o = DwordWidth'(q_result);
      MulWide, MulWideU: result_o = product;
      default: result_o = '0;
    endcase
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  logic   ex1_take;
  dword_t result_previous;

  assign ex1_take = valid_i && advance_i;

  always_ff @(posedge clk_i) begin
    result_previous <= result_o;
  end

  fn_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ex1_take |-> fn_i inside {MulLo, MulHi, MulHiU, MulQ31, MulWide, MulWideU});

  operands_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ex1_take |-> !$isunknown({a_i, b_i}));

  result_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) valid_q |-> !$isunknown(result_o));

  held_when_stalled :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      valid_q && !advance_i |=> valid_q && result_o == result_previous);

  q_overflow_result :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      valid_q && fn_q == MulQ31 && q_overflow_q |-> result_o == DwordWidth'(QMax));
`endif

endmodule
