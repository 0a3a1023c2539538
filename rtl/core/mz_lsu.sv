// Load/store unit: address generation, classification, DTCM access and store buffer.
module mz_lsu
  import mz_pkg::*;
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

  localparam int unsigned RowBytes = DwordWidth / 8;
  localparam int unsigned LaneWidth = $clog2(RowBytes);
  localparam int unsigned RowAddrWidth = AddrWidth - LaneWidth;
  localparam int unsigned BankWidth = $clog2(Cfg.dtcm_banks);
  localparam int unsigned DtcmOffsetWidth = $clog2(Cfg.dtcm_bytes);
  localparam int unsigned NumEntries = Cfg.store_buffer_entries;
  localparam int unsigned CountWidth = $clog2(NumEntries + 1);
  localparam int unsigned AgWidth = $clog2(NumAgs);
  localparam int unsigned NumLookups = 2 * NumMemSlots;
  localparam int unsigned DramEntries = NumEntries - Cfg.store_buffer_kept;

  typedef logic [RowAddrWidth-1:0] row_t;
  typedef logic [RowBytes-1:0] mask_t;
  typedef logic [BankWidth-1:0] bank_t;

  // EX2 operation state
  typedef struct packed {
    logic               valid;
    logic               store;
    mz_size_e           size;
    logic               sign;
    logic               use_ag;
    logic [AgWidth-1:0] ag;
    word_t              index;
    addr_t              addr;
    mz_cause_e          cause;
    logic               mpu_fault;  // below every other cause
    logic               dtcm;
    logic               creg;
    logic               dram;
    logic               replay;
    row_t               row;
    mask_t              mask;
    dword_t             wdata;
    mask_t              fwd_mask;
    dword_t             fwd_data;
  } slot_t;

  function automatic dword_t merge_bytes(input dword_t old_data, input dword_t new_data,
                                         input mask_t mask);
    dword_t merged;
    for (int b = 0; b < RowBytes; b++) begin
      merged[b*8+:8] = mask[b] ? new_data[b*8+:8] : old_data[b*8+:8];
    end
    return merged;
  endfunction

  logic                                    hold_q;
  slot_t    [NumMemSlots-1:0]              ex2_q;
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

  for (genvar s = 0; s < NumMemSlots; s++) begin : g_ag_ports
    assign ag_use[s] = op_i[s].valid && op_i[s].use_ag;
    assign ag_sel[s] = op_i[s].ag;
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
  // Each upper bit of a sum inside the window fixes the carry that bit must
  // receive, so a window hit is checked bit by bit from the operands. Only
  // the carry out of the offset bits still needs a carry chain.
  function automatic logic sum_in_dtcm(input word_t a, input word_t b);
    logic [AddrWidth-1:DtcmOffsetWidth] carry_in;
    logic [          DtcmOffsetWidth:0] low_sum;
    logic                               hit;
    carry_in = a[AddrWidth-1:DtcmOffsetWidth] ^ b[AddrWidth-1:DtcmOffsetWidth] ^
        DtcmBase[AddrWidth-1:DtcmOffsetWidth];
    low_sum = {1'b0, a[DtcmOffsetWidth-1:0]} + {1'b0, b[DtcmOffsetWidth-1:0]};
    hit = carry_in[DtcmOffsetWidth] == low_sum[DtcmOffsetWidth];
    for (int i = DtcmOffsetWidth; i < AddrWidth - 1; i++) begin
      hit &= carry_in[i+1] == (a[i] && b[i] || (a[i] || b[i]) && carry_in[i]);
    end
    return hit;
  endfunction

  // Order of causes: misaligned, then target (a register access that is not
  // 32-bit counts as a bad target), then privilege, then the MPU. A reserved
  // register offset is found by the EX2 probe, so the MPU result is kept
  // apart and the probe still runs.
  slot_t [NumMemSlots-1:0] ex1;
  logic  [NumMemSlots-1:0] ex1_in_dtcm;
  logic  [NumMemSlots-1:0] ex1_dtcm_load;
  logic  [NumMemSlots-1:0] ex1_dram_load;
  logic  [NumMemSlots-1:0] ex1_load;

  for (genvar s = 0; s < NumMemSlots; s++) begin : g_ex1
    word_t                      addr_base;
    word_t                      addr_offset;
    addr_t                      addr;
    mz_target_e                 target;
    logic                       misaligned;
    mask_t                      size_mask;
    logic       [LaneWidth-1:0] lane;
    logic                       mpu_allow;

    assign addr_base = op_i[s].use_ag ? ag_base[s] : op_i[s].base;
    assign addr_offset = op_i[s].use_ag ? ag_offset[s] : op_i[s].offset;
    assign addr = addr_base + addr_offset;
    assign ex1_in_dtcm[s] = sum_in_dtcm(addr_base, addr_offset);

    mz_mpu_check #(
        .NumMpuRegions(MpuRegions)
    ) u_mpu_check (
        .region_i(mpu_region_i),
        .addr_i  (addr),
        .user_i  (user_i),
        .access_i(op_i[s].store ? MpuWrite : MpuRead),
        .allow_o (mpu_allow)
    );
    assign target = addr_target(addr);
    assign lane = addr[LaneWidth-1:0];
    assign misaligned = (lane & LaneWidth'((1 << op_i[s].size) - 1)) != '0;
    assign size_mask = mask_t'((9'd1 << (9'd1 << op_i[s].size)) - 9'd1);

    always_comb begin
      ex1[s] = '0;
      ex1[s].valid = op_i[s].valid;
      ex1[s].store = op_i[s].store;
      ex1[s].size = op_i[s].size;
      ex1[s].sign = op_i[s].sign;
      ex1[s].use_ag = op_i[s].use_ag;
      ex1[s].ag = op_i[s].ag;
      ex1[s].index = ag_index[s];
      ex1[s].addr = addr;
      ex1[s].row = addr[AddrWidth-1:LaneWidth];
      ex1[s].mask = size_mask << lane;
      ex1[s].wdata = op_i[s].wdata << (8 * lane);
      ex1[s].dtcm = target == TgtDtcm;
      ex1[s].creg = target == TgtCreg;
      ex1[s].dram = target == TgtDram;
      ex1[s].mpu_fault = !mpu_allow;
      if (misaligned) begin
        ex1[s].cause = op_i[s].store ? CauseStoreMisalign : CauseLoadMisalign;
      end else if (target == TgtDtcm || target == TgtDram) begin
        ex1[s].cause = CauseNone;
      end else if (target == TgtCreg && op_i[s].size == Size32) begin
        ex1[s].cause = user_i ? CausePrivilege : CauseNone;
      end else begin
        ex1[s].cause = op_i[s].store ? CauseStoreUnmapped : CauseLoadUnmapped;
      end
    end

    // The request valids decode the two aligned windows without addr_target.
    // The DTCM window is tested on the operands, because the sum also loads
    // the MPU compares and is too late for the port valid.
    assign ex1_dtcm_load[s] = op_i[s].valid && !op_i[s].store && !misaligned && ex1_in_dtcm[s];
    assign ex1_dram_load[s] = op_i[s].valid && !op_i[s].store && !misaligned && addr[AddrWidth-1];
    assign ex1_load[s] = ex1_dtcm_load[s] || ex1_dram_load[s];
  end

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
  dword_t [NumMemSlots-1:0] ex1_fwd_data;
  logic   [NumMemSlots-1:0] ex1_full;
  logic   [NumMemSlots-1:0] ex1_partial;

  always_comb begin
    for (int s = 0; s < NumMemSlots; s++) begin
      ex1_cover[s] = lookup_hit[s];
      ex1_fwd_data[s] = lookup_data[s];
      for (int x = 0; x < NumMemSlots; x++) begin
        if (ex2_q[x].valid && ex2_q[x].store && ex2_q[x].cause == CauseNone &&
            ex2_q[x].row == ex1[s].row) begin
          ex1_fwd_data[s] = merge_bytes(ex1_fwd_data[s], ex2_q[x].wdata, ex2_q[x].mask);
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

  // PORT USE
  // Loads own their slot's port. Drains take the ports and banks loads leave.
  // A load waiting for a partial overlap claims nothing, so the stores it
  // waits for can drain.
  logic  [NumMemSlots-1:0] load_req;
  addr_t [NumMemSlots-1:0] load_addr;
  logic  [NumMemSlots-1:0] port_claimed;
  logic  [NumMemSlots-1:0] ex2_issue;

  for (genvar s = 0; s < NumMemSlots; s++) begin : g_load_req
    assign ex2_issue[s] = need_read_q[s] || (drain_wait_q[s] && !still_overlaps[s]);
    assign load_req[s] = hold_q ? ex2_issue[s] && !ex2_q[s].dram : ex1_dtcm_load[s];
    assign load_addr[s] = hold_q ? ex2_q[s].addr : ex1[s].addr;
    assign port_claimed[s] = hold_q ? ex2_issue[s] : (op_i[s].valid && !op_i[s].store);
  end

  // DRAIN
  // Entry 1 may pass entry 0 only when both are DTCM stores in different
  // banks, or when one of them goes to DRAM, so stores to one address stay in
  // order and a register write never passes an older store.
  //
  // The choice uses registered state only. Beside EX1 a drain takes a port
  // that no load claims, and port 0 only while port 1 has no load either,
  // because port 0 wins a shared bank and would refuse the load. A held EX2
  // asks again from registered addresses, so its banks are compared directly.
  logic  [NumMemSlots-1:0] drain_req;
  logic  [NumMemSlots-1:0] drain_port_free;
  logic  [NumMemSlots-1:0] head_bank_free;
  bank_t [NumMemSlots-1:0] head_bank;
  logic  [NumMemSlots-1:0] drain_port_of_head;  // port index used by each head
  logic                    creg_drain;
  logic                    creg_probe;
  logic                    dc_store_head;  // entry drained to the D-cache

  function automatic logic bank_free(input bank_t bank, input logic [NumMemSlots-1:0] claimed,
                                     input addr_t [NumMemSlots-1:0] addrs);
    logic free;
    free = 1'b1;
    for (int s = 0; s < NumMemSlots; s++) begin
      if (claimed[s] && addrs[s][LaneWidth+:BankWidth] == bank) begin
        free = 1'b0;
      end
    end
    return free;
  endfunction

  for (genvar h = 0; h < NumMemSlots; h++) begin : g_head_bank
    assign head_bank[h] = head_row[h][BankWidth-1:0];
    assign head_bank_free[h] = !hold_q || bank_free(head_bank[h], port_claimed, load_addr);
  end

  always_comb begin
    if (hold_q) begin
      drain_port_free = ~port_claimed;
    end else begin
      drain_port_free[1] = !port_claimed[1];
      drain_port_free[0] = !port_claimed[0] && !port_claimed[1];
    end
  end

  always_comb begin
    drain_req = '0;
    drain_port_of_head = '0;
    creg_drain = 1'b0;

    if (head_valid[0] && head_creg[0]) begin
      creg_drain = !creg_probe;
    end else begin
      if (head_valid[0] && !head_dram[0] && head_bank_free[0]) begin
        for (int p = NumMemSlots - 1; p >= 0; p--) begin
          if (drain_port_free[p]) begin
            drain_req[0] = 1'b1;
            drain_port_of_head[0] = p[0];
          end
        end
      end
      if (head_valid[1] && !head_creg[1] && !head_dram[1] && head_valid[0] &&
          (head_dram[0] || head_bank[1] != head_bank[0]) && head_bank_free[1]) begin
        for (int p = NumMemSlots - 1; p >= 0; p--) begin
          if (drain_port_free[p] && !(drain_req[0] && drain_port_of_head[0] == p[0])) begin
            drain_req[1] = 1'b1;
            drain_port_of_head[1] = p[0];
          end
        end
      end
    end
  end

  // DTCM REQUESTS
  // The port fields follow the early claim, so only the valid bit waits for
  // the address classification. The EX1 offset comes out of the address add
  // and is muxed in last, after the held and drain choices.
  dtcm_req_t [NumMemSlots-1:0] early_req;
  logic      [NumMemSlots-1:0] ex1_offset_sel;

  always_comb begin
    for (int p = 0; p < NumMemSlots; p++) begin
      early_req[p] = '0;
      if (port_claimed[p]) begin
        early_req[p].valid = load_req[p];
        early_req[p].we = 1'b0;
        early_req[p].offset = ex2_q[p].addr[DtcmOffsetWidth-1:0];
        early_req[p].be = hold_q ? ex2_q[p].mask : ex1[p].mask;
      end else begin
        for (int h = 0; h < NumMemSlots; h++) begin
          if (drain_req[h] && drain_port_of_head[h] == p[0]) begin
            early_req[p].valid = 1'b1;
            early_req[p].we = 1'b1;
            early_req[p].offset = {head_row[h][DtcmOffsetWidth-LaneWidth-1:0], LaneWidth'(0)};
            early_req[p].wdata = head_data[h];
            early_req[p].be = head_mask[h];
          end
        end
      end
    end
  end

  for (genvar p = 0; p < NumMemSlots; p++) begin : g_dtcm_req
    assign ex1_offset_sel[p] = !hold_q && port_claimed[p];

    always_comb begin
      dtcm_req_o[p] = early_req[p];
      if (ex1_offset_sel[p]) begin
        dtcm_req_o[p].offset = ex1[p].addr[DtcmOffsetWidth-1:0];
      end
    end
  end

  always_comb begin
    head_done = '0;
    if (creg_drain) begin
      head_done[0] = 1'b1;
    end
    for (int h = 0; h < NumMemSlots; h++) begin
      if (drain_req[h] && dtcm_rsp_i[drain_port_of_head[h]].gnt) begin
        head_done[h] = 1'b1;
      end
    end
    if (dc_store_gnt_i) begin
      head_done[dc_store_head] = 1'b1;
    end
  end

  // D-CACHE STORE DRAIN
  // The oldest entry, or entry 1 behind a DTCM store. Stores to DRAM and
  // DTCM never share an address, and a DRAM store never passes a register
  // write.
  always_comb begin
    dc_store_head  = !(head_valid[0] && head_dram[0]);
    dc_store_req_o = '0;
    if (head_valid[0] && head_dram[0]) begin
      dc_store_req_o.valid = 1'b1;
    end else if (head_valid[1] && head_dram[1] && !head_creg[0]) begin
      dc_store_req_o.valid = 1'b1;
    end
    dc_store_req_o.addr = {head_row[dc_store_head], LaneWidth'(0)};
    dc_store_req_o.wdata = head_data[dc_store_head];
    dc_store_req_o.be = head_mask[dc_store_head];
  end

  // REGISTER ACCESS
  // A register load or store probe runs in a held EX2 cycle once no TCM or
  // register store is left in the buffer. Older DRAM stores may still wait
  // for an MSHR, and a register access never waits for DRAM. The probe finds
  // a reserved offset before the store commits.
  logic                   creg_slot;
  logic [NumMemSlots-1:0] creg_grant;

  always_comb begin
    creg_grant = '0;
    creg_probe = 1'b0;
    creg_slot  = 1'b0;
    if (hold_q && sb_count == sb_dram_count) begin
      for (int s = NumMemSlots - 1; s >= 0; s--) begin
        if (creg_wait_q[s]) begin
          creg_slot  = s[0];
          creg_probe = 1'b1;
        end
      end
      creg_grant[creg_slot] = creg_probe;
    end
  end

  always_comb begin
    creg_req_o = '0;
    if (creg_probe) begin
      creg_req_o.valid = 1'b1;
      creg_req_o.we = 1'b0;
      creg_req_o.offset = {ex2_q[creg_slot].addr[15:2], 2'b00};
    end else if (creg_drain) begin
      creg_req_o.valid = 1'b1;
      creg_req_o.we = 1'b1;
      creg_req_o.offset = {head_row[0][12:0], head_mask[0][4], 2'b00};
      creg_req_o.wdata = head_mask[0][4] ? head_data[0][XlenWidth+:XlenWidth] :
          head_data[0][0+:XlenWidth];
    end
  end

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
        ex2_q[s].fwd_data,
        ex2_q[s].fwd_mask
    );
    assign port_gnt[s] = hold_q ? (ex2_q[s].dram ? dc_load_rsp_i[s].gnt : dtcm_rsp_i[s].gnt) :
        (ex1[s].dram ? dc_load_rsp_i[s].gnt : dtcm_rsp_i[s].gnt);
    assign dc_miss[s] = read_q[s] && ex2_q[s].dram && !dc_load_rsp_i[s].hit &&
        !dc_load_rsp_i[s].err;
    assign dc_err[s] = read_q[s] && ex2_q[s].dram && dc_load_rsp_i[s].err;
  end

  // D-CACHE LOADS
  // A DRAM load asks in EX1 like a DTCM load, and a held EX2 asks again
  // while refused. Only a lookup whose data is used may allocate an MSHR.
  for (genvar s = 0; s < NumMemSlots; s++) begin : g_dc_load
    always_comb begin
      dc_load_req_o[s] = '0;
      dc_load_req_o[s].valid = hold_q ? ex2_issue[s] && ex2_q[s].dram : ex1_dram_load[s];
      dc_load_req_o[s].addr = {(hold_q ? ex2_q[s].row : ex1[s].row), LaneWidth'(0)};
      dc_load_req_o[s].be = hold_q ? ex2_q[s].mask : ex1[s].mask;
    end
    assign dc_load_use_o[s] = read_q[s] && ex2_q[s].dram;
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
        ex2_d[s].fwd_mask = '0;
        ex2_d[s].replay = op_i[s].valid && op_i[s].store && ex1[s].dram &&
            ex1[s].cause == CauseNone && !dram_room_ex1;
        data_d[s] = ex1_fwd_data[s];
        read_d[s] = 1'b0;
        need_read_d[s] = 1'b0;
        drain_wait_d[s] = 1'b0;
        dram_err_d[s] = 1'b0;
        creg_wait_d[s] = op_i[s].valid && ex1[s].creg && ex1[s].cause == CauseNone;
        if (ex1_load[s]) begin
          if (ex1_partial[s]) begin
            drain_wait_d[s] = 1'b1;
          end else if (!ex1_full[s]) begin
            ex2_d[s].fwd_mask = ex1_cover[s];
            ex2_d[s].fwd_data = ex1_fwd_data[s];
            read_d[s] = port_gnt[s];
            need_read_d[s] = !port_gnt[s];
          end
        end
      end
      hold_d = (|need_read_d) || (|drain_wait_d) || (|creg_wait_d) || !room_ex1;
    end else begin
      // Held EX2: collect data, wait for drains, replay reads, probe registers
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

  always_ff @(posedge clk_i) begin
    data_q <= data_d;
  end

  assign ex2_hold_o = hold_q;

  // REPLAY WAIT
  logic store_wait_q;
  logic store_replayed;

  assign store_replayed = replay_i && ex2_store_replay;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      store_wait_q <= 1'b0;
    end else if (dc_store_gnt_i || (flush_i && !replay_i)) begin
      store_wait_q <= 1'b0;
    end else if (store_replayed) begin
      store_wait_q <= 1'b1;
    end
  end

  assign replay_wait_o = dc_replay_wait_i || store_wait_q;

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
      end else if (ex2_q[s].mpu_fault) begin
        res_o[s].cause = ex2_q[s].store ? CauseStoreMpu : CauseLoadMpu;
      end else if (dram_err_q[s] || dc_err[s]) begin
        res_o[s].cause = CauseLoadBus;
      end else begin
        res_o[s].cause = CauseNone;
      end
      res_o[s].replay = ex2_q[s].valid && (ex2_q[s].replay || dc_miss[s]) &&
          !(dram_err_q[s] || dc_err[s]) && ex2_q[s].cause == CauseNone && !ex2_q[s].mpu_fault;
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

  for (genvar s = 0; s < NumMemSlots; s++) begin : g_window_checks
    operand_window_matches_sum :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        ex1_in_dtcm[s] == (ex1[s].addr[AddrWidth-1:DtcmOffsetWidth] ==
        DtcmBase[AddrWidth-1:DtcmOffsetWidth]));

    window_decode_matches :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        ex1_dtcm_load[s] == (op_i[s].valid && !op_i[s].store && ex1[s].dtcm &&
        ex1[s].cause == CauseNone) && ex1_dram_load[s] == (op_i[s].valid && !op_i[s].store &&
        ex1[s].dram && ex1[s].cause == CauseNone));
  end

  dram_entries_bounded :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(sb_dram_count) <= DramEntries);

  creg_one_user :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(creg_probe && creg_drain));

  drain_ports_distinct :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (&drain_req) |-> drain_port_of_head[0] != drain_port_of_head[1]);
`endif

endmodule
