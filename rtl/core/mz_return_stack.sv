// Return stack with a speculative copy for F1 and a resolved copy trained from EX1.
module mz_return_stack #(
    parameter mz_pkg::mz_cfg_t Cfg = mz_pkg::MzDefaultCfg,
    localparam int unsigned Depth = Cfg.return_stack_entries,
    localparam int unsigned PtrWidth = $clog2(Depth),
    localparam int unsigned WordAddrWidth = mz_pkg::AddrWidth - 2
) (
    input  logic                     clk_i,
    // The assertions sample rst_ni in disable iff, which Verilator counts as a
    // synchronous use. No flop is built from it.
    // verilator lint_off SYNCASYNCNET
    input  logic                     rst_ni,
    // verilator lint_on SYNCASYNCNET
    // F1 prediction
    input  logic                     push_i,                // before the F2 checks
    input  logic                     pop_i,                 // before the F2 checks
    input  logic                     keep_i,                // F1 moves on, late in the cycle
    input  logic [WordAddrWidth-1:0] push_value_i,
    output logic [WordAddrWidth-1:0] top_o,
    output logic [     PtrWidth-1:0] ptr_o,
    // Bundles taken by decode
    input  logic                     align_push_i,
    input  logic                     align_pop_i,
    // Resolved control transfers
    input  logic                     resolved_push_i,
    input  logic                     resolved_pop_i,
    input  logic [WordAddrWidth-1:0] resolved_value_i,
    // Repair, highest priority first
    input  logic                     restore_resolved_i,
    input  logic                     restore_align_i,
    input  logic                     restore_checkpoint_i,
    input  logic [     PtrWidth-1:0] checkpoint_i
);

  typedef logic [Depth-1:0][WordAddrWidth-1:0] stack_t;

  stack_t stack_q;
  stack_t stack_d;
  logic [PtrWidth-1:0] ptr_q;
  logic [PtrWidth-1:0] ptr_d;
  stack_t resolved_stack_q;
  stack_t resolved_stack_d;
  logic [PtrWidth-1:0] resolved_ptr_q;
  logic [PtrWidth-1:0] resolved_ptr_d;
  logic [PtrWidth-1:0] align_ptr_q;
  logic [PtrWidth-1:0] align_ptr_d;

  // RESOLVED COPY
  always_comb begin
    resolved_stack_d = resolved_stack_q;
    resolved_ptr_d   = resolved_ptr_q;
    if (resolved_push_i) begin
      resolved_ptr_d = resolved_ptr_q + PtrWidth'(1);
      resolved_stack_d[resolved_ptr_d] = resolved_value_i;
    end else if (resolved_pop_i) begin
      resolved_ptr_d = resolved_ptr_q - PtrWidth'(1);
    end
  end

  // ALIGNER POINTER
  // This pointer follows the bundles that decode takes, so a region restart
  // can drop the updates of blocks still held in fetch.
  always_comb begin
    align_ptr_d = align_ptr_q;
    if (restore_resolved_i) begin
      align_ptr_d = resolved_ptr_d;
    end else if (align_push_i) begin
      align_ptr_d = align_ptr_q + PtrWidth'(1);
    end else if (align_pop_i) begin
      align_ptr_d = align_ptr_q - PtrWidth'(1);
    end
  end

  // SPECULATIVE COPY
  // The F2 checks arrive late and only reach registers here. The pointer
  // moves as if F1 went on and is corrected where it is read in the next
  // cycle. A push is written one cycle late, and the top is bypassed from it.
  logic restore_q;
  logic [PtrWidth-1:0] restore_ptr_q;
  logic undo_q;
  logic [PtrWidth-1:0] undo_ptr_q;
  logic write_q;
  logic [PtrWidth-1:0] write_ptr_q;
  logic [WordAddrWidth-1:0] write_value_q;
  logic [PtrWidth-1:0] ptr;
  logic write;
  logic repair;

  always_comb begin
    if (restore_q) begin
      ptr = restore_ptr_q;
    end else if (undo_q) begin
      ptr = undo_ptr_q;
    end else begin
      ptr = ptr_q;
    end
  end

  assign write  = write_q && !restore_q && !undo_q;
  assign repair = restore_resolved_i || restore_align_i;

  always_comb begin
    stack_d = stack_q;
    if (write) begin
      stack_d[write_ptr_q] = write_value_q;
    end
    ptr_d = ptr;
    if (restore_resolved_i) begin
      stack_d = resolved_stack_d;
      ptr_d   = resolved_ptr_d;
    end else if (restore_align_i) begin
      ptr_d = align_ptr_d;
    end else if (push_i) begin
      ptr_d = ptr + PtrWidth'(1);
    end else if (pop_i) begin
      ptr_d = ptr - PtrWidth'(1);
    end
  end

  // Entries are reset so that a return predicted on an empty stack fetches
  // from a defined address.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stack_q          <= '0;
      ptr_q            <= '0;
      resolved_stack_q <= '0;
      resolved_ptr_q   <= '0;
      align_ptr_q      <= '0;
      restore_q        <= 1'b0;
      restore_ptr_q    <= '0;
      undo_q           <= 1'b0;
      undo_ptr_q       <= '0;
      write_q          <= 1'b0;
      write_ptr_q      <= '0;
      write_value_q    <= '0;
    end else begin
      stack_q          <= stack_d;
      ptr_q            <= ptr_d;
      resolved_stack_q <= resolved_stack_d;
      resolved_ptr_q   <= resolved_ptr_d;
      align_ptr_q      <= align_ptr_d;
      restore_q        <= restore_checkpoint_i && !repair;
      restore_ptr_q    <= checkpoint_i;
      undo_q           <= (push_i || pop_i) && !keep_i && !repair;
      undo_ptr_q       <= ptr;
      write_q          <= push_i && !repair;
      write_ptr_q      <= ptr + PtrWidth'(1);
      write_value_q    <= push_value_i;
    end
  end

  assign top_o = (write && (write_ptr_q == ptr)) ? write_value_q : stack_q[ptr];
  assign ptr_o = ptr;

  // ASSERTIONS
`ifndef SYNTHESIS
  initial begin
    assert (Depth == 2 ** PtrWidth)
    else $fatal(1, "mz_return_stack: depth must be a power of two");
  end

  one_resolved_op :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(resolved_push_i && resolved_pop_i));

  one_predicted_op :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(push_i && pop_i));

  one_align_op :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(align_push_i && align_pop_i));

  resolved_step :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      resolved_ptr_d == resolved_ptr_q + PtrWidth'(resolved_push_i) - PtrWidth'(resolved_pop_i));

  speculative_step :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !restore_resolved_i && !restore_align_i
      |-> ptr_d == ptr + PtrWidth'(push_i) - PtrWidth'(pop_i));

  redirect_copies :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      restore_resolved_i |-> ptr_d == resolved_ptr_d && align_ptr_d == resolved_ptr_d
      && stack_d == resolved_stack_d);

  pushed_on_top :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      push_i && keep_i && !restore_resolved_i && !restore_align_i && !restore_checkpoint_i
      |=> top_o == $past(
      push_value_i
  ));

  kept_move_has_no_restore :
  assert property (@(posedge clk_i) disable iff (!rst_ni) keep_i |-> !restore_checkpoint_i);
`endif

endmodule
