// Edge interrupt counts of mz_tb from trace_o.irq, checked against their causes.

  // EDGE COUNTS
  logic [15:0] edge_inputs = '0;
  logic [15:0] edge_rises_since_reset_write = '0;
  longint unsigned edge_rises[16] = '{default: 0};

  // CAUSES SEEN BY THE TESTBENCH
  longint unsigned debug_irq_writes = 0;        // DCTRL writes with IRQ set, answered without error
  word_t perf_irq_enable = '0;                  // PERF_IRQ_EN as the debugger last wrote it
  longint unsigned commands_ended = 0;          // commands the AP saw end with DONE
  longint unsigned commands_unsure = 0;         // commands open across a core reset, whose edge may be lost
  bit command_open = 0;                         // a CMD write is out and its end not yet seen
  longint unsigned dcache_errors = 0;           // D-cache fills and write-backs answered with an error
  bit dcache_fill_failed[4] = '{default: 0};
  bit core_resetting = 0;                       // from the RESET write until the model's core reset

  // DMA CHANNELS
  // Each channel's descriptors are followed in the model's DTCM from the core's START, and
  // the bytes of the one in use are counted off the bursts of its ID on the DMA master.
  typedef struct {
    bit active;
    int unsigned descriptor;
    longint bytes_left;
    int unsigned desc_written;                  // DESC as the core last stored it
    bit desc_fresh;                             // stored since the last START
    int unsigned irq_ended;                     // descriptors with IRQ ended since the last edge
    bit error;                                  // an error the channel must report, since the last edge
    bit stopped;                                // aborted or failed since START, so BUSY may be clear
  } channel_view_t;

  typedef struct {
    int unsigned id;
    int unsigned beats;
  } write_burst_t;

  channel_view_t channel[8];
  write_burst_t write_bursts[$];                // write bursts still waiting for B, in AW order

  function automatic bit descriptor_bad(int unsigned address);
    word_t source = u_lockstep.model_word(address);
    word_t target = u_lockstep.model_word(address + 4);
    word_t size = u_lockstep.model_word(address + 8);
    word_t stride = u_lockstep.model_word(address + 12);
    word_t next = u_lockstep.model_word(address + 16);
    bit read_transfer = source >= DramBase && (is_dtcm(target) || is_itcm(target));
    bit write_transfer = is_dtcm(source) && target >= DramBase;
    if (!is_dtcm(address) || address[4:0] != 0) return 1;
    if (source[3:0] != 0 || target[3:0] != 0 || size[3:0] != 0 || stride[3:0] != 0 || stride[19:16] != 0) return 1;
    if (next[4:0] != 0) return 1;
    if (!read_transfer && !write_transfer) return 1;
    return rows_fail(read_transfer, source, target, size, stride);
  endfunction

  // A row whose DRAM side leaves DRAM or whose TCM side gets no OKAY from the system port
  // ends the descriptor with DESCRIPTOR or TCM. Region states are taken at the START.
  function automatic bit rows_fail(bit read_transfer, word_t source, word_t target, word_t size, word_t stride);
    longint dram_base = longint'(read_transfer ? source : target);
    longint tcm_base = longint'(read_transfer ? target : source);
    longint dram_stride = longint'(signed'(read_transfer ? stride[15:0] : stride[31:16]));
    longint tcm_stride = longint'(signed'(read_transfer ? stride[31:16] : stride[15:0]));
    longint row_bytes = longint'(size[15:0]);
    if (row_bytes == 0) return 0;
    for (longint row = 0; row < longint'(size[31:16]); row++) begin
      longint dram = dram_base + row * dram_stride;
      longint tcm = tcm_base + row * tcm_stride;
      if (dram < longint'(DramBase) || dram + row_bytes > 64'h1_0000_0000) return 1;
      if (tcm < 0 || tcm + row_bytes > 64'h1_0000_0000) return 1;
      for (longint offset = 0; offset < row_bytes; offset += 16) begin
        if (map_resp(32'(tcm + offset), read_transfer) != AxiRespOkay) return 1;
      end
    end
    return 0;
  endfunction

  // A descriptor that moves nothing completes at once, so the walk goes on to a descriptor with bytes.
  function automatic void channel_load(int unsigned n, int unsigned address);
    for (int guard = 0; guard < 16; guard++) begin
      word_t size;
      word_t control;
      channel[n].descriptor = address;
      if (descriptor_bad(address)) begin
        channel[n].error = 1;
        channel[n].active = 0;
        return;
      end
      size = u_lockstep.model_word(address + 8);
      channel[n].bytes_left = longint'(size[15:0]) * longint'(size[31:16]);
      if (channel[n].bytes_left != 0) return;
      control = u_lockstep.model_word(address + 20);
      if (control[0]) channel[n].irq_ended++;
      if (control[1]) begin
        channel[n].active = 0;
        return;
      end
      address = u_lockstep.model_word(address + 16);
    end
  endfunction

  // The channel ignores START while BUSY, as a program run again after a core reset writes it.
  function automatic void channel_start(int unsigned n);
    if (channel[n].active && !channel[n].stopped) return;
    channel[n].active = 1;
    channel[n].stopped = 0;
    channel_load(n, channel[n].desc_fresh ? channel[n].desc_written : channel[n].descriptor);
    channel[n].desc_fresh = 0;
  endfunction

  function automatic void channel_stop(int unsigned n);
    channel[n].stopped = 1;
  endfunction

  // Bytes after an abort still count, which can only let a later edge pass.
  function automatic void channel_moved(int unsigned n, int unsigned bytes);
    word_t control;
    if (!channel[n].active) return;
    channel[n].bytes_left -= bytes;
    if (channel[n].bytes_left > 0) return;
    control = u_lockstep.model_word(channel[n].descriptor + 20);
    if (control[0]) channel[n].irq_ended++;
    if (control[1]) channel[n].active = 0;
    else channel_load(n, u_lockstep.model_word(channel[n].descriptor + 16));
  endfunction

  // A channel edge needs a descriptor with IRQ that ended, or an error, since the channel's last edge.
  function automatic void dma_edge_check(int unsigned n);
    mz_dma_model_pkg::edge_rise(n);
    if (channel[n].irq_ended == 0 && !channel[n].error)
      fail($sformatf("field=IRQ%0d expected=no edge (no descriptor with IRQ ended on channel %0d) seen=edge",
                     16 + n, n));
    channel[n].irq_ended = 0;
    channel[n].error = 0;
  endfunction

  // A watchpoint hit shows in the bundle's record, which the checker may take after this monitor
  // in the same cycle, so the bound is checked one cycle later.
  bit debug_check_due = 0;

  function automatic void debug_edge_check();
    longint unsigned causes = debug_irq_writes + u_lockstep.watch_irq_hits;
    if (edge_rises[8] > causes)
      fail($sformatf("field=IRQ24 expected<=%0d edges (DCTRL.IRQ writes and watchpoint hits) seen=%0d", causes,
                     edge_rises[8]));
    debug_check_due = 0;
  endfunction

  function automatic void edge_check(int unsigned source);
    case (source) inside
      [16 : 23]: dma_edge_check(source - 16);
      24: debug_check_due = 1;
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
    debug_check_due = 0;
    commands_ended = 0;
    commands_unsure = 0;
    command_open = 0;
    dcache_errors = 0;
    dcache_fill_failed = '{default: 0};
    foreach (channel[n]) channel[n] = '{default: 0};
    write_bursts.delete();
    core_resetting = 0;
  endfunction

  // MONITOR
  always @(negedge clk) begin
    if (!rst_n) edge_clear();
    else begin
      logic [15:0] rising;
      if (debug_check_due) debug_edge_check();
      mz_dma_model_pkg::tick();

      // DMA port, IDs are channels
      if (dma_req.aw_valid && dma_rsp.aw_ready)
        write_bursts.push_back('{id: 32'(dma_req.aw.id[2:0]), beats: 32'(dma_req.aw.len) + 1});
      if (dma_rsp.r_valid && dma_req.r_ready) begin
        if (dma_rsp.r.resp != AxiRespOkay) begin
          channel[dma_rsp.r.id[2:0]].error = 1;
          channel_stop(dma_rsp.r.id[2:0]);
        end
        channel_moved(dma_rsp.r.id[2:0], 16);
      end
      if (dma_rsp.b_valid && dma_req.b_ready) begin
        int unsigned beats = 0;
        foreach (write_bursts[i]) begin
          if (write_bursts[i].id == 32'(dma_rsp.b.id[2:0])) begin
            beats = write_bursts[i].beats;
            write_bursts.delete(i);
            break;
          end
        end
        if (dma_rsp.b.resp != AxiRespOkay) begin
          channel[dma_rsp.b.id[2:0]].error = 1;
          channel_stop(dma_rsp.b.id[2:0]);
        end
        channel_moved(dma_rsp.b.id[2:0], 16 * beats);
      end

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

      // Core writes of DESC, START and ABORT
      if (trace.retire.valid && !trace.retire.trap) begin
        for (int m = 0; m < 2; m++) begin
          int unsigned offset;
          offset = trace.retire.store[m].addr - (CregBase + 32'(RegDmaBase));
          if (trace.retire.store[m].valid && offset < 8 * 32'h20) begin
            if (offset[4:0] == 5'(DmaRegDesc)) begin
              channel[offset[7:5]].desc_written = trace.retire.store[m].data[31:0];
              channel[offset[7:5]].desc_fresh = 1;
            end
            if (offset[4:0] == 5'(DmaRegCtrl) && trace.retire.store[m].data[1]) channel_stop(offset[7:5]);
            if (offset[4:0] == 5'(DmaRegCtrl) && trace.retire.store[m].data[1:0] == 2'b01) channel_start(offset[7:5]);
          end
        end
      end

      // Edges last, so causes seen in the same cycle count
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
    edge_expect(11, commands_ended - commands_unsure, "commands ended");
  endtask

  function automatic void edge_before_core_reset();
    core_resetting = 1;
    edge_rises_since_reset_write = '0;
  endfunction

  // Edges that rose after the RESET write may have met the core reset, so the model
  // takes them as pending without demanding them. A command open in that window may
  // have ended in it, so its end demands no edge either.
  function automatic void edge_after_core_reset();
    core_resetting = 0;
    if (command_open) commands_unsure++;
    mzm_irq_edges_unsure(32'(edge_rises_since_reset_write));
  endfunction
