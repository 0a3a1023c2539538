// Debug halt, resume and single step at the commit point.
module mz_commit_debug
  import mz_pkg::*;
  import mz_issue_pkg::*;
#(
    // verilator lint_off UNUSEDPARAM
    // Every unit takes the configuration, although this one has no option.
    parameter mz_cfg_t Cfg = MzDefaultCfg
    // verilator lint_on UNUSEDPARAM
) (
    input logic clk_i,
    input logic rst_ni,

    // EX2 bundle
    input logic                          ex2_valid_i,
    input logic                          hold_i,
    // verilator lint_off UNUSEDSIGNAL
    // Breakpoints and watchpoints read only a few fields of these.
    input addr_t                         ex2_pc_i,
    input mz_slot_op_t [   NumSlots-1:0] ex2_op_i,
    input mz_mem_res_t [NumMemSlots-1:0] mem_res_i,
    input mz_dbg_req_t                   dbg_i,
    // verilator lint_on UNUSEDSIGNAL
    input logic                          running_i,

    // Commit decision
    input logic take_i,    // interrupt entry
    input logic fire_i,
    input logic replay_i,
    input logic commit_i,

    output logic          halted_o,
    output logic          step_o,
    output logic          stop_before_o,  // breakpoint, the EX2 bundle does not run
    output logic          stop_after_o,
    output logic          stop_idle_o,
    output logic          take_o,
    output logic          resume_o,
    output mz_dbg_cause_e cause_o,
    output logic          wp_hit_o,
    output logic          wp_irq_o,       // a hit that interrupts and does not halt
    output logic          bkpt_o
);

  logic halted_q;
  logic step_q;
  logic skip_bp_q;  // the first bundle after a resume passes its breakpoint

  // BREAKPOINTS AND WATCHPOINTS
  logic bp_hit;

  always_comb begin
    bp_hit = 1'b0;
    for (int b = 0; b < NumBreakpoints; b++) begin
      if (dbg_i.bp[b].enable && (dbg_i.bp[b].addr == ex2_pc_i[AddrWidth-1:2])) begin
        bp_hit = 1'b1;
      end
    end
    wp_hit_o = 1'b0;
    wp_irq_o = 1'b0;
    for (int m = 0; m < NumMemSlots; m++) begin
      for (int w = 0; w < NumWatchpoints; w++) begin
        if (ex2_op_i[m+1].mem && (((mem_res_i[m].addr ^ dbg_i.wp[w].addr) & dbg_i.wp[w].mask) == '0)
            && (ex2_op_i[m+1].store ? dbg_i.wp[w].write : dbg_i.wp[w].read)) begin
          if (dbg_i.wp[w].irq) wp_irq_o = 1'b1;
          else wp_hit_o = 1'b1;
        end
      end
    end
  end

  assign bkpt_o = ex2_op_i[NumSlots-1].sys && (ex2_op_i[NumSlots-1].sys_fn == SysBkpt)
      && dbg_i.bkpt_en;

  // HALT DECISION
  // An interrupt entry wins over a halt at the same boundary. A step waits for
  // its bundle to run again after a D-cache replay, and the halt request,
  // which mz_debug holds through the step, waits with it.
  assign stop_before_o = ex2_valid_i && !hold_i && running_i && !halted_q && !skip_bp_q
      && bp_hit && !take_i;
  assign stop_after_o = fire_i && ((step_q ? !replay_i : dbg_i.halt) ||
      (commit_i && (wp_hit_o || bkpt_o)));
  assign stop_idle_o = dbg_i.halt && running_i && !halted_q && !step_q && !ex2_valid_i
      && !hold_i && !take_i;
  assign take_o = stop_before_o || stop_after_o || stop_idle_o;
  assign resume_o = halted_q && !hold_i && (!dbg_i.halt || dbg_i.step);

  always_comb begin
    if (stop_before_o) cause_o = DbgCauseBreakpoint;
    else if (step_q) cause_o = DbgCauseStep;
    else if (commit_i && wp_hit_o) cause_o = DbgCauseWatchpoint;
    else if (commit_i && bkpt_o) cause_o = DbgCauseBkpt;
    else cause_o = DbgCauseHalt;
  end

  // HALT AND STEP STATE
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      halted_q  <= 1'b0;
      step_q    <= 1'b0;
      skip_bp_q <= 1'b0;
    end else begin
      if (take_o) begin
        halted_q <= 1'b1;
        step_q   <= 1'b0;
      end else if (resume_o) begin
        halted_q <= 1'b0;
        step_q   <= dbg_i.step;
      end
      if (resume_o) begin
        skip_bp_q <= 1'b1;
      end else if (fire_i && !replay_i) begin
        skip_bp_q <= 1'b0;
      end
    end
  end

  assign halted_o = halted_q;
  assign step_o   = step_q;

  // ASSERTIONS
`ifndef SYNTHESIS
  step_blocks_halt_request :
  assert property (@(posedge clk_i) disable iff (!rst_ni) step_q |-> !halted_q);

  // A squashed bundle neither commits nor traps, so a step runs it again
  step_waits_for_replay :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      step_q && fire_i && replay_i |-> !take_o ##1 step_q);

  breakpoint_skip_kept_over_replay :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      skip_bp_q && fire_i && replay_i |=> skip_bp_q);
`endif

endmodule
