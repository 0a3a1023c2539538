// Resets timed on bus and command events, for mz_tb.

  // OPEN TRANSACTIONS AT THE PORTS
  // Handshakes are sampled at the falling edge, so in the driver slot after a
  // rising edge the counts include the handshakes of that edge.
  int unsigned icache_reads_open = 0;
  int unsigned dcache_reads_open = 0;
  int unsigned cache_writes_open = 0;
  int unsigned dma_reads_open[8] = '{default: 0};
  int unsigned dma_writes_open[8] = '{default: 0};
  int unsigned host_write_beats = 0;  // W beats of the AP burst in progress
  int unsigned host_read_beats[int unsigned];  // R beats received, per ID, of bursts not yet ended
  longint unsigned icache_started[8][$];       // AR cycles of the open fills, per ID
  longint unsigned dma_started[8][$];          // AR and AW cycles of the open bursts, per channel
  longint unsigned event_starts[string];

  localparam int unsigned OvlChannel = 7;  // OVL_CH as reset, which the tests keep

  function automatic void event_start(string name);
    event_starts[name] = event_starts.exists(name) ? event_starts[name] + 1 : 1;
  endfunction

  // TRANSACTIONS PER ID
  // Each ID ends its transactions in order, so the ones open at a mark have all ended
  // once every ID has as many ends as it had starts at the mark.
  typedef longint unsigned id_counts_t[int unsigned];

  id_counts_t bus_starts[string];
  id_counts_t bus_ends[string];
  id_counts_t reset_marked;  // open when the core reset was timed

  function automatic longint unsigned starts_of_id(string name, int unsigned id);
    return bus_starts.exists(name) && bus_starts[name].exists(id) ? bus_starts[name][id] : 0;
  endfunction

  function automatic longint unsigned ends_of_id(string name, int unsigned id);
    return bus_ends.exists(name) && bus_ends[name].exists(id) ? bus_ends[name][id] : 0;
  endfunction

  function automatic void bus_start(string name, int unsigned id);
    bus_starts[name][id] = starts_of_id(name, id) + 1;
  endfunction

  function automatic void bus_end(string name, int unsigned id);
    if (ends_of_id(name, id) < starts_of_id(name, id)) bus_ends[name][id] = ends_of_id(name, id) + 1;
  endfunction

  function automatic void reset_mark(string name);
    id_counts_t starts;
    reset_marked.delete();
    if (!bus_starts.exists(name)) return;
    starts = bus_starts[name];
    foreach (starts[id]) if (ends_of_id(name, id) < starts[id]) reset_marked[id] = starts[id];
  endfunction

  function automatic int unsigned marked_open(string name);
    int unsigned open = 0;
    foreach (reset_marked[id])
      if (ends_of_id(name, id) < reset_marked[id]) open += int'(reset_marked[id] - ends_of_id(name, id));
    return open;
  endfunction

  // Reads and writes of a channel share one list and a response drops its oldest entry,
  // so the front is never older than the oldest burst still open.
  function automatic void dma_started_done(int unsigned channel);
    if (dma_started[channel].size() != 0) void'(dma_started[channel].pop_front());
  endfunction

  function automatic void port_counts_clear();
    icache_reads_open = 0;
    dcache_reads_open = 0;
    cache_writes_open = 0;
    dma_reads_open = '{default: 0};
    dma_writes_open = '{default: 0};
    host_write_beats = 0;
    host_read_beats.delete();
    foreach (icache_started[i]) icache_started[i].delete();
    foreach (dma_started[i]) dma_started[i].delete();
    bus_starts.delete();
    bus_ends.delete();
  endfunction

  // A transaction accepted before the command was written, which the command may wait for
  function automatic bit open_before(bit dma, int unsigned first, int unsigned last, longint unsigned written);
    for (int unsigned i = first; i <= last; i++) begin
      if (dma && dma_started[i].size() != 0 && dma_started[i][0] < written) return 1;
      if (!dma && icache_started[i].size() != 0 && icache_started[i][0] < written) return 1;
    end
    return 0;
  endfunction

  always @(negedge clk) begin
    if (!rst_n) port_counts_clear();
    else begin
      // Cache master
      if (cache_req.ar_valid && cache_rsp.ar_ready) begin
        if (cache_req.ar.id < 8) begin
          icache_reads_open++;
          icache_started[cache_req.ar.id].push_back(cycle);
          event_start("icache_fill");
          bus_start("icache_fill", cache_req.ar.id);
        end else begin
          dcache_reads_open++;
          event_start("dcache_fill");
          bus_start("dcache_fill", cache_req.ar.id);
        end
      end
      if (cache_rsp.r_valid && cache_req.r_ready && cache_rsp.r.last) begin
        if (cache_rsp.r.id < 8 && icache_reads_open != 0) begin
          icache_reads_open--;
          if (icache_started[cache_rsp.r.id].size() != 0) void'(icache_started[cache_rsp.r.id].pop_front());
        end
        else if (cache_rsp.r.id >= 8 && dcache_reads_open != 0) dcache_reads_open--;
        bus_end(cache_rsp.r.id < 8 ? "icache_fill" : "dcache_fill", cache_rsp.r.id);
      end
      if (cache_req.aw_valid && cache_rsp.aw_ready) cache_writes_open++;
      if (cache_rsp.b_valid && cache_req.b_ready && cache_writes_open != 0) cache_writes_open--;

      // DMA master
      if (dma_req.ar_valid && dma_rsp.ar_ready && dma_req.ar.id < 8) begin
        dma_reads_open[dma_req.ar.id]++;
        dma_started[dma_req.ar.id].push_back(cycle);
        event_start("dma_read");
        bus_start("dma_read", dma_req.ar.id);
        if (dma_req.ar.id == OvlChannel) event_start("ovl_read");
      end
      if (dma_rsp.r_valid && dma_req.r_ready && dma_rsp.r.last && dma_rsp.r.id < 8 &&
          dma_reads_open[dma_rsp.r.id] != 0) begin
        dma_reads_open[dma_rsp.r.id]--;
        dma_started_done(dma_rsp.r.id);
        bus_end("dma_read", dma_rsp.r.id);
      end
      if (dma_req.aw_valid && dma_rsp.aw_ready && dma_req.aw.id < 8) begin
        dma_writes_open[dma_req.aw.id]++;
        dma_started[dma_req.aw.id].push_back(cycle);
        event_start("dma_write");
        bus_start("dma_write", dma_req.aw.id);
      end
      if (dma_rsp.b_valid && dma_req.b_ready && dma_rsp.b.id < 8 && dma_writes_open[dma_rsp.b.id] != 0) begin
        dma_writes_open[dma_rsp.b.id]--;
        dma_started_done(dma_rsp.b.id);
        bus_end("dma_write", dma_rsp.b.id);
      end

      // Host slave bursts from the first beat to the last. W beats carry no ID.
      if (host_req.w_valid && host_rsp.w_ready) begin
        if (host_req.w.last) begin
          if (host_write_beats != 0) bus_end("ap_write", 0);
          host_write_beats = 0;
        end else begin
          if (host_write_beats == 0) begin
            event_start("ap_write");
            bus_start("ap_write", 0);
          end
          host_write_beats++;
        end
      end
      if (host_rsp.r_valid && host_req.r_ready) begin
        if (host_rsp.r.last) begin
          if (host_read_beats.exists(host_rsp.r.id)) bus_end("ap_read", host_rsp.r.id);
          host_read_beats.delete(host_rsp.r.id);
        end else if (!host_read_beats.exists(host_rsp.r.id)) begin
          host_read_beats[host_rsp.r.id] = 1;
          event_start("ap_read");
          bus_start("ap_read", host_rsp.r.id);
        end else host_read_beats[host_rsp.r.id]++;
      end
    end
  end

  // EVENTS
  // Bus events and xfer_wait are caught at the start of a transaction, and the other
  // command events while they last. A command event needs the command written with
  // nowait=1 and not yet finished.
  int unsigned command_offset = 0;

  function automatic bit bus_event(string name);
    return name inside {"icache_fill", "dcache_fill", "dma_read", "dma_write", "ap_write", "ap_read", "ovl_read"};
  endfunction

  function automatic bit known_event(string name);
    return bus_event(name) && name != "ovl_read" || name inside {"xfer_wait", "abort_wait", "repart_wait", "command"};
  endfunction

  // The transaction whose start a wait looks for, or none for a wait on a level
  function automatic string trigger_of(string name);
    if (bus_event(name)) return name;
    return name == "xfer_wait" ? "ovl_read" : "";
  endfunction

  function automatic bit event_open(string name);
    case (name)
      "icache_fill": return icache_reads_open != 0;
      "dcache_fill": return dcache_reads_open != 0;
      "dma_read": return dma_reads_open.sum() != 0;
      "dma_write": return dma_writes_open.sum() != 0;
      "ap_write": return host_write_beats != 0;
      "ap_read": return host_read_beats.size() != 0;
      "ovl_read": return dma_reads_open[OvlChannel] != 0;
      "xfer_wait": return open_command == "OVL_COMMIT" && dma_reads_open[OvlChannel] != 0;
      "abort_wait":
      return open_command == "DMA_ABORT" && open_arguments[0] < 8 &&
          open_before(1, open_arguments[0], open_arguments[0], command_start);
      "repart_wait": return open_command == "REPART" && open_before(0, 0, 7, command_start);
      "command": return open_command != "" && cycle >= command_start + command_offset;
      default: return 0;
    endcase
  endfunction

  function automatic longint unsigned starts_of(string name);
    return event_starts.exists(name) ? event_starts[name] : 0;
  endfunction

  // Waits for the event and returns in the driver slot after a rising edge with it open.
  // Where the event has a transaction to wait for, it waits for a new one to start,
  // which then stays open for at least the memory model's least latency.
  task automatic event_wait(string name, int unsigned delay, longint unsigned limit, output bit found);
    string trigger = trigger_of(name);
    found = 0;
    while (!found && cycle < limit && errors == 0) begin
      if (trigger != "") begin
        longint unsigned seen = starts_of(trigger);
        while (starts_of(trigger) == seen && cycle < limit && errors == 0) @(posedge clk);
      end else @(posedge clk);
      repeat (delay) @(posedge clk);
      #1;
      found = event_open(name);
    end
  endtask

  // FIRST ACCESSES AFTER A RESET
  // An APB read of DSTATUS and an AP read of CORE_STATUS are offered together.
  // For the debug reset they are offered while it is asserted, so the APB read
  // must wait for its end, and the AP read must not.
  task automatic accesses_after_reset(string domain, int unsigned reset_left = 0);
    word_t rdata;
    bit slverr;
    bit ok;
    int unsigned wait_cycles;
    longint unsigned status;
    fork
      u_apb.transfer(0, 12'h004, '0, rdata, slverr, ok, wait_cycles);
      host_read(CregBase + 32'(RegCoreStatus), 4, AxiRespOkay, status);
    join
    if (!ok) fail($sformatf("port=apb field=PREADY expected=1 seen=0 after the %s reset", domain));
    else if (wait_cycles < reset_left)
      fail($sformatf("port=apb field=PREADY expected=0 seen=1 after %0d cycles with %0d of the reset left", wait_cycles,
                     reset_left));
    else if (slverr || (rdata & (domain == "system" ? 32'h77 : 32'h71)) != 0)
      fail($sformatf("port=apb addr=004 field=DSTATUS expected=%s seen=%08h slverr=%0d (%s reset)",
                     domain == "system" ? "0" : "not halted, cause 0", rdata, slverr, domain));
    if (domain != "debug" && status[3:0] != 0)
      fail($sformatf("addr=%08h field=CORE_STATUS expected=0 seen=%0h after the %s reset",
                     CregBase + 32'(RegCoreStatus), status, domain));
    cover_hit($sformatf("reset_%s_then_access", domain));
  endtask

  // CORE RESET CHECKS
  // The sequence waits for every transaction on the cache master before the
  // core domain is reset, so none may be open once the core reads held.
  function automatic void core_held_check();
    if (icache_reads_open != 0 || dcache_reads_open != 0 || cache_writes_open != 0)
      fail($sformatf("port=cache field=OPEN expected=none when the core is held seen=%0d I-cache reads, %0d D-cache reads, %0d writes",
                     icache_reads_open, dcache_reads_open, cache_writes_open));
  endfunction

  // The RESET write can wait behind AP traffic, so a short transaction may end before the
  // sequence starts. Only a reset whose marked transactions are still open counts as met.
  function automatic void core_reset_met(string name);
    bit open;
    if (name == "") return;
    open = bus_event(name) ? marked_open(name) != 0 : event_open(name);
    if (open) cover_hit($sformatf("reset_core_at_%s", name));
    else $display("RESET core at %s ended before the RESET write's response cycle=%0d", name, cycle);
  endfunction

  // The sequence waits for the cache master, so a marked fill must end before the core is held
  function automatic void core_fills_ended(string name);
    if (!(name inside {"icache_fill", "dcache_fill"}) || marked_open(name) == 0) return;
    fail($sformatf("field=RESET_EVENT expected=%s ended when the core is held seen=%0d open", name,
                   marked_open(name)));
  endfunction

  // DMA and host are outside the core domain, so a marked burst must still end, with the
  // results its own checks expect.
  localparam int unsigned BurstEndLimit = 2000;

  task automatic core_bursts_ended(string name, longint unsigned answered);
    if (!(name inside {"dma_read", "dma_write", "ap_read", "ap_write"})) return;
    while (marked_open(name) != 0 && cycle < answered + BurstEndLimit && rst_n && errors == 0)
      @(posedge clk);
    if (marked_open(name) != 0 && rst_n && errors == 0)
      fail($sformatf("field=RESET_EVENT expected=%s ended within %0d cycles of the RESET write's response seen=%0d open",
                     name, BurstEndLimit, marked_open(name)));
  endtask

  // RESET TIMED ON AN EVENT
  task automatic reset_at(string domain, string name);
    longint unsigned limit = cycle + option("within", 100_000);
    int unsigned delay = int'(option("delay", 0)) + $urandom_range(int'(option("random", 0)));
    int unsigned length = int'(option("cycles", 8));
    int unsigned gap = u_ap.gap_percent;
    bit found;
    if (!(domain inside {"system", "core", "debug"}) || !known_event(name)) begin
      fail($sformatf("script: bad reset_at %s %s", domain, name));
      return;
    end
    command_offset = int'(option("offset", 0)) + $urandom_range(int'(option("offset_random", 0)));
    event_wait(name, delay, limit, found);
    if (!found) begin
      if (errors == 0) fail($sformatf("field=RESET_EVENT expected=%s seen=none within %0d cycles", name,
                                      option("within", 100_000)));
      return;
    end
    $display("RESET %s at %s cycle=%0d", domain, name, cycle);

    case (domain)
      "system": begin
        cover_hit($sformatf("reset_system_at_%s", name));
        open_command = "";
        system_reset(length, 1);
        accesses_after_reset("system");
      end
      "debug": begin
        cover_hit($sformatf("reset_debug_at_%s", name));
        dbg_rst_n = 1'b0;
        debug_forget();
        fork
          begin
            repeat (length) @(posedge clk);
            #1;
            dbg_rst_n = 1'b1;
          end
          begin
            repeat (3) @(posedge clk);
            #1;
            accesses_after_reset("debug", length > 4 ? length - 4 : 0);
          end
        join
      end
      default: begin
        u_ap.gap_percent = 0;
        reset_mark(name);
        core_reset(name);
        u_ap.gap_percent = gap;
        accesses_after_reset("core");
      end
    endcase
  endtask
