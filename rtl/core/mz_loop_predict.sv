// Fetch-side copy of the two zero-overhead loops, which predicts their back edges in F1.
module mz_loop_predict #(
    // verilator lint_off UNUSEDPARAM
    // Every unit takes the configuration, although this one has no option.
    parameter mz_pkg::mz_cfg_t Cfg = mz_pkg::MzDefaultCfg,
    // verilator lint_on UNUSEDPARAM
    localparam int unsigned BlockWords = mz_pkg::BlockBytes / 4,
    localparam int unsigned PushWidth = $clog2(BlockWords + 1),
    localparam int unsigned WordAddrWidth = mz_pkg::AddrWidth - 2,
    localparam int unsigned NumLoops = 2,
    localparam int unsigned LoopCountWidth = 10,
    localparam int unsigned CheckpointWidth = NumLoops * (LoopCountWidth + 2)
) (
    input logic clk_i,
    // The assertions sample rst_ni in disable iff, which Verilator counts as a
    // synchronous use. No flop is built from it.
    // verilator lint_off SYNCASYNCNET
    input logic rst_ni,
    // verilator lint_on SYNCASYNCNET

    // F1 lookup
    input  logic [  WordAddrWidth-1:0] lookup_word_addr_i,
    input  logic [      PushWidth-1:0] lookup_span_i,       // words from the lookup address
    input  logic                       enable_i,
    input  logic                       btb_hit_i,
    input  logic [                1:0] btb_offset_i,        // from the lookup address
    input  logic                       advance_i,
    input  logic [       NumLoops-1:0] buffer_busy_i,       // F1 reads that loop's buffer
    output logic                       hit_o,
    output logic                       hit_loop_o,
    output logic [                1:0] hit_offset_o,        // from the lookup address
    output logic [  WordAddrWidth-1:0] target_o,
    output logic [CheckpointWidth-1:0] checkpoint_o,

    // F1 predecode of buffer words
    input  logic [NumLoops-1:0]                       early_i,       // F1 reads that buffer's words
    input  logic [NumLoops-1:0][BlockWords-1:0][31:0] early_word_i,  // each buffer at F1
    output logic [NumLoops-1:0]                       early_o,
    output logic [NumLoops-1:0]                       early_write_o,

    // State for the loop buffers
    output logic [NumLoops-1:0]                    valid_o,
    output logic [NumLoops-1:0][WordAddrWidth-1:0] start_o,
    output logic [NumLoops-1:0]                    short_o,       // at most eight body words
    output logic [NumLoops-1:0][              2:0] length_o,      // body words minus one
    output logic [NumLoops-1:0]                    setup_write_o,

    // F2 predecode
    input  logic                           land_i,
    input  logic [WordAddrWidth-1:0]       block_word_addr_i,  // entry word of the block
    input  logic [   BlockWords-1:0][31:0] word_i,             // from the entry word on
    input  logic [   BlockWords-1:0][31:0] data_i,             // the same before fault marking
    input  logic [   BlockWords-1:0]       fault_i,
    input  logic [    PushWidth-1:0]       count_i,
    input  logic                           marked_i,
    input  logic [              1:0]       mark_index_i,       // from the entry word
    input  logic                           mark_loop_i,        // the mark is a back edge
    input  logic                           mark_loop_n_i,
    input  logic [     NumLoops-1:0]       stale_i,            // looked up before a set-up
    input  logic [     NumLoops-1:0]       applied_i,          // set-up taken in F1
    output logic [     NumLoops-1:0]       stale_o,
    output logic                           retry_o,
    output logic                           self_mark_o,
    output logic [              1:0]       self_index_o,       // from the entry word
    output logic [WordAddrWidth-1:0]       self_target_o,
    output logic                           self_loop_o,

    // Repair
    input logic cancel_i,
    input logic [CheckpointWidth-1:0] checkpoint_i,
    input logic flush_i,
    input logic commit_redirect_i,
    input logic [WordAddrWidth-1:0] redirect_word_addr_i,
    input mz_pkg::mz_loop_restore_t restore_i,  // applied with flush_i
    input mz_pkg::mz_loop_reg_count_t reg_count_i
);

  localparam int unsigned BufferWords = 8;

  import mz_fetch_pkg::count_left;
  import mz_fetch_pkg::is_loop_setup;

  typedef logic [WordAddrWidth-1:0] word_addr_t;
  typedef logic [WordAddrWidth-3:0] block_addr_t;
  typedef logic [LoopCountWidth-1:0] count_t;

  // LOOP STATE
  typedef struct packed {
    logic valid;  // back edges still to come
    logic known;  // count came from an immediate
    count_t count;
    word_addr_t start;
    word_addr_t last;  // last body word, LEn - 4
    logic short_body;  // at most eight body words
    logic [2:0] length;  // body words minus one
  } loop_state_t;

  localparam loop_state_t ResetState = '{
      valid: 1'b0,
      known: 1'b0,
      count: '0,
      start: '0,
      last: '0,
      short_body: 1'b1,
      length: '0
  };

  logic [NumLoops-1:0] defined_q;  // start and last word were set up once
  loop_state_t [NumLoops-1:0] state_q;

  // LANDED SET-UP
  // A set-up is written into its own register and read through a bypass in
  // the next cycle, because the F2 predecode settles too late for the
  // next-state mux of the loop state. The state flops of that loop are then
  // don't care for one cycle.
  logic [NumLoops-1:0] landed_q;
  loop_state_t [NumLoops-1:0] landed_state_q;

  // CURRENT STATE
  loop_state_t [NumLoops-1:0] state;
  logic [NumLoops-1:0] loop_defined;
  logic [NumLoops-1:0] loop_valid;
  logic [NumLoops-1:0] loop_known;
  count_t [NumLoops-1:0] loop_count;
  word_addr_t [NumLoops-1:0] loop_start;
  word_addr_t [NumLoops-1:0] loop_last;
  logic [NumLoops-1:0] loop_short;
  logic [NumLoops-1:0][2:0] loop_length;

  always_comb begin
    for (int n = 0; n < NumLoops; n++) begin
      state[n] = landed_q[n] ? landed_state_q[n] : state_q[n];
      loop_defined[n] = landed_q[n] || defined_q[n];
      loop_valid[n] = state[n].valid;
      loop_known[n] = state[n].known;
      loop_count[n] = state[n].count;
      loop_start[n] = state[n].start;
      loop_last[n] = state[n].last;
      loop_short[n] = state[n].short_body;
      loop_length[n] = state[n].length;
    end
  end

  // F1 LOOKUP
  // The last word is compared by block, with the offset from the low bits,
  // to keep a subtraction out of the path from the lookup to the loop state.
  logic [NumLoops-1:0] in_block;
  block_addr_t lookup_block;
  block_addr_t lookup_next;
  logic [NumLoops-1:0] reached;
  logic [NumLoops-1:0][1:0] offset;
  logic [NumLoops-1:0] take;
  logic pick;
  logic [1:0] pick_offset;
  logic [1:0] limit;
  logic [NumLoops-1:0] passed;

  assign lookup_block = lookup_word_addr_i[WordAddrWidth-1:2];
  assign lookup_next  = lookup_block + block_addr_t'(1);

  always_comb begin
    for (int n = 0; n < NumLoops; n++) begin
      offset[n] = loop_last[n][1:0] - lookup_word_addr_i[1:0];
      reached[n] = ((loop_last[n][WordAddrWidth-1:2] == lookup_block)
          && (loop_last[n][1:0] >= lookup_word_addr_i[1:0]))
          || ((loop_last[n][WordAddrWidth-1:2] == lookup_next)
          && (loop_last[n][1:0] < lookup_word_addr_i[1:0]));
      in_block[n] = enable_i && loop_valid[n] && reached[n] && (PushWidth'(offset[n]) < lookup_span_i);
      take[n] = in_block[n] && (!loop_known[n] || (loop_count[n] != count_t'(1)));
    end
  end

  // Loop 0 wins a tie, because the inner loop is checked first
  assign pick = !take[0] || (take[1] && (offset[1] < offset[0]));
  assign pick_offset = offset[pick];
  assign hit_o = (|take) && (!btb_hit_i || (pick_offset < btb_offset_i));
  assign hit_loop_o = pick;
  assign hit_offset_o = pick_offset;
  assign target_o = loop_start[pick];

  always_comb begin
    if (hit_o) begin
      limit = pick_offset;
    end else if (btb_hit_i) begin
      limit = btb_offset_i;
    end else begin
      limit = 2'd3;
    end
  end

  // A loop whose last pass ends before the predicted word is left. Loop 0 is
  // also left at the word where loop 1 takes its back edge.
  always_comb begin
    for (int n = 0; n < NumLoops; n++) begin
      passed[n] = in_block[n] && !take[n] && ((offset[n] < limit)
          || (offset[n] == limit && !(hit_o || btb_hit_i))
          || (n == 0 && hit_o && pick && offset[0] == pick_offset));
    end
  end

  // F2 PREDECODE
  logic [NumLoops-1:0] found;  // before land_i
  logic [NumLoops-1:0][12:0] found_length;
  logic [NumLoops-1:0] new_valid;
  logic [NumLoops-1:0] new_known;
  count_t [NumLoops-1:0] new_count;
  count_t [NumLoops-1:0] new_count_less;
  word_addr_t [NumLoops-1:0] new_start;
  word_addr_t [NumLoops-1:0] new_last;
  logic [NumLoops-1:0] buffer_setup;
  logic [NumLoops-1:0] write_setup;
  logic [NumLoops-1:0] stale_candidate;
  logic self_loop;

  mz_loop_predecode #(
      .Cfg(Cfg)
  ) u_predecode (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .loop_valid_i     (loop_valid),
      .loop_known_i     (loop_known),
      .loop_count_i     (loop_count),
      .loop_start_i     (loop_start),
      .loop_last_i      (loop_last),
      .land_i           (land_i),
      .block_word_addr_i(block_word_addr_i),
      .word_i           (word_i),
      .data_i           (data_i),
      .fault_i          (fault_i),
      .count_i          (count_i),
      .marked_i         (marked_i),
      .mark_index_i     (mark_index_i),
      .mark_loop_i      (mark_loop_i),
      .stale_i          (stale_i),
      .applied_i        (applied_i),
      .found_o          (found),
      .found_length_o   (found_length),
      .new_valid_o      (new_valid),
      .new_known_o      (new_known),
      .new_count_o      (new_count),
      .new_count_less_o (new_count_less),
      .new_start_o      (new_start),
      .new_last_o       (new_last),
      .buffer_setup_o   (buffer_setup),
      .write_setup_o    (write_setup),
      .stale_candidate_o(stale_candidate),
      .self_mark_o      (self_mark_o),
      .self_index_o     (self_index_o),
      .self_target_o    (self_target_o),
      .self_loop_o      (self_loop)
  );

  // F1 PREDECODE
  // A set-up among the buffer words that F1 reads takes effect at the end of
  // this cycle, because those words are in flops. Loop n is looked for in the
  // other buffer only, because a group cannot set up the loop whose buffer it
  // is read from.
  logic [PushWidth-1:0] early_count;
  logic [NumLoops-1:0] early_found;
  logic [NumLoops-1:0][1:0] early_index;
  logic [NumLoops-1:0][31:0] early_setup_word;
  word_addr_t [BlockWords-1:0] early_start;
  word_addr_t [NumLoops-1:0][BlockWords-1:0] early_last;

  always_comb begin
    if (hit_o) begin
      early_count = PushWidth'(pick_offset) + PushWidth'(1);
    end else if (btb_hit_i) begin
      early_count = PushWidth'(btb_offset_i) + PushWidth'(1);
    end else begin
      early_count = lookup_span_i;
    end
  end

  always_comb begin
    for (int k = 0; k < BlockWords; k++) begin
      early_start[k] = lookup_word_addr_i + word_addr_t'(k) + word_addr_t'(1);
    end
    for (int n = 0; n < NumLoops; n++) begin
      early_found[n] = 1'b0;
      early_index[n] = '0;
      for (int k = 0; k < BlockWords; k++) begin
        logic [31:0] word;
        logic setup;

        word = early_word_i[1-n][k];
        setup = is_loop_setup(word) && (word[24] == n[0]);
        early_last[n][k] = lookup_word_addr_i + word_addr_t'(k) + word_addr_t'(word[12:0]);
        if (early_i[1-n] && (PushWidth'(k) < early_count) && setup) begin
          early_found[n] = 1'b1;
          early_index[n] = 2'(k);
        end
      end
      early_setup_word[n] = early_word_i[1-n][early_index[n]];
    end
  end

  // A set-up of the same loop landing in F2 wins, and F2 takes this one later
  logic [NumLoops-1:0] early_take;

  assign early_take = early_found & ~write_setup;
  assign early_o = early_take;
  assign early_write_o = early_take & {NumLoops{advance_i}};

  // The F1 block of this cycle goes on with the old state and is checked
  // again in F2, unless it reads the buffer that the set-up starts again.
  assign retry_o = self_mark_o || (land_i && (|(found & buffer_busy_i)));
  assign stale_o = write_setup | early_take;
  assign self_loop_o = self_loop;
  assign setup_write_o = buffer_setup;
  assign valid_o = loop_valid;
  assign start_o = loop_start;
  assign short_o = loop_short;
  assign length_o = loop_length;

  // The checkpoint of a block that F1 issues while a set-up lands already
  // holds the set-up, because the block follows it.
  always_comb begin
    for (int n = 0; n < NumLoops; n++) begin
      checkpoint_o[n*(LoopCountWidth+2)+:LoopCountWidth+2] = {
        loop_valid[n], loop_known[n], loop_count[n]
      };
      if (write_setup[n]) begin
        checkpoint_o[n*(LoopCountWidth+2)+:LoopCountWidth+2] = {
          new_valid[n], new_known[n], new_count[n]
        };
      end
    end
  end

  // The F1 lookup of this block saw the old state. A back edge of the other
  // loop that the self mark replaces is undone from the checkpoint.
  logic [NumLoops-1:0] undo;

  always_comb begin
    for (int n = 0; n < NumLoops; n++) begin
      undo[n] = self_mark_o && mark_loop_i && (mark_loop_n_i == n[0]) && (self_loop != n[0])
          && !write_setup[n];
    end
  end

  // REGISTER COUNT
  // A committed register count is set against the back edges predicted so
  // far. Both results, with and without this edge, come from registers to
  // keep the subtraction ahead of the next-state mux. A count that is not
  // taken waits until a commit redirect or a new set-up of the loop drops it.
  logic [NumLoops-1:0] pending_q;
  mz_pkg::word_t [NumLoops-1:0] pending_count_q;
  logic [NumLoops-1:0] applied_q;  // a register count was taken in the last cycle
  mz_pkg::word_t [NumLoops-1:0] applied_count_q;
  logic [NumLoops-1:0] reoffer;
  logic [NumLoops-1:0] offered;
  mz_pkg::word_t [NumLoops-1:0] offered_count;
  mz_pkg::mz_loop_count_t [NumLoops-1:0] left_keep;
  mz_pkg::mz_loop_count_t [NumLoops-1:0] left_step;
  logic [NumLoops-1:0] take_keep;
  logic [NumLoops-1:0] take_step;

  always_comb begin
    for (int n = 0; n < NumLoops; n++) begin
      offered[n] = (reg_count_i.valid && (reg_count_i.loop_n == n[0])) || pending_q[n];
      offered_count[n] = (reg_count_i.valid && (reg_count_i.loop_n == n[0])) ? reg_count_i.count
                                                                              : pending_count_q[n];
      left_keep[n] = count_left(loop_count[n], offered_count[n], 1'b0);
      left_step[n] = count_left(loop_count[n], offered_count[n], 1'b1);
      take_keep[n] = offered[n] && loop_valid[n] && !loop_known[n] && left_keep[n].known;
      take_step[n] = offered[n] && loop_valid[n] && !loop_known[n] && left_step[n].known;
    end
  end

  // The register count of the last cycle is offered again when F2 restores a
  // checkpoint taken before it. The offer waits a cycle to keep the late F2
  // checks off the count path, and the count is copied to the pending
  // register either way because no other count can be pending then.
  always_comb begin
    for (int n = 0; n < NumLoops; n++) begin
      reoffer[n] = applied_q[n] && !flush_i && (cancel_i || undo[n]);
    end
  end

  // BODY SIZE
  // Whether a body fits a buffer is kept beside its start and last word, to
  // keep a subtraction out of the buffer choice in F1. A set-up word gives
  // the body length directly, and it is never zero.
  word_addr_t [NumLoops-1:0] restore_body;  // last word minus start

  function automatic logic short_length(input logic [12:0] length);
    return length <= 13'(BufferWords);
  endfunction

  always_comb begin
    for (int n = 0; n < NumLoops; n++) begin
      restore_body[n] = restore_i.end_addr[n][mz_pkg::AddrWidth-1:2]
          - restore_i.start[n][mz_pkg::AddrWidth-1:2] - word_addr_t'(1);
    end
  end

  // STATE UPDATE
  // Each back edge counts down, and an unknown count therefore holds the
  // negated number of edges predicted since its set-up. A redirect that
  // carries no loop state makes all counts unknown. A commit redirect to the
  // end of a loop then means the loop was left, and one to its start that it
  // is running.
  logic [NumLoops-1:0] defined_d;
  loop_state_t [NumLoops-1:0] state_d;
  logic [NumLoops-1:0] undo_edge;  // undo without the set-up check
  logic [NumLoops-1:0] stale_step;
  logic [NumLoops-1:0] hit_step;
  logic [NumLoops-1:0] keeps;  // the count is left alone
  logic [NumLoops-1:0] steps;  // the count goes one edge down
  logic [NumLoops-1:0] sets_up;

  always_comb begin
    for (int n = 0; n < NumLoops; n++) begin
      undo_edge[n] = mark_loop_i && (mark_loop_n_i == n[0]) && (self_loop != n[0]);
      stale_step[n] = (self_loop == n[0]) && stale_candidate[n];
      hit_step[n] = advance_i && hit_o && (pick == n[0]);
      sets_up[n] = !flush_i && !cancel_i && (write_setup[n] || (advance_i && early_take[n]));
      steps[n] = !flush_i && !cancel_i && !sets_up[n]
          && ((self_mark_o && !undo[n] && stale_step[n]) || hit_step[n]);
      keeps[n] = !flush_i && !cancel_i && !sets_up[n] && !undo[n] && !steps[n];
    end
  end

  // Count, known and valid bits with and without a self mark. F1 does not
  // advance under a self mark, so the late mark selects at the end.
  typedef logic [LoopCountWidth+1:0] count_state_t;
  count_t [NumLoops-1:0] count_step;
  count_t [NumLoops-1:0] count_keep;
  count_state_t [NumLoops-1:0] marked;
  count_state_t [NumLoops-1:0] unmarked;

  always_comb begin
    for (int n = 0; n < NumLoops; n++) begin
      count_step[n] = take_step[n] ? left_step[n].count : loop_count[n] - count_t'(1);
      count_keep[n] = take_keep[n] ? left_keep[n].count : loop_count[n];

      if (undo_edge[n]) begin
        marked[n] = checkpoint_i[n*(LoopCountWidth+2)+:LoopCountWidth+2];
      end else if (stale_step[n]) begin
        marked[n] = {loop_valid[n], loop_known[n] || take_step[n], count_step[n]};
      end else begin
        marked[n] = {loop_valid[n], loop_known[n] || take_keep[n], count_keep[n]};
      end

      if (hit_step[n]) begin
        unmarked[n] = {loop_valid[n], loop_known[n] || take_step[n], count_step[n]};
      end else begin
        unmarked[n] = {
          loop_valid[n] && !(advance_i && passed[n]), loop_known[n] || take_keep[n], count_keep[n]
        };
      end
    end
  end

  // A cycle that sets a loop up writes the landed register of that loop, and
  // its state flops take whatever the other branches give.
  always_comb begin
    defined_d = loop_defined;
    state_d = state;
    if (flush_i && restore_i.counts) begin
      for (int n = 0; n < NumLoops; n++) begin
        state_d[n].valid = restore_i.count[n].valid;
        state_d[n].known = restore_i.count[n].known;
        state_d[n].count = restore_i.count[n].count;
        if (restore_i.regs) begin
          defined_d[n] = 1'b1;
          state_d[n].start = restore_i.start[n][mz_pkg::AddrWidth-1:2];
          state_d[n].last = restore_i.end_addr[n][mz_pkg::AddrWidth-1:2] - word_addr_t'(1);
          state_d[n].short_body = restore_body[n] < word_addr_t'(BufferWords);
          state_d[n].length = restore_body[n][2:0];
        end
      end
    end else if (flush_i) begin
      for (int n = 0; n < NumLoops; n++) begin
        state_d[n].known = 1'b0;
        if (commit_redirect_i && (redirect_word_addr_i == loop_last[n] + word_addr_t'(1))) begin
          state_d[n].valid = 1'b0;
        end else if (commit_redirect_i && loop_defined[n]
                     && (redirect_word_addr_i == loop_start[n])) begin
          state_d[n].valid = 1'b1;
        end
      end
    end else if (cancel_i) begin
      // The known bit is restored with the count, because a register count
      // taken since the checkpoint was set against the edges of that time.
      for (int n = 0; n < NumLoops; n++) begin
        {state_d[n].valid, state_d[n].known, state_d[n].count} =
            checkpoint_i[n*(LoopCountWidth+2)+:LoopCountWidth+2];
      end
    end else begin
      for (int n = 0; n < NumLoops; n++) begin
        {state_d[n].valid, state_d[n].known, state_d[n].count} =
            self_mark_o ? marked[n] : unmarked[n];
      end
    end
  end

  // The landed values come from F2 or from the F1 predecode. A landing set-up
  // that F1 did not take is either written or held back by a self mark, which
  // also stops F1, so the source is chosen without the self mark.
  logic [NumLoops-1:0] landed_d;
  logic [NumLoops-1:0] from_f2;
  loop_state_t [NumLoops-1:0] f2_setup;
  loop_state_t [NumLoops-1:0] early_setup;

  always_comb begin
    for (int n = 0; n < NumLoops; n++) begin
      landed_d[n] = sets_up[n];
      from_f2[n]  = land_i && found[n] && !applied_i[n];

      f2_setup[n].valid = new_valid[n];
      f2_setup[n].known = new_known[n];
      f2_setup[n].count = (self_mark_o && (self_loop == n[0])) ? new_count_less[n] : new_count[n];
      f2_setup[n].start = new_start[n];
      f2_setup[n].last = new_last[n];
      f2_setup[n].short_body = short_length(found_length[n]);
      f2_setup[n].length = 3'(found_length[n] - 13'd1);

      early_setup[n].valid = !(early_setup_word[n][23] && (early_setup_word[n][22:13] == '0));
      early_setup[n].known = early_setup_word[n][23];
      early_setup[n].count = early_setup_word[n][23] ? early_setup_word[n][22:13] : '0;
      early_setup[n].start = early_start[early_index[n]];
      early_setup[n].last = early_last[n][early_index[n]];
      early_setup[n].short_body = short_length(early_setup_word[n][12:0]);
      early_setup[n].length = 3'(early_setup_word[n][12:0] - 13'd1);
    end
  end

  // REGISTER COUNT OUTCOME
  logic [NumLoops-1:0] apply;
  logic [NumLoops-1:0] drop;

  always_comb begin
    for (int n = 0; n < NumLoops; n++) begin
      apply[n] = offered[n] && loop_valid[n] && !loop_known[n] && (keeps[n] || steps[n]);
      drop[n] = (flush_i && (restore_i.regs || !restore_i.counts)) || sets_up[n]
          || ((keeps[n] || steps[n]) && !(loop_valid[n] && !loop_known[n]));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      defined_q <= '0;
      state_q   <= {NumLoops{ResetState}};
      landed_q  <= '0;
      pending_q <= '0;
      applied_q <= '0;
    end else begin
      defined_q <= defined_d;
      state_q   <= state_d;
      landed_q  <= landed_d;
      pending_q <= (offered & ~apply & ~drop) | reoffer;
      applied_q <= apply;
    end
  end

  always_ff @(posedge clk_i) begin
    for (int n = 0; n < NumLoops; n++) begin
      landed_state_q[n] <= from_f2[n] ? f2_setup[n] : early_setup[n];
      if (reg_count_i.valid && (reg_count_i.loop_n == n[0])) begin
        pending_count_q[n] <= reg_count_i.count;
      end else if (applied_q[n]) begin
        pending_count_q[n] <= applied_count_q[n];
      end
      applied_count_q[n] <= offered_count[n];
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  hit_is_taken :
  assert property (@(posedge clk_i) disable iff (!rst_ni) hit_o |-> take[pick]);

  hit_before_btb :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      hit_o && btb_hit_i |-> pick_offset < btb_offset_i);

  inner_count_above_zero :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      loop_valid[0] && loop_known[0] |-> loop_count[0] != '0);

  outer_count_above_zero :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      loop_valid[1] && loop_known[1] |-> loop_count[1] != '0);

  advance_misses_setup :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      advance_i |-> !(|(buffer_setup & buffer_busy_i)));

  applied_not_pending :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (applied_q & pending_q) == '0);

  reoffer_not_pending :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (reoffer & pending_q) == '0);

  body_size_kept :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      loop_short == {loop_last[1] - loop_start[1] < word_addr_t'(BufferWords),
                  loop_last[0] - loop_start[0] < word_addr_t'(BufferWords)}
      && (!loop_short[0] || loop_length[0] == 3'(loop_last[0] - loop_start[0]))
      && (!loop_short[1] || loop_length[1] == 3'(loop_last[1] - loop_start[1])));
`endif

endmodule
