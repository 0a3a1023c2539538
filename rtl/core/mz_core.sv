// Three-issue VLIW core pipeline.
module mz_core
  import mz_pkg::*;
  import mz_issue_pkg::*;
#(
    parameter mz_cfg_t Cfg            = MzDefaultCfg,
    parameter type     fetch_req_t    = mz_fetch_req_t,
    parameter type     fetch_rsp_t    = mz_fetch_rsp_t,
    parameter type     dtcm_req_t     = mz_dtcm_req_t,
    parameter type     dtcm_rsp_t     = mz_dtcm_rsp_t,
    parameter type     creg_req_t     = mz_creg_req_t,
    parameter type     creg_rsp_t     = mz_creg_rsp_t,
    parameter type     dc_load_req_t  = mz_dc_load_req_t,
    parameter type     dc_load_rsp_t  = mz_dc_load_rsp_t,
    parameter type     dc_store_req_t = mz_dc_store_req_t
) (
    input logic clk_i,
    input logic rst_ni,

    // Run control
    input  logic  boot_i,
    input  addr_t boot_pc_i,
    input  logic  quiesce_i,
    output logic  idle_o,
    output logic  running_o,
    output logic  wfi_o,
    output addr_t committed_pc_o,
    input  logic  irq_pending_i,

    // Interrupt entry and return
    input  mz_irq_req_t irq_req_i,
    output mz_irq_ack_t irq_ack_o,

    // Instruction fetch
    output fetch_req_t itcm_req_o,
    input fetch_rsp_t itcm_rsp_i,
    output fetch_req_t icache_req_o,
    input fetch_rsp_t icache_rsp_i,
    output logic icache_mpu_fault_o,  // I-cache request of the last cycle refused
    output logic fetch_user_o,  // privilege of the fetch check
    input logic flush_region_i,
    input logic [RegionIdxWidth-1:0] flush_region_idx_i,
    input mz_fetch_inval_t fetch_inval_i,

    // Data
    output dtcm_req_t [   NumMemSlots-1:0] dtcm_req_o,
    input  dtcm_rsp_t [   NumMemSlots-1:0] dtcm_rsp_i,
    input  logic      [Cfg.dtcm_banks-1:0] dtcm_sys_claim_i,
    output creg_req_t                      creg_req_o,
    input  creg_rsp_t                      creg_rsp_i,

    // D-cache
    output dc_load_req_t  [NumMemSlots-1:0] dc_load_req_o,
    input  dc_load_rsp_t  [NumMemSlots-1:0] dc_load_rsp_i,
    output logic          [NumMemSlots-1:0] dc_load_use_o,
    output dc_store_req_t                   dc_store_req_o,
    input  logic                            dc_store_gnt_i,
    output logic                            dc_flush_o,
    output logic                            dc_replay_o,
    output logic                            dc_commit_o,
    input  logic                            dc_replay_wait_i,

    // MPU
    input  mz_mpu_set_t mpu_region_i,
    input  logic        mpu_switch_req_i,
    output logic        mpu_switch_o,

    // I-cache refetch
    input  logic refetch_req_i,
    output logic refetch_done_o,

    // Debug
    input  mz_dbg_req_t dbg_i,
    output mz_dbg_rsp_t dbg_o,

    output mz_retire_t retire_o
);

  // FETCH
  mz_redirect_t redirect;
  mz_bp_update_t bp_update;
  mz_bundle_t bundle;
  logic bundle_ready;
  mz_loop_reg_count_t loop_count;
  logic fetch_user;

  mz_fetch #(
      .Cfg        (Cfg),
      .fetch_req_t(fetch_req_t),
      .fetch_rsp_t(fetch_rsp_t)
  ) u_fetch (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .redirect_i        (redirect),
      .itcm_req_o        (itcm_req_o),
      .itcm_rsp_i        (itcm_rsp_i),
      .icache_req_o      (icache_req_o),
      .icache_rsp_i      (icache_rsp_i),
      .bp_update_i       (bp_update),
      .flush_region_i    (flush_region_i),
      .flush_region_idx_i(flush_region_idx_i),
      .inval_i           (fetch_inval_i),
      .loop_count_i      (loop_count),
      .bundle_o          (bundle),
      .bundle_ready_i    (bundle_ready),
      .mpu_region_i      (mpu_region_i),
      .user_i            (fetch_user),
      .icache_mpu_fault_o(icache_mpu_fault_o)
  );

  // ISSUE
  mz_slot_op_t [NumSlots-1:0] de_op;
  dword_t [NumSlots-1:0][NumPorts-1:0] rf_data;
  mz_bypass_select_t [NumSlots-1:0][NumPorts-1:0][1:0] bypass_select;
  mz_acc_late_t [NumMulSlots-1:0] acc_late;
  logic hold;
  logic [NumStages-1:0] ex_valid;
  mz_slot_op_t [NumStages-1:0][NumSlots-1:0] ex_op;
  tag_t [NumStages-1:0] ex_tag;
  mz_issue_info_t ex1_info;
  mz_redirect_t ex1_redirect;
  word_t [NumSlots-1:0] ex1_imm_data;
  word_t [NumSlots-1:0] ex2_imm_data;
  word_t ex2_ctrl_data;
  logic ex2_taken;
  addr_t ex2_target;
  dword_t [NumMemSlots-1:0] ex2_store_data;
  dword_t [NumSlots-1:0] wb_data;
  word_t mfc_data;
  mz_mem_op_t [NumMemSlots-1:0] mem_op;
  mz_mem_res_t [NumMemSlots-1:0] mem_res;
  mz_retire_ag_t [NumMemSlots-1:0] ag_retire;
  logic lsu_commit;
  logic lsu_flush;
  logic lsu_user;
  logic lsu_cr_we;
  logic [CrIdxWidth-1:0] lsu_cr_idx;
  word_t lsu_cr_wdata;
  logic [CrIdxWidth-1:0] lsu_cr_rd_idx;
  word_t lsu_cr_rdata;
  logic sb_empty;
  logic lsu_replay;
  logic replay_wait;

  mz_issue #(
      .Cfg(Cfg)
  ) u_issue (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .bundle_i        (bundle),
      .bundle_ready_o  (bundle_ready),
      .redirect_o      (redirect),
      .loop_count_o    (loop_count),
      .boot_i          (boot_i),
      .boot_pc_i       (boot_pc_i),
      .quiesce_i       (quiesce_i),
      .irq_pending_i   (irq_pending_i),
      .irq_req_i       (irq_req_i),
      .irq_ack_o       (irq_ack_o),
      .sb_empty_i      (sb_empty),
      .idle_o          (idle_o),
      .running_o       (running_o),
      .wfi_o           (wfi_o),
      .committed_pc_o  (committed_pc_o),
      .de_op_o         (de_op),
      .rf_data_o       (rf_data),
      .bypass_select_o (bypass_select),
      .acc_late_o      (acc_late),
      .hold_i          (hold),
      .ex_valid_o      (ex_valid),
      .ex_op_o         (ex_op),
      .ex_tag_o        (ex_tag),
      .ex1_info_o      (ex1_info),
      .ex1_redirect_i  (ex1_redirect),
      .ex1_imm_data_i  (ex1_imm_data),
      .ex2_imm_data_i  (ex2_imm_data),
      .ex2_ctrl_data_i (ex2_ctrl_data),
      .ex2_taken_i     (ex2_taken),
      .ex2_target_i    (ex2_target),
      .ex2_store_data_i(ex2_store_data),
      .wb_data_i       (wb_data),
      .mfc_data_o      (mfc_data),
      .mem_res_i       (mem_res),
      .ag_retire_i     (ag_retire),
      .lsu_commit_o    (lsu_commit),
      .lsu_flush_o     (lsu_flush),
      .lsu_replay_o    (lsu_replay),
      .replay_wait_i   (replay_wait),
      .lsu_user_o      (lsu_user),
      .lsu_cr_we_o     (lsu_cr_we),
      .lsu_cr_idx_o    (lsu_cr_idx),
      .lsu_cr_wdata_o  (lsu_cr_wdata),
      .lsu_cr_rd_idx_o (lsu_cr_rd_idx),
      .lsu_cr_rdata_i  (lsu_cr_rdata),
      .mpu_switch_req_i(mpu_switch_req_i),
      .mpu_switch_o    (mpu_switch_o),
      .refetch_req_i   (refetch_req_i),
      .refetch_done_o  (refetch_done_o),
      .dbg_i           (dbg_i),
      .dbg_o           (dbg_o),
      .retire_o        (retire_o)
  );

  assign fetch_user = lsu_user;
  assign fetch_user_o = fetch_user;

  // EXECUTE
  mz_exu #(
      .Cfg(Cfg)
  ) u_exu (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .hold_i          (hold),
      .de_op_i         (de_op),
      .rf_data_i       (rf_data),
      .bypass_select_i (bypass_select),
      .acc_late_i      (acc_late),
      .ex_valid_i      (ex_valid),
      .ex_op_i         (ex_op),
      .ex_tag_i        (ex_tag),
      .ex1_info_i      (ex1_info),
      .ex1_redirect_o  (ex1_redirect),
      .bp_update_o     (bp_update),
      .mem_op_o        (mem_op),
      .mem_res_i       (mem_res),
      .ex1_imm_data_o  (ex1_imm_data),
      .ex2_imm_data_o  (ex2_imm_data),
      .ex2_ctrl_data_o (ex2_ctrl_data),
      .ex2_taken_o     (ex2_taken),
      .ex2_target_o    (ex2_target),
      .ex2_store_data_o(ex2_store_data),
      .mfc_data_i      (mfc_data),
      .wb_data_o       (wb_data)
  );

  // LOAD AND STORE
  // EX1 takes de_op whenever it is not held, and the LSU keeps its own copy
  // of the AG fields of slots 1 and 2.
  logic [NumMemSlots-1:0]                     mem_use_ag_next;
  logic [NumMemSlots-1:0][$clog2(NumAgs)-1:0] mem_ag_next;

  for (genvar m = 0; m < NumMemSlots; m++) begin : g_mem_ag_next
    assign mem_use_ag_next[m] = de_op[m+1].use_ag;
    assign mem_ag_next[m] = de_op[m+1].ag;
  end

  mz_lsu #(
      .Cfg           (Cfg),
      .dtcm_req_t    (dtcm_req_t),
      .dtcm_rsp_t    (dtcm_rsp_t),
      .creg_req_t    (creg_req_t),
      .creg_rsp_t    (creg_rsp_t),
      .dc_load_req_t (dc_load_req_t),
      .dc_load_rsp_t (dc_load_rsp_t),
      .dc_store_req_t(dc_store_req_t)
  ) u_lsu (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .op_i            (mem_op),
      .use_ag_next_i   (mem_use_ag_next),
      .ag_next_i       (mem_ag_next),
      .user_i          (lsu_user),
      .mpu_region_i    (mpu_region_i),
      .ex2_hold_o      (hold),
      .res_o           (mem_res),
      .commit_i        (lsu_commit),
      .flush_i         (lsu_flush),
      .replay_i        (lsu_replay),
      .replay_wait_o   (replay_wait),
      .cr_we_i         (lsu_cr_we),
      .cr_idx_i        (lsu_cr_idx),
      .cr_wdata_i      (lsu_cr_wdata),
      .cr_rd_idx_i     (lsu_cr_rd_idx),
      .cr_rdata_o      (lsu_cr_rdata),
      .ag_retire_o     (ag_retire),
      .dtcm_req_o      (dtcm_req_o),
      .dtcm_rsp_i      (dtcm_rsp_i),
      .dtcm_sys_claim_i(dtcm_sys_claim_i),
      .creg_req_o      (creg_req_o),
      .creg_rsp_i      (creg_rsp_i),
      .sb_empty_o      (sb_empty),
      .dc_load_req_o   (dc_load_req_o),
      .dc_load_rsp_i   (dc_load_rsp_i),
      .dc_load_use_o   (dc_load_use_o),
      .dc_store_req_o  (dc_store_req_o),
      .dc_store_gnt_i  (dc_store_gnt_i),
      .dc_flush_o      (dc_flush_o),
      .dc_replay_o     (dc_replay_o),
      .dc_commit_o     (dc_commit_o),
      .dc_replay_wait_i(dc_replay_wait_i)
  );

  // ASSERTIONS
`ifndef SYNTHESIS
  one_redirect_kind :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      redirect.valid && (redirect.kind == RedirBoot) |-> !(|ex_valid));

  mem_ops_only_in_ex1 :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (mem_op[0].valid || mem_op[1].valid) |-> ex_valid[0]);
`endif

endmodule
