// EX1 address, target and cause of both memory slots.
module mz_lsu_ex1
  import mz_pkg::*;
  import mz_lsu_pkg::*;
#(
    parameter mz_cfg_t Cfg = MzDefaultCfg
) (
    input  logic                         clk_i,
    // Assertions also read the reset in their disable condition
    /* verilator lint_off SYNCASYNCNET */
    input  logic                         rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  mz_mem_op_t [NumMemSlots-1:0] op_i,
    input  logic                         user_i,
    input  logic       [NumMemSlots-1:0] use_ag_i,        // registered copy of op_i.use_ag
    input  word_t      [NumMemSlots-1:0] ag_base_i,
    input  word_t      [NumMemSlots-1:0] ag_offset_i,
    input  word_t      [NumMemSlots-1:0] ag_index_i,
    output slot_t      [NumMemSlots-1:0] ex1_o,
    output logic       [NumMemSlots-1:0] dtcm_load_o,
    output logic       [NumMemSlots-1:0] aligned_load_o,
    output logic       [NumMemSlots-1:0] load_o
);

  localparam int unsigned DtcmOffsetWidth = $clog2(Cfg.dtcm_bytes);

  // DTCM WINDOW ON THE OPERANDS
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

  // ADDRESS AND CLASSIFICATION
  // A misaligned access ranks above a bad target, which ranks above a
  // privilege fault. A register access that is not 32-bit counts as a bad
  // target. The MPU check follows in EX2 on the registered address.
  slot_t [NumMemSlots-1:0] ex1;
  logic  [NumMemSlots-1:0] ex1_in_dtcm;
  logic  [NumMemSlots-1:0] ex1_dtcm_load;
  logic  [NumMemSlots-1:0] ex1_dram_load;

  for (genvar s = 0; s < NumMemSlots; s++) begin : g_ex1
    word_t                      addr_base;
    word_t                      addr_offset;
    addr_t                      addr;
    mz_target_e                 target;
    logic                       misaligned;
    mask_t                      size_mask;
    logic       [LaneWidth-1:0] lane;

    assign addr_base = use_ag_i[s] ? ag_base_i[s] : op_i[s].base;
    assign addr_offset = use_ag_i[s] ? ag_offset_i[s] : op_i[s].offset;
    assign addr = addr_base + addr_offset;
    assign ex1_in_dtcm[s] = sum_in_dtcm(addr_base, addr_offset);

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
      ex1[s].index = ag_index_i[s];
      ex1[s].addr = addr;
      ex1[s].row = addr[AddrWidth-1:LaneWidth];
      ex1[s].mask = size_mask << lane;
      ex1[s].wdata = op_i[s].wdata << (8 * lane);
      ex1[s].dtcm = target == TgtDtcm;
      ex1[s].creg = target == TgtCreg;
      ex1[s].dram = target == TgtDram;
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

    // The load flags decode the two aligned windows without addr_target.
    // The DTCM window is tested on the operands, so the port valid never
    // waits for the sum. The D-cache valid takes bit 31 of the port address.
    assign aligned_load_o[s] = op_i[s].valid && !op_i[s].store && !misaligned;
    assign ex1_dtcm_load[s] = op_i[s].valid && !op_i[s].store && !misaligned && ex1_in_dtcm[s];
    assign ex1_dram_load[s] = op_i[s].valid && !op_i[s].store && !misaligned && addr[AddrWidth-1];
    assign load_o[s] = ex1_dtcm_load[s] || ex1_dram_load[s];
  end

  assign ex1_o = ex1;
  assign dtcm_load_o = ex1_dtcm_load;

  // ASSERTIONS
`ifndef SYNTHESIS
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
`endif

endmodule
