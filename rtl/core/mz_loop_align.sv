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
  import mz_fetch_pkg::merge_reg_count;

  localparam int unsigned LoopBit = 24;

  mz_loop_count_t [NumLoops-1:0] count_q;
  mz_loop_count_t [NumLoops-1:0] step;
  mz_loop_count_t [NumLoops-1:0] count_d;

  // BUNDLE STEP
  logic setup;
  logic setup_n;

  assign setup   = take_i && is_loop_setup(last_word_i);
  assign setup_n = last_word_i[LoopBit];

  // F1 counts a back edge when it looks the block up, before a set-up in
  // that block lands, so the edge is applied first. A mark that F1 placed
  // from an older state can follow a set-up to a count of one. It is a wrong
  // prediction that commit repairs, and the count is left alone.
  always_comb begin
    step = count_q;
    if (take_i && edge_i
        && !(count_q[edge_n_i].known && count_q[edge_n_i].count == FetchLoopCountWidth'(1))) begin
      step[edge_n_i].count = count_q[edge_n_i].count - FetchLoopCountWidth'(1);
    end
    if (setup) begin
      step[setup_n] = setup_count(last_word_i[23:13]);
    end
  end

  assign count_next_o = step;

  // RESTORE
  logic reg_count_use;
  mz_loop_count_t reg_count_merged;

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

  assign reg_count_use = reg_count_i.valid && !count_d[reg_count_i.loop_n].known
      && !(redirect_i && (restore_regs_i || !restore_counts_i));
  assign reg_count_merged = merge_reg_count(
      count_d[reg_count_i.loop_n].valid, count_d[reg_count_i.loop_n].count, reg_count_i.count
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q <= '0;
    end else begin
      count_q <= count_d;
      if (reg_count_use && reg_count_merged.known) begin
        count_q[reg_count_i.loop_n] <= reg_count_merged;
      end
    end
  end

  assign count_o = count_q;

  // ASSERTIONS
`ifndef SYNTHESIS
  known_count_above_zero :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      count_q[0].valid && count_q[0].known |-> count_q[0].count != '0);
`endif

endmodule
