// Loop registers of the commit point, with the loop plan formed in EX1.
module mz_commit_loop
  import mz_pkg::*;
  import mz_issue_pkg::*;
#(
    // verilator lint_off UNUSEDPARAM
    // Every unit takes the configuration, although this one has no option.
    parameter mz_cfg_t Cfg = MzDefaultCfg,
    // verilator lint_on UNUSEDPARAM
    localparam int unsigned NumLoops = 2
) (
    input logic clk_i,
    input logic rst_ni,
    input logic hold_i,

    // EX1 bundle
    input  addr_t       ex1_fallthrough_i,
    input  logic        ex1_pred_taken_i,
    input  addr_t       ex1_pred_target_i,
    // verilator lint_off UNUSEDSIGNAL
    // Only the loop and control fields of the bundle are read here.
    input  mz_slot_op_t ex1_ctrl_i,         // slot 2

    // EX2 bundle
    input  logic           ex2_valid_i,
    input  mz_issue_info_t ex2_info_i,
    input  mz_slot_op_t    ex2_ctrl_i,       // slot 2
    // verilator lint_on UNUSEDSIGNAL
    input  word_t          ex2_ctrl_data_i,  // slot 2 operand A
    input  logic           ex2_taken_i,
    input  logic           commit_i,
    input  logic           flush_i,

    // Control register write
    input logic                  cr_we_i,      // a register of the commit point
    input logic [CrIdxWidth-1:0] cr_select_i,
    input word_t                 cr_data_i,    // masked MTC data
    input word_t                 cr_src_i,

    // Next PC without a transfer
    output logic  skip_o,           // LOOP with a zero count
    output addr_t loop_pc_o,
    output addr_t skip_pc_o,
    output logic  loop_redirect_o,  // fetch did not go to loop_pc_o
    output logic  skip_redirect_o,  // fetch did not go to skip_pc_o

    // Registers and their copies
    output addr_t              [NumLoops-1:0] start_o,
    output addr_t              [NumLoops-1:0] end_addr_o,
    output word_t              [NumLoops-1:0] count_o,
    output mz_retire_loop_t    [NumLoops-1:0] retire_o,
    output mz_loop_restore_t                  fetch_loop_o,
    output mz_loop_reg_count_t                reg_count_o    // count of a register LOOP, a cycle late
);

  addr_t [NumLoops-1:0] loop_start_q;
  addr_t [NumLoops-1:0] loop_end_q;
  word_t [NumLoops-1:0] loop_count_q;

  // LOOP PLAN
  // The loop-end check, the loop PCs and their fetch compares are formed in EX1
  // against the loop registers the bundle will meet in EX2. The branch outcome
  // and the register count of a LOOP come late from mz_exu and only select.
  typedef struct packed {
    logic [NumLoops-1:0] step;           // without a branch or a LOOP skip
    addr_t               loop_pc;        // next PC without a transfer
    addr_t               skip_pc;        // LEn of a LOOP in the bundle
    logic                loop_redirect;  // fetch did not go to loop_pc
    logic                skip_redirect;  // fetch did not go to skip_pc
  } loop_plan_t;

  // verilator lint_off UNUSEDSIGNAL
  function automatic loop_plan_t plan_loops(
      input mz_slot_op_t op, input addr_t fallthrough, input logic pred_taken,
      input addr_t pred_target, input addr_t [NumLoops-1:0] start,
      input addr_t [NumLoops-1:0] end_addr, input word_t [NumLoops-1:0] count);
    // verilator lint_on UNUSEDSIGNAL
    loop_plan_t plan;
    logic [NumLoops-1:0] back_edge;
    logic sys_transfer;
    logic mtc;
    logic writes_loop;
    logic edge_taken;
    addr_t fetched;

    sys_transfer = op.sys && ((op.sys_fn == SysRte) || (op.sys_fn == SysReti));
    mtc = op.sys && (op.sys_fn == SysMtc);

    // Loop 1 is checked only when loop 0 took no back edge
    edge_taken = 1'b0;
    for (int n = 0; n < NumLoops; n++) begin
      writes_loop = (op.loop && (op.loop_n == n[0]))
          || (mtc && ((op.cr == CrLs0 + CrIdxWidth'(3 * n))
                   || (op.cr == CrLe0 + CrIdxWidth'(3 * n))
                   || (op.cr == CrLc0 + CrIdxWidth'(3 * n))));
      plan.step[n] = !sys_transfer && !edge_taken && !writes_loop && (count[n] != '0)
          && (fallthrough == end_addr[n]);
      back_edge[n] = plan.step[n] && (count[n] != 32'd1);
      edge_taken = edge_taken || back_edge[n];
    end

    if (back_edge[0]) plan.loop_pc = start[0];
    else if (back_edge[1]) plan.loop_pc = start[1];
    else plan.loop_pc = fallthrough;
    plan.skip_pc = fallthrough + {17'b0, op.loop_len, 2'b00};

    // A predicted bundle without a taken transfer was left to EX2 by the same
    // rule as in EX1, and fetch went on from the predicted target.
    if (pred_taken && ((op.branch == BrNone) || (op.target != pred_target))) begin
      fetched = pred_target;
    end else begin
      fetched = fallthrough;
    end
    plan.loop_redirect = (plan.loop_pc != fetched);
    plan.skip_redirect = (plan.skip_pc != fetched);
    return plan;
  endfunction

  loop_plan_t plan_q;

  // LOOP SET-UP
  addr_t fallthrough;
  word_t loop_op_count;
  logic loop_skip;

  assign fallthrough = ex2_info_i.fallthrough;
  assign loop_op_count = ex2_ctrl_i.loop_imm ? {22'b0, ex2_ctrl_i.loop_count} : ex2_ctrl_data_i;
  assign loop_skip = ex2_ctrl_i.loop && (loop_op_count == '0);

  // LOOP BACK EDGES
  logic late_transfer;
  logic [NumLoops-1:0] loop_step;

  assign late_transfer = ex2_taken_i || loop_skip;
  assign loop_step = late_transfer ? '0 : plan_q.step;

  assign skip_o = loop_skip;
  assign loop_pc_o = plan_q.loop_pc;
  assign skip_pc_o = plan_q.skip_pc;
  assign loop_redirect_o = plan_q.loop_redirect;
  assign skip_redirect_o = plan_q.skip_redirect;

  // RETIRE VALUES
  logic  [NumLoops-1:0] loop_we;
  addr_t [NumLoops-1:0] loop_start_d;
  addr_t [NumLoops-1:0] loop_end_d;
  word_t [NumLoops-1:0] loop_count_d;

  always_comb begin
    for (int n = 0; n < NumLoops; n++) begin
      loop_we[n] = 1'b0;
      loop_start_d[n] = loop_start_q[n];
      loop_end_d[n] = loop_end_q[n];
      loop_count_d[n] = loop_count_q[n];
      if (ex2_ctrl_i.loop && (ex2_ctrl_i.loop_n == n[0])) begin
        loop_we[n] = 1'b1;
        loop_start_d[n] = fallthrough;
        loop_end_d[n] = plan_q.skip_pc;
        loop_count_d[n] = loop_op_count;
      end else if (loop_step[n]) begin
        loop_we[n] = 1'b1;
        loop_count_d[n] = loop_count_q[n] - 32'd1;
      end
    end
  end

  always_comb begin
    retire_o = '0;
    for (int n = 0; n < NumLoops; n++) begin
      retire_o[n].we = commit_i && loop_we[n];
      if (retire_o[n].we) begin
        retire_o[n].start = loop_start_d[n];
        retire_o[n].end_addr = loop_end_d[n];
        retire_o[n].count = loop_count_d[n];
      end
    end
  end

  // NEXT LOOP REGISTERS
  addr_t [NumLoops-1:0] loop_start_next;
  addr_t [NumLoops-1:0] loop_end_next;
  word_t [NumLoops-1:0] loop_count_next;

  // The set-up and the step depend on late operands, so they are applied last.
  // A step drops a control register write to its loop.
  logic  [NumLoops-1:0] set_up;
  logic  [NumLoops-1:0] stepped;

  always_comb begin
    for (int n = 0; n < NumLoops; n++) begin
      set_up[n] = commit_i && ex2_ctrl_i.loop && (ex2_ctrl_i.loop_n == n[0]);
      stepped[n] = commit_i && loop_step[n];
      loop_start_next[n] = loop_start_q[n];
      loop_end_next[n] = loop_end_q[n];
      loop_count_next[n] = loop_count_q[n];
      if (cr_we_i && !stepped[n]) begin
        if (cr_select_i == CrLs0 + CrIdxWidth'(3 * n)) loop_start_next[n] = cr_data_i;
        if (cr_select_i == CrLe0 + CrIdxWidth'(3 * n)) loop_end_next[n] = cr_data_i;
        if (cr_select_i == CrLc0 + CrIdxWidth'(3 * n)) loop_count_next[n] = cr_data_i;
      end
      if (stepped[n]) begin
        loop_count_next[n] = loop_count_q[n] - 32'd1;
      end
      if (set_up[n]) begin
        loop_start_next[n] = fallthrough;
        loop_end_next[n]   = plan_q.skip_pc;
        loop_count_next[n] = loop_op_count;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      loop_start_q <= '0;
      loop_end_q   <= '0;
      loop_count_q <= '0;
    end else begin
      loop_start_q <= loop_start_next;
      loop_end_q   <= loop_end_next;
      loop_count_q <= loop_count_next;
    end
  end

  assign start_o    = loop_start_q;
  assign end_addr_o = loop_end_q;
  assign count_o    = loop_count_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      plan_q <= '0;
    end else if (!hold_i) begin
      plan_q <= plan_loops(
          ex1_ctrl_i,
          ex1_fallthrough_i,
          ex1_pred_taken_i,
          ex1_pred_target_i,
          loop_start_next,
          loop_end_next,
          loop_count_next
      );
    end
  end

  // FETCH LOOP STATE
  // A commit redirect carries the loop registers after its bundle. The fetch
  // form of the count and of the count after a step is kept beside each
  // count, so the late commit decision only selects.
  mz_loop_count_t [NumLoops-1:0] count_fetch_q;
  mz_loop_count_t [NumLoops-1:0] step_fetch_q;
  mz_loop_count_t op_fetch;
  mz_loop_count_t mtc_fetch;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int n = 0; n < NumLoops; n++) begin
        count_fetch_q[n] <= fetch_loop_count('0);
        step_fetch_q[n]  <= fetch_loop_count('1);
      end
    end else begin
      for (int n = 0; n < NumLoops; n++) begin
        count_fetch_q[n] <= fetch_loop_count(loop_count_next[n]);
        step_fetch_q[n]  <= fetch_loop_count(loop_count_next[n] - 32'd1);
      end
    end
  end

  assign op_fetch  = fetch_loop_count(loop_op_count);
  assign mtc_fetch = fetch_loop_count(cr_src_i);

  always_comb begin
    fetch_loop_o = '0;
    fetch_loop_o.counts = 1'b1;
    fetch_loop_o.regs = 1'b1;
    for (int n = 0; n < NumLoops; n++) begin
      if (set_up[n]) begin
        fetch_loop_o.count[n] = op_fetch;
      end else if (stepped[n]) begin
        fetch_loop_o.count[n] = step_fetch_q[n];
      end else if (cr_we_i && (cr_select_i == CrLc0 + CrIdxWidth'(3 * n))) begin
        fetch_loop_o.count[n] = mtc_fetch;
      end else begin
        fetch_loop_o.count[n] = count_fetch_q[n];
      end
      fetch_loop_o.start[n] = loop_start_next[n];
      fetch_loop_o.end_addr[n] = loop_end_next[n];
    end
  end

  // The register count of a LOOP that commits without a redirect follows one
  // cycle later, from the registers.
  logic reg_count_q;
  logic reg_count_n_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reg_count_q   <= 1'b0;
      reg_count_n_q <= 1'b0;
    end else begin
      reg_count_q   <= commit_i && !flush_i && ex2_ctrl_i.loop && !ex2_ctrl_i.loop_imm;
      reg_count_n_q <= ex2_ctrl_i.loop_n;
    end
  end

  assign reg_count_o.valid = reg_count_q;
  assign reg_count_o.loop_n = reg_count_n_q;
  assign reg_count_o.count = loop_count_q[reg_count_n_q];

  // ASSERTIONS
`ifndef SYNTHESIS
  // EX1 plan against the EX2 registers
  loop_plan_t plan_now;
  logic [NumLoops-1:0] count_current;

  assign plan_now = plan_loops(
      ex2_ctrl_i,
      fallthrough,
      ex2_info_i.pred_taken,
      ex2_info_i.pred_target,
      loop_start_q,
      loop_end_q,
      loop_count_q
  );

  always_comb begin
    for (int n = 0; n < NumLoops; n++) begin
      count_current[n] = fetch_loop_o.count[n] == fetch_loop_count(loop_count_next[n]);
    end
  end

  loop_plan_current :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ex2_valid_i |-> plan_q == plan_now);

  fetch_count_current :
  assert property (@(posedge clk_i) disable iff (!rst_ni) &count_current);
`endif

endmodule
