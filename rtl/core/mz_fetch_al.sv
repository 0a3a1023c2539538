// Fetch stage AL, from the fetch queue to the bundle that decode takes.
module mz_fetch_al
  import mz_pkg::*;
  import mz_fetch_pkg::entry_t;
  import mz_fetch_pkg::word_addr_t;
#(
    parameter mz_cfg_t Cfg = MzDefaultCfg,
    localparam int unsigned QueueWords = Cfg.fetch_queue_words,
    localparam int unsigned BlockWords = mz_fetch_pkg::BlockWords,
    localparam int unsigned ReadWords = NumSlots,
    localparam int unsigned CountWidth = $clog2(QueueWords + 1),
    localparam int unsigned PushWidth = mz_fetch_pkg::PushWidth
) (
    input logic clk_i,
    // The assertions sample rst_ni in disable iff, which Verilator counts as a
    // synchronous use. No flop is built from it.
    // verilator lint_off SYNCASYNCNET
    input logic rst_ni,
    // verilator lint_on SYNCASYNCNET

    // verilator lint_off UNUSEDSIGNAL
    // Every redirect kind restores the same way here.
    input mz_redirect_t redirect_i,
    // verilator lint_on UNUSEDSIGNAL
    input logic         flush_i,

    // Queue write from F2
    input logic   [ PushWidth-1:0] push_count_i,
    input logic   [ PushWidth-1:0] write_count_i,
    input entry_t [BlockWords-1:0] push_entry_i,

    // Bundle to decode
    output mz_bundle_t                  bundle_o,
    input  logic                        bundle_ready_i,
    output logic       [           1:0] pop_count_o,
    output logic       [CountWidth-1:0] queue_count_o,
    output addr_t                       pc_o,
    output addr_t                       pc_next_o,

    // Return stack and loop copies
    output logic               align_push_o,
    output logic               align_pop_o,
    input  mz_loop_reg_count_t loop_count_i,
    output mz_loop_restore_t   loop_restore_o,

    // Region flush
    input  logic [RegionIdxWidth-1:0] flush_region_idx_i,
    output logic                      region_match_o       // a queued word lies in the region
);

  // QUEUE
  entry_t [ReadWords-1:0] queue_head;
  entry_t [QueueWords-1:0] queue_entry;
  logic [QueueWords-1:0] queue_valid;
  logic [1:0] align_length;
  logic [1:0] align_last;  // head word that ends the bundle
  mz_bundle_t align_bundle;
  mz_loop_count_t [1:0] align_loop;
  mz_loop_count_t [1:0] align_loop_next;
  addr_t pc_q;
  addr_t pc_d;

  assign pop_count_o = (bundle_o.valid && bundle_ready_i) ? align_length : 2'd0;

  mz_fetch_queue #(
      .Cfg    (Cfg),
      .entry_t(entry_t)
  ) u_queue (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .flush_i      (flush_i),
      .push_count_i (push_count_i),
      .write_count_i(write_count_i),
      .push_entry_i (push_entry_i),
      .pop_count_i  (pop_count_o),
      .count_o      (queue_count_o),
      .head_o       (queue_head),
      .entry_o      (queue_entry),
      .valid_o      (queue_valid)
  );

  // ALIGNER
  logic [ReadWords-1:0][XlenWidth-1:0] head_word;
  mz_cause_e [ReadWords-1:0] head_cause;
  logic [ReadWords-1:0] head_mark;
  word_addr_t [ReadWords-1:0] head_target;

  always_comb begin
    for (int unsigned index = 0; index < ReadWords; index++) begin
      head_word[index]   = queue_head[index].data;
      head_cause[index]  = queue_head[index].cause;
      head_mark[index]   = queue_head[index].mark;
      head_target[index] = queue_head[index].target;
    end
  end

  mz_fetch_align #(
      .Cfg(Cfg)
  ) u_align (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .word_i  (head_word),
      .cause_i (head_cause),
      .mark_i  (head_mark),
      .target_i(head_target),
      .count_i (queue_count_o),
      .pc_i    (pc_q),
      .bundle_o(align_bundle),
      .length_o(align_length)
  );

  // ALIGNER STACK COPY
  assign align_last   = (align_length == 2'd0) ? 2'd2 : align_length - 2'd1;

  assign align_push_o = pop_count_o != 2'd0 && bundle_o.pred_taken && queue_head[align_last].call;
  assign align_pop_o  = pop_count_o != 2'd0 && bundle_o.pred_taken && queue_head[align_last].ret;

  // ALIGNER LOOP COPY
  mz_loop_align #(
      .Cfg(Cfg)
  ) u_loop_align (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .take_i          (pop_count_o != 2'd0),
      .last_word_i     (queue_head[align_last].data),
      .edge_i          (align_bundle.pred_taken && queue_head[align_last].loop_edge),
      .edge_n_i        (queue_head[align_last].loop_n),
      .redirect_i      (redirect_i.valid),
      .restore_counts_i(redirect_i.loop.counts),
      .restore_regs_i  (redirect_i.loop.regs),
      .restore_count_i (redirect_i.loop.count),
      .reg_count_i     (loop_count_i),
      .count_o         (align_loop),
      .count_next_o    (align_loop_next)
  );

  always_comb begin
    bundle_o = align_bundle;
    bundle_o.loop = align_loop;
  end

  // A region restart or an invalidate goes on from the next bundle, where the
  // aligner copy is exact.
  always_comb begin
    loop_restore_o = redirect_i.loop;
    if (!redirect_i.valid) begin
      loop_restore_o = '0;
      loop_restore_o.counts = 1'b1;
      loop_restore_o.count = align_loop_next;
    end
  end

  // BUNDLE PC
  always_comb begin
    pc_d = pc_q;
    if (pop_count_o != 2'd0 && bundle_o.pred_taken) begin
      pc_d = bundle_o.pred_target;
    end else if (pop_count_o != 2'd0) begin
      pc_d = pc_q + {28'd0, pop_count_o, 2'b00};
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pc_q <= '0;
    end else if (redirect_i.valid) begin
      pc_q <= {redirect_i.pc[AddrWidth-1:2], 2'b00};
    end else begin
      pc_q <= pc_d;
    end
  end

  assign pc_o = pc_q;
  assign pc_next_o = pc_d;

  // REGION COMPARE
  always_comb begin
    region_match_o = 1'b0;
    for (int unsigned index = 0; index < QueueWords; index++) begin
      if (queue_valid[index] && queue_entry[index].region == flush_region_idx_i) begin
        region_match_o = 1'b1;
      end
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  logic queue_marked;

  always_comb begin
    queue_marked = 1'b0;
    for (int unsigned index = 0; index < QueueWords; index++) begin
      if (queue_valid[index] && queue_entry[index].mark) begin
        queue_marked = 1'b1;
      end
    end
  end

  predicted_pc_follows :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      pop_count_o != 2'd0 && bundle_o.pred_taken |-> pc_d == bundle_o.pred_target);

  bundle_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      bundle_o.valid && !bundle_ready_i && !flush_i |=> bundle_o.valid && $stable(
      align_bundle
  ));

  bundle_length :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      bundle_o.valid |-> bundle_o.len != 2'd0 && 32'(bundle_o.len) <= 32'(queue_count_o));
`endif

endmodule
