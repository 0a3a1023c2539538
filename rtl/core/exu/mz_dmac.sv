// Three-stage dual 32x16 multiply-accumulate for DMAC, DMACS and DMUL.
module mz_dmac #(
    parameter mz_pkg::mz_cfg_t Cfg = mz_pkg::MzDefaultCfg
) (
    input  logic                        clk_i,
    // The assertions sample rst_ni in disable iff, which Verilator counts as a
    // synchronous use. No flop is built from it.
    // verilator lint_off SYNCASYNCNET
    input  logic                        rst_ni,
    // verilator lint_on SYNCASYNCNET
    input  logic                        advance_i,
    input  logic                        valid_i,
    input  mz_pkg::mz_dmac_form_e       form_i,
    input  logic                        three_reg_i,
    input  logic                  [5:0] sh_i,
    input  mz_pkg::word_t               x0_i,
    input  mz_pkg::word_t               x1_i,
    input  mz_pkg::word_t               t_i,
    input  mz_pkg::word_t               acc_i,
    output mz_pkg::word_t               result_o
);

  import mz_pkg::*;

  localparam int unsigned HalfWidth = XlenWidth / 2;
  localparam int unsigned PartialWidth = XlenWidth;
  localparam int unsigned ProductWidth = XlenWidth + HalfWidth;
  localparam int unsigned SumWidth = ProductWidth + 1;
  localparam int unsigned ShWidth = 6;
  localparam int unsigned ClampWidth = XlenWidth + 1;
  localparam int unsigned TotalWidth = XlenWidth + 2;
  localparam word_t SatMax = {1'b0, {(XlenWidth - 1) {1'b1}}};
  localparam word_t SatMin = {1'b1, {(XlenWidth - 1) {1'b0}}};
  localparam logic [ClampWidth-1:0] ClampMax = {1'b0, {XlenWidth{1'b1}}};
  localparam logic [ClampWidth-1:0] ClampMin = {1'b1, {XlenWidth{1'b0}}};

  // Cfg is unused. The execute units all take it to instantiate alike.
  // verilator lint_off UNUSEDPARAM
  localparam mz_cfg_t UnusedCfg = Cfg;
  // verilator lint_on UNUSEDPARAM

  // EX1 PARTIAL PRODUCTS
  // Each 32x16 product is a signed 16x16 product of the high half and a 17x16
  // product of the unsigned low half. The four fit in 32 bits each.
  logic signed [HalfWidth-1:0] t_low;
  logic signed [HalfWidth-1:0] t_high;
  logic signed [PartialWidth-1:0] x0_high_part;
  logic signed [PartialWidth-1:0] x0_low_part;
  logic signed [PartialWidth-1:0] x1_high_part;
  logic signed [PartialWidth-1:0] x1_low_part;
  logic saturate;

  assign t_low = t_i[HalfWidth-1:0];
  assign t_high = t_i[XlenWidth-1:HalfWidth];

  assign x0_high_part = PartialWidth'($signed(x0_i[XlenWidth-1:HalfWidth])) * PartialWidth'(t_low);
  assign x0_low_part = PartialWidth'($signed({1'b0, x0_i[HalfWidth-1:0]})) * PartialWidth'(t_low);
  assign x1_high_part = PartialWidth'($signed(x1_i[XlenWidth-1:HalfWidth])) * PartialWidth'(t_high);
  assign x1_low_part = PartialWidth'($signed({1'b0, x1_i[HalfWidth-1:0]})) * PartialWidth'(t_high);

  assign saturate = three_reg_i || (form_i != DmacWrap);

  // EX1/EX2 REGISTER
  logic ex2_valid_q;
  logic ex2_saturate_q;
  logic ex2_three_reg_q;
  logic [ShWidth-1:0] ex2_sh_q;
  logic signed [PartialWidth-1:0] x0_high_part_q;
  logic signed [PartialWidth-1:0] x0_low_part_q;
  logic signed [PartialWidth-1:0] x1_high_part_q;
  logic signed [PartialWidth-1:0] x1_low_part_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ex2_valid_q <= 1'b0;
      ex2_saturate_q <= 1'b0;
      ex2_three_reg_q <= 1'b0;
      ex2_sh_q <= '0;
    end else if (advance_i) begin
      ex2_valid_q <= valid_i;
      if (valid_i) begin
        ex2_saturate_q <= saturate;
        ex2_three_reg_q <= three_reg_i;
        ex2_sh_q <= sh_i;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (advance_i && valid_i) begin
      x0_high_part_q <= x0_high_part;
      x0_low_part_q  <= x0_low_part;
      x1_high_part_q <= x1_high_part;
      x1_low_part_q  <= x1_low_part;
    end
  end

  // EX2 SUM
  // 49 bits hold two full-scale products without a wrap.
  logic signed [SumWidth-1:0] sum;

  assign sum = (SumWidth'(x0_high_part_q) <<< HalfWidth) +
      (SumWidth'(x1_high_part_q) <<< HalfWidth) + SumWidth'(x0_low_part_q) +
      SumWidth'(x1_low_part_q);

  // EX2 SHIFT AND CLAMP
  // The sum is shifted and narrowed in EX2, so EX3 only adds the late acc_i and
  // saturates. A shifted sum outside 33 bits saturates whatever the accumulator
  // holds, so it is clamped there and the final add is 34 bits wide.
  logic signed [SumWidth-1:0] shifted;
  logic shifted_fits;
  logic [ClampWidth-1:0] clamped;
  logic [TotalWidth-1:0] addend;

  assign shifted = sum >>> ex2_sh_q;
  assign shifted_fits = (shifted[SumWidth-1:XlenWidth] == {(SumWidth - XlenWidth) {shifted[XlenWidth]}});
  assign clamped = shifted_fits ? shifted[ClampWidth-1:0] : (shifted[SumWidth-1] ? ClampMin : ClampMax);
  assign addend = ex2_saturate_q ? {clamped[ClampWidth-1], clamped} : TotalWidth'(shifted[XlenWidth-1:0]);

  // EX2/EX3 REGISTER
  logic ex3_valid_q;
  logic ex3_saturate_q;
  logic ex3_three_reg_q;
  logic [TotalWidth-1:0] addend_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ex3_valid_q <= 1'b0;
      ex3_saturate_q <= 1'b0;
      ex3_three_reg_q <= 1'b0;
    end else if (advance_i) begin
      ex3_valid_q <= ex2_valid_q;
      if (ex2_valid_q) begin
        ex3_saturate_q <= ex2_saturate_q;
        ex3_three_reg_q <= ex2_three_reg_q;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (advance_i && ex2_valid_q) begin
      addend_q <= addend;
    end
  end

  // EX3 ACCUMULATOR
  // acc_i is the EX2 accumulator after the late bypass of mz_exu. It is
  // loaded in each cycle, stalled or not, to start the add at a flop.
  word_t acc_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      acc_q <= '0;
    end else begin
      acc_q <= acc_i;
    end
  end

  // EX3 ACCUMULATE
  logic [TotalWidth-1:0] accumulator;
  logic [TotalWidth-1:0] total;
  logic total_overflow;

  assign accumulator = ex3_three_reg_q ? '0 : {{(TotalWidth - XlenWidth) {acc_q[XlenWidth-1]}}, acc_q};
  assign total = accumulator + addend_q;
  assign total_overflow = (total[TotalWidth-1:XlenWidth-1] != '0) &&
      (total[TotalWidth-1:XlenWidth-1] != '1);

  always_comb begin
    if (ex3_saturate_q && total_overflow) begin
      result_o = total[TotalWidth-1] ? SatMin : SatMax;
    end else begin
      result_o = total[XlenWidth-1:0];
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  logic ex1_take;
  logic inputs_known;
  logic acc_known;
  logic result_defined;
  logic [TotalWidth-1:0] addend_previous;

  assign ex1_take = valid_i && advance_i;
  assign inputs_known = !$isunknown({form_i, three_reg_i, sh_i, x0_i, x1_i, t_i});
  assign acc_known = ex3_three_reg_q || !$isunknown(acc_q);
  assign result_defined = !$isunknown(result_o);

  always_ff @(posedge clk_i) begin
    addend_previous <= addend_q;
  end

  form_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ex1_take && !three_reg_i |-> form_i inside {DmacWrap, DmacSat});

  operands_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ex1_take |-> inputs_known);

  dmul_shift_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ex1_take && three_reg_i |-> !sh_i[ShWidth-1]);

  result_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ex3_valid_q && acc_known |-> result_defined);

  addend_held_when_stalled :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ex3_valid_q && !advance_i |=> ex3_valid_q && addend_q == addend_previous);

  sum_in_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ex2_valid_q |-> sum <= (SumWidth'(1) <<< (SumWidth - 2)) &&
      sum >= -(SumWidth'(1) <<< (SumWidth - 2)) + (SumWidth'(1) <<< HalfWidth));
`endif

endmodule
