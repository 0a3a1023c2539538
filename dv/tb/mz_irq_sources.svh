// Edge interrupt sources of mz_tb: counts from trace_o.irq and checks against their causes.

  // EDGE COUNTS
  logic [15:0] edge_inputs = '0;
  logic [15:0] edge_rises_since_reset_write = '0;
  longint unsigned edge_rises[16] = '{default: 0};

  // CAUSES SEEN BY THE TESTBENCH
  longint unsigned debug_irq_writes = 0;        // DCTRL writes with IRQ set, answered without error
  word_t perf_irq_enable = '0;                  // PERF_IRQ_EN as the debugger last wrote it
  longint unsigned commands_ended = 0;          // commands the AP saw end with DONE
  bit command_open = 0;                         // a CMD write is out and its end not yet seen
  longint unsigned dcache_errors = 0;           // D-cache fills and write-backs answered with an error
  bit dcache_fill_failed[4] = '{default: 0};
  bit channel_moved[8] = '{default: 0};         // a burst ended or START was stored
  bit core_resetting = 0;                       // from the RESET write until the model's core reset

  // A DMA channel edge needs a finished burst, an error or a START since the last edge of that channel.
  function automatic void dma_edge_check(int unsigned channel);
    if (!channel_moved[channel])
      fail($sformatf("field=IRQ%0d expected=no edge (channel %0d moved nothing since its last edge) seen=edge",
                     16 + channel, channel));
    channel_moved[channel] = 0;
  endfunction

  function automatic void edge_check(int unsigned source);
    case (source) inside
      [16 : 23]: dma_edge_check(source - 16);
      24: begin
        if (edge_rises[8] > debug_irq_writes)
          fail($sformatf("field=IRQ24 expected=%0d edges (DCTRL.IRQ writes) seen=%0d", debug_irq_writes,
                         edge_rises[8]));
      end
      25: begin
        if (perf_irq_enable == 0) fail("field=IRQ25 expected=no edge (PERF_IRQ_EN is zero) seen=edge");
      end
      26: begin
        if (edge_rises[10] > dcache_errors)
          fail($sformatf("field=IRQ26 expected<=%0d edges (D-cache bus errors) seen=%0d", dcache_errors,
                         edge_rises[10]));
      end
      27: begin
        if (edge_rises[11] > commands_ended + longint'(command_open))
          fail($sformatf("field=IRQ27 expected<=%0d edges (commands ended or open) seen=%0d",
                         commands_ended + longint'(command_open), edge_rises[11]));
      end
      default: fail($sformatf("field=IRQ%0d expected=no edge (no driver) seen=edge", source));
    endcase
  endfunction

  // An event the testbench caused must show as an edge within a few cycles.
  task automatic edge_expect(int unsigned index, longint unsigned count, string what);
    longint unsigned limit = cycle + 8;
    while (edge_rises[index] < count && cycle < limit && rst_n) @(posedge clk);
    if (rst_n && edge_rises[index] < count)
      fail($sformatf("field=IRQ%0d expected=%0d edges (%s) seen=%0d", 16 + index, count, what, edge_rises[index]));
  endtask

  function automatic void edge_count_check(int unsigned source, longint unsigned count);
    if (source < 16 || source > 31) fail($sformatf("script: expect_edges source=%0d is not an edge source", source));
    else if (edge_rises[source-16] != count)
      fail($sformatf("field=IRQ%0d expected=%0d edges seen=%0d", source, count, edge_rises[source-16]));
  endfunction

  function automatic void edge_clear();
    edge_inputs = '0;
    edge_rises_since_reset_write = '0;
    edge_rises = '{default: 0};
    debug_irq_writes = 0;
    perf_irq_enable = '0;
    commands_ended = 0;
    command_open = 0;
    dcache_errors = 0;
    dcache_fill_failed = '{default: 0};
    channel_moved = '{default: 0};
    core_resetting = 0;
  endfunction

  // MONITOR
  always @(negedge clk) begin
    if (!rst_n) edge_clear();
    else begin
      logic [15:0] rising;
      rising = trace.irq.inputs & ~edge_inputs;
      edge_inputs = trace.irq.inputs;
      edge_rises_since_reset_write |= rising;
      for (int n = 0; n < 16; n++) begin
        if (rising[n] && !core_resetting) begin
          edge_rises[n]++;
          edge_check(16 + n);
          cover_hit($sformatf("irq_edge_%0d", 16 + n));
        end
      end

      // DMA port, IDs are channels
      if (dma_rsp.r_valid && dma_req.r_ready && dma_rsp.r.last) channel_moved[dma_rsp.r.id[2:0]] = 1;
      if (dma_rsp.b_valid && dma_req.b_ready) channel_moved[dma_rsp.b.id[2:0]] = 1;

      // D-cache fills on IDs 8 to 11 and write-backs on 12 and 13
      if (cache_rsp.r_valid && cache_req.r_ready && cache_rsp.r.id inside {[8 : 11]}) begin
        if (cache_rsp.r.resp != AxiRespOkay) dcache_fill_failed[cache_rsp.r.id[1:0]] = 1;
        if (cache_rsp.r.last) begin
          if (dcache_fill_failed[cache_rsp.r.id[1:0]]) dcache_errors++;
          dcache_fill_failed[cache_rsp.r.id[1:0]] = 0;
        end
      end
      if (cache_rsp.b_valid && cache_req.b_ready && cache_rsp.b.id inside {12, 13} && cache_rsp.b.resp != AxiRespOkay)
        dcache_errors++;

      // Core START of a channel
      if (trace.retire.valid && !trace.retire.trap) begin
        for (int m = 0; m < 2; m++) begin
          int unsigned offset;
          offset = trace.retire.store[m].addr - (CregBase + 32'(RegDmaBase));
          if (trace.retire.store[m].valid && offset < 8 * 32'h20 && offset[4:0] == 5'(DmaRegCtrl) &&
              trace.retire.store[m].data[0])
            channel_moved[offset[7:5]] = 1;
        end
      end
    end
  end

  // SCRIPT HOOKS
  task automatic edge_after_debug_write(logic [11:0] addr, word_t wdata);
    if (addr == 12'h000 && wdata[3]) begin
      debug_irq_writes++;
      edge_expect(8, debug_irq_writes, "DCTRL.IRQ writes");
    end
    if (addr == 12'h0c8) perf_irq_enable = wdata;
  endtask

  task automatic edge_after_command();
    commands_ended++;
    command_open = 0;
    edge_expect(11, commands_ended, "commands ended");
  endtask

  function automatic void edge_before_core_reset();
    core_resetting = 1;
    edge_rises_since_reset_write = '0;
  endfunction

  // Edges that rose after the RESET write may have met the core reset, so the model
  // takes them as pending without demanding them.
  function automatic void edge_after_core_reset();
    core_resetting = 0;
    mzm_irq_edges_unsure(32'(edge_rises_since_reset_write));
  endfunction
