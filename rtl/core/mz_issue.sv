// Bundle decode and issue, with the stage control of EX1 to EX3.
module mz_issue
  import mz_pkg::*;
  import mz_issue_pkg::*;
#(
    parameter mz_cfg_t Cfg = MzDefaultCfg
) (
    input logic clk_i,
    input logic rst_ni,

    // Fetch
    input  mz_bundle_t         bundle_i,
    output logic               bundle_ready_o,
    output mz_redirect_t       redirect_o,
    output mz_loop_reg_count_t loop_count_o,

    // Core control
    input  logic  boot_i,
    input  addr_t boot_pc_i,
    input  logic  quiesce_i,
    input  logic  irq_pending_i,
    input  logic  sb_empty_i,
    output logic  idle_o,
    output logic  running_o,
    output logic  wfi_o,
    output addr_t committed_pc_o,

    // Interrupt entry and return
    input  mz_irq_req_t irq_req_i,
    output mz_irq_ack_t irq_ack_o,

    // Execute unit, DE side
    output mz_slot_op_t       [   NumSlots-1:0]                    de_op_o,
    output dword_t            [   NumSlots-1:0][NumPorts-1:0]      rf_data_o,
    output mz_bypass_select_t [   NumSlots-1:0][NumPorts-1:0][1:0] bypass_select_o,
    output mz_acc_late_t      [NumMulSlots-1:0]                    acc_late_o,

    // Execute unit, stage control
    input  logic                                         hold_i,
    output logic           [NumStages-1:0]               ex_valid_o,
    output mz_slot_op_t    [NumStages-1:0][NumSlots-1:0] ex_op_o,
    output tag_t           [NumStages-1:0]               ex_tag_o,
    output mz_issue_info_t                               ex1_info_o,
    // verilator lint_off UNUSEDSIGNAL
    input  mz_redirect_t                                 ex1_redirect_i, // always RedirBranch
    // verilator lint_on UNUSEDSIGNAL

    // Execute unit, results
    input  word_t  [   NumSlots-1:0] ex1_imm_data_i,
    input  word_t  [   NumSlots-1:0] ex2_imm_data_i,
    input  word_t                    ex2_ctrl_data_i,
    input  logic                     ex2_taken_i,
    input  addr_t                    ex2_target_i,
    input  dword_t [NumMemSlots-1:0] ex2_store_data_i,
    input  dword_t [   NumSlots-1:0] wb_data_i,
    output word_t                    mfc_data_o,

    // LSU
    input  mz_mem_res_t   [NumMemSlots-1:0] mem_res_i,
    input  mz_retire_ag_t [NumMemSlots-1:0] ag_retire_i,
    output logic                            lsu_commit_o,
    output logic                            lsu_flush_o,
    output logic                            lsu_replay_o,
    input  logic                            replay_wait_i,
    output logic                            lsu_user_o,
    output logic                            lsu_cr_we_o,
    output logic          [ CrIdxWidth-1:0] lsu_cr_idx_o,
    output word_t                           lsu_cr_wdata_o,
    output logic          [ CrIdxWidth-1:0] lsu_cr_rd_idx_o,
    input  word_t                           lsu_cr_rdata_i,

    // MPU set switch at the commit point
    input  logic mpu_switch_req_i,
    output logic mpu_switch_o,

    // Refetch after an I-cache range invalidate
    input  logic refetch_req_i,
    output logic refetch_done_o,

    // Debug
    input  mz_dbg_req_t dbg_i,
    output mz_dbg_rsp_t dbg_o,

    output mz_retire_t retire_o
);

  localparam int unsigned Ex1 = 0;
  localparam int unsigned Ex2 = 1;
  localparam int unsigned Ex3 = 2;
  localparam int unsigned NumReadPorts = NumSlots * NumPorts;

  // Bundle fields that only the commit point needs
  typedef struct packed {
    logic [NumSlots-1:0][31:0] word;
    mz_cause_e                 fetch_cause;
    addr_t                     fetch_faddr;
    logic                      illegal;
  } commit_info_t;

  // DEBUG BLOCK
  logic dbg_block;

  // DE REGISTER
  logic de_valid_q;
  // verilator lint_off UNUSEDSIGNAL
  mz_bundle_t de_bundle_q;  // valid is kept in de_valid_q
  // verilator lint_on UNUSEDSIGNAL
  logic stall;
  logic block;
  logic issue_ok;
  logic issue;
  logic flush_commit;
  logic flush_branch;
  logic flush_any;
  logic reti_wait;

  assign block = wfi_o || quiesce_i || replay_wait_i || dbg_block || reti_wait;
  assign issue_ok = !stall && !hold_i && !block;
  assign flush_branch = ex1_redirect_i.valid;
  assign flush_any = flush_commit || flush_branch;
  assign issue = de_valid_q && issue_ok && !flush_any;

  // A flushed cycle may still report ready, because fetch drops everything it holds then
  assign bundle_ready_o = !de_valid_q || issue_ok;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      de_valid_q  <= 1'b0;
      de_bundle_q <= '0;
    end else if (flush_any) begin
      de_valid_q <= 1'b0;
    end else if (bundle_ready_o) begin
      de_valid_q  <= bundle_i.valid;
      de_bundle_q <= bundle_i;
    end
  end

  // STAGE REGISTERS
  logic [NumStages-1:0] ex_valid_q;
  mz_slot_op_t [NumStages-1:0][NumSlots-1:0] ex_op_q;
  tag_t [NumStages-1:0] ex_tag_q;
  mz_issue_info_t ex1_info_q;
  mz_issue_info_t ex2_info_q;
  commit_info_t ex1_commit_q;
  commit_info_t ex2_commit_q;
  logic commit;

  // IMMEDIATE REGISTERS
  localparam word_t ImmRegMask = 32'hFFFF_F000;
  word_t [NumImmRegs-1:0] imm_regs_q;
  logic dbg_imm_we;
  word_t [NumImmRegs-1:0] imm_regs_forwarded;

  // Fused operands read the youngest older write, which is still in EX1 or EX2
  always_comb begin
    for (int k = 0; k < NumImmRegs; k++) begin
      imm_regs_forwarded[k] = imm_regs_q[k];
      for (int s = 0; s < NumSlots; s++) begin
        if (ex_valid_q[Ex2] && ex_op_q[Ex2][s].imm_we && (ex_op_q[Ex2][s].imm_idx == k[1:0])) begin
          imm_regs_forwarded[k] = ex2_imm_data_i[s];
        end
      end
      for (int s = 0; s < NumSlots; s++) begin
        if (ex_valid_q[Ex1] && ex_op_q[Ex1][s].imm_we && (ex_op_q[Ex1][s].imm_idx == k[1:0])) begin
          imm_regs_forwarded[k] = ex1_imm_data_i[s];
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      imm_regs_q <= '0;
    end else if (commit) begin
      for (int s = 0; s < NumSlots; s++) begin
        if (ex_op_q[Ex2][s].imm_we) begin
          imm_regs_q[ex_op_q[Ex2][s].imm_idx] <= ex2_imm_data_i[s];
        end
      end
    end else if (dbg_imm_we) begin
      imm_regs_q[dbg_i.reg_idx[1:0]] <= dbg_i.reg_wdata & ImmRegMask;
    end
  end

  // DECODE
  addr_t de_fallthrough;
  mz_slot_op_t [NumSlots-1:0] slot_op;
  logic [NumSlots-1:0] slot_illegal;

  assign de_fallthrough = de_bundle_q.pc + {28'b0, de_bundle_q.len, 2'b00};

  for (genvar s = 0; s < NumSlots; s++) begin : g_decode
    mz_decode #(
        .Cfg (Cfg),
        .Slot(s)
    ) u_decode (
        .word_i       (de_bundle_q.slot[s]),
        .pc_i         (de_bundle_q.pc),
        .fallthrough_i(de_fallthrough),
        .irf_i        (imm_regs_forwarded),
        .op_o         (slot_op[s]),
        .illegal_o    (slot_illegal[s])
    );
  end

  // BUNDLE RULES
  logic double_rd;
  logic double_imm;
  logic same_ag;
  logic mtc_ag_clash;
  logic fetch_fault;
  logic bundle_illegal;
  logic decoded_ok;

  function automatic logic regs_overlap(input logic a_we, input logic a_pair, input reg_idx_t a_rd,
                                        input logic b_we, input logic b_pair, input reg_idx_t b_rd);
    return a_we && b_we && (a_rd[4:1] == b_rd[4:1]) && ((a_rd[0] == b_rd[0]) || a_pair || b_pair);
  endfunction

  always_comb begin
    double_rd  = 1'b0;
    double_imm = 1'b0;
    for (int i = 0; i < NumSlots; i++) begin
      for (int j = i + 1; j < NumSlots; j++) begin
        if (regs_overlap(
                slot_op[i].rd_we,
                slot_op[i].rd_pair,
                slot_op[i].rd,
                slot_op[j].rd_we,
                slot_op[j].rd_pair,
                slot_op[j].rd
            )) begin
          double_rd = 1'b1;
        end
        if (slot_op[i].imm_we && slot_op[j].imm_we && (slot_op[i].imm_idx == slot_op[j].imm_idx)) begin
          double_imm = 1'b1;
        end
      end
    end
  end

  // Memory operations sit in slots 1 and 2, MTC only in slot 2
  assign same_ag = slot_op[1].mem && slot_op[1].use_ag && slot_op[2].mem && slot_op[2].use_ag
      && (slot_op[1].ag == slot_op[2].ag);
  assign mtc_ag_clash = slot_op[2].sys && (slot_op[2].sys_fn == SysMtc)
      && (slot_op[2].cr >= CrAgFirst) && slot_op[1].mem && slot_op[1].use_ag
      && (slot_op[2].cr[4:2] == slot_op[1].ag);

  // RETI waits until the older stores have left the store buffer, because the W1C
  // that a handler writes to its source must land before the level drops.
  logic [Ex2:Ex1] older_store;

  always_comb begin
    for (int st = Ex1; st <= Ex2; st++) begin
      older_store[st] = 1'b0;
      for (int s = 1; s < NumSlots; s++) begin
        if (ex_valid_q[st] && ex_op_q[st][s].mem && ex_op_q[st][s].store) begin
          older_store[st] = 1'b1;
        end
      end
    end
  end

  assign reti_wait = de_valid_q && slot_op[2].sys && (slot_op[2].sys_fn == SysReti)
      && ((|older_store) || !sb_empty_i);

  assign fetch_fault = (de_bundle_q.fetch_cause != CauseNone);
  assign bundle_illegal = !fetch_fault && (de_bundle_q.illegal || (|slot_illegal) || double_rd
      || double_imm || same_ag || mtc_ag_clash);
  assign decoded_ok = !fetch_fault && !bundle_illegal;

  // A faulting or illegal bundle issues with its operations cleared to avoid writes and forwards
  always_comb begin
    for (int s = 0; s < NumSlots; s++) begin
      de_op_o[s] = decoded_ok ? slot_op[s] : '0;
    end
  end

  // EX1 BUNDLE RECORDS
  mz_issue_info_t de_info;
  commit_info_t de_commit;
  tag_t tag_q;

  always_comb begin
    de_info.pc = de_bundle_q.pc;
    de_info.len = de_bundle_q.len;
    de_info.fallthrough = de_fallthrough;
    de_info.pred_taken = de_bundle_q.pred_taken;
    de_info.pred_target = de_bundle_q.pred_target;
    de_info.tag = tag_q;
    de_info.loop = de_bundle_q.loop;
    de_commit.word = fetch_fault ? '0 : de_bundle_q.word;
    de_commit.fetch_cause = de_bundle_q.fetch_cause;
    de_commit.fetch_faddr = de_bundle_q.fetch_faddr;
    de_commit.illegal = bundle_illegal;
  end

  // REGISTER FILE
  reg_idx_t [NumReadPorts-1:0] rd_idx;
  logic [NumReadPorts-1:0] rd_pair;
  dword_t [NumReadPorts-1:0] rd_data;
  logic [NumSlots-1:0] wr_en;
  logic [NumSlots-1:0] wr_pair;
  reg_idx_t [NumSlots-1:0] wr_idx;
  dword_t [NumSlots-1:0] wr_data;
  logic dbg_reg_access;

  always_comb begin
    for (int s = 0; s < NumSlots; s++) begin
      for (int p = 0; p < NumPorts; p++) begin
        rd_idx[s*NumPorts+p] = de_op_o[s].read[p].idx;
        rd_pair[s*NumPorts+p] = de_op_o[s].read[p].pair;
        rf_data_o[s][p] = rd_data[s*NumPorts+p];
      end
      wr_en[s]   = ex_valid_q[Ex3] && ex_op_q[Ex3][s].rd_we;
      wr_pair[s] = ex_op_q[Ex3][s].rd_pair;
      wr_idx[s]  = ex_op_q[Ex3][s].rd;
      wr_data[s] = wb_data_i[s];
    end

    // The debugger borrows the ports of slot 0, which are free because a
    // halted core has nothing in flight.
    if (dbg_reg_access) begin
      rd_idx[0]  = dbg_i.reg_idx[RegIdxWidth-1:0];
      rd_pair[0] = 1'b0;
      wr_en[0]   = dbg_i.reg_we;
      wr_pair[0] = 1'b0;
      wr_idx[0]  = dbg_i.reg_idx[RegIdxWidth-1:0];
      wr_data[0] = {32'b0, dbg_i.reg_wdata};
    end
  end

  mz_regfile #(
      .Cfg          (Cfg),
      .NumReadPorts (NumReadPorts),
      .NumWritePorts(NumSlots)
  ) u_regfile (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .rd_idx_i (rd_idx),
      .rd_pair_i(rd_pair),
      .rd_data_o(rd_data),
      .we_i     (wr_en),
      .wr_pair_i(wr_pair),
      .wr_idx_i (wr_idx),
      .wr_data_i(wr_data)
  );

  // SCOREBOARD
  logic [NumWriters-1:0] writer_valid;
  logic [NumWriters-1:0] writer_pair;
  reg_idx_t [NumWriters-1:0] writer_rd;
  mz_result_e [NumWriters-1:0] writer_result;

  always_comb begin
    for (int st = 0; st < NumStages; st++) begin
      for (int s = 0; s < NumSlots; s++) begin
        writer_valid[st*NumSlots+s] = ex_valid_q[st] && ex_op_q[st][s].rd_we;
        writer_pair[st*NumSlots+s] = ex_op_q[st][s].rd_pair;
        writer_rd[st*NumSlots+s] = ex_op_q[st][s].rd;
        writer_result[st*NumSlots+s] = ex_op_q[st][s].result;
      end
    end
  end

  mz_scoreboard #(
      .Cfg(Cfg)
  ) u_scoreboard (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .de_valid_i     (de_valid_q),
      .de_op_i        (de_op_o),
      .writer_valid_i (writer_valid),
      .writer_pair_i  (writer_pair),
      .writer_rd_i    (writer_rd),
      .writer_result_i(writer_result),
      .late_tag_i     (ex_tag_q[Ex2:Ex1]),
      .sel_o          (bypass_select_o),
      .acc_late_o     (acc_late_o),
      .stall_o        (stall)
  );

  // PIPELINE CONTROL
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ex_valid_q <= '0;
      ex_op_q <= '0;
      ex_tag_q <= '0;
      ex1_info_q <= '0;
      ex2_info_q <= '0;
      ex1_commit_q <= '0;
      ex2_commit_q <= '0;
      tag_q <= '0;
    end else begin
      if (flush_commit) begin
        ex_valid_q[Ex1] <= 1'b0;
      end else if (!hold_i) begin
        ex_valid_q[Ex1] <= issue;
      end

      // Only an interrupt entry flushes a held EX2
      if (hold_i && flush_commit) begin
        ex_valid_q[Ex2] <= 1'b0;
      end

      if (!hold_i) begin
        ex_valid_q[Ex2] <= ex_valid_q[Ex1] && !flush_commit;
        ex_op_q[Ex1] <= de_op_o;
        ex_tag_q[Ex1] <= tag_q;
        ex1_info_q <= de_info;
        ex1_commit_q <= de_commit;
        ex_op_q[Ex2] <= ex_op_q[Ex1];
        ex_tag_q[Ex2] <= ex_tag_q[Ex1];
        ex2_info_q <= ex1_info_q;
        ex2_commit_q <= ex1_commit_q;
      end

      ex_valid_q[Ex3] <= commit;
      ex_op_q[Ex3] <= ex_op_q[Ex2];
      ex_tag_q[Ex3] <= ex_tag_q[Ex2];

      if (issue) begin
        tag_q <= tag_q + tag_t'(1);
      end
    end
  end

  assign ex_valid_o = ex_valid_q;
  assign ex_op_o = ex_op_q;
  assign ex_tag_o = ex_tag_q;
  assign ex1_info_o = ex1_info_q;

  logic irq_block;  // no entry before the first boot or during the core-reset sequence

  // COMMIT
  addr_t commit_pc;
  mz_loop_restore_t commit_loop;
  mz_dbg_rsp_t commit_dbg;
  logic dbg_step;

  mz_commit #(
      .Cfg(Cfg)
  ) u_commit (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .ex2_valid_i      (ex_valid_q[Ex2]),
      .hold_i           (hold_i),
      .ex2_info_i       (ex2_info_q),
      .ex1_fallthrough_i(ex1_info_q.fallthrough),
      .ex1_pred_taken_i (ex1_info_q.pred_taken),
      .ex1_pred_target_i(ex1_info_q.pred_target),
      .ex1_ctrl_i       (ex_op_q[Ex1][NumSlots-1]),
      .ex2_word_i       (ex2_commit_q.word),
      .ex2_fetch_cause_i(ex2_commit_q.fetch_cause),
      .ex2_fetch_faddr_i(ex2_commit_q.fetch_faddr),
      .ex2_illegal_i    (ex2_commit_q.illegal),
      .ex2_op_i         (ex_op_q[Ex2]),
      .ex2_taken_i      (ex2_taken_i),
      .ex2_target_i     (ex2_target_i),
      .ex2_ctrl_data_i  (ex2_ctrl_data_i),
      .ex2_imm_data_i   (ex2_imm_data_i),
      .ex2_store_data_i (ex2_store_data_i),
      .mem_res_i        (mem_res_i),
      .ag_retire_i      (ag_retire_i),
      .wb_data_i        (wb_data_i),
      .commit_o         (commit),
      .flush_o          (flush_commit),
      .replay_o         (lsu_replay_o),
      .redirect_pc_o    (commit_pc),
      .fetch_loop_o     (commit_loop),
      .loop_count_o     (loop_count_o),
      .lsu_cr_we_o      (lsu_cr_we_o),
      .lsu_cr_idx_o     (lsu_cr_idx_o),
      .lsu_cr_wdata_o   (lsu_cr_wdata_o),
      .lsu_cr_rd_idx_o  (lsu_cr_rd_idx_o),
      .lsu_cr_rdata_i   (lsu_cr_rdata_i),
      .mfc_data_o       (mfc_data_o),
      .user_o           (lsu_user_o),
      .boot_i           (boot_i),
      .boot_pc_i        (boot_pc_i),
      .irq_pending_i    (irq_pending_i),
      .irq_req_i        (irq_req_i),
      .irq_block_i      (irq_block),
      .irq_ack_o        (irq_ack_o),
      .mpu_switch_req_i (mpu_switch_req_i),
      .mpu_switch_o     (mpu_switch_o),
      .refetch_req_i    (refetch_req_i),
      .refetch_done_o   (refetch_done_o),
      .running_i        (running_o),
      .dbg_i            (dbg_i),
      .dbg_o            (commit_dbg),
      .dbg_step_o       (dbg_step),
      .wfi_o            (wfi_o),
      .committed_pc_o   (committed_pc_o),
      .retire_o         (retire_o)
  );

  assign lsu_commit_o = commit;
  assign lsu_flush_o  = flush_commit;

  // REDIRECT
  always_comb begin
    redirect_o = '0;
    if (flush_commit) begin
      redirect_o.valid = 1'b1;
      redirect_o.kind = RedirCommit;
      redirect_o.pc = commit_pc;
      redirect_o.loop = commit_loop;
    end else if (flush_branch) begin
      redirect_o.valid = 1'b1;
      redirect_o.kind = RedirBranch;
      redirect_o.pc = ex1_redirect_i.pc;
      redirect_o.loop.counts = 1'b1;
      redirect_o.loop.count = ex1_info_q.loop;
    end else if (boot_i) begin
      redirect_o.valid = 1'b1;
      redirect_o.kind = RedirBoot;
      redirect_o.pc = boot_pc_i;
    end
  end

  // RUN STATE
  logic running_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      running_q <= 1'b0;
    end else if (boot_i) begin
      running_q <= 1'b1;
    end
  end

  assign running_o = running_q;

  // DEBUG ACCESS AND EVENTS
  // A step lets one bundle issue. Data and immediate registers are served
  // here once EX1 to EX3 are empty, the rest by the commit stage.
  logic step_issued_q;
  logic dbg_local;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      step_issued_q <= 1'b0;
    end else if (!dbg_step || lsu_replay_o) begin
      step_issued_q <= 1'b0;
    end else if (issue) begin
      step_issued_q <= 1'b1;
    end
  end

  assign dbg_block = commit_dbg.halted || (dbg_step && step_issued_q);
  assign dbg_local = commit_dbg.halted && dbg_i.reg_valid && !(|ex_valid_q) &&
      ((dbg_i.reg_kind == DbgRegData) || (dbg_i.reg_kind == DbgRegImm));
  assign dbg_reg_access = dbg_local && (dbg_i.reg_kind == DbgRegData);
  assign dbg_imm_we = dbg_local && dbg_i.reg_we && (dbg_i.reg_kind == DbgRegImm);

  always_comb begin
    dbg_o = commit_dbg;
    if (dbg_local) begin
      dbg_o.reg_ready = 1'b1;
      if (dbg_i.reg_kind == DbgRegImm) begin
        dbg_o.reg_rdata = dbg_i.reg_we ? (dbg_i.reg_wdata & ImmRegMask) :
            imm_regs_q[dbg_i.reg_idx[1:0]];
      end else begin
        dbg_o.reg_rdata = dbg_i.reg_we ? dbg_i.reg_wdata : rd_data[0][XlenWidth-1:0];
      end
    end

    // Performance events
    dbg_o.perf_bundle = ex_valid_q[Ex3];
    dbg_o.perf_stall_operand = de_valid_q && stall && !hold_i && !block;
    dbg_o.perf_stall_lsu = hold_i;
    dbg_o.perf_stall_fetch = running_q && !de_valid_q && !block;
    dbg_o.perf_trap = retire_o.valid && retire_o.trap;
  end

  assign idle_o = !(|ex_valid_q) && !retire_o.valid && sb_empty_i && (quiesce_i || !running_q);
  assign irq_block = !running_q || boot_i || quiesce_i;

  // ASSERTIONS
`ifndef SYNTHESIS
  no_issue_while_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni) hold_i |-> !issue);

  no_issue_with_stall :
  assert property (@(posedge clk_i) disable iff (!rst_ni) issue |-> !stall);

  issued_bundle_legal :
  assert property (@(posedge clk_i) disable iff (!rst_ni) issue && !decoded_ok |-> (de_op_o == '0));

  boot_only_when_empty :
  assert property (@(posedge clk_i) disable iff (!rst_ni) boot_i |-> !(|ex_valid_q) && !de_valid_q);

  reti_after_store_drain :
  assert property (@(posedge clk_i) disable iff (!rst_ni) irq_ack_o.reti |-> sb_empty_i);

  commit_ex3_follows :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ex_valid_q[Ex3] |-> retire_o.valid && !retire_o.trap);

  for (genvar k = 0; k < NumImmRegs; k++) begin : g_imm_regs_check
    logic [NumSlots-1:0] writes;
    for (genvar s = 0; s < NumSlots; s++) begin : g_slot
      assign writes[s] = ex_op_q[Ex2][s].imm_we && (ex_op_q[Ex2][s].imm_idx == k);
    end

    one_imm_writer :
    assert property (@(posedge clk_i) disable iff (!rst_ni) commit |-> $onehot0(writes));
  end
`endif

endmodule
