// Retire-record comparison against the reference model, one bundle at a time.
module mz_lockstep
  import mz_pkg::*;
  import mz_tb_pkg::*;
  import mz_dram_pkg::*;
(
    input logic      clk_i,
    input logic      rst_ni,
    input mz_trace_t trace_i
);

  // CONTROL
  bit enabled = 0;                    // the model runs the program
  bit end_seen = 0;                   // trap 31 retired
  bit quiet_ok = 0;                   // the core is being quiesced
  int unsigned stall_limit = 20000;
  bit print_records = 0;              // +records lists every record, for debugging a test

  // STATISTICS
  longint unsigned bundles = 0;
  longint unsigned first_cycle = 0;
  longint unsigned last_cycle = 0;
  longint unsigned end_cycle = 0;
  int unsigned last_pc = 0;
  int unsigned quiet_cycles = 0;

  // Kernel window, from the first bundle at measure_start to the last at measure_end
  bit measure_on = 0;
  int unsigned measure_start = 0;
  int unsigned measure_end = 0;
  int unsigned measure_skip = 0;      // passes through measure_start left out of the window
  int unsigned measure_seen = 0;
  bit measure_running = 0;
  longint unsigned measure_first = 0;
  longint unsigned measure_last = 0;
  longint unsigned measure_bundles = 0;
  longint unsigned measure_bundles_at_last = 0;

  // Watched bundles, each reported with the cycles since the bundle retired before it
  int unsigned watch_pc[$];
  longint unsigned watch_prev = 0;

  function automatic void start(int unsigned boot_pc);
    mzm_reset(boot_pc);
    enabled = 1;
    end_seen = 0;
    bundles = 0;
    quiet_cycles = 0;
    quiet_ok = 0;
    measure_running = 0;
    measure_seen = 0;
    measure_bundles = 0;
    measure_first = 0;
    measure_last = 0;
  endfunction

  function automatic void stop();
    enabled = 0;
  endfunction

  initial print_records = $test$plusargs("records");

  // COMPARISON
  int unsigned mismatches;
  int unsigned record_pc;

  function automatic void check(string field, int index, longint unsigned expected, longint unsigned seen);
    string name = index < 0 ? field : $sformatf("%s[%0d]", field, index);
    if (expected != seen) begin
      $display("FAIL test=%s seed=%0d cycle=%0d pc=%08h field=%s expected=%0h seen=%0h", test_name, seed,
               cycle, record_pc, name, expected, seen);
      mismatches++;
    end
  endfunction

  function automatic longint unsigned size_mask(int unsigned size);
    return size >= 3 ? 64'hffff_ffff_ffff_ffff : (64'h1 << (8 << size)) - 1;
  endfunction

  function automatic longint unsigned model_pair(int field_lo, int field_hi, int index);
    return {32'(mzm_last(field_hi, index)), 32'(mzm_last(field_lo, index))};
  endfunction

  // A load whose bits may read either way must match the model in every other bit.
  // Only then does the model take the bits the design read.
  function automatic void loose_check(int s, mz_retire_slot_t slot);
    word_t loose = mzm_loose_bits(int'(mzm_last(MZM_RD, s)));
    word_t expected = mzm_last(MZM_RD_LO, s);
    if ((model_pair(MZM_RD_LO, MZM_RD_HI, s) ^ slot.rd_data) & ~64'(loose)) begin
      $display("FAIL test=%s seed=%0d cycle=%0d pc=%08h field=RD_DATA[%0d] expected=%08h with bits %08h either way seen=%0h",
               test_name, seed, cycle, record_pc, s, expected, loose, slot.rd_data);
      mismatches++;
      return;
    end
    if ((expected ^ slot.rd_data[31:0]) & loose) cover_hit("load_loose_bits_differ");
    mzm_set_reg(int'(slot.rd), slot.rd_data[31:0]);
  endfunction

  // A load of a sync word, of a byte a failed fill left open or of a cache or DMA status
  // register must return one of the values the model lists for it. Only then does the
  // model take the value the design read.
  function automatic void choice_check(int s, mz_retire_slot_t slot);
    int rd = int'(mzm_last(MZM_RD, s));
    int count = mzm_choice_count(rd);
    string values = "";
    bit found = 0;
    for (int k = 0; k < count; k++) begin
      longint unsigned value = {32'(mzm_choice_value(rd, k, 1)), 32'(mzm_choice_value(rd, k, 0))};
      if (k < 8) values = {values, k == 0 ? "" : "/", $sformatf("%0h", value)};
      found |= value == slot.rd_data;
    end
    if (count > 8) values = {values, $sformatf(" and %0d more", count - 8)};
    if (count < 0) values = "a value the model cannot decide (more writes than it keeps)";
    if (!found) begin
      $display("FAIL test=%s seed=%0d cycle=%0d pc=%08h field=RD_DATA[%0d] expected=one of %s seen=%0h", test_name,
               seed, cycle, record_pc, s, values, slot.rd_data);
      mismatches++;
      return;
    end
    if (slot.rd_data != model_pair(MZM_RD_LO, MZM_RD_HI, s)) cover_hit("load_choice_other_value");
    if (mzm_choice_status(rd) != 0) cover_hit(count > 1 ? "status_load_window" : "status_load_exact");
    mzm_take_load(rd, slot.rd_data[31:0], slot.rd_data[63:32]);
  endfunction

  function automatic void compare(mz_retire_t r);
    int status;
    bit trapped;
    mismatches = 0;
    record_pc = r.pc;
    if (r.trap && r.cause[4:0] == CauseFetchBus && read_error_seen(r.faddr, 16)) mzm_bus_error(0, r.faddr);
    if (r.trap && r.cause[4:0] == CauseLoadBus && read_error_seen(r.faddr, 64)) mzm_bus_error(1, r.faddr);
    if (r.irq) begin
      irq_entry(r);
      if (mismatches != 0) begin
        errors += mismatches;
        $finish;
      end
      return;
    end
    status = mzm_step();
    mzm_bus_error(-1, 0);
    if (status < 0) begin
      fail($sformatf("pc=%08h field=MODEL expected=step seen=model error %0d", r.pc, status));
      $finish;
      return;
    end
    if (status == MzmStepWait) begin
      fail($sformatf("pc=%08h field=RETIRE expected=none (model waits in WFI) seen=bundle", r.pc));
      $finish;
      return;
    end

    // Bundle
    check("PC", -1, mzm_last(MZM_PC, 0), r.pc);
    check("LEN", -1, mzm_last(MZM_LEN, 0), r.len);
    for (int i = 0; i < int'(r.len) && i < 3; i++) check("WORD", i, mzm_last(MZM_WORD, i), r.word[i]);
    check("NEXT_PC", -1, mzm_last(MZM_NEXT_PC, 0), r.next_pc);
    trapped = mzm_last(MZM_TRAP, 0) != 0;
    check("TRAP", -1, trapped, r.trap);
    if (trapped) begin
      check("CAUSE", -1, mzm_last(MZM_CAUSE, 0), r.cause);
      check("FADDR", -1, mzm_last(MZM_FADDR, 0), r.faddr);
    end

    // Register and immediate writes
    for (int s = 0; s < 3; s++) begin
      bit we = mzm_last(MZM_RD_WE, s) != 0;
      check("RD_WE", s, we, r.slot[s].rd_we);
      if (we && r.slot[s].rd_we) begin
        check("RD_PAIR", s, mzm_last(MZM_RD_PAIR, s), r.slot[s].rd_pair);
        check("RD", s, mzm_last(MZM_RD, s), r.slot[s].rd);
        if (mzm_choice_count(int'(mzm_last(MZM_RD, s))) != 0) choice_check(s, r.slot[s]);
        else if (mzm_loose_bits(int'(mzm_last(MZM_RD, s))) != 0) loose_check(s, r.slot[s]);
        else check("RD_DATA", s, model_pair(MZM_RD_LO, MZM_RD_HI, s), r.slot[s].rd_data);
      end
      we = mzm_last(MZM_IMM_WE, s) != 0;
      check("IMM_WE", s, we, r.slot[s].imm_we);
      if (we && r.slot[s].imm_we) begin
        check("IMM_IDX", s, mzm_last(MZM_IMM_IDX, s), r.slot[s].imm_idx);
        check("IMM_DATA", s, mzm_last(MZM_IMM_DATA, s), r.slot[s].imm_data);
      end
    end

    // Stores and address generators, index 0 for slot 1
    for (int m = 0; m < 2; m++) begin
      bit valid = mzm_last(MZM_ST_VALID, m) != 0;
      check("ST_VALID", m, valid, r.store[m].valid);
      if (valid && r.store[m].valid) begin
        int unsigned size = mzm_last(MZM_ST_SIZE, m);
        check("ST_ADDR", m, mzm_last(MZM_ST_ADDR, m), r.store[m].addr);
        check("ST_SIZE", m, size, r.store[m].size);
        check("ST_DATA", m, model_pair(MZM_ST_LO, MZM_ST_HI, m) & size_mask(size),
              r.store[m].data & size_mask(size));
        shadow_forget(r.store[m].addr, 1 << size);
        if (mzm_last(MZM_ST_ADDR, m) == CregBase + 32'(RegIcInvCtrl) && mzm_last(MZM_ST_LO, m) & 1)
          icache_release_epoch++;
        if (mzm_last(MZM_ST_ADDR, m) >= DramBase)
          note_core_store(mzm_last(MZM_ST_ADDR, m), 1 << size, model_pair(MZM_ST_LO, MZM_ST_HI, m));
        if (mzm_last(MZM_ST_ADDR, m) - (CregBase + 32'(RegDmaBase)) < 32'h100)
          mz_dma_model_pkg::register_store(mzm_last(MZM_ST_ADDR, m) - (CregBase + 32'(RegDmaBase)),
                                           mzm_last(MZM_ST_LO, m));
      end
      valid = mzm_last(MZM_AG_WE, m) != 0;
      check("AG_WE", m, valid, r.ag[m].we);
      if (valid && r.ag[m].we) begin
        check("AG_IDX", m, mzm_last(MZM_AG_IDX, m), r.ag[m].ag);
        check("AG_VAL", m, mzm_last(MZM_AG_VAL, m), r.ag[m].index);
      end
    end

    // Control registers and loops
    check("CR_WE", -1, mzm_last(MZM_CR_WE, 0), r.cr_we);
    if (r.cr_we && mzm_last(MZM_CR_WE, 0) != 0) begin
      check("CR_IDX", -1, mzm_last(MZM_CR_IDX, 0), r.cr_idx);
      check("CR_DATA", -1, mzm_last(MZM_CR_DATA, 0), r.cr_data);
    end
    for (int n = 0; n < 2; n++) begin
      bit we = mzm_last(MZM_LOOP_WE, n) != 0;
      check("LOOP_WE", n, we, r.loop[n].we);
      if (we && r.loop[n].we) begin
        check("LOOP_START", n, mzm_last(MZM_LOOP_START, n), r.loop[n].start);
        check("LOOP_END", n, mzm_last(MZM_LOOP_END, n), r.loop[n].end_addr);
        check("LOOP_COUNT", n, mzm_last(MZM_LOOP_COUNT, n), r.loop[n].count);
      end
    end

    debug_check(r);

    if (mismatches != 0) begin
      errors += mismatches;
      $finish;
    end
  endfunction

  // DEBUG EVENTS
  // A bundle at an enabled breakpoint retires only as the first after RESUME or STEP.
  bit debug_hold = 0;                 // a halt or step is requested, no interrupt is due
  bit debug_resumed = 0;              // the next bundle may sit on a breakpoint
  logic [31:0] breakpoint[4] = '{default: '0};
  longint unsigned breakpoint_armed[4] = '{default: 0}; // first record cycle the breakpoint applies to
  longint unsigned debug_halts = 0;
  longint unsigned watch_irq_hits = 0;  // bundles that hit a watchpoint with IRQ set

  function automatic void debug_check(mz_retire_t r);
    int events = mzm_dbg_events();
    for (int b = 0; b < 4; b++) begin
      if (breakpoint[b][0] && r.pc[31:2] == breakpoint[b][31:2] && !debug_resumed && cycle >= breakpoint_armed[b])
      begin
        $display("FAIL test=%s seed=%0d cycle=%0d pc=%08h field=DBG_BREAKPOINT expected=halt before the bundle seen=retired",
                 test_name, seed, cycle, r.pc);
        mismatches++;
      end
    end
    debug_resumed = 0;
    if (events & 4) watch_irq_hits++;
    events &= 3;
    if (events != 0) check("DBG_HALT", -1, 1, r.dbg_halt);
    if (r.dbg_halt && events == 0 && !debug_hold) begin
      $display("FAIL test=%s seed=%0d cycle=%0d pc=%08h field=DBG_HALT expected=0 (no request or event) seen=1",
               test_name, seed, cycle, r.pc);
      mismatches++;
    end
    if (r.dbg_halt) begin
      debug_halts++;
      cover_hit((events & 1) != 0 ? "dbg_halt_bkpt" : (events & 2) != 0 ? "dbg_halt_watchpoint" : "dbg_halt_request");
    end
  endfunction

  // Trace events after the record
  logic [15:0] edge_hidden = '0;      // edge inputs kept from the model (checker self-test only)
  bit switch_fresh = 0;               // an MPU set switch came after the last record
  bit debug_write_expected = 0;
  int debug_write_kind = 0;
  int debug_write_index = 0;
  int unsigned debug_write_value = 0;

  function automatic int unsigned model_register(int kind, int index);
    case (kind)
      0: return mzm_get_reg(index);
      1: return mzm_get_imm(index);
      2: return mzm_get_cr(index);
      default: return mzm_get_pc();
    endcase
  endfunction

  function automatic void trace_events(mz_trace_t t);
    mzm_irq_edges(32'(t.irq.inputs & ~edge_hidden));
    if (t.dbg.valid) begin
      if (!debug_write_expected)
        fail($sformatf("field=DBG_WRITE expected=none seen=kind %0d index %0d", t.dbg.kind, t.dbg.idx));
      else begin
        mzm_dbg_write(debug_write_kind, debug_write_index, debug_write_value);
        if (int'(t.dbg.kind) != debug_write_kind || int'(t.dbg.idx) != debug_write_index ||
            t.dbg.data != model_register(debug_write_kind, debug_write_index))
          fail($sformatf("field=DBG_WRITE expected=kind %0d index %0d data %08h seen=kind %0d index %0d data %08h",
                         debug_write_kind, debug_write_index, model_register(debug_write_kind, debug_write_index),
                         t.dbg.kind, t.dbg.idx, t.dbg.data));
        cover_hit("dbg_register_write");
      end
      debug_write_expected = 0;
    end
    for (int slot = 0; slot < MpuWriteSlots; slot++) begin
      if (t.mpu.write[slot].valid) begin
        word_t expected = {mzm_read8(CregBase + 32'h2003 + 32'(t.mpu.write[slot].offset)),
                           mzm_read8(CregBase + 32'h2002 + 32'(t.mpu.write[slot].offset)),
                           mzm_read8(CregBase + 32'h2001 + 32'(t.mpu.write[slot].offset)),
                           mzm_read8(CregBase + 32'h2000 + 32'(t.mpu.write[slot].offset))};
        if (expected != t.mpu.write[slot].data)
          fail($sformatf("field=MPU_WRITE[%0d] offset=%03h expected=%08h seen=%08h", slot,
                         t.mpu.write[slot].offset, expected, t.mpu.write[slot].data));
      end
    end
    if (t.mpu.sw_valid && int'(t.mpu.sw_set) != mpu_commit_set)
      fail($sformatf("field=MPU_SWITCH expected=%s seen=set %0d",
                     mpu_commit_set < 0 ? "no switch (no MPU_COMMIT open)" : $sformatf("set %0d", mpu_commit_set),
                     t.mpu.sw_set));
    if (t.mpu.sw_valid && mpu_switch_defer) begin
      mpu_switch_deferred = int'(t.mpu.sw_set);
    end else if (t.mpu.sw_valid) begin
      mzm_mpu_switch(int'(t.mpu.sw_set));
      cover_hit("mpu_switch");
      switch_fresh = 1;
    end
  endfunction

  // An MPU_COMMIT written during the core-reset sequence switches after the reset, which the
  // model takes later, when the AP sees the core held. Its switch waits for that.
  bit mpu_switch_defer = 0;
  int mpu_switch_deferred = -1;
  int mpu_commit_set = -1;            // the set an open MPU_COMMIT names, -1 for none

  function automatic void mpu_switch_release();
    if (mpu_switch_deferred >= 0) begin
      mzm_mpu_switch(mpu_switch_deferred);
      cover_hit("mpu_switch_after_core_reset");
    end
    mpu_switch_defer = 0;
    mpu_switch_deferred = -1;
  endfunction

  // INTERRUPT ENTRY
  int unsigned irq_bound = 16;
  bit irq_ready = 0;
  longint unsigned irq_ready_since = 0;
  longint unsigned irq_entries = 0;
  longint unsigned irq_waited_worst = 0;
  bit irq_entered = 0;                // an entry was seen in this cycle
  int unsigned irq_entered_source = 0;
  bit irq_handler_next = 0;           // the next record is the first handler bundle
  bit irq_handler_seen = 0;           // it retired in this cycle
  int unsigned irq_handler_source = 0;

  function automatic string irq_reason(int code);
    case (code)
      MzmIrqBadSource: return "source out of range";
      MzmIrqNotPending: return "not pending";
      MzmIrqNotEnabled: return "not enabled";
      MzmIrqMasked: return "STATUS.IE clear";
      MzmIrqAtLevel: return "priority not above ILEVEL";
      MzmIrqStackFull: return "level stack full";
      default: return "legal";
    endcase
  endfunction

  // Retire trigger
  int unsigned trigger_pc = '1;
  longint unsigned trigger_hits = 0;

  // Entry placement
  logic [3:0] last_imm_written = '0;
  bit last_loop_setup = 0;
  bit last_back_edge = 0;

  function automatic void note_bundle(mz_retire_t r);
    last_imm_written = '0;
    for (int s = 0; s < 3; s++) if (r.slot[s].imm_we) last_imm_written[r.slot[s].imm_idx] = 1'b1;
    last_loop_setup = !r.trap && r.word[r.len-1][29:25] == MajLoop;
    last_back_edge = !r.trap && !last_loop_setup && (r.loop[0].we || r.loop[1].we);
  endfunction

  function automatic word_t model_word(int unsigned addr);
    return {mzm_read8(addr + 3), mzm_read8(addr + 2), mzm_read8(addr + 1), mzm_read8(addr)};
  endfunction

  // Fused consumer of the last LIH
  function automatic bit consumer_next(int unsigned pc);
    for (int i = 0; i < 3; i++) begin
      word_t w = model_word(pc + 4 * i);
      logic [4:0] major = w[29:25];
      if ((major inside {[MajAddi : MajMovi]} || major inside {[5'd13 : 5'd22]}) && w[14] &&
          last_imm_written[w[13:12]])
        return 1;
      if (w[30]) break;
    end
    return 0;
  endfunction

  // Fused immediate in a retired bundle
  function automatic bit fused_in(mz_retire_t r);
    for (int i = 0; i < int'(r.len) && i < 3; i++) begin
      logic [4:0] major = r.word[i][29:25];
      if ((major inside {[MajAddi : MajMovi]} || major inside {[MajLb : MajSd]}) && r.word[i][14]) return 1;
    end
    return 0;
  endfunction

  // TRAP in the interrupted bundle
  function automatic bit trap_next(int unsigned pc);
    for (int i = 0; i < 3; i++) begin
      word_t w = model_word(pc + 4 * i);
      if (w[29:25] == MajSys && w[14:11] == 4'd5) return 1;
      if (w[30]) break;
    end
    return 0;
  endfunction

  // Words of the bundle at pc, up to the one with E set
  function automatic int unsigned bundle_words(int unsigned pc);
    for (int i = 0; i < 3; i++) begin
      word_t w = model_word(pc + 4 * i);
      if (w[30]) return i + 1;
    end
    return 3;
  endfunction

  function automatic void irq_cover(int unsigned pc);
    int unsigned start = mzm_get_cr(6);
    int unsigned end_addr = mzm_get_cr(7);
    int unsigned count = mzm_get_cr(8);
    bit in_body = count != 0 && pc >= start && pc < end_addr;
    if (mzm_waiting() != 0) cover_hit("irq_in_wfi");
    if (in_body) cover_hit("irq_in_loop_body");
    if (in_body && end_addr - start <= 32) cover_hit("irq_in_buffered_body");
    if (in_body && count == 1) cover_hit("irq_in_last_pass");
    if (in_body && pc + 4 * bundle_words(pc) == end_addr) cover_hit("irq_on_last_bundle");
    if (last_back_edge && in_body && pc == start) cover_hit("irq_after_back_edge");
    if (last_loop_setup && in_body) cover_hit("irq_after_loop_setup");
    if (consumer_next(pc)) cover_hit("irq_between_lih_and_consumer");
    if (trap_next(pc)) cover_hit("irq_before_trap");
  endfunction

  // Entry record
  int unsigned interrupted_pc = 0;
  bit interrupted_pending = 0;        // the bundle at interrupted_pc has not run again yet

  function automatic void irq_entry(mz_retire_t r);
    int legal = mzm_irq_legal(int'(r.irq_source));
    bit writes = r.trap || r.cr_we || r.loop[0].we || r.loop[1].we;
    for (int s = 0; s < 3; s++) writes |= r.slot[s].rd_we || r.slot[s].imm_we;
    for (int m = 0; m < 2; m++) writes |= r.store[m].valid || r.ag[m].we;
    check("PC", -1, mzm_get_pc(), r.pc);
    check("LEN", -1, 0, r.len);
    check("IRQ_WRITES", -1, 0, writes);
    if (legal != MzmIrqLegal) begin
      $display("FAIL test=%s seed=%0d cycle=%0d pc=%08h field=IRQ expected=no entry seen=source %0d (%s, ilevel %0d, pending %08h_%08h, unsure %08h)",
               test_name, seed, cycle, r.pc, r.irq_source, irq_reason(legal), mzm_get_cr(13), mzm_irq_pending(1),
               mzm_irq_pending(0), mzm_irq_unsure());
      mismatches++;
      return;
    end
    irq_cover(r.pc);
    interrupted_pc = r.pc;
    interrupted_pending = 1;
    mzm_irq(int'(r.irq_source));
    check("NEXT_PC", -1, mzm_get_pc(), r.next_pc);
    irq_entries++;
    irq_entered = 1;
    irq_entered_source = r.irq_source;
    irq_handler_next = 1;
    irq_handler_source = r.irq_source;
    irq_ready = 0;
    cover_hit(r.irq_source < 16 ? "irq_doorbell" : r.irq_source >= 32 ? "irq_line" : "irq_internal");
    if (r.irq_source inside {[16 : 31]}) cover_hit($sformatf("irq_source_%0d", r.irq_source));
    if (mzm_irq_depth() > 1) cover_hit("irq_nested");
    cover_hit($sformatf("irq_depth_%0d", mzm_irq_depth()));
  endfunction

  // A request the model finds takeable must be entered within irq_bound cycles.
  // Core stores into the interrupt block are taken as drained after
  // irq_settle_cycles, and no wait is counted before that. Nor is one counted
  // from the CORE_CTRL.RESET write on, because the commit stage takes no entry
  // during the core-reset sequence.
  int unsigned irq_settle_cycles = 32;
  longint unsigned irq_unsettled_since = 0;
  bit irq_unsettled_seen = 0;

  function automatic void irq_watch();
    int best;
    if (mzm_irq_unsettled() != 0) begin
      if (!irq_unsettled_seen) irq_unsettled_since = cycle;
      irq_unsettled_seen = 1;
      if (cycle - irq_unsettled_since > irq_settle_cycles) mzm_irq_settle();
    end
    if (mzm_irq_unsettled() == 0) irq_unsettled_seen = 0;
    best = irq_unsettled_seen || debug_hold || quiet_ok ? -1 : mzm_irq_best();
    if (best < 0 || !enabled) begin
      irq_ready = 0;
      return;
    end
    if (!irq_ready) begin
      irq_ready = 1;
      irq_ready_since = cycle;
    end
    if (cycle - irq_ready_since > irq_waited_worst) irq_waited_worst = cycle - irq_ready_since;
    if (cycle - irq_ready_since > irq_bound) begin
      fail($sformatf("pc=%08h field=IRQ expected=entry of source %0d within %0d cycles seen=none (ilevel %0d)",
                     mzm_get_pc(), best, irq_bound, mzm_get_cr(13)));
      $finish;
    end
  endfunction

  // COVERAGE
  logic [4:0] last_dmac_rd[2];
  logic last_dmac_valid[2] = '{0, 0};

  function automatic void sample(mz_retire_t r);
    logic [2:0] slots = '0;
    int unsigned counter = 0;
    bit dmac_now[2] = '{0, 0};
    logic [4:0] dmac_rd[2];
    int unsigned first_block = r.pc >> 4;
    int unsigned last_word = r.pc + 4 * (r.len - 1);
    cover_hit($sformatf("bundle_len_%0d", r.len));
    if ((last_word >> 4) != first_block) cover_hit("bundle_crosses_block");
    if ((last_word >> 6) != (r.pc >> 6)) begin
      cover_hit("bundle_crosses_line");
      if (icache_refetched.exists(last_word >> 6)) begin
        icache_refetched.delete(last_word >> 6);
        cover_hit("split_bundle_refetched_line");
      end
    end
    for (int i = 0; i < int'(r.len) && i < 3; i++) begin
      counter += r.word[i][31];
      if (counter < 3 && r.word[i][29:0] != 0) begin
        slots[counter] = 1'b1;
        if (r.word[i][29:25] == MajDmac && counter < 2) begin
          dmac_now[counter] = 1;
          dmac_rd[counter] = r.word[i][24:20];
        end
      end
      counter++;
    end
    if (!r.trap) cover_hit($sformatf("slots_%0d%0d%0d", slots[0], slots[1], slots[2]));
    if (r.trap) begin
      case (r.cause[4:0])
        CauseIllegal: cover_hit("trap_illegal");
        CauseFetchRegion: cover_hit("trap_fetch_region");
        CauseFetchUnmapped: cover_hit("trap_fetch_unmapped");
        CauseLoadMisalign: cover_hit("trap_load_misaligned");
        CauseStoreMisalign: cover_hit("trap_store_misaligned");
        CauseLoadUnmapped: cover_hit("trap_load_unmapped");
        CauseStoreUnmapped: cover_hit("trap_store_unmapped");
        CausePrivilege: cover_hit("trap_privilege");
        CauseFetchMpu: cover_hit("trap_fetch_mpu");
        CauseLoadMpu: cover_hit("trap_load_mpu");
        CauseStoreMpu: cover_hit("trap_store_mpu");
        CauseTrap: cover_hit("trap_trap");
        CauseBreakpoint: cover_hit("trap_breakpoint");
        default: cover_hit($sformatf("trap_cause_%0d", r.cause[4:0]));
      endcase
      if (r.cause[6:5] != 0) cover_hit($sformatf("trap_slot_%0d", r.cause[6:5]));
      mpu_cover(r);
      last_dmac_valid = '{0, 0};
      return;
    end
    if (r.word[r.len-1][29:25] inside {MajBr, MajJ, MajCall, MajSys})
      cover_hit(r.next_pc != r.pc + 4 * r.len ? "branch_taken" : "branch_not_taken");
    for (int n = 0; n < 2; n++) begin
      if (r.loop[n].we && r.word[r.len-1][29:25] != MajLoop) cover_hit("loop_back_edge");
    end
    if (r.loop[0].we || r.loop[1].we) cover_hit("loop_setup");
    for (int s = 0; s < 2; s++) begin
      if (dmac_now[s] && last_dmac_valid[s] && last_dmac_rd[s] == dmac_rd[s]) cover_hit("dmac_back_to_back");
    end
    if (dmac_now[0] && dmac_now[1]) cover_hit("dmac_both_slots");
    for (int s = 0; s < 2; s++) begin
      last_dmac_valid[s] = dmac_now[s];
      last_dmac_rd[s] = dmac_rd[s];
    end
    for (int m = 0; m < 2; m++) if (r.store[m].valid) cover_hit($sformatf("store_size_%0d", 1 << r.store[m].size));
    if (r.store[0].valid && r.store[1].valid) cover_hit("two_stores");
    if (r.ag[0].we || r.ag[1].we) cover_hit("ag_update");
    if (r.ag[0].we && r.ag[1].we) cover_hit("two_ag_updates");
    if (r.cr_we) cover_hit("cr_write");
    for (int s = 0; s < 3; s++) begin
      if (r.slot[s].rd_we && r.slot[s].rd_pair) cover_hit("pair_write");
      if (r.slot[s].imm_we) cover_hit("imm_write");
    end
  endfunction

  // MPU faults by slot, beside a fused constant, after a set switch and where an entry came first
  function automatic void mpu_cover(mz_retire_t r);
    bit data = r.cause[4:0] inside {CauseLoadMpu, CauseStoreMpu};
    if (data && r.cause[6:5] != 0) cover_hit($sformatf("mpu_fault_slot_%0d", r.cause[6:5]));
    if (data && fused_in(r)) cover_hit("mpu_fault_fused");
    if (r.cause[4:0] == CauseFetchMpu && switch_fresh) cover_hit("mpu_fetch_after_switch");
    if ((data || r.cause[4:0] == CauseFetchMpu) && interrupted_pending && r.pc == interrupted_pc)
      cover_hit("mpu_fault_after_irq");
    if ((data || r.cause[4:0] == CauseFetchMpu) && refused_line(r.faddr)) cover_hit("mpu_fault_refused_line");
  endfunction

  // End of program at TRAP 31
  function automatic bit is_end(mz_retire_t r);
    return r.trap && r.cause[4:0] == CauseTrap && r.cause[12:8] == 5'd31;
  endfunction

  // MONITOR
  // The trace is sampled at the falling edge, when every record of the cycle is stable.
  // A retire record goes to the model before the system-port write of the same cycle.
  always @(negedge clk_i) begin
    if (!rst_ni) begin
      enabled = 0;
      quiet_cycles = 0;
    end else begin
      irq_entered = 0;
      irq_handler_seen = 0;
      if (trace_i.retire.valid && irq_handler_next) begin
        irq_handler_next = 0;
        irq_handler_seen = 1;
      end
      if (trace_i.retire.valid) begin
        if (!enabled && !end_seen)
          fail($sformatf("pc=%08h field=RETIRE expected=none (core not started) seen=bundle",
                         trace_i.retire.pc));
        else if (enabled) begin
          if (print_records)
            $display("RECORD cycle=%0d pc=%08h len=%0d next=%08h irq=%0d/%0d trap=%0d", cycle, trace_i.retire.pc,
                     trace_i.retire.len, trace_i.retire.next_pc, trace_i.retire.irq, trace_i.retire.irq_source,
                     trace_i.retire.trap);
          compare(trace_i.retire);
          last_pc = trace_i.retire.pc;
          if (!trace_i.retire.irq) begin
            sample(trace_i.retire);
            if (trace_i.retire.pc == trigger_pc) trigger_hits++;
            note_bundle(trace_i.retire);
            if (trace_i.retire.pc == interrupted_pc) interrupted_pending = 0;
          end
          switch_fresh = 0;
          if (bundles == 0) first_cycle = cycle;
          if (!trace_i.retire.trap && bundles != 0) begin
            foreach (watch_pc[i]) begin
              if (watch_pc[i] == trace_i.retire.pc)
                $display("GAP pc=%08h cycles=%0d", trace_i.retire.pc, cycle - watch_prev);
            end
          end
          watch_prev = cycle;
          last_cycle = cycle;
          bundles++;
          quiet_cycles = 0;

          if (measure_on && !trace_i.retire.trap) begin
            if (!measure_running && trace_i.retire.pc == measure_start && measure_seen++ >= measure_skip) begin
              measure_running = 1;
              measure_first = cycle;
            end
            if (measure_running) begin
              measure_bundles++;
              if (trace_i.retire.pc == measure_end) begin
                measure_last = cycle;
                measure_bundles_at_last = measure_bundles;
              end
            end
          end

          if (is_end(trace_i.retire)) begin
            end_seen = 1;
            end_cycle = cycle;
            enabled = 0;
          end
        end
      end else if (enabled && !quiet_ok && ++quiet_cycles > stall_limit) begin
        fail($sformatf("field=RETIRE expected=bundle seen=none for %0d cycles pc=%08h", stall_limit,
                       mzm_get_pc()));
        $finish;
      end

      // System-port writes land in the model in trace order, with the address and data
      // that their requester's model predicted.
      if (trace_i.itcm_write.valid)
        mz_sys_predict_pkg::trace_write(int'(trace_i.itcm_write.src), trace_i.itcm_write.addr,
                                        trace_i.itcm_write.data, trace_i.itcm_write.be);
      trace_events(trace_i);
      if (enabled) irq_watch();

      // System-port DTCM writes
      if (trace_i.sys_write.valid && enabled) cover_hit("sys_write_during_run");
      if (trace_i.sys_write.valid)
        mz_sys_predict_pkg::trace_write(-1, DtcmBase + 32'(trace_i.sys_write.offset), trace_i.sys_write.data,
                                        trace_i.sys_write.be);
    end
  end

endmodule
