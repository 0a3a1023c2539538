// Funnel shifts, leading sign count and bit-field extract and insert.
module mz_xshift #(
    parameter mz_pkg::mz_cfg_t Cfg = mz_pkg::MzDefaultCfg
) (
    input  logic                     valid_i,   // for the assertions only
    input  mz_pkg::mz_xsh_op_e       op_i,
    input  mz_pkg::word_t            lo_i,
    input  mz_pkg::word_t            hi_i,
    input  logic               [4:0] amount_i,
    input  logic               [4:0] pos_i,
    input  logic               [5:0] len_i,
    input  mz_pkg::word_t            old_i,
    output mz_pkg::word_t            result_o
);

  import mz_pkg::*;

  localparam int unsigned ShamtWidth = $clog2(XlenWidth);
  localparam int unsigned FunnelWidth = ShamtWidth + 1;
  localparam int unsigned CountWidth = ShamtWidth;

  // Cfg is unused. The execute units all take it to instantiate alike.
  // verilator lint_off UNUSEDPARAM
  localparam mz_cfg_t UnusedCfg = Cfg;
  // verilator lint_on UNUSEDPARAM

  // FUNNEL
  // Each shift is bits 31:0 of a 64-bit value shifted right by 0 to 32. A left
  // shift by k is the same funnel shifted right by 32 - k.
  dword_t funnel_in;
  logic [FunnelWidth-1:0] funnel_amount;
  word_t funnel;

  always_comb begin
    funnel_in = {hi_i, lo_i};
    funnel_amount = FunnelWidth'(amount_i);
    unique case (op_i)
      XshFsl, XshFsli: begin
        funnel_amount = FunnelWidth'(XlenWidth) - FunnelWidth'(amount_i);
      end
      XshExts, XshExtu: begin
        funnel_in = {{XlenWidth{1'b0}}, lo_i};
        funnel_amount = FunnelWidth'(pos_i);
      end
      XshIns: begin
        funnel_in = {lo_i, {XlenWidth{1'b0}}};
        funnel_amount = FunnelWidth'(XlenWidth) - FunnelWidth'(pos_i);
      end
      default: ;
    endcase
  end

  assign funnel = word_t'(funnel_in >> funnel_amount);

  // FIELD MASKS
  // A field that runs past bit 31 is cut at bit 31, and EXTS then takes a zero
  // sign bit.
  word_t len_mask;
  word_t ins_mask;
  logic [FunnelWidth:0] top_index;
  logic field_sign;
  word_t extract_signed;
  word_t insert;

  assign len_mask = {XlenWidth{1'b1}} >> (FunnelWidth'(XlenWidth) - len_i);
  assign ins_mask = len_mask << pos_i;
  assign top_index = (FunnelWidth + 1)'(pos_i) + (FunnelWidth + 1)'(len_i) - (FunnelWidth + 1)'(1);
  assign field_sign = (top_index < (FunnelWidth + 1)'(XlenWidth)) &&
      lo_i[top_index[ShamtWidth-1:0]];
  assign extract_signed = (funnel & len_mask) | ({XlenWidth{field_sign}} & ~len_mask);
  assign insert = (old_i & ~ins_mask) | (funnel & ins_mask);

  // LEADING SIGN COUNT
  // The value is padded with a one so an all-sign operand counts 31.
  word_t sign_diff;
  logic [CountWidth-1:0] sign_count;

  assign sign_diff = {lo_i[XlenWidth-2:0] ^ {(XlenWidth - 1) {lo_i[XlenWidth-1]}}, 1'b1};

  always_comb begin
    word_t scan;
    scan = sign_diff;
    for (int level = CountWidth - 1; level >= 0; level--) begin
      if ((scan >> (XlenWidth - (1 << level))) == '0) begin
        sign_count[level] = 1'b1;
        scan = scan << (1 << level);
      end else begin
        sign_count[level] = 1'b0;
      end
    end
  end

  // RESULT SELECT
  always_comb begin
    unique case (op_i)
      XshFsr, XshFsri, XshFsl, XshFsli: result_o = funnel;
      XshCls: result_o = word_t'(sign_count);
      XshExts: result_o = extract_signed;
      XshExtu: result_o = funnel & len_mask;
      XshIns: result_o = insert;
      default: result_o = '0;
    endcase
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  // Only an issued shift is checked, because the operand registers hold
  // random values until the first shift reaches them.
  always_comb begin
    if (valid_i && !$isunknown({op_i, lo_i, hi_i, amount_i, pos_i, len_i, old_i})) begin
      result_known : assert final (!$isunknown(result_o));
      if (op_i inside {XshExts, XshExtu, XshIns}) begin
        len_in_range : assert final (len_i >= 6'd1 && len_i <= 6'(XlenWidth));
      end
    end
  end
`endif

endmodule
