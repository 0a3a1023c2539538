// I-cache control registers and the choice between the two invalidate requesters.
module mz_icache_regs
  import mz_pkg::*;
#(
    parameter int unsigned NumWays = 4,
    parameter type creg_req_t = mz_creg_req_t,
    parameter type creg_rsp_t = mz_creg_rsp_t
) (
    input  logic                          clk_i,
    // Assertions also read the reset in their disable condition
    /* verilator lint_off SYNCASYNCNET */
    input  logic                          rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  creg_req_t                     creg_req_i,
    output creg_rsp_t                     creg_rsp_o,
    output logic            [NumWays-1:0] lock_o,
    input  mz_cache_range_t               seq_inval_i,
    output logic                          seq_inval_done_o,
    output mz_cache_range_t               walk_req_o,
    input  logic                          walk_accept_i,
    input  logic                          walk_done_i,
    output logic                          refetch_req_o,
    input  logic                          refetch_done_i
);

  localparam int unsigned OffsetWidth = 12;

  logic  [    NumWays-1:0] lock_q;
  addr_t                   inv_addr_q;
  addr_t                   inv_len_q;
  logic                    core_pending_q;
  logic                    core_active_q;
  logic                    seq_active_q;
  logic                    refetch_q;  // walk done, commit-stage refetch owed

  // DECODE
  logic  [OffsetWidth-1:0] offset;
  logic                    known;
  logic                    write;
  logic                    start;

  assign offset = {creg_req_i.offset[OffsetWidth-1:2], 2'b00};
  assign known = offset inside {RegIcLock[OffsetWidth-1:0], RegIcInvAddr[OffsetWidth-1:0],
                                RegIcInvLen[OffsetWidth-1:0], RegIcInvCtrl[OffsetWidth-1:0]};
  assign write = creg_req_i.valid && creg_req_i.we && known;
  assign start = write && (offset == RegIcInvCtrl[OffsetWidth-1:0]) && creg_req_i.wdata[0] &&
      !core_pending_q && !core_active_q && (inv_len_q != '0);

  // CORE RANGE
  // The last byte saturates at the top of the map.
  logic  [AddrWidth:0] core_end;
  addr_t               core_limit;

  assign core_end   = {1'b0, inv_addr_q} + {1'b0, inv_len_q} - 1'b1;
  assign core_limit = core_end[AddrWidth] ? '1 : core_end[AddrWidth-1:0];

  // REQUEST CHOICE
  // An owner keeps the walker until its refetch is done.
  logic owned;
  logic seq_waiting;
  logic walk_req_seq;

  assign owned = seq_active_q || core_active_q;
  assign seq_waiting = seq_inval_i.valid && !owned;

  always_comb begin
    walk_req_o   = '0;
    walk_req_seq = 1'b0;
    if (seq_waiting) begin
      walk_req_o   = seq_inval_i;
      walk_req_seq = 1'b1;
    end else if (core_pending_q && !owned) begin
      walk_req_o.valid = 1'b1;
      walk_req_o.base  = inv_addr_q;
      walk_req_o.limit = core_limit;
    end
  end

  assign seq_inval_done_o = refetch_done_i && seq_active_q;

  // REFETCH
  // Bundles that decode took before the walk ended can hold words of the
  // cleared lines. The invalidate ends only after the commit stage has
  // redirected fetch at a bundle boundary, so none of them retires after BUSY
  // falls or OVL_COMMIT ends.
  assign refetch_req_o = refetch_q;

  // REGISTERS
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lock_q <= '0;
      inv_addr_q <= '0;
      inv_len_q <= '0;
      core_pending_q <= 1'b0;
      core_active_q <= 1'b0;
      seq_active_q <= 1'b0;
      refetch_q <= 1'b0;
    end else begin
      if (write && offset == RegIcLock[OffsetWidth-1:0]) begin
        lock_q <= creg_req_i.wdata[NumWays-1:0];
      end
      if (write && offset == RegIcInvAddr[OffsetWidth-1:0]) begin
        inv_addr_q <= creg_req_i.wdata;
      end
      if (write && offset == RegIcInvLen[OffsetWidth-1:0]) begin
        inv_len_q <= creg_req_i.wdata;
      end

      if (start) begin
        core_pending_q <= 1'b1;
      end else if (walk_accept_i && !walk_req_seq) begin
        core_pending_q <= 1'b0;
      end

      if (walk_accept_i && !walk_req_seq) begin
        core_active_q <= 1'b1;
      end else if (refetch_done_i && core_active_q) begin
        core_active_q <= 1'b0;
      end

      if (walk_accept_i && walk_req_seq) begin
        seq_active_q <= 1'b1;
      end else if (refetch_done_i && seq_active_q) begin
        seq_active_q <= 1'b0;
      end

      if (walk_done_i) begin
        refetch_q <= 1'b1;
      end else if (refetch_done_i) begin
        refetch_q <= 1'b0;
      end
    end
  end

  assign lock_o = lock_q;

  // READ
  always_comb begin
    creg_rsp_o = '0;
    creg_rsp_o.err = creg_req_i.valid && !known;
    unique case (offset)
      RegIcLock[OffsetWidth-1:0]: creg_rsp_o.rdata = word_t'(lock_q);
      RegIcInvAddr[OffsetWidth-1:0]: creg_rsp_o.rdata = inv_addr_q;
      RegIcInvLen[OffsetWidth-1:0]: creg_rsp_o.rdata = inv_len_q;
      RegIcInvCtrl[OffsetWidth-1:0]: creg_rsp_o.rdata = word_t'(core_pending_q || core_active_q);
      default: creg_rsp_o.rdata = '0;
    endcase
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  one_walk_owner :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(core_active_q && seq_active_q));

  accept_needs_request :
  assert property (@(posedge clk_i) disable iff (!rst_ni) walk_accept_i |-> walk_req_o.valid);

  seq_range_ordered :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      seq_inval_i.valid |-> seq_inval_i.base <= seq_inval_i.limit);

  seq_holds_until_done :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      seq_active_q && !seq_inval_done_o |-> seq_inval_i.valid);

  refetch_after_walk :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      refetch_q |-> (seq_active_q || core_active_q) && !walk_accept_i);
`endif

endmodule
