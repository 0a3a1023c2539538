// Unit testbench of mz_fetch against the bundle table of the reference model.
module tb_fetch;

  import mz_pkg::*;

  localparam int unsigned WatchdogCycles = 200;
  localparam int unsigned EndMarginWords = 64;
  localparam mz_cfg_t Cfg = MzDefaultCfg;

  typedef struct {
    int unsigned len;
    word_t       slot[NumSlots];
    bit          illegal;
    int unsigned cause;
    addr_t       faddr;
  } expect_t;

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
  mz_bundle_t bundle;
  logic bundle_ready;

  mz_fetch u_dut (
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
      .bundle_o          (bundle),
      .bundle_ready_i    (bundle_ready)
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
  function automatic block_t read_block(input addr_t block_addr);
    block_t data;
    for (int index = 0; index < 4; index++) begin
      addr_t addr = block_addr + addr_t'(4 * index);
      data[32*index+:32] = memory.exists(addr) ? memory[addr] : random_word();
    end
    return data;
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
  int unsigned seed;
  int unsigned target_bundles;
  int unsigned redirect_rate;
  int unsigned drop_rate;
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
  int unsigned faults_seen;
  int unsigned illegal_seen;
  int unsigned length_seen[4];
  int unsigned restarts;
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

  // INPUT DRIVE
  task automatic drive_inputs();
    redirect = '0;
    flush_region = 1'b0;
    flush_region_idx = chance(700) ? itcm_region(stream_pc) :
        RegionIdxWidth'(random_word() % NumRegions);
    bp_update = '0;

    if (force_redirect || chance(redirect_rate)) begin
      redirect.valid = 1'b1;
      redirect.kind = (stream_known && !force_redirect) ? RedirBranch : RedirBoot;
      redirect.pc = pick_target();
      force_redirect = 1'b0;
    end else if (chance(flush_rate)) begin
      flush_region = 1'b1;
    end

    bundle_ready = throughput_mode || chance(ready_rate);

    itcm_rsp = '0;
    itcm_rsp.data = {random_word(), random_word(), random_word(), random_word()};
    if (itcm_pending) begin
      itcm_rsp.valid = !chance(drop_rate);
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
      icache_rsp.valid = !chance(drop_rate);
      if (!icache_rsp.valid) drops++;
      icache_rsp.data = read_block(icache_pending_addr);
      icache_rsp.bus_err = read_bus_error(icache_pending_addr);
    end else begin
      icache_rsp.valid = random_word() % 2 == 0;
    end
  endtask

  // OUTPUT CHECK
  task automatic check_outputs();
    expect_t entry;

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
      end else if (!expected.exists(bundle.pc)) begin
        fail($sformatf("bundle pc %08h has no reference entry", bundle.pc));
      end else begin
        entry = expected[bundle.pc];
        if (bundle.len != 2'(entry.len) || bundle.slot[0] != entry.slot[0]
            || bundle.slot[1] != entry.slot[1] || bundle.slot[2] != entry.slot[2]
            || bundle.illegal != entry.illegal || bundle.fetch_cause != mz_cause_e'(entry.cause)
            || bundle.fetch_faddr != entry.faddr || bundle.pred_taken || bundle.pred_target != 0) begin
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
        length_seen[bundle.len]++;
        if (bundle.fetch_cause != CauseNone) faults_seen++;
        if (bundle.illegal) illegal_seen++;
      end
      stream_pc = bundle.pc + addr_t'(4 * bundle.len);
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
      if (stream_pc + addr_t'(4 * EndMarginWords) >= window_end[stream_window]) begin
        force_redirect = 1'b1;
      end else if (bundle.fetch_cause != CauseNone && chance(500)) begin
        force_redirect = 1'b1;
      end
    end

    if (redirect.valid) begin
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
    if (u_dut.restart) restarts++;
    if (u_dut.hold_load) hold_loads++;
    if (u_dut.queue_count == 4'(Cfg.fetch_queue_words)) queue_full++;
    if (bundle.valid && bundle_ready && bundle.pc[3:2] + 2'(bundle.len - 1) < bundle.pc[3:2])
      straddles++;

    if (stream_known && cycle - last_take_cycle > longint'(WatchdogCycles)) begin
      $fatal(1, "watchdog: no bundle for %0d cycles at pc %08h", WatchdogCycles, stream_pc);
    end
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
    random_state = {32'h9E37_79B9, seed} ^ 64'h0123_4567_89AB_CDEF;
    if (random_state == 0) random_state = 1;

    redirect_rate = throughput_mode ? 0 : 15;
    drop_rate = throughput_mode ? 0 : 60;
    ready_rate = 700;
    flush_rate = throughput_mode ? 0 : 5;
    startup_min = 1000;
    startup_max = 0;
    reset_at = throughput_mode ? 0 : target_bundles / 2;

    load_image(dir);
    $display("tb_fetch: mode %s seed %0d, %0d reference entries, regions live %0d%0d%0d%0d%0d",
             mode, seed, expected.num(), region_live[0], region_live[1], region_live[2],
             region_live[3], region_live[4]);

    redirect = '0;
    bp_update = '0;
    flush_region = 1'b0;
    flush_region_idx = '0;
    bundle_ready = 1'b0;
    itcm_rsp = '0;
    icache_rsp = '0;
    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    #1 rst_n = 1'b1;
    force_redirect = 1'b1;

    while (bundles_checked < target_bundles) begin
      @(posedge clk);
      #1;
      cycle++;

      // Reset in mid-traffic, then a boot redirect in the first cycle after it.
      if (reset_at != 0 && bundles_checked >= reset_at) begin
        reset_at = 0;
        rst_n = 1'b0;
        close_segment();
        stream_known   = 1'b0;
        itcm_pending   = 1'b0;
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
    $display("tb_fetch: %0d redirects, %0d dropped responses, %0d region flushes (%0d restarts)",
             redirects, drops, flushes, restarts);
    $display(
        "tb_fetch: %0d block register loads, %0d cycles with the queue full, %0d bundles across blocks",
        hold_loads, queue_full, straddles);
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
