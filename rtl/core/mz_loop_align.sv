// Aligner copy of the loop counts, which goes out with each bundle for the EX1 restore.
module mz_loop_align
  import mz_pkg::*;
#(
    // verilator lint_off UNUSEDPARAM
    // Every unit takes the configuration, although this one has no option.
    parameter mz_cfg_t Cfg = MzDefaultCfg,
    // verilator lint_on UNUSEDPARAM
    localparam int unsigned NumLoops = 2
) (
    input logic clk_i,
    // The assertions sample rst_ni in disable iff, which Verilator counts as a
    // synchronous use. No flop is built from it.
    // verilator lint_off SYNCASYNCNET
    input logic rst_ni,
    // verilator lint_on SYNCASYNCNET

    // Bundle taken by decode
    input logic  take_i,
    input word_t last_word_i,
    input logic  edge_i,       // the last word is a predicted back edge
    input logic  edge_n_i,

    // Restore
    input logic                              redirect_i,
    input logic                              restore_counts_i,
    input logic                              restore_regs_i,
    input mz_loop_count_t     [NumLoops-1:0] restore_count_i,
    input mz_loop_reg_count_t                reg_count_i,

    output mz_loop_count_t [NumLoops-1:0] count_o,      // before the bundle at the head
    output mz_loop_count_t [NumLoops-1:0] count_next_o  // after this cycle's bundle
);

  import mz_fetch_pkg::is_loop_setup;
  import mz_fetch_pkg::setup_count;
  import mz_fetch_pkg::count_left;

  localparam int unsigned LoopBit = 24;

  mz_loop_count_t [NumLoops-1:0] count_q;
  mz_loop_count_t [NumLoops-1:0] step;
  mz_loop_count_t [NumLoops-1:0] count_d;

  // BUNDLE STEP
  // The edge is applied before a set-up, because F1 counts a back edge when
  // it looks the block up, before a set-up in that block lands. A mark that
  // F1 placed from an older state can follow a set-up to a count of one. It
  // is a wrong prediction that commit repairs, and the count is left alone.
  logic setup;
  logic setup_n;
  logic [NumLoops-1:0] steps;
  logic [NumLoops-1:0] sets_up;

  assign setup   = take_i && is_loop_setup(last_word_i);
  assign setup_n = last_word_i[LoopBit];

  always_comb begin
    step = count_q;
    for (int n = 0; n < NumLoops; n++) begin
      steps[n] = take_i && edge_i && (edge_n_i == n[0])
          && !(count_q[n].known && count_q[n].count == FetchLoopCountWidth'(1));
      sets_up[n] = setup && (setup_n == n[0]);
      if (steps[n]) begin
        step[n].count = count_q[n].count - FetchLoopCountWidth'(1);
      end
      if (sets_up[n]) begin
        step[n] = setup_count(last_word_i[23:13]);
      end
    end
  end

  assign count_next_o = step;

  // RESTORE
  always_comb begin
    count_d = step;
    if (redirect_i && restore_counts_i) begin
      count_d = restore_count_i;
    end else if (redirect_i) begin
      for (int n = 0; n < NumLoops; n++) begin
        count_d[n].known = 1'b0;
      end
    end
  end

  // REGISTER COUNT
  // As in the F1 copy, the count is set against the edges from registers,
  // but only in a cycle without a redirect or a set-up of that loop.
  logic [NumLoops-1:0] pending_q;
  word_t [NumLoops-1:0] pending_count_q;
  logic [NumLoops-1:0] offered;
  word_t [NumLoops-1:0] offered_count;
  mz_loop_count_t [NumLoops-1:0] left_keep;
  mz_loop_count_t [NumLoops-1:0] left_step;
  logic [NumLoops-1:0] simple;
  logic [NumLoops-1:0] apply;
  logic [NumLoops-1:0] drop;

  always_comb begin
    for (int n = 0; n < NumLoops; n++) begin
      offered[n] = (reg_count_i.valid && (reg_count_i.loop_n == n[0])) || pending_q[n];
      offered_count[n] = (reg_count_i.valid && (reg_count_i.loop_n == n[0])) ? reg_count_i.count
                                                                              : pending_count_q[n];
      left_keep[n] = count_left(count_q[n].count, offered_count[n], 1'b0);
      left_step[n] = count_left(count_q[n].count, offered_count[n], 1'b1);
      simple[n] = !redirect_i && !sets_up[n];
      apply[n] = offered[n] && simple[n] && count_q[n].valid && !count_q[n].known;
      drop[n] = (redirect_i && (restore_regs_i || !restore_counts_i)) || sets_up[n]
          || (simple[n] && !(count_q[n].valid && !count_q[n].known));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q   <= '0;
      pending_q <= '0;
    end else begin
      count_q <= count_d;
      for (int n = 0; n < NumLoops; n++) begin
        pending_q[n] <= offered[n] && !apply[n] && !drop[n];
        if (apply[n] && steps[n] && left_step[n].known) begin
          count_q[n] <= left_step[n];
        end else if (apply[n] && !steps[n] && left_keep[n].known) begin
          count_q[n] <= left_keep[n];
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int n = 0; n < NumLoops; n++) begin
      if (reg_count_i.valid && (reg_count_i.loop_n == n[0])) begin
        pending_count_q[n] <= reg_count_i.count;
      end
    end
  end

  assign count_o = count_q;

  // ASSERTIONS
`ifndef SYNTHESIS
  for (genvar n = 0; n < NumLoops; n++) begin : g_count_check
    known_count_above_zero :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        count_q[n].valid && count_q[n].known |-> count_q[n].count != '0);
  end
`endif

endmodule
