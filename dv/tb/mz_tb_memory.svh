// DRAM, AXI memory and cache-side script commands of mz_tb.

  // DRAM BACKDOOR
  function automatic void dram_word(int unsigned addr, int unsigned value);
    for (int unsigned i = 0; i < 4; i++) dram_backdoor(addr + i, 8'(value >> (8 * i)));
  endfunction

  // PORT KNOBS
  function automatic void axi_knobs(string port);
    if (port == "cache" || port == "both") begin
      u_cache_mem.ready_percent = int'(option("ready", u_cache_mem.ready_percent));
      u_cache_mem.valid_percent = int'(option("valid", u_cache_mem.valid_percent));
      u_cache_mem.latency_max = int'(option("latency", u_cache_mem.latency_max));
      u_cache_mem.error_percent = int'(option("errors", u_cache_mem.error_percent));
      u_cache_mem.read_after_write_check = option("raw", u_cache_mem.read_after_write_check) != 0;
      u_cache_mem.latency_min = int'(option("latency_min", u_cache_mem.latency_min));
      u_cache_mem.snapshot_reads = option("snapshot", u_cache_mem.snapshot_reads) != 0;
      if (option("clear", 0) != 0) u_cache_mem.dcache_reads_open_max = 0;
    end
    if (port == "dma" || port == "both") begin
      u_dma_mem.ready_percent = int'(option("ready", u_dma_mem.ready_percent));
      u_dma_mem.valid_percent = int'(option("valid", u_dma_mem.valid_percent));
      u_dma_mem.latency_max = int'(option("latency", u_dma_mem.latency_max));
      u_dma_mem.error_percent = int'(option("errors", u_dma_mem.error_percent));
      u_dma_mem.bursts_allowed = int'(option("bursts", u_dma_mem.bursts_allowed));
      u_dma_mem.latency_min = int'(option("latency_min", u_dma_mem.latency_min));
    end
    if (!(port inside {"cache", "dma", "both"})) fail($sformatf("script: bad AXI port %s", port));
  endfunction

  function automatic void axi_error(string port, int unsigned addr, int unsigned bytes);
    string direction = options.exists("dir") ? options["dir"] : "both";
    mz_axi_resp_e resp = resp_code(options.exists("resp") ? options["resp"] : "SLVERR");
    int unsigned delay = int'(option("delay", 0));
    int count = options.exists("count") ? int'(number(options["count"])) : -1;
    bit on_read = direction != "write";
    bit on_write = direction != "read";
    if (port == "cache") u_cache_mem.add_error(addr, bytes, on_read, on_write, resp, delay, count);
    else if (port == "dma") u_dma_mem.add_error(addr, bytes, on_read, on_write, resp, delay, count);
    else fail($sformatf("script: bad AXI port %s", port));
  endfunction

  function automatic int unsigned reads_of_line(string port, int unsigned addr);
    int unsigned line = addr & ~32'h3f;
    if (port == "cache") return u_cache_mem.ar_line_count.exists(line) ? u_cache_mem.ar_line_count[line] : 0;
    return u_dma_mem.ar_line_count.exists(line) ? u_dma_mem.ar_line_count[line] : 0;
  endfunction

  function automatic int unsigned error_beats_of_block(string port, int unsigned addr);
    int unsigned block = addr & ~32'hf;
    if (port == "cache") return u_cache_mem.error_beats.exists(block) ? u_cache_mem.error_beats[block] : 0;
    return u_dma_mem.error_beats.exists(block) ? u_dma_mem.error_beats[block] : 0;
  endfunction

  // MAILBOX COMMANDS IN FLIGHT
  string open_command = "";
  int unsigned open_code = 0;
  int unsigned open_arguments[3];

  // A command written while another runs, where the protocol takes it (DMA_ABORT
  // during an OVL_COMMIT wait), leaves REFUSED clear and the first command running.
  task automatic command_during(string command);
    longint unsigned status;
    host_read(CregBase + 32'(RegCmdStatus), 4, AxiRespOkay, status);
    if (status[2]) fail($sformatf("field=CMD_STATUS.REFUSED expected=0 seen=1 (%s during %s)", command, open_command));
  endtask

  // COMMANDS
  task automatic memory_command(string command);
    longint unsigned limit = cycle + option("cycles", 200_000);
    case (command)
      "dram_fill": begin
        int unsigned start = int'(number(words[1]));
        for (int unsigned i = 0; i < number(words[2]); i++) dram_backdoor(start + i, 8'($urandom));
      end
      "dram_write": begin
        int unsigned start = int'(number(words[1]));
        longint unsigned value = number(words[2]);
        for (int unsigned i = 0; i < option("size", 4); i++) dram_backdoor(start + i, 8'(value >> (8 * i)));
      end
      "dram_compare": begin
        int unsigned checked = dram_compare(option("full", 1) != 0, script_line);
        $display("DRAM compared=%0d core_stores=%0d cache_writes=%0d", checked, core_stores, cache_writes);
      end
      "wait_cmd": begin
        if (open_command == "") fail("script: wait_cmd with no command open");
        else mailbox_finish(open_command, open_code, open_arguments,
                            options.exists("expect_err") ? error_code(options["expect_err"]) : 0);
        open_command = "";
      end
      "dram_dump": begin
        int fd = $fopen(words[3], "w");
        if (fd == 0) fail($sformatf("script: cannot write %s", words[3]));
        else begin
          for (int unsigned a = int'(number(words[1])); a < number(words[1]) + number(words[2]); a += 4)
            $fdisplay(fd, "%08h %02h%02h%02h%02h", a, dram_read(a + 3), dram_read(a + 2), dram_read(a + 1),
                      dram_read(a));
          $fclose(fd);
        end
      end
      "line_reads": begin
        if (reads_of_line(words[1], int'(number(words[2]))) < number(words[3]))
          fail($sformatf("port=%s addr=%08h field=LINE_READS expected>=%0d seen=%0d", words[1], number(words[2]),
                         number(words[3]), reads_of_line(words[1], int'(number(words[2])))));
      end
      "read_errors": begin
        if (error_beats_of_block(words[1], int'(number(words[2]))) < number(words[3]))
          fail($sformatf("port=%s addr=%08h field=READ_ERRORS expected>=%0d seen=%0d", words[1], number(words[2]),
                         number(words[3]), error_beats_of_block(words[1], int'(number(words[2])))));
      end
      "dcache_reads": begin
        if (u_cache_mem.dcache_reads_open_max < number(words[1]))
          fail($sformatf("port=cache field=DCACHE_READS_OPEN expected>=%0d seen=%0d", number(words[1]),
                         u_cache_mem.dcache_reads_open_max));
        else $display("DCACHE reads_open_max=%0d", u_cache_mem.dcache_reads_open_max);
      end
      "expect_copy": begin
        int unsigned destination = int'(number(words[1]));
        int unsigned source = int'(number(words[2]));
        int unsigned differ = 0;
        for (int unsigned i = 0; i < number(words[3]); i++) begin
          byte unsigned expected = source >= DramBase ? dram_read(source + i) : mzm_read8(source + i);
          byte unsigned seen = destination >= DramBase ? dram_read(destination + i) : mzm_read8(destination + i);
          if (seen != expected && differ++ < 4)
            fail($sformatf("addr=%08h field=COPY expected=%02h seen=%02h (from %08h)", destination + i, expected,
                           seen, source + i));
        end
      end
      "sync_word": mzm_sync_word(int'(number(words[1])));
      "predict_flip": mz_sys_predict_pkg::flip_addr = int'(number(words[1]));
      "order_poke": begin
        int unsigned addr = int'(number(words[1]));
        if (!history.exists(addr)) fail($sformatf("script: order_poke of %08h, which the core never stored", addr));
        else history[addr][history[addr].size()-1] = 8'(number(words[2]));
      end
      "axi": axi_knobs(words[1]);
      "axi_error": axi_error(words[1], int'(number(words[2])), int'(number(words[3])));
      "wait_read": begin
        int unsigned reads_earlier = reads_of_line(words[1], int'(number(words[2])));
        while (reads_of_line(words[1], int'(number(words[2]))) <= reads_earlier && cycle < limit && errors == 0)
          @(posedge clk);
        if (reads_of_line(words[1], int'(number(words[2]))) <= reads_earlier)
          fail($sformatf("port=%s addr=%08h field=AR expected=read of the line seen=none", words[1],
                         number(words[2])));
      end
      "wait_pc": begin
        while (u_lockstep.last_pc != int'(number(words[1])) && cycle < limit && errors == 0) @(posedge clk);
        if (u_lockstep.last_pc != int'(number(words[1])))
          fail($sformatf("field=PC expected=%08h seen=%08h (wait_pc)", number(words[1]), u_lockstep.last_pc));
      end
      default: fail($sformatf("script: unknown command %s", command));
    endcase
  endtask
