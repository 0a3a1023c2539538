// Unit testbench of mz_fetch against the bundle table of the reference model.
module tb_fetch #(
    // 8 for the reduced layout. The model predicts no BTB hit, so its tables hold at any size.
    parameter int unsigned BtbEntries = mz_pkg::MzDefaultCfg.btb_entries
);

  import mz_pkg::*;

  localparam int unsigned WatchdogCycles = 200;
  localparam int unsigned EndMarginWords = 64;
  localparam mz_cfg_t Cfg = mz_layout_cfg(BtbEntries, MzDefaultCfg.dcache_bytes);
  // A netlist DUT (MZ_GLS) hides the internal events that the RTL run counts and checks
`ifdef MZ_GLS
  localparam bit Internal = 1'b0;
  localparam string DutKind = "netlist";
`else
  localparam bit Internal = 1'b1;
  localparam string DutKind = "RTL";
`endif

  typedef struct {
    int unsigned len;
    word_t       slot[NumSlots];
    bit          illegal;
    int unsigned cause;
    addr_t       faddr;
  } expect_t;

  // One bundle of the true path, from the predictor-free model
  typedef struct {
    addr_t       pc;
    int unsigned len;
    bit          taken;
    addr_t       target;
    bit          call;
    bit          ret;
    bit          control;
    int unsigned setup;        // LOOP set-up: 0 none, 1 immediate count, 2 register count
    int unsigned setup_n;
    addr_t       start[2];     // loop registers after the bundle
    addr_t       end_addr[2];
    int unsigned count[2];
  } step_t;

  // A bundle taken by decode, as it moves through DE, EX1 and EX2
  typedef struct {
    bit              valid;
    bit              true_path;
    int unsigned     index;
    mz_bundle_t      bundle;
    addr_t           next_pc;     // after the EX1 repair
    longint unsigned take_cycle;
  } stage_t;

  // DUT PORTS
  logic clk;
  logic rst_n;
  mz_redirect_t redirect;
  mz_fetch_req_t itcm_req;
  mz_fetch_rsp_t itcm_rsp;
  mz_fetch_req_t icache_req;
  mz_fetch_rsp_t icache_rsp;
  mz_bp_update_t bp_update;
  logic flush_region;
  logic [RegionIdxWidth-1:0] flush_region_idx;
  mz_fetch_inval_t inval;
  mz_bundle_t bundle;
  logic bundle_ready;
  mz_mpu_set_t mpu_open;
  logic icache_mpu_fault;
  mz_loop_reg_count_t loop_count;

  // One region over the whole map allows every fetch, so the MPU never
  // refuses here. Its rules are checked by the MPU unit test.
  always_comb begin
    mpu_open = '0;
    mpu_open[0] = '{enable: 1'b1, user: 3'b111, supervisor: 3'b111, base: '0, limit: '1};
  end

  // A netlist has no parameters, and Verilator then warns PINNOTFOUND.
  mz_fetch #(
      .Cfg(Cfg)
  ) u_dut (
      .clk_i             (clk),
      .rst_ni            (rst_n),
      .redirect_i        (redirect),
      .itcm_req_o        (itcm_req),
      .itcm_rsp_i        (itcm_rsp),
      .icache_req_o      (icache_req),
      .icache_rsp_i      (icache_rsp),
      .bp_update_i       (bp_update),
      .flush_region_i    (flush_region),
      .flush_region_idx_i(flush_region_idx),
      .inval_i           (inval),
      .loop_count_i      (loop_count),
      .bundle_o          (bundle),
      .bundle_ready_i    (bundle_ready),
      .mpu_region_i      (mpu_open),
      .user_i            (1'b0),
      .icache_mpu_fault_o(icache_mpu_fault)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // TEST IMAGE
  word_t memory[addr_t];
  bit bus_error[addr_t];
  expect_t expected[addr_t];
  addr_t window_start[$];
  addr_t window_end[$];
  bit region_live[NumRegions];

  task automatic load_image(input string dir);
    int fd;
    addr_t addr;
    word_t word;
    int unsigned flag;
    expect_t entry;
    int live_flag[NumRegions];

    fd = $fopen({dir, "/mem.txt"}, "r");
    if (fd == 0) $fatal(1, "cannot open %s/mem.txt", dir);
    while ($fscanf(
        fd, "%h %h %d", addr, word, flag
    ) == 3) begin
      memory[addr] = word;
      bus_error[addr] = flag != 0;
    end
    $fclose(fd);

    fd = $fopen({dir, "/exp.txt"}, "r");
    if (fd == 0) $fatal(1, "cannot open %s/exp.txt", dir);
    while ($fscanf(
        fd,
        "%h %d %h %h %h %d %d %h",
        addr,
        entry.len,
        entry.slot[0],
        entry.slot[1],
        entry.slot[2],
        entry.illegal,
        entry.cause,
        entry.faddr
    ) == 8) begin
      expected[addr] = entry;
    end
    $fclose(fd);

    fd = $fopen({dir, "/windows.txt"}, "r");
    if (fd == 0) $fatal(1, "cannot open %s/windows.txt", dir);
    while ($fscanf(
        fd, "%h %h", addr, word
    ) == 2) begin
      window_start.push_back(addr);
      window_end.push_back(word);
    end
    $fclose(fd);

    fd = $fopen({dir, "/live.txt"}, "r");
    if (fd == 0) $fatal(1, "cannot open %s/live.txt", dir);
    if ($fscanf(
            fd,
            "%d %d %d %d %d",
            live_flag[0],
            live_flag[1],
            live_flag[2],
            live_flag[3],
            live_flag[4]
        ) != 5) begin
      $fatal(1, "bad live.txt");
    end
    $fclose(fd);
    for (int index = 0; index < NumRegions; index++) region_live[index] = live_flag[index] != 0;

    if (expected.num() == 0 || window_start.size() == 0) $fatal(1, "empty test image");
  endtask

  step_t trace[$];
  bit return_held[$];  // the return's entry cannot have been overwritten
  int loop_of_branch[addr_t];
  int unsigned loop_size[$];
  int unsigned loop_offset[$];
  string loop_variant[$];

  task automatic load_trace(input string dir);
    int fd;
    step_t step;
    addr_t addr;
    int unsigned size;
    int unsigned offset;
    string variant;

    fd = $fopen({dir, "/trace.txt"}, "r");
    if (fd == 0) $fatal(1, "cannot open %s/trace.txt", dir);
    while ($fscanf(
        fd,
        "%h %d %d %h %d %d %d %d %d %h %h %d %h %h %d",
        step.pc,
        step.len,
        step.taken,
        step.target,
        step.call,
        step.ret,
        step.control,
        step.setup,
        step.setup_n,
        step.start[0],
        step.end_addr[0],
        step.count[0],
        step.start[1],
        step.end_addr[1],
        step.count[1]
    ) == 15) begin
      trace.push_back(step);
    end
    $fclose(fd);
    if (trace.size() < 16) $fatal(1, "trace too short");
    // A return finds its entry when the depth stayed below the call's depth
    // plus the stack size in between.
    begin
      int unsigned depth;
      int unsigned frame_depth[$];
      int unsigned frame_peak [$];
      depth = 0;
      foreach (trace[index]) begin
        return_held.push_back(1'b0);
        if (trace[index].ret && frame_depth.size() != 0) begin
          int unsigned peak;
          peak = frame_peak.pop_back();
          return_held[index] = peak < frame_depth.pop_back() + Cfg.return_stack_entries;
          if (frame_peak.size() != 0 && peak > frame_peak[$]) frame_peak[$] = peak;
          depth--;
        end
        if (trace[index].call) begin
          depth++;
          frame_depth.push_back(depth);
          frame_peak.push_back(depth);
        end
      end
    end

    if (mode == "loops") begin
      fd = $fopen({dir, "/loops.txt"}, "r");
      if (fd == 0) $fatal(1, "cannot open %s/loops.txt", dir);
      while ($fscanf(
          fd, "%h %d %d %s", addr, size, offset, variant
      ) == 4) begin
        loop_of_branch[addr] = loop_size.size();
        loop_size.push_back(size);
        loop_offset.push_back(offset);
        loop_variant.push_back(variant);
      end
      $fclose(fd);
      if (loop_size.size() == 0) $fatal(1, "no loops");
    end
  endtask

  // RANDOM SOURCE
  // A private xorshift keeps a seed giving the same run on every simulator.
  logic [63:0] random_state;

  function automatic int unsigned random_word();
    random_state ^= random_state << 13;
    random_state ^= random_state >> 7;
    random_state ^= random_state << 17;
    return random_state[31:0];
  endfunction

  function automatic bit chance(input int unsigned per_mille);
    return (random_word() % 1000) < per_mille;
  endfunction

  // MEMORY MODELS
  // Every LOOP set-up word served is remembered with its address and body
  // length, because words outside the image are random and one of them may
  // explain a prediction.
  bit loop_served[longint unsigned];
  logic [AddrWidth:0] loop_read[$];  // loop number and address, since the last redirect

  function automatic bit looks_like_loop(input word_t word);
    return word[30] && word[29:25] == 5'd29 && word[12:0] != '0 && (word[23] || word[17:13] == '0);
  endfunction

  function automatic block_t read_block(input addr_t block_addr);
    block_t data;
    for (int index = 0; index < 4; index++) begin
      addr_t addr = block_addr + addr_t'(4 * index);
      data[32*index+:32] = memory.exists(addr) ? memory[addr] : random_word();
      if (looks_like_loop(data[32*index+:32])) begin
        loop_served[{19'd0, data[32*index+:13], addr}] = 1'b1;
        loop_read.push_back({data[32*index+24], addr});
      end
    end
    return data;
  endfunction

  // Without BTB training a prediction must be a loop back edge, so the word
  // before the target is a LOOP set-up whose body ends at the bundle's
  // fall-through, as the instruction set defines LSn and LEn.
  function automatic bit loop_explains(input mz_bundle_t taken_bundle);
    addr_t loop_end;
    addr_t body_words;

    loop_end   = taken_bundle.pc + addr_t'(4 * taken_bundle.len);
    body_words = (loop_end - taken_bundle.pred_target) >> 2;
    if (taken_bundle.pred_target[1:0] != 2'b00 || body_words == 0 || body_words > 8191) return 1'b0;
    return loop_served.exists({19'd0, body_words[12:0], taken_bundle.pred_target - addr_t'(4)});
  endfunction

  function automatic logic [3:0] read_bus_error(input addr_t block_addr);
    logic [3:0] flags;
    for (int index = 0; index < 4; index++) begin
      addr_t addr = block_addr + addr_t'(4 * index);
      flags[index] = bus_error.exists(addr) ? bus_error[addr] : 1'b0;
    end
    return flags;
  endfunction

  function automatic bit block_live(input addr_t block_addr);
    logic [RegionIdxWidth-1:0] region = itcm_region(block_addr);
    return region_live[region];
  endfunction

  // TEST STATE
  string mode;
  bit throughput_mode;
  bit core_mode;  // the testbench resolves the bundles of a program as EX1
  int unsigned commit_rate;
  int unsigned stale_rate;
  int unsigned seed;
  int unsigned target_bundles;
  int unsigned redirect_rate;
  int unsigned drop_rate;
  bit drop_after_count;  // drop the response that follows a register count
  bit drop_now;
  int unsigned count_drops;
  int unsigned ready_rate;
  int unsigned flush_rate;

  longint unsigned cycle;
  longint unsigned last_take_cycle;
  bit stream_known;
  addr_t stream_pc;
  int unsigned stream_window;
  bit force_redirect;
  bit itcm_pending;
  addr_t itcm_pending_addr;
  bit icache_pending;
  addr_t icache_pending_addr;

  int unsigned errors;
  int unsigned bundles_checked;
  int unsigned redirects;
  int unsigned drops;
  int unsigned flushes;
  int unsigned invals;
  int unsigned faults_seen;
  int unsigned illegal_seen;
  int unsigned length_seen[4];
  int unsigned restarts;
  int unsigned unpredicts;
  int unsigned loop_predictions;
  int unsigned hold_loads;
  int unsigned queue_full;
  int unsigned straddles;

  // Throughput segments: cycles from the first bundle after a redirect to the
  // last one before the next redirect, against bundles taken in between.
  bit segment_started;
  longint unsigned segment_first;
  longint unsigned segment_last;
  longint unsigned segment_bundles;
  longint unsigned total_cycles;
  longint unsigned total_bundles;
  longint unsigned redirect_cycle;
  int unsigned startup_min;
  int unsigned startup_max;

  // EX1 ROLE
  stage_t de_stage;
  stage_t ex1_stage;
  stage_t ex2_stage;
  int unsigned take_index;  // next true-path bundle expected from fetch
  bit wrong_path;  // a mispredicted bundle was taken and is not yet resolved
  bit trace_done;
  int unsigned resolved;
  int unsigned mispredicts;
  int unsigned commit_flushes;
  int unsigned stale_updates;
  int unsigned wrong_path_bundles;
  int unsigned unknown_bundles;
  int unsigned taken_seen;
  int unsigned loop_edges_seen;
  int unsigned loop_edges_predicted;
  int unsigned taken_predicted;
  int unsigned returns_seen;
  int unsigned returns_predicted;
  int unsigned returns_wrong_target;
  int unsigned returns_wrong_shallow;
  int unsigned returns_overwritten;
  bit quiet;  // no flush, reset or stale training, so the return stack is exact

  // LOOP STATE
  // A loop is exact while fetch's copy must predict its back edges and exit.
  // A register count of 40 or more is sent before fetch can have predicted
  // that many back edges, so it always becomes known.
  localparam int unsigned SafeRegisterCount = 40;
  mz_loop_reg_count_t loop_count_next;
  bit loop_strict;
  bit loop_exact[2];
  bit loop_repair_now;
  mz_loop_restore_t committed_state;  // of the commit redirect in this cycle
  longint unsigned count_sent_cycle[2];
  int unsigned loop_repairs;
  int unsigned loop_counts_sent;
  int unsigned loop_ends_checked;
  int unsigned loop_ends_excused;

  // Cost of correctly predicted back edges, by loop size and start offset
  localparam int unsigned MaxCost = 3;
  bit branch_pending;
  longint unsigned branch_cycle;
  int branch_loop;
  int unsigned cost_count[7][4][MaxCost+1];
  int unsigned cost_unexplained;
  int unsigned other_cost[MaxCost+1];  // calls, returns and jumps

  task automatic fail(input string message);
    errors++;
    $display("ERROR cycle %0d: %s", cycle, message);
    if (errors >= 10) $fatal(1, "too many errors");
  endtask

  function automatic addr_t pick_target();
    addr_t start;
    int unsigned words;
    int unsigned window;
    window = random_word() % window_start.size();
    start  = window_start[window];
    words  = (window_end[window] - start) / 4 - EndMarginWords - 8;
    return start + addr_t'(4 * (random_word() % words));
  endfunction

  task automatic close_segment();
    if (segment_started) begin
      total_cycles += segment_last - segment_first + 1;
      total_bundles += segment_bundles;
    end
    segment_started = 1'b0;
    segment_bundles = 0;
  endtask

  function automatic int unsigned oldest_index();
    if (ex2_stage.valid && ex2_stage.true_path) return ex2_stage.index;
    if (ex1_stage.valid && ex1_stage.true_path) return ex1_stage.index;
    if (de_stage.valid && de_stage.true_path) return de_stage.index;
    return take_index;
  endfunction

  function automatic addr_t true_next(input step_t step);
    return step.taken ? step.target : step.pc + addr_t'(4 * step.len);
  endfunction

  // Committed loop registers before a trace bundle, as commit restores them
  function automatic mz_loop_restore_t committed_loop(input int unsigned index);
    mz_loop_restore_t state;
    state = '0;
    state.counts = 1'b1;
    state.regs = 1'b1;
    for (int n = 0; n < 2; n++) begin
      state.count[n] = fetch_loop_count('0);
      if (index != 0) begin
        state.count[n] = fetch_loop_count(word_t'(trace[index-1].count[n]));
        state.start[n] = trace[index-1].start[n];
        state.end_addr[n] = trace[index-1].end_addr[n];
      end
    end
    return state;
  endfunction

  // EX1 resolves the bundle taken two cycles ago as the core does. A bundle
  // predicted taken without a taken transfer is left to the loop check in
  // EX2, which repairs whatever EX1 left wrong with a commit redirect that
  // carries the loop registers. EX2 may also flush at random as a trap or
  // replay would.
  task automatic drive_core();
    step_t step;
    logic  pred_taken;
    addr_t pred_target;
    bit    taken;
    bit    loop_guess;
    bit    repair;

    repair = 1'b0;
    if (ex2_stage.valid && ex2_stage.true_path) begin
      step = trace[ex2_stage.index];
      if (ex2_stage.next_pc != true_next(step)) begin
        redirect.valid = 1'b1;
        redirect.kind = RedirCommit;
        redirect.pc = true_next(step);
        committed_state = committed_loop(ex2_stage.index + 1);
        redirect.loop = committed_state;
        repair = 1'b1;
        loop_repair_now = 1'b1;
        loop_repairs++;
        if ($test$plusargs("trace_mispredicts"))
          $display("loop repair %08h to %08h", step.pc, redirect.pc);
      end
    end

    // The bundle in EX1 is squashed by the repair.
    if (ex1_stage.valid && !repair) begin
      if (!ex1_stage.true_path) fail("wrong-path bundle reached EX1");
      step = trace[ex1_stage.index];
      pred_taken = ex1_stage.bundle.pred_taken;
      pred_target = ex1_stage.bundle.pred_target;
      taken = step.taken && step.control;
      loop_guess = pred_taken && !taken && (!step.control || step.target != pred_target);
      bp_update.valid = step.control || pred_taken;
      bp_update.pc = step.pc;
      bp_update.last_word = step.pc + addr_t'(4 * (step.len - 1));
      // A loop back edge is confirmed at commit and trains nothing
      bp_update.taken = taken;
      bp_update.target = step.target;
      bp_update.is_call = step.call;
      bp_update.is_return = step.ret;
      ex1_stage.next_pc = pred_taken ? pred_target : step.pc + addr_t'(4 * step.len);
      if (taken ? (!pred_taken || pred_target != step.target) : (pred_taken && !loop_guess)) begin
        redirect.valid = 1'b1;
        redirect.kind = RedirBranch;
        redirect.pc = taken ? step.target : step.pc + addr_t'(4 * step.len);
        redirect.loop.counts = 1'b1;
        redirect.loop.count = ex1_stage.bundle.loop;
        ex1_stage.next_pc = redirect.pc;
        mispredicts++;
        if ($test$plusargs("trace_mispredicts"))
          $display(
              "mispredict %08h taken %0d pred %0d target %08h pred %08h",
              step.pc,
              step.taken,
              pred_taken,
              step.target,
              pred_target
          );
      end
      resolved++;
      if (ex1_stage.index + 1 >= trace.size()) trace_done = 1'b1;
    end

    // Training left from code that has since changed, at any word of the
    // image, whether or not a bundle ends there.
    if (!ex1_stage.valid && chance(stale_rate)) begin
      addr_t word_addr;
      int unsigned window;
      window = random_word() % window_start.size();
      word_addr = window_start[window]
          + addr_t'(4 * (random_word() % ((window_end[window] - window_start[window]) / 4)));
      bp_update.valid = 1'b1;
      bp_update.pc = word_addr;
      bp_update.last_word = word_addr;
      bp_update.taken = 1'b1;
      bp_update.target = trace[random_word()%trace.size()].pc;
      bp_update.is_call = random_word() % 4 == 0;
      bp_update.is_return = !bp_update.is_call && random_word() % 4 == 0;
      stale_updates++;
    end

    if (force_redirect) begin
      redirect = '0;
      redirect.valid = 1'b1;
      redirect.kind = RedirBoot;
      redirect.pc = trace[oldest_index()].pc;
      force_redirect = 1'b0;
    end else if (!repair && stream_known && chance(commit_rate)) begin
      redirect.valid = 1'b1;
      redirect.kind = RedirCommit;
      redirect.pc = trace[oldest_index()].pc;
      committed_state = committed_loop(oldest_index());
      redirect.loop = committed_state;
      commit_flushes++;
    end

    // A LOOP with a register count sends it in the cycle after it commits,
    // unless a commit redirect already carries it.
    if (ex2_stage.valid && ex2_stage.true_path && trace[ex2_stage.index].setup == 2
        && !(redirect.valid && redirect.kind != RedirBranch)) begin
      step = trace[ex2_stage.index];
      loop_count_next.valid = 1'b1;
      loop_count_next.loop_n = step.setup_n[0];
      loop_count_next.count = word_t'(step.count[step.setup_n]);
      loop_counts_sent++;
    end
  endtask

  // INPUT DRIVE
  task automatic drive_inputs();
    redirect = '0;
    loop_repair_now = 1'b0;
    drop_now = drop_after_count && loop_count.valid;
    loop_count = loop_count_next;
    loop_count_next = '0;
    if (loop_count.valid) count_sent_cycle[loop_count.loop_n] = cycle;
    flush_region = 1'b0;
    flush_region_idx = chance(700) ? itcm_region(stream_pc) :
        RegionIdxWidth'(random_word() % NumRegions);
    bp_update = '0;

    if (core_mode) begin
      drive_core();
      if (!redirect.valid && chance(flush_rate)) flush_region = 1'b1;
    end else if (force_redirect || chance(redirect_rate)) begin
      redirect.valid = 1'b1;
      redirect.kind = (stream_known && !force_redirect) ? RedirBranch : RedirBoot;
      redirect.pc = pick_target();
      force_redirect = 1'b0;
    end else if (chance(flush_rate)) begin
      flush_region = 1'b1;
    end

    // Invalidates of a range around the stream, which fetch must survive
    // like a region flush
    inval = '0;
    if (!redirect.valid && chance(flush_rate)) begin
      inval.valid = 1'b1;
      inval.base  = stream_pc - addr_t'(random_word() % 64);
      inval.limit = inval.base + addr_t'(random_word() % 128);
      invals++;
    end

    bundle_ready = throughput_mode || chance(ready_rate);

    itcm_rsp = '0;
    itcm_rsp.data = {random_word(), random_word(), random_word(), random_word()};
    if (itcm_pending) begin
      itcm_rsp.valid = !chance(drop_rate) && !drop_now;
      if (drop_now) count_drops++;
      if (!itcm_rsp.valid) drops++;
      itcm_rsp.data = read_block(itcm_pending_addr);
      itcm_rsp.live = block_live(itcm_pending_addr);
    end else begin
      itcm_rsp.valid = random_word() % 2 == 0;
      itcm_rsp.live  = random_word() % 2 == 0;
    end

    icache_rsp = '0;
    icache_rsp.data = {random_word(), random_word(), random_word(), random_word()};
    icache_rsp.bus_err = 4'(random_word());
    if (icache_pending) begin
      icache_rsp.valid = !chance(drop_rate) && !drop_now;
      if (drop_now) count_drops++;
      if (!icache_rsp.valid) drops++;
      icache_rsp.data = read_block(icache_pending_addr);
      icache_rsp.bus_err = read_bus_error(icache_pending_addr);
    end else begin
      icache_rsp.valid = random_word() % 2 == 0;
    end
  endtask

  // A bundle taken in the cycle of a redirect is squashed in DE.
  task automatic take_core(input bit squashed);
    stage_t taken;
    step_t step;
    step_t previous;
    bit mispredicted;
    bit ends_loop;
    bit exact;

    taken = '{
        valid: 1'b1,
        true_path: !wrong_path,
        index: take_index,
        bundle: bundle,
        next_pc: '0,
        take_cycle: cycle
    };
    if (squashed) begin
      wrong_path_bundles++;
    end else if (!wrong_path && take_index >= trace.size()) begin
      // past the end of the trace, while its last bundle is resolved
      taken.valid = 1'b0;
    end else if (!wrong_path) begin
      step = trace[take_index];
      if (bundle.pc != step.pc || 32'(bundle.len) != step.len) begin
        fail($sformatf(
             "true path: bundle pc %08h len %0d, model pc %08h len %0d",
             bundle.pc,
             bundle.len,
             step.pc,
             step.len
             ));
      end
      // A prediction counts as wrong only where it leads elsewhere, because
      // an entry left from changed code can mark a taken transfer to the
      // fall-through address.
      mispredicted = (bundle.pred_taken ? bundle.pred_target
          : bundle.pc + addr_t'(4 * bundle.len)) != true_next(step);

      // Back edges and exits of running loops, checked where fetch's copy
      // must be exact
      ends_loop = 1'b0;
      exact = 1'b1;
      if (take_index != 0 && !(step.control && step.taken)) begin
        previous = trace[take_index-1];
        for (int n = 0; n < 2; n++) begin
          if (previous.count[n] != 0) begin
            exact &= loop_exact[n];
            if (step.pc + addr_t'(4 * step.len) == previous.end_addr[n]
                && !(step.setup != 0 && step.setup_n == n))
              ends_loop = 1'b1;
          end
        end
      end
      if (ends_loop && exact && loop_strict) begin
        loop_ends_checked++;
        if (mispredicted)
          fail($sformatf(
               "loop end %08h: predicted %0d to %08h, model %0d to %08h",
               step.pc,
               bundle.pred_taken,
               bundle.pred_target,
               step.taken,
               step.target
               ));
      end else if (ends_loop) begin
        loop_ends_excused++;
      end
      if (step.setup != 0) begin
        loop_exact[step.setup_n] = step.setup == 1 || step.count[step.setup_n] == 0
            || step.count[step.setup_n] >= SafeRegisterCount;
      end

      begin
        if (step.taken) taken_seen++;
        if (step.taken && !mispredicted) taken_predicted++;
        if (step.taken && !step.control) loop_edges_seen++;
        if (step.taken && !step.control && !mispredicted) loop_edges_predicted++;
        if (step.ret) returns_seen++;
        if (step.ret && !mispredicted) returns_predicted++;
        if (step.ret && bundle.pred_taken && mispredicted) returns_wrong_target++;
        if (step.ret && bundle.pred_taken && mispredicted && return_held[take_index])
          returns_wrong_shallow++;
        if (step.ret && !return_held[take_index]) returns_overwritten++;

        // Cost of a predicted taken transfer, in cycles to its target less one
        if (branch_pending) begin
          int unsigned cost;
          logic [2:0] size;
          logic [1:0] offset;
          cost = int'(cycle - branch_cycle - 1);
          if (branch_loop >= 0) begin
            size   = 3'(loop_size[branch_loop]);
            offset = 2'(loop_offset[branch_loop]);
            cost_count[size][offset][cost>MaxCost?MaxCost : cost]++;
          end else begin
            other_cost[cost>MaxCost?MaxCost : cost]++;
          end
          if (cost > 1 || (cost == 1 && 32'(bundle.pc[3:2]) + 32'(bundle.len) <= 4)) begin
            cost_unexplained++;
            fail($sformatf(
                 "transfer at %08h to %08h cost %0d cycles", trace[take_index-1].pc, bundle.pc, cost
                 ));
          end
          branch_pending = 1'b0;
        end
        if (mode == "loops" && step.taken && !mispredicted) begin
          branch_pending = 1'b1;
          branch_cycle = cycle;
          branch_loop = loop_of_branch.exists(step.pc) ? loop_of_branch[step.pc] : -1;
        end

        take_index++;
        if (mispredicted) wrong_path = 1'b1;
      end
    end else begin
      wrong_path_bundles++;
    end

    if (squashed || !taken.valid) begin
      de_stage = '{default: '0};
    end else begin
      de_stage = taken;
    end
  endtask

  // OUTPUT CHECK
  task automatic check_outputs();
    expect_t entry;
    bit squashed;

`ifndef MZ_GLS
    if ($test$plusargs("trace_cycles"))
      $display(
          "cycle %0d: redirect %0d %0d %08h bundle %0d %08h len %0d pred %0d %08h ready %0d upd %0d f1 %08h f2 %0d %08h q %0d pc %08h stream %08h push %0d marked %0d valid %b head %0d",
          cycle,
          redirect.valid,
          redirect.kind,
          redirect.pc,
          bundle.valid,
          bundle.pc,
          bundle.len,
          bundle.pred_taken,
          bundle.pred_target,
          bundle_ready,
          bp_update.valid,
          u_dut.f1_addr_q,
          u_dut.f2_valid_q,
          u_dut.f2_addr_q,
          u_dut.queue_count,
          u_dut.pc_q,
          u_dut.stream_addr_q,
          u_dut.push_count,
          u_dut.u_al.queue_marked,
          u_dut.u_al.queue_valid,
          u_dut.u_al.u_queue.head_q
      );
`else
    if ($test$plusargs("trace_cycles"))
      $display(
          "cycle %0d: redirect %0d %0d %08h bundle %0d %08h len %0d pred %0d %08h ready %0d upd %0d",
          cycle,
          redirect.valid,
          redirect.kind,
          redirect.pc,
          bundle.valid,
          bundle.pc,
          bundle.len,
          bundle.pred_taken,
          bundle.pred_target,
          bundle_ready,
          bp_update.valid
      );
`endif

    squashed = redirect.valid;
    if (core_mode) begin
      int unsigned restart_index;
      restart_index = oldest_index();
      // The EX1 bundle moves on to EX2 unless EX2 flushes, and younger ones
      // are squashed by any redirect.
      if (redirect.valid && redirect.kind == RedirCommit) begin
        ex2_stage = '{default: '0};
      end else begin
        ex2_stage = ex1_stage;
      end
      if (redirect.valid) begin
        ex1_stage = '{default: '0};
        de_stage  = '{default: '0};
        if (redirect.kind == RedirBranch) begin
          take_index = ex2_stage.index + 1;
        end else if (loop_repair_now) begin
          take_index = restart_index + 1;
        end else begin
          take_index = restart_index;
        end
        wrong_path = 1'b0;

        // An EX1 restore leaves the start and end of a wrong-path LOOP in
        // fetch's copy, so a loop stays exact only where every LOOP of it
        // read since the last redirect is the one that set it up.
        for (int n = 0; n < 2; n++) begin
          if (redirect.kind == RedirCommit) begin
            loop_exact[n] = committed_state.count[n].known;
          end else if (redirect.kind == RedirBranch) begin
            // The counts carried by a branch bundle that decode took before
            // the register count arrived are still unknown.
            if (count_sent_cycle[n] >= ex2_stage.take_cycle) loop_exact[n] = 1'b0;
            foreach (loop_read[index]) begin
              if (loop_read[index][AddrWidth] == 1'(n)
                  && loop_read[index][AddrWidth-1:0] != trace[ex2_stage.index].start[n] - 4)
                loop_exact[n] = 1'b0;
            end
          end else begin
            loop_exact[n] = 1'b0;
          end
        end
      end else begin
        ex1_stage = de_stage;
        de_stage  = '{default: '0};
      end
    end

    if (icache_mpu_fault) begin
      fail("I-cache refusal under a set that allows every fetch");
    end

    itcm_pending = itcm_req.valid;
    itcm_pending_addr = itcm_req.addr;
    icache_pending = icache_req.valid;
    icache_pending_addr = icache_req.addr;

    if (itcm_req.valid && (addr_target(itcm_req.addr) != TgtItcm || itcm_req.addr[3:0] != 0)) begin
      fail($sformatf("ITCM request to %08h", itcm_req.addr));
    end
    if (icache_req.valid && (addr_target(
            icache_req.addr
        ) != TgtDram || icache_req.addr[3:0] != 0)) begin
      fail($sformatf("I-cache request to %08h", icache_req.addr));
    end

    if (bundle.valid && bundle_ready) begin
      if (!stream_known) begin
        fail("bundle before any redirect");
      end else if (bundle.pc != stream_pc) begin
        fail($sformatf("bundle pc %08h, expected %08h", bundle.pc, stream_pc));
      end else if (!expected.exists(bundle.pc) && core_mode && (wrong_path || squashed)) begin
        unknown_bundles++;
      end else if (!expected.exists(bundle.pc)) begin
        fail($sformatf("bundle pc %08h has no reference entry", bundle.pc));
      end else begin
        entry = expected[bundle.pc];
        if (bundle.len != 2'(entry.len) || bundle.slot[0] != entry.slot[0]
            || bundle.slot[1] != entry.slot[1] || bundle.slot[2] != entry.slot[2]
            || bundle.illegal != entry.illegal || bundle.fetch_cause != mz_cause_e'(entry.cause)
            || bundle.fetch_faddr != entry.faddr
            || (!core_mode && bundle.pred_taken && !loop_explains(
                bundle
            )) || (!bundle.pred_taken && bundle.pred_target != 0)) begin
          fail($sformatf(
               "pc %08h: got len %0d slots %08h %08h %08h illegal %0d cause %0d faddr %08h, expected len %0d slots %08h %08h %08h illegal %0d cause %0d faddr %08h",
               bundle.pc,
               bundle.len,
               bundle.slot[0],
               bundle.slot[1],
               bundle.slot[2],
               bundle.illegal,
               bundle.fetch_cause,
               bundle.fetch_faddr,
               entry.len,
               entry.slot[0],
               entry.slot[1],
               entry.slot[2],
               entry.illegal,
               entry.cause,
               entry.faddr
               ));
        end
        bundles_checked++;
        if (!core_mode && bundle.pred_taken) loop_predictions++;
        length_seen[bundle.len]++;
        if (bundle.fetch_cause != CauseNone) faults_seen++;
        if (bundle.illegal) illegal_seen++;
      end
      if (core_mode) take_core(squashed);
      stream_pc = bundle.pred_taken ? bundle.pred_target : bundle.pc + addr_t'(4 * bundle.len);
      last_take_cycle = cycle;

      if (!segment_started) begin
        segment_started = 1'b1;
        segment_first   = cycle;
        if (cycle - redirect_cycle < longint'(startup_min))
          startup_min = int'(cycle - redirect_cycle);
        if (cycle - redirect_cycle > longint'(startup_max))
          startup_max = int'(cycle - redirect_cycle);
      end
      segment_last = cycle;
      segment_bundles++;

      // A faulting bundle traps at commit, which usually redirects soon after.
      if (!core_mode) begin
        if (stream_pc + addr_t'(4 * EndMarginWords) >= window_end[stream_window]) begin
          force_redirect = 1'b1;
        end else if (bundle.fetch_cause != CauseNone && chance(500)) begin
          force_redirect = 1'b1;
        end
      end
    end

    if (redirect.valid) begin
      loop_read.delete();
      close_segment();
      redirect_cycle = cycle;
      stream_known = 1'b1;
      stream_pc = redirect.pc;
      for (int index = 0; index < window_start.size(); index++) begin
        if (redirect.pc >= window_start[index] && redirect.pc < window_end[index]) begin
          stream_window = index;
        end
      end
      redirects++;
      last_take_cycle = cycle;
    end
    if (flush_region) flushes++;

    // Internal events, counted to show the random run reaches them
`ifndef MZ_GLS
    if (u_dut.restart) restarts++;
    if (u_dut.f2_unpredict) unpredicts++;
    if (u_dut.hold_load) hold_loads++;
    if (u_dut.queue_count == 4'(Cfg.fetch_queue_words)) queue_full++;
`endif
    if (bundle.valid && bundle_ready && bundle.pc[3:2] + 2'(bundle.len - 1) < bundle.pc[3:2])
      straddles++;

    if (stream_known && cycle - last_take_cycle > longint'(WatchdogCycles)) begin
      $fatal(1, "watchdog: no bundle for %0d cycles at pc %08h", WatchdogCycles, stream_pc);
    end
  endtask

  // Every loop size and offset must have been measured, so that a predictor
  // that never hits cannot pass.
  task automatic report_loops();
    int unsigned total[MaxCost+1];
    $display("tb_fetch: predicted back edge cost, cycles 0/1/2+ by loop size and start offset");
    for (int unsigned size = 1; size <= 6; size++) begin
      string line;
      line = $sformatf("tb_fetch:   %0d bundles:", size);
      for (int unsigned offset = 0; offset < 4; offset++) begin
        int unsigned samples;
        samples = 0;
        for (int unsigned cost = 0; cost <= MaxCost; cost++) begin
          samples += cost_count[size][offset][cost];
          total[cost] += cost_count[size][offset][cost];
        end
        line = {
          line,
          $sformatf(
              "  +%0d: %0d/%0d/%0d",
              offset,
              cost_count[size][offset][0],
              cost_count[size][offset][1],
              cost_count[size][offset][2] + cost_count[size][offset][3]
          )
        };
        if (samples < 40)
          fail($sformatf("loops of %0d at offset %0d: %0d samples", size, offset, samples));
      end
      $display("%s", line);
    end
    $display("tb_fetch: all loops %0d/%0d/%0d, calls, returns and jumps %0d/%0d/%0d", total[0],
             total[1], total[2] + total[3], other_cost[0], other_cost[1],
             other_cost[2] + other_cost[3]);
    $display("tb_fetch: %0d predicted transfers above the bound", cost_unexplained);
    if (returns_predicted < 500) fail("too few returns predicted in the call loops");
  endtask

  // MAIN
  initial begin
    string dir;
    int unsigned reset_at;

    if (!$value$plusargs("dir=%s", dir)) $fatal(1, "+dir= missing");
    if (!$value$plusargs("mode=%s", mode)) mode = "random";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("bundles=%d", target_bundles)) target_bundles = 20000;
    throughput_mode = mode == "throughput";
    core_mode = mode == "program" || mode == "loops";
    random_state = {32'h9E37_79B9, seed} ^ 64'h0123_4567_89AB_CDEF;
    if (random_state == 0) random_state = 1;

    redirect_rate = throughput_mode ? 0 : 15;
    drop_rate = throughput_mode ? 0 : 60;
    ready_rate = 700;
    flush_rate = throughput_mode ? 0 : 5;
    commit_rate = 3;
    stale_rate = 2;
    startup_min = 1000;
    startup_max = 0;
    reset_at = throughput_mode ? 0 : target_bundles / 2;
    if (mode == "program") begin
      // Every region flush clears the branch target buffer, so flushes are
      // kept rarer here than in the random runs.
      flush_rate = 1;
    end
    if (mode == "loops") begin
      drop_rate = 0;
      ready_rate = 1000;
      flush_rate = 0;
      commit_rate = 0;
      stale_rate = 0;
      reset_at = 0;
    end

    quiet = $test$plusargs("quiet") || mode == "loops";
    if (quiet) begin
      flush_rate = 0;
      commit_rate = 0;
      stale_rate = 0;
      reset_at = 0;
    end
    void'($value$plusargs("drop_rate=%d", drop_rate));
    void'($value$plusargs("flush_rate=%d", flush_rate));
    void'($value$plusargs("commit_rate=%d", commit_rate));
    void'($value$plusargs("stale_rate=%d", stale_rate));
    void'($value$plusargs("ready_rate=%d", ready_rate));
    loop_strict = mode == "program" && stale_rate == 0;
    drop_after_count = $test$plusargs("drop_after_count");

    load_image(dir);
    if (core_mode) load_trace(dir);
    $display(
        "tb_fetch: mode %s seed %0d, %0d reference entries, regions live %0d%0d%0d%0d%0d, %0d BTB entries, %s DUT",
        mode, seed, expected.num(), region_live[0], region_live[1], region_live[2],
        region_live[3], region_live[4], Cfg.btb_entries, DutKind);

    redirect = '0;
    bp_update = '0;
    flush_region = 1'b0;
    flush_region_idx = '0;
    inval = '0;
    loop_count = '0;
    loop_count_next = '0;
    bundle_ready = 1'b0;
    itcm_rsp = '0;
    icache_rsp = '0;
    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    #1 rst_n = 1'b1;
    force_redirect = 1'b1;

    while (core_mode ? !trace_done : bundles_checked < target_bundles) begin
      @(posedge clk);
      #1;
      cycle++;

      // Reset in mid-traffic, then a boot redirect in the first cycle after it.
      if (reset_at != 0 && bundles_checked >= reset_at) begin
        reset_at = 0;
        rst_n = 1'b0;
        close_segment();
        stream_known = 1'b0;
        loop_exact   = '{default: 1'b0};
        loop_read.delete();
        loop_count_next = '0;
        itcm_pending = 1'b0;
        icache_pending = 1'b0;
        force_redirect = 1'b1;
        #2 rst_n = 1'b1;
      end

      drive_inputs();
      #6;
      check_outputs();
    end
    close_segment();

    $display(
        "tb_fetch: %0d bundles checked (len 1/2/3: %0d/%0d/%0d, illegal %0d, fetch fault %0d) in %0d cycles",
        bundles_checked, length_seen[1], length_seen[2], length_seen[3], illegal_seen, faults_seen,
        cycle);
    if (Internal) begin
      $display(
          "tb_fetch: %0d redirects, %0d dropped responses, %0d region flushes (%0d restarts), %0d invalidates",
          redirects, drops, flushes, restarts, invals);
    end else begin
      $display("tb_fetch: %0d redirects, %0d dropped responses, %0d region flushes, %0d invalidates",
               redirects, drops, flushes, invals);
      $display(
          "tb_fetch: netlist DUT, so restarts, block register loads, cycles with the queue full and hits dropped for a word without E are not counted");
    end
    if (!core_mode) $display("tb_fetch: %0d loop back edges predicted", loop_predictions);
    if (Internal) begin
      $display(
          "tb_fetch: %0d block register loads, %0d cycles with the queue full, %0d bundles across blocks",
          hold_loads, queue_full, straddles);
    end else begin
      $display("tb_fetch: %0d bundles across blocks", straddles);
    end
    if (core_mode) begin
      $display(
          "tb_fetch: %0d of %0d trace bundles resolved, %0d wrong-path bundles (%0d outside the image)",
          resolved, trace.size(), wrong_path_bundles, unknown_bundles);
      $display(
          "tb_fetch: %0d mispredicts, %0d EX2 flushes, %0d of %0d taken transfers and %0d of %0d returns predicted (%0d to a wrong address)",
          mispredicts, commit_flushes, taken_predicted, taken_seen, returns_predicted,
          returns_seen, returns_wrong_target);
      if (Internal)
        $display("tb_fetch: %0d stale training updates, %0d hits dropped for a word without E",
                 stale_updates, unpredicts);
      else $display("tb_fetch: %0d stale training updates", stale_updates);
      if (taken_predicted == 0) fail("no taken transfer was predicted");
      $display("tb_fetch: %0d of %0d loop back edges and skips predicted", loop_edges_predicted,
               loop_edges_seen);
      if (loop_edges_seen != 0 && loop_edges_predicted == 0)
        fail("no loop back edge was predicted");
      $display(
          "tb_fetch: %0d returns whose entry was overwritten by deeper calls, %0d others predicted to a wrong address",
          returns_overwritten, returns_wrong_shallow);
      if (quiet && returns_wrong_shallow != 0) fail("return stack lost an entry");
      $display(
          "tb_fetch: %0d loop repairs at commit, %0d register counts sent, %0d loop ends checked, %0d excused",
          loop_repairs, loop_counts_sent, loop_ends_checked, loop_ends_excused);
      if (mode == "program" && loop_counts_sent == 0) fail("no register loop count was sent");
      if (drop_after_count) begin
        $display("tb_fetch: %0d responses dropped after a register count", count_drops);
        if (count_drops == 0) fail("no response was dropped after a register count");
      end
      if (loop_strict && loop_ends_checked == 0) fail("no loop end was checked");
      if (Internal && stale_rate != 0 && unpredicts == 0) fail("no hit was dropped for a word without E");
    end
    if (mode == "loops") report_loops();
    if (throughput_mode) begin
      $display("tb_fetch: throughput %0d bundles in %0d cycles after start-up = %f per cycle",
               total_bundles, total_cycles, real'(total_bundles) / real'(total_cycles));
      $display("tb_fetch: redirect to first bundle %0d to %0d cycles", startup_min, startup_max);
      if (total_bundles != total_cycles) fail("throughput below one bundle per cycle");
    end
    if (errors != 0) $fatal(1, "tb_fetch: FAILED with %0d errors", errors);
    $display("tb_fetch: PASSED");
    $finish;
  end

endmodule
