// Load/store unit with its EX2 state, forwarding and results.
module mz_lsu
  import mz_pkg::*;
  import mz_lsu_pkg::*;
#(
    parameter mz_cfg_t Cfg = MzDefaultCfg,
    parameter type dtcm_req_t = mz_dtcm_req_t,
    parameter type dtcm_rsp_t = mz_dtcm_rsp_t,
    parameter type creg_req_t = mz_creg_req_t,
    parameter type creg_rsp_t = mz_creg_rsp_t,
    parameter type dc_load_req_t = mz_dc_load_req_t,
    parameter type dc_load_rsp_t = mz_dc_load_rsp_t,
    parameter type dc_store_req_t = mz_dc_store_req_t
) (
    input  logic                               clk_i,
    // Assertions also read the reset in their disable condition
    /* verilator lint_off SYNCASYNCNET */
    input  logic                               rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    // Pipeline
    input  mz_mem_op_t    [   NumMemSlots-1:0] op_i,
    input  logic          [   NumMemSlots-1:0] use_ag_next_i,     // loaded into EX1 with op_i
    input  ag_t           [   NumMemSlots-1:0] ag_next_i,
    input  logic                               user_i,
    output logic                               ex2_hold_o,
    output mz_mem_res_t   [   NumMemSlots-1:0] res_o,
    input  logic                               commit_i,
    input  logic                               flush_i,
    input  logic                               replay_i,
    output logic                               replay_wait_o,
    // Control registers
    input  logic                               cr_we_i,
    input  logic          [    CrIdxWidth-1:0] cr_idx_i,
    input  word_t                              cr_wdata_i,
    input  logic          [    CrIdxWidth-1:0] cr_rd_idx_i,
    output word_t                              cr_rdata_o,
    output mz_retire_ag_t [   NumMemSlots-1:0] ag_retire_o,
    // DTCM
    output dtcm_req_t     [   NumMemSlots-1:0] dtcm_req_o,
    input  dtcm_rsp_t     [   NumMemSlots-1:0] dtcm_rsp_i,
    // Claimed banks are already refused through the grant, which the hold
    // is derived from, so the early notice is not needed here.
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic          [Cfg.dtcm_banks-1:0] dtcm_sys_claim_i,
    /* verilator lint_on UNUSEDSIGNAL */
    // Core-local registers
    output creg_req_t                          creg_req_o,
    input  creg_rsp_t                          creg_rsp_i,
    output logic                               sb_empty_o,
    // D-cache
    output dc_load_req_t  [   NumMemSlots-1:0] dc_load_req_o,
    input  dc_load_rsp_t  [   NumMemSlots-1:0] dc_load_rsp_i,
    output logic          [   NumMemSlots-1:0] dc_load_use_o,
    output dc_store_req_t                      dc_store_req_o,
    input  logic                               dc_store_gnt_i,
    output logic                               dc_flush_o,
    output logic                               dc_replay_o,
    output logic                               dc_commit_o,
    input  logic                               dc_replay_wait_i,
    input  mz_mpu_set_t                        mpu_region_i
);

  localparam int unsigned NumEntries = Cfg.store_buffer_entries;
  localparam int unsigned CountWidth = $clog2(NumEntries + 1);
  localparam int unsigned NumLookups = 2 * NumMemSlots;
  localparam int unsigned DramEntries = NumEntries - Cfg.store_buffer_kept;

  logic                                    hold_q;
  slot_t    [NumMemSlots-1:0]              ex2_q;
  logic                                    ex2_user_q;  // STATUS.USER of the EX2 bundle
  logic     [NumMemSlots-1:0]              read_q;  // DTCM data arrives this cycle
  logic     [NumMemSlots-1:0]              need_read_q;  // DTCM read still to be granted
  logic     [NumMemSlots-1:0]              drain_wait_q;  // partial overlap, waits for older stores
  logic     [NumMemSlots-1:0]              creg_wait_q;  // register access still to be made
  logic     [NumMemSlots-1:0]              dram_err_q;  // the line's fill failed
  dword_t   [NumMemSlots-1:0]              data_q;

  // ADDRESS GENERATORS
  word_t    [NumMemSlots-1:0]              ag_base;
  word_t    [NumMemSlots-1:0]              ag_offset;
  word_t    [NumMemSlots-1:0]              ag_index;
  logic     [NumMemSlots-1:0]              ag_use;
  logic     [NumMemSlots-1:0][AgWidth-1:0] ag_sel;
  mz_size_e [NumMemSlots-1:0]              ag_size;
  logic     [NumMemSlots-1:0]              ag_commit_we;
  logic     [NumMemSlots-1:0][AgWidth-1:0] ag_commit_sel;
  word_t    [NumMemSlots-1:0]              ag_commit_index;
  logic                                    ex1_advance;

  assign ex1_advance = !hold_q && !flush_i;

  // AG SELECT COPY
  // EX1 selects the AG registers and the add operands with copies of the AG
  // number and use_ag, loaded from decode at the edge that loads EX1. This
  // keeps their fanout of over 129 loads per slot off the late paths from
  // op_i to the DTCM and D-cache requests.
  logic [NumMemSlots-1:0] use_ag_q;
  ag_t  [NumMemSlots-1:0] ag_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      use_ag_q <= '0;
      ag_q <= '0;
    end else if (!hold_q) begin
      use_ag_q <= use_ag_next_i;
      ag_q <= ag_next_i;
    end
  end

  for (genvar s = 0; s < NumMemSlots; s++) begin : g_ag_ports
    assign ag_use[s] = op_i[s].valid && op_i[s].use_ag;
    assign ag_sel[s] = ag_q[s];
    assign ag_size[s] = op_i[s].size;
    assign ag_commit_we[s] = commit_i && !hold_q && ex2_q[s].valid && ex2_q[s].use_ag &&
        ex2_q[s].cause == CauseNone;
    assign ag_commit_sel[s] = ex2_q[s].ag;
    assign ag_commit_index[s] = ex2_q[s].index;
    assign ag_retire_o[s] = '{
            we: ex2_q[s].valid && ex2_q[s].use_ag && ex2_q[s].cause == CauseNone,
            ag: ex2_q[s].ag,
            index: ex2_q[s].index
        };
  end

  mz_agu #(
      .Cfg(Cfg)
  ) u_agu (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .ex1_use_i     (ag_use),
      .ex1_ag_i      (ag_sel),
      .ex1_size_i    (ag_size),
      .ex1_advance_i (ex1_advance),
      .ex1_base_o    (ag_base),
      .ex1_offset_o  (ag_offset),
      .ex1_index_o   (ag_index),
      .commit_we_i   (ag_commit_we),
      .commit_ag_i   (ag_commit_sel),
      .commit_index_i(ag_commit_index),
      .flush_i       (flush_i),
      .cr_we_i       (cr_we_i),
      .cr_idx_i      (cr_idx_i),
      .cr_wdata_i    (cr_wdata_i),
      .cr_rd_idx_i   (cr_rd_idx_i),
      .cr_rdata_o    (cr_rdata_o)
  );

  // EX1 ADDRESS AND CLASSIFICATION
  slot_t [NumMemSlots-1:0] ex1;
  logic  [NumMemSlots-1:0] ex1_dtcm_load;
  logic  [NumMemSlots-1:0] ex1_aligned_load;
  logic  [NumMemSlots-1:0] ex1_load;

  mz_lsu_ex1 #(
      .Cfg(Cfg)
  ) u_ex1 (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .op_i          (op_i),
      .user_i        (user_i),
      .use_ag_i      (use_ag_q),
      .ag_base_i     (ag_base),
      .ag_offset_i   (ag_offset),
      .ag_index_i    (ag_index),
      .ex1_o         (ex1),
      .dtcm_load_o   (ex1_dtcm_load),
      .aligned_load_o(ex1_aligned_load),
      .load_o        (ex1_load)
  );

  // STORE BUFFER
  logic   [NumMemSlots-1:0] sb_push;
  logic   [NumMemSlots-1:0] sb_push_creg;
  logic   [NumMemSlots-1:0] sb_push_dram;
  logic   [NumMemSlots-1:0] head_dram;
  logic   [ CountWidth-1:0] sb_dram_count;
  row_t   [NumMemSlots-1:0] sb_push_row;
  dword_t [NumMemSlots-1:0] sb_push_data;
  mask_t  [NumMemSlots-1:0] sb_push_mask;
  logic   [NumMemSlots-1:0] head_valid;
  logic   [NumMemSlots-1:0] head_creg;
  row_t   [NumMemSlots-1:0] head_row;
  dword_t [NumMemSlots-1:0] head_data;
  mask_t  [NumMemSlots-1:0] head_mask;
  logic   [NumMemSlots-1:0] head_done;
  logic   [ CountWidth-1:0] sb_count;
  row_t   [ NumLookups-1:0] lookup_row;
  mask_t  [ NumLookups-1:0] lookup_hit;
  dword_t [ NumLookups-1:0] lookup_data;

  for (genvar s = 0; s < NumMemSlots; s++) begin : g_push
    assign sb_push[s] = commit_i && !hold_q && ex2_q[s].valid && ex2_q[s].store &&
        ex2_q[s].cause == CauseNone;
    assign sb_push_creg[s] = ex2_q[s].creg;
    assign sb_push_dram[s] = ex2_q[s].dram;
    assign sb_push_row[s] = ex2_q[s].row;
    assign sb_push_data[s] = ex2_q[s].wdata;
    assign sb_push_mask[s] = ex2_q[s].mask;
    assign lookup_row[s] = ex1[s].row;
    assign lookup_row[NumMemSlots+s] = ex2_q[s].row;
  end

  mz_store_buffer #(
      .Cfg       (Cfg),
      .NumLookups(NumLookups)
  ) u_store_buffer (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .push_i       (sb_push),
      .push_creg_i  (sb_push_creg),
      .push_dram_i  (sb_push_dram),
      .push_row_i   (sb_push_row),
      .push_data_i  (sb_push_data),
      .push_mask_i  (sb_push_mask),
      .head_valid_o (head_valid),
      .head_creg_o  (head_creg),
      .head_dram_o  (head_dram),
      .head_row_o   (head_row),
      .head_data_o  (head_data),
      .head_mask_o  (head_mask),
      .head_done_i  (head_done),
      .count_o      (sb_count),
      .dram_count_o (sb_dram_count),
      .lookup_row_i (lookup_row),
      .lookup_hit_o (lookup_hit),
      .lookup_data_o(lookup_data)
  );

  assign sb_empty_o = sb_count == '0;

  // EX1 FORWARDING
  // A load is compared with the buffer and with the stores of the bundle in
  // EX2, which enter the buffer at the end of this cycle. Slot 2 of that
  // bundle is the youngest store.
  mask_t  [NumMemSlots-1:0] ex1_cover;
  dword_t [NumMemSlots-1:0] ex1_forward_data;
  logic   [NumMemSlots-1:0] ex1_full;
  logic   [NumMemSlots-1:0] ex1_partial;

  always_comb begin
    for (int s = 0; s < NumMemSlots; s++) begin
      ex1_cover[s] = lookup_hit[s];
      ex1_forward_data[s] = lookup_data[s];
      for (int x = 0; x < NumMemSlots; x++) begin
        if (ex2_q[x].valid && ex2_q[x].store && ex2_q[x].cause == CauseNone &&
            ex2_q[x].row == ex1[s].row) begin
          ex1_forward_data[s] = merge_bytes(ex1_forward_data[s], ex2_q[x].wdata, ex2_q[x].mask);
          ex1_cover[s] |= ex2_q[x].mask;
        end
      end
      ex1_cover[s] &= ex1[s].mask;
      ex1_full[s] = ex1_cover[s] == ex1[s].mask;
      ex1_partial[s] = (ex1_cover[s] != '0) && !ex1_full[s];
    end
  end

  // EX2 OVERLAP
  logic [NumMemSlots-1:0] still_overlaps;

  for (genvar s = 0; s < NumMemSlots; s++) begin : g_overlap
    assign still_overlaps[s] = (lookup_hit[NumMemSlots+s] & ex2_q[s].mask) != '0;
  end

  // PORT CHOICE
  logic [NumMemSlots-1:0] ex2_issue;
  logic [NumMemSlots-1:0] creg_grant;
  logic [NumMemSlots-1:0] dtcm_gnt;

  for (genvar s = 0; s < NumMemSlots; s++) begin : g_port_state
    assign ex2_issue[s] = need_read_q[s] || (drain_wait_q[s] && !still_overlaps[s]);
    assign dtcm_gnt[s]  = dtcm_rsp_i[s].gnt;
  end

  mz_lsu_port #(
      .Cfg           (Cfg),
      .dtcm_req_t    (dtcm_req_t),
      .creg_req_t    (creg_req_t),
      .dc_load_req_t (dc_load_req_t),
      .dc_store_req_t(dc_store_req_t)
  ) u_port (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .hold_i            (hold_q),
      .op_i              (op_i),
      .ex1_i             (ex1),
      .ex1_dtcm_load_i   (ex1_dtcm_load),
      .ex1_aligned_load_i(ex1_aligned_load),
      .ex2_i             (ex2_q),
      .ex2_issue_i       (ex2_issue),
      .creg_wait_i       (creg_wait_q),
      .creg_grant_o      (creg_grant),
      .sb_count_i        (sb_count),
      .sb_dram_count_i   (sb_dram_count),
      .head_valid_i      (head_valid),
      .head_creg_i       (head_creg),
      .head_dram_i       (head_dram),
      .head_row_i        (head_row),
      .head_data_i       (head_data),
      .head_mask_i       (head_mask),
      .head_done_o       (head_done),
      .dtcm_req_o        (dtcm_req_o),
      .dtcm_gnt_i        (dtcm_gnt),
      .creg_req_o        (creg_req_o),
      .dc_load_req_o     (dc_load_req_o),
      .dc_store_req_o    (dc_store_req_o),
      .dc_store_gnt_i    (dc_store_gnt_i)
  );

  // HOLD AND EX2 STATE
  // DRAM stores may fill only DramEntries entries. A bundle whose DRAM stores
  // find no room is squashed instead of held, because those entries may wait
  // for DRAM, and issue waits until a DRAM entry leaves.
  logic [CountWidth:0] ex1_stores;
  logic [CountWidth:0] ex2_stores;
  logic [CountWidth:0] ex1_dram_stores;
  logic [CountWidth:0] ex2_dram_stores;
  logic                dram_room_ex1;
  logic                room_ex1;
  logic                room_ex2;

  always_comb begin
    ex1_stores = '0;
    ex2_stores = '0;
    ex1_dram_stores = '0;
    ex2_dram_stores = '0;
    for (int s = 0; s < NumMemSlots; s++) begin
      ex1_stores += (CountWidth + 1)'(op_i[s].valid && op_i[s].store);
      ex2_stores += (CountWidth + 1)'(ex2_q[s].valid && ex2_q[s].store);
      ex1_dram_stores += (CountWidth + 1)'(op_i[s].valid && op_i[s].store && ex1[s].dram);
      ex2_dram_stores += (CountWidth + 1)'(ex2_q[s].valid && ex2_q[s].store && ex2_q[s].dram);
    end
  end

  assign dram_room_ex1 = ex1_dram_stores + ex2_dram_stores + (CountWidth + 1)'(sb_dram_count) <=
      (CountWidth + 1)'(DramEntries);
  assign room_ex1 = !dram_room_ex1 || ex1_stores + ex2_stores + (CountWidth + 1)'(sb_count) <=
      (CountWidth + 1)'(NumEntries);

  logic ex2_store_replay;

  always_comb begin
    ex2_store_replay = 1'b0;
    for (int s = 0; s < NumMemSlots; s++) begin
      if (ex2_q[s].valid && ex2_q[s].store && ex2_q[s].replay) begin
        ex2_store_replay = 1'b1;
      end
    end
  end

  assign room_ex2 = ex2_store_replay ||
      ex2_stores + (CountWidth + 1)'(sb_count) <= (CountWidth + 1)'(NumEntries);

  slot_t  [NumMemSlots-1:0] ex2_d;
  logic   [NumMemSlots-1:0] dram_err_d;
  logic   [NumMemSlots-1:0] read_d;
  logic   [NumMemSlots-1:0] need_read_d;
  logic   [NumMemSlots-1:0] drain_wait_d;
  logic   [NumMemSlots-1:0] creg_wait_d;
  dword_t [NumMemSlots-1:0] data_d;
  logic                     hold_d;
  dword_t [NumMemSlots-1:0] port_data;

  logic   [NumMemSlots-1:0] port_gnt;
  logic   [NumMemSlots-1:0] dc_miss;
  logic   [NumMemSlots-1:0] dc_err;

  for (genvar s = 0; s < NumMemSlots; s++) begin : g_port_data
    assign port_data[s] = merge_bytes(
        ex2_q[s].dram ? dc_load_rsp_i[s].rdata : dtcm_rsp_i[s].rdata,
        ex2_q[s].forward_data,
        ex2_q[s].forward_mask
    );
    assign port_gnt[s] = hold_q ? (ex2_q[s].dram ? dc_load_rsp_i[s].gnt : dtcm_rsp_i[s].gnt) :
        (ex1[s].dram ? dc_load_rsp_i[s].gnt : dtcm_rsp_i[s].gnt);
    assign dc_miss[s] = read_q[s] && ex2_q[s].dram && !dc_load_rsp_i[s].hit &&
        !dc_load_rsp_i[s].err;
    assign dc_err[s] = read_q[s] && ex2_q[s].dram && dc_load_rsp_i[s].err;
  end

  assign dc_flush_o  = flush_i;
  assign dc_replay_o = replay_i;
  assign dc_commit_o = commit_i;

  always_comb begin
    ex2_d = ex2_q;
    read_d = '0;
    need_read_d = need_read_q;
    drain_wait_d = drain_wait_q;
    creg_wait_d = creg_wait_q;
    dram_err_d = dram_err_q;
    data_d = data_q;
    hold_d = 1'b0;

    if (flush_i) begin
      for (int s = 0; s < NumMemSlots; s++) begin
        ex2_d[s].valid = 1'b0;
      end
      need_read_d  = '0;
      drain_wait_d = '0;
      creg_wait_d  = '0;
    end else if (!hold_q) begin
      // EX1 moves into EX2
      for (int s = 0; s < NumMemSlots; s++) begin
        ex2_d[s] = ex1[s];
        ex2_d[s].forward_mask = '0;
        ex2_d[s].replay = op_i[s].valid && op_i[s].store && ex1[s].dram &&
            ex1[s].cause == CauseNone && !dram_room_ex1;
        data_d[s] = ex1_forward_data[s];
        read_d[s] = 1'b0;
        need_read_d[s] = 1'b0;
        drain_wait_d[s] = 1'b0;
        dram_err_d[s] = 1'b0;
        creg_wait_d[s] = op_i[s].valid && ex1[s].creg && ex1[s].cause == CauseNone;
        if (ex1_load[s]) begin
          if (ex1_partial[s]) begin
            drain_wait_d[s] = 1'b1;
          end else if (!ex1_full[s]) begin
            ex2_d[s].forward_mask = ex1_cover[s];
            ex2_d[s].forward_data = ex1_forward_data[s];
            read_d[s] = port_gnt[s];
            need_read_d[s] = !port_gnt[s];
          end
        end
      end
      hold_d = (|need_read_d) || (|drain_wait_d) || (|creg_wait_d) || !room_ex1;
    end else begin
      // Held EX2 bundle
      for (int s = 0; s < NumMemSlots; s++) begin
        if (read_q[s]) begin
          data_d[s] = port_data[s];
        end
        if (dc_miss[s]) begin
          ex2_d[s].replay = 1'b1;
        end
        if (dc_err[s]) begin
          dram_err_d[s] = 1'b1;
        end
        if (drain_wait_q[s]) begin
          drain_wait_d[s] = still_overlaps[s];
        end
        if (ex2_issue[s]) begin
          read_d[s] = port_gnt[s];
          need_read_d[s] = !port_gnt[s];
        end
        if (creg_grant[s]) begin
          creg_wait_d[s] = 1'b0;
          if (ex2_q[s].addr[2]) begin
            data_d[s][XlenWidth+:XlenWidth] = creg_rsp_i.rdata;
          end else begin
            data_d[s][0+:XlenWidth] = creg_rsp_i.rdata;
          end
          if (creg_rsp_i.err) begin
            ex2_d[s].cause = ex2_q[s].store ? CauseStoreUnmapped : CauseLoadUnmapped;
          end
        end
      end
      hold_d = (|need_read_d) || (|drain_wait_d) || (|creg_wait_d) || !room_ex2;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hold_q <= 1'b0;
      ex2_q <= '0;
      read_q <= '0;
      need_read_q <= '0;
      drain_wait_q <= '0;
      creg_wait_q <= '0;
      dram_err_q <= '0;
    end else begin
      hold_q <= hold_d;
      ex2_q <= ex2_d;
      read_q <= read_d;
      need_read_q <= need_read_d;
      drain_wait_q <= drain_wait_d;
      creg_wait_q <= creg_wait_d;
      dram_err_q <= dram_err_d;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ex2_user_q <= 1'b0;
    end else if (!hold_q && !flush_i) begin
      ex2_user_q <= user_i;
    end
  end

  always_ff @(posedge clk_i) begin
    data_q <= data_d;
  end

  assign ex2_hold_o = hold_q;

  // REPLAY WAIT
  // A squashed bundle waits only when no DRAM entry has left since its EX1
  // room check. An entry that left while the bundle was held in EX2 has
  // already made the room, and the buffer may then hold no DRAM entry whose
  // grant could end the wait.
  logic store_wait_q;
  logic store_left_q;  // a DRAM entry left since the room check of the EX2 bundle
  logic store_replayed;

  assign store_replayed = replay_i && ex2_store_replay;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      store_left_q <= 1'b0;
    end else if (!hold_q) begin
      store_left_q <= dc_store_gnt_i;
    end else if (dc_store_gnt_i) begin
      store_left_q <= 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      store_wait_q <= 1'b0;
    end else if (dc_store_gnt_i || (flush_i && !replay_i)) begin
      store_wait_q <= 1'b0;
    end else if (store_replayed && !store_left_q) begin
      store_wait_q <= 1'b1;
    end
  end

  assign replay_wait_o = dc_replay_wait_i || store_wait_q;

  // EX2 MPU CHECK
  // The compares read the EX2 address and a registered copy of the active
  // set, which keeps their load off the EX1 sum and mpu_region_i off res_o.
  // The copy is current whenever EX2 holds a bundle, because a set switch
  // flushes EX1.
  mz_mpu_set_t            region_q;
  logic [NumMemSlots-1:0] mpu_allow;

  always_ff @(posedge clk_i) begin
    region_q <= mpu_region_i;
  end

  for (genvar s = 0; s < NumMemSlots; s++) begin : g_mpu
    mz_mpu_check #(
        .NumMpuRegions(MpuRegions)
    ) u_mpu_check (
        .region_i(region_q),
        .addr_i  (ex2_q[s].addr),
        .user_i  (ex2_user_q),
        .access_i(ex2_q[s].store ? MpuWrite : MpuRead),
        .allow_o (mpu_allow[s])
    );
  end

  // D-CACHE LOADS
  // Only a lookup whose data is used may allocate an MSHR. A load that the
  // MPU refuses must not, because its fill or the victim's write-back would
  // put the refused line on the AXI master before the bundle traps.
  for (genvar s = 0; s < NumMemSlots; s++) begin : g_dc_load
    assign dc_load_use_o[s] = read_q[s] && ex2_q[s].dram && mpu_allow[s];
  end

  // EX2 RESULTS
  for (genvar s = 0; s < NumMemSlots; s++) begin : g_result
    dword_t row_data;
    dword_t shifted;

    assign row_data = read_q[s] ? port_data[s] : data_q[s];
    assign shifted  = row_data >> (8 * ex2_q[s].addr[LaneWidth-1:0]);

    always_comb begin
      if (!ex2_q[s].valid) begin
        res_o[s].cause = CauseNone;
      end else if (ex2_q[s].cause != CauseNone) begin
        res_o[s].cause = ex2_q[s].cause;
      end else if (!mpu_allow[s]) begin
        res_o[s].cause = ex2_q[s].store ? CauseStoreMpu : CauseLoadMpu;
      end else if (dram_err_q[s] || dc_err[s]) begin
        res_o[s].cause = CauseLoadBus;
      end else begin
        res_o[s].cause = CauseNone;
      end
      res_o[s].replay = ex2_q[s].valid && (ex2_q[s].replay || dc_miss[s]) &&
          !(dram_err_q[s] || dc_err[s]) && ex2_q[s].cause == CauseNone && mpu_allow[s];
      res_o[s].addr = ex2_q[s].addr;
      unique case (ex2_q[s].size)
        Size8:   res_o[s].rdata = {32'd0, {24{ex2_q[s].sign && shifted[7]}}, shifted[7:0]};
        Size16:  res_o[s].rdata = {32'd0, {16{ex2_q[s].sign && shifted[15]}}, shifted[15:0]};
        Size32:  res_o[s].rdata = {32'd0, shifted[31:0]};
        default: res_o[s].rdata = shifted;
      endcase
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  no_commit_while_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni) hold_q |-> !commit_i);

  ex2_leaves_when_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !hold_q && (ex2_q[0].valid || ex2_q[1].valid) |-> commit_i || flush_i);

  load_data_returned :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (read_q[0] |-> (ex2_q[0].dram ? dc_load_rsp_i[0].rvalid : dtcm_rsp_i[0].rvalid)) and
      (read_q[1] |-> (ex2_q[1].dram ? dc_load_rsp_i[1].rvalid : dtcm_rsp_i[1].rvalid)));

  dram_entries_bounded :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(sb_dram_count) <= DramEntries);

  refused_store_never_buffered :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (sb_push[0] |-> mpu_allow[0]) and (sb_push[1] |-> mpu_allow[1]));

  for (genvar s = 0; s < NumMemSlots; s++) begin : g_ag_checks
    ag_copy_current :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        op_i[s].valid |-> op_i[s].use_ag == use_ag_q[s] && (!op_i[s].use_ag ||
        op_i[s].ag == ag_q[s]));
  end

  mpu_copy_current :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (ex2_q[0].valid || ex2_q[1].valid) |-> region_q == mpu_region_i);
`endif

endmodule
