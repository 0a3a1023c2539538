// Unit testbench of the APB side of mz_debug, with a TCM responder and a core stand-in.
module tb_debug;
  import mz_pkg::*;

  int unsigned seed = 1;
  int unsigned transfers = 4000;
  int unsigned errors = 0;
  longint unsigned cycle = 0;

  logic clk = 1'b0;
  logic rst_n = 1'b1;
  logic dbg_req_n = 1'b0;

  always #5 clk = !clk;

  always @(posedge clk) cycle++;

  // DESIGN
  mz_apb_req_t apb_req;
  mz_apb_rsp_t apb_rsp;
  mz_sys_req_t sys_req;
  mz_sys_rsp_t sys_rsp;
  mz_dbg_req_t core_req;
  mz_dbg_rsp_t core_rsp;
  logic [1:0] cache_miss;
  logic icache_prefetch;
  logic perf_irq;
  logic monitor_irq;
  mz_dbg_trace_t trace;

  mz_debug dut (
      .clk_i            (clk),
      .rst_ni           (rst_n),
      .dbg_req_ni       (dbg_req_n),
      .apb_req_i        (apb_req),
      .apb_rsp_o        (apb_rsp),
      .sys_req_o        (sys_req),
      .sys_rsp_i        (sys_rsp),
      .core_o           (core_req),
      .core_i           (core_rsp),
      .cache_miss_i     (cache_miss),
      .icache_prefetch_i(icache_prefetch),
      .perf_irq_o       (perf_irq),
      .irq_o            (monitor_irq),
      .trace_o          (trace)
  );

  task automatic fail(string message);
    $display("ERROR cycle=%0d %s", cycle, message);
    errors++;
    if (errors > 20) $fatal(1, "tb_debug: too many errors");
  endtask

  // TCM RESPONDER
  // Grants after a random wait and answers after another. Rows above 0x0011_F000
  // answer SLVERR, as a sealed region would.
  bit [31:0] memory[bit [31:0]];
  int unsigned sys_writes = 0;
  int unsigned sys_reads = 0;
  bit sys_busy = 0;

  function automatic bit [31:0] mem_word(bit [31:0] addr);
    return memory.exists(addr) ? memory[addr] : addr ^ 32'h5a5a_0000;
  endfunction

  mz_sys_req_t pending;
  int unsigned wait_left = 0;
  int unsigned grant_wait = 0;  // cycles a request waits at least for its grant
  int unsigned valid_cycles = 0;

  always @(posedge clk) begin
    valid_cycles <= (sys_req.valid && !sys_rsp.gnt) ? valid_cycles + 1 : 0;
  end

  task automatic respond();
    sys_rsp.rvalid = 1'b1;
    sys_rsp.resp = (pending.addr >= 32'h0011_f000 && pending.addr < 32'h0012_0000) ?
        AxiRespSlverr : AxiRespOkay;
    for (int l = 0; l < 4; l++) begin
      bit [31:0] addr = pending.addr + 32'(4 * l);
      if (pending.we && pending.be[4*l+:4] == 4'hf && sys_rsp.resp == AxiRespOkay) begin
        memory[addr] = pending.wdata[32*l+:32];
      end
      sys_rsp.rdata[32*l+:32] = mem_word(addr);
      if (pending.we && pending.be[4*l+:4] != 4'h0 && pending.be[4*l+:4] != 4'hf)
        fail($sformatf("partial lane strobe %h", pending.be));
    end
    if (pending.we) sys_writes++;
    else sys_reads++;
    if (pending.src != SysSrcDebug) fail("system request without the debug source");
  endtask

  initial begin
    sys_rsp = '0;
    forever begin
      @(posedge clk);
      #1;
      sys_rsp = '0;
      if (sys_busy) begin
        if (wait_left == 0) begin
          respond();
          sys_busy = 0;
        end else begin
          wait_left--;
        end
      end else if (sys_req.valid && valid_cycles >= grant_wait && $urandom_range(0, 2) == 0) begin
        sys_rsp.gnt = 1'b1;
        pending = sys_req;
        sys_busy = 1;
        wait_left = $urandom_range(0, 4);
      end
    end
  end

  // CORE STAND-IN
  // The core halts a few cycles after the request, leaves the halt on
  // resume or step, and answers register accesses from its own array.
  bit core_halted = 0;
  bit core_running = 1;
  bit [31:0] core_regs[4][64];
  bit [31:0] core_pc = 32'h100;
  int unsigned halt_delay = 0;
  bit [NumPerfCounters-1:0] events;
  bit wp_events_on = 0;
  bit wp_irq_q = 0;  // a committed bundle hit watchpoint 0 with IRQ set
  bit core_manual = 0;  // a task drives the halt state and the events itself
  bit manual_halted = 0;
  bit manual_event = 0;
  mz_dbg_cause_e manual_cause = DbgCauseNone;

  always @(posedge clk) begin
    wp_irq_q <= wp_events_on && core_req.wp[0].irq && $urandom_range(0, 3) == 0;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      core_halted <= 0;
    end else if (!core_halted && core_req.halt) begin
      if (halt_delay == 0) begin
        core_halted <= 1;
        halt_delay  <= $urandom_range(0, 5);
      end else halt_delay <= halt_delay - 1;
    end else if (core_halted && (!core_req.halt || core_req.step)) begin
      core_halted <= 0;
    end
  end

  always_comb begin
    core_rsp = '0;
    core_rsp.running = core_running;
    core_rsp.halted = core_halted;
    core_rsp.pc = core_pc;
    core_rsp.event_valid = !core_halted && core_req.halt && halt_delay == 0;
    core_rsp.event_cause = DbgCauseHalt;
    if (core_manual) begin
      core_rsp.halted = manual_halted;
      core_rsp.event_valid = manual_event;
      core_rsp.event_cause = manual_cause;
    end
    if (core_req.reg_valid && core_halted) begin
      core_rsp.reg_ready = 1'b1;
      core_rsp.reg_err = core_req.reg_kind == DbgRegCr && core_req.reg_idx == 6'd20;
      core_rsp.reg_rdata = core_req.reg_we ? core_req.reg_wdata : core_regs[core_req.reg_kind][core_req.reg_idx];
    end
    core_rsp.perf_bundle = events[1];
    core_rsp.perf_stall_operand = events[2];
    core_rsp.perf_stall_lsu = events[3];
    core_rsp.perf_stall_fetch = events[4];
    core_rsp.perf_trap = events[7];
    core_rsp.wp_irq = wp_irq_q;
  end

  assign cache_miss = {events[6], events[5]};
  assign icache_prefetch = events[8];

  always @(posedge clk) begin
    if (core_req.reg_valid && core_halted && core_req.reg_we && !core_rsp.reg_err) begin
      core_regs[core_req.reg_kind][core_req.reg_idx] <= core_req.reg_wdata;
      if (core_req.reg_kind == DbgRegPc) core_pc <= {core_req.reg_wdata[31:2], 2'b00};
    end
  end

  initial events = '0;
  always @(posedge clk) begin
    #2;
    events = NumPerfCounters'($urandom());
  end

  // COUNTER MODEL
  // Counts on the same edges as the design from the events before the edge.
  bit [31:0] perf_model[NumPerfCounters];
  bit perf_en_model = 0;
  bit [NumPerfCounters-1:0] ovf_model = 0;

  always @(posedge clk) begin
    if (perf_en_model && rst_n && dut.internal_reset_nq) begin
      for (int c = 0; c < NumPerfCounters; c++) begin
        bit event_now;
        event_now = (c == 0) ? (core_running && !core_halted) : events[c];
        if (event_now) begin
          if (perf_model[c] == 32'hffff_ffff) ovf_model[c] = 1;
          perf_model[c]++;
        end
      end
    end
  end

  // APB DRIVER
  // The counter model is sampled in the cycle the read completes.
  bit [31:0] perf_seen[NumPerfCounters];

  task automatic apb(input bit write, input bit [11:0] addr, input bit [31:0] wdata,
                     output bit [31:0] rdata, output bit slverr, input bit [3:0] strb = 4'hf);
    int unsigned waited = 0;
    @(posedge clk);
    #1;
    apb_req = '0;
    apb_req.psel = 1'b1;
    apb_req.pwrite = write;
    apb_req.paddr = addr;
    apb_req.pwdata = wdata;
    apb_req.pstrb = write ? strb : 4'h0;
    @(posedge clk);
    #1;
    apb_req.penable = 1'b1;
    forever begin
      @(negedge clk);
      if (apb_rsp.pready) break;
      waited++;
      if (waited > 100) begin
        fail($sformatf("PREADY missing at %03h", addr));
        break;
      end
    end
    rdata = apb_rsp.prdata;
    slverr = apb_rsp.pslverr;
    perf_seen = perf_model;
    @(posedge clk);
    #1;
    apb_req = '0;
  endtask

  task automatic write_reg(bit [11:0] addr, bit [31:0] data, bit expect_err = 0);
    bit [31:0] rdata;
    bit slverr;
    apb(1, addr, data, rdata, slverr);
    if (slverr != expect_err)
      fail($sformatf("write %03h PSLVERR=%0d expected %0d", addr, slverr, expect_err));
  endtask

  task automatic check_reg(bit [11:0] addr, bit [31:0] expected, bit [31:0] mask = '1,
                           bit expect_err = 0);
    bit [31:0] rdata;
    bit slverr;
    apb(0, addr, 0, rdata, slverr);
    if (slverr != expect_err)
      fail($sformatf("read %03h PSLVERR=%0d expected %0d", addr, slverr, expect_err));
    else if (!expect_err && (rdata & mask) != (expected & mask))
      fail($sformatf("read %03h = %08h expected %08h mask %08h", addr, rdata, expected, mask));
  endtask

  // MONITOR INTERRUPT
  // irq_o is high in the cycle after an accepted DCTRL write with bit 3 set or
  // a watchpoint interrupt from the core, and low in every other cycle.
  int unsigned monitor_writes = 0;
  int unsigned monitor_watch = 0;
  int unsigned monitor_seen = 0;
  bit monitor_next = 0;
  bit dctrl_irq_write;

  assign dctrl_irq_write = apb_req.psel && apb_req.penable && apb_rsp.pready && apb_req.pwrite &&
      apb_req.paddr == 12'h000 && apb_req.pstrb == 4'hf && apb_req.pwdata[3];

  always @(posedge clk) begin
    monitor_next <= dut.internal_reset_nq && (dctrl_irq_write || core_rsp.wp_irq);
    if (dut.internal_reset_nq && dctrl_irq_write) monitor_writes++;
    if (dut.internal_reset_nq && core_rsp.wp_irq) monitor_watch++;
  end

  always @(negedge clk) begin
    if (monitor_irq === 1'b1) monitor_seen++;
    if (rst_n && monitor_irq !== monitor_next)
      fail($sformatf("irq_o %b, expected %b", monitor_irq, monitor_next));
  end

  task automatic write_dctrl(bit [31:0] data);
    write_reg(12'h000, data);
    if (monitor_irq !== data[3]) fail($sformatf("DCTRL write %08h: irq_o %b after the access", data, monitor_irq));
    @(posedge clk);
    #1;
    if (monitor_irq !== 1'b0) fail("irq_o high for more than one cycle");
  endtask

  // REGISTER MODEL
  bit [31:0] bp_model[NumBreakpoints];
  bit [31:0] wp_model[NumWatchpoints][3];
  bit [7:0] regsel_model = 0;
  bit [31:0] mem_addr_model = 0;
  bit [NumPerfCounters-1:0] irq_en_model = 0;
  bit bkpt_en_model = 0;

  function automatic void reset_model();
    foreach (bp_model[b]) bp_model[b] = 0;
    foreach (wp_model[w, f]) wp_model[w][f] = 0;
    regsel_model = 0;
    mem_addr_model = 0;
    irq_en_model = 0;
    bkpt_en_model = 0;
    perf_en_model = 0;
    ovf_model = 0;
    foreach (perf_model[c]) perf_model[c] = 0;
  endfunction

  task automatic check_core_outputs();
    #1;
    for (int b = 0; b < NumBreakpoints; b++) begin
      if (core_req.bp[b].enable !== bp_model[b][0] || {core_req.bp[b].addr, 2'b00} !== (bp_model[b] & 32'hffff_fffc))
        fail($sformatf("bp %0d output %h, model %h", b, core_req.bp[b], bp_model[b]));
    end
    for (int w = 0; w < NumWatchpoints; w++) begin
      if (core_req.wp[w].addr !== wp_model[w][0] || core_req.wp[w].mask !== wp_model[w][1] ||
          core_req.wp[w].read !== wp_model[w][2][0] || core_req.wp[w].write !== wp_model[w][2][1] ||
          core_req.wp[w].irq !== wp_model[w][2][2])
        fail($sformatf("wp %0d output differs from the model", w));
    end
    if (core_req.bkpt_en !== bkpt_en_model) fail("bkpt_en output differs from the model");
  endtask

  // RANDOM TRANSFERS
  task automatic random_transfer();
    int pick = $urandom_range(0, 99);
    bit [31:0] data = $urandom();
    if (pick < 15) begin
      int b = $urandom_range(0, NumBreakpoints - 1);
      write_reg(12'h020 + 12'(4 * b), data);
      bp_model[b] = data & 32'hffff_fffd;
      check_reg(12'h020 + 12'(4 * b), bp_model[b]);
    end else if (pick < 30) begin
      int w = $urandom_range(0, NumWatchpoints - 1);
      int f = $urandom_range(0, 2);
      write_reg(12'h040 + 12'(16 * w + 4 * f), data);
      wp_model[w][f] = (f == 2) ? data & 7 : data;
      check_reg(12'h040 + 12'(16 * w + 4 * f), wp_model[w][f]);
    end else if (pick < 40) begin
      write_reg(12'h010, data);
      regsel_model = data[7:0];
      check_reg(12'h010, 32'(regsel_model));
    end else if (pick < 45) begin
      bkpt_en_model = data[8];
      write_dctrl(data & 32'h108);
      check_reg(12'h000, {23'b0, bkpt_en_model, 8'b0});
    end else if (pick < 50) begin
      write_reg(12'h0c8, data);
      irq_en_model = data[NumPerfCounters-1:0];
      check_reg(12'h0c8, 32'(irq_en_model));
    end else if (pick < 75) begin
      mem_access($urandom_range(0, 1));
    end else if (pick < 85) begin
      int c = $urandom_range(0, NumPerfCounters - 1);
      bit [31:0] rdata;
      bit slverr;
      apb(0, 12'h100 + 12'(4 * c), 0, rdata, slverr);
      if (slverr || rdata != perf_seen[c])
        fail($sformatf("counter %0d = %08h, expected %08h", c, rdata, perf_seen[c]));
    end else if (pick < 90) begin
      bit [11:0] addr = 12'($urandom_range(0, 1023) * 4);
      bit known = addr inside {12'h000, 12'h004, 12'h008, 12'h010, 12'h014, 12'h080, 12'h084, 12'h0c0,
                               12'h0c4, 12'h0c8} || (addr >= 12'h020 && addr < 12'h030) ||
          (addr >= 12'h040 && addr < 12'h060 && addr[3:2] != 2'd3) || (addr >= 12'h100 && addr < 12'h124);
      if (!known) check_reg(addr, 0, 0, 1);
    end else if (pick < 95) begin
      bit [31:0] rdata;
      bit slverr;
      apb(1, 12'h020, data, rdata, slverr, 4'h3);
      if (!slverr) fail("partial strobe write not refused");
      check_reg(12'h020, bp_model[0]);
    end else begin
      check_core_outputs();
    end
  endtask

  // TCM ACCESS
  task automatic mem_access(bit write);
    bit [31:0] addr;
    bit [31:0] data = $urandom();
    bit [31:0] rdata;
    bit slverr;
    bit expect_err;
    int pick = $urandom_range(0, 9);
    if (pick == 0) addr = 32'h0030_0000 + 32'($urandom_range(0, 255) * 4);
    else if (pick == 1) addr = 32'h0011_f000 + 32'($urandom_range(0, 15) * 4);
    else addr = 32'h0010_0000 + 32'($urandom_range(0, 255) * 4);
    write_reg(12'h080, addr | 32'($urandom_range(0, 3)));
    expect_err = pick <= 1;
    apb(write, 12'h084, data, rdata, slverr);
    if (slverr != expect_err) fail($sformatf("MEM_DATA at %08h PSLVERR=%0d", addr, slverr));
    if (!write && !expect_err && rdata != mem_word(addr))
      fail($sformatf("MEM_DATA read %08h = %08h expected %08h", addr, rdata, mem_word(addr)));
    if (write && !expect_err && mem_word(addr) != data)
      fail($sformatf("MEM_DATA write %08h not in memory", addr));
    check_reg(12'h080, addr + 4);
    if (expect_err) begin
      check_reg(12'h004, 32'h4, 32'h4);
      write_reg(12'h004, 32'h4);
      check_reg(12'h004, 32'h0, 32'h4);
    end
  endtask

  // RUN CONTROL
  task automatic run_control();
    bit [31:0] value;
    check_reg(12'h004, 32'h2, 32'h3);
    write_reg(12'h000, 32'h1);
    repeat (10) @(posedge clk);
    check_reg(12'h004, 32'h13, 32'h73);
    // DPC and core registers while halted
    write_reg(12'h008, 32'h0000_0403);
    check_reg(12'h008, 32'h0000_0400);
    write_reg(12'h010, 32'h5);
    write_reg(12'h014, 32'hcafe_0005);
    check_reg(12'h014, 32'hcafe_0005);
    write_reg(12'h010, 32'h40 + 20);
    check_reg(12'h014, 0, 0, 1);
    write_reg(12'h010, 32'h30);
    check_reg(12'h014, 0, 0, 1);
    // A step leaves the halt for one pulse and halts again
    write_reg(12'h000, 32'h4);
    repeat (10) @(posedge clk);
    check_reg(12'h004, 32'h1, 32'h1);
    write_reg(12'h000, 32'h2);
    repeat (3) @(posedge clk);
    check_reg(12'h004, 32'h0, 32'h1);
    write_reg(12'h008, 32'h0, 1);
    write_reg(12'h010, 32'h5);
    check_reg(12'h014, 0, 0, 1);
    write_reg(12'h000, 32'h4);
    if (core_req.step) fail("step pulse while running");
    check_reg(12'h004, 32'h0, 32'h1);
  endtask

  // Directed monitor interrupt cases, with the core halted and running
  task automatic monitor_cases();
    bit [31:0] rdata;
    bit slverr;
    apb(1, 12'h000, 32'h8, rdata, slverr, 4'h1);
    if (!slverr) fail("partial strobe DCTRL write not refused");
    repeat (2) @(posedge clk);
    write_dctrl(32'h1);
    repeat (10) @(posedge clk);
    check_reg(12'h004, 32'h1, 32'h1);
    write_dctrl(32'h8);
    repeat (3) @(posedge clk);
    check_reg(12'h004, 32'h1, 32'h1);
    write_dctrl(32'ha);
    repeat (3) @(posedge clk);
    check_reg(12'h004, 32'h0, 32'h1);
    write_dctrl(32'h8);
    write_dctrl(32'h8);
    check_reg(12'h000, 32'h0, 32'h8);
    if (monitor_seen != 4 || monitor_writes != 4)
      fail($sformatf("directed cases: %0d pulses for %0d writes, expected 4", monitor_seen, monitor_writes));
  endtask

  // Watchpoint 0 set to interrupt, with the core stand-in reporting hits at
  // random, back to back included
  task automatic watch_cases();
    write_reg(12'h048, 32'h7);
    wp_model[0][2] = 7;
    check_reg(12'h048, 32'h7);
    check_core_outputs();
    wp_events_on = 1;
    repeat (20) random_register_write();
    repeat (200) @(posedge clk);
    wp_events_on = 0;
    write_reg(12'h048, 32'h3);
    wp_model[0][2] = 3;
    check_core_outputs();
    if (monitor_watch < 20) fail($sformatf("only %0d watchpoint interrupts", monitor_watch));
  endtask

  task automatic random_register_write();
    bit [31:0] data = $urandom();
    write_reg(12'h010, data);
    regsel_model = data[7:0];
  endtask

  // TRACE CHECK
  int unsigned trace_events = 0;

  always @(negedge clk) begin
    if (trace.valid) trace_events++;
  end

  // COUNTERS
  task automatic counters();
    write_reg(12'h0c0, 32'h3);
    perf_en_model = 1;
    foreach (perf_model[c]) perf_model[c] = 0;
    repeat (50) begin
      random_transfer();
    end
    write_reg(12'h104, 32'hffff_fff0);
    perf_model[1] = 32'hffff_fff0;
    write_reg(12'h0c8, 32'h2);
    irq_en_model = 2;
    repeat (100) @(posedge clk);
    check_reg(12'h0c4, 32'h2, 32'h2);
    if (!perf_irq) fail("perf_irq_o low with an enabled overflow");
    write_reg(12'h0c4, 32'h2);
    ovf_model[1] = 0;
    check_reg(12'h0c4, 32'h0, 32'h2);
  endtask

  // DEBUG RESET
  bit write_issued = 0;
  int unsigned issued_phases = 0;

  always @(negedge clk) begin
    if (sys_req.valid && sys_req.we) write_issued = 1;
  end

  // The reset request falls at every offset into a MEM_DATA write. A write
  // that reached the TCM lands whole, PREADY stays low from the request on,
  // no request leaves after the internal reset, and the registers read their
  // reset values afterwards.
  task automatic reset_phases();
    for (int offset = 0; offset < 12; offset++) begin
      bit [31:0] addr = 32'h0010_0800 + 32'(offset * 16);
      bit [31:0] data = $urandom();
      int unsigned writes_before = sys_writes;
      bit request_after = 0;
      write_issued = 0;
      write_reg(12'h020, 32'h0000_1235);
      write_reg(12'h080, addr);
      grant_wait = offset % 4;
      @(posedge clk);
      #1;
      apb_req = '0;
      apb_req.psel = 1'b1;
      apb_req.pwrite = 1'b1;
      apb_req.paddr = 12'h084;
      apb_req.pwdata = data;
      apb_req.pstrb = 4'hf;
      @(posedge clk);
      #1;
      apb_req.penable = 1'b1;
      repeat (offset) @(posedge clk);
      #1;
      dbg_req_n = 1'b0;
      fork
        begin
          repeat (30) begin
            @(negedge clk);
            if (!dut.internal_reset_nq && sys_req.valid) request_after = 1;
          end
        end
      join
      if (request_after)
        fail($sformatf("offset %0d: system request during the internal reset", offset));
      if (sys_writes != writes_before && mem_word(addr) != data)
        fail($sformatf("offset %0d: a partial TCM write", offset));
      if (write_issued && sys_writes == writes_before)
        fail($sformatf("offset %0d: an issued TCM write was dropped by the reset", offset));
      if (write_issued) issued_phases++;
      if (dut.internal_reset_nq) fail($sformatf("offset %0d: internal reset not asserted", offset));
      @(posedge clk);
      #1;
      apb_req   = '0;
      dbg_req_n = 1'b1;
      wait (!sys_busy);
      grant_wait = 0;
      reset_model();
      check_reg(12'h020, 32'h0);
      check_reg(12'h080, 32'h0);
      check_core_outputs();
    end
  endtask

  int unsigned open_writes = 0;

  // MEM_DATA transfer held open across a debug reset
  task automatic reset_open_transfer(bit write, int offset, int unsigned length);
    bit [31:0] addr = 32'h0010_0c00 + 32'($urandom_range(0, 63) * 4);
    bit [31:0] data = $urandom();
    bit [31:0] old_word = mem_word(addr);
    bit [31:0] rdata;
    bit slverr;
    int unsigned writes_before;
    int unsigned answers = 0;
    write_reg(12'h080, addr);
    writes_before = sys_writes;
    @(posedge clk);
    #1;
    apb_req = '0;
    apb_req.psel = 1'b1;
    apb_req.pwrite = write;
    apb_req.paddr = 12'h084;
    apb_req.pwdata = data;
    apb_req.pstrb = write ? 4'hf : 4'h0;
    if (offset < 0) dbg_req_n = 1'b0;
    @(posedge clk);
    #1;
    apb_req.penable = 1'b1;
    fork
      // The requester ends the transfer after its first PREADY
      for (int c = 0; c < 60; c++) begin
        @(negedge clk);
        if (apb_req.penable && apb_rsp.pready) begin
          answers++;
          rdata  = apb_rsp.prdata;
          slverr = apb_rsp.pslverr;
          @(posedge clk);
          #1;
          apb_req = '0;
        end
      end
      begin
        repeat (offset < 0 ? 0 : offset) @(posedge clk);
        #1;
        dbg_req_n = 1'b0;
        repeat (length) @(posedge clk);
        wait (!dut.internal_reset_nq);
        @(posedge clk);
        #1;
        dbg_req_n = 1'b1;
      end
    join
    wait (!sys_busy);
    if (answers != 1) fail($sformatf("offset %0d: open MEM_DATA transfer answered %0d times", offset, answers));
    if (sys_writes - writes_before > 1)
      fail($sformatf("offset %0d: %0d TCM writes for one MEM_DATA write", offset,
                     sys_writes - writes_before));
    if (memory.exists(32'h0)) fail($sformatf("offset %0d: a TCM write at the reset MEM_ADDR", offset));
    if (write && !slverr && (sys_writes == writes_before || mem_word(addr) != data))
      fail($sformatf("offset %0d: MEM_DATA write answered without error but not in memory", offset));
    if (write && slverr && mem_word(addr) != old_word && mem_word(addr) != data)
      fail($sformatf("offset %0d: MEM_DATA write left a foreign value", offset));
    if (!write && !slverr && rdata != mem_word(addr))
      fail($sformatf("offset %0d: MEM_DATA read %08h, word at %08h is %08h", offset, rdata, addr,
                     mem_word(addr)));
    if (write && offset >= 0 && slverr)
      fail($sformatf("offset %0d: an accepted MEM_DATA write answered with PSLVERR", offset));
    if (write && !slverr) open_writes++;
    reset_model();
    check_reg(12'h080, 32'h0);
  endtask

  // STEP ACROSS A DEBUG RESET
  task automatic pulse_event(mz_dbg_cause_e cause);
    @(posedge clk);
    #1;
    manual_event = 1'b1;
    manual_cause = cause;
    @(posedge clk);
    #1;
    manual_event  = 1'b0;
    manual_halted = 1'b1;
  endtask

  task automatic step_across_reset(int unsigned delay, int unsigned length);
    core_manual = 1;
    manual_halted = 0;
    write_reg(12'h000, 32'h1);
    pulse_event(DbgCauseHalt);
    // Own step, RESUME written while it runs
    write_reg(12'h000, 32'h4);
    if (!core_req.halt) fail("halt request dropped by STEP");
    @(posedge clk);
    #1;
    manual_halted = 0;
    write_reg(12'h000, 32'h2);
    pulse_event(DbgCauseStep);
    #1;
    if (!core_req.halt) fail("a RESUME written during a step ended the halt");
    check_reg(12'h004, 32'h21, 32'h71);
    // Step, then a debug reset before it ends
    write_reg(12'h000, 32'h4);
    @(posedge clk);
    #1;
    manual_halted = 0;
    repeat (delay) @(posedge clk);
    #1;
    dbg_req_n = 1'b0;
    repeat (length) @(posedge clk);
    #1;
    dbg_req_n = 1'b1;
    reset_model();
    repeat (delay) @(posedge clk);
    pulse_event(DbgCauseStep);
    repeat (2) @(posedge clk);
    #1;
    if (core_req.halt) fail($sformatf("end of a step from before a debug reset set the halt request (delay %0d)", delay));
    check_reg(12'h004, 32'h0, 32'h70);
    manual_halted = 0;
    core_manual = 0;
    repeat (3) @(posedge clk);
  endtask

  // PREADY while the reset is pending, checked every cycle
  always @(negedge clk) begin
    if (rst_n && dut.rst_state_q != dut.RstRun && apb_rsp.pready)
      fail("PREADY high while the debug reset is pending");
  end

  // MAIN
  initial begin
    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));
    else void'($urandom(seed));
    void'($value$plusargs("transfers=%d", transfers));
    apb_req = '0;
    reset_model();
    #1 rst_n = 1'b0;
    repeat (3) @(posedge clk);
    #1;
    rst_n = 1'b1;
    repeat (3) @(posedge clk);
    #1;
    dbg_req_n = 1'b1;
    repeat (3) @(posedge clk);

    run_control();
    monitor_cases();
    watch_cases();
    counters();
    write_reg(12'h0c0, 32'h0);
    perf_en_model = 0;
    for (int i = 0; i < int'(transfers); i++) random_transfer();
    check_core_outputs();
    reset_phases();
    for (int offset = -1; offset < 5; offset++) begin
      reset_open_transfer(1, offset, $urandom_range(1, 6));
      reset_open_transfer(0, offset, $urandom_range(1, 6));
    end
    for (int delay = 0; delay < 4; delay++) step_across_reset(delay, $urandom_range(1, 4));

    $display(
        "tb_debug: seed %0d, %0d TCM writes, %0d TCM reads, %0d trace events, %0d resets with a write in flight, %0d monitor interrupt cycles from %0d DCTRL writes and %0d watchpoint hits",
        seed, sys_writes, sys_reads, trace_events, issued_phases, monitor_seen, monitor_writes,
        monitor_watch);
    if (sys_writes == 0 || sys_reads == 0 || trace_events == 0 || issued_phases == 0 ||
        monitor_writes < 10 || open_writes == 0)
      fail("traffic missed a case class");
    if (errors == 0) $display("PASSED");
    else $display("FAILED with %0d errors", errors);
    $finish;
  end

endmodule
