// Unit testbench of mz_dcache with a bundle driver, a byte model and a random AXI memory.
module tb_dcache;
  import mz_pkg::*;

  localparam mz_cfg_t Cfg = MzDefaultCfg;
  localparam int unsigned NumPoolLines = 24;
  localparam int unsigned NumRefusedLines = 4;
  localparam int unsigned SbDepth = 6;
  localparam int unsigned ReplayLimit = 40;
  localparam int unsigned IdleLimit = 20000;
  localparam int unsigned Watchdog = 400000;
  localparam logic [15:0] RegStart = 16'h3800;
  localparam logic [15:0] RegEnd = 16'h3804;
  localparam logic [15:0] RegCmd = 16'h3808;
  localparam logic [15:0] RegStatus = 16'h380C;
  localparam logic [15:0] RegErr = 16'h3810;
  localparam logic [15:0] RegErrAddr = 16'h3814;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #5 clk = ~clk;

  // DUT
  mz_dc_load_req_t  [NumMemSlots-1:0] load_req;
  mz_dc_load_rsp_t  [NumMemSlots-1:0] load_rsp;
  mz_dc_store_req_t                   store_req;
  logic                               store_gnt;
  logic                               flush;
  logic                               replay;
  logic                               commit = 1'b0;
  logic                               replay_wait;
  logic                               clean_all;
  logic                               idle;
  mz_creg_req_t                       creg_req;
  mz_creg_rsp_t                       creg_rsp;
  mz_axi128_req_t                     axi_req;
  mz_axi128_rsp_t                     axi_rsp;
  logic                               irq;
  logic             [NumMemSlots-1:0] load_use = '1;

  mz_dcache #(
      .Cfg(Cfg)
  ) dut (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .load_req_i   (load_req),
      .load_rsp_o   (load_rsp),
      .load_use_i   (load_use),
      .store_req_i  (store_req),
      .store_gnt_o  (store_gnt),
      .flush_i      (flush),
      .replay_i     (replay),
      .commit_i     (commit),
      .replay_wait_o(replay_wait),
      .clean_all_i  (clean_all),
      .idle_o       (idle),
      .creg_req_i   (creg_req),
      .creg_rsp_o   (creg_rsp),
      .axi_req_o    (axi_req),
      .axi_rsp_i    (axi_rsp),
      .bus_err_irq_o(irq)
  );

  // CHECKING
  int unsigned errors = 0;
  int unsigned cycle = 0;
  int unsigned seed = 1;

  function automatic void fail(string msg);
    errors++;
    if (errors <= 20) $display("tb_dcache: ERROR cycle %0d: %s", cycle, msg);
  endfunction

  always @(posedge clk) cycle <= cycle + 1;

  // Loads answered from an MSHR line buffer, counted to show the path is used
  int unsigned forwarded = 0;

  always @(posedge clk) begin
    if (rst_n) forwarded += dut.lookup_forward[0] && dut.lookup_valid_q[0];
  end

  // MEMORY MODEL
  // dram holds what the AXI memory holds, arch what the program has stored.
  // history keeps every value a byte has had in program order, so a
  // write-back that carries an older value than the last one is caught.
  logic [7:0] dram[addr_t];
  logic [7:0] arch[addr_t];
  logic [7:0] history[addr_t][$];
  int unsigned written_index[addr_t];
  addr_t pool[NumPoolLines];
  addr_t refused_pool[NumRefusedLines];
  bit refused_line[addr_t];  // loaded only with load_use_i low, never on the bus
  bit read_bad[addr_t];  // fills of these lines fail
  bit write_bad[addr_t];  // write-backs of these lines fail
  int unsigned stores_to_read_bad = 0;

  function automatic logic [7:0] initial_byte(addr_t addr);
    return 8'(addr[7:0] ^ addr[15:8] ^ 8'h5A);
  endfunction

  function automatic logic [7:0] dram_byte(addr_t addr);
    if (!dram.exists(addr)) begin
      dram[addr] = initial_byte(addr);
    end
    return dram[addr];
  endfunction

  function automatic logic [7:0] arch_byte(addr_t addr);
    if (!arch.exists(addr)) begin
      arch[addr] = dram_byte(addr);
      history[addr].push_back(arch[addr]);
      written_index[addr] = 0;
    end
    return arch[addr];
  endfunction

  function automatic addr_t line_of(addr_t addr);
    return {addr[31:6], 6'd0};
  endfunction

  function automatic bit line_excluded(addr_t addr);
    return read_bad.exists(line_of(addr)) || write_bad.exists(line_of(addr));
  endfunction

  // A byte written back must be its last value or a newer one
  function automatic void check_write_back(addr_t addr, logic [7:0] value);
    int unsigned k;
    bit found;
    void'(arch_byte(addr));
    found = 1'b0;
    for (k = written_index[addr]; k < history[addr].size(); k++) begin
      if (history[addr][k] == value) begin
        found = 1'b1;
        break;
      end
    end
    if (!found) begin
      fail($sformatf(
           "write-back of %08x carries %02x, not the last value written or a newer one", addr, value
           ));
    end else begin
      written_index[addr] = k;
    end
  endfunction

  // AXI MEMORY
  typedef struct {
    logic [3:0]  id;
    addr_t       addr;
    int unsigned beat;
    int unsigned ready_at;
    bit          failed;
  } read_t;

  typedef struct {
    logic [3:0]  id;
    addr_t       addr;
    int unsigned beat;
    bit          data_done;
    int unsigned ready_at;
    bit          failed;
  } write_t;

  read_t reads[$];
  write_t writes[$];
  int unsigned latency_max = 12;
  int unsigned ready_percent = 70;
  int unsigned read_bursts = 0;
  int unsigned write_bursts = 0;
  int unsigned read_errors = 0;
  int unsigned write_errors = 0;
  mz_axi128_req_t axi_req_prev;
  mz_axi128_rsp_t axi_rsp_prev;
  int r_pick = -1;
  int b_pick = -1;

  function automatic bit chance(int unsigned percent);
    return ($urandom % 100) < percent;
  endfunction

  function automatic bit read_of_line(addr_t line);
    foreach (reads[i]) if (line_of(reads[i].addr) == line) return 1'b1;
    return 1'b0;
  endfunction

  function automatic bit write_of_line(addr_t line);
    foreach (writes[i]) if (line_of(writes[i].addr) == line) return 1'b1;
    return 1'b0;
  endfunction

  always @(negedge clk) begin
    if (!rst_n) begin
      axi_rsp <= '0;
      r_pick = -1;
      b_pick = -1;
      reads.delete();
      writes.delete();
    end else begin
      mz_axi128_rsp_t rsp;
      rsp = '0;
      rsp.ar_ready = chance(ready_percent);
      rsp.aw_ready = chance(ready_percent);
      rsp.w_ready = chance(ready_percent);

      // R beats of any read whose latency has passed, interleaved across IDs
      r_pick = -1;
      foreach (reads[i]) begin
        if (reads[i].ready_at <= cycle && (r_pick < 0 || chance(40))) r_pick = i;
      end
      if (r_pick >= 0 && chance(ready_percent)) begin
        addr_t base;
        base = {reads[r_pick].addr[31:6], 6'd0} |
            32'(((reads[r_pick].addr[5:4] + reads[r_pick].beat) % 4) * 16);
        rsp.r_valid = 1'b1;
        rsp.r.id = reads[r_pick].id;
        rsp.r.last = reads[r_pick].beat == 3;
        rsp.r.resp = reads[r_pick].failed && reads[r_pick].beat == 1 ? AxiRespSlverr : AxiRespOkay;
        for (int b = 0; b < 16; b++) rsp.r.data[b*8+:8] = dram_byte(base + 32'(b));
      end else begin
        r_pick = -1;
      end

      b_pick = -1;
      foreach (writes[i]) begin
        if (writes[i].data_done && writes[i].ready_at <= cycle && b_pick < 0) b_pick = i;
      end
      if (b_pick >= 0 && chance(ready_percent)) begin
        rsp.b_valid = 1'b1;
        rsp.b.id = writes[b_pick].id;
        rsp.b.resp = writes[b_pick].failed ? AxiRespSlverr : AxiRespOkay;
      end else begin
        b_pick = -1;
      end
      axi_rsp <= rsp;
    end
  end

  always @(posedge clk) begin
    if (rst_n) begin
      // Valid held until ready, with a stable payload
      if (axi_req_prev.ar_valid && !axi_rsp_prev.ar_ready &&
          !(axi_req.ar_valid && axi_req.ar == axi_req_prev.ar))
        fail("AR dropped or changed before ready");
      if (axi_req_prev.aw_valid && !axi_rsp_prev.aw_ready &&
          !(axi_req.aw_valid && axi_req.aw == axi_req_prev.aw))
        fail("AW dropped or changed before ready");
      if (axi_req_prev.w_valid && !axi_rsp_prev.w_ready &&
          !(axi_req.w_valid && axi_req.w == axi_req_prev.w))
        fail("W dropped or changed before ready");

      if (axi_req.ar_valid && refused_line.exists(line_of(axi_req.ar.addr)))
        fail($sformatf("AR of refused line %08x", axi_req.ar.addr));
      if (axi_req.aw_valid && refused_line.exists(line_of(axi_req.aw.addr)))
        fail($sformatf("AW of refused line %08x", axi_req.aw.addr));

      if (axi_req.ar_valid && axi_rsp.ar_ready) begin
        read_t rd;
        if (axi_req.ar.id < 8 || axi_req.ar.id > 11) fail($sformatf("ARID %0d", axi_req.ar.id));
        if (axi_req.ar.len != 3 || axi_req.ar.size != 4 || axi_req.ar.burst != AxiBurstWrap ||
            axi_req.ar.addr[3:0] != 0 || axi_req.ar.addr < DramBase) begin
          fail($sformatf("read burst form at %08x", axi_req.ar.addr));
        end
        foreach (reads[i]) if (reads[i].id == axi_req.ar.id) fail("two reads on one ID");
        if (write_of_line(line_of(axi_req.ar.addr))) begin
          fail($sformatf("read of %08x while its write-back has no response", axi_req.ar.addr));
        end
        rd.id = axi_req.ar.id;
        rd.addr = axi_req.ar.addr;
        rd.beat = 0;
        rd.ready_at = cycle + 1 + $urandom % latency_max;
        rd.failed = read_bad.exists(line_of(axi_req.ar.addr));
        reads.push_back(rd);
        read_bursts++;
      end

      if (axi_req.aw_valid && axi_rsp.aw_ready) begin
        write_t wr;
        if (axi_req.aw.id < 12 || axi_req.aw.id > 13) fail($sformatf("AWID %0d", axi_req.aw.id));
        if (axi_req.aw.len != 3 || axi_req.aw.size != 4 || axi_req.aw.burst != AxiBurstIncr ||
            axi_req.aw.addr[5:0] != 0 || axi_req.aw.addr < DramBase) begin
          fail($sformatf("write burst form at %08x", axi_req.aw.addr));
        end
        foreach (writes[i]) if (writes[i].id == axi_req.aw.id) fail("two writes on one ID");
        if (read_of_line(axi_req.aw.addr)) fail("write-back of a line with a read outstanding");
        wr.id = axi_req.aw.id;
        wr.addr = axi_req.aw.addr;
        wr.beat = 0;
        wr.data_done = 1'b0;
        wr.ready_at = 0;
        wr.failed = write_bad.exists(axi_req.aw.addr);
        writes.push_back(wr);
        write_bursts++;
      end

      if (axi_req.w_valid && axi_rsp.w_ready) begin
        int target;
        target = -1;
        foreach (writes[i]) if (!writes[i].data_done && target < 0) target = i;
        if (target < 0) begin
          fail("W beat without an open AW");
        end else begin
          addr_t base;
          base = writes[target].addr + 32'(writes[target].beat * 16);
          if (axi_req.w.strb != '1) fail("write-back with a partial strobe");
          if (axi_req.w.last != (writes[target].beat == 3)) fail("WLAST on the wrong beat");
          for (int b = 0; b < 16; b++) begin
            if (!writes[target].failed) begin
              if (!line_excluded(base + 32'(b)))
                check_write_back(base + 32'(b), axi_req.w.data[b*8+:8]);
              dram[base+32'(b)] = axi_req.w.data[b*8+:8];
            end
          end
          writes[target].beat++;
          if (writes[target].beat == 4) begin
            writes[target].data_done = 1'b1;
            writes[target].ready_at  = cycle + 1 + $urandom % latency_max;
          end
        end
      end

      if (r_pick >= 0) begin
        if (!axi_req.r_ready) fail("R not ready");
        if (axi_rsp.r.resp != AxiRespOkay && reads[r_pick].beat == 1) read_errors++;
        reads[r_pick].beat++;
        if (reads[r_pick].beat == 4) reads.delete(r_pick);
      end
      if (b_pick >= 0) begin
        if (!axi_req.b_ready) fail("B not ready");
        if (writes[b_pick].failed) write_errors++;
        writes.delete(b_pick);
      end
    end
    axi_req_prev <= axi_req;
    axi_rsp_prev <= axi_rsp;
  end

  // STORE BUFFER OF THE DRIVER
  typedef struct {
    addr_t      addr;  // 8-byte row
    dword_t     data;
    logic [7:0] be;
  } store_t;

  store_t sb[$];

  always @(negedge clk) begin
    store_req <= '0;
    if (rst_n && sb.size() > 0) begin
      store_req.valid <= 1'b1;
      store_req.addr <= sb[0].addr;
      store_req.wdata <= sb[0].data;
      store_req.be <= sb[0].be;
    end
  end

  always @(posedge clk) begin
    if (rst_n && store_req.valid && store_gnt) begin
      void'(sb.pop_front());
    end
  end

  function automatic bit sb_covers(addr_t addr);
    foreach (sb[i]) begin
      if (sb[i].addr == {addr[31:3], 3'd0} && sb[i].be[addr[2:0]]) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic void commit_store(addr_t addr, int size_log);
    store_t st;
    st.addr = {addr[31:3], 3'd0};
    st.be   = 8'(((1 << (1 << size_log)) - 1) << addr[2:0]);
    st.data = '0;
    for (int b = 0; b < 8; b++) begin
      if (st.be[b]) begin
        logic [7:0] value;
        value = 8'($urandom);
        st.data[b*8+:8] = value;
        void'(arch_byte(st.addr + 32'(b)));
        arch[st.addr+32'(b)] = value;
        history[st.addr+32'(b)].push_back(value);
      end
    end
    if (read_bad.exists(line_of(addr))) stores_to_read_bad++;
    sb.push_back(st);
  endfunction

  // BUNDLE DRIVER
  int unsigned loads_done = 0;
  int unsigned loads_hit_first = 0;
  int unsigned replays = 0;
  int unsigned load_traps = 0;
  int unsigned refused_loads = 0;
  int unsigned refused_beside_miss = 0;
  int unsigned abandons = 0;
  int unsigned walks = 0;
  int unsigned irqs = 0;

  function automatic addr_t random_addr(int size_log);
    addr_t line;
    line = pool[$urandom%NumPoolLines];
    return line | (32'($urandom % 64) & ~32'((1 << size_log) - 1));
  endfunction

  task automatic idle_cycle();
    @(negedge clk);
    load_req <= '0;
    flush <= 1'b0;
    replay <= 1'b0;
    commit <= 1'b0;
    creg_req <= '0;
  endtask

  // Register access on the core-local bus, answered in the same cycle
  task automatic creg_access(logic [15:0] offset, bit we, word_t wdata, output word_t rdata);
    @(negedge clk);
    load_req <= '0;
    flush <= 1'b0;
    replay <= 1'b0;
    commit <= 1'b0;
    creg_req.valid <= 1'b1;
    creg_req.we <= we;
    creg_req.offset <= offset;
    creg_req.wdata <= wdata;
    #1;
    if (creg_rsp.err) fail($sformatf("register %04x answered as reserved", offset));
    rdata = creg_rsp.rdata;
  endtask

  // One bundle of one or two loads, replayed on a miss, trapped on an error
  task automatic run_loads(int count, bit may_abandon);
    addr_t addr    [NumMemSlots];
    int    size_log[NumMemSlots];
    bit    refused [NumMemSlots];
    bit    done;
    int    tries;
    for (int s = 0; s < NumMemSlots; s++) refused[s] = 1'b0;
    for (int s = 0; s < count; s++) begin
      size_log[s] = $urandom % 4;
      addr[s] = random_addr(size_log[s]);
    end

    // A load that the MPU refuses, alone or beside an allowed one
    if (may_abandon && chance(8)) begin
      int s;
      s = $urandom % count;
      refused[s] = 1'b1;
      addr[s] = refused_pool[$urandom%NumRefusedLines] |
          (32'($urandom % 64) & ~32'((1 << size_log[s]) - 1));
    end
    done  = 1'b0;
    tries = 0;
    while (!done) begin
      bit granted[NumMemSlots];
      bit miss[NumMemSlots];
      bit err[NumMemSlots];
      dword_t data[NumMemSlots];
      bit all_granted;
      bit [7:0] buffered[NumMemSlots];  // bytes a buffered store held at EX1
      for (int s = 0; s < NumMemSlots; s++) begin
        granted[s] = s >= count;
        buffered[s] = '0;
        miss[s] = 1'b0;
        err[s] = 1'b0;
      end

      // EX1 and held EX2 replays until every slot is granted
      all_granted = 1'b0;
      while (!all_granted) begin
        bit wanted[NumMemSlots];
        @(negedge clk);
        flush <= 1'b0;
        replay <= 1'b0;
        commit <= 1'b0;
        creg_req <= '0;
        for (int s = 0; s < NumMemSlots; s++) begin
          wanted[s] = !granted[s];
          load_use[s] <= !refused[s];
          load_req[s].valid <= wanted[s];
          load_req[s].addr <= {addr[s][31:3], 3'd0};
          load_req[s].be <= 8'(((1 << (1 << size_log[s])) - 1) << addr[s][2:0]);
        end
        #1;
        // A store granted in the load's EX2 cycle leaves the buffer before
        // the data is checked, so the bytes it covers are taken at EX1.
        for (int s = 0; s < NumMemSlots; s++) begin
          if (wanted[s] && load_rsp[s].gnt) begin
            granted[s] = 1'b1;
            for (int b = 0; b < (1 << size_log[s]); b++) begin
              buffered[s][b] = sb_covers(addr[s] + 32'(b));
            end
          end
        end
        all_granted = granted[0] && granted[1];
        @(negedge clk);
        load_req <= '0;
        #1;
        for (int s = 0; s < NumMemSlots; s++) begin
          if (wanted[s] && granted[s]) begin
            if (!load_rsp[s].rvalid) fail("granted load without rvalid");
            miss[s] = !load_rsp[s].hit && !load_rsp[s].err;
            err[s]  = load_rsp[s].err;
            if (load_rsp[s].hit && load_rsp[s].err) fail("load both hits and fails");
            if (refused[s] && (load_rsp[s].hit || load_rsp[s].err))
              fail($sformatf("refused line %08x found in the cache or an MSHR", addr[s]));
            data[s] = load_rsp[s].rdata;
          end
        end
        // The EX2 cycle above doubles as the next EX1 cycle
        if (!all_granted) begin
          @(posedge clk);
        end
      end

      // Commit decision in the order of the slots. A refused slot traps and
      // never replays, and a replay of slot 1 comes before a trap of slot 2.
      if (refused[0] || (count > 1 && refused[1] && !miss[0] && !err[0])) begin
        refused_loads++;
        if (refused[0] && count > 1 && miss[1]) refused_beside_miss++;
        flush  <= 1'b1;
        replay <= 1'b0;
        done = 1'b1;
      end else if ((count > 0 && err[0]) || (count > 1 && !miss[0] && err[1])) begin
        int s;
        s = err[0] ? 0 : 1;
        if (!read_bad.exists(line_of(addr[s])))
          fail($sformatf("LOAD_BUS on good line %08x", addr[s]));
        load_traps++;
        flush  <= 1'b1;
        replay <= 1'b0;
        done = 1'b1;
      end else if (miss[0] || miss[1]) begin
        replays++;
        tries++;
        flush  <= 1'b1;
        replay <= 1'b1;
        if (tries > ReplayLimit) begin
          fail($sformatf("load of %08x replayed %0d times", addr[miss[0]?0 : 1], tries));
          done = 1'b1;
        end else if (may_abandon && chance(10)) begin
          // An interrupt takes the core elsewhere before the bundle runs again
          @(negedge clk);
          flush  <= 1'b1;
          replay <= 1'b0;
          abandons++;
          done = 1'b1;
        end else begin
          int unsigned waited;
          waited = 0;
          @(negedge clk);
          flush  <= 1'b0;
          replay <= 1'b0;
          #1;
          while (replay_wait) begin
            @(negedge clk);
            #1;
            waited++;
            if (waited > IdleLimit) begin
              fail("issue waits forever after a replay");
              break;
            end
          end
          repeat ($urandom % 5) @(negedge clk);
        end
      end else begin
        if (tries == 0) loads_hit_first++;
        for (int s = 0; s < count; s++) begin
          for (int b = 0; b < (1 << size_log[s]); b++) begin
            addr_t a;
            a = addr[s] + 32'(b);
            if (!line_excluded(
                    a
                ) && !buffered[s][b] && data[s][(addr[s][2:0]+b)*8+:8] !== arch_byte(
                    a
                )) begin
              fail($sformatf(
                   "load of %08x read %02x, expected %02x",
                   a,
                   data[s][(addr[s][2:0]+b)*8+:8],
                   arch_byte(
                       a
                   )
                   ));
            end
          end
          loads_done++;
        end
        commit <= 1'b1;
        done = 1'b1;
      end
    end
    @(negedge clk);
    flush  <= 1'b0;
    replay <= 1'b0;
    commit <= 1'b0;
    load_use <= '1;
  endtask

  task automatic run_store();
    int size_log;
    size_log = $urandom % 4;
    while (sb.size() >= SbDepth) idle_cycle();
    commit_store(random_addr(size_log), size_log);
    idle_cycle();
    commit <= 1'b1;
  endtask

  task automatic drain_sb();
    int unsigned waited;
    waited = 0;
    while (sb.size() > 0 && waited < IdleLimit) begin
      idle_cycle();
      waited++;
    end
    if (sb.size() > 0) fail("store buffer never drains");
  endtask

  task automatic wait_walk();
    word_t status;
    int unsigned waited;
    waited = 0;
    do begin
      creg_access(RegStatus, 1'b0, '0, status);
      waited++;
    end while (status[0] && waited < IdleLimit);
    if (status[0]) fail("walk never ends");
  endtask

  // A walk is started as the register drain would, after every older store
  task automatic start_walk(addr_t first, addr_t last, int op);
    word_t unused;
    drain_sb();
    creg_access(RegStart, 1'b1, first, unused);
    creg_access(RegEnd, 1'b1, last, unused);
    creg_access(RegCmd, 1'b1, word_t'(op), unused);
    walks++;
  endtask

  // On a bus error interrupt the recorded line must be one that fails
  task automatic service_irq();
    word_t value;
    if (!irq) return;
    creg_access(RegErrAddr, 1'b0, '0, value);
    if (!read_bad.exists(value) && !write_bad.exists(value)) begin
      fail($sformatf("bus error reported for line %08x, which does not fail", value));
    end
    creg_access(RegErr, 1'b1, 32'h3, value);
    irqs++;
  endtask

  // Another master changes DRAM behind lines that were cleaned and
  // invalidated, and loads must see the new data.
  task automatic invalidate_case();
    word_t unused;

    // Wait for a walk left by the traffic, because DC_CMD is ignored while BUSY
    // is set
    wait_walk();
    start_walk(pool[0], pool[NumPoolLines-1] | 32'h3F, 3);
    wait_walk();
    if (writes.size() != 0) fail("BUSY fell before the walk's write-backs had their B responses");
    creg_access(RegStatus, 1'b0, '0, unused);
    if (unused[15:8] != 8'd128) fail($sformatf("walk over 16 KB visited %0d sets", unused[15:8]));
    foreach (arch[a]) begin
      if (!line_excluded(a) && dram_byte(a) !== arch[a]) begin
        fail($sformatf(
             "after CLEAN_INVALIDATE DRAM %08x holds %02x, expected %02x", a, dram_byte(a), arch[a]
             ));
        break;
      end
    end

    // Bring lines in clean, change DRAM behind them, then invalidate
    for (int n = 0; n < 300; n++) run_loads(1 + ($urandom % 2), 1'b0);
    for (int i = 0; i < NumPoolLines; i++) begin
      for (int b = 0; b < 64; b++) begin
        addr_t a;
        a = pool[i] + 32'(b);
        if (!line_excluded(a)) begin
          logic [7:0] value;
          value   = 8'($urandom);
          dram[a] = value;
          void'(arch_byte(a));
          arch[a] = value;
          history[a].push_back(value);
          written_index[a] = history[a].size() - 1;
        end
      end
    end
    start_walk(pool[0], pool[NumPoolLines-1] | 32'h3F, 2);
    wait_walk();
    creg_access(RegStatus, 1'b0, '0, unused);
    if (unused[15:8] != 8'd128) fail($sformatf("walk over 16 KB visited %0d sets", unused[15:8]));
    for (int n = 0; n < 300; n++) run_loads(1 + ($urandom % 2), 1'b0);
  endtask

  // A walk that ends with one write-back still waiting for its B
  // response keeps BUSY set until that response arrives, and no longer.
  task automatic single_write_back_case();
    addr_t line;
    line = pool[1];
    while (sb.size() >= SbDepth) idle_cycle();
    commit_store(line | 32'h8, 3);
    idle_cycle();
    commit <= 1'b1;
    drain_sb();
    start_walk(line, line | 32'h3F, 3);
    wait_walk();
    if (writes.size() != 0) fail("BUSY fell before the write-back of a one-line walk had its B response");
  endtask

  // STORE PRESSURE
  // Stores miss in many sets while both slots look up the sets of the
  // stores that are about to drain, in nearly every cycle. The lookups go to
  // one line per set and mostly hit, because misses keep the install engine
  // busy, and a store is then taken at the end of an install, when no load
  // is in EX2. A bundle with a miss is abandoned, as an interrupt would
  // abandon it, and the next bundle is already in EX1.
  localparam int unsigned PressureCycles = 4000;
  localparam int unsigned NumPressureSets = 32;
  localparam int unsigned NumPressureTags = 4;  // from tag 8, past the pool and refused lines
  localparam int unsigned StorePercent = 5;
  localparam int unsigned LoadPercent = 90;
  localparam int unsigned StoreBound = 0;  // cycles with room a refused store may be passed over

  int unsigned store_new_mshrs = 0;
  int unsigned store_refusals = 0;
  int unsigned store_taken = 0;
  int unsigned store_wait_max = 0;
  int unsigned pressure_lookups = 0;
  int unsigned pressure_misses = 0;
  bit          pressure_on = 1'b0;
  bit          store_refused = 1'b0;
  int unsigned refused_at = 0;
  int unsigned refused_passed = 0;
  addr_t       upcoming[$];  // rows of the stores about to drain

  function automatic addr_t pressure_line(int unsigned set, int unsigned tag);
    return DramBase + 32'((8 + tag) * 8192 + set * 64);
  endfunction

  function automatic addr_t pressure_load_line(int slot);
    addr_t row;
    if (upcoming.size() == 0) return pressure_line($urandom % NumPressureSets, 0);
    row = upcoming[slot < upcoming.size() ? slot : upcoming.size() - 1];
    return pressure_line(row[12:6], 0);
  endfunction

  function automatic bit store_hits(addr_t addr);
    for (int w = 0; w < Cfg.dcache_ways; w++) begin
      if (dut.valid_q[addr[12:6]][w] && dut.tag_q[addr[12:6]][w] == addr[31:13]) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic bit mshr_holds(addr_t addr);
    for (int m = 0; m < Cfg.dcache_mshrs; m++) begin
      if (dut.u_mshr.mshr_q[m].state != 0 && {dut.u_mshr.mshr_q[m].line, 6'd0} == line_of(addr))
        return 1'b1;
    end
    return 1'b0;
  endfunction

  // Room for a store miss, read from the MSHR states: an MSHR still filling
  // its line, or else no MSHR holding it, one free and a way of its set that
  // no active MSHR claims, with no walk running
  function automatic bit store_has_room(addr_t addr);
    bit line_held;
    bit line_filling;
    bit any_free;
    bit [1:0] claimed;
    line_held = 1'b0;
    line_filling = 1'b0;
    any_free = 1'b0;
    claimed = '0;
    for (int m = 0; m < Cfg.dcache_mshrs; m++) begin
      int unsigned state;
      addr_t held;
      state = int'(dut.u_mshr.mshr_q[m].state);
      held  = {dut.u_mshr.mshr_q[m].line, 6'd0};
      if (state == 0) any_free = 1'b1;
      if (state != 0 && held == line_of(addr)) begin
        line_held = 1'b1;
        line_filling = state inside {1, 2};
      end
      if (state inside {[1 : 4]} && held[12:6] == addr[12:6]) begin
        claimed[dut.u_mshr.mshr_q[m].way] = 1'b1;
      end
    end
    return line_filling || (!line_held && any_free && claimed != '1 && !dut.walk_busy);
  endfunction

  // Refusals of the store at the head of the buffer and its grant
  always @(posedge clk) begin
    if (rst_n && pressure_on && store_req.valid && store_gnt && !store_hits(store_req.addr) &&
        !mshr_holds(store_req.addr)) begin
      store_new_mshrs++;
    end
    if (rst_n && store_req.valid && store_gnt && store_refused) begin
      store_taken++;
      if (cycle - refused_at > store_wait_max) store_wait_max = cycle - refused_at;
      store_refused = 1'b0;
    end else if (rst_n && pressure_on && store_req.valid && !store_gnt &&
                 !store_hits(store_req.addr) && store_has_room(store_req.addr)) begin
      if (!store_refused) begin
        store_refusals++;
        store_refused  = 1'b1;
        refused_at     = cycle;
        refused_passed = 0;
      end else begin
        refused_passed++;
        if (refused_passed > StoreBound) begin
          fail($sformatf("store to %08x refused at cycle %0d passed over with room %0d times",
                         store_req.addr, refused_at, refused_passed));
        end
      end
    end
  end

  typedef struct {
    bit         valid;
    addr_t      addr;
    int         size_log;
    logic [7:0] expected[8];
    bit   [7:0] buffered;
  } pressure_load_t;

  // PIPELINED LOADS
  // One bundle of loads per cycle. EX1 takes the bytes the model holds at the
  // grant, EX2 checks them, and a bundle with a miss is flushed, not replayed.
  function automatic void take_grants(inout pressure_load_t ex1[NumMemSlots]);
    for (int s = 0; s < NumMemSlots; s++) begin
      ex1[s].valid = ex1[s].valid && load_rsp[s].gnt;
      for (int b = 0; b < 8; b++) begin
        ex1[s].buffered[b] = 1'b0;
        ex1[s].expected[b] = '0;
        if (ex1[s].valid && b < (1 << ex1[s].size_log)) begin
          ex1[s].buffered[b] = sb_covers(ex1[s].addr + 32'(b));
          ex1[s].expected[b] = arch_byte(ex1[s].addr + 32'(b));
        end
      end
    end
  endfunction

  task automatic finish_loads(input pressure_load_t ex2[NumMemSlots], output int unsigned lookups,
                              output int unsigned misses);
    lookups = 0;
    misses = 0;
    for (int s = 0; s < NumMemSlots; s++) begin
      if (ex2[s].valid) begin
        lookups++;
        if (!load_rsp[s].rvalid) fail("granted load without rvalid");
        if (load_rsp[s].err) fail($sformatf("LOAD_BUS on good line %08x", ex2[s].addr));
        if (!load_rsp[s].hit) misses++;
      end
    end

    if (lookups > 0 && misses > 0) begin
      flush <= 1'b1;
    end else if (lookups > 0) begin
      for (int s = 0; s < NumMemSlots; s++) begin
        if (ex2[s].valid) begin
          for (int b = 0; b < (1 << ex2[s].size_log); b++) begin
            logic [7:0] value;
            value = load_rsp[s].rdata[(ex2[s].addr[2:0]+b)*8+:8];
            if (!ex2[s].buffered[b] && value !== ex2[s].expected[b]) begin
              fail($sformatf("load of %08x read %02x, expected %02x", ex2[s].addr + 32'(b),
                             value, ex2[s].expected[b]));
            end
          end
          loads_done++;
        end
      end
      commit <= 1'b1;
    end
  endtask

  task automatic store_pressure_case();
    pressure_load_t ex1[NumMemSlots];
    pressure_load_t ex2[NumMemSlots];
    int unsigned    waited;

    wait_walk();
    drain_sb();
    for (int s = 0; s < NumMemSlots; s++) ex1[s].valid = 1'b0;
    pressure_on = 1'b1;
    waited = 0;

    // The stream runs its cycles and then until no refused store waits
    for (int unsigned n = 0; n < PressureCycles || (store_refused && waited < IdleLimit); n++) begin
      int unsigned lookups;
      int unsigned misses;
      bit          store_now;
      int          store_size;
      addr_t       store_addr;
      if (n >= PressureCycles) waited++;
      @(negedge clk);
      flush <= 1'b0;
      replay <= 1'b0;
      commit <= 1'b0;
      creg_req <= '0;
      load_use <= '1;
      ex2 = ex1;

      // The store of this bundle is chosen first, so that the loads can aim at its set
      store_now = n < PressureCycles && sb.size() < SbDepth && chance(StorePercent);
      store_size = $urandom % 4;
      store_addr = pressure_line($urandom % NumPressureSets, $urandom % NumPressureTags) |
          (32'($urandom % 64) & ~32'((1 << store_size) - 1));
      upcoming.delete();
      foreach (sb[i]) upcoming.push_back(sb[i].addr);
      if (store_now) upcoming.push_back(store_addr);

      for (int s = 0; s < NumMemSlots; s++) begin
        ex1[s].valid = chance(LoadPercent);
        ex1[s].size_log = $urandom % 4;
        ex1[s].addr = pressure_load_line(s) |
            (32'($urandom % 64) & ~32'((1 << ex1[s].size_log) - 1));
        load_req[s].valid <= ex1[s].valid;
        load_req[s].addr <= {ex1[s].addr[31:3], 3'd0};
        load_req[s].be <= 8'(((1 << (1 << ex1[s].size_log)) - 1) << ex1[s].addr[2:0]);
      end
      #1;

      // EX1 grants, with the bytes the model expects at this point
      take_grants(ex1);

      // EX2 results of the previous bundle
      finish_loads(ex2, lookups, misses);
      pressure_lookups += lookups;
      pressure_misses += misses;

      // The store commits after the loads of its bundle took their bytes
      if (store_now) commit_store(store_addr, store_size);
    end
    idle_cycle();
    pressure_on = 1'b0;
    if (store_refused) fail($sformatf("store refused at cycle %0d never granted", refused_at));
    if (store_refusals == 0) fail("no store was refused beside an EX2 lookup");
    drain_sb();
  endtask

  // HIT STORE PRESSURE
  // Stores hit a few resident lines while both slots load the row of the
  // store at the head of the buffer in most cycles. A hit store refused for
  // a granted load on its columns may be passed over in one later cycle with
  // room (the install engine idle, no read-modify-write pending and no walk
  // deciding its set), and must be taken in the next.
  localparam int unsigned HitCycles = 3000;
  localparam int unsigned NumHitLines = 4;
  localparam int unsigned HitStorePercent = 30;
  localparam int unsigned HitLoadPercent = 90;
  localparam int unsigned HitRowPercent = 85;  // loads aimed at the head store's row
  localparam int unsigned HitStoreBound = 1;  // cycles with room a refused hit store may be passed over

  int unsigned hit_store_refusals = 0;
  int unsigned hit_store_taken = 0;
  int unsigned hit_store_ahead = 0;  // passed over once, then taken ahead of the loads
  int unsigned hit_store_wait_max = 0;
  int unsigned hit_store_lookups = 0;
  bit          hit_phase_on = 1'b0;
  bit          hit_store_refused = 1'b0;
  int unsigned hit_refused_at = 0;
  int unsigned hit_refused_passed = 0;

  function automatic addr_t hit_line(int unsigned index);
    return DramBase + 32'(12 * 8192 + (40 + index) * 64);
  endfunction

  function automatic logic [3:0] row_columns(addr_t addr, logic [7:0] be);
    logic [1:0] pair;
    pair = {be[7:4] != '0, be[3:0] != '0};
    return addr[3] ? {pair, 2'b00} : {2'b00, pair};
  endfunction

  // A granted load on a column of the store at the port
  function automatic bit store_meets_load();
    for (int s = 0; s < NumMemSlots; s++) begin
      if (load_req[s].valid && load_rsp[s].gnt &&
          (row_columns(load_req[s].addr, load_req[s].be) &
           row_columns(store_req.addr, store_req.be)) != '0) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  function automatic bit hit_store_has_room(addr_t addr);
    return dut.engine_q == 0 && !dut.engine_start && !dut.rmw_q &&
        !(dut.walk_run && dut.walk_set == addr[12:6]);
  endfunction

  always @(posedge clk) begin
    if (rst_n && store_req.valid && store_gnt && hit_store_refused) begin
      hit_store_taken++;
      if (cycle - hit_refused_at > hit_store_wait_max) hit_store_wait_max = cycle - hit_refused_at;
      hit_store_refused = 1'b0;
    end else if (rst_n && hit_phase_on && store_req.valid && !store_gnt &&
                 store_hits(store_req.addr)) begin
      if (!hit_store_refused && store_meets_load()) begin
        hit_store_refusals++;
        hit_store_refused  = 1'b1;
        hit_refused_at     = cycle;
        hit_refused_passed = 0;
      end else if (hit_store_refused && hit_store_has_room(store_req.addr)) begin
        hit_refused_passed++;
        if (hit_refused_passed == 1) hit_store_ahead++;
        if (hit_refused_passed > HitStoreBound) begin
          fail($sformatf("hit store to %08x refused at cycle %0d passed over with room %0d times",
                         store_req.addr, hit_refused_at, hit_refused_passed));
        end
      end
    end else if (rst_n && hit_store_refused && !(store_req.valid && store_hits(store_req.addr))) begin
      hit_store_refused = 1'b0;
    end
  end

  task automatic hit_store_case();
    pressure_load_t ex1[NumMemSlots];
    pressure_load_t ex2[NumMemSlots];
    int unsigned    waited;

    wait_walk();
    drain_sb();
    for (int s = 0; s < NumMemSlots; s++) ex1[s].valid = 1'b0;
    hit_phase_on = 1'b1;
    waited = 0;

    for (int unsigned n = 0; n < HitCycles || (sb.size() > 0 && waited < IdleLimit); n++) begin
      int unsigned lookups;
      int unsigned misses;
      bit          store_now;
      int          store_size;
      addr_t       store_addr;
      if (n >= HitCycles) waited++;
      @(negedge clk);
      flush <= 1'b0;
      replay <= 1'b0;
      commit <= 1'b0;
      creg_req <= '0;
      load_use <= '1;
      ex2 = ex1;

      store_now = n < HitCycles && sb.size() < SbDepth && chance(HitStorePercent);
      store_size = $urandom % 4;
      store_addr = hit_line($urandom % NumHitLines) |
          (32'($urandom % 64) & ~32'((1 << store_size) - 1));

      // Loads of the head store's row read all of it, so they meet its columns
      for (int s = 0; s < NumMemSlots; s++) begin
        ex1[s].valid = chance(HitLoadPercent);
        if (sb.size() > 0 && chance(HitRowPercent)) begin
          ex1[s].size_log = 3;
          ex1[s].addr = sb[0].addr;
        end else begin
          ex1[s].size_log = $urandom % 4;
          ex1[s].addr = hit_line($urandom % NumHitLines) |
              (32'($urandom % 64) & ~32'((1 << ex1[s].size_log) - 1));
        end
        load_req[s].valid <= ex1[s].valid;
        load_req[s].addr <= {ex1[s].addr[31:3], 3'd0};
        load_req[s].be <= 8'(((1 << (1 << ex1[s].size_log)) - 1) << ex1[s].addr[2:0]);
      end
      #1;

      // EX1 grants, with the bytes the model expects at this point
      take_grants(ex1);

      // EX2 results, a bundle with a miss is abandoned
      finish_loads(ex2, lookups, misses);
      hit_store_lookups += lookups;

      if (store_now) commit_store(store_addr, store_size);
    end
    idle_cycle();
    hit_phase_on = 1'b0;
    if (sb.size() > 0) fail("store buffer not drained after the hit store phase");
    if (hit_store_refused) fail($sformatf("hit store refused at cycle %0d never granted", hit_refused_at));
    if (hit_store_refusals == 0) fail("no hit store was refused for a load on its columns");
    if (hit_store_ahead == 0) fail("no refused hit store was passed over with room and then taken");
  endtask

  // Random traffic
  task automatic traffic(int unsigned bundles);
    for (int unsigned n = 0; n < bundles; n++) begin
      int unsigned pick;
      pick = $urandom % 100;
      if (pick < 45) run_loads(1 + ($urandom % 2), 1'b1);
      else if (pick < 90) run_store();
      else if (pick < 92) begin
        addr_t first;
        first = pool[$urandom%NumPoolLines];
        start_walk(first, first + 32'($urandom % 4096), 1 + ($urandom % 2) * 2);
      end else idle_cycle();
      service_irq();
    end
  endtask

  initial begin
    string label;
    bit with_errors;
    word_t status;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    with_errors = seed != 1;
    label = with_errors ? "with fill and write-back errors" : "no errors";
    load_req = '0;
    flush = 1'b0;
    replay = 1'b0;
    clean_all = 1'b0;
    creg_req = '0;

    // Lines on 8 sets, 3 tags each, so ways are evicted often
    for (int i = 0; i < NumPoolLines; i++) begin
      pool[i] = DramBase + 32'((i % 8) * 64 + (i / 8) * 8192 + (seed % 4) * 4096);
    end

    // Refused lines share sets with the pool under a tag of their own
    for (int i = 0; i < NumRefusedLines; i++) begin
      refused_pool[i] = DramBase + 32'(i * 64 + 3 * 8192 + (seed % 4) * 4096);
      refused_line[refused_pool[i]] = 1'b1;
    end
    if (with_errors) begin
      read_bad[pool[5]]   = 1'b1;
      write_bad[pool[10]] = 1'b1;
    end
    latency_max   = 2 + seed * 5;
    ready_percent = seed == 3 ? 35 : 75;

    repeat (3) @(posedge clk);
    rst_n = 1'b1;
    repeat (2) @(posedge clk);

    fork
      begin
        repeat (Watchdog) @(posedge clk);
        fail("watchdog");
        $display("tb_dcache: FAILED");
        $finish;
      end
    join_none

    traffic(3000);
    invalidate_case();
    single_write_back_case();
    traffic(3000);
    store_pressure_case();
    hit_store_case();

    // The core-reset clean must leave DRAM equal to the program's stores.
    // The last register access is dropped first, because a DC_CMD write still
    // held on the bus would start a walk once the reset ends.
    drain_sb();
    idle_cycle();
    clean_all <= 1'b1;
    begin
      int unsigned waited;
      waited = 0;
      while (!idle && waited < IdleLimit) begin
        @(negedge clk);
        waited++;
      end
      if (!idle) fail("core-reset clean never reports idle");
    end
    service_irq();
    foreach (arch[a]) begin
      if (!line_excluded(a) && dram_byte(a) !== arch[a]) begin
        fail($sformatf(
             "after the core-reset clean DRAM %08x holds %02x, expected %02x",
             a,
             dram_byte(
                 a
             ),
             arch[a]
             ));
      end
    end
    for (int m = 0; m < Cfg.dcache_mshrs; m++) begin
      if (dut.u_mshr.mshr_q[m].state != 0) fail($sformatf("MSHR %0d not free at the end", m));
    end
    if (reads.size() != 0 || writes.size() != 0) fail("AXI transactions left at idle");
    if (with_errors && stores_to_read_bad > 0 && irqs == 0) fail("no bus error interrupt");
    if (with_errors && read_errors > 0 && load_traps == 0) fail("no LOAD_BUS from failed fills");
    if (forwarded == 0) fail("no load was answered from a line buffer");
    if (refused_beside_miss == 0) fail("no refused load beside an allowed miss");

    // After the reset, loads read what the clean wrote
    clean_all <= 1'b0;
    idle_cycle();
    rst_n = 1'b0;
    @(negedge clk);
    rst_n = 1'b1;
    creg_access(RegStatus, 1'b0, '0, status);
    if (status != 0) fail("DC_STATUS not zero after reset");
    for (int n = 0; n < 200; n++) run_loads(1 + ($urandom % 2), 1'b0);

    $display(
        "tb_dcache: seed %0d store pressure: %0d lookups (%0d missed), %0d stores took a new MSHR, %0d refused beside an EX2 lookup, %0d granted after a refusal, longest wait %0d cycles, bound %0d cycles with room",
        seed, pressure_lookups, pressure_misses, store_new_mshrs, store_refusals, store_taken, store_wait_max,
        StoreBound);
    $display(
        "tb_dcache: seed %0d hit store pressure: %0d lookups, %0d hit stores refused for a load on their columns, %0d granted after a refusal, %0d of them passed over once with room, longest wait %0d cycles, bound %0d cycles with room",
        seed, hit_store_lookups, hit_store_refusals, hit_store_taken, hit_store_ahead, hit_store_wait_max,
        HitStoreBound);
    $display(
        "tb_dcache: seed %0d %s: %0d loads (%0d hit at once), %0d replays, %0d LOAD_BUS, %0d refused (%0d beside an allowed miss), %0d abandoned, %0d walks, %0d loads from a line buffer, %0d bus error interrupts, %0d reads (%0d failed), %0d write-backs (%0d failed)",
        seed, label, loads_done, loads_hit_first, replays, load_traps, refused_loads, refused_beside_miss,
        abandons, walks, forwarded, irqs, read_bursts, read_errors, write_bursts, write_errors);
    if (errors == 0) $display("tb_dcache: PASSED");
    else $display("tb_dcache: FAILED with %0d errors", errors);
    $finish;
  end

endmodule
