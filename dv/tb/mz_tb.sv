// Top-level testbench of mz_dsp and its bus models, run from an AP command script.

module mz_tb
  import mz_pkg::*;
  import mz_tb_pkg::*;
  import mz_dram_pkg::*;
  import mz_dma_model_pkg::region_state;     // shared with the DMA model
  import mz_dma_model_pkg::converted_ways;
#(
    parameter int unsigned BuiltChannels = DmaChannels  // DMA channels of the build
);

  // CLOCK AND RESETS
  logic clk = 1'b0;
  logic rst_n = 1'b1;
  logic dbg_rst_n = 1'b1;

  always #1.39 clk = ~clk;

  always @(posedge clk) cycle <= cycle + 1;

  // DUT
  mz_axi64_req_t  host_req;
  mz_axi64_rsp_t  host_rsp;
  mz_axi128_req_t cache_req;
  mz_axi128_rsp_t cache_rsp;
  mz_axi128_req_t dma_req;
  mz_axi128_rsp_t dma_rsp;
  mz_apb_req_t    apb_req;
  mz_apb_rsp_t    apb_rsp;
  logic [31:0]    irq = '0;
  logic           ap_irq;
  mz_trace_t      trace;

  mz_dsp #(
      .Cfg(cfg_with_dma_channels(MzDefaultCfg, BuiltChannels)),
      .axi_slv_req_t(mz_axi64_req_t),
      .axi_slv_rsp_t(mz_axi64_rsp_t),
      .axi_mst_req_t(mz_axi128_req_t),
      .axi_mst_rsp_t(mz_axi128_rsp_t),
      .apb_req_t(mz_apb_req_t),
      .apb_rsp_t(mz_apb_rsp_t)
  ) u_dsp (
      .clk_i(clk),
      .rst_ni(rst_n),
      .dbg_presetn_i(dbg_rst_n),
      .host_req_i(host_req),
      .host_rsp_o(host_rsp),
      .cache_req_o(cache_req),
      .cache_rsp_i(cache_rsp),
      .dma_req_o(dma_req),
      .dma_rsp_i(dma_rsp),
      .apb_req_i(apb_req),
      .apb_rsp_o(apb_rsp),
      .irq_i(irq),
      .ap_irq_o(ap_irq),
      .trace_o(trace)
  );

  // BUS MODELS
  mz_ap_bfm u_ap (
      .clk_i(clk),
      .rst_ni(rst_n),
      .req_o(host_req),
      .rsp_i(host_rsp)
  );

  mz_axi_mem_bfm #(
      .Name("cache")
  ) u_cache_mem (
      .clk_i(clk),
      .rst_ni(rst_n),
      .req_i(cache_req),
      .rsp_o(cache_rsp)
  );

  // The caches are built, so the cache master may be busy
  initial u_cache_mem.expect_idle = 0;

  mz_axi_mem_bfm #(
      .Name("dma"),
      .IdLast(7)
  ) u_dma_mem (
      .clk_i(clk),
      .rst_ni(rst_n),
      .req_i(dma_req),
      .rsp_o(dma_rsp)
  );

  // One block steps both memory models, the cache model first, so that each draws the same
  // numbers from the $urandom stream in every build.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      u_cache_mem.reset_edge();
      u_dma_mem.reset_edge();
    end else begin
      u_cache_mem.clock_edge();
      u_dma_mem.clock_edge();
    end
  end

  mz_apb_bfm u_apb (
      .clk_i(clk),
      .dbg_rst_ni(dbg_rst_n),
      .req_o(apb_req),
      .rsp_i(apb_rsp)
  );

  mz_lockstep u_lockstep (
      .clk_i(clk),
      .rst_ni(rst_n),
      .trace_i(trace)
  );

  // SLAVE READY DURING SYSTEM RESET
  // The synchronizer asserts the internal reset at once, so every cycle with
  // rst_n low is checked.
  always @(negedge clk) begin
    if (!rst_n) begin
      if (host_rsp.aw_ready || host_rsp.w_ready || host_rsp.ar_ready)
        fail($sformatf("port=host field=READY expected=0 seen=aw%0d w%0d ar%0d during system reset",
                       host_rsp.aw_ready, host_rsp.w_ready, host_rsp.ar_ready));
    end
  end

  // INTERRUPT LINES
  // irq_i passes an input flop and a two-stage choice, so a line that fell in
  // the last three cycles can still be entered legally.
  logic [31:0] irq_history[3] = '{default: '0};
  logic [31:0] irq_drop_at_entry = '0;
  longint unsigned irq_raised_at[32];
  string latency_case = "none";
  longint unsigned irq_marked = 0;   // entries counted when the script marked them
  bit irq_mark_set = 0;

  function automatic void set_irq(logic [31:0] value);
    logic [31:0] previous = irq;
    for (int n = 0; n < 32; n++) if (value[n] && !irq[n]) irq_raised_at[n] = cycle;
    irq = value;
    mzm_set_irq_lines(value);
    mzm_set_irq_recent((irq_history[0] | irq_history[1] | irq_history[2] | previous) & ~value);
  endfunction

  // Lines dropped at entry
  always @(posedge clk) begin
    if (u_lockstep.irq_entered && u_lockstep.irq_entered_source >= 32 &&
        irq_drop_at_entry[u_lockstep.irq_entered_source-32]) begin
      logic [31:0] lines;
      lines = irq;
      lines[u_lockstep.irq_entered_source-32] = 1'b0;
      irq_drop_at_entry[u_lockstep.irq_entered_source-32] = 1'b0;
      #1 set_irq(lines);
    end
  end

  always @(posedge clk) begin
    irq_history[2] = irq_history[1];
    irq_history[1] = irq_history[0];
    irq_history[0] = irq;
    mzm_set_irq_recent((irq_history[0] | irq_history[1] | irq_history[2]) & ~irq);
  end

  // INTERRUPT LATENCY
  // The trace carries no issue time. A bundle issues from DE four cycles before
  // its record is on trace_o (EX1, EX2, EX3 and the trace register), so the
  // handler's first bundle issued at its record's cycle less four.
  localparam int unsigned IssueToTrace = 4;

  always @(posedge clk) begin
    if (u_lockstep.irq_handler_seen) begin
      int unsigned source;
      longint unsigned start;
      source = u_lockstep.irq_handler_source;
      start = source >= 32 ? irq_raised_at[source-32] : source < 16 ? doorbell_accepted_at[source] : 0;
      if (start != 0)
        $display("IRQLAT case=%s source=%0d cycles=%0d start=%0d", latency_case, source, cycle - IssueToTrace - start,
                 start);
    end
  end

  // INTERRUPT STORM
  // A doorbell is rung again only once the model has seen its last clear
  // drained, as the mailbox protocol asks of the AP.
  task automatic irq_storm(int unsigned count, int unsigned gap, logic [15:0] doorbells, logic [31:0] lines);
    for (int unsigned event_index = 0; event_index < count && rst_n && errors == 0; event_index++) begin
      int unsigned pick;
      logic [15:0] doorbell_pending;
      repeat ($urandom_range(gap)) @(posedge clk);
      if (u_lockstep.end_seen || !u_lockstep.enabled) break;
      pick = $urandom_range(31);
      if (doorbells != 0 && (lines == 0 || $urandom_range(1) == 0)) begin
        while (!doorbells[pick%16]) pick++;
        pick %= 16;
        doorbell_pending = 16'(mzm_irq_pending(0));
        if (mzm_irq_unsettled() == 0 && !doorbell_pending[pick]) begin
          host_write(CregBase + 32'(RegA2dMsg) + 4 * pick, $urandom, 4, AxiRespOkay);
          host_write(CregBase + 32'(RegA2dSet), 1 << pick, 4, AxiRespOkay);
        end
      end else if (lines != 0) begin
        while (!lines[pick%32]) pick++;
        pick %= 32;
        if (!irq[pick]) begin
          logic [31:0] raised;
          irq_drop_at_entry[pick] = 1'b1;
          @(posedge clk);
          #1;
          raised = irq;
          raised[pick] = 1'b1;
          set_irq(raised);
        end
      end
    end
  endtask

  // INTERRUPT SWEEP
  // Each retire of the watched PC raises the line after a delay one longer than
  // the last, so entries land on every bundle that follows within the sweep.
  task automatic irq_sweep(int unsigned pc, int unsigned source, int unsigned delays, int unsigned count);
    longint unsigned seen;
    u_lockstep.trigger_pc = pc;
    seen = u_lockstep.trigger_hits;
    for (int unsigned shot = 0; shot < count && rst_n && errors == 0 && !u_lockstep.end_seen; shot++) begin
      logic [31:0] raised;
      while (u_lockstep.trigger_hits == seen && rst_n && !u_lockstep.end_seen) @(posedge clk);
      seen = u_lockstep.trigger_hits;
      repeat (shot % (delays + 1)) @(posedge clk);
      #1;
      raised = irq;
      raised[source-32] = 1'b1;
      irq_drop_at_entry[source-32] = 1'b1;
      set_irq(raised);
    end
  endtask

  // HOST REGISTER WRITES INTO THE MODEL
  // Register beats reach the model when the slave accepts them, not at the B
  // response, so a doorbell is pending in the model before any entry it causes.
  // A lane with a partial strobe is refused by the slave and skipped here.
  mz_axi64_ax_t host_aw;
  bit host_aw_seen = 0;
  int unsigned host_beat = 0;
  int unsigned host_bursts = 0;
  int unsigned ovl_channel = 7;       // OVL_CH as the AP last wrote it
  mz_axi64_w_t host_beats[$];
  longint unsigned doorbell_accepted_at[16];

  function automatic void host_register_beat(int unsigned addr, mz_axi64_w_t w);
    for (int unsigned lane = 0; lane < 8; lane += 4) begin
      int unsigned word = (addr & ~32'h7) + lane;
      if (w.strb[lane+:4] != 4'hf) continue;
      if (word == CregBase + 32'(RegOvlCh)) ovl_channel = w.data[8*lane+:3];
      if (word == CregBase + 32'(RegCoreCtrl) && w.data[8*lane]) perf_run_accepted();
      if (word == CregBase + 32'(RegA2dSet)) begin
        for (int n = 0; n < 16; n++)
          if (w.data[8*lane+n]) doorbell_accepted_at[n] = cycle;
      end
      for (int unsigned i = 0; i < 4; i++) mzm_write8(word + i, w.data[8*(lane+i)+:8]);
    end
  endfunction

  function automatic void host_write_beat(mz_axi64_w_t w);
    int unsigned addr = u_ap.beat_addr(host_aw.addr, host_aw.size, host_aw.len, host_aw.burst, host_beat);
    if (addr >= CregBase && addr < CregBase + CregBytes && map_resp(addr & ~32'h3, 1) == AxiRespOkay)
      host_register_beat(addr, w);
    if ((is_dtcm(addr) || is_itcm(addr)) && map_resp(addr, 1) == AxiRespOkay)
      mz_sys_predict_pkg::host_beat(host_bursts, addr, w.data, w.strb);
    host_beat++;
    if (w.last) begin
      host_aw_seen = 0;
      host_beat = 0;
    end
  endfunction

  always @(negedge clk) begin
    if (!rst_n) begin
      host_aw_seen = 0;
      host_beat = 0;
      host_beats.delete();
    end else begin
      if (host_req.aw_valid && host_rsp.aw_ready) begin
        host_aw = host_req.aw;
        host_aw_seen = 1;
        host_beat = 0;
        host_bursts++;
      end
      if (host_req.w_valid && host_rsp.w_ready) host_beats.push_back(host_req.w);
      while (host_aw_seen && host_beats.size() != 0) host_write_beat(host_beats.pop_front());
    end
  end

  // SHARED SCRIPT STATE
  bit region_settling[NumRegions];    // an overlay transfer may have sealed the region
  bit traffic_on = 0;
  int unsigned traffic_base = 32'h0011_f000;
  int unsigned traffic_bytes = 32'h1000;
  longint unsigned traffic_bursts = 0;

  // SCRIPT PARSING
  string words[$];
  string options[string];

  function automatic void split(string line);
    string token = "";
    words.delete();
    options.delete();
    for (int i = 0; i <= line.len(); i++) begin
      byte c = i < line.len() ? line[i] : " ";
      if (c == "#") break;
      if (c == " " || c == "\t" || c == "\n" || c == "\r") begin
        if (token.len() != 0) words.push_back(token);
        token = "";
      end else token = {token, string'(c)};
    end
    if (token.len() != 0) words.push_back(token);
    for (int i = words.size() - 1; i >= 1; i--) begin
      for (int j = 0; j < words[i].len(); j++) begin
        if (words[i][j] == "=") begin
          options[words[i].substr(0, j - 1)] = words[i].substr(j + 1, words[i].len() - 1);
          words.delete(i);
          break;
        end
      end
    end
  endfunction

  function automatic longint unsigned number(string text);
    string digits = "";
    longint unsigned value = 0;
    for (int i = 0; i < text.len(); i++) if (text[i] != "_") digits = {digits, string'(text[i])};
    if (digits.len() > 2 && digits[0] == "0" && (digits[1] == "x" || digits[1] == "X")) begin
      for (int i = 2; i < digits.len(); i++) begin
        byte c = digits[i];
        value = value << 4;
        if (c >= "0" && c <= "9") value |= longint'(c - "0");
        else if (c >= "a" && c <= "f") value |= longint'(c - "a" + 10);
        else if (c >= "A" && c <= "F") value |= longint'(c - "A" + 10);
        else fail($sformatf("script: bad number %s", text));
      end
      return value;
    end
    for (int i = 0; i < digits.len(); i++) begin
      if (digits[i] < "0" || digits[i] > "9") fail($sformatf("script: bad number %s", text));
      value = value * 10 + longint'(digits[i] - "0");
    end
    return value;
  endfunction

  function automatic longint unsigned option(string name, longint unsigned fallback);
    return options.exists(name) ? number(options[name]) : fallback;
  endfunction

  function automatic mz_axi_resp_e resp_code(string name);
    case (name)
      "OKAY": return AxiRespOkay;
      "EXOKAY": return AxiRespExokay;
      "SLVERR": return AxiRespSlverr;
      "DECERR": return AxiRespDecerr;
      default: fail($sformatf("script: bad response %s", name));
    endcase
    return AxiRespOkay;
  endfunction

  function automatic string resp_name(mz_axi_resp_e resp);
    case (resp)
      AxiRespOkay: return "OKAY";
      AxiRespExokay: return "EXOKAY";
      AxiRespSlverr: return "SLVERR";
      default: return "DECERR";
    endcase
  endfunction

  function automatic mz_axi_burst_e burst_code(string name);
    case (name)
      "FIXED": return AxiBurstFixed;
      "WRAP": return AxiBurstWrap;
      "INCR": return AxiBurstIncr;
      default: fail($sformatf("script: bad burst type %s", name));
    endcase
    return AxiBurstIncr;
  endfunction

  // HOST ACCESSES WITH CHECKS
  string script_line = "";

  task automatic host_write(int unsigned addr, longint unsigned value, int unsigned bytes,
                            mz_axi_resp_e expected);
    mz_axi_resp_e resp;
    bit ok;
    u_ap.write_single(addr, value, bytes, resp, ok);
    if (!ok) begin
      if (rst_n) fail($sformatf("addr=%08h field=B expected=%s seen=none", addr, resp_name(expected)));
      return;
    end
    if (resp != expected)
      fail($sformatf("addr=%08h field=BRESP expected=%s seen=%s", addr, resp_name(expected),
                     resp_name(resp)));
    if (resp == AxiRespOkay) note_write(addr, value, bytes);
  endtask

  task automatic host_read(int unsigned addr, int unsigned bytes, mz_axi_resp_e expected,
                           output longint unsigned value);
    mz_axi_resp_e resp;
    bit ok;
    u_ap.read_single(addr, bytes, value, resp, ok);
    if (!ok) begin
      if (rst_n) fail($sformatf("addr=%08h field=R expected=%s seen=none", addr, resp_name(expected)));
      return;
    end
    if (resp != expected)
      fail($sformatf("addr=%08h field=RRESP expected=%s seen=%s", addr, resp_name(expected),
                     resp_name(resp)));
  endtask

  // Records an accepted AP write in the shadow. The model takes it from the trace port.
  function automatic void note_write(int unsigned addr, longint unsigned value, int unsigned bytes);
    for (int unsigned i = 0; i < bytes; i++) shadow[addr+i] = 8'(value >> (8 * i));
  endfunction

  function automatic void note_beats(int unsigned addr, int unsigned len, int unsigned size,
                                     mz_axi_burst_e burst, byte unsigned data[], logic [7:0] strb[],
                                     mz_axi_resp_e beat_resp[]);
    for (int unsigned beat = 0; beat <= len; beat++) begin
      int unsigned beat_base = u_ap.beat_addr(addr, size, len, burst, beat) & ~32'h7;
      if (beat_resp[beat] != AxiRespOkay || !(is_itcm(beat_base) || is_dtcm(beat_base))) continue;
      for (int unsigned lane = 0; lane < 8; lane++) if (strb[beat][lane]) shadow[beat_base+lane] = data[8*beat+lane];
    end
  endfunction

  // Expected response of one beat
  function automatic mz_axi_resp_e map_resp(int unsigned addr, bit write);
    if (addr < ItcmBytes)
      return write && region_state[addr[16:15]] != RegionLoading ? AxiRespSlverr : AxiRespOkay;
    if (addr < Region4Base + Region4MaxBytes) begin
      if (addr >= Region4Base + 32'h2000 * converted_ways) return AxiRespDecerr;
      return write && region_state[4] != RegionLoading ? AxiRespSlverr : AxiRespOkay;
    end
    if (is_dtcm(addr)) return AxiRespOkay;
    if (addr >= CregBase && addr < CregBase + CregBytes) return register_resp(addr - CregBase);
    return AxiRespDecerr;
  endfunction

  // Host register offsets below 0x1000 that are not in the register table are reserved.
  function automatic mz_axi_resp_e register_resp(int unsigned offset);
    offset &= ~32'h3;
    if (offset >= 32'h1000) return AxiRespOkay;
    if (offset <= 32'h028 || offset inside {32'h040, 32'h044, 32'h048, 32'h04c, 32'h050}) return AxiRespOkay;
    if (offset >= 32'h080 && offset < 32'h100) return AxiRespOkay;
    return AxiRespSlverr;
  endfunction

  // A write burst gets the worst beat response, DECERR over SLVERR over OKAY.
  function automatic mz_axi_resp_e worst(mz_axi_resp_e a, mz_axi_resp_e b);
    if (a == AxiRespDecerr || b == AxiRespDecerr) return AxiRespDecerr;
    if (a == AxiRespSlverr || b == AxiRespSlverr) return AxiRespSlverr;
    return AxiRespOkay;
  endfunction

  // One write burst, then the same burst read back and checked against the shadow.
  // Expected responses follow the address map unless the script names them.
  task automatic burst_check(int unsigned addr, int unsigned len, int unsigned size, mz_axi_burst_e burst,
                             bit named, mz_axi_resp_e write_named, mz_axi_resp_e read_named, bit read_back,
                             bit full_strobes = 0);
    byte unsigned data[] = new[8 * (len + 1)];
    logic [7:0] strb[] = new[len + 1];
    mz_axi_resp_e write_beat[] = new[len + 1];
    mz_axi_resp_e read_beat[] = new[len + 1];
    mz_axi_resp_e write_expected = AxiRespOkay;
    byte unsigned seen[];
    mz_axi_resp_e resps[];
    mz_axi_resp_e resp;
    bit ok;
    for (int unsigned i = 0; i < data.size(); i++) data[i] = 8'($urandom);
    for (int unsigned beat = 0; beat <= len; beat++) begin
      int unsigned beat_address = u_ap.beat_addr(addr, size, len, burst, beat);
      strb[beat] = u_ap.beat_lanes(beat_address, size);
      if (!full_strobes && $urandom_range(3) == 0) strb[beat] &= 8'($urandom);
      write_beat[beat] = named ? write_named : map_resp(beat_address, 1);
      read_beat[beat] = named ? read_named : map_resp(beat_address, 0);
      write_expected = worst(write_expected, write_beat[beat]);
    end
    u_ap.write_burst(addr, len, size, burst, data, strb, resp, ok);
    if (!ok) begin
      if (rst_n) fail($sformatf("addr=%08h field=B expected=%s seen=none", addr, resp_name(write_expected)));
      return;
    end
    if (resp != write_expected)
      fail($sformatf("addr=%08h burst=%s len=%0d size=%0d field=BRESP expected=%s seen=%s", addr,
                     burst.name(), len, size, resp_name(write_expected), resp_name(resp)));
    note_beats(addr, len, size, burst, data, strb, write_beat);
    if (!read_back) return;

    u_ap.read_burst(addr, len, size, burst, seen, resps, ok);
    if (!ok) begin
      if (rst_n) fail($sformatf("addr=%08h field=R expected=%s seen=none", addr, resp_name(read_beat[0])));
      return;
    end
    for (int unsigned beat = 0; beat <= len; beat++) begin
      int unsigned beat_address = u_ap.beat_addr(addr, size, len, burst, beat);
      logic [7:0] lanes = u_ap.beat_lanes(beat_address, size);
      if (resps[beat] != read_beat[beat])
        fail($sformatf("addr=%08h beat=%0d field=RRESP expected=%s seen=%s", beat_address, beat,
                       resp_name(read_beat[beat]), resp_name(resps[beat])));
      if (resps[beat] != AxiRespOkay) continue;
      for (int unsigned lane = 0; lane < 8; lane++) begin
        int unsigned byte_address = (beat_address & ~32'h7) + lane;
        if (lanes[lane] && shadow_known(byte_address) && seen[8*beat+lane] != shadow[byte_address])
          fail($sformatf("addr=%08h beat=%0d field=RDATA expected=%02h seen=%02h", byte_address, beat,
                         shadow[byte_address], seen[8*beat+lane]));
      end
    end
  endtask

  // IMAGE LOAD
  // Words go out as INCR bursts of random length and as single beats, so loading also exercises the slave.
  task automatic load_image(string path);
    int fd = $fopen(path, "r");
    int unsigned addresses[$];
    int unsigned values[$];
    int unsigned addr;
    int unsigned value;
    int unsigned index = 0;
    if (fd == 0) begin
      fail($sformatf("script: cannot open image %s", path));
      return;
    end
    while (!$feof(fd)) begin
      string line;
      if ($fgets(line, fd) == 0) break;
      if ($sscanf(line, "%h %h", addr, value) == 2 && addr >= DramBase) dram_word(addr, value);
      else if ($sscanf(line, "%h %h", addr, value) == 2) begin
        addresses.push_back(addr);
        values.push_back(value);
      end
    end
    $fclose(fd);

    while (index < addresses.size()) begin
      int unsigned start = addresses[index];
      int unsigned run = 1;
      int unsigned beats;
      int unsigned limit;
      byte unsigned data[];
      logic [7:0] strb[];
      mz_axi_resp_e resp;
      bit ok;

      while (index + run < addresses.size() && addresses[index+run] == start + 4 * run && run < 64) run++;

      // Odd start or tail words go as single 32-bit beats
      if ((start & 7) != 0 || run == 1 || $urandom_range(7) == 0) begin
        host_write(start, values[index], 4, AxiRespOkay);
        index++;
        continue;
      end
      beats = run / 2;
      limit = 1 + $urandom_range(15);
      if (beats > limit) beats = limit;
      if (((start & 32'hfff) + beats * 8) > 32'h1000) beats = (32'h1000 - (start & 32'hfff)) / 8;
      data = new[8 * beats];
      strb = new[beats];
      for (int unsigned beat = 0; beat < beats; beat++) begin
        for (int unsigned lane = 0; lane < 8; lane++)
          data[8*beat+lane] = 8'(values[index+2*beat+lane/4] >> (8 * (lane % 4)));
        strb[beat] = 8'hff;
      end
      u_ap.write_burst(start, beats - 1, 3, AxiBurstIncr, data, strb, resp, ok);
      if (!ok || resp != AxiRespOkay)
        fail($sformatf("addr=%08h field=BRESP expected=OKAY seen=%s (image load)", start,
                       ok ? resp_name(resp) : "none"));
      else begin
        mz_axi_resp_e okay[] = new[beats];
        foreach (okay[i]) okay[i] = AxiRespOkay;
        note_beats(start, beats - 1, 3, AxiBurstIncr, data, strb, okay);
      end
      index += 2 * beats;
    end
  endtask

  // MAILBOX COMMANDS
  function automatic int unsigned error_code(string name);
    case (name)
      "OK": return 0;
      "BAD_COMMAND": return 1;
      "BAD_ARG": return 2;
      "REGION_STATE": return 3;
      "BUSY": return 4;
      "REGION_IN_USE": return 5;
      "TRANSFER": return 6;
      "ABORTED": return 7;
      "NOT_BUILT": return 8;
      default: fail($sformatf("script: bad error name %s", name));
    endcase
    return 0;
  endfunction

  longint unsigned command_start = 0;
  bit repart_met_fill = 0;            // an I-cache fill from before the REPART write was still open at its response

  task automatic mailbox(string command);
    int unsigned code;
    int unsigned arguments[3] = '{0, 0, 0};
    int unsigned expected = options.exists("expect_err") ? error_code(options["expect_err"]) : 0;
    case (command)
      "OVL_LOAD": begin
        code = 1;
        arguments = '{int'(option("region", 0)), int'(option("src", 0)), int'(option("len", 0))};
      end
      "OVL_COMMIT": begin
        code = 2;
        arguments[0] = int'(option("region", 0));
      end
      "REPART": begin
        code = 3;
        arguments[0] = int'(option("itcm_ways", 0));
      end
      "MPU_COMMIT": begin
        code = 4;
        arguments[0] = int'(option("set", 0));
      end
      "DMA_ABORT": begin
        code = 5;
        arguments[0] = int'(option("ch", 0));
      end
      default: code = int'(option("code", 0));
    endcase

    for (int i = 0; i < 3; i++) host_write(CregBase + 32'(RegArg0) + 4 * i, arguments[i], 4, AxiRespOkay);
    if (code == 2) icache_release_epoch++;
    if (code == 1 && expected == 0 && arguments[0] < NumRegions)
      mz_dma_model_pkg::overlay_start(ovl_channel, arguments[1], arguments[0] == 4 ? Region4Base : 32'h8000 * arguments[0],
                                      arguments[2]);
    if (code == 5 && arguments[0] < 8) begin
      mz_dma_model_pkg::abort(arguments[0]);
      channel_stop(arguments[0]);
    end
    if (code == 4) u_lockstep.mpu_commit_set = arguments[0] < 2 ? int'(arguments[0]) : -1;
    command_open = 1;
    host_write(CregBase + 32'(RegCmd), code, 4, AxiRespOkay);
    command_start = cycle;
    if (code == 3) repart_met_fill = open_before(0, 0, 7, command_start);

    // Request while the command runs
    if (options.exists("irq")) begin
      int unsigned line = int'(option("irq", 32)) - 32;
      int unsigned delay = int'(option("irq_delay", 0));
      irq_drop_at_entry[line] = 1'b1;
      fork
        begin
          logic [31:0] lines;
          repeat (delay) @(posedge clk);
          #1;
          lines = irq;
          lines[line] = 1'b1;
          set_irq(lines);
        end
      join_none
    end
    if (option("during", 0) != 0) begin
      command_during(command);
      return;
    end
    if (option("nowait", 0) != 0) begin
      open_command = command;
      open_code = code;
      open_arguments = arguments;
      return;
    end
    mailbox_finish(command, code, arguments, expected);
  endtask

  task automatic mailbox_finish(string command, int unsigned code, int unsigned arguments[3], int unsigned expected);
    int unsigned polls = 0;
    longint unsigned status;
    longint unsigned states;
    do begin
      host_read(CregBase + 32'(RegCmdStatus), 4, AxiRespOkay, status);
      polls++;
    end while (status[0] && polls < option("polls", 1000) && rst_n);
    $display("COMMAND %s written=%0d done_seen=%0d polls=%0d", command, command_start, cycle, polls);
    if (code == 4 && !status[0]) u_lockstep.mpu_commit_set = -1;
    if (status[0]) begin
      fail($sformatf("field=CMD_STATUS.BUSY expected=0 seen=1 after %0d polls (%s)", polls, command));
      return;
    end
    if (!status[1] || status[2] || status[15:8] != expected)
      fail($sformatf("field=CMD_STATUS expected=DONE ERR=%0d seen=%08h (%s)", expected, status, command));
    if (status[1]) edge_after_command();

    // Expected region states follow the mailbox protocol
    if (code == 2 && arguments[0] < NumRegions) region_settling[arguments[0]] = 0;
    if (status[15:8] == 0) begin
      case (code)
        1: begin
          set_region(arguments[0], RegionLoading);
          if (arguments[0] < NumRegions) region_settling[arguments[0]] = 1;
        end
        2: begin
          set_region(arguments[0], RegionLive);
          if (arguments[0] < NumRegions) region_settling[arguments[0]] = 0;
        end
        3: if (arguments[0] != converted_ways) begin
          if (repart_met_fill) cover_hit("repart_during_icache_fill");
          mzm_set_itcm_ways(int'(arguments[0]));
          converted_ways = arguments[0];
          set_region(4, RegionLoading);
        end
        default: ;
      endcase
    end
    host_read(CregBase + 32'(RegRegionState), 4, AxiRespOkay, states);
    for (int r = 0; r < NumRegions; r++) begin
      if (region_settling[r] && states[2*r+:2] == RegionSealed) continue;
      if (states[2*r+:2] != region_state[r])
        fail($sformatf("field=REGION_STATE[%0d] expected=%0d seen=%0d (after %s)", r, region_state[r],
                       states[2*r+:2], command));
    end
  endtask

  function automatic void set_region(int unsigned region, mz_region_state_e state);
    if (region >= NumRegions) return;
    region_state[region] = state;
    mzm_set_region_state(int'(region), int'(state));
  endfunction

  // DEBUGGER
  bit debug_hold_pending = 0;         // the checker's hold ends at the next record
  longint unsigned debug_hold_records = 0;
  int unsigned debug_regsel = 0;
  int unsigned debug_mem_addr = 0;
  word_t debug_watch[2][3];

  function automatic void debug_forget();
    debug_hold_pending = 0;
    debug_regsel = 0;
    debug_mem_addr = 0;
    debug_watch = '{default: '0};
    u_lockstep.breakpoint = '{default: '0};
    u_lockstep.debug_hold = 0;
    u_lockstep.debug_resumed = 0;
    u_lockstep.debug_write_expected = 0;
    mzm_dbg_reset();
  endfunction

  function automatic word_t debug_expected(logic [11:0] addr);
    if (addr == 12'h008) return mzm_get_pc();
    if (addr == 12'h014) return u_lockstep.model_register(debug_regsel < 32 ? 0 : debug_regsel < 64 ? 1 : 2,
                                                          debug_regsel < 32 ? debug_regsel : debug_regsel < 64 ?
                                                          debug_regsel - 32 : debug_regsel - 64);
    if (addr == 12'h084) return {mzm_read8(debug_mem_addr + 3), mzm_read8(debug_mem_addr + 2),
                                 mzm_read8(debug_mem_addr + 1), mzm_read8(debug_mem_addr)};
    return '0;
  endfunction

  // error_expected is 0 or 1 where the script names PSLVERR, and -1 where it does not.
  // With reset_into at 0 or more, dbg_presetn_i falls that many cycles after the setup
  // cycle begins and the transfer is held open across the reset.
  task automatic debugger_access(bit write, logic [11:0] addr, string value, int error_expected, word_t mask,
                                 int reset_into = -1, int unsigned reset_length = 8);
    word_t wdata = write || value != "model" && value != "-" ? 32'(number(value)) : '0;
    word_t expected;
    word_t rdata;
    bit slverr;
    bit ok;
    int unsigned wait_cycles;
    if (!write && value == "model") expected = debug_expected(addr);
    else expected = wdata;

    // Register and DPC writes
    if (write && (addr == 12'h008 || addr == 12'h014)) begin
      u_lockstep.debug_write_kind = addr == 12'h008 ? 3 : debug_regsel < 32 ? 0 : debug_regsel < 64 ? 1 : 2;
      u_lockstep.debug_write_index = addr == 12'h008 ? 0 : debug_regsel < 32 ? int'(debug_regsel) :
          debug_regsel < 64 ? int'(debug_regsel) - 32 : int'(debug_regsel) - 64;
      u_lockstep.debug_write_value = wdata;
      u_lockstep.debug_write_expected = error_expected != 1;
    end
    if (write && addr == 12'h000 && (wdata[1] || wdata[2])) u_lockstep.debug_resumed = 1;
    if (write && addr == 12'h084 && map_resp(debug_mem_addr & ~32'h3, 1) == AxiRespOkay &&
        (is_dtcm(debug_mem_addr) || is_itcm(debug_mem_addr)))
      mz_sys_predict_pkg::debug_word(debug_mem_addr & ~32'h3, wdata, 0);

    if (reset_into >= 0) begin
      @(posedge clk);
      #1;
      fork
        u_apb.transfer(write, addr, wdata, rdata, slverr, ok, wait_cycles);
        debug_reset_pulse(reset_into, reset_length);
      join
    end else u_apb.transfer(write, addr, wdata, rdata, slverr, ok, wait_cycles);
    if (write && ok && !slverr) perf_register_write(addr, wdata);
    if (u_lockstep.print_records)
      $display("APB cycle=%0d %s addr=%03h data=%08h slverr=%0d", cycle, write ? "write" : "read", addr,
               write ? wdata : rdata, slverr);
    if (!ok) begin
      fail($sformatf("port=apb addr=%03h field=PREADY expected=1 seen=0", addr));
      return;
    end
    // A read with dump=<file> is appended to the file for the test's check.py
    if (!write && options.exists("dump")) begin
      int fd = $fopen(options["dump"], "a");
      if (fd == 0) fail($sformatf("script: cannot write %s", options["dump"]));
      else begin
        $fdisplay(fd, "%03h %08h %0d", addr, rdata, slverr);
        $fclose(fd);
      end
    end
    if (error_expected >= 0 && slverr != error_expected[0])
      fail($sformatf("port=apb addr=%03h field=PSLVERR expected=%0d seen=%0d", addr, error_expected, slverr));
    // A read held across a debug reset may end in an error, which carries no data
    if (!write && value != "-" && !(slverr && reset_into >= 0) && (rdata & mask) != (expected & mask))
      fail($sformatf("port=apb addr=%03h field=PRDATA expected=%08h seen=%08h mask=%08h", addr, expected, rdata, mask));
    if (addr == 12'h084) begin
      if (write && slverr) mz_sys_predict_pkg::debug_refused(debug_mem_addr);
      debug_mem_addr += 4;
    end
    if (!write || slverr) return;
    edge_after_debug_write(addr, wdata);

    // The model takes a DPC or register write as the APB write ends, because a read can
    // follow before trace_o.dbg reports the write. The trace record is still compared.
    if (addr == 12'h008 || addr == 12'h014)
      mzm_dbg_write(u_lockstep.debug_write_kind, u_lockstep.debug_write_index, wdata);

    case (addr) inside
      12'h000: begin
        debug_hold_pending = 0;
        // A core waiting in WFI halts with no bundle in EX2, so no record reports it
        if (wdata[0]) begin
          u_lockstep.debug_hold = 1;
          mzm_dbg_halt();
        end
        if (wdata[2]) u_lockstep.debug_hold = 1;
        if (wdata[1] && !wdata[0]) u_lockstep.debug_hold = 0;
        mzm_dbg_set_bkpt(int'(wdata[8]));
      end
      12'h010: debug_regsel = wdata[7:0];
      // A bundle in EX2 or past it when the register changes still retires
      [12'h020 : 12'h02c]: begin
        u_lockstep.breakpoint[addr[3:2]] = wdata;
        u_lockstep.breakpoint_armed[addr[3:2]] = cycle + 3;
      end
      [12'h040 : 12'h05c]: begin
        if (addr[3:2] < 3) debug_watch[addr[4]][addr[3:2]] = wdata;
        mzm_dbg_set_watch(int'(addr[4]), debug_watch[addr[4]][0], debug_watch[addr[4]][1], debug_watch[addr[4]][2]);
      end
      12'h080: debug_mem_addr = wdata;
      default: ;
    endcase
  endtask

  // RESETS
  // With now set the reset falls at once, because the caller is already in the driver slot.
  task automatic system_reset(int unsigned length, bit now = 0);
    if (!now) begin
      @(posedge clk);
      #1;
    end
    if (u_ap.writes_open != 0 || u_ap.reads_open != 0) cover_hit("reset_system_with_traffic");
    rst_n = 1'b0;
    dbg_rst_n = 1'b0;
    u_lockstep.stop();
    u_lockstep.mpu_commit_set = -1;
    shadow.delete();
    mzm_clear_memory();
    dram_resync();
    mzm_set_irq_lines(irq);
    debug_forget();
    mzm_reset(0);
    mzm_set_itcm_ways(0);
    mz_dma_model_pkg::reset();
    mz_sys_predict_pkg::reset();
    ovl_channel = 7;
    traffic_on = 0;
    for (int r = 0; r < NumRegions; r++) set_region(r, RegionLoading);
    region_settling = '{default: 0};
    repeat (length) @(posedge clk);
    #1;
    rst_n = 1'b1;
    dbg_rst_n = 1'b1;
  endtask

  // The core-reset sequence runs in the DSP, so the AP writes RESET and waits for the core to be held.
  // With mpu_set, MPU_COMMIT is written mpu_delay cycles after the RESET write. Its switch follows
  // the reset, so the model takes it after its own core reset.
  task automatic core_reset(string timed_on = "");
    longint unsigned status;
    longint unsigned answered;
    int unsigned polls = 0;
    bit mpu = options.exists("mpu_set");
    int unsigned mpu_arguments[3] = '{int'(option("mpu_set", 0)), 0, 0};
    u_lockstep.quiet_ok = 1;
    if (u_lockstep.enabled) cover_hit("reset_core_while_running");
    edge_before_core_reset();
    if (mpu) for (int i = 0; i < 3; i++) host_write(CregBase + 32'(RegArg0) + 4 * i, mpu_arguments[i], 4, AxiRespOkay);
    host_write(CregBase + 32'(RegCoreCtrl), 2, 4, AxiRespOkay);
    answered = cycle;
    core_reset_met(timed_on);
    if (mpu) begin
      u_lockstep.mpu_switch_defer = 1;
      repeat (int'(option("mpu_delay", 0))) @(posedge clk);
      u_lockstep.mpu_commit_set = mpu_arguments[0] < 2 ? int'(mpu_arguments[0]) : -1;
      command_open = 1;
      host_write(CregBase + 32'(RegCmd), 4, 4, AxiRespOkay);
      command_start = cycle;
    end
    do begin
      host_read(CregBase + 32'(RegCoreStatus), 4, AxiRespOkay, status);
      polls++;
    end while ((status[1] || status[0]) && polls < 2000 && rst_n);
    u_lockstep.stop();
    mzm_core_reset();
    edge_after_core_reset();
    // The command's end edge can rise before the model's core reset, where edges are not counted
    if (mpu && edge_rises_since_reset_write[IrqSrcSequencer-16]) edge_rises[IrqSrcSequencer-16]++;
    if (mpu) u_lockstep.mpu_switch_release();
    if (status[1] || status[0])
      fail($sformatf("field=CORE_STATUS expected=held seen=%08h after %0d polls", status, polls));
    else begin
      core_fills_ended(timed_on);
      core_held_check();
    end
    core_bursts_ended(timed_on, answered);
    if (mpu) mailbox_finish("MPU_COMMIT", 4, mpu_arguments, 0);
  endtask

  // The APB transfer is offered during the debug reset and must stall until it ends.
  task automatic debug_reset(int unsigned length);
    word_t rdata;
    bit slverr;
    bit ok;
    int unsigned wait_cycles;
    @(posedge clk);
    #1;
    dbg_rst_n = 1'b0;
    repeat (3) @(posedge clk);
    #1;
    fork
      begin
        repeat (length) @(posedge clk);
        #1;
        dbg_rst_n = 1'b1;
      end
      u_apb.transfer(0, 12'h000, '0, rdata, slverr, ok, wait_cycles);
    join
    cover_hit("reset_debug_with_apb");
    debug_forget();
    if (!ok) fail("port=apb field=PREADY expected=1 seen=0 after debug reset");
    else if (wait_cycles + 3 < length)
      fail($sformatf("port=apb field=PREADY expected=0 seen=1 after %0d of %0d reset cycles", wait_cycles,
                     length));
  endtask

  // dbg_presetn_i falls delay cycles after the caller's edge and stays low for length cycles.
  task automatic debug_reset_pulse(int unsigned delay, int unsigned length);
    repeat (delay) @(posedge clk);
    #1;
    dbg_rst_n = 1'b0;
    repeat (length) @(posedge clk);
    #1;
    dbg_rst_n = 1'b1;
  endtask

  // A debug reset timed on the end of the last APB transfer. A halt or step asked
  // for before it may still stop the core after the bundle in flight, so the hold
  // on the checker lasts until that bundle's record.
  task automatic debug_reset_after(int unsigned delay, int unsigned length, longint unsigned records_before);
    bit held = u_lockstep.debug_hold;
    debug_reset_pulse(delay, length);
    debug_forget();
    if (held && u_lockstep.bundles == records_before) begin
      u_lockstep.debug_hold = 1;
      debug_hold_records = records_before;
      debug_hold_pending = 1;
    end
  endtask

  // The record was checked at the falling edge before this one
  always @(posedge clk) begin
    if (debug_hold_pending && u_lockstep.bundles != debug_hold_records) begin
      debug_hold_pending = 0;
      u_lockstep.debug_hold = 0;
    end
  end

  // A MEM_DATA write is in flight when dbg_presetn_i falls, and the debugger,
  // reset along with the port, drops it. The first transfer after the reset is
  // offered in the cycle the reset ends.
  task automatic debug_reset_busy(int unsigned length, int unsigned addr, word_t data);
    word_t rdata;
    bit slverr;
    bit ok;
    int unsigned wait_cycles;
    debugger_access(1, 12'h080, $sformatf("%0d", addr), 0, '1);
    mz_sys_predict_pkg::debug_word(addr & ~32'h3, data, 1);
    u_apb.start_write(12'h084, data);
    repeat ($urandom_range(8)) @(posedge clk);
    #1;
    dbg_rst_n = 1'b0;
    u_apb.abandon();
    repeat (length) @(posedge clk);
    #1;
    dbg_rst_n = 1'b1;
    debug_forget();
    u_apb.transfer(0, 12'h004, '0, rdata, slverr, ok, wait_cycles);
    cover_hit("reset_debug_with_write");
    if (!ok) fail("port=apb field=PREADY expected=1 seen=0 in the first transfer after the debug reset");
    else if (slverr || rdata[1:0] != 2'b10)
      fail($sformatf("port=apb addr=004 field=DSTATUS expected=running seen=%08h slverr=%0d", rdata, slverr));
  endtask

  // BACKGROUND TRAFFIC
  // A writer checks its own window by read-back while a reader checks a second
  // window, so reads and writes are in flight together.
  task automatic traffic_writer();
    while (traffic_on && rst_n) begin
      mz_axi_burst_e burst = mz_axi_burst_e'($urandom_range(2));
      int unsigned size = $urandom_range(3);
      int unsigned len = burst == AxiBurstWrap ? (1 << $urandom_range(1, 3)) * 2 - 1 : $urandom_range(7);
      int unsigned span = (len + 1) << size;
      int unsigned addr = traffic_base + ($urandom_range(traffic_bytes / 2 - 64) & ~((1 << size) - 1));
      if (burst == AxiBurstWrap && len != 1 && len != 3 && len != 7 && len != 15) len = 3;
      if (burst != AxiBurstWrap && ((addr & 32'hfff) + span > 32'h1000)) addr = traffic_base;
      burst_check(addr, len, size, burst, 0, AxiRespOkay, AxiRespOkay, 1);
      traffic_bursts++;
    end
  endtask

  task automatic traffic_reader();
    int unsigned half = traffic_bytes / 2;
    while (traffic_on && rst_n) begin
      byte unsigned seen[];
      mz_axi_resp_e resps[];
      bit ok;
      int unsigned len = $urandom_range(7);
      int unsigned addr = traffic_base + half + ($urandom_range(half - 8 * (len + 1)) & ~32'h7);
      u_ap.read_burst(addr, len, 3, AxiBurstIncr, seen, resps, ok);
      if (!ok) break;
      for (int unsigned i = 0; i < seen.size(); i++) begin
        if (resps[i/8] != AxiRespOkay)
          fail($sformatf("addr=%08h field=RRESP expected=OKAY seen=%s", addr + i, resp_name(resps[i/8])));
        else if (shadow_known(addr + i) && shadow[addr+i] != seen[i])
          fail($sformatf("addr=%08h field=RDATA expected=%02h seen=%02h", addr + i, shadow[addr+i], seen[i]));
      end
      traffic_bursts++;
    end
  endtask

  task automatic traffic_start();
    int unsigned half = traffic_bytes / 2;
    for (int unsigned offset = 0; offset < half; offset += 64)
      burst_check(traffic_base + half + offset, 7, 3, AxiBurstIncr, 0, AxiRespOkay, AxiRespOkay, 0);
    traffic_on = 1;
    fork
      traffic_writer();
      traffic_reader();
    join_none
  endtask

  // COMPARE AND DUMP
  // Bytes read over the host port against the model's memory
  task automatic compare_memory(int unsigned addr, int unsigned bytes);
    for (int unsigned offset = 0; offset < bytes; offset += 64) begin
      byte unsigned seen[];
      mz_axi_resp_e resps[];
      bit ok;
      int unsigned count = bytes - offset < 64 ? bytes - offset : 64;
      u_ap.read_burst(addr + offset, (count + 7) / 8 - 1, 3, AxiBurstIncr, seen, resps, ok);
      if (!ok) return;
      for (int unsigned i = 0; i < count; i++) begin
        byte unsigned expected = mzm_read8(addr + offset + i);
        if (seen[i] != expected) begin
          fail($sformatf("addr=%08h field=MEM expected=%02h seen=%02h", addr + offset + i, expected, seen[i]));
          return;
        end
      end
    end
  endtask

  task automatic dump_memory(int unsigned addr, int unsigned bytes, string path);
    int fd = $fopen(path, "w");
    if (fd == 0) begin
      fail($sformatf("script: cannot write %s", path));
      return;
    end
    for (int unsigned offset = 0; offset < bytes; offset += 64) begin
      byte unsigned seen[];
      mz_axi_resp_e resps[];
      bit ok;
      int unsigned count = bytes - offset < 64 ? bytes - offset : 64;
      u_ap.read_burst(addr + offset, (count + 7) / 8 - 1, 3, AxiBurstIncr, seen, resps, ok);
      for (int unsigned i = 0; i + 3 < count; i += 4)
        $fdisplay(fd, "%08h %02h%02h%02h%02h", addr + offset + i, seen[i+3], seen[i+2], seen[i+1], seen[i]);
    end
    $fclose(fd);
  endtask

`include "mz_tb_memory.svh"
`include "mz_irq_sources.svh"
`include "mz_reset_events.svh"
`include "mz_perf_events.svh"

  // SCRIPT
  int unsigned boot_pc = 0;
  int unsigned latency_baseline = 0;
  longint unsigned max_cycles = 3_000_000;

  task automatic run_command();
    string command = words[0];
    longint unsigned value;
    case (command)
      "load": load_image(words[1]);
      "write": host_write(int'(number(words[1])), number(words[2]), int'(option("size", 4)),
                          resp_code(options.exists("resp") ? options["resp"] : "OKAY"));
      "read": begin
        host_read(int'(number(words[1])), int'(option("size", 4)),
                  resp_code(options.exists("resp") ? options["resp"] : "OKAY"), value);
        if (words.size() > 2 && words[2] != "-" &&
            (value & option("mask", '1)) != (number(words[2]) & option("mask", '1)))
          fail($sformatf("addr=%08h field=RDATA expected=%0h seen=%0h mask=%0h", number(words[1]),
                         number(words[2]), value, option("mask", '1)));
      end
      "burst": begin
        mz_axi_burst_e burst = burst_code(options.exists("type") ? options["type"] : "INCR");
        burst_check(int'(number(words[1])), int'(option("len", 0)), int'(option("size", 3)), burst,
                    options.exists("wresp"), resp_code(options.exists("wresp") ? options["wresp"] : "OKAY"),
                    resp_code(options.exists("rresp") ? options["rresp"] : "OKAY"), 1, option("full", 0) != 0);
      end
      "OVL_LOAD", "OVL_COMMIT", "REPART", "MPU_COMMIT", "DMA_ABORT", "CMD": mailbox(command);
      "run": begin
        boot_pc = int'(option("pc", boot_pc));
        u_lockstep.start(boot_pc);
        host_write(CregBase + 32'(RegBootPc), boot_pc, 4, AxiRespOkay);
        perf_run();
        host_write(CregBase + 32'(RegCoreCtrl), 1, 4, AxiRespOkay);
      end
      "wait_end": begin
        longint unsigned limit = cycle + option("cycles", 1_000_000);
        while (!u_lockstep.end_seen && cycle < limit && errors == 0) @(posedge clk);
        if (!u_lockstep.end_seen && errors == 0)
          fail($sformatf("field=END expected=trap 31 seen=none after %0d cycles, %0d bundles, last pc=%08h",
                         option("cycles", 1_000_000), u_lockstep.bundles, u_lockstep.last_pc));
        else if (errors == 0)
          $display("END bundles=%0d cycles=%0d", u_lockstep.bundles,
                   u_lockstep.end_cycle - u_lockstep.first_cycle + 1);
      end
      "wait": repeat (int'(number(words[1])) + $urandom_range(int'(option("random", 0)))) @(posedge clk);
      "wait_pc": begin
        longint unsigned seen = u_lockstep.trigger_hits;
        longint unsigned limit = cycle + option("cycles", 100_000);
        u_lockstep.trigger_pc = int'(number(words[1]));
        while (u_lockstep.trigger_hits == seen && cycle < limit && errors == 0) @(posedge clk);
        if (u_lockstep.trigger_hits == seen && errors == 0)
          fail($sformatf("field=RETIRE expected=pc %08h seen=none after %0d cycles", number(words[1]),
                         option("cycles", 100_000)));
      end
      "reset": begin
        case (words[1])
          "system": system_reset(int'(option("cycles", 8)));
          "debug": debug_reset(int'(option("cycles", 8)));
          "debug_busy": debug_reset_busy(int'(option("cycles", 8)), int'(option("addr", 32'h0011_0000)),
                                         32'(option("data", 32'h5a5a_a5a5)));
          "core": core_reset();
          default: fail($sformatf("script: bad reset %s", words[1]));
        endcase
      end
      "reset_at": reset_at(words[1], words[2]);
      "wait_event": begin
        bit found;
        if (!bus_event(words[1])) fail($sformatf("script: bad event %s", words[1]));
        else begin
          event_wait(words[1], 0, cycle + option("within", 100_000), found);
          if (!found && errors == 0) fail($sformatf("field=EVENT expected=%s seen=none", words[1]));
        end
      end
      "fill": begin
        int unsigned start = int'(number(words[1]));
        int unsigned bytes = int'(number(words[2]));
        for (int unsigned offset = 0; offset < bytes; offset += 128)
          burst_check(start + offset, bytes - offset >= 128 ? 15 : (bytes - offset) / 8 - 1, 3, AxiBurstIncr, 0,
                      AxiRespOkay, AxiRespOkay, 0, 1);
      end
      "bytes": begin
        int unsigned start = int'(number(words[1]));
        int unsigned span = int'(number(words[3]));
        for (int unsigned i = 0; i < number(words[2]); i++)
          host_write(start + 4 * $urandom_range(span / 4 - 1), $urandom_range(255), 1, AxiRespOkay);
      end
      "compare": compare_memory(int'(number(words[1])), int'(number(words[2])));
      "dump": dump_memory(int'(number(words[1])), int'(number(words[2])), words[3]);
      "measure": begin
        u_lockstep.measure_on = 1;
        u_lockstep.measure_start = int'(number(words[1]));
        u_lockstep.measure_end = int'(number(words[2]));
        u_lockstep.measure_skip = int'(option("skip", 0));
      end
      "watch": u_lockstep.watch_pc.push_back(int'(number(words[1])));
      "traffic": begin
        if (words[1] == "on") begin
          traffic_base = int'(option("base", traffic_base));
          traffic_bytes = int'(option("bytes", traffic_bytes));
          traffic_start();
        end else traffic_on = 0;
      end
      "gap": u_ap.gap_percent = int'(number(words[1]));
      "ready": u_ap.ready_percent = int'(number(words[1]));
      "latency": begin
        if (words[1] == "clear") u_ap.clear_latency();
        else if (words[1] == "baseline") begin
          latency_baseline = u_ap.read_latency_max;
          $display("LATENCY baseline min=%0d max=%0d", u_ap.read_latency_min, u_ap.read_latency_max);
          u_ap.clear_latency();
        end else if (u_ap.read_latency_max > latency_baseline + option("extra", 0))
          fail($sformatf("port=host field=READ_LATENCY expected<=%0d seen=%0d (min %0d)",
                         latency_baseline + option("extra", 0), u_ap.read_latency_max, u_ap.read_latency_min));
        else
          $display("LATENCY loaded min=%0d max=%0d", u_ap.read_latency_min, u_ap.read_latency_max);
      end
      "ap_irq": begin
        if (ap_irq !== 1'(number(words[1])))
          fail($sformatf("field=ap_irq_o expected=%0d seen=%0d", number(words[1]), ap_irq));
      end
      "apb": begin
        longint unsigned records = u_lockstep.bundles;
        debugger_access(words[1] == "write", 12'(number(words[2])),
                        words.size() > 3 ? words[3] : options.exists("expect") ? options["expect"] : "-",
                        options.exists("err") ? int'(option("err", 0)) : -1, 32'(option("mask", 32'hffff_ffff)),
                        options.exists("reset_into") ? int'(option("reset_into", 0)) : -1,
                        int'(option("reset_cycles", 8)));
        if (options.exists("reset_into")) debug_forget();
        else if (options.exists("reset_after"))
          debug_reset_after(int'(option("reset_after", 0)), int'(option("reset_cycles", 8)), records);
      end
      "model_poke": mzm_write8(int'(number(words[1])), 8'(number(words[2])));
      "model_irq_lines": mzm_set_irq_lines(32'(number(words[1])));
      "model_edge_mask": u_lockstep.edge_hidden = 16'(number(words[1]));
      "irq": set_irq(32'(number(words[1])));
      "irq_raise": begin
        int unsigned line = int'(number(words[1])) - 32;
        int unsigned delay = int'(option("delay", 0));
        if (!options.exists("hold")) irq_drop_at_entry[line] = 1'b1;
        fork
          begin
            logic [31:0] lines;
            repeat (delay) @(posedge clk);
            if (delay != 0) #1;
            lines = irq;
            lines[line] = 1'b1;
            set_irq(lines);
          end
        join_none
      end
      "irq_drop": begin
        logic [31:0] lines = irq;
        lines[int'(number(words[1]))-32] = 1'b0;
        set_irq(lines);
      end
      "irq_mark": begin
        irq_marked = u_lockstep.irq_entries;
        irq_mark_set = 1;
      end
      "wait_idle": begin
        longint unsigned limit = cycle + option("cycles", 10_000);
        while (mzm_irq_depth() != 0 && cycle < limit && errors == 0) @(posedge clk);
        if (mzm_irq_depth() != 0) fail("field=ILEVEL expected=no handler running seen=handlers running");
      end
      "wait_irq": begin
        longint unsigned target = (irq_mark_set ? irq_marked : u_lockstep.irq_entries) + option("count", 1);
        longint unsigned limit = cycle + option("cycles", 10_000);
        while (u_lockstep.irq_entries < target && cycle < limit && errors == 0) @(posedge clk);
        if (u_lockstep.irq_entries < target && errors == 0)
          fail($sformatf("field=IRQ expected=%0d entries seen=%0d after %0d cycles", target,
                         u_lockstep.irq_entries, option("cycles", 10_000)));
        irq_mark_set = 0;
      end
      "latency_case": latency_case = words[1];
      // Arguments are taken before the fork, because the next script line replaces words and options
      "irq_sweep": begin
        int unsigned pc = int'(number(words[1]));
        int unsigned source = int'(option("source", 32));
        int unsigned delays = int'(option("delays", 12));
        int unsigned count = int'(option("count", 64));
        fork
          irq_sweep(pc, source, delays, count);
        join_none
      end
      "expect_edges": edge_count_check(int'(option("source", 16)), option("count", 0));
      "perf_section": begin
        perf_section_first = int'(number(words[1]));
        perf_section_last = int'(number(words[2]));
      end
      "expect_perf": perf_check();
      "perf_poke": begin
        if (words[2][0] == "-") perf_offset[int'(number(words[1]))] -= longint'(number(words[2].substr(1, words[2].len() - 1)));
        else perf_offset[int'(number(words[1]))] += longint'(number(words[2]));
      end
      "expect_irq": begin
        if (u_lockstep.irq_entries != option("count", 0))
          fail($sformatf("field=IRQ_ENTRIES expected=%0d seen=%0d", option("count", 0), u_lockstep.irq_entries));
      end
      "wait_ap_irq": begin
        longint unsigned limit = cycle + option("cycles", 10_000);
        while (!ap_irq && cycle < limit) @(posedge clk);
        if (!ap_irq) fail($sformatf("field=ap_irq_o expected=1 seen=0 after %0d cycles", option("cycles", 10_000)));
      end
      "irq_storm": begin
        int unsigned count = int'(option("count", 50));
        int unsigned gap = int'(option("gap", 200));
        logic [15:0] doorbells = 16'(option("doorbells", 0));
        logic [31:0] lines = 32'(option("lines", 0));
        fork
          irq_storm(count, gap, doorbells, lines);
        join_none
      end
      "dram_fill", "dram_write", "dram_compare", "axi", "axi_error", "wait_read", "wait_pc",
          "wait_cmd", "expect_copy", "dram_dump", "dcache_reads", "line_reads", "read_errors",
          "sync_word", "order_poke", "predict_flip":
        memory_command(command);
      "expect_model_cr": begin
        if (mzm_get_cr(int'(number(words[1]))) != 32'(number(words[2])))
          fail($sformatf("model CR%0d expected=%0h seen=%0h", number(words[1]), number(words[2]),
                         mzm_get_cr(int'(number(words[1])))));
      end
      default: fail($sformatf("script: unknown command %s", command));
    endcase
  endtask

  task automatic run_script(string path);
    int fd = $fopen(path, "r");
    int line_number = 0;
    if (fd == 0) begin
      fail($sformatf("script: cannot open %s", path));
      return;
    end
    while (!$feof(fd) && errors == 0) begin
      string line;
      if ($fgets(line, fd) == 0) break;
      line_number++;
      split(line);
      if (words.size() == 0) continue;
      script_line = $sformatf("%s:%0d", path, line_number);
      run_command();
    end
    $fclose(fd);
  endtask

  // Design assertions start when the power-on reset is first asserted, because before
  // that every flop holds a random value. The synchronizers assert at once.
  initial begin
    $assertoff;
    @(negedge rst_n);
    $asserton;
  end

  // REFUSED LINES
  // Each line of the file is the first and the last byte of a run of whole DRAM lines.
  task automatic read_refused(string path);
    int fd = $fopen(path, "r");
    int unsigned first;
    int unsigned last;
    if (fd == 0) begin
      fail($sformatf("script: cannot open %s", path));
      return;
    end
    while (!$feof(fd)) begin
      string line;
      if ($fgets(line, fd) == 0) break;
      if ($sscanf(line, "%h %h", first, last) != 2) continue;
      if (first < DramBase || first[5:0] != 0 || last[5:0] != 6'h3f || last < first) begin
        fail($sformatf("script: refused range %08h to %08h is not whole DRAM lines", first, last));
        break;
      end
      for (longint unsigned addr = first; addr <= last; addr += 64) refused_lines[int'(addr)] = 1;
    end
    $fclose(fd);
    $display("REFUSED lines=%0d", refused_lines.num());
  endtask

  // MAIN
  initial begin
    string script;
    string refused_path;
    if (!$value$plusargs("script=%s", script)) script = "test.mbx";
    void'($value$plusargs("test=%s", test_name));
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("max_cycles=%d", max_cycles));
    void'($value$plusargs("ap_gap=%d", u_ap.gap_percent));
    void'($value$plusargs("ap_ready=%d", u_ap.ready_percent));
    void'($value$plusargs("stall_limit=%d", u_lockstep.stall_limit));
    if ($value$plusargs("refused=%s", refused_path)) read_refused(refused_path);

    cover_register();
    u_dma_mem.expect_idle = 0;

    // Power-on reset falls before the first edge, so every flop sees it asynchronously
    #0.2;
    rst_n = 1'b0;
    dbg_rst_n = 1'b0;
    system_reset(8);
    repeat (2) @(posedge clk);
    run_script(script);
    traffic_on = 0;
    repeat (4) @(posedge clk);
    void'(dram_compare(0, "end of test"));
    mz_dma_model_pkg::final_check();
    mz_sys_predict_pkg::final_check();

    if (u_lockstep.measure_on && u_lockstep.measure_last != 0)
      $display("MEASURE cycles=%0d bundles=%0d", u_lockstep.measure_last - u_lockstep.measure_first + 1,
               u_lockstep.measure_bundles_at_last);
    else if (u_lockstep.measure_on) fail("field=MEASURE expected=kernel window seen=none");
    finish();
  end

  // CYCLE WATCHDOG
  always @(posedge clk) begin
    if (cycle > max_cycles) begin
      fail($sformatf("field=WATCHDOG expected=script done seen=running at %0d cycles (%s)", max_cycles,
                     script_line));
      finish();
    end
  end

  bit reported = 0;

  function automatic void finish();
    reported = 1;
    if (errors == 0) $display("RESULT PASS test=%s seed=%0d cycles=%0d", test_name, seed, cycle);
    else $display("RESULT FAIL test=%s seed=%0d errors=%0d", test_name, seed, errors);
    $finish;
  endfunction

  final begin
    foreach (cover_count[name]) $display("COVER %s %0d", name, cover_count[name]);
    if (!reported) $display("RESULT FAIL test=%s seed=%0d errors=%0d", test_name, seed, errors);
  end

endmodule
