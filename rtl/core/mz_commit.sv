// Commit point at the end of EX2: traps, control registers, loop back edges and the retire record.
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
    // verilator lint_off UNUSEDSIGNAL
    // The tag is not needed here.
    input mz_issue_info_t                         ex2_info_i,
    // verilator lint_on UNUSEDSIGNAL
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
    output addr_t redirect_pc_o,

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
    output logic       wfi_o,
    output addr_t      committed_pc_o,
    output mz_retire_t retire_o,

    // Interrupt entry and return
    input  mz_irq_req_t irq_req_i,
    input  logic        irq_block_i,  // not running, or the core-reset sequence
    output mz_irq_ack_t irq_ack_o
);

  localparam logic [1:0] NumLoops = 2'd2;
  localparam word_t StatusMask = 32'h0000_0003;
  localparam word_t WordAlignMask = 32'hFFFF_FFFC;
  localparam word_t CauseMask = 32'h0000_1F7F;
  localparam word_t VbaseMask = 32'hFFFF_F800;
  localparam word_t AgBrevMask = 32'h0000_00FF;
  localparam logic [IrqLevelWidth:0] LevelNone = (IrqLevelWidth + 1)'(1 << IrqLevelWidth);

  // CONTROL REGISTERS
  logic [1:0] status_q;
  logic [1:0] tstatus_q;
  addr_t epc_q;
  word_t cause_q;
  addr_t faddr_q;
  addr_t vbase_q;
  addr_t [NumLoops-1:0] loop_start_q;
  addr_t [NumLoops-1:0] loop_end_q;
  word_t [NumLoops-1:0] loop_count_q;

  // SLOT 2 OPERATION
  // verilator lint_off UNUSEDSIGNAL
  mz_slot_op_t ctrl;  // only the control fields of slot 2 matter here
  // verilator lint_on UNUSEDSIGNAL
  logic fire;
  logic is_mtc;
  logic is_rte;
  logic is_reti;
  logic is_isync;
  logic is_wfi;

  // INTERRUPT ENTRY
  // Entry drops the EX2 bundle even while the LSU holds it, so neither a
  // replay nor a full store buffer delays the handler.
  logic take;
  logic reti_pop;
  addr_t irq_vector;

  assign take = irq_pending_i && status_q[StatusIeBit] && !irq_block_i;
  assign reti_pop = is_reti && (irq_req_i.ilevel != LevelNone);
  assign irq_vector = vbase_q + (addr_t'(irq_req_i.source) << $clog2(IrqVectorStride));

  assign ctrl = ex2_op_i[NumSlots-1];
  assign fire = ex2_valid_i && !hold_i && !take;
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
    end else if (ctrl.sys && (ctrl.sys_fn == SysTrap)) begin
      slot2_sys_cause = CauseTrap;
    end else if (ctrl.sys && (ctrl.sys_fn == SysBkpt)) begin
      slot2_sys_cause = CauseBreakpoint;
    end
  end

  // Fetch causes first, then ILLEGAL, then the lowest slot
  always_comb begin
    code = CauseNone;
    cause_slot = 2'd0;
    fault_addr = ex2_info_i.pc;
    if (ex2_fetch_cause_i != CauseNone) begin
      code = ex2_fetch_cause_i;
      fault_addr = ex2_fetch_faddr_i;
    end else if (ex2_illegal_i) begin
      code = CauseIllegal;
    end else if (ex2_op_i[1].mem && (mem_res_i[0].cause != CauseNone)) begin
      code = mem_res_i[0].cause;
      cause_slot = 2'd1;
      fault_addr = mem_res_i[0].addr;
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

  mz_cause_t cause_word;

  always_comb begin
    cause_word = '0;
    cause_word.code = code;
    cause_word.slot = cause_slot;
    cause_word.tcode = (code == CauseTrap) ? ctrl.trap_code : 5'd0;
  end

  // LOOP SET-UP
  addr_t fallthrough;
  word_t loop_op_count;
  addr_t loop_op_end;
  logic  loop_skip;

  assign fallthrough = ex2_info_i.fallthrough;
  assign loop_op_count = ctrl.loop_imm ? {22'b0, ctrl.loop_count} : ex2_ctrl_data_i;
  assign loop_op_end = fallthrough + {17'b0, ctrl.loop_len, 2'b00};
  assign loop_skip = ctrl.loop && (loop_op_count == '0);

  // LOOP BACK EDGES
  logic transfer;
  logic [NumLoops-1:0] writes_loop;
  logic [NumLoops-1:0] loop_step;
  logic [NumLoops-1:0] back_edge;

  assign transfer = ex2_taken_i || is_rte || is_reti || loop_skip;

  always_comb begin
    for (int n = 0; n < NumLoops; n++) begin
      writes_loop[n] = (ctrl.loop && (ctrl.loop_n == n[0]))
          || (is_mtc && ((ctrl.cr == CrLs0 + CrIdxWidth'(3 * n))
                      || (ctrl.cr == CrLe0 + CrIdxWidth'(3 * n))
                      || (ctrl.cr == CrLc0 + CrIdxWidth'(3 * n))));
    end
  end

  // Loop 1 is checked only when loop 0 took no back edge
  assign loop_step[0] = !transfer && !writes_loop[0] && (loop_count_q[0] != '0)
      && (fallthrough == loop_end_q[0]);
  assign back_edge[0] = loop_step[0] && (loop_count_q[0] != 32'd1);
  assign loop_step[1] = !transfer && !back_edge[0] && !writes_loop[1]
      && (loop_count_q[1] != '0) && (fallthrough == loop_end_q[1]);
  assign back_edge[1] = loop_step[1] && (loop_count_q[1] != 32'd1);

  // NEXT PC
  addr_t trap_vector;
  addr_t next_pc;
  logic  refetch;
  logic  loop_guess;
  addr_t fetched_pc;

  assign trap_vector = vbase_q + TrapVectorOffset;
  assign refetch = is_mtc || is_isync || is_wfi || is_reti;

  always_comb begin
    if (trap) next_pc = trap_vector;
    else if (ex2_taken_i) next_pc = ex2_target_i;
    else if (is_rte) next_pc = epc_q;
    else if (reti_pop) next_pc = irq_req_i.ret_pc;
    else if (loop_skip) next_pc = loop_op_end;
    else if (back_edge[0]) next_pc = loop_start_q[0];
    else if (back_edge[1]) next_pc = loop_start_q[1];
    else next_pc = fallthrough;
  end

  // Fetch went on from the address that EX1 confirmed or redirected to. A
  // predicted bundle without a taken transfer was left to this stage by the
  // same rule as in EX1, and a loop back edge is confirmed when its start is
  // where fetch went.
  assign loop_guess = ex2_info_i.pred_taken && !ex2_taken_i
      && ((ctrl.branch == BrNone) || (ctrl.target != ex2_info_i.pred_target));

  always_comb begin
    if (ex2_taken_i) fetched_pc = ex2_target_i;
    else if (loop_guess) fetched_pc = ex2_info_i.pred_target;
    else fetched_pc = fallthrough;
  end

  assign commit_o = fire && !trap;
  assign flush_o = take || (fire && (trap || is_rte || refetch || (next_pc != fetched_pc)));
  assign redirect_pc_o = take ? irq_vector : next_pc;

  // MTC
  word_t mtc_data;
  logic  own_cr;

  always_comb begin
    unique case (ctrl.cr)
      CrStatus, CrTstatus: mtc_data = ex2_ctrl_data_i & StatusMask;
      CrEpc, CrLs0, CrLe0, CrLs1, CrLe1: mtc_data = ex2_ctrl_data_i & WordAlignMask;
      CrCause: mtc_data = ex2_ctrl_data_i & CauseMask;
      CrVbase: mtc_data = ex2_ctrl_data_i & VbaseMask;
      CrAgBrev: mtc_data = ex2_ctrl_data_i & AgBrevMask;
      default: mtc_data = ex2_ctrl_data_i;
    endcase
  end

  assign own_cr = (ctrl.cr < CrAgBrev);
  assign lsu_cr_we_o = commit_o && is_mtc && !own_cr;
  assign lsu_cr_idx_o = ctrl.cr;
  assign lsu_cr_wdata_o = mtc_data;

  // CONTROL REGISTER UPDATE
  logic own_we;

  assign own_we = commit_o && is_mtc && own_cr;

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
      unique case (ctrl.cr)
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
      if (ctrl.loop && (ctrl.loop_n == n[0])) begin
        loop_we[n] = 1'b1;
        loop_start_d[n] = fallthrough;
        loop_end_d[n] = loop_op_end;
        loop_count_d[n] = loop_op_count;
      end else if (loop_step[n]) begin
        loop_we[n] = 1'b1;
        loop_count_d[n] = loop_count_q[n] - 32'd1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      loop_start_q <= '0;
      loop_end_q   <= '0;
      loop_count_q <= '0;
    end else if (commit_o) begin
      for (int n = 0; n < NumLoops; n++) begin
        if (loop_we[n]) begin
          loop_start_q[n] <= loop_start_d[n];
          loop_end_q[n]   <= loop_end_d[n];
          loop_count_q[n] <= loop_count_d[n];
        end else if (own_we && (ctrl.cr == CrLs0 + CrIdxWidth'(3 * n))) begin
          loop_start_q[n] <= mtc_data;
        end else if (own_we && (ctrl.cr == CrLe0 + CrIdxWidth'(3 * n))) begin
          loop_end_q[n] <= mtc_data;
        end else if (own_we && (ctrl.cr == CrLc0 + CrIdxWidth'(3 * n))) begin
          loop_count_q[n] <= mtc_data;
        end
      end
    end
  end

  // MFC READ
  // MFC reads in EX2, where every older bundle has committed, so it needs no drain.
  assign lsu_cr_rd_idx_o = ctrl.cr;

  always_comb begin
    unique case (ctrl.cr)
      CrStatus: mfc_data_o = {30'b0, status_q};
      CrEpc: mfc_data_o = epc_q;
      CrCause: mfc_data_o = cause_q;
      CrFaddr: mfc_data_o = faddr_q;
      CrTstatus: mfc_data_o = {30'b0, tstatus_q};
      CrVbase: mfc_data_o = vbase_q;
      CrLs0: mfc_data_o = loop_start_q[0];
      CrLe0: mfc_data_o = loop_end_q[0];
      CrLc0: mfc_data_o = loop_count_q[0];
      CrLs1: mfc_data_o = loop_start_q[1];
      CrLe1: mfc_data_o = loop_end_q[1];
      CrLc1: mfc_data_o = loop_count_q[1];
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
    end else if (commit_o && is_wfi) begin
      wfi_q <= !irq_pending_i;
    end else if (irq_pending_i) begin
      wfi_q <= 1'b0;
    end
  end

  assign wfi_o = wfi_q;

  // COMMITTED PC
  addr_t committed_pc_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      committed_pc_q <= '0;
    end else if (boot_i) begin
      committed_pc_q <= boot_pc_i;
    end else if (take) begin
      committed_pc_q <= irq_vector;
    end else if (fire) begin
      committed_pc_q <= next_pc;
    end
  end

  assign committed_pc_o = committed_pc_q;

  always_comb begin
    irq_ack_o = '0;
    irq_ack_o.enter = take;
    irq_ack_o.reti = commit_o && reti_pop;
    irq_ack_o.pc = committed_pc_q;
    irq_ack_o.status = status_q;
  end

  // RETIRE RECORD
  mz_retire_t retire_d;
  mz_retire_t retire_q;

  always_comb begin
    retire_d = '0;
    retire_d.valid = fire;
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
    for (int n = 0; n < NumLoops; n++) begin
      retire_d.loop[n].we = commit_o && loop_we[n];
      if (retire_d.loop[n].we) begin
        retire_d.loop[n].start = loop_start_d[n];
        retire_d.loop[n].end_addr = loop_end_d[n];
        retire_d.loop[n].count = loop_count_d[n];
      end
    end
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

  // A committed bundle sits in EX3 while its record goes out, so its results are added here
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

  taken_needs_no_redirect :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      fire && !trap && ex2_taken_i |-> next_pc == fetched_pc);

  pc_word_aligned :
  assert property (@(posedge clk_i) disable iff (!rst_ni) fire |-> next_pc[1:0] == 2'b00);

  mtc_in_slot2_only :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ex2_valid_i |-> !(ex2_op_i[0].sys || ex2_op_i[1].sys || ex2_op_i[0].loop || ex2_op_i[1].loop));
`endif

endmodule
