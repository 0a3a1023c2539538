// Commit point of the core at the end of EX2.
module mz_commit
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
    input logic                                   ex2_valid_i,
    input logic                                   hold_i,
    input mz_issue_info_t                         ex2_info_i,
    input addr_t                                  ex1_fallthrough_i,
    input logic                                   ex1_pred_taken_i,
    input addr_t                                  ex1_pred_target_i,
    input mz_slot_op_t                            ex1_ctrl_i,         // slot 2
    input logic           [   NumSlots-1:0][31:0] ex2_word_i,
    input mz_cause_e                              ex2_fetch_cause_i,
    input addr_t                                  ex2_fetch_faddr_i,
    input logic                                   ex2_illegal_i,
    input mz_slot_op_t    [   NumSlots-1:0]       ex2_op_i,
    input logic                                   ex2_taken_i,
    input addr_t                                  ex2_target_i,
    input word_t                                  ex2_ctrl_data_i,    // slot 2 operand A
    input word_t          [   NumSlots-1:0]       ex2_imm_data_i,
    input dword_t         [NumMemSlots-1:0]       ex2_store_data_i,
    input mz_mem_res_t    [NumMemSlots-1:0]       mem_res_i,
    input mz_retire_ag_t  [NumMemSlots-1:0]       ag_retire_i,

    // EX3 results for the retire record
    input dword_t [NumSlots-1:0] wb_data_i,

    // Commit decision
    output logic  commit_o,
    output logic  flush_o,
    output logic  replay_o,
    output addr_t redirect_pc_o,

    // Loop state for fetch
    output mz_loop_restore_t   fetch_loop_o,
    output mz_loop_reg_count_t loop_count_o,

    // Control registers held by the LSU
    output logic                   lsu_cr_we_o,
    output logic  [CrIdxWidth-1:0] lsu_cr_idx_o,
    output word_t                  lsu_cr_wdata_o,
    output logic  [CrIdxWidth-1:0] lsu_cr_rd_idx_o,
    input  word_t                  lsu_cr_rdata_i,
    output word_t                  mfc_data_o,

    output logic       user_o,
    input  logic       boot_i,
    input  addr_t      boot_pc_i,
    input  logic       irq_pending_i,
    input  logic       mpu_switch_req_i,
    output logic       mpu_switch_o,
    input  logic       refetch_req_i,
    output logic       refetch_done_o,
    output logic       wfi_o,
    output addr_t      committed_pc_o,
    output mz_retire_t retire_o,

    // Interrupt entry and return
    input  mz_irq_req_t irq_req_i,
    input  logic        irq_block_i,  // not running, or the core-reset sequence
    output mz_irq_ack_t irq_ack_o,

    // Debug
    input  logic        running_i,
    input  mz_dbg_req_t dbg_i,
    output mz_dbg_rsp_t dbg_o,
    output logic        dbg_step_o
);

  localparam logic [1:0] NumLoops = 2'd2;
  localparam word_t StatusMask = 32'h0000_0003;
  localparam word_t WordAlignMask = 32'hFFFF_FFFC;
  localparam word_t CauseMask = 32'h0000_1F7F;
  localparam word_t VbaseMask = 32'hFFFF_F800;
  localparam word_t AgBrevMask = 32'h0000_00FF;
  localparam logic [IrqLevelWidth:0] LevelNone = (IrqLevelWidth + 1)'(1 << IrqLevelWidth);

  // CONTROL REGISTERS
  addr_t committed_pc_q;
  logic [1:0] status_q;
  logic [1:0] tstatus_q;
  addr_t epc_q;
  word_t cause_q;
  addr_t faddr_q;
  addr_t vbase_q;

  // DEBUG STATE
  logic dbg_halted;
  logic dbg_step;
  logic dbg_stop_before;
  logic dbg_stop_after;
  logic dbg_stop_idle;
  logic dbg_take;
  logic dbg_resume;
  logic dbg_wp_hit;
  logic dbg_wp_irq;  // a hit that interrupts and does not halt
  logic dbg_bkpt;
  mz_dbg_cause_e dbg_cause;

  // SLOT 2 OPERATION
  mz_slot_op_t ctrl;
  logic fire;
  logic is_mtc;
  logic is_rte;
  logic is_reti;
  logic is_isync;
  logic is_wfi;

  // INTERRUPT ENTRY
  // Entry drops the EX2 bundle even while the LSU holds it, to keep a replay
  // or a full store buffer from delaying the handler.
  logic take;
  logic reti_pop;
  addr_t irq_vector;

  assign take = irq_pending_i && status_q[StatusIeBit] && !irq_block_i && !dbg_halted &&
      !dbg_step;
  assign reti_pop = is_reti && (irq_req_i.ilevel != LevelNone);
  assign irq_vector = vbase_q + (addr_t'(irq_req_i.source) << $clog2(IrqVectorStride));

  assign ctrl = ex2_op_i[NumSlots-1];
  assign fire = ex2_valid_i && !hold_i && !take && !dbg_stop_before;
  assign is_mtc = ctrl.sys && (ctrl.sys_fn == SysMtc);
  assign is_rte = ctrl.sys && (ctrl.sys_fn == SysRte);
  assign is_reti = ctrl.sys && (ctrl.sys_fn == SysReti);
  assign is_isync = ctrl.sys && (ctrl.sys_fn == SysIsync);
  assign is_wfi = ctrl.sys && (ctrl.sys_fn == SysWfi);

  // TRAP CAUSE
  mz_cause_e slot2_sys_cause;
  mz_cause_e code;
  logic [1:0] cause_slot;
  addr_t fault_addr;
  logic trap;

  always_comb begin
    slot2_sys_cause = CauseNone;
    if (ctrl.sys && ctrl.supervisor && status_q[StatusUserBit]) begin
      slot2_sys_cause = CausePrivilege;
    end else if (is_reti && (irq_req_i.ilevel == LevelNone)) begin
      slot2_sys_cause = CauseIllegal;
    end else if (ctrl.sys && (ctrl.sys_fn == SysTrap)) begin
      slot2_sys_cause = CauseTrap;
    end else if (ctrl.sys && (ctrl.sys_fn == SysBkpt) && !dbg_i.bkpt_en) begin
      slot2_sys_cause = CauseBreakpoint;
    end
  end

  // Fetch causes first, then ILLEGAL, then the lowest slot. A slot that
  // waits for a D-cache fill squashes the bundle in its place in that order.
  logic replay;

  always_comb begin
    code = CauseNone;
    cause_slot = 2'd0;
    fault_addr = ex2_info_i.pc;
    replay = 1'b0;
    if (ex2_fetch_cause_i != CauseNone) begin
      code = ex2_fetch_cause_i;
      fault_addr = ex2_fetch_faddr_i;
    end else if (ex2_illegal_i) begin
      code = CauseIllegal;
    end else if (ex2_op_i[1].mem && mem_res_i[0].replay) begin
      replay = 1'b1;
    end else if (ex2_op_i[1].mem && (mem_res_i[0].cause != CauseNone)) begin
      code = mem_res_i[0].cause;
      cause_slot = 2'd1;
      fault_addr = mem_res_i[0].addr;
    end else if (ex2_op_i[2].mem && mem_res_i[1].replay) begin
      replay = 1'b1;
    end else if (ex2_op_i[2].mem && (mem_res_i[1].cause != CauseNone)) begin
      code = mem_res_i[1].cause;
      cause_slot = 2'd2;
      fault_addr = mem_res_i[1].addr;
    end else if (slot2_sys_cause != CauseNone) begin
      code = slot2_sys_cause;
      cause_slot = 2'd2;
    end
  end

  assign trap = (code != CauseNone);

  // Any cause or fill wait stops the bundle. This flat form skips the priority
  // order, which only picks the cause.
  logic stopped;

  assign stopped = (ex2_fetch_cause_i != CauseNone) || ex2_illegal_i
      || (ex2_op_i[1].mem && (mem_res_i[0].replay || (mem_res_i[0].cause != CauseNone)))
      || (ex2_op_i[2].mem && (mem_res_i[1].replay || (mem_res_i[1].cause != CauseNone)))
      || (slot2_sys_cause != CauseNone);

  mz_cause_t cause_word;

  always_comb begin
    cause_word = '0;
    cause_word.code = code;
    cause_word.slot = cause_slot;
    cause_word.tcode = (code == CauseTrap) ? ctrl.trap_code : 5'd0;
  end

  // LOOP STATE
  // The loop plan is formed while the bundle is in EX1, so the late branch
  // outcome and LOOP count only select here.
  addr_t fallthrough;
  logic loop_skip;
  addr_t plan_loop_pc;
  addr_t plan_skip_pc;
  logic plan_loop_redirect;
  logic plan_skip_redirect;
  addr_t [NumLoops-1:0] loop_start;
  addr_t [NumLoops-1:0] loop_end;
  word_t [NumLoops-1:0] loop_count;
  mz_retire_loop_t [NumLoops-1:0] loop_retire;

  assign fallthrough = ex2_info_i.fallthrough;

  // NEXT PC
  addr_t trap_vector;
  addr_t next_pc;
  logic  refetch;
  logic  fetch_differs;

  assign trap_vector = vbase_q + TrapVectorOffset;
  assign refetch = is_mtc || is_isync || is_wfi || is_reti;

  always_comb begin
    if (trap) next_pc = trap_vector;
    else if (ex2_taken_i) next_pc = ex2_target_i;
    else if (is_rte) next_pc = epc_q;
    else if (reti_pop) next_pc = irq_req_i.ret_pc;
    else if (loop_skip) next_pc = plan_skip_pc;
    else next_pc = plan_loop_pc;
  end

  // A taken transfer went where fetch went, as EX1 confirmed or redirected.
  // Traps, RTE and the refetches redirect anyway.
  assign fetch_differs = !ex2_taken_i && (loop_skip ? plan_skip_redirect : plan_loop_redirect);

  // MPU SET SWITCH
  // The younger bundles are fetched again after the switch, so they are
  // checked against the new set.
  assign mpu_switch_o  = mpu_switch_req_i && !take && (fire || (!ex2_valid_i && !hold_i));

  // REFETCH REQUEST
  // A finished I-cache range invalidate asks for this redirect, because bundles
  // decoded before the walk may hold old words. Done is high for one cycle to
  // block a second redirect, and comes at once when the core is not running.
  logic boundary;
  logic inval_refetch;
  logic refetch_done_q;

  assign boundary = take || fire || (!ex2_valid_i && !hold_i);
  assign inval_refetch = refetch_req_i && !refetch_done_q && running_i && boundary;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      refetch_done_q <= 1'b0;
    end else begin
      refetch_done_q <= refetch_req_i && !refetch_done_q && (boundary || !running_i);
    end
  end

  assign refetch_done_o = refetch_done_q;

  // DEBUG HALT
  mz_commit_debug #(
      .Cfg(Cfg)
  ) u_debug (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .ex2_valid_i  (ex2_valid_i),
      .hold_i       (hold_i),
      .ex2_pc_i     (ex2_info_i.pc),
      .ex2_op_i     (ex2_op_i),
      .mem_res_i    (mem_res_i),
      .dbg_i        (dbg_i),
      .running_i    (running_i),
      .take_i       (take),
      .fire_i       (fire),
      .replay_i     (replay),
      .commit_i     (commit_o),
      .halted_o     (dbg_halted),
      .step_o       (dbg_step),
      .stop_before_o(dbg_stop_before),
      .stop_after_o (dbg_stop_after),
      .stop_idle_o  (dbg_stop_idle),
      .take_o       (dbg_take),
      .resume_o     (dbg_resume),
      .cause_o      (dbg_cause),
      .wp_hit_o     (dbg_wp_hit),
      .wp_irq_o     (dbg_wp_irq),
      .bkpt_o       (dbg_bkpt)
  );

  assign dbg_step_o = dbg_step;

  // COMMIT AND FLUSH
  assign commit_o   = fire && !stopped;
  assign replay_o   = fire && replay;

  // The flush is written without fire, because an entry or a breakpoint stop
  // flushes anyway. This keeps the breakpoint compare off the other terms.
  logic leaving;

  assign leaving = ex2_valid_i && !hold_i;
  assign flush_o = take || dbg_stop_before || dbg_stop_idle || dbg_resume
      || (leaving && (stopped || is_rte || refetch || fetch_differs || (dbg_step && !replay)
      || dbg_i.halt || (!stopped && (dbg_wp_hit || dbg_bkpt))))
      || (!hold_i && (mpu_switch_req_i || (refetch_req_i && !refetch_done_q && running_i)));

  // A redirect that no leaving bundle asks for starts at the committed PC.
  always_comb begin
    if (take) redirect_pc_o = irq_vector;
    else if (fire) redirect_pc_o = replay ? ex2_info_i.pc : next_pc;
    else redirect_pc_o = committed_pc_q;
  end

  // DEBUGGER CONTROL REGISTER ACCESS
  // The debugger takes over the MTC and MFC paths and their register number,
  // which are free because a halted core has no bundle in EX2.
  logic dbg_cr;
  logic dbg_cr_legal;
  logic dbg_cr_we;
  logic [CrIdxWidth-1:0] cr_select;
  word_t cr_src;

  assign dbg_cr = dbg_halted && dbg_i.reg_valid && (dbg_i.reg_kind == DbgRegCr);
  assign dbg_cr_legal = (dbg_i.reg_idx <= CrIlevel) || (dbg_i.reg_idx >= CrAgFirst);
  assign dbg_cr_we = dbg_cr && dbg_i.reg_we && dbg_cr_legal && (dbg_i.reg_idx != CrIlevel);
  assign cr_select = dbg_cr ? dbg_i.reg_idx : ctrl.cr;
  assign cr_src = dbg_cr ? dbg_i.reg_wdata : ex2_ctrl_data_i;

  // MTC
  word_t mtc_data;
  logic  own_cr;
  logic  cr_we;

  always_comb begin
    unique case (cr_select)
      CrStatus, CrTstatus: mtc_data = cr_src & StatusMask;
      CrEpc, CrLs0, CrLe0, CrLs1, CrLe1: mtc_data = cr_src & WordAlignMask;
      CrCause: mtc_data = cr_src & CauseMask;
      CrVbase: mtc_data = cr_src & VbaseMask;
      CrAgBrev: mtc_data = cr_src & AgBrevMask;
      default: mtc_data = cr_src;
    endcase
  end

  assign cr_we = (commit_o && is_mtc) || dbg_cr_we;
  assign own_cr = (cr_select < CrAgBrev);
  assign lsu_cr_we_o = cr_we && !own_cr;
  assign lsu_cr_idx_o = cr_select;
  assign lsu_cr_wdata_o = mtc_data;

  // CONTROL REGISTER UPDATE
  logic own_we;

  assign own_we = cr_we && own_cr;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      status_q <= '0;
      tstatus_q <= '0;
      epc_q <= '0;
      cause_q <= '0;
      faddr_q <= '0;
      vbase_q <= '0;
    end else if (take) begin
      status_q[StatusUserBit] <= 1'b0;
    end else if (fire && trap) begin
      epc_q <= (code == CauseTrap) ? fallthrough : ex2_info_i.pc;
      cause_q <= word_t'(cause_word);
      faddr_q <= fault_addr;
      tstatus_q <= status_q;
      status_q <= '0;
    end else if (commit_o && is_rte) begin
      status_q <= tstatus_q;
    end else if (commit_o && reti_pop) begin
      status_q <= irq_req_i.ret_status;
    end else if (own_we) begin
      unique case (cr_select)
        CrStatus: status_q <= mtc_data[1:0];
        CrEpc: epc_q <= mtc_data;
        CrCause: cause_q <= mtc_data;
        CrFaddr: faddr_q <= mtc_data;
        CrTstatus: tstatus_q <= mtc_data[1:0];
        CrVbase: vbase_q <= mtc_data;
        default: ;
      endcase
    end
  end

  // LOOP REGISTERS
  mz_commit_loop #(
      .Cfg(Cfg)
  ) u_loop (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .hold_i           (hold_i),
      .ex1_fallthrough_i(ex1_fallthrough_i),
      .ex1_pred_taken_i (ex1_pred_taken_i),
      .ex1_pred_target_i(ex1_pred_target_i),
      .ex1_ctrl_i       (ex1_ctrl_i),
      .ex2_valid_i      (ex2_valid_i),
      .ex2_info_i       (ex2_info_i),
      .ex2_ctrl_i       (ctrl),
      .ex2_ctrl_data_i  (ex2_ctrl_data_i),
      .ex2_taken_i      (ex2_taken_i),
      .commit_i         (commit_o),
      .flush_i          (flush_o),
      .cr_we_i          (own_we),
      .cr_select_i      (cr_select),
      .cr_data_i        (mtc_data),
      .cr_src_i         (cr_src),
      .skip_o           (loop_skip),
      .loop_pc_o        (plan_loop_pc),
      .skip_pc_o        (plan_skip_pc),
      .loop_redirect_o  (plan_loop_redirect),
      .skip_redirect_o  (plan_skip_redirect),
      .start_o          (loop_start),
      .end_addr_o       (loop_end),
      .count_o          (loop_count),
      .retire_o         (loop_retire),
      .fetch_loop_o     (fetch_loop_o),
      .reg_count_o      (loop_count_o)
  );

  // MFC READ
  // MFC needs no drain, because the older bundles have committed when it reads in EX2.
  assign lsu_cr_rd_idx_o = cr_select;

  always_comb begin
    unique case (cr_select)
      CrStatus: mfc_data_o = {30'b0, status_q};
      CrEpc: mfc_data_o = epc_q;
      CrCause: mfc_data_o = cause_q;
      CrFaddr: mfc_data_o = faddr_q;
      CrTstatus: mfc_data_o = {30'b0, tstatus_q};
      CrVbase: mfc_data_o = vbase_q;
      CrLs0: mfc_data_o = loop_start[0];
      CrLe0: mfc_data_o = loop_end[0];
      CrLc0: mfc_data_o = loop_count[0];
      CrLs1: mfc_data_o = loop_start[1];
      CrLe1: mfc_data_o = loop_end[1];
      CrLc1: mfc_data_o = loop_count[1];
      CrIlevel: mfc_data_o = word_t'(irq_req_i.ilevel);
      default: mfc_data_o = lsu_cr_rdata_i;
    endcase
  end

  assign user_o = status_q[StatusUserBit];

  // WAIT FOR INTERRUPT
  logic wfi_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wfi_q <= 1'b0;
    end else if (dbg_take) begin
      wfi_q <= 1'b0;
    end else if (commit_o && is_wfi) begin
      wfi_q <= !irq_pending_i;
    end else if (irq_pending_i) begin
      wfi_q <= 1'b0;
    end
  end

  assign wfi_o = wfi_q;

  // COMMITTED PC
  logic dbg_pc_we;

  assign dbg_pc_we = dbg_halted && dbg_i.reg_valid && dbg_i.reg_we && (dbg_i.reg_kind == DbgRegPc);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      committed_pc_q <= '0;
    end else if (boot_i) begin
      committed_pc_q <= boot_pc_i;
    end else if (take) begin
      committed_pc_q <= irq_vector;
    end else if (fire && !replay) begin
      committed_pc_q <= next_pc;
    end else if (dbg_pc_we) begin
      committed_pc_q <= {dbg_i.reg_wdata[AddrWidth-1:2], 2'b00};
    end
  end

  assign committed_pc_o = committed_pc_q;

  // INTERRUPT ACKNOWLEDGE
  always_comb begin
    irq_ack_o = '0;
    irq_ack_o.enter = take;
    irq_ack_o.reti = commit_o && reti_pop;
    irq_ack_o.pc = committed_pc_q;
    irq_ack_o.status = status_q;
  end

  // DEBUG RESPONSE
  // A control register write answers with the value kept, as the trace needs.
  always_comb begin
    dbg_o = '0;
    dbg_o.running = running_i;
    dbg_o.halted = dbg_halted;
    dbg_o.event_valid = dbg_take;
    dbg_o.event_cause = dbg_cause;
    dbg_o.pc = committed_pc_q;
    dbg_o.wp_irq = commit_o && dbg_wp_irq;
    if (dbg_halted && dbg_i.reg_valid && (dbg_i.reg_kind == DbgRegPc)) begin
      dbg_o.reg_ready = 1'b1;
      dbg_o.reg_rdata = committed_pc_q;
    end else if (dbg_cr) begin
      dbg_o.reg_ready = 1'b1;
      dbg_o.reg_err   = !dbg_cr_legal || (dbg_i.reg_we && (dbg_i.reg_idx == CrIlevel));
      dbg_o.reg_rdata = dbg_i.reg_we ? mtc_data : mfc_data_o;
    end
  end

  // RETIRE RECORD
  mz_retire_t retire_d;
  mz_retire_t retire_q;

  always_comb begin
    retire_d = '0;
    retire_d.valid = fire && !replay;
    retire_d.pc = ex2_info_i.pc;
    retire_d.len = ex2_info_i.len;
    retire_d.word = ex2_word_i;
    retire_d.next_pc = next_pc;
    retire_d.trap = trap;
    retire_d.cause = trap ? word_t'(cause_word) : '0;
    retire_d.faddr = trap ? fault_addr : '0;
    for (int s = 0; s < NumSlots; s++) begin
      retire_d.slot[s].rd_we = commit_o && ex2_op_i[s].rd_we;
      retire_d.slot[s].rd_pair = retire_d.slot[s].rd_we && ex2_op_i[s].rd_pair;
      retire_d.slot[s].rd = retire_d.slot[s].rd_we ? ex2_op_i[s].rd : '0;
      retire_d.slot[s].imm_we = commit_o && ex2_op_i[s].imm_we;
      retire_d.slot[s].imm_idx = retire_d.slot[s].imm_we ? ex2_op_i[s].imm_idx : '0;
      retire_d.slot[s].imm_data = retire_d.slot[s].imm_we ? ex2_imm_data_i[s] : '0;
    end
    for (int m = 0; m < NumMemSlots; m++) begin
      retire_d.store[m].valid = commit_o && ex2_op_i[m+1].mem && ex2_op_i[m+1].store;
      if (retire_d.store[m].valid) begin
        retire_d.store[m].addr = mem_res_i[m].addr;
        retire_d.store[m].size = ex2_op_i[m+1].size;
        unique case (ex2_op_i[m+1].size)
          Size8:   retire_d.store[m].data = {56'b0, ex2_store_data_i[m][7:0]};
          Size16:  retire_d.store[m].data = {48'b0, ex2_store_data_i[m][15:0]};
          Size32:  retire_d.store[m].data = {32'b0, ex2_store_data_i[m][31:0]};
          default: retire_d.store[m].data = ex2_store_data_i[m];
        endcase
      end
      retire_d.ag[m] = commit_o ? ag_retire_i[m] : '0;
    end
    retire_d.cr_we   = commit_o && is_mtc;
    retire_d.cr_idx  = retire_d.cr_we ? ctrl.cr : '0;
    retire_d.cr_data = retire_d.cr_we ? mtc_data : '0;
    retire_d.loop = loop_retire;
    retire_d.dbg_halt = dbg_stop_after;
    if (take) begin
      retire_d = '0;
      retire_d.valid = 1'b1;
      retire_d.pc = committed_pc_q;
      retire_d.next_pc = irq_vector;
      retire_d.irq = 1'b1;
      retire_d.irq_source = irq_req_i.source;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      retire_q <= '0;
    end else begin
      retire_q <= retire_d;
    end
  end

  // EX3 register results
  always_comb begin
    retire_o = retire_q;
    for (int s = 0; s < NumSlots; s++) begin
      if (retire_q.slot[s].rd_we) begin
        retire_o.slot[s].rd_data = retire_q.slot[s].rd_pair ? wb_data_i[s]
                                                            : {32'b0, wb_data_i[s][31:0]};
      end
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  trap_writes_nothing :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      retire_o.valid && retire_o.trap |-> !(|{retire_o.slot[0].rd_we, retire_o.slot[1].rd_we,
      retire_o.slot[2].rd_we, retire_o.slot[0].imm_we, retire_o.slot[1].imm_we,
      retire_o.slot[2].imm_we, retire_o.store[0].valid, retire_o.store[1].valid,
      retire_o.ag[0].we, retire_o.ag[1].we, retire_o.cr_we, retire_o.loop[0].we,
      retire_o.loop[1].we}));

  no_commit_while_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      hold_i |-> !commit_o && (!flush_o || take));

  // Redirects that no leaving bundle asks for restart at the committed PC,
  // which is right only while EX2 holds the next bundle to run.
  ex2_is_next_bundle :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ex2_valid_i |-> ex2_info_i.pc == committed_pc_q);

  entry_writes_nothing :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      retire_o.valid && retire_o.irq |-> !retire_o.trap && retire_o.len == '0
      && !(|{retire_o.slot[0].rd_we, retire_o.slot[1].rd_we, retire_o.slot[2].rd_we,
      retire_o.slot[0].imm_we, retire_o.slot[1].imm_we, retire_o.slot[2].imm_we,
      retire_o.store[0].valid, retire_o.store[1].valid, retire_o.ag[0].we, retire_o.ag[1].we,
      retire_o.cr_we, retire_o.loop[0].we, retire_o.loop[1].we}));

  // Address fetch went on from
  logic  loop_guess;
  addr_t fetched_pc;

  assign loop_guess = ex2_info_i.pred_taken && !ex2_taken_i
      && ((ctrl.branch == BrNone) || (ctrl.target != ex2_info_i.pred_target));
  assign fetched_pc = ex2_taken_i ? ex2_target_i : loop_guess ? ex2_info_i.pred_target : fallthrough;

  flush_by_event :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      flush_o == (take || (fire && (stopped || is_rte || refetch || fetch_differs))
      || mpu_switch_o || inval_refetch || dbg_take || dbg_resume));

  stopped_by_cause :
  assert property (@(posedge clk_i) disable iff (!rst_ni) stopped == (trap || replay));

  fetch_compare_equal :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      fire && !(trap || replay || is_rte || refetch) |-> fetch_differs == (next_pc != fetched_pc));

  taken_needs_no_redirect :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      fire && !trap && ex2_taken_i |-> next_pc == fetched_pc);

  pc_word_aligned :
  assert property (@(posedge clk_i) disable iff (!rst_ni) fire |-> next_pc[1:0] == 2'b00);

  refetch_only_on_request :
  assert property (@(posedge clk_i) disable iff (!rst_ni) refetch_done_o |-> $past(refetch_req_i));

  mtc_in_slot2_only :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ex2_valid_i |-> !(ex2_op_i[0].sys || ex2_op_i[1].sys || ex2_op_i[0].loop || ex2_op_i[1].loop));
`endif

endmodule
