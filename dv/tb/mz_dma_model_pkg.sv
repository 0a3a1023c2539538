// Transaction-level model of the DMA channels, which predicts every burst and every landed row.
package mz_dma_model_pkg;

  import mz_pkg::*;
  import mz_tb_pkg::*;
  import mz_dram_pkg::*;

  typedef logic [127:0] row_t;

  localparam int unsigned Channels = 8;
  localparam int unsigned MaxBeats = 8;
  localparam int unsigned EdgeGrace = 16;   // cycles from a channel edge to its cause in the model
  localparam int unsigned AbortGrace = 4;   // cycles from a descriptor end to an abort that may still beat it

  // TCM SIDE OF THE ADDRESS MAP
  // Kept by the testbench as the AP sees region states and the way split.
  mz_region_state_e region_state[NumRegions];
  int unsigned converted_ways = 0;

  function automatic bit tcm_write_ok(int unsigned addr);
    if (is_dtcm(addr)) return 1;
    if (addr < ItcmBytes) return region_state[addr[16:15]] == RegionLoading;
    if (addr >= Region4Base && addr < Region4Base + 32'h2000 * converted_ways) return region_state[4] == RegionLoading;
    return 0;
  endfunction

  // DESCRIPTORS
  typedef struct {
    int unsigned address;             // in the DTCM, or '1 for an overlay start
    word_t source;
    word_t target;
    int unsigned row_bytes;
    int unsigned rows;
    longint source_stride;
    longint target_stride;
    word_t next;
    bit irq;
    bit last;
    bit wait_frame;
    bit read;                         // DRAM to TCM
    bit bad;                          // DESCRIPTOR error before any burst
    int dram_fail_row;                // first row whose DRAM side leaves DRAM, -1 for none
    int tcm_fail_row;                 // first row with a TCM byte the system port refuses, -1 for none
  } descriptor_t;

  typedef enum int {
    ChIdle,
    ChRun,
    ChWait,                           // WAIT set and FRAME still set
    ChStop                            // aborted or failed, and the rest may or may not land
  } channel_state_e;

  // A row the channel will write into a TCM, in transfer order
  typedef struct {
    int unsigned addr;
    row_t data;
    bit optional;
  } tcm_row_t;

  typedef struct {
    int unsigned channel;
    bit write;                        // TCM to DRAM
    int unsigned addr;
    int unsigned beats;
    int unsigned tcm[$];              // TCM row of each beat
    row_t data[$];                    // W data of each beat, from the model at AW
    int unsigned done;                // beats taken (R) or written (W)
    bit optional;
  } burst_t;

  // CHANNEL STATE
  channel_state_e state[Channels];
  descriptor_t current[Channels];
  bit frame[Channels];
  word_t desc_register[Channels];
  int unsigned next_row[Channels];
  int unsigned next_offset[Channels];
  int unsigned open_bursts[Channels];
  bit dropping[Channels];             // R data after a read error is dropped
  tcm_row_t tcm_rows[Channels][$];
  int unsigned edge_causes[Channels];  // descriptors with IRQ ended and errors, since the last edge
  longint unsigned edge_seen[Channels];  // cycle of an edge still waiting for its cause, 0 for none

  burst_t bursts[int unsigned];
  int unsigned burst_serial = 0;

  // STATUS AS A CORE LOAD SEES IT
  int unsigned ends[Channels];        // MzmDmaEnd* bits of the ends the run may have
  int unsigned landed[Channels];      // destination bytes of the current descriptor
  int unsigned bytes_limit[Channels]; // largest descriptor of the run
  int unsigned completed[Channels];
  bit overlay[Channels];              // OVL_LOAD run, which the sequencer starts some cycles later

  // LAST DESCRIPTOR END
  longint unsigned ended_at[Channels];  // 0 for none in this run
  word_t ended_desc[Channels];
  int unsigned ended_bytes[Channels];
  bit ended_irq[Channels];

  localparam int unsigned EndRead = MzmDmaEndError << 1;
  localparam int unsigned EndWrite = MzmDmaEndError << 2;
  localparam int unsigned EndTcm = MzmDmaEndError << 3;
  localparam int unsigned EndOutOfDram = MzmDmaEndError | EndRead | EndWrite;

  // The reference model keeps the status of each channel as this model last gave it.
  function automatic void publish(int unsigned n, int started = 0);
    int phase = state[n] == ChIdle ? MzmDmaIdle : state[n] == ChStop || overlay[n] ? MzmDmaEnding : MzmDmaRun;
    mzm_dma_state(int'(n), started, phase, ends[n], 32'(frame[n]), landed[n], bytes_limit[n], completed[n],
                  desc_register[n]);
  endfunction

  // A run that was predicted to fail may end with either error, and one already stopped adds the new one.
  function automatic void end_with(int unsigned n, int unsigned end_bits);
    if (state[n] == ChStop) ends[n] |= end_bits;
    else ends[n] = end_bits;
  endfunction

  // STATISTICS
  longint unsigned bursts_checked = 0;
  longint unsigned rows_checked = 0;
  longint unsigned beats_checked = 0;

  function automatic word_t model_word(int unsigned addr);
    return {mzm_read8(addr + 3), mzm_read8(addr + 2), mzm_read8(addr + 1), mzm_read8(addr)};
  endfunction

  function automatic row_t model_row(int unsigned addr);
    row_t row;
    for (int unsigned lane = 0; lane < 16; lane++) row[8*lane+:8] = mzm_read8(addr + lane);
    return row;
  endfunction

  function automatic string name(int unsigned n);
    return $sformatf("channel %0d descriptor %08h", n, current[n].address);
  endfunction

  // DESCRIPTOR CHECKS
  function automatic void check_rows(ref descriptor_t d);
    longint dram_base = longint'(d.read ? d.source : d.target);
    longint tcm_base = longint'(d.read ? d.target : d.source);
    longint dram_stride = d.read ? d.source_stride : d.target_stride;
    longint tcm_stride = d.read ? d.target_stride : d.source_stride;
    d.dram_fail_row = -1;
    d.tcm_fail_row = -1;
    for (int row = 0; row < int'(d.rows) && d.row_bytes != 0; row++) begin
      longint dram = dram_base + row * dram_stride;
      longint tcm = tcm_base + row * tcm_stride;
      if (d.dram_fail_row < 0 && (dram < longint'(DramBase) || dram + d.row_bytes > 64'h1_0000_0000))
        d.dram_fail_row = row;
      if (d.tcm_fail_row < 0) begin
        if (tcm < 0 || tcm + d.row_bytes > 64'h1_0000_0000) d.tcm_fail_row = row;
        else
          for (longint offset = 0; offset < d.row_bytes; offset += 16)
            if (d.read ? !tcm_write_ok(32'(tcm + offset)) : !is_dtcm(32'(tcm + offset))) d.tcm_fail_row = row;
      end
    end
  endfunction

  function automatic descriptor_t read_descriptor(int unsigned address);
    descriptor_t d;
    word_t size = model_word(address + 8);
    word_t stride = model_word(address + 12);
    word_t control = model_word(address + 20);
    d.address = address;
    d.source = model_word(address);
    d.target = model_word(address + 4);
    d.row_bytes = size[15:0];
    d.rows = size[31:16];
    d.source_stride = longint'(signed'(stride[15:0]));
    d.target_stride = longint'(signed'(stride[31:16]));
    d.next = model_word(address + 16);
    d.irq = control[0];
    d.last = control[1];
    d.wait_frame = control[2];
    d.read = d.source >= DramBase && (is_dtcm(d.target) || is_itcm(d.target));
    // NEXT is checked only without LAST, and it is all that an empty descriptor checks
    d.bad = !is_dtcm(address) || address[4:0] != 0 || !d.last && d.next[4:0] != 0;
    if (d.rows != 0 && d.row_bytes != 0)
      d.bad |= d.source[3:0] != 0 || d.target[3:0] != 0 || size[3:0] != 0 || stride[3:0] != 0 ||
          stride[19:16] != 0 || !(d.read || is_dtcm(d.source) && d.target >= DramBase);
    if (!d.bad) check_rows(d);
    return d;
  endfunction

  // CHAIN WALK
  function automatic void stop(int unsigned n, bit error);
    state[n] = ChStop;
    if (error) edge_causes[n]++;
    foreach (tcm_rows[n][i]) tcm_rows[n][i].optional = 1;
  endfunction

  // A descriptor that moves nothing completes at once, so the walk goes on in a loop.
  function automatic void load(int unsigned n, int unsigned address);
    for (int guard = 0; guard < 64; guard++) begin
      current[n] = read_descriptor(address);
      desc_register[n] = address;
      next_row[n] = 0;
      next_offset[n] = 0;
      dropping[n] = 0;
      landed[n] = 0;
      if (current[n].bad) begin
        state[n] = ChIdle;
        ends[n] = MzmDmaEndError;
        edge_causes[n]++;
        cover_hit("dma_model_bad_descriptor");
        return;
      end
      if (longint'(current[n].rows) * current[n].row_bytes > longint'(bytes_limit[n]))
        bytes_limit[n] = current[n].rows * current[n].row_bytes;
      state[n] = ChRun;
      // Every DRAM row is checked with the descriptor, so one outside DRAM stops it before its first burst
      if (current[n].dram_fail_row >= 0) begin
        state[n] = ChIdle;
        ends[n] = EndOutOfDram;
        edge_causes[n]++;
        return;
      end
      if (current[n].tcm_fail_row >= 0) begin
        ends[n] = EndTcm;
        stop(n, 1);
      end
      if (current[n].rows != 0 && current[n].row_bytes != 0) return;
      if (!finish_descriptor(n)) return;
      address = current[n].next;
    end
    fail($sformatf("field=DMA_CHAIN channel=%0d expected=a descriptor with bytes seen=64 empty ones from %08h", n,
                   address));
    state[n] = ChIdle;
  endfunction

  // Returns 1 where the walk goes on at NEXT at once.
  function automatic bit finish_descriptor(int unsigned n);
    completed[n]++;
    if (current[n].irq) begin
      frame[n] = 1;
      edge_causes[n]++;
    end
    cover_hit(current[n].read ? "dma_model_read_done" : "dma_model_write_done");
    if (current[n].last) begin
      state[n] = ChIdle;
      ends[n] = MzmDmaEndDone;
      return 0;
    end
    landed[n] = 0;
    if (current[n].wait_frame && frame[n]) begin
      state[n] = ChWait;
      cover_hit("dma_model_wait_frame");
      return 0;
    end
    return 1;
  endfunction

  function automatic void check_complete(int unsigned n);
    if (state[n] != ChRun || next_row[n] < current[n].rows || open_bursts[n] != 0 || tcm_rows[n].size() != 0) return;
    ended_at[n] = cycle;
    ended_desc[n] = desc_register[n];
    ended_bytes[n] = landed[n];
    ended_irq[n] = current[n].irq;
    if (finish_descriptor(n)) load(n, current[n].next);
  endfunction

  // Next burst of the transfer, at most 8 beats and never past the row end or a 4 KB boundary of DRAM.
  function automatic bit next_burst(int unsigned n, output burst_t b);
    descriptor_t d = current[n];
    longint dram;
    longint tcm;
    int unsigned room;
    if (!(state[n] inside {ChRun, ChStop}) || next_row[n] >= d.rows) return 0;
    if (d.dram_fail_row >= 0 && next_row[n] >= d.dram_fail_row) return 0;
    dram = longint'(d.read ? d.source : d.target) + next_row[n] * (d.read ? d.source_stride : d.target_stride);
    tcm = longint'(d.read ? d.target : d.source) + next_row[n] * (d.read ? d.target_stride : d.source_stride);
    b.channel = n;
    b.write = !d.read;
    b.addr = 32'(dram + next_offset[n]);
    room = (32'h1000 - (b.addr & 32'hfff)) / 16;
    b.beats = (d.row_bytes - next_offset[n]) / 16;
    if (b.beats > MaxBeats) b.beats = MaxBeats;
    if (b.beats > room) b.beats = room;
    for (int unsigned beat = 0; beat < b.beats; beat++) b.tcm.push_back(32'(tcm + next_offset[n] + 16 * beat));
    b.done = 0;
    b.optional = state[n] == ChStop;
    next_offset[n] += 16 * b.beats;
    if (next_offset[n] >= d.row_bytes) begin
      next_offset[n] = 0;
      next_row[n]++;
    end
    return 1;
  endfunction

  // CORE WRITES OF THE CHANNEL REGISTERS
  function automatic void start(int unsigned n, int unsigned address);
    if (state[n] inside {ChRun, ChWait}) return;
    tcm_rows[n].delete();
    open_bursts[n] = 0;
    ends[n] = 0;
    completed[n] = 0;
    bytes_limit[n] = 0;
    overlay[n] = 0;
    ended_at[n] = 0;
    cover_hit("dma_model_start");
    load(n, address);
    publish(n, MzmDmaCoreStart);
  endfunction

  // DTCM bank pairs (offset[5:4]) of the rows a channel still has to land from open reads
  function automatic logic [3:0] banks_due(int unsigned n);
    logic [3:0] banks = '0;
    int unsigned addr;
    foreach (bursts[h])
      if (bursts[h].channel == n && !bursts[h].write)
        for (int unsigned beat = bursts[h].done; beat < bursts[h].tcm.size(); beat++) begin
          addr = bursts[h].tcm[beat];
          if (is_dtcm(addr)) banks[addr[5:4]] = 1'b1;
        end
    foreach (tcm_rows[n][i]) begin
      addr = tcm_rows[n][i].addr;
      if (is_dtcm(addr)) banks[addr[5:4]] = 1'b1;
    end
    return banks;
  endfunction

  // An abort of a read into the DTCM while another channel still lands rows on one of its banks
  function automatic void abort_cover(int unsigned n);
    logic [3:0] mine = banks_due(n);
    int unsigned next = 32'(longint'(current[n].target) + next_row[n] * current[n].target_stride + next_offset[n]);
    if (next_row[n] < current[n].rows && is_dtcm(next)) mine[next[5:4]] = 1'b1;
    for (int unsigned m = 0; m < Channels; m++)
      if (m != n && (banks_due(m) & mine) != 0) begin
        cover_hit("dma_abort_beside_bank_burst");
        return;
      end
  endfunction

  function automatic void abort(int unsigned n);
    if (state[n] inside {ChRun, ChWait}) cover_hit("dma_model_abort");
    if (state[n] inside {ChRun, ChWait}) ends[n] = MzmDmaEndAborted;
    if (state[n] == ChRun && current[n].read) abort_cover(n);
    if (state[n] == ChWait) state[n] = ChIdle;
    else if (state[n] == ChRun) stop(n, 0);

    // The model ends a descriptor at the trace of its last row and takes the abort at its retire
    // record. The channel ends it only when the last system-port response is back, and an abort
    // that reaches it before then wins, so the run may end one short with BYTES full.
    if (ended_at[n] != 0 && cycle <= ended_at[n] + AbortGrace) begin
      mzm_dma_short(int'(n), ended_bytes[n], ended_desc[n], int'(ended_irq[n]));
      cover_hit("dma_model_abort_at_end");
    end
    publish(n);
  endfunction

  // Called with each store of a retired bundle into the channel block.
  function automatic void register_store(int unsigned offset, word_t data);
    int unsigned n = offset[7:5];
    if (offset >= 32'h100) return;
    case (5'(offset[4:0]))
      DmaRegCtrl: begin
        if (data[1]) abort(n);
        else if (data[0]) start(n, desc_register[n]);
      end
      DmaRegDesc: if (!(state[n] inside {ChRun, ChWait})) desc_register[n] = data;
      DmaRegStatus: begin
        if (data[4]) begin
          frame[n] = 0;
          if (state[n] == ChWait) load(n, current[n].next);
        end
      end
      default: ;
    endcase
    publish(n);
  endfunction

  // OVL_LOAD runs one row of len bytes with LAST set and IRQ clear, and DESC keeps its value.
  function automatic void overlay_start(int unsigned n, word_t source, word_t target, word_t bytes);
    descriptor_t d;
    if (state[n] inside {ChRun, ChWait}) return;
    tcm_rows[n].delete();
    open_bursts[n] = 0;
    ends[n] = MzmDmaEndDone;
    landed[n] = 0;
    completed[n] = bytes == 0;
    bytes_limit[n] = bytes;
    overlay[n] = 1;
    ended_at[n] = 0;
    d.address = '1;
    d.source = source;
    d.target = target;
    d.row_bytes = bytes;
    d.rows = bytes != 0;
    d.source_stride = 0;
    d.target_stride = 0;
    d.next = 0;
    d.irq = 0;
    d.last = 1;
    d.wait_frame = 0;
    d.read = 1;
    d.bad = 0;
    check_rows(d);
    current[n] = d;
    next_row[n] = 0;
    next_offset[n] = 0;
    dropping[n] = 0;
    state[n] = ChRun;
    cover_hit("dma_model_overlay");
    if (d.dram_fail_row >= 0 || d.tcm_fail_row >= 0) begin
      ends[n] = (d.dram_fail_row >= 0 ? EndOutOfDram : 0) | (d.tcm_fail_row >= 0 ? EndTcm : 0);
      stop(n, 1);
    end
    if (bytes == 0) state[n] = ChIdle;
    publish(n, MzmDmaOverlay);
  endfunction

  // DMA MASTER
  // Each address handshake must be the channel's next burst. The returned handle
  // follows the burst through its data and response.
  function automatic int unsigned burst_seen(bit write, mz_axi128_ax_t ax);
    burst_t b;
    int unsigned n = 32'(ax.id[2:0]);
    int unsigned handle = ++burst_serial;
    bursts_checked++;
    if (!next_burst(n, b) || b.write != write) begin
      fail($sformatf("port=dma field=%s id=%0d expected=no burst (%s, %s) seen=addr %08h len %0d", write ? "AW" : "AR",
                     n, state[n].name(), name(n), ax.addr, ax.len));
      b.channel = n;
      b.write = write;
      b.addr = ax.addr;
      b.beats = 32'(ax.len) + 1;
      b.optional = 1;
      bursts[handle] = b;
      return handle;
    end
    if (b.addr != ax.addr || b.beats != 32'(ax.len) + 1)
      fail($sformatf("port=dma field=%s id=%0d expected=addr %08h len %0d seen=addr %08h len %0d (%s row %0d)",
                     write ? "AW" : "AR", n, b.addr, b.beats - 1, ax.addr, ax.len, name(n),
                     next_offset[n] == 0 ? next_row[n] - 1 : next_row[n]));
    if (write) foreach (b.tcm[beat]) b.data.push_back(model_row(b.tcm[beat]));
    open_bursts[n]++;
    bursts[handle] = b;
    return handle;
  endfunction

  // An R beat adds the row it carries to the channel's TCM rows, unless an error stopped the channel.
  function automatic void read_beat(int unsigned handle, row_t data, mz_axi_resp_e resp, bit last);
    int unsigned n;
    int unsigned addr;
    if (!bursts.exists(handle)) return;
    n = bursts[handle].channel;
    addr = bursts[handle].tcm.size() > bursts[handle].done ? bursts[handle].tcm[bursts[handle].done] : 0;
    bursts[handle].done++;
    if (resp != AxiRespOkay && !dropping[n]) begin
      dropping[n] = 1;
      end_with(n, EndRead);
      if (state[n] != ChStop) stop(n, 1);
      else edge_causes[n]++;
      cover_hit("dma_model_read_error");
    end
    if (!dropping[n] && bursts[handle].tcm.size() != 0) begin
      if (!tcm_write_ok(addr)) begin
        end_with(n, EndTcm);
        if (state[n] != ChStop) stop(n, 1);
        cover_hit("dma_model_tcm_error");
      end else
        tcm_rows[n].push_back('{addr: addr, data: data, optional: state[n] == ChStop});
    end
    if (last) begin
      if (open_bursts[n] != 0) open_bursts[n]--;
      bursts.delete(handle);
      check_complete(n);
    end
    publish(n);
  endfunction

  // A W beat must carry the source row as the model held it at AW. The model takes the
  // predicted bytes, the DRAM image the bytes the master sent.
  function automatic void write_beat(int unsigned handle, int unsigned beat, row_t data, bit error);
    int unsigned addr;
    if (!bursts.exists(handle)) return;
    addr = bursts[handle].addr + 16 * beat;
    if (beat < bursts[handle].data.size()) begin
      beats_checked++;
      if (data != bursts[handle].data[beat])
        fail($sformatf("port=dma addr=%08h field=WDATA id=%0d expected=%032h seen=%032h (from %08h)", addr,
                       bursts[handle].channel, bursts[handle].data[beat], data, bursts[handle].tcm[beat]));
      if (!error)
        for (int unsigned lane = 0; lane < 16; lane++)
          note_dma_write(addr + lane, data[8*lane+:8], bursts[handle].data[beat][8*lane+:8]);
    end
  endfunction

  function automatic void write_done(int unsigned handle, mz_axi_resp_e resp);
    int unsigned n;
    if (!bursts.exists(handle)) return;
    n = bursts[handle].channel;
    if (resp == AxiRespOkay) landed[n] += 16 * bursts[handle].beats;
    bursts.delete(handle);
    if (open_bursts[n] != 0) open_bursts[n]--;
    if (resp != AxiRespOkay) begin
      end_with(n, EndWrite);
      if (state[n] != ChStop) stop(n, 1);
      else edge_causes[n]++;
      cover_hit("dma_model_write_error");
    end
    check_complete(n);
    publish(n);
  endfunction

  // SYSTEM-PORT ROWS
  // A TCM write of the DMA must be the oldest row of one channel.
  function automatic int row_match(int unsigned addr, row_t data, logic [15:0] be);
    for (int unsigned n = 0; n < Channels; n++) begin
      if (tcm_rows[n].size() == 0) continue;
      if (tcm_rows[n][0].addr == addr && tcm_rows[n][0].data == data && be == '1) return n;
    end
    return -1;
  endfunction

  function automatic void row_landed(int unsigned n);
    void'(tcm_rows[n].pop_front());
    rows_checked++;
    landed[n] += 16;
    check_complete(n);
    publish(n);
  endfunction

  // The oldest row of every channel, for a failure line
  function automatic string rows_due();
    string text = "";
    for (int unsigned n = 0; n < Channels; n++)
      if (tcm_rows[n].size() != 0)
        text = {text, $sformatf(" ch%0d %08h=%032h%s", n, tcm_rows[n][0].addr, tcm_rows[n][0].data,
                                tcm_rows[n][0].optional ? string'(" (optional)") : string'(""))};
    return text == "" ? " none" : text;
  endfunction

  // EDGES
  // A channel edge needs a descriptor with IRQ that completed, or an error, in the model
  // within EdgeGrace cycles, so every row of that descriptor must have landed by then.
  function automatic void edge_rise(int unsigned n);
    if (edge_seen[n] == 0) edge_seen[n] = cycle;
  endfunction

  function automatic void tick();
    for (int unsigned n = 0; n < Channels; n++) begin
      if (edge_seen[n] == 0) continue;
      if (edge_causes[n] != 0) begin
        edge_causes[n] = 0;
        edge_seen[n] = 0;
      end else if (cycle > edge_seen[n] + EdgeGrace) begin
        fail($sformatf("field=DMA_DONE channel=%0d expected=descriptor with IRQ ended in the model seen=edge at cycle %0d (%s, %s, %0d bursts open, rows due:%s)",
                       n, edge_seen[n], state[n].name(), name(n), open_bursts[n], rows_due()));
        edge_seen[n] = 0;
      end
    end
  endfunction

  // END OF TEST
  // Every row the model expects and every burst of a running channel must have come.
  function automatic void final_check();
    for (int unsigned n = 0; n < Channels; n++) begin
      foreach (tcm_rows[n][i]) begin
        if (!tcm_rows[n][i].optional) begin
          fail($sformatf("field=DMA_ROW channel=%0d addr=%08h expected=%032h seen=no write (%0d rows due)", n,
                         tcm_rows[n][i].addr, tcm_rows[n][i].data, tcm_rows[n].size()));
          break;
        end
      end
      if (state[n] == ChRun)
        fail($sformatf("field=DMA_END channel=%0d expected=transfer finished seen=running (%s, row %0d of %0d, %0d bursts open)",
                       n, name(n), next_row[n], current[n].rows, open_bursts[n]));
    end
    $display("DMA_MODEL bursts=%0d beats=%0d rows=%0d", bursts_checked, beats_checked, rows_checked);
  endfunction

  // The system reset ends every transfer.
  function automatic void reset();
    for (int unsigned n = 0; n < Channels; n++) begin
      state[n] = ChIdle;
      frame[n] = 0;
      desc_register[n] = 0;
      open_bursts[n] = 0;
      dropping[n] = 0;
      tcm_rows[n].delete();
      edge_causes[n] = 0;
      edge_seen[n] = 0;
      current[n] = '{default: 0};
      ends[n] = 0;
      landed[n] = 0;
      bytes_limit[n] = 0;
      completed[n] = 0;
      overlay[n] = 0;
      ended_at[n] = 0;
      publish(n);
    end
    bursts.delete();
    for (int r = 0; r < NumRegions; r++) region_state[r] = RegionLoading;
    converted_ways = 0;
  endfunction

endpackage
