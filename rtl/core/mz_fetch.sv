// Instruction fetch with block requests, branch prediction and the F1 stage.
module mz_fetch #(
    parameter mz_pkg::mz_cfg_t Cfg = mz_pkg::MzDefaultCfg,
    parameter type fetch_req_t = mz_pkg::mz_fetch_req_t,
    parameter type fetch_rsp_t = mz_pkg::mz_fetch_rsp_t
) (
    input  logic                                                    clk_i,
    // The assertions sample rst_ni in disable iff, which Verilator counts as a
    // synchronous use. No flop is built from it.
    // verilator lint_off SYNCASYNCNET
    input  logic                                                    rst_ni,
    // verilator lint_on SYNCASYNCNET
    input  mz_pkg::mz_redirect_t                                    redirect_i,
    output fetch_req_t                                              itcm_req_o,
    input  fetch_rsp_t                                              itcm_rsp_i,
    output fetch_req_t                                              icache_req_o,
    input  fetch_rsp_t                                              icache_rsp_i,
    // verilator lint_off UNUSEDSIGNAL
    // The bundle address is not needed, because entries are found by the
    // last word.
    input  mz_pkg::mz_bp_update_t                                   bp_update_i,
    // verilator lint_on UNUSEDSIGNAL
    input  logic                                                    flush_region_i,
    input  logic                       [mz_pkg::RegionIdxWidth-1:0] flush_region_idx_i,
    input  mz_pkg::mz_fetch_inval_t                                 inval_i,
    input  mz_pkg::mz_loop_reg_count_t                              loop_count_i,
    output mz_pkg::mz_bundle_t                                      bundle_o,
    input  logic                                                    bundle_ready_i,

    // MPU active set and privilege for the execute check
    input  mz_pkg::mz_mpu_set_t mpu_region_i,
    input  logic                user_i,
    output logic                icache_mpu_fault_o  // I-cache request of the last cycle refused
);

  import mz_pkg::*;

  localparam int unsigned QueueWords = Cfg.fetch_queue_words;
  localparam int unsigned BlockWords = BlockBytes / 4;
  localparam int unsigned CountWidth = $clog2(QueueWords + 1);
  localparam int unsigned PushWidth = $clog2(BlockWords + 1);
  localparam int unsigned BlockIdxWidth = $clog2(BlockWords);
  localparam int unsigned CreditWidth = CountWidth + 2;
  localparam int unsigned StackPtrWidth = $clog2(Cfg.return_stack_entries);
  localparam int unsigned LoopCheckpointWidth = 24;

  typedef mz_fetch_pkg::word_addr_t word_addr_t;
  typedef mz_fetch_pkg::port_e port_e;
  typedef mz_fetch_pkg::entry_t entry_t;

  // F1 STATE
  logic f1_active_q;
  addr_t f1_addr_q;
  addr_t f1_addr_d;
  addr_t f1_block;
  mz_target_e f1_target;
  port_e f1_port;
  logic [PushWidth-1:0] f1_span;
  logic buffer_use;
  logic buffer_loop;
  logic [2:0] buffer_slot;
  logic [PushWidth-1:0] buffer_span;
  logic [CreditWidth-1:0] credit_words;
  logic f1_issue;
  logic f1_advance;
  logic f1_no_prediction_q;
  logic f1_pred;

  // PREDICTION STATE
  logic btb_hit;
  logic [1:0] btb_index;  // from the F1 address
  logic [1:0] btb_offset;
  word_addr_t btb_target;
  logic btb_call;
  logic btb_return;
  word_addr_t stack_top;
  logic [StackPtrWidth-1:0] stack_ptr;
  word_addr_t f1_pred_target;
  word_addr_t f1_return_addr;
  logic stack_push;
  logic stack_pop;
  logic align_push;
  logic align_pop;
  logic resolved_push;
  logic resolved_pop;
  logic loop_hit;
  logic loop_hit_n;
  logic [1:0] loop_offset;
  word_addr_t loop_target;
  logic [LoopCheckpointWidth-1:0] loop_checkpoint;
  logic [1:0] f1_pred_offset;
  logic f1_pred_call;
  logic f1_pred_return;

  // F2 STATE
  logic f2_valid_q;
  addr_t f2_addr_q;
  logic [RegionIdxWidth-1:0] f2_region_q;
  logic f2_land;
  logic [PushWidth-1:0] f2_count;
  logic f2_pred_q;
  logic f2_loop_q;
  logic f2_loop_n_q;
  logic [1:0] f2_stale_q;
  logic [1:0] loop_stale;
  logic [1:0] f2_applied_q;
  logic [1:0] loop_early;
  logic [1:0] loop_early_write;
  word_t [1:0][BlockWords-1:0] buffer_view_word;
  logic [1:0] buffer_held;
  logic buffer_clear;
  logic [PushWidth-1:0] f2_span_q;
  logic f2_buffer_loop_q;
  logic [2:0] f2_buffer_slot_q;
  word_t [BlockWords-1:0] buffer_word;
  logic buffer_ok;
  logic [1:0] loop_valid;
  word_addr_t [1:0] loop_start;
  logic [1:0][2:0] loop_length;
  logic [1:0] loop_setup_write;
  logic [BlockWords-1:0] f2_fault;
  logic [StackPtrWidth-1:0] f2_checkpoint_q;
  logic [LoopCheckpointWidth-1:0] f2_loop_checkpoint_q;
  logic [BlockIdxWidth-1:0] f2_mark_index;
  word_t [BlockWords-1:0] f2_word;
  logic f2_unpredict;
  logic f2_cancel;
  logic f2_retry;
  logic f2_self_mark;
  logic f2_self_loop;
  logic [1:0] f2_self_index;
  word_addr_t f2_self_target;

  // F2 BLOCK REGISTER
  logic hold_valid_q;
  logic [PushWidth-1:0] hold_count_q;
  logic [RegionIdxWidth-1:0] hold_region;
  logic hold_load;

  // QUEUE AND ALIGNER
  logic [CountWidth-1:0] queue_count;
  logic push_hold;
  logic [PushWidth-1:0] push_count;
  logic [PushWidth-1:0] write_count;
  entry_t [BlockWords-1:0] push_entry;
  logic [1:0] pop_count;
  mz_loop_restore_t loop_restore;
  addr_t pc_q;
  addr_t pc_d;
  logic region_match;
  logic restart;
  logic flush;

  // F1 REQUEST
  // F1 only issues when the block will find room in the queue or the block
  // register, counting the words of every block still in flight, so F2
  // never has to stall. A block holds the words from its entry point up to
  // the end of the block or its predicted branch.
  assign f1_block  = {f1_addr_q[AddrWidth-1:4], 4'b0000};
  assign f1_target = addr_target(f1_addr_q);

  always_comb begin
    if (buffer_use) begin
      f1_port = mz_fetch_pkg::PortBuffer;
    end else begin
      unique case (f1_target)
        TgtItcm: f1_port = mz_fetch_pkg::PortItcm;
        TgtDram: f1_port = mz_fetch_pkg::PortIcache;
        default: f1_port = mz_fetch_pkg::PortNone;
      endcase
    end
  end

  assign f1_span = buffer_use ? buffer_span : PushWidth'(BlockWords) - PushWidth'(f1_addr_q[3:2]);

  assign credit_words = CreditWidth'(queue_count)
                      + (hold_valid_q ? CreditWidth'(hold_count_q) : '0)
                      + (f2_valid_q ? CreditWidth'(f2_count) : '0);
  assign f1_issue = f1_active_q && (credit_words <= CreditWidth'(QueueWords));

  always_comb begin
    itcm_req_o = '0;
    itcm_req_o.valid = f1_issue && (f1_port == mz_fetch_pkg::PortItcm);
    itcm_req_o.addr = f1_block;

    icache_req_o = '0;
    icache_req_o.valid = f1_issue && (f1_port == mz_fetch_pkg::PortIcache);
    icache_req_o.addr = f1_block;
  end

  // BRANCH PREDICTION
  mz_btb #(
      .Cfg(Cfg)
  ) u_btb (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .lookup_word_addr_i(f1_addr_q[AddrWidth-1:2]),
      .lookup_span_i     (f1_span),
      .hit_o             (btb_hit),
      .hit_offset_o      (btb_offset),
      .target_o          (btb_target),
      .call_o            (btb_call),
      .return_o          (btb_return),
      .update_i          (bp_update_i),
      .clear_i           (flush_region_i),
      .clear_region_i    (flush_region_idx_i),
      .inval_i           (inval_i)
  );

  // LOOP BACK EDGES
  // A back edge is predicted like a BTB hit, and the earlier of the two wins.
  // The F1 block of a cycle in which a set-up lands in F2 is checked against
  // the new loop state in F2. It is looked up again only when it reads the
  // buffer that the set-up starts again.
  logic [1:0] loop_short;
  word_t [BlockWords-1:0] f2_data;  // F2 words before fault marking
  logic [1:0] buffer_early;  // F1 reads held words of that buffer

  assign buffer_early[1] = buffer_use && buffer_loop && buffer_held[1];
  assign buffer_early[0] = buffer_use && !buffer_loop && buffer_held[0];

  mz_loop_predict #(
      .Cfg(Cfg)
  ) u_loop_predict (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .lookup_word_addr_i  (f1_addr_q[AddrWidth-1:2]),
      .lookup_span_i       (f1_span),
      .enable_i            (!f1_no_prediction_q),
      .btb_hit_i           (btb_hit),
      .btb_offset_i        (btb_index),
      .advance_i           (f1_advance),
      .buffer_busy_i       ({buffer_use && buffer_loop, buffer_use && !buffer_loop}),
      .hit_o               (loop_hit),
      .hit_loop_o          (loop_hit_n),
      .hit_offset_o        (loop_offset),
      .target_o            (loop_target),
      .checkpoint_o        (loop_checkpoint),
      .early_i             (buffer_early),
      .early_word_i        (buffer_view_word),
      .early_o             (loop_early),
      .early_write_o       (loop_early_write),
      .valid_o             (loop_valid),
      .start_o             (loop_start),
      .short_o             (loop_short),
      .length_o            (loop_length),
      .setup_write_o       (loop_setup_write),
      .land_i              (f2_land),
      .block_word_addr_i   (f2_addr_q[AddrWidth-1:2]),
      .word_i              (f2_word),
      .data_i              (f2_data),
      .fault_i             (f2_fault),
      .count_i             (f2_count),
      .marked_i            (f2_pred_q),
      .mark_index_i        (f2_mark_index),
      .mark_loop_i         (f2_loop_q),
      .mark_loop_n_i       (f2_loop_n_q),
      .stale_i             (f2_stale_q),
      .applied_i           (f2_applied_q),
      .stale_o             (loop_stale),
      .retry_o             (f2_retry),
      .self_mark_o         (f2_self_mark),
      .self_index_o        (f2_self_index),
      .self_target_o       (f2_self_target),
      .self_loop_o         (f2_self_loop),
      .cancel_i            (f2_cancel),
      .checkpoint_i        (f2_loop_checkpoint_q),
      .flush_i             (flush),
      .commit_redirect_i   (redirect_i.valid && (redirect_i.kind == RedirCommit)),
      .redirect_word_addr_i(redirect_i.pc[AddrWidth-1:2]),
      .restore_i           (loop_restore),
      .reg_count_i         (loop_count_i)
  );

  // LOOP BUFFERS
  // A short body is served from its buffer as one group of up to four words,
  // which need not lie in one block.
  assign buffer_clear = flush_region_i || restart
      || (redirect_i.valid && (redirect_i.kind != RedirBranch));

  mz_loop_buffer #(
      .Cfg(Cfg)
  ) u_loop_buffer (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .loop_valid_i(loop_valid),
      .loop_start_i(loop_start),
      .loop_short_i(loop_short),
      .loop_length_i(loop_length),
      .clear_all_i(buffer_clear),
      .clear_i(loop_early_write),
      .setup_i(loop_setup_write & {2{!flush}}),
      .f1_word_addr_i(f1_addr_q[AddrWidth-1:2]),
      .f2_valid_i(f2_valid_q),
      .f2_word_addr_i(f2_addr_q[AddrWidth-1:2]),
      .f2_count_i(f2_count),
      .use_o(buffer_use),
      .use_loop_o(buffer_loop),
      .use_slot_o(buffer_slot),
      .use_span_o(buffer_span),
      .view_word_o(buffer_view_word),
      .view_held_o(buffer_held),
      .block_i(f2_applied_q & {2{f2_valid_q}}),
      .fill_i(f2_land && !flush),
      .fill_word_i(f2_word),
      .fill_fault_i(f2_fault),
      .read_loop_i(f2_buffer_loop_q),
      .read_slot_i(f2_buffer_slot_q),
      .read_span_i(f2_span_q),
      .read_word_o(buffer_word),
      .read_ok_o(buffer_ok)
  );

  // A prediction takes effect only with a request that goes on to F2. A block
  // fetched again after a failed prediction check is not predicted. Offsets
  // are block words, and a buffer group can reach into the next block, so the
  // mark index is taken modulo four.
  assign f1_advance = f1_issue && !flush && !f2_cancel && !f2_retry;
  assign f1_pred = (btb_hit || loop_hit) && !f1_no_prediction_q;
  assign f1_pred_target = loop_hit ? loop_target : btb_return ? stack_top : btb_target;
  assign f1_pred_offset = loop_hit ? loop_offset + f1_addr_q[3:2] : btb_offset;
  assign f1_pred_call = btb_call && btb_hit && !loop_hit;
  assign f1_pred_return = btb_return && btb_hit && !loop_hit;
  assign btb_index = btb_offset - f1_addr_q[3:2];
  assign f1_return_addr = f1_addr_q[AddrWidth-1:2] + word_addr_t'(btb_index) + word_addr_t'(1);
  assign stack_push = f1_issue && f1_pred && f1_pred_call;
  assign stack_pop = f1_issue && f1_pred && f1_pred_return;

  // Updates of a bundle squashed by an EX2 flush in the same cycle are left out.
  assign resolved_push = bp_update_i.valid && bp_update_i.taken && bp_update_i.is_call
      && !(redirect_i.valid && redirect_i.kind == RedirCommit);
  assign resolved_pop = bp_update_i.valid && bp_update_i.taken && bp_update_i.is_return
      && !(redirect_i.valid && redirect_i.kind == RedirCommit);

  mz_return_stack #(
      .Cfg(Cfg)
  ) u_return_stack (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .push_i              (stack_push),
      .pop_i               (stack_pop),
      .keep_i              (f1_advance),
      .push_value_i        (f1_return_addr),
      .top_o               (stack_top),
      .ptr_o               (stack_ptr),
      .align_push_i        (align_push),
      .align_pop_i         (align_pop),
      .resolved_push_i     (resolved_push),
      .resolved_pop_i      (resolved_pop),
      .resolved_value_i    (bp_update_i.last_word[AddrWidth-1:2] + word_addr_t'(1)),
      .restore_resolved_i  (redirect_i.valid),
      .restore_align_i     (restart),
      .restore_checkpoint_i(f2_cancel || (f2_self_mark && f2_pred_q)),
      .checkpoint_i        (f2_checkpoint_q)
  );

  // F1 NEXT ADDRESS
  // The F2 retry settles last, so it picks its address against all other
  // choices at the end.
  addr_t f1_addr_other;
  addr_t f1_addr_retry;
  logic  f1_take_retry;

  always_comb begin
    f1_addr_other = f1_addr_q;
    if (redirect_i.valid) begin
      f1_addr_other = {redirect_i.pc[AddrWidth-1:2], 2'b00};
    end else if (restart) begin
      f1_addr_other = pc_d;
    end else if (f2_cancel) begin
      f1_addr_other = f2_addr_q;
    end else if (f1_issue && f1_pred) begin
      f1_addr_other = {f1_pred_target, 2'b00};
    end else if (f1_issue && buffer_use) begin
      f1_addr_other = f1_addr_q + {26'd0, f1_span, 2'b00};
    end else if (f1_issue) begin
      f1_addr_other = f1_block + addr_t'(BlockBytes);
    end
  end

  assign f1_take_retry = f2_retry && !redirect_i.valid && !restart && !f2_cancel;
  assign f1_addr_retry = f2_self_mark ? {f2_self_target, 2'b00} : f1_addr_q;
  assign f1_addr_d = f1_take_retry ? f1_addr_retry : f1_addr_other;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      f1_active_q <= 1'b0;
      f1_addr_q <= '0;
      f1_no_prediction_q <= 1'b0;
    end else begin
      f1_active_q <= f1_active_q || redirect_i.valid;
      f1_addr_q   <= f1_addr_d;
      if (flush) begin
        f1_no_prediction_q <= 1'b0;
      end else if (f2_unpredict) begin
        f1_no_prediction_q <= 1'b1;
      end else if (f2_retry && f2_self_mark) begin
        f1_no_prediction_q <= 1'b0;
      end else if (f1_advance) begin
        f1_no_prediction_q <= 1'b0;
      end
    end
  end

  // MPU CHECK
  // The F1 address is a flop, and a 16-byte block never spans two MPU
  // granules, so one check covers the block and is registered into F2. The
  // I-cache compares its tags in that cycle and takes the registered result
  // to keep a refused miss from starting a fill.
  logic f1_mpu_allow;

  mz_mpu_check u_mpu_check (
      .region_i(mpu_region_i),
      .addr_i  (f1_addr_q),
      .user_i  (user_i),
      .access_i(MpuExec),
      .allow_o (f1_mpu_allow)
  );

  // F2 STAGE
  mz_fetch_f2 #(
      .Cfg        (Cfg),
      .fetch_rsp_t(fetch_rsp_t)
  ) u_f2 (
      .clk_i                (clk_i),
      .rst_ni               (rst_ni),
      .issue_i              (f1_issue),
      .advance_i            (f1_advance),
      .f1_addr_i            (f1_addr_q),
      .f1_port_i            (f1_port),
      .f1_pred_i            (f1_pred),
      .f1_mark_i            (f1_pred_offset),
      .f1_target_i          (f1_pred_target),
      .f1_call_i            (f1_pred_call),
      .f1_return_i          (f1_pred_return),
      .f1_loop_i            (loop_hit),
      .f1_loop_n_i          (loop_hit_n),
      .f1_span_i            (f1_span),
      .f1_stale_i           (loop_stale),
      .f1_applied_i         (loop_early),
      .f1_buffer_loop_i     (buffer_loop),
      .f1_buffer_slot_i     (buffer_slot),
      .f1_stack_checkpoint_i(stack_ptr),
      .f1_loop_checkpoint_i (loop_checkpoint),
      .f1_mpu_fault_i       (!f1_mpu_allow),
      .mpu_fault_o          (icache_mpu_fault_o),
      .valid_o              (f2_valid_q),
      .addr_o               (f2_addr_q),
      .region_o             (f2_region_q),
      .pred_o               (f2_pred_q),
      .loop_o               (f2_loop_q),
      .loop_n_o             (f2_loop_n_q),
      .stale_o              (f2_stale_q),
      .applied_o            (f2_applied_q),
      .buffer_loop_o        (f2_buffer_loop_q),
      .buffer_slot_o        (f2_buffer_slot_q),
      .span_o               (f2_span_q),
      .stack_checkpoint_o   (f2_checkpoint_q),
      .loop_checkpoint_o    (f2_loop_checkpoint_q),
      .itcm_rsp_i           (itcm_rsp_i),
      .icache_rsp_i         (icache_rsp_i),
      .buffer_word_i        (buffer_word),
      .buffer_ok_i          (buffer_ok),
      .word_o               (f2_word),
      .data_o               (f2_data),
      .fault_o              (f2_fault),
      .count_o              (f2_count),
      .mark_index_o         (f2_mark_index),
      .land_o               (f2_land),
      .cancel_o             (f2_cancel),
      .unpredict_o          (f2_unpredict),
      .self_mark_i          (f2_self_mark),
      .self_index_i         (f2_self_index),
      .self_target_i        (f2_self_target),
      .self_loop_i          (f2_self_loop),
      .flush_i              (flush),
      .queue_count_i        (queue_count),
      .pop_count_i          (pop_count),
      .hold_valid_o         (hold_valid_q),
      .hold_count_o         (hold_count_q),
      .hold_region_o        (hold_region),
      .hold_load_o          (hold_load),
      .push_hold_o          (push_hold),
      .push_count_o         (push_count),
      .write_count_o        (write_count),
      .push_entry_o         (push_entry)
  );

  // QUEUE AND ALIGNER
  logic queue_region_match;

  mz_fetch_al #(
      .Cfg(Cfg)
  ) u_al (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .redirect_i        (redirect_i),
      .flush_i           (flush),
      .push_count_i      (push_count),
      .write_count_i     (write_count),
      .push_entry_i      (push_entry),
      .bundle_o          (bundle_o),
      .bundle_ready_i    (bundle_ready_i),
      .pop_count_o       (pop_count),
      .queue_count_o     (queue_count),
      .pc_o              (pc_q),
      .pc_next_o         (pc_d),
      .align_push_o      (align_push),
      .align_pop_o       (align_pop),
      .loop_count_i      (loop_count_i),
      .loop_restore_o    (loop_restore),
      .flush_region_idx_i(flush_region_idx_i),
      .region_match_o    (queue_region_match)
  );

  // REGION FLUSH
  // Words of the named region that are held anywhere in fetch are dropped and
  // fetched again from the next bundle, so they see the new region state.
  always_comb begin
    region_match = queue_region_match;
    if (hold_valid_q && hold_region == flush_region_idx_i) begin
      region_match = 1'b1;
    end
    if (f2_valid_q && f2_region_q == flush_region_idx_i) begin
      region_match = 1'b1;
    end
  end

  assign restart = ((flush_region_i && region_match) || inval_i.valid) && !redirect_i.valid;
  assign flush   = redirect_i.valid || restart;

  // ASSERTIONS
`ifndef SYNTHESIS
  // Address of the next word to enter the queue along the predicted path, to
  // check that the queue holds exactly the words between the bundle PC and
  // that address while it holds no marked word.
  addr_t stream_addr_q;
  addr_t hold_addr_q;
  addr_t push_addr;
  logic push_last_mark;
  word_addr_t push_last_target;
  logic queue_marked;

  assign queue_marked = u_al.queue_marked;

  assign push_addr = push_hold ? hold_addr_q : f2_addr_q;
  assign push_last_mark = push_entry[push_count[BlockIdxWidth-1:0]-BlockIdxWidth'(1)].mark;
  assign push_last_target = push_entry[push_count[BlockIdxWidth-1:0]-BlockIdxWidth'(1)].target;

  logic push_early_mark;

  always_comb begin
    push_early_mark = 1'b0;
    for (int unsigned index = 0; index + 1 < BlockWords; index++) begin
      if (PushWidth'(index + 1) < push_count && push_entry[index].mark) begin
        push_early_mark = 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stream_addr_q <= '0;
      hold_addr_q   <= '0;
    end else begin
      if (redirect_i.valid) begin
        stream_addr_q <= {redirect_i.pc[AddrWidth-1:2], 2'b00};
      end else if (restart) begin
        stream_addr_q <= pc_d;
      end else if (push_count != '0 && push_last_mark) begin
        stream_addr_q <= {push_last_target, 2'b00};
      end else if (push_count != '0) begin
        stream_addr_q <= stream_addr_q + {27'd0, push_count, 2'b00};
      end
      if (hold_load) begin
        hold_addr_q <= f2_addr_q;
      end
    end
  end

  queue_matches_stream :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !queue_marked |-> pc_q + {26'd0, queue_count, 2'b00} == stream_addr_q);

  mark_ends_push :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !push_early_mark);

  stack_agrees_when_empty :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !f2_valid_q && !hold_valid_q && queue_count == '0
      |-> stack_ptr == u_return_stack.align_ptr_q);

  push_in_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      push_count != '0 && !flush |-> push_addr == stream_addr_q);

  issue_has_space :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      itcm_req_o.valid || icache_req_o.valid
      |-> 32'(queue_count) + (hold_valid_q ? 32'(hold_count_q) : 0)
          + (f2_valid_q ? 32'(f2_count) : 0) + BlockWords <= QueueWords + BlockWords);

  buffer_read_at_f2 :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      f2_valid_q && (u_f2.f2_port_q == mz_fetch_pkg::PortBuffer)
      |-> loop_start[f2_buffer_loop_q] + word_addr_t'(f2_buffer_slot_q) == f2_addr_q[AddrWidth-1:2]);

  one_port :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(itcm_req_o.valid && icache_req_o.valid));

  idle_until_redirect :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !f1_active_q |-> !itcm_req_o.valid && !icache_req_o.valid && !bundle_o.valid);

`endif

endmodule
