// Three execute slots from EX1 to EX3, with the bypass network and branch resolution.
module mz_exu
  import mz_pkg::*;
  import mz_issue_pkg::*;
#(
    parameter mz_cfg_t Cfg = MzDefaultCfg
) (
    input logic clk_i,
    input logic rst_ni,
    input logic hold_i,

    // DE operands
    input mz_slot_op_t       [   NumSlots-1:0]                    de_op_i,
    input dword_t            [   NumSlots-1:0][NumPorts-1:0]      rf_data_i,
    input mz_bypass_select_t [   NumSlots-1:0][NumPorts-1:0][1:0] bypass_select_i,
    input mz_acc_late_t      [NumMulSlots-1:0]                    acc_late_i,

    // Stage control from issue
    input logic           [NumStages-1:0]               ex_valid_i,
    input mz_slot_op_t    [NumStages-1:0][NumSlots-1:0] ex_op_i,
    input tag_t           [NumStages-1:0]               ex_tag_i,
    // verilator lint_off UNUSEDSIGNAL
    input mz_issue_info_t                               ex1_info_i,  // tag unused
    // verilator lint_on UNUSEDSIGNAL

    // Branch resolution
    output mz_redirect_t  ex1_redirect_o,
    output mz_bp_update_t bp_update_o,

    // LSU
    output mz_mem_op_t  [NumMemSlots-1:0] mem_op_o,
    input  mz_mem_res_t [NumMemSlots-1:0] mem_res_i,

    // Results for issue
    output word_t  [   NumSlots-1:0] ex1_imm_data_o,
    output word_t  [   NumSlots-1:0] ex2_imm_data_o,
    output word_t                    ex2_ctrl_data_o,
    output logic                     ex2_taken_o,
    output addr_t                    ex2_target_o,
    output dword_t [NumMemSlots-1:0] ex2_store_data_o,
    input  word_t                    mfc_data_i,
    output dword_t [   NumSlots-1:0] wb_data_o
);

  localparam int unsigned Ex1 = 0;
  localparam int unsigned Ex2 = 1;
  localparam int unsigned Ex3 = 2;
  localparam int unsigned CtrlSlot = NumSlots - 1;
  localparam word_t ImmRegMask = 32'hFFFF_F000;

  // STAGE RESULTS
  dword_t [NumSlots-1:0] ex1_result;
  dword_t [NumSlots-1:0] ex2_result;
  dword_t [NumSlots-1:0] ex3_result;
  dword_t [NumWriters-1:0] writer_data;
  word_t [NumMulSlots-1:0] dmac_result;

  always_comb begin
    for (int s = 0; s < NumSlots; s++) begin
      writer_data[Ex1*NumSlots+s] = ex1_result[s];
      writer_data[Ex2*NumSlots+s] = ex2_result[s];
      writer_data[Ex3*NumSlots+s] = ex3_result[s];
    end
  end

  // DE OPERANDS
  dword_t [NumSlots-1:0][NumPorts-1:0] de_operand;

  for (genvar s = 0; s < NumSlots; s++) begin : g_de_slot
    for (genvar p = 0; p < NumPorts; p++) begin : g_de_port
      dword_t bypassed;

      mz_exu_operand #(
          .Cfg(Cfg)
      ) u_operand (
          .sel_i        (bypass_select_i[s][p]),
          .rf_data_i    (rf_data_i[s][p]),
          .writer_data_i(writer_data),
          .data_o       (bypassed)
      );

      if (p == PortB) begin : g_imm
        assign de_operand[s][p] = de_op_i[s].b_imm ? {32'b0, de_op_i[s].imm} : bypassed;
      end else begin : g_reg
        assign de_operand[s][p] = bypassed;
      end
    end
  end

  // LATE ACCUMULATOR CATCH-UP
  // A DMAC whose accumulator comes from an older DMAC still in flight takes that result when
  // the older bundle passes EX3, in whichever of EX1 or EX2 it waits then.
  mz_acc_late_t [NumMulSlots-1:0] ex1_late_q;
  mz_acc_late_t [NumMulSlots-1:0] ex2_late_q;
  logic [NumMulSlots-1:0] ex1_catch;
  logic [NumMulSlots-1:0] ex2_catch;

  function automatic logic late_hit(input mz_acc_late_t late, input logic ex3_valid,
                                    input tag_t ex3_tag, input mz_slot_op_t [NumSlots-1:0] ex3_op);
    return late.pending && ex3_valid && (ex3_tag == late.tag)
        && (late.slot < SlotIdxWidth'(NumMulSlots)) && (ex3_op[late.slot].result == ResDmac);
  endfunction

  always_comb begin
    for (int s = 0; s < NumMulSlots; s++) begin
      ex1_catch[s] = late_hit(ex1_late_q[s], ex_valid_i[Ex3], ex_tag_i[Ex3], ex_op_i[Ex3]);
      ex2_catch[s] = late_hit(ex2_late_q[s], ex_valid_i[Ex3], ex_tag_i[Ex3], ex_op_i[Ex3]);
    end
  end

  // EX1 REGISTERS
  dword_t [NumSlots-1:0][NumPorts-1:0] ex1_operand_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ex1_operand_q <= '0;
      ex1_late_q <= '0;
    end else if (!hold_i) begin
      ex1_operand_q <= de_operand;
      ex1_late_q <= acc_late_i;
    end else begin
      for (int s = 0; s < NumMulSlots; s++) begin
        if (ex1_catch[s]) begin
          ex1_operand_q[s][PortC] <= {32'b0, dmac_result[ex1_late_q[s].slot[0]]};
          ex1_late_q[s].pending   <= 1'b0;
        end
      end
    end
  end

  // EX1 CONTROL COPIES
  // The EX1 fields that select data are loaded from de_op_i on the same enable and reset as
  // ex_op_q in mz_issue. The ALU function, the result select and the operand selects of the
  // shifter and the DMAC then start at a local flop instead of behind the input delay of ex_op_i.
  typedef struct packed {
    mz_alu_fn_e alu_fn;
    logic       take_alu;
    logic       take_imm;  // operand B passes through
  } result_ctrl_t;

  typedef struct packed {
    logic       take_xsh;
    mz_xsh_op_e xsh_op;
    logic       xsh_amount_imm;
    logic [4:0] xsh_amount;
    logic [4:0] xsh_pos;
    logic [5:0] xsh_len;
    logic       dmac_three;
  } unit_ctrl_t;

  // verilator lint_off UNUSEDSIGNAL
  // Slot 2 has no shifter and gives the ALU result for ResXsh
  function automatic result_ctrl_t result_ctrl(input mz_slot_op_t op, input logic has_shifter);
    result_ctrl_t ctrl;
    ctrl.alu_fn   = op.alu_fn;
    ctrl.take_alu = (op.result != ResImm) && !(has_shifter && (op.result == ResXsh));
    ctrl.take_imm = (op.result == ResImm);
    return ctrl;
  endfunction

  function automatic unit_ctrl_t unit_ctrl(input mz_slot_op_t op);
    unit_ctrl_t ctrl;
    ctrl.take_xsh       = (op.result == ResXsh);
    ctrl.xsh_op         = op.xsh_op;
    ctrl.xsh_amount_imm = op.xsh_amount_imm;
    ctrl.xsh_amount     = op.xsh_amount;
    ctrl.xsh_pos        = op.xsh_pos;
    ctrl.xsh_len        = op.xsh_len;
    ctrl.dmac_three     = op.dmac_three;
    return ctrl;
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  result_ctrl_t [NumSlots-1:0] de_result_ctrl;
  result_ctrl_t [NumSlots-1:0] ex1_result_ctrl_q;
  unit_ctrl_t [NumMulSlots-1:0] de_unit_ctrl;
  unit_ctrl_t [NumMulSlots-1:0] ex1_unit_ctrl_q;

  always_comb begin
    for (int s = 0; s < NumSlots; s++) begin
      de_result_ctrl[s] = result_ctrl(de_op_i[s], s < NumMulSlots);
    end
    for (int s = 0; s < NumMulSlots; s++) begin
      de_unit_ctrl[s] = unit_ctrl(de_op_i[s]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int s = 0; s < NumSlots; s++) begin
        ex1_result_ctrl_q[s] <= result_ctrl('0, s < NumMulSlots);
      end
      for (int s = 0; s < NumMulSlots; s++) begin
        ex1_unit_ctrl_q[s] <= unit_ctrl('0);
      end
    end else if (!hold_i) begin
      ex1_result_ctrl_q <= de_result_ctrl;
      ex1_unit_ctrl_q   <= de_unit_ctrl;
    end
  end

  // EX1 WORK
  word_t [NumSlots-1:0] ex1_a;
  word_t [NumSlots-1:0] ex1_b;
  word_t [NumSlots-1:0] alu_result;
  word_t [NumMulSlots-1:0] xsh_result;
  dword_t [NumMulSlots-1:0] mul_result;
  word_t [NumMulSlots-1:0] ex1_acc;

  for (genvar s = 0; s < NumSlots; s++) begin : g_ex1_slot
    // verilator lint_off UNUSEDSIGNAL
    mz_slot_op_t op;  // units read only their fields
    // verilator lint_on UNUSEDSIGNAL

    result_ctrl_t ctrl;
    logic shift_take;
    word_t shift_data;

    assign op = ex_op_i[Ex1][s];
    assign ctrl = ex1_result_ctrl_q[s];
    assign ex1_a[s] = ex1_operand_q[s][PortA][31:0];
    assign ex1_b[s] = ex1_operand_q[s][PortB][31:0];

    mz_alu #(
        .Cfg(Cfg)
    ) u_alu (
        .fn_i    (ctrl.alu_fn),
        .a_i     (ex1_a[s]),
        .b_i     (ex1_b[s]),
        .result_o(alu_result[s])
    );

    if (s < NumMulSlots) begin : g_mul
      // verilator lint_off UNUSEDSIGNAL
      unit_ctrl_t unit;  // the DMAC reads dmac_three in EX3 WORK
      // verilator lint_on UNUSEDSIGNAL

      assign unit = ex1_unit_ctrl_q[s];

      mz_xshift #(
          .Cfg(Cfg)
      ) u_xshift (
          .valid_i (ex_valid_i[Ex1] && unit.take_xsh),
          .op_i    (unit.xsh_op),
          .lo_i    (ex1_a[s]),
          .hi_i    (ex1_operand_q[s][PortA][63:32]),
          .amount_i(unit.xsh_amount_imm ? unit.xsh_amount : ex1_b[s][4:0]),
          .pos_i   (unit.xsh_pos),
          .len_i   (unit.xsh_len),
          .old_i   (ex1_operand_q[s][PortC][31:0]),
          .result_o(xsh_result[s])
      );

      mz_mul32 #(
          .Cfg(Cfg)
      ) u_mul32 (
          .clk_i    (clk_i),
          .rst_ni   (rst_ni),
          .advance_i(!hold_i),
          .valid_i  (ex_valid_i[Ex1] && (op.result == ResMul)),
          .fn_i     (op.mul_fn),
          .a_i      (ex1_a[s]),
          .b_i      (ex1_b[s]),
          .result_o (mul_result[s])
      );

      assign ex1_acc[s] = ex1_catch[s] ? dmac_result[ex1_late_q[s].slot[0]]
                                       : ex1_operand_q[s][PortC][31:0];

      assign shift_take = unit.take_xsh;
      assign shift_data = xsh_result[s];
    end else begin : g_no_mul
      assign shift_take = 1'b0;
      assign shift_data = '0;
    end

    // One-hot result select
    assign ex1_result[s] = {
      32'b0,
      ({32{ctrl.take_alu}} & alu_result[s])
          | ({32{ctrl.take_imm}} & ex1_b[s])
          | ({32{shift_take}} & shift_data)
    };

    assign ex1_imm_data_o[s] = (op.imm_from_a ? ex1_a[s] : ex1_b[s]) & ImmRegMask;
  end

  // MEMORY OPERATIONS
  for (genvar m = 0; m < NumMemSlots; m++) begin : g_mem_op
    // verilator lint_off UNUSEDSIGNAL
    mz_slot_op_t op;  // memory fields only
    // verilator lint_on UNUSEDSIGNAL

    assign op = ex_op_i[Ex1][m+1];

    always_comb begin
      mem_op_o[m].valid = ex_valid_i[Ex1] && op.mem;
      mem_op_o[m].store = op.store;
      mem_op_o[m].size = op.size;
      mem_op_o[m].sign = op.sign;
      mem_op_o[m].use_ag = op.use_ag;
      mem_op_o[m].ag = op.ag;
      mem_op_o[m].base = ex1_a[m+1];
      mem_op_o[m].offset = op.imm;
      mem_op_o[m].wdata = ex1_operand_q[m+1][PortC];
      mem_op_o[m].rd = op.rd;
    end
  end

  // BRANCH RESOLUTION
  // verilator lint_off UNUSEDSIGNAL
  mz_slot_op_t ctrl_op;  // branch fields only
  // verilator lint_on UNUSEDSIGNAL
  word_t branch_a;
  word_t branch_b;
  logic cond_true;
  logic taken;
  addr_t target;
  logic held_q;
  logic first_cycle;
  logic mispredict;

  assign ctrl_op  = ex_op_i[Ex1][CtrlSlot];
  assign branch_a = ex1_a[CtrlSlot];
  assign branch_b = ex1_b[CtrlSlot];

  always_comb begin
    unique case (ctrl_op.cond)
      CondEq:  cond_true = (branch_a == branch_b);
      CondNe:  cond_true = (branch_a != branch_b);
      CondLt:  cond_true = ($signed(branch_a) < $signed(branch_b));
      CondGe:  cond_true = ($signed(branch_a) >= $signed(branch_b));
      CondLtu: cond_true = (branch_a < branch_b);
      default: cond_true = (branch_a >= branch_b);
    endcase
  end

  always_comb begin
    taken  = 1'b0;
    target = ctrl_op.target;
    unique case (ctrl_op.branch)
      BrCond: taken = cond_true;
      BrJump, BrCall: taken = 1'b1;
      BrJr, BrCallr, BrRet: begin
        taken  = 1'b1;
        target = {branch_a[31:2], 2'b00};
      end
      default: taken = 1'b0;
    endcase
  end

  // A bundle held in EX1 was resolved in its first cycle there
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_q <= 1'b0;
    end else begin
      held_q <= hold_i;
    end
  end

  // A predicted bundle without a taken transfer is left to EX2 where it may be
  // a loop back edge, which only the committed loop registers can confirm.
  logic loop_guess;

  assign first_cycle = ex_valid_i[Ex1] && !held_q;
  assign loop_guess = ex1_info_i.pred_taken && !taken
      && ((ctrl_op.branch == BrNone) || (ctrl_op.target != ex1_info_i.pred_target));
  assign mispredict = first_cycle && (taken ? (!ex1_info_i.pred_taken
      || (target != ex1_info_i.pred_target)) : (ex1_info_i.pred_taken && !loop_guess));

  always_comb begin
    ex1_redirect_o = '0;
    ex1_redirect_o.valid = mispredict;
    ex1_redirect_o.kind = RedirBranch;
    ex1_redirect_o.pc = taken ? target : ex1_info_i.fallthrough;
  end

  // The fall-through address is pc + 4 * len already, so only word bits 3:2 are added here. On a
  // carry out of them the upper bits are those of the fall-through, which keeps a 28-bit
  // increment off the path from ex1_info_i to the BTB.
  logic [2:0] last_low;  // carry and word bits 3:2
  addr_t last_word;

  assign last_low = {1'b0, ex1_info_i.pc[3:2]} + {1'b0, ex1_info_i.len - 2'd1};
  assign last_word = {
    last_low[2] ? ex1_info_i.fallthrough[31:4] : ex1_info_i.pc[31:4],
    last_low[1:0],
    ex1_info_i.pc[1:0]
  };

  always_comb begin
    bp_update_o.valid = first_cycle && ((ctrl_op.branch != BrNone) || ex1_info_i.pred_taken);
    bp_update_o.pc = ex1_info_i.pc;
    bp_update_o.last_word = last_word;
    bp_update_o.taken = taken;
    bp_update_o.target = target;
    bp_update_o.is_call = (ctrl_op.branch == BrCall) || (ctrl_op.branch == BrCallr);
    bp_update_o.is_return = (ctrl_op.branch == BrRet);
  end

  // EX2 REGISTERS
  dword_t [NumSlots-1:0] ex2_result_q;
  word_t [NumSlots-1:0] ex2_imm_data_q;
  word_t ex2_ctrl_data_q;
  logic ex2_taken_q;
  addr_t ex2_target_q;
  dword_t [NumMemSlots-1:0] ex2_store_data_q;
  word_t [NumMulSlots-1:0] ex2_acc_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ex2_result_q <= '0;
      ex2_imm_data_q <= '0;
      ex2_ctrl_data_q <= '0;
      ex2_taken_q <= 1'b0;
      ex2_target_q <= '0;
      ex2_store_data_q <= '0;
      ex2_acc_q <= '0;
      ex2_late_q <= '0;
    end else if (!hold_i) begin
      ex2_result_q <= ex1_result;
      ex2_imm_data_q <= ex1_imm_data_o;
      ex2_ctrl_data_q <= ex1_a[CtrlSlot];
      ex2_taken_q <= taken;
      ex2_target_q <= target;
      for (int m = 0; m < NumMemSlots; m++) begin
        ex2_store_data_q[m] <= ex1_operand_q[m+1][PortC];
      end
      for (int s = 0; s < NumMulSlots; s++) begin
        ex2_acc_q[s] <= ex1_acc[s];
        ex2_late_q[s] <= ex1_late_q[s];
        ex2_late_q[s].pending <= ex1_late_q[s].pending && !ex1_catch[s];
      end
    end else begin
      for (int s = 0; s < NumMulSlots; s++) begin
        if (ex2_catch[s]) begin
          ex2_acc_q[s] <= dmac_result[ex2_late_q[s].slot[0]];
          ex2_late_q[s].pending <= 1'b0;
        end
      end
    end
  end

  assign ex2_imm_data_o = ex2_imm_data_q;
  assign ex2_ctrl_data_o = ex2_ctrl_data_q;
  assign ex2_taken_o = ex2_taken_q;
  assign ex2_target_o = ex2_target_q;
  assign ex2_store_data_o = ex2_store_data_q;

  // EX2 WORK
  word_t [NumMulSlots-1:0] ex2_acc;

  for (genvar s = 0; s < NumSlots; s++) begin : g_ex2_slot
    mz_result_e result;

    assign result = ex_op_i[Ex2][s].result;

    // The guarded indices stay in range in slots that skip the arm
    always_comb begin
      ex2_result[s] = ex2_result_q[s];
      if ((s > 0) && (result == ResLoad)) ex2_result[s] = mem_res_i[(s>0)?s-1 : 0].rdata;
      if ((s < NumMulSlots) && (result == ResMul))
        ex2_result[s] = mul_result[(s<NumMulSlots)?s : 0];
      if ((s == CtrlSlot) && (result == ResMfc)) ex2_result[s] = {32'b0, mfc_data_i};
    end
  end

  always_comb begin
    for (int s = 0; s < NumMulSlots; s++) begin
      ex2_acc[s] = ex2_catch[s] ? dmac_result[ex2_late_q[s].slot[0]] : ex2_acc_q[s];
    end
  end

  // EX3 REGISTERS
  // The EX3 accumulator register sits in mz_dmac.
  dword_t [NumSlots-1:0] ex3_result_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ex3_result_q <= '0;
    end else begin
      ex3_result_q <= ex2_result;
    end
  end

  // EX3 WORK
  for (genvar s = 0; s < NumSlots; s++) begin : g_ex3_slot
    if (s < NumMulSlots) begin : g_dmac
      // verilator lint_off UNUSEDSIGNAL
      mz_slot_op_t op1;  // DMAC fields only
      // verilator lint_on UNUSEDSIGNAL

      logic three_reg;

      assign op1 = ex_op_i[Ex1][s];
      assign three_reg = ex1_unit_ctrl_q[s].dmac_three;

      mz_dmac #(
          .Cfg(Cfg)
      ) u_dmac (
          .clk_i      (clk_i),
          .rst_ni     (rst_ni),
          .advance_i  (!hold_i),
          .valid_i    (ex_valid_i[Ex1] && (op1.result == ResDmac)),
          .form_i     (op1.dmac_form),
          .three_reg_i(three_reg),
          .sh_i       (op1.dmac_shift),
          .x0_i       (ex1_a[s]),
          .x1_i       (three_reg ? ex1_b[s] : ex1_operand_q[s][PortA][63:32]),
          .t_i        (three_reg ? ex1_operand_q[s][PortC][31:0] : ex1_b[s]),
          .acc_i      (ex2_acc[s]),
          .result_o   (dmac_result[s])
      );

      assign ex3_result[s] = (ex_op_i[Ex3][s].result == ResDmac) ? {32'b0, dmac_result[s]} : ex3_result_q[s];
    end else begin : g_plain
      assign ex3_result[s] = ex3_result_q[s];
    end
  end

  assign wb_data_o = ex3_result;

  // ASSERTIONS
`ifndef SYNTHESIS
  // The older DMAC always reaches EX3 before the waiting one leaves EX2
  for (genvar s = 0; s < NumMulSlots; s++) begin : g_late_check
    late_caught_before_ex3 :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        ex_valid_i[Ex2] && !hold_i && ex2_late_q[s].pending |-> ex2_catch[s]);

    late_only_for_dmac :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        ex_valid_i[Ex1] && ex1_late_q[s].pending |-> ex_op_i[Ex1][s].acc_read);
  end

  // The control copies always match ex_op_i
  for (genvar s = 0; s < NumSlots; s++) begin : g_result_ctrl_check
    result_ctrl_t expected;

    assign expected = result_ctrl(ex_op_i[Ex1][s], s < NumMulSlots);

    result_ctrl_follows_op :
    assert property (@(posedge clk_i) disable iff (!rst_ni) ex1_result_ctrl_q[s] == expected);
  end

  for (genvar s = 0; s < NumMulSlots; s++) begin : g_unit_ctrl_check
    unit_ctrl_t expected;

    assign expected = unit_ctrl(ex_op_i[Ex1][s]);

    unit_ctrl_follows_op :
    assert property (@(posedge clk_i) disable iff (!rst_ni) ex1_unit_ctrl_q[s] == expected);
  end

  // A bundle of zero length gives a wrong last word, but never reaches the BTB
  last_word_is_sum :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      bp_update_o.valid |-> last_word == ex1_info_i.pc + {28'b0, ex1_info_i.len - 2'd1, 2'b00});

  redirect_aligned :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ex1_redirect_o.valid |-> ex1_redirect_o.pc[1:0] == 2'b00);

  branch_in_slot2_only :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ex_valid_i[Ex1] |-> (ex_op_i[Ex1][0].branch == BrNone) && (ex_op_i[Ex1][1].branch == BrNone));

  no_load_in_slot0 :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ex_valid_i[Ex1] |-> !ex_op_i[Ex1][0].mem);
`endif

endmodule
