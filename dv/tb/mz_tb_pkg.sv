// Shared testbench state and the reference model binding.
package mz_tb_pkg;

  `include "mz_model_dpi.svh"
  `include "mz_model_fields.svh"

  // RUN IDENTITY
  string test_name = "unnamed";
  int unsigned seed = 0;
  longint unsigned cycle = 0;
  int unsigned errors = 0;

  // Bytes whose value the AP knows, written by the AP BFM and not since by the core
  byte unsigned shadow[int unsigned];

  function automatic bit shadow_known(int unsigned addr);
    return shadow.exists(addr);
  endfunction

  function automatic void shadow_forget(int unsigned addr, int unsigned bytes);
    for (int unsigned i = 0; i < bytes; i++) begin
      if (shadow.exists(addr + i)) shadow.delete(addr + i);
    end
  endfunction

  // REFUSED LINES
  // 64-byte lines that the test declares out of reach of every permitted access of its program
  bit refused_lines[int unsigned];

  function automatic bit refused_line(int unsigned addr);
    return refused_lines.exists(addr & ~32'h3f);
  endfunction

  // COVER POINTS
  // Every point is registered at zero, so a point no run reaches still shows up.
  int unsigned cover_count[string];

  function automatic void cover_hit(string name);
    if (!cover_count.exists(name)) cover_count[name] = 0;
    cover_count[name]++;
  endfunction

  function automatic void cover_register();
    string names[$] = '{
        "bundle_len_1", "bundle_len_2", "bundle_len_3", "slots_100", "slots_010", "slots_001", "slots_110",
        "slots_101", "slots_011", "slots_111", "bundle_crosses_block", "bundle_crosses_line", "branch_taken",
        "branch_not_taken", "loop_back_edge", "loop_setup", "dmac_back_to_back", "dmac_both_slots",
        "store_size_1", "store_size_2", "store_size_4", "store_size_8", "two_stores", "ag_update",
        "two_ag_updates", "cr_write", "pair_write", "imm_write", "trap_illegal", "trap_fetch_region",
        "trap_fetch_unmapped", "trap_load_misaligned", "trap_store_misaligned", "trap_load_unmapped",
        "trap_store_unmapped", "trap_privilege", "trap_trap", "trap_breakpoint", "trap_slot_1", "trap_slot_2",
        "sys_write_during_run", "host_incr", "host_wrap", "host_fixed", "host_narrow", "host_unaligned",
        "host_long_burst", "host_okay", "host_slverr", "host_decerr", "host_exclusive",
        "reset_system_with_traffic", "reset_core_while_running", "reset_debug_with_apb", "irq_doorbell", "irq_line",
        "irq_nested", "irq_internal", "irq_depth_1", "irq_depth_2", "irq_depth_3", "irq_depth_4", "irq_depth_5",
        "irq_depth_6", "irq_depth_7", "irq_depth_8", "irq_in_wfi", "irq_in_loop_body", "irq_in_buffered_body",
        "irq_in_last_pass", "irq_after_back_edge", "irq_after_loop_setup", "irq_between_lih_and_consumer",
        "irq_before_trap", "irq_on_last_bundle", "trap_fetch_mpu", "trap_load_mpu", "trap_store_mpu", "mpu_switch",
        "dbg_halt_request", "dbg_halt_bkpt", "dbg_halt_watchpoint", "dbg_register_write", "reset_debug_with_write",
        "mpu_fault_slot_1", "mpu_fault_slot_2", "mpu_fault_fused", "mpu_fetch_after_switch", "mpu_fault_after_irq",
        "mpu_fault_refused_line", "load_loose_bits_differ", "load_choice_other_value", "status_load_window",
        "status_load_exact", "dcache_fill_error_open_byte",
        "sys_write_pair", "dma_model_start", "dma_model_overlay", "dma_model_abort", "dma_model_abort_at_end",
        "dma_model_wait_frame", "dma_model_read_done", "dma_model_write_done", "dma_model_read_error",
        "dma_model_write_error", "dma_model_tcm_error", "dma_model_bad_descriptor", "dma_abort_beside_bank_burst",
        "split_bundle_refetched_line", "repart_during_icache_fill"};
    string domains[$] = '{"system", "core", "debug"};
    string reset_events[$] = '{
        "icache_fill", "dcache_fill", "dma_read", "dma_write", "ap_write", "ap_read", "xfer_wait", "abort_wait",
        "repart_wait", "command"};
    foreach (names[i]) if (!cover_count.exists(names[i])) cover_count[names[i]] = 0;

    // Resets timed on events. AP writes are in order, so the RESET write cannot meet a burst of its own side.
    foreach (reset_events[i]) begin
      cover_count[{"reset_system_at_", reset_events[i]}] = 0;
      cover_count[{"reset_debug_at_", reset_events[i]}] = 0;
      if (reset_events[i] != "ap_write") cover_count[{"reset_core_at_", reset_events[i]}] = 0;
    end
    foreach (domains[i]) cover_count[{"reset_", domains[i], "_then_access"}] = 0;
  endfunction

  // One FAIL line per problem, with test, seed and cycle first
  function automatic void fail(string what);
    $display("FAIL test=%s seed=%0d cycle=%0d %s", test_name, seed, cycle, what);
    errors++;
  endfunction

  function automatic bit is_itcm(int unsigned addr);
    return addr < 32'h0002_6000;
  endfunction

  function automatic bit is_dtcm(int unsigned addr);
    return addr >= 32'h0010_0000 && addr < 32'h0012_0000;
  endfunction

endpackage
