// Unit testbench of mz_tcm against a byte-level golden memory.
module tb_tcm;
  import mz_pkg::*;

  localparam mz_cfg_t Cfg = MzDefaultCfg;
  localparam int unsigned StarveLimit = 4;
  localparam int unsigned DtcmSize = 32'h2_0000;
  localparam int unsigned ItcmSize = 32'h2_0000;
  localparam int unsigned ItcmSpan = 32'h2_6000;  // with region 4 at its largest
  localparam int unsigned Watchdog = 400000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #5 clk = ~clk;

  // DUT
  mz_fetch_req_t                         fetch_req;
  mz_fetch_rsp_t                         fetch_rsp;
  mz_dtcm_req_t     [   NumMemSlots-1:0] core_req;
  mz_dtcm_rsp_t     [   NumMemSlots-1:0] core_rsp;
  logic             [               7:0] claim;
  mz_sys_req_t                           sys_req;
  mz_sys_rsp_t                           sys_rsp;
  logic                                  region_set;
  logic             [RegionIdxWidth-1:0] region_set_idx;
  mz_region_state_e                      region_set_state;
  mz_region_state_e [    NumRegions-1:0] region_state;
  logic             [               1:0] itcm_ways;
  mz_dtcm_write_t                        sys_write;

  mz_tcm #(
      .Cfg(Cfg)
  ) dut (
      .clk_i             (clk),
      .rst_ni            (rst_n),
      .fetch_req_i       (fetch_req),
      .fetch_rsp_o       (fetch_rsp),
      .dtcm_req_i        (core_req),
      .dtcm_rsp_o        (core_rsp),
      .dtcm_sys_claim_o  (claim),
      .sys_req_i         (sys_req),
      .sys_rsp_o         (sys_rsp),
      .region_set_i      (region_set),
      .region_set_idx_i  (region_set_idx),
      .region_set_state_i(region_set_state),
      .region_state_o    (region_state),
      .itcm_ways_i       (itcm_ways),
      .region4_req_o     (region4_req),
      .region4_rdata_i   (region4_rdata),
      .sys_write_o       (sys_write)
  );

  // Region 4 RAM, standing in for the converted I-cache ways
  mz_way_ram_req_t region4_req;
  block_t          region4_rdata;
  block_t          region4_ram[2048];

  always @(posedge clk) begin
    region4_rdata <= 'x;
    if (region4_req.valid && region4_req.we) region4_ram[region4_req.offset] <= region4_req.wdata;
    else if (region4_req.valid) region4_rdata <= region4_ram[region4_req.offset];
  end

  // ITCM addresses with storage, region 4 up to the converted size
  function automatic bit in_itcm(addr_t addr);
    return addr < ItcmSize || (addr >= Region4Base && addr < Region4Base + 32'(itcm_ways) * 32'h2000);
  endfunction

  function automatic int region_of(addr_t addr);
    return addr < ItcmSize ? int'(addr[16:15]) : 4;
  endfunction

  // GOLDEN MODEL
  // Every access takes effect when it is granted, and a read returns what
  // all earlier grants left.
  byte unsigned dtcm_mem   [  DtcmSize];
  bit           dtcm_known [  DtcmSize];
  byte unsigned itcm_mem   [  ItcmSpan];
  bit           itcm_known [  ItcmSpan];
  int           model_state[NumRegions];

  int           errors = 0;
  int           cycle = 0;
  int           checks = 0;
  int unsigned  rmw_bytes  [         $];  // bytes of partial writes granted this cycle
  int           resets = 0;
  localparam int unsigned ItcmMark = 32'h8000_0000;

  function automatic void fail(string msg);
    errors++;
    if (errors <= 20) $display("ERROR cycle %0d: %s", cycle, msg);
  endfunction

  function automatic int expected_resp(addr_t addr, bit we);
    if (in_itcm(addr)) begin
      if (we && model_state[region_of(addr)] != 0) return AxiRespSlverr;
      return AxiRespOkay;
    end
    if (addr >= 32'h0010_0000 && addr < 32'h0012_0000) return AxiRespOkay;
    return AxiRespDecerr;
  endfunction

  function automatic bit partial_half(logic [3:0] be);
    return be != 4'h0 && be != 4'hF;
  endfunction

  // DRIVERS
  mz_dtcm_req_t drive_core[NumMemSlots];
  mz_fetch_req_t drive_fetch;
  mz_sys_req_t sys_queue[$];
  bit random_core = 1'b0;
  bit random_fetch = 1'b0;
  bit random_sys = 1'b0;
  int core_rate = 50;
  int sys_rate = 30;

  function automatic logic [16:0] random_dtcm_offset();
    logic [16:0] offset;
    offset = 17'($urandom_range(0, 2047));
    if ($urandom_range(0, 7) == 0) offset = 17'(DtcmSize - 2048 + $urandom_range(0, 2047));
    return offset;
  endfunction

  function automatic logic [7:0] random_core_be(logic [2:0] lane, output logic [2:0] aligned);
    int size_log;
    size_log = $urandom_range(0, 4);
    if (size_log == 4) begin
      aligned = lane;
      return 8'($urandom_range(1, 255));
    end
    aligned = lane & ~3'((1 << size_log) - 1);
    return 8'(((1 << (1 << size_log)) - 1) << aligned);
  endfunction

  function automatic mz_dtcm_req_t random_core_req();
    mz_dtcm_req_t req;
    logic [2:0] lane;
    logic [2:0] aligned;
    req = '0;
    req.valid = $urandom_range(0, 99) < core_rate;
    req.we = $urandom_range(0, 1);
    req.offset = random_dtcm_offset();
    lane = req.offset[2:0];
    req.wdata = {$urandom, $urandom};
    req.be = req.we ? random_core_be(lane, aligned) : 8'hFF;
    return req;
  endfunction

  function automatic logic [15:0] random_sys_be();
    int size_log;
    int lane;
    size_log = $urandom_range(0, 5);
    if (size_log == 5) return 16'($urandom_range(1, 65535));
    lane = $urandom_range(0, 15) & ~((1 << size_log) - 1);
    return 16'(((1 << (1 << size_log)) - 1) << lane);
  endfunction

  function automatic mz_sys_req_t random_sys_req();
    mz_sys_req_t req;
    int kind;
    req = '0;
    req.valid = 1'b1;
    req.we = $urandom_range(0, 1);
    kind = $urandom_range(0, 19);
    if (kind < 14) begin
      req.addr = DtcmBase + 32'(random_dtcm_offset());
    end else if (kind < 18) begin
      req.addr = (32'($urandom_range(0, 3)) << 15) + 32'($urandom_range(0, 1023));
    end else if (kind < 19) begin
      req.addr = Region4Base + 32'($urandom_range(0, 32'h5FFF));
    end else begin
      case ($urandom_range(
          0, 3
      ))
        0: req.addr = 32'h0003_0000;
        1: req.addr = 32'h0012_0000;
        2: req.addr = 32'h0020_0040;
        default: req.addr = 32'h8000_1000;
      endcase
    end
    req.addr[3:0] = 4'h0;
    req.wdata = {$urandom, $urandom, $urandom, $urandom};
    req.be = req.we ? random_sys_be() : 16'hFFFF;
    return req;
  endfunction

  always @(negedge clk) begin
    if (random_core) begin
      for (int p = 0; p < NumMemSlots; p++) drive_core[p] = random_core_req();
    end
    if (random_fetch) begin
      int region;
      region = $urandom_range(0, 4);
      drive_fetch.valid = $urandom_range(0, 3) != 0;
      drive_fetch.addr = (region == 4 ? Region4Base : 32'(region) << 15) +
          32'(16 * $urandom_range(0, 64));
    end
    if (random_sys && sys_queue.size() == 0 && $urandom_range(0, 99) < sys_rate) begin
      sys_queue.push_back(random_sys_req());
    end
  end

  // Requests follow the drivers at once, so a sequence never races the
  // random driver on the same edge.
  always_comb begin
    for (int p = 0; p < NumMemSlots; p++) core_req[p] = drive_core[p];
    fetch_req = drive_fetch;
    sys_req   = sys_queue.size() != 0 ? sys_queue[0] : '0;
  end

  // CHECKER
  bit                 exp_core_read                                                 [NumMemSlots];
  logic        [16:0] exp_core_offset                                               [NumMemSlots];
  bit                 exp_sys                                                       [          $];
  mz_sys_req_t        exp_sys_req                                                   [          $];
  int                 exp_sys_resp                                                  [          $];
  bit                 exp_fetch_valid;
  bit                 exp_fetch_read;  // LIVE region, data expected unless withheld
  bit                 exp_fetch_may_drop;  // a starved system read won its region
  addr_t              exp_fetch_addr;
  logic        [ 7:0] busy_banks;  // read-modify-write granted last cycle
  bit                 sys_rmw_last;
  int                 sys_wait;
  logic        [ 7:0] claim_calc;  // claim decided this cycle
  logic        [ 7:0] claim_next_model;  // announced during this cycle
  logic        [ 7:0] claim_now_model;  // owned by the system this cycle
  int                 max_sys_wait = 0;
  int                 sys_grants = 0;
  int                 core_grants = 0;
  int                 rmw_count = 0;
  int                 starved_wins = 0;
  int                 fetch_withheld = 0;

  function automatic bit core_rmw(mz_dtcm_req_t req);
    return req.we && (partial_half(req.be[3:0]) || partial_half(req.be[7:4]));
  endfunction

  function automatic logic [7:0] sys_banks(mz_sys_req_t req);
    logic [7:0] banks;
    int pair;
    banks = '0;
    pair  = int'(req.addr[5:4]);
    if (!req.we || req.be[7:0] != 0) banks[2*pair] = 1'b1;
    if (!req.we || req.be[15:8] != 0) banks[2*pair+1] = 1'b1;
    return banks;
  endfunction

  function automatic void check_row(string who, logic [16:0] row_offset, dword_t data);
    for (int b = 0; b < 8; b++) begin
      int unsigned index = int'(row_offset) + b;
      if (dtcm_known[index] && data[b*8+:8] !== dtcm_mem[index]) begin
        fail($sformatf(
             "%s read DTCM 0x%05x byte %0d: got %02x expected %02x",
             who,
             row_offset,
             b,
             data[b*8+:8],
             dtcm_mem[index]
             ));
      end
    end
    checks++;
  endfunction

  function automatic void check_itcm_block(string who, addr_t addr, block_t data);
    for (int b = 0; b < 16; b++) begin
      int unsigned index = int'(addr) + b;
      if (itcm_known[index] && data[b*8+:8] !== itcm_mem[index]) begin
        fail($sformatf(
             "%s read ITCM 0x%05x byte %0d: got %02x expected %02x",
             who,
             addr,
             b,
             data[b*8+:8],
             itcm_mem[index]
             ));
      end
    end
    checks++;
  endfunction

  always @(posedge clk) begin
    if (rst_n) begin
      logic [7:0] core_banks_granted;
      logic [7:0] rmw_banks;
      bit         sys_now_rmw;
      cycle++;

      // Responses of last cycle's grants
      for (int p = 0; p < NumMemSlots; p++) begin
        if (exp_core_read[p]) begin
          if (!core_rsp[p].rvalid) fail($sformatf("core port %0d read without rvalid", p));
          else check_row($sformatf("core port %0d", p), exp_core_offset[p], core_rsp[p].rdata);
        end else if (core_rsp[p].rvalid) begin
          fail($sformatf("core port %0d rvalid without a read", p));
        end
      end
      if (exp_sys.size() != 0 && exp_sys[0]) begin
        mz_sys_req_t req;
        int resp;
        req  = exp_sys_req.pop_front();
        resp = exp_sys_resp.pop_front();
        void'(exp_sys.pop_front());
        if (!sys_rsp.rvalid) begin
          fail("system response missing");
        end else begin
          if (int'(sys_rsp.resp) != resp) begin
            fail($sformatf(
                 "system %s 0x%08x resp %0d expected %0d",
                 req.we ? "write" : "read",
                 req.addr,
                 sys_rsp.resp,
                 resp
                 ));
          end
          if (!req.we && resp == AxiRespOkay) begin
            if (in_itcm(req.addr)) begin
              check_itcm_block("system", req.addr, sys_rsp.rdata);
            end else begin
              check_row("system low", req.addr[16:0], sys_rsp.rdata[63:0]);
              check_row("system high", req.addr[16:0] + 17'd8, sys_rsp.rdata[127:64]);
            end
          end
        end
      end else if (sys_rsp.rvalid) begin
        fail("system response without a grant");
      end
      if (exp_fetch_valid) begin
        if (!fetch_rsp.valid) begin
          if (!exp_fetch_may_drop) fail("fetch response withheld without a starved read");
          else fetch_withheld++;
        end else if (fetch_rsp.live != exp_fetch_read) begin
          fail($sformatf(
               "fetch 0x%08x live %0d expected %0d", exp_fetch_addr, fetch_rsp.live, exp_fetch_read
               ));
        end else if (exp_fetch_read) begin
          check_itcm_block("fetch", exp_fetch_addr, fetch_rsp.data);
        end
      end else if (fetch_rsp.valid) begin
        fail("fetch response without a request");
      end

      // Region states
      for (int r = 0; r < NumRegions; r++) begin
        if (int'(region_state[r]) != model_state[r]) begin
          fail($sformatf("region %0d state %0d expected %0d", r, region_state[r], model_state[r]));
        end
      end

      // Grants of this cycle
      rmw_bytes.delete();
      core_banks_granted = '0;
      rmw_banks = '0;
      for (int p = 0; p < NumMemSlots; p++) begin
        exp_core_read[p] = 1'b0;
        if (core_rsp[p].gnt && !core_req[p].valid) fail("core grant without a request");
        if (core_req[p].valid && core_rsp[p].gnt) begin
          int bank;
          bank = int'(core_req[p].offset[5:3]);
          core_grants++;
          if (core_banks_granted[bank]) fail("two core grants on one bank");
          core_banks_granted[bank] = 1'b1;
          if (busy_banks[bank]) fail("core granted a bank in its write-back cycle");
          if (claim_now_model[bank]) fail("core granted a bank the system claimed");
          if (core_req[p].we) begin
            for (int b = 0; b < 8; b++) begin
              if (core_req[p].be[b]) begin
                int unsigned index;
                index = {core_req[p].offset[16:3], 3'(b)};
                dtcm_mem[index] = core_req[p].wdata[b*8+:8];
                dtcm_known[index] = 1'b1;
              end
            end
            if (core_rmw(core_req[p])) begin
              rmw_banks[bank] = 1'b1;
              rmw_count++;
              for (int b = 0; b < 8; b++) rmw_bytes.push_back({core_req[p].offset[16:3], 3'(b)});
            end
          end else begin
            exp_core_read[p]   = 1'b1;
            exp_core_offset[p] = {core_req[p].offset[16:3], 3'b000};
          end
        end else if (core_req[p].valid) begin
          int bank;
          bit explained;
          bank = int'(core_req[p].offset[5:3]);
          explained = port_opening || busy_banks[bank] || claim_now_model[bank] ||
              (core_rmw(core_req[p]) && claim_next_model[bank]) ||
              (p == 1 && core_req[0].valid && core_rsp[0].gnt && core_req[0].offset[5:3] == bank);
          if (!explained) fail($sformatf("core port %0d refused without a cause", p));
        end
      end

      // System port
      sys_now_rmw = 1'b0;
      if (sys_req.valid) begin
        if (sys_rsp.gnt) begin
          int resp;
          logic [7:0] banks;
          resp = expected_resp(sys_req.addr, sys_req.we);
          sys_grants++;
          if (sys_wait >= StarveLimit) starved_wins++;
          banks = sys_banks(sys_req);
          if (sys_req.addr >= DtcmBase && sys_req.addr < DtcmBase + DtcmSize) begin
            if ((banks & core_banks_granted) != 0) fail("system and core granted one bank");
            if ((banks & busy_banks) != 0) fail("system granted a bank in its write-back cycle");
          end
          if (resp == AxiRespOkay && sys_req.we) begin
            for (int b = 0; b < 16; b++) begin
              if (sys_req.be[b]) begin
                int unsigned index;
                index = int'(sys_req.addr[16:0]) + b;
                if (in_itcm(sys_req.addr)) begin
                  itcm_mem[int'(sys_req.addr)+b]   = sys_req.wdata[b*8+:8];
                  itcm_known[int'(sys_req.addr)+b] = 1'b1;
                end else begin
                  dtcm_mem[index]   = sys_req.wdata[b*8+:8];
                  dtcm_known[index] = 1'b1;
                end
              end
            end
            if (in_itcm(sys_req.addr)) begin
              sys_now_rmw = sys_req.be != 16'hFFFF;
              if (sys_now_rmw) begin
                for (int b = 0; b < 16; b++)
                rmw_bytes.push_back(ItcmMark | (int'(sys_req.addr) + b));
              end
            end else begin
              for (int h = 0; h < 4; h++) begin
                if (partial_half(sys_req.be[h*4+:4])) begin
                  sys_now_rmw = 1'b1;
                  rmw_banks[2*int'(sys_req.addr[5:4])+h/2] = 1'b1;
                  for (int b = 0; b < 4; b++)
                  rmw_bytes.push_back(int'(sys_req.addr[16:0]) + 4 * h + b);
                end
              end
            end
          end
          exp_sys.push_back(1'b1);
          exp_sys_req.push_back(sys_req);
          exp_sys_resp.push_back(resp);
          void'(sys_queue.pop_front());
          if (!sys_req.we && in_itcm(sys_req.addr) && exp_fetch_read_now(
                  sys_req.addr
              ) && sys_wait < StarveLimit) begin
            fail("system read beat fetch before its bound");
          end
          sys_wait   = 0;
          claim_calc = '0;
        end else begin
          bit explained;
          bit dtcm_target;
          logic [7:0] banks;
          dtcm_target = sys_req.addr >= DtcmBase && sys_req.addr < DtcmBase + DtcmSize;
          banks = sys_banks(sys_req);
          explained = sys_rmw_last || port_opening;
          if (dtcm_target) begin
            explained |= ((banks & (core_banks_granted | busy_banks)) != 0);
          end else if (in_itcm(sys_req.addr)) begin
            explained |= exp_fetch_read_now(sys_req.addr);
          end
          if (!explained)
            fail($sformatf("system request 0x%08x refused without a cause", sys_req.addr));
          if (dtcm_target && sys_wait == StarveLimit - 2) claim_calc = banks;
          else claim_calc = '0;
          sys_wait++;
          if (sys_wait > max_sys_wait) max_sys_wait = sys_wait;
          if (sys_wait > StarveLimit) fail("system request waited past the starvation bound");
        end
      end else begin
        claim_calc = '0;
      end
      if (claim !== claim_next_model) fail("claim output differs from the announced claim");
      claim_now_model = claim_next_model;
      claim_next_model = claim_calc;
      busy_banks = rmw_banks;
      sys_rmw_last = sys_now_rmw;

      // Fetch
      exp_fetch_valid = fetch_req.valid;
      exp_fetch_addr = fetch_req.addr;
      exp_fetch_read = fetch_req.valid && in_itcm(fetch_req.addr) &&
          model_state[region_of(fetch_req.addr)] == 2;
      exp_fetch_may_drop = exp_fetch_read && sys_req.valid && sys_rsp.gnt && !sys_req.we &&
          in_itcm(sys_req.addr) && region_of(sys_req.addr) == region_of(fetch_req.addr);

      // Region state changes take effect after this edge
      if (region_set && region_set_idx < NumRegions) model_state[region_set_idx] = region_set_state;

      if (cycle > Watchdog) begin
        fail("watchdog expired");
        $finish;
      end
    end
  end

  function automatic bit exp_fetch_read_now(addr_t addr);
    return fetch_req.valid && in_itcm(fetch_req.addr) &&
        model_state[region_of(fetch_req.addr)] == 2 && region_of(fetch_req.addr) == region_of(addr);
  endfunction

  // RESET
  // A reset drops a read-modify-write whose write-back was still due, so its
  // bytes become unknown. Everything else the model holds is kept, as the RAMs
  // are not reset.
  always @(negedge rst_n) begin
    if (cycle != 0) begin
      resets++;
      foreach (rmw_bytes[i]) begin
        if (rmw_bytes[i] & ItcmMark) itcm_known[rmw_bytes[i]&~ItcmMark] = 1'b0;
        else dtcm_known[rmw_bytes[i]] = 1'b0;
      end
      rmw_bytes.delete();
      for (int p = 0; p < NumMemSlots; p++) exp_core_read[p] = 1'b0;
      exp_sys.delete();
      exp_sys_req.delete();
      exp_sys_resp.delete();
      sys_queue.delete();
      exp_fetch_valid = 1'b0;
      busy_banks = '0;
      sys_rmw_last = 1'b0;
      sys_wait = 0;
      claim_calc = '0;
      claim_next_model = '0;
      claim_now_model = '0;
      for (int r = 0; r < NumRegions; r++) model_state[r] = 0;
    end
  end

  // The ports open from a flop at the first clock after the reset ends, so a
  // request offered in the cycle before that clock is refused
  bit port_opening = 1'b0;
  always @(posedge rst_n) port_opening = 1'b1;
  always @(posedge clk) port_opening <= 1'b0;

  // Nothing is granted while the reset is asserted
  always @(posedge clk) begin
    if (!rst_n && cycle != 0) begin
      if (sys_rsp.gnt || core_rsp[0].gnt || core_rsp[1].gnt) fail("grant during reset");
      if (sys_rsp.rvalid || core_rsp[0].rvalid || core_rsp[1].rvalid || fetch_rsp.valid) begin
        fail("response during reset");
      end
    end
  end

  task automatic reset_pulse(int cycles);
    @(negedge clk);
    rst_n = 1'b0;
    repeat (cycles) @(negedge clk);
    rst_n = 1'b1;
  endtask

  // SEQUENCES
  task automatic idle(int cycles);
    repeat (cycles) @(negedge clk);
  endtask

  task automatic quiet();
    random_core  = 1'b0;
    random_fetch = 1'b0;
    random_sys   = 1'b0;
    @(negedge clk);
    for (int p = 0; p < NumMemSlots; p++) drive_core[p] = '0;
    drive_fetch = '0;
    while (sys_queue.size() != 0) @(negedge clk);
    idle(3);
  endtask

  task automatic sys_access(bit we, addr_t addr, block_t data, logic [15:0] be);
    mz_sys_req_t req;
    req = '0;
    req.valid = 1'b1;
    req.we = we;
    req.addr = addr;
    req.wdata = data;
    req.be = be;
    sys_queue.push_back(req);
    while (sys_queue.size() != 0) @(negedge clk);
  endtask

  task automatic core_access(int port, bit we, logic [16:0] offset, dword_t data, logic [7:0] be);
    drive_core[port] = '0;
    drive_core[port].valid = 1'b1;
    drive_core[port].we = we;
    drive_core[port].offset = offset;
    drive_core[port].wdata = data;
    drive_core[port].be = be;
    do @(posedge clk); while (!core_rsp[port].gnt);
    @(negedge clk);
    drive_core[port] = '0;
  endtask

  task automatic set_region(int region, mz_region_state_e state);
    @(negedge clk);
    region_set = 1'b1;
    region_set_idx = RegionIdxWidth'(region);
    region_set_state = state;
    @(negedge clk);
    region_set = 1'b0;
  endtask

  task automatic preload();
    for (int offset = 0; offset < 2048; offset += 16) begin
      sys_access(1, DtcmBase + offset, {$urandom, $urandom, $urandom, $urandom}, '1);
      sys_access(1, DtcmBase + DtcmSize - 2048 + offset, {$urandom, $urandom, $urandom, $urandom},
                 '1);
    end
    for (int region = 0; region < 4; region++) begin
      for (int offset = 0; offset < 1040; offset += 16) begin
        sys_access(1, region * 32'h8000 + offset, {$urandom, $urandom, $urandom, $urandom}, '1);
      end
    end
  endtask

  // Review case DR-9, every store size at every offset with the neighbours read back
  task automatic sizes_and_offsets();
    for (int size_log = 0; size_log < 4; size_log++) begin
      for (int lane = 0; lane < 8; lane += (1 << size_log)) begin
        logic [16:0] row;
        row = 17'(64 * (size_log * 8 + lane) + 8 * (lane % 8));
        core_access(0, 1, row, {$urandom, $urandom}, 8'(((1 << (1 << size_log)) - 1) << lane));
        core_access(1, 0, row - 17'd8, '0, '1);
        core_access(0, 0, row, '0, '1);
        core_access(1, 0, row + 17'd8, '0, '1);
      end
    end
    for (int size_log = 0; size_log < 5; size_log++) begin
      for (int lane = 0; lane < 16; lane += (1 << size_log)) begin
        addr_t dtcm_addr;
        addr_t itcm_addr;
        logic [15:0] be;
        be = 16'(((1 << (1 << size_log)) - 1) << lane);
        dtcm_addr = DtcmBase + 32'(16 * (size_log * 16 + lane));
        itcm_addr = 32'h0000_8000 + 32'(16 * (size_log * 16 + lane));
        sys_access(1, dtcm_addr, {$urandom, $urandom, $urandom, $urandom}, be);
        sys_access(0, dtcm_addr - 16, '0, '1);
        sys_access(0, dtcm_addr, '0, '1);
        sys_access(0, dtcm_addr + 16, '0, '1);
        sys_access(1, itcm_addr, {$urandom, $urandom, $urandom, $urandom}, be);
        sys_access(0, itcm_addr - 16, '0, '1);
        sys_access(0, itcm_addr, '0, '1);
        sys_access(0, itcm_addr + 16, '0, '1);
      end
    end
  endtask

  // Review case R-3, host byte 0 and core byte 1 of one word at every offset
  // in time from -6 to +6 cycles, and with the core keeping the bank busy
  // until the host starves.
  task automatic rmw_atomicity();
    for (int shift = -6; shift <= 6; shift++) begin
      for (int trial = 0; trial < 4; trial++) begin
        logic [16:0] word;
        byte unsigned host_byte;
        byte unsigned core_byte;
        word = 17'(256 + 64 * ((trial * 13 + shift + 6) % 28));
        host_byte = 8'($urandom);
        core_byte = 8'($urandom);
        fork
          begin
            if (shift > 0) idle(shift);
            sys_access(1, DtcmBase + 32'({word[16:4], 4'h0}), {16{host_byte}}, 16'(1) << word[3:0]);
          end
          begin
            if (shift < 0) idle(-shift);
            core_access(0, 1, word, {8{core_byte}}, 8'h02);
          end
          begin
            // Core loads to the same bank keep the system port waiting
            if (trial % 2 == 1) begin
              for (int k = 0; k < 8; k++) begin
                drive_core[1] = '{
                    valid: 1'b1,
                    we: 1'b0,
                    offset: word + 17'd64,
                    wdata: '0,
                    be: 8'hFF
                };
                @(negedge clk);
              end
              drive_core[1] = '0;
            end
          end
        join
        core_access(0, 0, word, '0, '1);
      end
    end
    // Core byte stores to the same word every cycle, so the host must win by starvation
    for (int trial = 0; trial < 8; trial++) begin
      logic [16:0] word;
      word = 17'(512 + 16 * trial);
      fork
        sys_access(1, DtcmBase + 32'({word[16:4], 4'h0}), {16{8'($urandom)}}, 16'(1) << word[3:0]);
        begin
          for (int k = 0; k < 12; k++) core_access(k % 2, 1, word, {8{8'($urandom)}}, 8'h02);
        end
      join
      core_access(0, 0, word, '0, '1);
    end
  endtask

  // Region states: writes, reads, fetch and region 4
  task automatic region_rules();
    for (int region = 0; region < 4; region++) begin
      addr_t base;
      base = 32'(region) * 32'h8000 + 32'h40;
      set_region(region, RegionLoading);
      sys_access(1, base, {4{$urandom}}, '1);
      set_region(region, RegionSealed);
      sys_access(1, base, {4{$urandom}}, '1);
      sys_access(1, base + 16, {4{$urandom}}, 16'h00F0);
      sys_access(0, base, '0, '1);
      drive_fetch = '{valid: 1'b1, addr: base};
      idle(2);
      drive_fetch = '0;
      set_region(region, RegionLive);
      sys_access(1, base, {4{$urandom}}, '1);
      drive_fetch = '{valid: 1'b1, addr: base};
      idle(2);
      drive_fetch = '0;
    end
    for (int ways = 0; ways < 4; ways++) begin
      itcm_ways = 2'(ways);
      set_region(4, RegionLoading);
      sys_access(1, Region4Base + 32'(ways) * 32'h2000 - 32'h10, {4{$urandom}}, '1);
      sys_access(1, Region4Base + 32'h10, {4{$urandom}}, '1);
      sys_access(0, Region4Base + 32'h10, '0, '1);
      sys_access(0, Region4Base + 32'(ways) * 32'h2000, '0, '1);
      set_region(4, RegionLive);
      sys_access(1, Region4Base + 32'h10, {4{$urandom}}, '1);
      drive_fetch = '{valid: 1'b1, addr: Region4Base + 32'h10};
      idle(2);
      drive_fetch = '{valid: 1'b1, addr: Region4Base + 32'(ways) * 32'h2000};
      idle(2);
      drive_fetch = '0;
    end
    set_region(4, RegionLoading);
    itcm_ways = '0;
    sys_access(0, 32'h0003_0000, '0, '1);
    sys_access(1, 32'h0200_0000, '0, '1);
    sys_access(0, 32'h8000_0000, '0, '1);
  endtask

  // A host read against a fetch stream on one LIVE region
  task automatic fetch_starvation();
    set_region(1, RegionLive);
    drive_fetch = '{valid: 1'b1, addr: 32'h0000_8000};
    for (int trial = 0; trial < 20; trial++) begin
      sys_access(0, 32'h0000_8000 + 32'(16 * trial), '0, '1);
      drive_fetch.addr = 32'h0000_8000 + 32'(16 * ($urandom_range(0, 60)));
    end
    drive_fetch = '0;
  endtask

  // Core ports kept busy on the system's banks
  task automatic dtcm_starvation();
    for (int trial = 0; trial < 40; trial++) begin
      logic [16:0] offset;
      offset = 17'(16 * $urandom_range(0, 127));
      fork
        sys_access($urandom_range(0, 1), DtcmBase + 32'(offset), {4{$urandom}}, $urandom_range(0, 1
                   ) ? 16'hFFFF : 16'h0F0F);
        begin
          for (int k = 0; k < 10; k++) begin
            drive_core[0] = '{
                valid: 1'b1,
                we: 1'($urandom_range(0, 1)),
                offset: offset,
                wdata: {$urandom, $urandom},
                be: 8'h0F
            };
            drive_core[1] = '{
                valid: 1'b1,
                we: 1'b0,
                offset: offset + 17'd8,
                wdata: '0,
                be: 8'hFF
            };
            @(negedge clk);
          end
          drive_core[0] = '0;
          drive_core[1] = '0;
        end
      join
    end
  endtask

  int unsigned seed;
  int random_cycles;

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("cycles=%d", random_cycles)) random_cycles = 20000;
    void'($urandom(seed));
    for (int r = 0; r < NumRegions; r++) model_state[r] = 0;
    for (int p = 0; p < NumMemSlots; p++) drive_core[p] = '0;
    drive_fetch = '0;
    region_set = 1'b0;
    region_set_idx = '0;
    region_set_state = RegionLoading;
    itcm_ways = '0;
    busy_banks = '0;
    sys_rmw_last = 1'b0;
    sys_wait = 0;
    claim_calc = '0;
    claim_next_model = '0;
    claim_now_model = '0;
    exp_fetch_valid = 1'b0;
    for (int p = 0; p < NumMemSlots; p++) exp_core_read[p] = 1'b0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    idle(2);

    preload();
    $display("tb_tcm: preload done at cycle %0d", cycle);
    sizes_and_offsets();
    $display("tb_tcm: sizes and offsets done at cycle %0d", cycle);
    rmw_atomicity();
    $display("tb_tcm: read-modify-write atomicity done at cycle %0d", cycle);
    region_rules();
    $display("tb_tcm: region rules done at cycle %0d", cycle);
    fetch_starvation();
    dtcm_starvation();
    $display("tb_tcm: starvation done at cycle %0d", cycle);

    // Random traffic on every port, regions 0 and 2 LIVE, 1 SEALED, 3 LOADING
    set_region(0, RegionLive);
    set_region(1, RegionSealed);
    set_region(2, RegionLive);
    set_region(3, RegionLoading);
    random_core  = 1'b1;
    random_fetch = 1'b1;
    random_sys   = 1'b1;
    for (int phase = 0; phase < 4; phase++) begin
      core_rate = (phase == 3) ? 100 : 30 + 20 * phase;
      sys_rate  = (phase == 3) ? 100 : 30;
      itcm_ways = 2'(phase);
      set_region(4, phase % 2 == 1 ? RegionLive : RegionLoading);
      idle(random_cycles / 8);
      // System reset in mid-traffic, with requests offered in the first cycle after it
      reset_pulse(3);
      set_region(0, RegionLive);
      set_region(1, RegionSealed);
      set_region(2, RegionLive);
      set_region(4, phase % 2 == 1 ? RegionLive : RegionLoading);
      idle(random_cycles / 8);
    end
    itcm_ways = '0;
    quiet();

    $display("tb_tcm: seed %0d, %0d cycles, %0d checks, %0d core grants, %0d system grants", seed,
             cycle, checks, core_grants, sys_grants);
    $display(
        "tb_tcm: %0d read-modify-writes, %0d starved system wins, longest wait %0d, %0d fetches withheld",
        rmw_count, starved_wins, max_sys_wait, fetch_withheld);
    $display("tb_tcm: %0d resets in mid-traffic", resets);
    if (starved_wins == 0) fail("no system request reached the starvation bound");
    if (errors != 0) begin
      $display("tb_tcm: FAILED with %0d errors", errors);
      $fatal(1);
    end
    $display("tb_tcm: PASSED");
    $finish;
  end

endmodule
