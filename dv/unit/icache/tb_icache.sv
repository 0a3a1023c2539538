// Unit testbench of mz_icache behind mz_axi_arb, with a random AXI memory and a D-cache stand-in.
module tb_icache;
  import mz_pkg::*;

  localparam int unsigned Cycles = 60000;
  localparam int unsigned NumWays = 4;
  localparam addr_t CodeBase = 32'h8010_0000;
  localparam int unsigned CodeBlocks = 4096;  // 64 KB, twice the cache
  localparam addr_t DataBase = 32'h9000_0000;
  localparam int unsigned Watchdog = 3000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic sys_rst_n = 1'b0;

  always #5 clk = ~clk;

  int cycle = 0;
  int errors = 0;

  function automatic void fail(string msg);
    errors++;
    if (errors <= 20) $display("ERROR cycle %0d: %s", cycle, msg);
  endfunction

  // DUT
  mz_fetch_req_t              fetch_req;
  mz_fetch_rsp_t              fetch_rsp;
  mz_axi128_req_t [1:0]       client_req;
  mz_axi128_rsp_t [1:0]       client_rsp;
  mz_axi128_req_t             master_req;
  mz_axi128_rsp_t             master_rsp;
  mz_creg_req_t               creg_req;
  mz_creg_rsp_t               creg_rsp;
  mz_cache_range_t            seq_inval;
  logic                       seq_inval_done;
  mz_fetch_inval_t            fetch_inval;
  logic                       refetch_req;
  logic                       refetch_done = 1'b0;
  logic           [      1:0] itcm_ways;
  logic           [NumWays-1:0] release_ways;
  logic                       release_done;
  mz_way_ram_req_t            region4_req;
  block_t                     region4_rdata;
  logic                       quiesce;
  logic                       idle;
  logic                       fetch_refused = 1'b0;
  mz_mpu_set_t                mpu_set;
  logic                       mpu_user = 1'b0;

  mz_icache dut (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .sys_rst_ni      (sys_rst_n),
      .fetch_req_i     (fetch_req),
      .fetch_rsp_o     (fetch_rsp),
      .fetch_refused_i (fetch_refused),
      .mpu_region_i    (mpu_set),
      .mpu_user_i      (mpu_user),
      .axi_req_o       (client_req[0]),
      .axi_rsp_i       (client_rsp[0]),
      .creg_req_i      (creg_req),
      .creg_rsp_o      (creg_rsp),
      .seq_inval_i     (seq_inval),
      .seq_inval_done_o(seq_inval_done),
      .fetch_inval_o   (fetch_inval),
      .refetch_req_o   (refetch_req),
      .refetch_done_i  (refetch_done),
      .itcm_ways_i     (itcm_ways),
      .release_ways_i  (release_ways),
      .release_done_o  (release_done),
      .region4_req_i   (region4_req),
      .region4_rdata_o (region4_rdata),
      .quiesce_i       (quiesce),
      .idle_o          (idle)
  );

  mz_axi_arb u_arb (
      .clk_i       (clk),
      .rst_ni      (sys_rst_n),
      .client_req_i(client_req),
      .client_rsp_o(client_rsp),
      .master_req_o(master_req),
      .master_rsp_i(master_rsp)
  );

  // MEMORY IMAGE
  // Every block has its current value and the values that an invalidate has
  // not covered yet since they were replaced.
  block_t mem[int unsigned];
  block_t stale[int unsigned][$];
  bit bad[int unsigned];  // blocks whose beats return SLVERR
  int error_beats[int unsigned];  // error beats returned per block
  int error_answers[int unsigned];  // error answers given to fetch per block

  function automatic block_t initial_block(int unsigned addr);
    return {addr ^ 32'h1357_9bdf, ~addr, addr * 32'd2654435761, addr + 32'h0bad_f00d};
  endfunction

  function automatic block_t mem_block(int unsigned addr);
    if (!mem.exists(addr)) mem[addr] = initial_block(addr);
    return mem[addr];
  endfunction

  // AXI MEMORY
  // Read data is taken from the image when the address is accepted, so a
  // burst in flight can carry contents that were replaced since.
  typedef struct {
    mz_axi128_ax_t ax;
    int unsigned   beat;
    int            due;
    block_t        data[4];
  } burst_t;

  burst_t reads[$];
  burst_t writes[$];
  burst_t b_pending[$];
  int ready_percent = 60;
  int ar_pause = 0;  // when set, AR is refused in every other window of this many cycles
  int latency_max = 30;
  int r_gap_percent = 20;
  mz_axi128_ax_t ar_seen;
  bit ar_waiting = 0;

  function automatic int unsigned beat_addr(mz_axi128_ax_t ax, int unsigned beat);
    int unsigned bytes = 1 << ax.size;
    int unsigned span = bytes * (ax.len + 1);
    int unsigned lower = ax.addr & ~(span - 1);
    int unsigned addr = (ax.addr & ~(bytes - 1)) + beat * bytes;
    if (ax.burst == AxiBurstWrap && addr >= lower + span) addr -= span;
    return addr;
  endfunction

  function automatic bit write_covers(mz_axi128_ax_t ax, addr_t addr);
    for (int unsigned beat = 0; beat <= ax.len; beat++)
      if (beat_addr(ax, beat) >> 6 == addr >> 6) return 1;
    return 0;
  endfunction

  // Oldest read of a randomly chosen ID whose latency has passed
  function automatic int pick_read();
    int choices[$];
    for (int i = 0; i < reads.size(); i++) begin
      bit older = 0;
      for (int j = 0; j < i; j++) if (reads[j].ax.id == reads[i].ax.id) older = 1;
      if (!older && reads[i].due <= cycle) choices.push_back(i);
    end
    if (choices.size() == 0) return -1;
    return choices[$urandom_range(choices.size() - 1)];
  endfunction

  int r_index = -1;

  always @(posedge clk) begin
    if (!sys_rst_n) begin
      master_rsp <= '0;
      reads.delete();
      writes.delete();
      b_pending.delete();
      r_index = -1;
      ar_waiting = 0;
    end else begin
      // Protocol checks on the master port
      if (ar_waiting && (!master_req.ar_valid || master_req.ar != ar_seen))
        fail("AR changed before its handshake");
      ar_waiting = master_req.ar_valid && !master_rsp.ar_ready;
      ar_seen = master_req.ar;

      if (master_req.ar_valid && master_rsp.ar_ready) begin
        automatic int unsigned bytes = 1 << master_req.ar.size;
        if ((master_req.ar.addr & 32'hfff) + bytes * (master_req.ar.len + 1) > 32'h1000 &&
            master_req.ar.burst == AxiBurstIncr)
          fail("read burst crosses 4 KB");
        // No I-cache read of a line that a write still owes its B response
        if (master_req.ar.id[3] == 1'b0) begin
          foreach (writes[i])
            if (write_covers(writes[i].ax, master_req.ar.addr)) fail("I-cache read passes a write");
          foreach (b_pending[i])
            if (write_covers(b_pending[i].ax, master_req.ar.addr))
              fail("I-cache read passes a write");
        end
        if (master_req.ar.id[3] == 1'b0) begin
          if (master_req.ar.len != 3 || master_req.ar.size != 4 ||
              master_req.ar.burst != AxiBurstWrap || master_req.ar.addr[3:0] != 0 ||
              master_req.ar.addr < DramBase)
            fail($sformatf("I-cache read request %p", master_req.ar));
        end
        begin
          automatic burst_t burst;
          burst.ax = master_req.ar;
          burst.beat = 0;
          burst.due = cycle + $urandom_range(latency_max);
          for (int unsigned beat = 0; beat <= master_req.ar.len && beat < 4; beat++)
            burst.data[beat] = mem_block(beat_addr(master_req.ar, beat) & ~32'hf);
          reads.push_back(burst);
        end
      end
      if (master_req.aw_valid && master_rsp.aw_ready) begin
        begin
          automatic burst_t burst;
          burst.ax = master_req.aw;
          burst.beat = 0;
          burst.due = 0;
          writes.push_back(burst);
        end
      end
      if (master_req.w_valid && master_rsp.w_ready) begin
        if (writes.size() == 0) fail("W beat without a write address");
        else begin
          automatic int unsigned addr = beat_addr(writes[0].ax, writes[0].beat);
          if (master_req.w.last != (writes[0].beat == writes[0].ax.len)) fail("WLAST");
          if ((addr & ~32'hf) >= CodeBase && (addr & ~32'hf) < CodeBase + (CodeBlocks << 4))
            stale[addr&~32'hf].push_back(mem_block(addr & ~32'hf));
          mem[addr&~32'hf] = master_req.w.data;
          if (writes[0].beat == writes[0].ax.len) begin
            b_pending.push_back(writes[0]);
            void'(writes.pop_front());
          end else writes[0].beat++;
        end
      end
      if (master_rsp.b_valid && master_req.b_ready) void'(b_pending.pop_front());
      if (master_rsp.r_valid && master_req.r_ready) begin
        if (reads[r_index].beat == reads[r_index].ax.len) begin
          reads.delete(r_index);
          r_index = -1;
        end else reads[r_index].beat++;
      end

      if (ar_pause != 0 && (cycle / ar_pause) % 2 == 0) master_rsp.ar_ready <= 1'b0;
      else master_rsp.ar_ready <= $urandom_range(99) < ready_percent;
      master_rsp.aw_ready <= $urandom_range(99) < ready_percent;
      // Write data is taken only once its address is in
      master_rsp.w_ready <= $urandom_range(99) < ready_percent && writes.size() != 0;
      master_rsp.b_valid <= b_pending.size() != 0;
      if (b_pending.size() != 0) master_rsp.b <= '{id: b_pending[0].ax.id, resp: AxiRespOkay};

      // A burst once started runs to its end, with random gaps
      if (r_index < 0) r_index = pick_read();
      if (r_index >= 0 && $urandom_range(99) >= r_gap_percent) begin
        automatic int unsigned addr = beat_addr(reads[r_index].ax, reads[r_index].beat) & ~32'hf;
        master_rsp.r_valid <= 1'b1;
        master_rsp.r.id <= reads[r_index].ax.id;
        master_rsp.r.data <= reads[r_index].data[reads[r_index].beat];
        master_rsp.r.last <= reads[r_index].beat == reads[r_index].ax.len;
        if (bad.exists(addr) && reads[r_index].ax.id[3] == 1'b0) begin
          master_rsp.r.resp <= AxiRespSlverr;
          master_rsp.r.data <= {4{32'hdead_beef}};
          error_beats[addr]++;
        end else begin
          master_rsp.r.resp <= AxiRespOkay;
        end
      end else begin
        master_rsp.r_valid <= 1'b0;
      end
    end
  end

  // D-CACHE STAND-IN
  // Random reads and writes in a data area with IDs 8 to 15, one of each
  // outstanding per ID, checked for count and routing.
  int dc_reads_open[8];
  int dc_beats_left[8];
  int dc_writes_open = 0;
  int dc_w_beats = 0;
  int dc_w_len[$];
  int dc_done = 0;
  bit dc_enable = 1;

  bit dc_ar_fire = 0;
  bit dc_aw_fire = 0;
  bit dc_w_fire = 0;

  always @(posedge clk) begin
    dc_ar_fire <= client_req[1].ar_valid && client_rsp[1].ar_ready;
    dc_aw_fire <= client_req[1].aw_valid && client_rsp[1].aw_ready;
    dc_w_fire <= client_req[1].w_valid && client_rsp[1].w_ready;
  end

  always @(negedge clk) begin
    if (dc_ar_fire) client_req[1].ar_valid = 1'b0;
    if (dc_aw_fire) client_req[1].aw_valid = 1'b0;
    if (dc_w_fire) client_req[1].w_valid = 1'b0;
  end

  always @(posedge clk) begin
    if (sys_rst_n) begin
      if (client_req[1].ar_valid && client_rsp[1].ar_ready) begin
        dc_reads_open[client_req[1].ar.id[2:0]]++;
        dc_beats_left[client_req[1].ar.id[2:0]] += client_req[1].ar.len + 1;
      end
      if (client_rsp[1].r_valid) begin
        automatic int id = client_rsp[1].r.id[2:0];
        if (client_rsp[1].r.id[3] != 1'b1 || dc_beats_left[id] == 0)
          fail($sformatf("D-cache got a read beat for ID %0d", client_rsp[1].r.id));
        else dc_beats_left[id]--;
        if (client_rsp[1].r.last) dc_reads_open[id]--;
        dc_done++;
      end
      if (client_rsp[1].b_valid) begin
        if (client_rsp[1].b.id[3] != 1'b1 || dc_writes_open == 0) fail("D-cache B response");
        else dc_writes_open--;
      end
      if (client_req[1].aw_valid && client_rsp[1].aw_ready) dc_writes_open++;
    end
  end

  always @(negedge clk) begin
    #1;
    if (sys_rst_n && dc_enable) begin
      if (!client_req[1].ar_valid && $urandom_range(99) < 10) begin
        automatic int id = $urandom_range(7);
        if (dc_reads_open[id] == 0) begin
          client_req[1].ar = '0;
          client_req[1].ar.id = 4'(8 + id);
          client_req[1].ar.addr = DataBase + ($urandom_range(1023) << 4);
          client_req[1].ar.len = 8'($urandom_range(3));
          client_req[1].ar.size = 3'd4;
          client_req[1].ar.burst = AxiBurstIncr;
          if (client_req[1].ar.addr[11:0] > 12'hfc0) client_req[1].ar.len = 0;
          client_req[1].ar_valid = 1'b1;
        end
      end
      if (!client_req[1].aw_valid && dc_w_len.size() == 0 && $urandom_range(99) < 5) begin
        client_req[1].aw = '0;
        client_req[1].aw.id = 4'(8 + $urandom_range(7));
        client_req[1].aw.addr = DataBase + ($urandom_range(1023) << 4);
        // Some writes land in the code, as code written through the D-cache
        if ($urandom_range(99) < 30) client_req[1].aw.addr = random_block();
        client_req[1].aw.len = 8'($urandom_range(3));
        if (client_req[1].aw.addr[11:0] > 12'hfc0) client_req[1].aw.len = 0;
        client_req[1].aw.size = 3'd4;
        client_req[1].aw.burst = AxiBurstIncr;
        client_req[1].aw_valid = 1'b1;
        dc_w_len.push_back(client_req[1].aw.len + 1);
        dc_w_beats = 0;
      end
      if (!client_req[1].w_valid && dc_w_len.size() != 0) begin
        client_req[1].w = '0;
        client_req[1].w.data = {$urandom, $urandom, $urandom, $urandom};
        client_req[1].w.strb = '1;
        dc_w_beats++;
        client_req[1].w.last = dc_w_beats == dc_w_len[0];
        client_req[1].w_valid = 1'b1;
        if (client_req[1].w.last) begin
          void'(dc_w_len.pop_front());
          dc_w_beats = 0;
        end
      end
    end
  end

  // FETCH DRIVER
  // Like fetch, a request that sees no answer is issued again after one
  // other request. Every answer is checked, whichever request it belongs to.
  typedef enum int {
    KindNone,
    KindWant,
    KindFiller
  } kind_e;

  addr_t want_addr = CodeBase;
  kind_e kind = KindNone;
  int stuck = 0;
  int answers = 0;
  int error_seen = 0;
  int fetch_enable = 1;
  int jump_percent = 20;
  int redirect_percent = 0;  // an unanswered request is given up, as on a fetch redirect
  int window_blocks = CodeBlocks;

  function automatic addr_t random_block();
    return CodeBase + ($urandom_range(window_blocks - 1) << 4);
  endfunction

  function automatic addr_t next_block(addr_t addr);
    addr_t next;
    next = addr + 16;
    if (next >= CodeBase + (window_blocks << 4)) next = CodeBase;
    return next;
  endfunction

  function automatic void check_answer(addr_t addr, mz_fetch_rsp_t rsp);
    int unsigned key = addr;
    if (rsp.bus_err != '0) begin
      if (rsp.bus_err != '1) fail($sformatf("partial bus_err at %h", addr));
      error_answers[key]++;
      error_seen++;
      if (!error_beats.exists(key) || error_answers[key] > error_beats[key])
        fail($sformatf("bus error at %h with no failed beat to match", addr));
      return;
    end
    if (rsp.data == mem_block(key)) return;
    foreach (stale[key][i]) if (rsp.data == stale[key][i]) return;
    fail($sformatf("data at %h: expected %h seen %h", addr, mem_block(key), rsp.data));
  endfunction

  always @(negedge clk) begin
    if (!rst_n) begin
      fetch_req = '0;
      kind = KindNone;
      stuck = 0;
    end else begin
      kind_e next_kind;
      next_kind = KindWant;
      if (fetch_req.valid && fetch_rsp.valid) check_answer(fetch_req.addr, fetch_rsp);
      if (kind == KindWant && fetch_refused) begin
        // Fetch runs on past a refused block until the trap redirects it
        refused_wants++;
        stuck = 0;
        if ($urandom_range(3) != 0) want_addr = next_block(want_addr);
        else want_addr = random_block();
      end else if (kind == KindWant && fetch_rsp.valid) begin
        answers++;
        stuck = 0;
        // After an error the bundle traps and the handler returns to it
        if (fetch_rsp.bus_err != '0 && $urandom_range(1) == 0) begin
        end else if ($urandom_range(99) < jump_percent) begin
          want_addr = random_block();
        end else begin
          want_addr = next_block(want_addr);
        end
      end else if (kind == KindWant) begin
        next_kind = KindFiller;
        if (redirect_percent != 0 && $urandom_range(99) < redirect_percent) begin
          want_addr = random_block();
          stuck = 0;
        end
      end
      stuck++;
      if (stuck == Watchdog) fail($sformatf("no answer for %h in %0d cycles", want_addr, Watchdog));
      fetch_req = '0;
      kind = KindNone;
      if (fetch_enable != 0 && $urandom_range(99) < 90) begin
        fetch_req.valid = 1'b1;
        kind = next_kind;
        fetch_req.addr = (next_kind == KindFiller) ? next_block(want_addr) : want_addr;
      end
    end
  end

  // MPU
  // Fetch registers its execute check of each request, and the cache reads
  // the result in the next cycle. The rule is modelled here from the MPU
  // microarchitecture note, apart from mz_mpu_check.
  int refused_wants = 0;
  int refused_misses = 0;
  int refused_prefetches = 0;
  int mpu_ar_checked = 0;
  bit mpu_checking = 0;

  function automatic bit fetch_allowed(addr_t addr);
    for (int r = MpuRegions - 1; r >= 0; r--) begin
      if (mpu_set[r].enable && addr[31:5] >= mpu_set[r].base && addr[31:5] <= mpu_set[r].limit)
        return mpu_user ? mpu_set[r].user[2] : mpu_set[r].supervisor[2];
    end
    return !mpu_user;
  endfunction

  function automatic mz_mpu_set_t open_set();
    mz_mpu_set_t set;
    set = '0;
    set[0] = '{enable: 1'b1, user: 3'b111, supervisor: 3'b111, base: '0, limit: '1};
    return set;
  endfunction

  // The code window is executable in both modes. Regions 1 to 12 take X away
  // from runs of 1 to 64 granules that start on any granule, so a line can be
  // half refused, and regions 13 and 14 give it back to a few granules.
  function automatic mz_mpu_set_t refusing_set();
    mz_mpu_set_t set;
    set = '0;
    set[0] = '{
        enable: 1'b1,
        user: 3'b111,
        supervisor: 3'b111,
        base: CodeBase[31:5],
        limit: 27'((CodeBase + (CodeBlocks << 4) - 1) >> 5)
    };
    for (int r = 1; r < 15; r++) begin
      int unsigned first;
      int unsigned grains;
      first = (CodeBase >> 5) + $urandom_range(CodeBlocks / 2 - 1);
      grains = (r < 13) ? $urandom_range(1, 64) : $urandom_range(1, 8);
      set[r].enable = 1'b1;
      set[r].base = 27'(first);
      set[r].limit = 27'(first + grains - 1);
      set[r].user = (r < 13) ? 3'b011 : 3'b111;
      set[r].supervisor = (r < 13) ? {$urandom_range(1) == 1, 2'b11} : 3'b111;
    end
    return set;
  endfunction

  always @(posedge clk) begin
    fetch_refused <= rst_n && fetch_req.valid && !fetch_allowed(fetch_req.addr);
  end

  // Every I-cache read must start at a block whose fetch is allowed, and a
  // prefetch must cover only allowed granules.
  always @(posedge clk) begin
    if (rst_n && mpu_checking && client_req[0].ar_valid && client_rsp[0].ar_ready) begin
      automatic addr_t addr = client_req[0].ar.addr;
      mpu_ar_checked++;
      if (client_req[0].ar.id[2] == 1'b0 && !fetch_allowed(addr))
        fail($sformatf("demand read at %h, whose fetch the MPU refuses", addr));
      if (client_req[0].ar.id[2] == 1'b1 &&
          (!fetch_allowed(addr & ~32'h3f) || !fetch_allowed((addr & ~32'h3f) + 32)))
        fail($sformatf("prefetch of line %h, which holds a refused granule", addr & ~32'h3f));
    end
    if (rst_n && mpu_checking && dut.miss && fetch_refused) refused_misses++;
    if (rst_n && mpu_checking && dut.prefetch_compare_q && !dut.prefetch_compare_allow_q)
      refused_prefetches++;
  end

  // Fetch stops and the cache drains before the set or the mode changes, so
  // no read checked against the old set is presented after it.
  task automatic mpu_switch(mz_mpu_set_t set, logic user);
    int waited = 0;
    mpu_checking = 0;
    fetch_enable = 0;
    wait_cycles(50);
    while (!idle && waited < 2000) begin
      @(negedge clk);
      waited++;
    end
    if (!idle) fail("cache not idle before an MPU switch");
    mpu_set = set;
    mpu_user = user;
    wait_cycles(5);
    fetch_enable = 1;
    mpu_checking = 1;
  endtask

  // CORE REGISTER ACCESS
  task automatic creg_write(logic [15:0] offset, word_t data);
    @(negedge clk);
    creg_req = '{valid: 1'b1, we: 1'b1, offset: offset, wdata: data};
    @(negedge clk);
    creg_req = '0;
  endtask

  task automatic creg_read(logic [15:0] offset, output word_t data, output logic err);
    @(negedge clk);
    creg_req = '{valid: 1'b1, we: 1'b0, offset: offset, wdata: '0};
    #1;
    data = creg_rsp.rdata;
    err = creg_rsp.err;
    @(negedge clk);
    creg_req = '0;
  endtask

  // STALE VALUES
  // An invalidate ends with the fetch invalidate pulse. From then on only the
  // current contents of the covered blocks may be returned.
  int invals_seen = 0;

  always @(posedge clk) begin
    if (rst_n && fetch_inval.valid) begin
      foreach (stale[key]) begin
        if (key >= fetch_inval.base - (fetch_inval.base & 63) && key <= fetch_inval.limit)
          stale[key].delete();
      end
      invals_seen++;
    end
  end

  // COMMIT STAGE
  // The refetch is answered after a random wait, as at a bundle boundary, and
  // only after a fetch invalidate.
  int refetches = 0;
  int unsigned refetch_wait = 0;

  always @(posedge clk) begin
    refetch_done <= 1'b0;
    if (rst_n && refetch_req && !refetch_done) begin
      if (refetches >= invals_seen) fail("refetch asked for without a fetch invalidate");
      if (refetch_wait == 0) begin
        refetch_done <= 1'b1;
        refetches++;
        refetch_wait <= $urandom_range(6);
      end else begin
        refetch_wait <= refetch_wait - 1;
      end
    end
  end

  // Replace a run of blocks, as a DMA or the D-cache would
  task automatic rewrite(addr_t base, int unsigned blocks);
    for (int unsigned index = 0; index < blocks; index++) begin
      int unsigned key = base + (index << 4);
      stale[key].push_back(mem_block(key));
      mem[key] = {$urandom, $urandom, $urandom, $urandom};
    end
  endtask

  task automatic wait_cycles(int n);
    repeat (n) @(negedge clk);
  endtask

  task automatic core_invalidate(addr_t base, word_t len);
    word_t busy;
    logic err;
    int waited = 0;
    int refetches_before;
    creg_write(RegIcInvAddr, base);
    creg_write(RegIcInvLen, len);
    refetches_before = refetches;
    creg_write(RegIcInvCtrl, 32'd1);
    do begin
      creg_read(RegIcInvCtrl, busy, err);
      waited++;
    end while (busy[0] && waited < 1000);
    if (busy[0]) fail("range invalidate never ended");
    else if (len != 0 && refetches == refetches_before) fail("BUSY fell before the refetch");
  endtask

  task automatic seq_invalidate(addr_t base, addr_t limit);
    int waited = 0;
    int refetches_before = refetches;
    @(negedge clk);
    seq_inval = '{valid: 1'b1, base: base, limit: limit};
    while (!seq_inval_done && waited < 1000) begin
      @(posedge clk);
      #1;
      waited++;
    end
    @(negedge clk);
    seq_inval = '0;
    if (waited >= 1000) fail("sequencer invalidate never ended");
    else if (refetches == refetches_before) fail("sequencer invalidate ended before the refetch");
  endtask

  // VICTIM CHECKS
  // A victim is never a locked, converted or released way, and a converted
  // way never gains a valid line.
  always @(posedge clk) begin
    if (rst_n) begin
      if (dut.alloc_any && dut.alloc_victim.found) begin
        automatic int unsigned way = dut.alloc_victim.way;
        if (dut.lock[way] || dut.converted[way] || release_ways[way])
          fail($sformatf("way %0d chosen as victim while locked, converted or released", way));
      end
      for (int unsigned set = 0; set < 128; set++) begin
        if ((dut.valid_q[set] & dut.converted) != '0)
          fail($sformatf("valid line in a converted way of set %0d", set));
      end
    end
  end

  // REGION 4 MODEL
  block_t region4[int unsigned];

  task automatic region4_traffic(int unsigned ways, int n);
    for (int i = 0; i < n; i++) begin
      int unsigned offset = $urandom_range(ways * 512 - 1) << 4;
      @(negedge clk);
      region4_req = '0;
      region4_req.valid = 1'b1;
      region4_req.offset = offset[14:4];
      if ($urandom_range(1) == 0 || !region4.exists(offset)) begin
        region4_req.we = 1'b1;
        region4_req.wdata = {$urandom, $urandom, $urandom, $urandom};
        region4[offset] = region4_req.wdata;
        @(negedge clk);
        region4_req = '0;
      end else begin
        @(negedge clk);
        region4_req = '0;
        if (region4_rdata != region4[offset]) fail($sformatf("region 4 offset %h", offset));
      end
    end
  endtask

  task automatic repart(int unsigned ways);
    logic [NumWays-1:0] change;
    int waited = 0;
    change = '0;
    for (int unsigned way = 1; way < NumWays; way++) begin
      if (((NumWays - way) <= ways) != ((NumWays - way) <= itcm_ways)) change[way] = 1'b1;
    end
    if (change == '0) return;
    @(negedge clk);
    release_ways = change;
    while (!release_done && waited < 2000) begin
      @(negedge clk);
      waited++;
    end
    if (waited >= 2000) fail("way release never ended");
    itcm_ways = 2'(ways);
    @(negedge clk);
    release_ways = '0;
    region4.delete();
  endtask

  // SCENARIO
  int unsigned seed;

  initial begin
    word_t value;
    logic err;

    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    $display("tb_icache: seed %0d", seed);

    fetch_req = '0;
    creg_req = '0;
    seq_inval = '0;
    itcm_ways = '0;
    release_ways = '0;
    region4_req = '0;
    quiesce = 1'b0;
    mpu_set = open_set();
    client_req[1] = '0;
    client_req[1].r_ready = 1'b1;
    client_req[1].b_ready = 1'b1;
    for (int i = 0; i < 8; i++) begin
      dc_reads_open[i] = 0;
      dc_beats_left[i] = 0;
    end

    repeat (3) @(negedge clk);
    sys_rst_n = 1'b1;
    rst_n = 1'b1;

    // Warm-up and mixed traffic
    wait_cycles(4000);

    // Registers
    creg_read(RegIcLock, value, err);
    if (err || value != 0) fail("IC_LOCK reset value");
    creg_read(16'h3010, value, err);
    if (!err) fail("reserved offset answered without an error");

    // Code rewritten and invalidated by the core, in mid-traffic
    for (int round = 0; round < 40; round++) begin
      addr_t base;
      int unsigned blocks;
      base = (round % 2 == 0 ? want_addr : random_block()) & ~32'h3f;
      blocks = $urandom_range(1, 300);
      if (base + (blocks << 4) > CodeBase + (CodeBlocks << 4)) blocks = 4;
      rewrite(base, blocks);
      if (round % 2 == 1) wait_cycles($urandom_range(0, 300));
      if (round % 3 == 2) seq_invalidate(base, base + (blocks << 4) - 1);
      else core_invalidate(base, blocks << 4);
      wait_cycles($urandom_range(0, 500));
    end

    // A tight loop over a few lines while they are rewritten and invalidated
    window_blocks = 16;
    jump_percent = 5;
    for (int round = 0; round < 8; round++) begin
      wait_cycles(200);
      rewrite(want_addr & ~32'h3f, 4);
      core_invalidate(want_addr & ~32'h3f, 64);
    end
    window_blocks = CodeBlocks;
    jump_percent = 20;

    // Whole-cache invalidate
    rewrite(CodeBase, CodeBlocks);
    core_invalidate(32'h8000_0000, 32'h8000_0000);
    wait_cycles(3000);

    // Way locking, with only way 0 taking new lines and then none
    creg_write(RegIcLock, 32'he);
    wait_cycles(3000);
    creg_write(RegIcLock, 32'hf);
    wait_cycles(3000);
    creg_write(RegIcLock, 32'h0);

    // AXI errors on some blocks, then repaired
    for (int i = 0; i < 80; i++) bad[random_block()] = 1;
    wait_cycles(6000);
    bad.delete();
    wait_cycles(3000);

    // Pauses on the read address channel and fetch redirects, so that a demand
    // miss finds both buffers taken while a prefetch is not presented yet
    core_invalidate(32'h8000_0000, 32'h8000_0000);
    ar_pause = 60;
    redirect_percent = 10;
    wait_cycles(8000);
    ar_pause = 0;
    redirect_percent = 0;

    // MPU refusals in user and then supervisor mode, from a cold cache
    begin
      mz_mpu_set_t set;
      set = refusing_set();
      mpu_switch(set, 1'b1);
      core_invalidate(32'h8000_0000, 32'h8000_0000);
      wait_cycles(5000);
      mpu_switch(set, 1'b0);
      core_invalidate(32'h8000_0000, 32'h8000_0000);
      wait_cycles(5000);
      mpu_switch(open_set(), 1'b0);
      mpu_checking = 0;
    end

    // Way conversion with traffic on both sides
    for (int step = 0; step < 6; step++) begin
      int unsigned ways;
      ways = $urandom_range(0, 3);
      repart(ways);
      if (ways != 0) region4_traffic(ways, 400);
      wait_cycles(500);
    end
    repart(0);

    // Under quiesce the cache must become idle and start nothing new
    @(negedge clk);
    quiesce = 1'b1;
    dc_enable = 0;
    begin
      int waited = 0;
      while (!idle && waited < 1000) begin
        @(negedge clk);
        waited++;
      end
      if (!idle) fail("not idle under quiesce");
      wait_cycles(100);
      if (!idle) fail("a fill started under quiesce");
    end

    // Core reset in mid-traffic after the quiesce, region 4 kept
    repart(2);
    region4_traffic(2, 200);
    @(negedge clk);
    rst_n = 1'b0;
    @(negedge clk);
    rst_n = 1'b1;
    quiesce = 1'b0;
    dc_enable = 1;
    region4_traffic(2, 200);
    repart(0);
    wait_cycles(Cycles - cycle > 0 ? Cycles - cycle : 0);

    fetch_enable = 0;
    dc_enable = 0;
    wait_cycles(300);

    $display("tb_icache: %0d answers (%0d from the ways), %0d error answers, %0d prefetches",
             answers, ram_answers, error_seen, prefetches);
    $display("tb_icache: %0d prefetches withdrawn, %0d invalidates, %0d D-cache beats", withdrawals,
             invals_seen, dc_done);
    $display("tb_icache: %0d refused fetches, %0d refused misses, %0d refused prefetches, %0d reads checked",
             refused_wants, refused_misses, refused_prefetches, mpu_ar_checked);
    if (error_seen == 0) fail("no error answer was seen");
    if (prefetches == 0 || ram_answers == 0) fail("no prefetch or no answer from the ways");
    if (answers < 5000) fail($sformatf("only %0d answers", answers));
    if (invals_seen < 20) fail($sformatf("only %0d invalidates", invals_seen));
    if (withdrawals == 0) fail("no prefetch was withdrawn");
    if (refused_misses == 0 || refused_prefetches == 0 || mpu_ar_checked == 0)
      fail("the MPU phase refused no miss or no prefetch, or checked no read");
    if (errors == 0) $display("tb_icache: PASSED");
    else $display("tb_icache: FAILED with %0d errors", errors);
    $finish(errors != 0);
  end

  int ram_answers = 0;
  int prefetches = 0;
  int withdrawals = 0;

  always @(posedge clk) begin
    cycle++;
    if (rst_n && dut.way_hit != '0) ram_answers++;
    if (rst_n && dut.prefetch_alloc) prefetches++;
    if (rst_n && dut.demand_alloc && dut.buffer_valid[dut.demand_idx] &&
        dut.buffer_prefetch[dut.demand_idx] && dut.u_fill.buffer_ar_q[dut.demand_idx])
      withdrawals++;
  end

endmodule
