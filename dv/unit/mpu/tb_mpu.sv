// Unit testbench of mz_mpu and mz_mpu_check against an independent model of the region rules.
module tb_mpu;
  import mz_pkg::*;

  localparam int unsigned NumChecks = 3;
  localparam int unsigned NumSets = 2;
  localparam int unsigned NumRegs = 16;

  int unsigned seed = 1;
  int unsigned iterations = 20000;
  int unsigned errors = 0;
  longint unsigned cycle = 0;
  longint unsigned checks_done = 0;
  longint unsigned refusals = 0;
  longint unsigned overlaps = 0;
  longint unsigned unmatched = 0;
  longint unsigned dropped_writes = 0;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #5 clk = !clk;

  always @(posedge clk) cycle++;

  // DESIGN
  mz_creg_req_t creg_req;
  mz_creg_rsp_t creg_rsp;
  mz_hreg_req_t host_req;
  mz_hreg_rsp_t host_rsp;
  logic switch_req;
  logic switch_set;
  logic core_running;
  logic core_switch_req;
  logic core_switch;
  logic switch_done;
  mz_mpu_set_t region;
  mz_mpu_trace_t trace;

  mz_mpu dut (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .creg_req_i    (creg_req),
      .creg_rsp_o    (creg_rsp),
      .host_req_i    (host_req),
      .host_rsp_o    (host_rsp),
      .switch_req_i  (switch_req),
      .switch_set_i  (switch_set),
      .core_running_i(core_running),
      .core_switch_o (core_switch_req),
      .core_switch_i (core_switch),
      .switch_done_o (switch_done),
      .region_o      (region),
      .trace_o       (trace)
  );

  addr_t check_addr[NumChecks];
  logic check_user[NumChecks];
  mz_mpu_access_e check_access[NumChecks];
  logic check_allow[NumChecks];

  for (genvar c = 0; c < NumChecks; c++) begin : g_check
    mz_mpu_check u_check (
        .region_i(region),
        .addr_i  (check_addr[c]),
        .user_i  (check_user[c]),
        .access_i(check_access[c]),
        .allow_o (check_allow[c])
    );
  end

  // MODEL
  // Registers are kept as the words software sees, and the rule is applied
  // by walking from region 15 down to the first one that contains the address.
  bit [31:0] base_word[NumSets][NumRegs];
  bit [31:0] limit_word[NumSets][NumRegs];
  bit [31:0] perm_word[NumSets][NumRegs];
  int active = 0;

  function automatic bit model_allow(bit [31:0] addr, bit user, int access);
    for (int r = NumRegs - 1; r >= 0; r--) begin
      bit [31:0] first = base_word[active][r];
      bit [31:0] last = limit_word[active][r] | 32'h1f;
      if (perm_word[active][r][8] && addr >= first && addr <= last) begin
        int bit_index = (user ? 4 : 0) + access;
        return perm_word[active][r][bit_index];
      end
    end
    return !user;
  endfunction

  function automatic int model_matches(bit [31:0] addr);
    int count = 0;
    for (int r = 0; r < NumRegs; r++) begin
      if (perm_word[active][r][8] && addr >= base_word[active][r] &&
          addr <= (limit_word[active][r] | 32'h1f))
        count++;
    end
    return count;
  endfunction

  function automatic bit model_known(bit [11:0] offset);
    if (offset == 12'h000) return 1;
    if (offset < 12'h100 || offset >= 12'h300) return 0;
    return offset[3:2] != 2'd3 && offset[1:0] == 2'd0;
  endfunction

  function automatic bit [31:0] model_read(bit [11:0] offset);
    int s;
    int r;
    if (offset == 12'h000) return 32'(active);
    s = (offset >> 8) - 1;
    r = (offset >> 4) & 15;
    case (offset[3:2])
      2'd0: return base_word[s][r];
      2'd1: return limit_word[s][r];
      default: return perm_word[s][r];
    endcase
  endfunction

  // Returns 1 when the write changes a register
  function automatic bit model_write(bit [11:0] offset, bit [31:0] data);
    int s;
    int r;
    if (offset == 12'h000 || !model_known(offset)) return 0;
    s = (offset >> 8) - 1;
    r = (offset >> 4) & 15;
    if (s == active) begin
      dropped_writes++;
      return 0;
    end
    case (offset[3:2])
      2'd0: base_word[s][r] = data & 32'hffff_ffe0;
      2'd1: limit_word[s][r] = data & 32'hffff_ffe0;
      default: perm_word[s][r] = data & 32'h0000_0177;
    endcase
    return 1;
  endfunction

  function automatic bit [31:0] model_stored(bit [11:0] offset, bit [31:0] data);
    return offset[3:2] == 2'd2 ? data & 32'h0000_0177 : data & 32'hffff_ffe0;
  endfunction

  // STIMULUS HELPERS
  // Addresses are drawn from a small window so that regions overlap often,
  // and near region edges so that the compares are exercised at both ends.
  bit [31:0] window_base;

  function automatic bit [31:0] random_grain_addr();
    return window_base + ($urandom_range(0, 63) << 5);
  endfunction

  function automatic bit [11:0] random_offset();
    int pick = $urandom_range(0, 99);
    if (pick < 3) return 12'h000;
    if (pick < 6) return 12'($urandom_range(0, 4095)) & 12'hffc;
    return 12'h100 + 12'($urandom_range(
        0, 1
    ) * 12'h100) + 12'($urandom_range(
        0, 15
    ) * 16) + 12'($urandom_range(
        0, 3
    ) * 4);
  endfunction

  function automatic bit [31:0] random_data(bit [11:0] offset);
    if (offset[3:2] == 2'd2)
      return $urandom() & ($urandom_range(
          0, 3
      ) == 0 ? 32'hffff_ffff : 32'h0000_0177) | ($urandom_range(
          0, 3
      ) != 0 ? 32'h100 : 0);
    if ($urandom_range(0, 3) == 0) return $urandom();
    return random_grain_addr() | 32'($urandom_range(0, 31));
  endfunction

  function automatic bit [31:0] random_check_addr();
    int pick = $urandom_range(0, 9);
    if (pick == 0) return $urandom();
    return random_grain_addr() | 32'($urandom_range(0, 31));
  endfunction

  task automatic fail(string message);
    $display("ERROR cycle=%0d %s", cycle, message);
    errors++;
    if (errors > 20) $fatal(1, "tb_mpu: too many errors");
  endtask

  task automatic idle_inputs();
    creg_req = '0;
    host_req = '0;
    switch_req = 1'b0;
    switch_set = 1'b0;
    core_switch = 1'b0;
    for (int c = 0; c < NumChecks; c++) begin
      check_addr[c]   = '0;
      check_user[c]   = 1'b0;
      check_access[c] = MpuRead;
    end
  endtask

  // TRACE CHECK
  // The trace of cycle n is seen in cycle n+1, so the expected events are
  // queued one cycle ahead.
  mz_mpu_trace_t expected_trace = '0;
  bit trace_armed = 0;

  always @(negedge clk) begin
    if (rst_n && trace_armed && trace !== expected_trace) begin
      fail($sformatf("trace %h, expected %h", trace, expected_trace));
    end
  end

  // CHECK PORTS
  // Every cycle the three checkers get random accesses, compared on the
  // falling edge against the model of the set active then.
  task automatic drive_checks();
    for (int c = 0; c < NumChecks; c++) begin
      check_addr[c]   = random_check_addr();
      check_user[c]   = 1'($urandom_range(0, 1));
      check_access[c] = mz_mpu_access_e'($urandom_range(0, 2));
    end
  endtask

  task automatic compare_checks();
    for (int c = 0; c < NumChecks; c++) begin
      bit expected = model_allow(check_addr[c], check_user[c], int'(check_access[c]));
      int hits = model_matches(check_addr[c]);
      checks_done++;
      if (!expected) refusals++;
      if (hits > 1) overlaps++;
      if (hits == 0) unmatched++;
      if (check_allow[c] !== expected) begin
        fail($sformatf(
             "check %0d addr=%08h user=%0d access=%0d set=%0d allow=%0d expected=%0d",
             c,
             check_addr[c],
             check_user[c],
             check_access[c],
             active,
             check_allow[c],
             expected
             ));
      end
    end
  endtask

  // ONE CYCLE OF RANDOM TRAFFIC
  // A core access, a host beat and the switch handshake may all fall in one
  // cycle. Reads are compared before the writes of the same cycle land.
  bit switch_pending = 0;
  int switch_target = 0;
  int switch_wait = 0;
  bit switch_via_core = 0;

  task automatic random_cycle();
    bit [11:0] core_offset;
    bit [31:0] core_data;
    bit core_write;
    bit core_valid;
    bit [11:0] host_wr_base;
    bit [11:0] host_rd_base;
    bit [7:0] strb;
    bit host_write;
    bit [1:0] rd_lanes;
    mz_mpu_trace_t next_trace;
    bit switch_now;

    @(negedge clk);
    idle_inputs();
    drive_checks();
    next_trace = '0;

    // Core register access
    core_valid = $urandom_range(0, 2) == 0;
    core_write = $urandom_range(0, 1);
    core_offset = random_offset();
    core_data = random_data(core_offset);
    creg_req.valid = core_valid;
    creg_req.we = core_write;
    creg_req.offset = 16'h2000 | 16'(core_offset);
    creg_req.wdata = core_data;

    // Host beat, two lanes
    host_write = $urandom_range(0, 2) == 0;
    host_wr_base = random_offset() & 12'hff8;
    case ($urandom_range(
        0, 5
    ))
      0: strb = 8'h0f;
      1: strb = 8'hf0;
      2: strb = 8'h03;
      default: strb = 8'hff;
    endcase
    host_req.wr_offset = host_wr_base[11:3];
    host_req.wr_strb = strb;
    host_req.wr_data = {random_data(host_wr_base | 12'h4), random_data(host_wr_base)};
    host_rd_base = random_offset() & 12'hff8;
    rd_lanes = 2'($urandom_range(0, 3));
    host_req.rd_offset = host_rd_base[11:3];
    host_req.rd_lanes = rd_lanes;

    // Switch request
    if (!switch_pending && $urandom_range(0, 30) == 0) begin
      switch_pending = 1;
      switch_target = $urandom_range(0, 1);
      switch_wait = 0;
      switch_via_core = $urandom_range(0, 1);
    end
    switch_req   = switch_pending;
    switch_set   = 1'(switch_target);
    core_running = switch_via_core;

    #1;

    // Responses seen before the edge
    if (core_valid) begin
      bit known = model_known(core_offset);
      if (creg_rsp.err !== !known)
        fail($sformatf("core offset %03h err=%0d", core_offset, creg_rsp.err));
      if (!core_write && known && creg_rsp.rdata !== model_read(core_offset)) begin
        fail($sformatf(
             "core read %03h = %08h, expected %08h",
             core_offset,
             creg_rsp.rdata,
             model_read(
                 core_offset
             )
             ));
      end
    end
    begin
      bit expected_err = 0;
      for (int l = 0; l < 2; l++) begin
        bit [11:0] offset = host_wr_base | 12'(4 * l);
        bit [ 3:0] lane_strb = strb[4*l+:4];
        if (lane_strb != 0 && (!model_known(offset) || lane_strb != 4'hf)) expected_err = 1;
      end
      if (host_rsp.wr_err !== expected_err)
        fail($sformatf("host write %03h strb %02h err=%0d", host_wr_base, strb, host_rsp.wr_err));
      host_write = host_write && !expected_err;
      host_req.wr_valid = host_write;
    end
    begin
      bit expected_err = 0;
      for (int l = 0; l < 2; l++) begin
        bit [11:0] offset = host_rd_base | 12'(4 * l);
        if (rd_lanes[l]) begin
          if (!model_known(offset)) expected_err = 1;
          else if (host_rsp.rd_data[32*l+:32] !== model_read(offset))
            fail($sformatf(
                 "host read %03h = %08h, expected %08h",
                 offset,
                 host_rsp.rd_data[32*l+:32],
                 model_read(
                     offset
                 )
                 ));
        end
      end
      if (host_rsp.rd_err !== expected_err)
        fail($sformatf("host read %03h lanes %0d err=%0d", host_rd_base, rd_lanes, host_rsp.rd_err
             ));
    end

    // The commit stage takes a core switch after a random wait
    switch_now = 0;
    if (switch_pending && !switch_done) begin
      if (switch_via_core) begin
        if (core_switch_req !== 1'b1) fail("core switch not requested while running");
        if (switch_wait >= 2 && $urandom_range(0, 2) == 0) begin
          core_switch = 1'b1;
          switch_now  = 1;
        end
        switch_wait++;
      end else begin
        if (core_switch_req !== 1'b0) fail("core switch requested while the core is not running");
        switch_now = 1;
      end
    end
    if (switch_done && core_switch_req !== 1'b0) fail("core switch requested in the done cycle");

    compare_checks();

    @(posedge clk);

    // Model update in slot order: core, host lanes, then the switch
    if (core_valid && core_write && model_write(core_offset, core_data)) begin
      next_trace.write[0] = '{
          valid: 1'b1,
          offset: core_offset,
          data: model_stored(core_offset, core_data)
      };
    end
    if (host_write) begin
      for (int l = 0; l < 2; l++) begin
        bit [11:0] offset = host_wr_base | 12'(4 * l);
        bit [31:0] data = host_req.wr_data[32*l+:32];
        if (strb[4*l+:4] != 0 && model_write(offset, data)) begin
          next_trace.write[l+1] = '{
              valid: 1'b1,
              offset: offset,
              data: model_stored(offset, data)
          };
        end
      end
    end
    if (switch_now) begin
      active = switch_target;
      next_trace.sw_valid = 1'b1;
      next_trace.sw_set = 1'(switch_target);
    end
    if (switch_pending && switch_done) switch_pending = 0;
    expected_trace = next_trace;
    trace_armed = 1;
  endtask

  // DIRECTED CASES
  // Region 0 covers a window for the supervisor only, region 1 a part of it
  // for the user, and region 2 sits inside region 1 with no permission, so
  // the highest region decides on every overlap.
  task automatic directed();
    bit [31:0] base = 32'h0010_0000;
    idle_inputs();
    core_running = 1'b0;
    for (int s = 0; s < NumSets; s++) begin
      for (int r = 0; r < NumRegs; r++) begin
        base_word[s][r]  = 0;
        limit_word[s][r] = 0;
        perm_word[s][r]  = 0;
      end
      limit_word[s][0] = 32'hffff_ffe0;
      perm_word[s][0]  = 32'h0000_0177;
    end
    active = 0;
    @(negedge clk);
    for (int s = 0; s < NumSets; s++) begin
      for (int f = 0; f < 3; f++) begin
        bit [11:0] offset = 12'h100 + 12'(s * 12'h100) + 12'(4 * f);
        host_reg_read_check(offset, model_read(offset));
      end
    end
    directed_check(32'h8000_0000, 1, MpuExec, 1, "open region 0 after reset");
    // Set 1 is the inactive one after reset, and its region 0 is closed first
    host_reg_write(12'h108 + 12'h100, 32'h0);
    host_reg_write(12'h100 + 12'h100, base);
    host_reg_write(12'h104 + 12'h100, base + 32'h1000);
    host_reg_write(12'h108 + 12'h100, 32'h0000_0107);
    host_reg_write(12'h110 + 12'h100, base + 32'h400);
    host_reg_write(12'h114 + 12'h100, base + 32'h7e0);
    host_reg_write(12'h118 + 12'h100, 32'h0000_0177);
    host_reg_write(12'h120 + 12'h100, base + 32'h600);
    host_reg_write(12'h124 + 12'h100, base + 32'h600);
    host_reg_write(12'h128 + 12'h100, 32'h0000_0100);
    // A write to the active set is dropped
    host_reg_write(12'h100, 32'hdead_bee0);
    directed_check(base + 32'h400, 1, MpuRead, 1, "user in the open region before the switch");
    directed_check(base + 32'h400, 0, MpuWrite, 1, "supervisor in the open region");
    switch_to(1);
    directed_check(base + 32'h3ff, 1, MpuRead, 0, "user below region 1");
    directed_check(base + 32'h400, 1, MpuRead, 1, "user at the base of region 1");
    directed_check(base + 32'h7ff, 1, MpuExec, 1, "user at the last byte of region 1");
    directed_check(base + 32'h800, 1, MpuRead, 0, "user past region 1");
    directed_check(base + 32'h600, 0, MpuRead, 0, "region 2 inside region 1 refuses");
    directed_check(base + 32'h61f, 1, MpuWrite, 0, "last byte of region 2");
    directed_check(base + 32'h620, 1, MpuWrite, 1, "first byte after region 2");
    directed_check(base + 32'h1000, 0, MpuExec, 1, "last granule of region 0");
    directed_check(base + 32'h1020, 1, MpuRead, 0, "past region 0, user");
    directed_check(base + 32'h1020, 0, MpuRead, 1, "past region 0, supervisor");
    directed_check(32'h0000_0000, 0, MpuExec, 1, "set 0 unchanged after the drop");
    if (base_word[0][0] != 0) fail("model took a write to the active set");
    @(negedge clk);
    host_reg_read_check(12'h100, 32'h0);
  endtask

  task automatic host_reg_write(bit [11:0] offset, bit [31:0] data);
    idle_inputs();
    host_req.wr_offset = offset[11:3];
    host_req.wr_strb   = offset[2] ? 8'hf0 : 8'h0f;
    host_req.wr_data   = offset[2] ? {data, 32'h0} : {32'h0, data};
    host_req.wr_valid  = 1'b1;
    @(posedge clk);
    void'(model_write(offset, data));
    #1;
    idle_inputs();
    trace_armed = 0;
    @(negedge clk);
  endtask

  task automatic host_reg_read_check(bit [11:0] offset, bit [31:0] expected);
    idle_inputs();
    host_req.rd_offset = offset[11:3];
    host_req.rd_lanes  = offset[2] ? 2'b10 : 2'b01;
    #1;
    if (host_rsp.rd_data[32*offset[2]+:32] !== expected) begin
      fail($sformatf(
           "host read %03h = %08h, expected %08h",
           offset,
           host_rsp.rd_data[32*offset[2]+:32],
           expected
           ));
    end
  endtask

  task automatic switch_to(int target);
    idle_inputs();
    switch_req   = 1'b1;
    switch_set   = 1'(target);
    core_running = 1'b0;
    do @(posedge clk); while (!switch_done);
    #1;
    idle_inputs();
    active = target;
    @(negedge clk);
  endtask

  task automatic directed_check(bit [31:0] addr, bit user, mz_mpu_access_e access, bit expected,
                                string name);
    check_addr[0]   = addr;
    check_user[0]   = user;
    check_access[0] = access;
    #1;
    if (model_allow(addr, user, int'(access)) != expected) fail($sformatf("model: %s", name));
    if (check_allow[0] !== expected) begin
      fail($sformatf("%s: addr=%08h allow=%0d expected=%0d", name, addr, check_allow[0], expected));
    end
  endtask

  // MAIN
  initial begin
    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));
    else void'($urandom(seed));
    void'($value$plusargs("iterations=%d", iterations));
    idle_inputs();
    core_running = 1'b0;
    repeat (3) @(posedge clk);
    #1;
    rst_n = 1'b1;
    @(negedge clk);

    directed();

    window_base = 32'h0010_0000 + ($urandom_range(0, 15) << 12);
    for (int i = 0; i < int'(iterations); i++) begin
      if (i % 5000 == 4999) window_base = $urandom() & 32'hffff_f000;
      random_cycle();
    end

    $display(
        "tb_mpu: seed %0d, %0d checks, %0d refused, %0d on overlaps, %0d unmatched, %0d writes dropped",
        seed, checks_done, refusals, overlaps, unmatched, dropped_writes);
    if (overlaps == 0 || unmatched == 0 || refusals == 0 || dropped_writes == 0) begin
      fail("random traffic missed a case class");
    end
    if (errors == 0) $display("PASSED");
    else $display("FAILED with %0d errors", errors);
    $finish;
  end

endmodule
