// Port choice of the load/store unit among loads, store-buffer drains and register accesses.
module mz_lsu_port
  import mz_pkg::*;
  import mz_lsu_pkg::*;
#(
    parameter mz_cfg_t Cfg = MzDefaultCfg,
    parameter type dtcm_req_t = mz_dtcm_req_t,
    parameter type creg_req_t = mz_creg_req_t,
    parameter type dc_load_req_t = mz_dc_load_req_t,
    parameter type dc_store_req_t = mz_dc_store_req_t,
    localparam int unsigned CountWidth = $clog2(Cfg.store_buffer_entries + 1)
) (
    input  logic                            clk_i,
    // Assertions also read the reset in their disable condition
    /* verilator lint_off SYNCASYNCNET */
    input  logic                            rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    // Pipeline state
    input  logic                            hold_i,
    input  mz_mem_op_t    [NumMemSlots-1:0] op_i,
    input  slot_t         [NumMemSlots-1:0] ex1_i,
    input  logic          [NumMemSlots-1:0] ex1_dtcm_load_i,
    input  logic          [NumMemSlots-1:0] ex1_aligned_load_i,
    input  slot_t         [NumMemSlots-1:0] ex2_i,
    input  logic          [NumMemSlots-1:0] ex2_issue_i,         // held EX2 read to ask again
    input  logic          [NumMemSlots-1:0] creg_wait_i,
    output logic          [NumMemSlots-1:0] creg_grant_o,
    // Store buffer
    input  logic          [ CountWidth-1:0] sb_count_i,
    input  logic          [ CountWidth-1:0] sb_dram_count_i,
    input  logic          [NumMemSlots-1:0] head_valid_i,
    input  logic          [NumMemSlots-1:0] head_creg_i,
    input  logic          [NumMemSlots-1:0] head_dram_i,
    input  row_t          [NumMemSlots-1:0] head_row_i,
    input  dword_t        [NumMemSlots-1:0] head_data_i,
    input  mask_t         [NumMemSlots-1:0] head_mask_i,
    output logic          [NumMemSlots-1:0] head_done_o,
    // DTCM
    output dtcm_req_t     [NumMemSlots-1:0] dtcm_req_o,
    input  logic          [NumMemSlots-1:0] dtcm_gnt_i,
    // Core-local registers
    output creg_req_t                       creg_req_o,
    // D-cache
    output dc_load_req_t  [NumMemSlots-1:0] dc_load_req_o,
    output dc_store_req_t                   dc_store_req_o,
    input  logic                            dc_store_gnt_i
);

  localparam int unsigned BankWidth = $clog2(Cfg.dtcm_banks);
  localparam int unsigned DtcmOffsetWidth = $clog2(Cfg.dtcm_bytes);

  typedef logic [BankWidth-1:0] bank_t;

  // PORT ADDRESS
  // The EX1 sum carries no MPU compares, so the ports share it
  addr_t [NumMemSlots-1:0] port_addr;

  for (genvar s = 0; s < NumMemSlots; s++) begin : g_port_addr
    assign port_addr[s] = hold_i ? ex2_i[s].addr : ex1_i[s].addr;
  end

  // PORT USE
  // Loads own their slot's port. Drains take the ports and banks loads leave.
  // A load waiting for a partial overlap claims nothing, so the stores it
  // waits for can drain.
  logic  [NumMemSlots-1:0] load_req;
  addr_t [NumMemSlots-1:0] load_addr;
  logic  [NumMemSlots-1:0] port_claimed;

  for (genvar s = 0; s < NumMemSlots; s++) begin : g_load_req
    assign load_req[s] = hold_i ? ex2_issue_i[s] && !ex2_i[s].dram : ex1_dtcm_load_i[s];
    assign load_addr[s] = ex2_i[s].addr;  // read only while held
    assign port_claimed[s] = hold_i ? ex2_issue_i[s] : (op_i[s].valid && !op_i[s].store);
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
    assign head_bank[h] = head_row_i[h][BankWidth-1:0];
    assign head_bank_free[h] = !hold_i || bank_free(head_bank[h], port_claimed, load_addr);
  end

  always_comb begin
    if (hold_i) begin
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

    if (head_valid_i[0] && head_creg_i[0]) begin
      creg_drain = !creg_probe;
    end else begin
      if (head_valid_i[0] && !head_dram_i[0] && head_bank_free[0]) begin
        for (int p = NumMemSlots - 1; p >= 0; p--) begin
          if (drain_port_free[p]) begin
            drain_req[0] = 1'b1;
            drain_port_of_head[0] = p[0];
          end
        end
      end
      if (head_valid_i[1] && !head_creg_i[1] && !head_dram_i[1] && head_valid_i[0] &&
          (head_dram_i[0] || head_bank[1] != head_bank[0]) && head_bank_free[1]) begin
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
  // the address classification. The load offset comes from the port address
  // and is muxed in last, after the drain choice.
  dtcm_req_t [NumMemSlots-1:0] early_req;

  always_comb begin
    for (int p = 0; p < NumMemSlots; p++) begin
      early_req[p] = '0;
      if (port_claimed[p]) begin
        early_req[p].valid = load_req[p];
        early_req[p].we = 1'b0;
        early_req[p].be = hold_i ? ex2_i[p].mask : ex1_i[p].mask;
      end else begin
        for (int h = 0; h < NumMemSlots; h++) begin
          if (drain_req[h] && drain_port_of_head[h] == p[0]) begin
            early_req[p].valid = 1'b1;
            early_req[p].we = 1'b1;
            early_req[p].offset = {head_row_i[h][DtcmOffsetWidth-LaneWidth-1:0], LaneWidth'(0)};
            early_req[p].wdata = head_data_i[h];
            early_req[p].be = head_mask_i[h];
          end
        end
      end
    end
  end

  for (genvar p = 0; p < NumMemSlots; p++) begin : g_dtcm_req
    always_comb begin
      dtcm_req_o[p] = early_req[p];
      if (port_claimed[p]) begin
        dtcm_req_o[p].offset = port_addr[p][DtcmOffsetWidth-1:0];
      end
    end
  end

  // HEAD REMOVAL
  always_comb begin
    head_done_o = '0;
    if (creg_drain) begin
      head_done_o[0] = 1'b1;
    end
    for (int h = 0; h < NumMemSlots; h++) begin
      if (drain_req[h] && dtcm_gnt_i[drain_port_of_head[h]]) begin
        head_done_o[h] = 1'b1;
      end
    end
    if (dc_store_gnt_i) begin
      head_done_o[dc_store_head] = 1'b1;
    end
  end

  // D-CACHE LOADS
  for (genvar s = 0; s < NumMemSlots; s++) begin : g_dc_load
    always_comb begin
      dc_load_req_o[s] = '0;
      dc_load_req_o[s].valid = hold_i ? ex2_issue_i[s] && ex2_i[s].dram :
          ex1_aligned_load_i[s] && port_addr[s][AddrWidth-1];
      dc_load_req_o[s].addr = {port_addr[s][AddrWidth-1:LaneWidth], LaneWidth'(0)};
      dc_load_req_o[s].be = hold_i ? ex2_i[s].mask : ex1_i[s].mask;
    end
  end

  // D-CACHE STORE DRAIN
  // Entry 1 may drain behind a DTCM store, because stores to DRAM and DTCM
  // never share an address. A DRAM store never passes a register write.
  always_comb begin
    dc_store_head  = !(head_valid_i[0] && head_dram_i[0]);
    dc_store_req_o = '0;
    if (head_valid_i[0] && head_dram_i[0]) begin
      dc_store_req_o.valid = 1'b1;
    end else if (head_valid_i[1] && head_dram_i[1] && !head_creg_i[0]) begin
      dc_store_req_o.valid = 1'b1;
    end
    dc_store_req_o.addr = {head_row_i[dc_store_head], LaneWidth'(0)};
    dc_store_req_o.wdata = head_data_i[dc_store_head];
    dc_store_req_o.be = head_mask_i[dc_store_head];
  end

  // REGISTER ACCESS
  // A register load or store probe runs in a held EX2 cycle once no TCM or
  // register store is left in the buffer. Older DRAM stores may still wait
  // for an MSHR, and a register access never waits for DRAM. The probe finds
  // a reserved offset before the store commits.
  logic creg_slot;

  always_comb begin
    creg_grant_o = '0;
    creg_probe = 1'b0;
    creg_slot = 1'b0;
    if (hold_i && sb_count_i == sb_dram_count_i) begin
      for (int s = NumMemSlots - 1; s >= 0; s--) begin
        if (creg_wait_i[s]) begin
          creg_slot  = s[0];
          creg_probe = 1'b1;
        end
      end
      creg_grant_o[creg_slot] = creg_probe;
    end
  end

  always_comb begin
    creg_req_o = '0;
    if (creg_probe) begin
      creg_req_o.valid = 1'b1;
      creg_req_o.we = 1'b0;
      creg_req_o.offset = {ex2_i[creg_slot].addr[15:2], 2'b00};
    end else if (creg_drain) begin
      creg_req_o.valid = 1'b1;
      creg_req_o.we = 1'b1;
      creg_req_o.offset = {head_row_i[0][12:0], head_mask_i[0][4], 2'b00};
      creg_req_o.wdata = head_mask_i[0][4] ? head_data_i[0][XlenWidth+:XlenWidth] :
          head_data_i[0][0+:XlenWidth];
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  creg_one_user :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(creg_probe && creg_drain));

  drain_ports_distinct :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (&drain_req) |-> drain_port_of_head[0] != drain_port_of_head[1]);
`endif

endmodule
