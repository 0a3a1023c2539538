// Single-cycle integer ALU of one issue slot.
module mz_alu #(
    parameter mz_pkg::mz_cfg_t Cfg = mz_pkg::MzDefaultCfg
) (
    input  mz_pkg::mz_alu_fn_e fn_i,
    input  mz_pkg::word_t      a_i,
    input  mz_pkg::word_t      b_i,
    output mz_pkg::word_t      result_o
);

  import mz_pkg::*;

  localparam int unsigned ShamtWidth = $clog2(XlenWidth);
  localparam int unsigned ShbWidth = ShamtWidth + 1;
  localparam word_t SatMax = {1'b0, {(XlenWidth - 1) {1'b1}}};
  localparam word_t SatMin = {1'b1, {(XlenWidth - 1) {1'b0}}};

  // Cfg is unused. The execute units all take it to instantiate alike.
  // verilator lint_off UNUSEDPARAM
  localparam mz_cfg_t UnusedCfg = Cfg;
  // verilator lint_on UNUSEDPARAM

  // OPERATION CLASSES
  logic subtract;
  logic signed_cmp;

  always_comb begin
    subtract   = 1'b1;
    signed_cmp = 1'b1;
    unique case (fn_i)
      AluAdd, AluAdds: subtract = 1'b0;
      AluMinu, AluMaxu, AluSltu, AluSgeu: signed_cmp = 1'b0;
      default: ;
    endcase
  end

  // ADDER
  logic [XlenWidth:0] a_ext;
  logic [XlenWidth:0] b_ext;
  logic [XlenWidth:0] sum;
  logic sum_overflow;
  logic less;
  logic equal;
  word_t sum_sat;

  assign a_ext = {signed_cmp & a_i[XlenWidth-1], a_i};
  assign b_ext = {signed_cmp & b_i[XlenWidth-1], b_i};
  assign sum = a_ext + (subtract ? ~b_ext : b_ext) + (XlenWidth + 1)'(subtract);

  assign sum_overflow = sum[XlenWidth] ^ sum[XlenWidth-1];
  assign less = sum[XlenWidth];
  assign equal = (a_i == b_i);
  assign sum_sat = sum_overflow ? (sum[XlenWidth] ? SatMin : SatMax) : sum[XlenWidth-1:0];

  // PLAIN SHIFTS
  logic [ShamtWidth-1:0] shamt;
  logic shift_fill;
  logic signed [XlenWidth:0] shift_source;
  word_t shift_left;
  word_t shift_right;

  assign shamt = b_i[ShamtWidth-1:0];
  assign shift_fill = (fn_i == AluSra || fn_i == AluSrai) & a_i[XlenWidth-1];
  assign shift_source = {shift_fill, a_i};
  assign shift_left = a_i << shamt;
  assign shift_right = word_t'(shift_source >>> shamt);

  // Bits unlike the sign bit
  word_t sign_flips;

  assign sign_flips = a_i ^ {XlenWidth{a_i[XlenWidth-1]}};

  // BI-DIRECTIONAL SHIFT
  // Right shifts round by adding the last bit shifted out, which equals
  // (a + 2^(n-1)) >>> n and needs no 33-bit add.
  logic signed [ShbWidth-1:0] shb_amount;
  logic [ShbWidth-1:0] shb_right_amount;
  logic [ShamtWidth-1:0] round_index;
  logic signed [XlenWidth:0] shb_source;
  word_t shb_right;
  word_t shb_left;
  word_t left_keep_mask;
  logic left_overflow;
  word_t shb_result;

  assign shb_amount = b_i[ShbWidth-1:0];
  assign shb_right_amount = -shb_amount;
  assign round_index = ShamtWidth'(shb_right_amount - ShbWidth'(1));
  assign shb_source = {a_i[XlenWidth-1], a_i};
  assign shb_right = word_t'(shb_source >>> shb_right_amount) + word_t'(a_i[round_index]);

  assign shb_left = a_i << shb_amount[ShamtWidth-1:0];
  assign left_keep_mask = ~(SatMax >> shb_amount[ShamtWidth-1:0]);
  assign left_overflow = |(sign_flips & left_keep_mask);

  always_comb begin
    if (shb_amount[ShbWidth-1]) begin
      shb_result = shb_right;
    end else if (left_overflow) begin
      shb_result = a_i[XlenWidth-1] ? SatMin : SatMax;
    end else begin
      shb_result = shb_left;
    end
  end

  // SATURATION TO U5 + 1 BITS
  word_t sat_mask;
  logic  sat_overflow;
  word_t sat_result;

  assign sat_mask = {XlenWidth{1'b1}} << shamt;
  assign sat_overflow = |(sign_flips & sat_mask);
  assign sat_result = sat_overflow ? (a_i[XlenWidth-1] ? sat_mask : ~sat_mask) : a_i;

  // ABSOLUTE VALUE
  word_t negated;
  word_t abs_result;

  assign negated = -a_i;

  always_comb begin
    if (!a_i[XlenWidth-1]) begin
      abs_result = a_i;
    end else if (negated[XlenWidth-1]) begin
      abs_result = SatMax;
    end else begin
      abs_result = negated;
    end
  end

  // RESULT SELECT
  always_comb begin
    unique case (fn_i)
      AluAdd, AluSub: result_o = sum[XlenWidth-1:0];
      AluAnd: result_o = a_i & b_i;
      AluOr: result_o = a_i | b_i;
      AluXor: result_o = a_i ^ b_i;
      AluAndn: result_o = a_i & ~b_i;
      AluSll, AluSlli: result_o = shift_left;
      AluSrl, AluSrli, AluSra, AluSrai: result_o = shift_right;
      AluMin, AluMinu: result_o = less ? a_i : b_i;
      AluMax, AluMaxu: result_o = less ? b_i : a_i;
      AluAdds, AluSubs: result_o = sum_sat;
      AluSeq: result_o = word_t'(equal);
      AluSne: result_o = word_t'(!equal);
      AluSlt, AluSltu: result_o = word_t'(less);
      AluSge, AluSgeu: result_o = word_t'(!less);
      AluShb, AluShbi: result_o = shb_result;
      AluAbs: result_o = abs_result;
      AluSat: result_o = sat_result;
      default: result_o = '0;
    endcase
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  always_comb begin
    if (!$isunknown({fn_i, a_i, b_i})) begin
      result_known : assert final (!$isunknown(result_o));
      if (fn_i == AluSat) begin
        sat_in_range :
        assert final ((result_o ^ {XlenWidth{result_o[XlenWidth-1]}}) >> shamt == '0);
      end
      if (fn_i == AluAbs) begin
        abs_not_negative : assert final (!result_o[XlenWidth-1]);
      end
    end
  end
`endif

endmodule
