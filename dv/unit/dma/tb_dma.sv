// Unit testbench of mz_dma against its own descriptor model.
module tb_dma
  import mz_pkg::*;
#(
    parameter int unsigned Channels = DmaChannels,
    parameter int unsigned BufSlots = 4
);

  localparam mz_cfg_t Cfg = cfg_with_dma_channels(MzDefaultCfg, Channels);
  localparam int unsigned CheckChannel = Channels > 3 ? 3 : Channels - 1;
  localparam int unsigned ChainChannel = Channels > 5 ? 5 : Channels - 1;
  localparam int unsigned OverlayChannel = Channels - 1;
  localparam int unsigned AbortWindow = 1500 * Channels / DmaChannels;  // fewer channels end sooner
  localparam int unsigned DescBase = 32'h0011_e000;
  localparam int unsigned DramWindow = 32'h0010_0000;
  localparam int unsigned TcmWindow = 32'h3000;
  localparam int unsigned SealedBase = 32'h0001_8000;  // region 3 answers writes with SLVERR

  // CLOCK AND DUT
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  longint unsigned cycle = 0;
  int unsigned errors = 0;
  int unsigned seed = 1;

  always #5 clk = ~clk;
  always @(posedge clk) cycle <= cycle + 1;

  mz_creg_req_t   creg_req;
  mz_creg_rsp_t   creg_rsp;
  mz_sys_req_t    sys_req;
  mz_sys_rsp_t    sys_rsp;
  mz_axi128_req_t axi_req;
  mz_axi128_rsp_t axi_rsp;
  mz_dma_cmd_t    cmd;
  mz_dma_state_t  state;
  word_t [Channels-1:0] view_status;
  word_t [Channels-1:0] view_bytes;
  logic [Channels-1:0] irq;

  mz_dma #(
      .Cfg     (Cfg),
      .BufSlots(BufSlots)
  ) u_dut (
      .clk_i     (clk),
      .rst_ni    (rst_n),
      .creg_req_i(creg_req),
      .creg_rsp_o(creg_rsp),
      .sys_req_o (sys_req),
      .sys_rsp_i (sys_rsp),
      .axi_req_o (axi_req),
      .axi_rsp_i (axi_rsp),
      .cmd_i     (cmd),
      .state_o   (state),
      .status_o  (view_status),
      .bytes_o   (view_bytes),
      .irq_o     (irq)
  );

  function automatic void fail(string text);
    $display("ERROR cycle=%0d %s", cycle, text);
    errors++;
    if (errors > 20) $fatal(1, "tb_dma: too many errors");
  endfunction

  // MEMORIES
  // Bytes never written read as a hash of their address, so a stale or
  // misplaced row shows.
  byte unsigned tcm   [int unsigned];
  byte unsigned dram  [int unsigned];
  bit           poison[int unsigned];  // DRAM rows that answer SLVERR

  function automatic byte unsigned hash(int unsigned addr);
    return 8'(addr ^ (addr >> 8) ^ (addr >> 16) ^ (addr >> 24) ^ 8'h3c);
  endfunction

  function automatic byte unsigned tcm_get(int unsigned addr);
    return tcm.exists(addr) ? tcm[addr] : hash(addr);
  endfunction

  function automatic byte unsigned dram_get(int unsigned addr);
    return dram.exists(addr) ? dram[addr] : hash(addr ^ 32'h5555_0000);
  endfunction

  function automatic mz_axi_resp_e tcm_resp(int unsigned addr, bit write);
    if (addr >= DtcmBase && addr < DtcmBase + DtcmBytes) return AxiRespOkay;
    if (addr < SealedBase) return AxiRespOkay;
    if (addr < ItcmBytes) return write ? AxiRespSlverr : AxiRespOkay;
    return AxiRespDecerr;
  endfunction

  // SYSTEM-PORT RESPONDER
  int unsigned grant_percent = 60;
  bit grant_allow = 0;
  logic rsp_valid_q = 0;
  block_t rsp_data_q = '0;
  mz_axi_resp_e rsp_resp_q = AxiRespOkay;
  int unsigned sys_writes = 0;
  int unsigned sys_reads = 0;
  int unsigned sys_waits = 0;
  longint unsigned abort_cycle[Channels];
  int unsigned writes_after_abort[Channels];
  bit abort_noted[Channels];
  int unsigned window_writes[Channels];  // system-port rows into each channel window
  int unsigned window_reads[Channels];

  // Channel whose TCM window holds an address, or -1
  function automatic int window_channel(int unsigned addr);
    if (addr >= DtcmBase && addr < DtcmBase + Channels * TcmWindow)
      return (addr - DtcmBase) / TcmWindow;
    if (addr < Channels * TcmWindow) return addr / TcmWindow;
    return -1;
  endfunction

  always @(negedge clk) grant_allow = $urandom_range(99) < grant_percent;

  always_comb begin
    sys_rsp = '0;
    sys_rsp.gnt = sys_req.valid && grant_allow && rst_n;
    sys_rsp.rvalid = rsp_valid_q;
    sys_rsp.rdata = rsp_data_q;
    sys_rsp.resp = rsp_resp_q;
  end

  always @(posedge clk) begin
    rsp_valid_q <= 1'b0;
    if (rst_n && sys_req.valid && !sys_rsp.gnt) sys_waits++;
    if (rst_n && sys_rsp.gnt) begin
      automatic mz_axi_resp_e resp = tcm_resp(sys_req.addr, sys_req.we);
      automatic block_t data = '0;
      if (sys_req.src != SysSrcDma) fail("sys port: source is not SysSrcDma");
      if (sys_req.addr[3:0] != 0)
        fail($sformatf("sys port: address %08h not row aligned", sys_req.addr));
      if (sys_req.we) begin
        automatic int owner = window_channel(sys_req.addr);
        sys_writes++;
        if (owner >= 0) window_writes[owner]++;
        if (owner >= 0 && abort_noted[owner] && cycle > abort_cycle[owner])
          writes_after_abort[owner]++;
        if (sys_req.be != '1) fail("sys port: DMA write without full strobes");
        if (resp == AxiRespOkay)
          for (int i = 0; i < 16; i++) tcm[sys_req.addr+i] = sys_req.wdata[8*i+:8];
      end else begin
        sys_reads++;
        if (window_channel(sys_req.addr) >= 0) window_reads[window_channel(sys_req.addr)]++;
        for (int i = 0; i < 16; i++) data[8*i+:8] = tcm_get(sys_req.addr + i);
      end
      rsp_valid_q <= 1'b1;
      rsp_data_q  <= resp == AxiRespOkay ? data : '0;
      rsp_resp_q  <= resp;
    end
  end

  // AXI MEMORY
  typedef struct {
    mz_axi128_ax_t   ax;
    longint unsigned due;
  } burst_t;

  int unsigned ready_percent = 70;
  int unsigned latency_max = 30;
  burst_t ar_list[$];
  burst_t aw_list[$];
  burst_t b_list[$];
  int r_index = -1;
  int unsigned r_beat = 0;
  int b_index = -1;
  int unsigned w_beat = 0;
  bit w_error = 0;
  int unsigned outstanding = 0;
  int unsigned max_outstanding = 0;
  int unsigned w_gaps = 0;
  int unsigned r_errors = 0;
  int unsigned b_errors = 0;
  int unsigned bursts_read = 0;
  int unsigned bursts_written = 0;
  int unsigned channel_reads[DmaChannels];  // AR and AW handshakes of each channel
  int unsigned channel_writes[DmaChannels];
  bit aw_taken_last = 0;

  function automatic int pick(ref burst_t list[$]);
    int choices[$];
    for (int i = 0; i < list.size(); i++) begin
      bit older = 0;
      for (int j = 0; j < i; j++) if (list[j].ax.id == list[i].ax.id) older = 1;
      if (!older && list[i].due <= cycle) choices.push_back(i);
    end
    if (choices.size() == 0) return -1;
    return choices[$urandom_range(choices.size()-1)];
  endfunction

  function automatic void check_ax(mz_axi128_ax_t ax, string kind);
    if (ax.id >= Channels) fail($sformatf("%s: ID %0d is not a channel", kind, ax.id));
    if (ax.burst != AxiBurstIncr || ax.size != 3'd4 || ax.len > 7)
      fail($sformatf("%s: burst type %0d size %0d len %0d", kind, ax.burst, ax.size, ax.len));
    if ((ax.addr & 32'hfff) + 16 * (ax.len + 1) > 32'h1000)
      fail($sformatf("%s: burst at %08h len %0d crosses 4 KB", kind, ax.addr, ax.len));
    if (ax.addr < DramBase) fail($sformatf("%s: address %08h outside DRAM", kind, ax.addr));
    if (ax.cache != 4'b0011 || ax.prot != 0 || ax.lock) fail($sformatf("%s: attributes", kind));
  endfunction

  function automatic bit burst_poisoned(mz_axi128_ax_t ax);
    for (int unsigned beat = 0; beat <= ax.len; beat++)
    if (poison.exists(ax.addr + 16 * beat)) return 1;
    return 0;
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      axi_rsp <= '0;
      ar_list.delete();
      aw_list.delete();
      b_list.delete();
      r_index = -1;
      b_index = -1;
      r_beat = 0;
      w_beat = 0;
      outstanding = 0;
    end else begin
      // A burst whose AW was taken has all its data buffered, so W never pauses
      if (aw_list.size() != 0 && !axi_req.w_valid && !(w_beat == 0 && aw_taken_last)) w_gaps++;
      if (axi_req.w_valid && aw_list.size() == 0) fail("W: beat offered before its AW was taken");
      aw_taken_last = axi_req.aw_valid && axi_rsp.aw_ready;

      if (axi_req.ar_valid && axi_rsp.ar_ready) begin
        check_ax(axi_req.ar, "AR");
        ar_list.push_back('{ax: axi_req.ar, due: cycle + $urandom_range(latency_max)});
        outstanding++;
        bursts_read++;
        channel_reads[axi_req.ar.id % DmaChannels]++;
      end
      if (axi_req.aw_valid && axi_rsp.aw_ready) begin
        check_ax(axi_req.aw, "AW");
        aw_list.push_back('{ax: axi_req.aw, due: 0});
        outstanding++;
        bursts_written++;
        channel_writes[axi_req.aw.id % DmaChannels]++;
      end
      if (outstanding > max_outstanding) max_outstanding = outstanding;
      if (outstanding > BufSlots) fail($sformatf("AXI: %0d bursts outstanding", outstanding));

      // W beats are accepted only for an AW already taken
      if (axi_req.w_valid && axi_rsp.w_ready) begin
        automatic int unsigned addr = aw_list[0].ax.addr + 16 * w_beat;
        if (w_beat == 0) w_error = burst_poisoned(aw_list[0].ax);
        if (axi_req.w.strb != '1) fail("W: strobes not full");
        if (axi_req.w.last != (w_beat == aw_list[0].ax.len)) fail("W: WLAST out of place");
        if (!w_error) for (int i = 0; i < 16; i++) dram[addr+i] = axi_req.w.data[8*i+:8];
        if (w_beat == aw_list[0].ax.len) begin
          automatic burst_t done = aw_list.pop_front();
          done.due = cycle + $urandom_range(latency_max);
          done.ax.lock = w_error;
          b_list.push_back(done);
          w_beat = 0;
        end else w_beat++;
      end

      if (axi_rsp.b_valid && axi_req.b_ready) begin
        b_list.delete(b_index);
        b_index = -1;
        outstanding--;
      end
      if (axi_rsp.r_valid && axi_req.r_ready) begin
        if (r_beat == ar_list[r_index].ax.len) begin
          ar_list.delete(r_index);
          r_index = -1;
          r_beat  = 0;
          outstanding--;
        end else r_beat++;
      end

      axi_rsp.aw_ready <= $urandom_range(99) < ready_percent;
      axi_rsp.w_ready  <= aw_list.size() != 0 && $urandom_range(99) < ready_percent;
      axi_rsp.ar_ready <= $urandom_range(99) < ready_percent;

      if (b_index < 0) b_index = pick(b_list);
      axi_rsp.b_valid <= b_index >= 0;
      if (b_index >= 0) begin
        axi_rsp.b.id   <= b_list[b_index].ax.id;
        axi_rsp.b.resp <= b_list[b_index].ax.lock ? AxiRespSlverr : AxiRespOkay;
      end

      if (r_index < 0) r_index = pick(ar_list);
      if (r_index >= 0 && $urandom_range(99) < ready_percent) begin
        automatic int unsigned addr = ar_list[r_index].ax.addr + 16 * r_beat;
        block_t data;
        for (int i = 0; i < 16; i++) data[8*i+:8] = dram_get(addr + i);
        axi_rsp.r_valid <= 1'b1;
        axi_rsp.r.id <= ar_list[r_index].ax.id;
        axi_rsp.r.data <= data;
        axi_rsp.r.resp <= poison.exists(addr) ? AxiRespSlverr : AxiRespOkay;
        axi_rsp.r.last <= r_beat == ar_list[r_index].ax.len;
      end else axi_rsp.r_valid <= 1'b0;
    end
  end

  // Channels that are not built stay idle in the state struct
  always @(posedge clk) begin
    if (rst_n && ({state.busy, state.done, state.error, state.aborted} &
                  {4{~DmaChannels'((1 << Channels) - 1)}}) != '0)
      fail("state: a channel that is not built is not idle");
  end

  always @(posedge clk) begin
    if (rst_n && axi_rsp.r_valid && axi_req.r_ready && axi_rsp.r.resp != AxiRespOkay) r_errors++;
    if (rst_n && axi_rsp.b_valid && axi_req.b_ready && axi_rsp.b.resp != AxiRespOkay) b_errors++;
  end

  // REGISTER ACCESS
  task automatic reg_write(int unsigned channel, logic [4:0] offset, word_t value);
    @(negedge clk);
    creg_req = '0;
    creg_req.valid = 1'b1;
    creg_req.we = 1'b1;
    creg_req.offset = 16'(RegDmaBase) + 16'(32 * channel) + 16'(offset);
    creg_req.wdata = value;
    #1;
    if (creg_rsp.err) fail($sformatf("register write ch%0d +%02h answered err", channel, offset));
    @(negedge clk);
    creg_req = '0;
  endtask

  task automatic reg_read(int unsigned channel, logic [4:0] offset, output word_t value);
    @(negedge clk);
    creg_req = '0;
    creg_req.valid = 1'b1;
    creg_req.offset = 16'(RegDmaBase) + 16'(32 * channel) + 16'(offset);
    #1;
    value = creg_rsp.rdata;
    if (creg_rsp.err) fail($sformatf("register read ch%0d +%02h answered err", channel, offset));
    // The host sees the same STATUS and BYTES as the core
    if (offset == DmaRegStatus && view_status[channel] !== value)
      fail($sformatf("ch%0d host STATUS %08h, core STATUS %08h", channel, view_status[channel], value));
    if (offset == DmaRegBytes && view_bytes[channel] !== value)
      fail($sformatf("ch%0d host BYTES %08h, core BYTES %08h", channel, view_bytes[channel], value));
    @(negedge clk);
    creg_req = '0;
  endtask

  task automatic expect_reserved(int unsigned offset);
    @(negedge clk);
    creg_req = '0;
    creg_req.valid = 1'b1;
    creg_req.offset = 16'(RegDmaBase) + 16'(offset);
    #1;
    if (!creg_rsp.err) fail($sformatf("offset %04h should be reserved", offset));
    @(negedge clk);
    creg_req = '0;
  endtask

  // DESCRIPTOR MODEL
  typedef enum {
    FaultNone,
    FaultRead,
    FaultWrite,
    FaultTcm,
    FaultDescriptor
  } fault_e;

  typedef struct {
    int unsigned src;
    int unsigned dst;
    int unsigned row_bytes;
    int unsigned rows;
    int src_stride;
    int dst_stride;
    bit irq;
    bit wait_frame;
    fault_e fault;
  } desc_t;

  desc_t chain[Channels][$];
  byte unsigned old_image[Channels][int unsigned];
  bit aborted_by_tb[Channels];

  function automatic bit dram_addr(int unsigned addr);
    return addr >= DramBase;
  endfunction

  function automatic byte unsigned source_byte(int unsigned addr);
    return dram_addr(addr) ? dram_get(addr) : tcm_get(addr);
  endfunction

  function automatic byte unsigned dest_byte(int unsigned addr);
    return dram_addr(addr) ? dram_get(addr) : tcm_get(addr);
  endfunction

  function automatic void tcm_put_word(int unsigned addr, word_t value);
    for (int i = 0; i < 4; i++) tcm[addr+i] = 8'(value >> (8 * i));
  endfunction

  function automatic void write_desc(int unsigned addr, desc_t d, int unsigned next, bit last);
    tcm_put_word(addr + 0, d.src);
    tcm_put_word(addr + 4, d.dst);
    tcm_put_word(addr + 8, {16'(d.rows), 16'(d.row_bytes)});
    tcm_put_word(addr + 12, {16'(d.dst_stride), 16'(d.src_stride)});
    tcm_put_word(addr + 16, next);
    tcm_put_word(addr + 20, {29'd0, d.wait_frame, last, d.irq});
  endfunction

  // Destination row addresses of a descriptor in transfer order, 16 bytes each
  function automatic void dest_rows(desc_t d, ref int unsigned rows[$],
                                    ref int unsigned sources[$]);
    for (int unsigned r = 0; r < d.rows; r++)
    for (int unsigned b = 0; b < d.row_bytes; b += 16) begin
      rows.push_back(d.dst + r * d.dst_stride + b);
      sources.push_back(d.src + r * d.src_stride + b);
    end
  endfunction

  // Random chain of one channel, each descriptor with destination rows of its own
  function automatic void make_chain(int unsigned channel, int unsigned length,
                                     int unsigned fault_percent);
    int unsigned tcm_next = 0;
    int unsigned dram_next = 0;
    chain[channel].delete();
    for (int unsigned n = 0; n < length; n++) begin
      desc_t d;
      bit to_dram = $urandom_range(2) == 0;
      bit to_itcm = !to_dram && $urandom_range(1);
      int unsigned tcm_base = (to_dram || !to_itcm) ? DtcmBase + channel * TcmWindow : channel * TcmWindow;
      int unsigned dram_base = DramBase + channel * DramWindow;
      int unsigned dram_offset;
      d.rows = $urandom_range(1, 4);
      d.row_bytes = 16 * $urandom_range(1, 24);
      d.irq = $urandom_range(1);
      d.wait_frame = 0;
      d.fault = FaultNone;
      // DRAM rows often start close below a 4 KB boundary
      dram_offset = $urandom_range(3) == 0 ? 32'h1000 - 16 * $urandom_range(1, 12) :
          16 * $urandom_range(200);
      dram_next += 32'h2000;
      if (to_dram) begin
        d.src = tcm_base + tcm_next;
        d.src_stride = d.row_bytes + 16 * $urandom_range(2);
        d.dst_stride = d.row_bytes + 16 * $urandom_range(3);
        d.dst = dram_base + dram_next + dram_offset;
        tcm_next += d.rows * d.src_stride;
      end else begin
        d.dst = tcm_base + tcm_next;
        d.dst_stride = d.row_bytes + 16 * $urandom_range(2);
        d.src_stride = d.row_bytes + 16 * $urandom_range(3);
        d.src = dram_base + dram_next + dram_offset;
        // A negative source stride walks the rows downwards
        if ($urandom_range(4) == 0) begin
          d.src += (d.rows - 1) * d.src_stride;
          d.src_stride = -d.src_stride;
        end
        tcm_next += d.rows * d.dst_stride;
      end

      if ($urandom_range(99) < fault_percent) begin
        case ($urandom_range(
            3
        ))
          0: begin
            int unsigned rows[$];
            int unsigned sources[$];
            int unsigned pick_row;
            dest_rows(d, rows, sources);
            pick_row = $urandom_range(rows.size() - 1);
            if (to_dram) begin
              poison[rows[pick_row]] = 1;
              d.fault = FaultWrite;
            end else begin
              poison[sources[pick_row]] = 1;
              d.fault = FaultRead;
            end
          end
          1:
          if (!to_dram) begin
            d.dst   = SealedBase + 32'h800 * channel;
            d.fault = FaultTcm;
          end
          2: begin
            d.dst_stride += 8;
            d.fault = FaultDescriptor;
          end
          default: ;
        endcase
      end
      chain[channel].push_back(d);
    end
  endfunction

  function automatic void write_chain(int unsigned channel);
    for (int unsigned n = 0; n < chain[channel].size(); n++)
    write_desc(DescBase + 32'h100 * channel + 32 * n, chain[channel][n],
               DescBase + 32'h100 * channel + 32 * (n + 1), n + 1 == chain[channel].size());
  endfunction

  // Destination rows start as the inverse of their source, so no row can pass for both old and new
  function automatic void snapshot(int unsigned channel);
    old_image[channel].delete();
    foreach (chain[channel][n]) begin
      int unsigned rows[$];
      int unsigned sources[$];
      dest_rows(chain[channel][n], rows, sources);
      foreach (rows[i]) begin
        for (int b = 0; b < 16; b++) begin
          byte unsigned value = ~source_byte(sources[i] + b);
          if (dram_addr(rows[i])) dram[rows[i]+b] = value;
          else tcm[rows[i]+b] = value;
          old_image[channel][rows[i]+b] = value;
        end
      end
    end
  endfunction

  // Row states of one descriptor: 1 new, 0 old, -1 anything else
  function automatic void classify(int unsigned channel, desc_t d, ref int state_of[$]);
    int unsigned rows[$];
    int unsigned sources[$];
    dest_rows(d, rows, sources);
    state_of.delete();
    foreach (rows[i]) begin
      bit is_new = 1;
      bit is_old = 1;
      for (int b = 0; b < 16; b++) begin
        byte unsigned seen = dest_byte(rows[i] + b);
        if (seen != source_byte(sources[i] + b)) is_new = 0;
        if (seen != old_image[channel][rows[i]+b]) is_old = 0;
      end
      state_of.push_back(is_new ? 1 : (is_old ? 0 : -1));
    end
  endfunction

  // COUNTS
  int unsigned checked_done = 0;
  int unsigned checked_aborted = 0;
  int unsigned checked_error[5] = '{0, 0, 0, 0, 0};
  int unsigned rows_checked = 0;

  task automatic check_channel(int unsigned channel);
    word_t status;
    word_t bytes;
    word_t count;
    int state_of[$];
    reg_read(channel, DmaRegStatus, status);
    reg_read(channel, DmaRegBytes, bytes);
    reg_read(channel, DmaRegCount, count);
    if (status[0]) begin
      fail($sformatf("ch%0d still busy", channel));
      return;
    end
    if (int'(status[1]) + int'(status[2]) + int'(status[3]) != 1) begin
      fail($sformatf(
           "ch%0d status %08h has not exactly one of DONE, ERROR, ABORTED", channel, status));
      return;
    end
    if (irq[channel] != (status[4] || status[2]))
      fail($sformatf("ch%0d irq_o %0d with status %08h", channel, irq[channel], status));
    if (status[1] && count != chain[channel].size())
      fail($sformatf("ch%0d DONE with COUNT %0d of %0d", channel, count, chain[channel].size()));
    if (count > chain[channel].size()) begin
      fail($sformatf("ch%0d COUNT %0d past the chain", channel, count));
      return;
    end
    if (status[3] && !aborted_by_tb[channel])
      fail($sformatf("ch%0d ABORTED without an abort", channel));

    foreach (chain[channel][n]) begin
      int landed = 0;
      bit prefix = 1;
      classify(channel, chain[channel][n], state_of);
      rows_checked += state_of.size();
      foreach (state_of[i]) begin
        if (state_of[i] < 0) begin
          desc_t d = chain[channel][n];
          fail($sformatf(
               "ch%0d desc %0d row %0d holds neither old nor new data (%08h to %08h, %0d x %0d, strides %0d %0d, fault %s, status %08h count %0d)",
               channel,
               n,
               i,
               d.src,
               d.dst,
               d.rows,
               d.row_bytes,
               d.src_stride,
               d.dst_stride,
               d.fault.name(),
               status,
               count
               ));
        end
        if (state_of[i] == 1) begin
          landed++;
          if (i > 0 && state_of[i-1] != 1) prefix = 0;
        end
      end
      if (n < count && landed != state_of.size())
        fail($sformatf(
             "ch%0d desc %0d completed with %0d of %0d rows", channel, n, landed, state_of.size()));
      if (n > count && landed != 0)
        fail($sformatf("ch%0d desc %0d after the stop has %0d rows", channel, n, landed));
      if (n == count && !status[1]) begin
        if (bytes != 16 * landed)
          fail($sformatf("ch%0d desc %0d BYTES %0d but %0d rows landed", channel, n, bytes, landed
               ));
        // A write burst that fails after an abort leaves a hole
        if ((status[3] && chain[channel][n].fault == FaultNone || status[10:8] == DmaErrRead) && !prefix)
          fail($sformatf("ch%0d desc %0d landed rows are not a prefix", channel, n));
        if (status[2]) begin
          fault_e expected = chain[channel][n].fault;
          int unsigned code = status[10:8];
          if (!(expected == FaultRead && code == DmaErrRead || expected == FaultWrite && code == DmaErrWrite ||
                expected == FaultTcm && code == DmaErrTcm || expected == FaultDescriptor && code == DmaErrDescriptor))
            fail($sformatf("ch%0d desc %0d ERR %0d for fault %s", channel, n, code, expected.name()
                 ));
          checked_error[code]++;
        end
      end
      if (n < count && chain[channel][n].fault != FaultNone)
        fail($sformatf(
             "ch%0d desc %0d completed despite fault %s", channel, n, chain[channel][n].fault.name()
             ));
    end
    if (status[1]) begin
      desc_t last = chain[channel][$];
      if (bytes != last.rows * last.row_bytes)
        fail($sformatf("ch%0d BYTES %0d after DONE", channel, bytes));
      checked_done++;
    end
    // The row held on the port and one loaded with the abort may still land
    if (status[3] && writes_after_abort[channel] > 2)
      fail($sformatf("ch%0d wrote %0d rows after its abort", channel, writes_after_abort[channel]));
    if (status[3]) checked_aborted++;
    reg_write(channel, DmaRegStatus, 32'h1e);
  endtask

  task automatic wait_idle(int unsigned limit);
    longint unsigned deadline = cycle + limit;
    while (state.busy != 0 && cycle < deadline) @(posedge clk);
    if (state.busy != 0)
      fail($sformatf("channels %02h still busy after %0d cycles", state.busy, limit));
  endtask

  // PHASES
  task automatic random_round(int unsigned fault_percent, int unsigned abort_percent);
    int unsigned abort_at[Channels];
    for (int unsigned c = 0; c < Channels; c++) begin
      make_chain(c, $urandom_range(1, 4), fault_percent);
      write_chain(c);
      snapshot(c);
      aborted_by_tb[c] = 0;
      abort_noted[c] = 0;
      writes_after_abort[c] = 0;
      abort_at[c] = $urandom_range(99) < abort_percent ? $urandom_range(10, AbortWindow) : 0;
    end
    for (int unsigned c = 0; c < Channels; c++) begin
      reg_write(c, DmaRegDesc, DescBase + 32'h100 * c);
      reg_write(c, DmaRegCtrl, 32'h1);
    end
    fork
      begin
        longint unsigned start = cycle;
        while (state.busy != 0 && cycle < start + 200000) begin
          for (int unsigned c = 0; c < Channels; c++) begin
            if (abort_at[c] != 0 && cycle >= start + abort_at[c] && !aborted_by_tb[c]) begin
              aborted_by_tb[c] = 1;
              abort_cycle[c]   = cycle + 2;
              abort_noted[c]   = 1;
              if ($urandom_range(1)) reg_write(c, DmaRegCtrl, 32'h2);
              else begin
                @(negedge clk);
                cmd.abort_request = 1'b1;
                cmd.abort_channel = dma_channel_t'(c);
                @(negedge clk);
                cmd.abort_request = 1'b0;
              end
            end
          end
          @(posedge clk);
        end
      end
    join
    wait_idle(1000);
    for (int unsigned c = 0; c < Channels; c++) check_channel(c);
    poison.delete();
  endtask

  // Channel 0 runs a ping-pong pair while the kernel side here consumes frames
  task automatic ping_pong(int unsigned frames);
    localparam int unsigned BufA = DtcmBase + 32'h1_8000;
    localparam int unsigned BufB = DtcmBase + 32'h1_8800;
    localparam int unsigned FrameBytes = 1920;
    int unsigned source = DramBase + 32'h0700_0ff0;
    desc_t d[2];
    word_t status;
    for (int i = 0; i < 2; i++) begin
      d[i].src = source + i * FrameBytes;
      d[i].dst = i == 0 ? BufA : BufB;
      d[i].rows = 1;
      d[i].row_bytes = FrameBytes;
      d[i].src_stride = 0;
      d[i].dst_stride = 0;
      d[i].irq = 1;
      d[i].wait_frame = 1;
    end
    write_desc(DescBase + 32'h000, d[0], DescBase + 32'h020, 0);
    write_desc(DescBase + 32'h020, d[1], DescBase + 32'h000, 0);
    reg_write(0, DmaRegDesc, DescBase);
    reg_write(0, DmaRegCtrl, 32'h1);
    for (int unsigned frame = 0; frame < frames; frame++) begin
      int unsigned buffer = frame % 2 == 0 ? BufA : BufB;
      int unsigned frame_source = source + frame * FrameBytes;
      longint unsigned deadline = cycle + 20000;
      while (!irq[0] && cycle < deadline) @(posedge clk);
      if (!irq[0]) begin
        fail($sformatf("ping-pong: no FRAME for frame %0d", frame));
        return;
      end
      reg_read(0, DmaRegStatus, status);
      if (!status[4] || !status[0])
        fail($sformatf("ping-pong: status %08h at frame %0d", status, frame));
      // The next frame of this buffer comes two frames on
      tcm_put_word(DescBase + 32'h20 * (frame % 2), frame_source + 2 * FrameBytes);
      reg_write(0, DmaRegStatus, 32'h10);
      for (int unsigned b = 0; b < FrameBytes; b++) begin
        if (tcm_get(buffer + b) != dram_get(frame_source + b)) begin
          fail($sformatf(
               "ping-pong: frame %0d byte %0d expected %02h seen %02h",
               frame,
               b,
               dram_get(
                   frame_source + b
               ),
               tcm_get(
                   buffer + b
               )
               ));
          break;
        end
      end
      rows_checked += FrameBytes / 16;
      // The kernel works on the buffer for a while, and the channel must wait
      repeat ($urandom_range(100, 600)) @(posedge clk);
    end
    reg_write(0, DmaRegCtrl, 32'h2);
    wait_idle(2000);
    reg_read(0, DmaRegStatus, status);
    if (!status[3]) fail($sformatf("ping-pong: status %08h after abort", status));
    reg_write(0, DmaRegStatus, 32'h1e);
    $display("tb_dma: ping-pong %0d frames of %0d bytes", frames, FrameBytes);
  endtask

  // Overlay starts through the command port
  task automatic overlay(int unsigned length, int unsigned abort_after);
    desc_t d;
    word_t status;
    word_t bytes;
    int state_of[$];
    d.src = DramBase + 32'h0600_0000 + 16 * $urandom_range(300);
    d.dst = 32'h0000_8000;
    d.rows = length == 0 ? 0 : 1;
    d.row_bytes = length;
    d.src_stride = 0;
    d.dst_stride = 0;
    chain[OverlayChannel].delete();
    chain[OverlayChannel].push_back(d);
    snapshot(OverlayChannel);
    @(negedge clk);
    cmd = '0;
    cmd.ovl_start = 1'b1;
    cmd.ovl_channel = dma_channel_t'(OverlayChannel);
    cmd.ovl_src = d.src;
    cmd.ovl_dst = d.dst;
    cmd.ovl_len = length;
    #1;
    if (!state.ovl_taken) fail("overlay: start on an idle channel not taken");
    @(negedge clk);
    cmd.ovl_start = 1'b0;
    if (!state.busy[OverlayChannel]) fail("overlay: channel not busy after the start");
    // A second start on the busy channel is refused
    cmd.ovl_start = 1'b1;
    #1;
    if (state.ovl_taken && state.busy[OverlayChannel])
      fail("overlay: start on a busy channel taken");
    @(negedge clk);
    cmd.ovl_start = 1'b0;
    if (abort_after != 0) begin
      repeat (abort_after) @(negedge clk);
      cmd.abort_request = 1'b1;
      cmd.abort_channel = dma_channel_t'(OverlayChannel);
      @(negedge clk);
      cmd.abort_request = 1'b0;
    end
    wait_idle(100000);
    reg_read(OverlayChannel, DmaRegStatus, status);
    reg_read(OverlayChannel, DmaRegBytes, bytes);
    classify(OverlayChannel, d, state_of);
    // The overlay descriptor has IRQ clear, so FRAME stays clear too
    if (status[4]) fail($sformatf("overlay: FRAME set, status %08h", status));
    if (abort_after == 0) begin
      if (!state.done[OverlayChannel] || status[2] || status[3])
        fail($sformatf("overlay: status %08h", status));
      if (bytes != length) fail($sformatf("overlay: BYTES %0d for %0d", bytes, length));
      foreach (state_of[i]) if (state_of[i] != 1) fail($sformatf("overlay: row %0d not loaded", i));
    end else begin
      int landed = 0;
      if (!(state.aborted[OverlayChannel] || state.done[OverlayChannel]))
        fail($sformatf("overlay: status %08h after abort", status));
      foreach (state_of[i]) begin
        if (state_of[i] == 1) landed++;
        if (state_of[i] == 1 && i > 0 && state_of[i-1] != 1)
          fail("overlay: landed rows not a prefix");
      end
      if (bytes != 16 * landed) fail($sformatf("overlay: BYTES %0d for %0d rows", bytes, landed));
      $display("tb_dma: overlay abort after %0d cycles kept %0d of %0d rows", abort_after, landed,
               state_of.size());
    end
    rows_checked += state_of.size();
    reg_write(OverlayChannel, DmaRegStatus, 32'h1e);
  endtask

  task automatic register_checks();
    word_t value;
    expect_reserved(32'h014);
    expect_reserved(32 * Channels - 4);
    expect_reserved(32 * Channels);
    expect_reserved(32'h002);
    reg_write(CheckChannel, DmaRegDesc, 32'h0011_e31f);
    reg_read(CheckChannel, DmaRegDesc, value);
    if (value != 32'h0011_e300) fail($sformatf("DESC reads %08h", value));
    reg_read(CheckChannel, DmaRegCtrl, value);
    if (value != 0) fail($sformatf("CTRL reads %08h", value));
    // A descriptor outside the DTCM stops at once with DESCRIPTOR
    reg_write(CheckChannel, DmaRegDesc, 32'h8000_0000);
    reg_write(CheckChannel, DmaRegCtrl, 32'h1);
    wait_idle(100);
    reg_read(CheckChannel, DmaRegStatus, value);
    if (value != (32'h4 | (DmaErrDescriptor << 8)))
      fail($sformatf("bad descriptor address: status %08h", value));
    if (!irq[CheckChannel]) fail("bad descriptor address: no interrupt");
    reg_write(CheckChannel, DmaRegStatus, 32'h1e);
    if (irq[CheckChannel]) fail("interrupt still high after the clear");
    // START with ABORT is an abort, and abort of an idle channel does nothing
    reg_write(CheckChannel, DmaRegCtrl, 32'h3);
    reg_read(CheckChannel, DmaRegStatus, value);
    if (value != 0) fail($sformatf("START with ABORT: status %08h", value));
    // An overlay start or abort for a channel that is not built is ignored
    if (Channels < DmaChannels) begin
      @(negedge clk);
      cmd = '0;
      cmd.ovl_start = 1'b1;
      cmd.ovl_channel = dma_channel_t'(Channels);
      cmd.ovl_src = DramBase;
      cmd.ovl_len = 32'h100;
      cmd.abort_request = 1'b1;
      cmd.abort_channel = dma_channel_t'(Channels);
      #1;
      if (state.ovl_taken) fail("overlay start on a channel that is not built was taken");
      @(negedge clk);
      cmd = '0;
      repeat (4) @(posedge clk);
      if (state.busy != 0) fail("a channel went busy after a start for one that is not built");
    end
  endtask

  // DESCRIPTORS NEAR THE CHECK LIMITS
  function automatic desc_t edge_desc(bit to_dram, int unsigned dram, int dram_stride, int unsigned rows);
    desc_t d;
    int unsigned tcm = DtcmBase + CheckChannel * TcmWindow;
    d.row_bytes = 64;
    d.rows = rows;
    d.irq = 0;
    d.wait_frame = 0;
    d.fault = FaultNone;
    d.src = to_dram ? tcm : dram;
    d.dst = to_dram ? dram : tcm;
    d.src_stride = to_dram ? 64 : dram_stride;
    d.dst_stride = to_dram ? dram_stride : 64;
    return d;
  endfunction

  function automatic desc_t sized_desc(bit to_dram, int unsigned dram, int dram_stride,
                                       int unsigned rows, int unsigned row_bytes, int tcm_stride);
    desc_t d = edge_desc(to_dram, dram, dram_stride, rows);
    d.row_bytes = row_bytes;
    if (to_dram) d.src_stride = tcm_stride;
    else d.dst_stride = tcm_stride;
    return d;
  endfunction

  // A legal descriptor at the edge of DRAM must run as usual
  task automatic edge_good(string label, desc_t d, word_t next, bit last, int unsigned limit = 5000);
    int unsigned address = DescBase + 32'h100 * CheckChannel;
    word_t desc;
    chain[CheckChannel].delete();
    chain[CheckChannel].push_back(d);
    write_desc(address, d, next, last);
    snapshot(CheckChannel);
    aborted_by_tb[CheckChannel] = 0;
    abort_noted[CheckChannel] = 0;
    reg_write(CheckChannel, DmaRegDesc, address);
    reg_write(CheckChannel, DmaRegCtrl, 32'h1);
    wait_idle(limit);
    $display("tb_dma: legal descriptor, %s", label);
    reg_read(CheckChannel, DmaRegDesc, desc);
    if (desc != address) fail($sformatf("legal descriptor, %s: DESC %08h, expected %08h", label, desc, address));
    check_channel(CheckChannel);
  endtask

  // An empty descriptor ahead of a legal LAST one, which must both complete
  task automatic empty_then_good(string label, desc_t empty, desc_t d);
    int unsigned address = DescBase + 32'h100 * CheckChannel;
    word_t desc;
    chain[CheckChannel].delete();
    chain[CheckChannel].push_back(empty);
    chain[CheckChannel].push_back(d);
    write_desc(address, empty, address + 32, 0);
    write_desc(address + 32, d, 32'h0000_0013, 1);
    snapshot(CheckChannel);
    aborted_by_tb[CheckChannel] = 0;
    abort_noted[CheckChannel] = 0;
    reg_write(CheckChannel, DmaRegDesc, address);
    reg_write(CheckChannel, DmaRegCtrl, 32'h1);
    wait_idle(5000);
    $display("tb_dma: legal chain, %s", label);
    reg_read(CheckChannel, DmaRegDesc, desc);
    if (desc != address + 32)
      fail($sformatf("legal chain, %s: DESC %08h, expected %08h", label, desc, address + 32));
    check_channel(CheckChannel);
  endtask

  task automatic legal_descriptors();
    edge_good("read rows down to the DRAM base", edge_desc(0, 32'h8000_0200, -32'sh100, 3),
              32'hffff_ffe0, 1);
    edge_good("read rows up to the top of DRAM", edge_desc(0, 32'hffff_fdc0, 32'sh100, 3),
              32'h0000_0000, 1);
    edge_good("write rows down to the DRAM base", edge_desc(1, 32'h8000_0200, -32'sh100, 3),
              32'h8000_0000, 1);
    edge_good("write rows up to the top of DRAM", edge_desc(1, 32'hffff_fdc0, 32'sh100, 3),
              32'hffff_ffe0, 1);
  endtask

  // A bad descriptor ends with ERR 1 before any burst or row of its own
  task automatic edge_bad(string label, desc_t d, word_t next, bit last);
    int unsigned address = DescBase + 32'h100 * CheckChannel;
    int unsigned reads = channel_reads[CheckChannel];
    int unsigned writes = channel_writes[CheckChannel];
    int unsigned rows_in = window_writes[CheckChannel];
    int unsigned rows_out = window_reads[CheckChannel];
    longint unsigned start;
    word_t status;
    word_t count;
    word_t bytes;
    word_t desc;
    write_desc(address, d, next, last);
    reg_write(CheckChannel, DmaRegDesc, address);
    reg_write(CheckChannel, DmaRegCtrl, 32'h1);
    start = cycle;
    wait_idle(200);
    reg_read(CheckChannel, DmaRegStatus, status);
    reg_read(CheckChannel, DmaRegCount, count);
    reg_read(CheckChannel, DmaRegBytes, bytes);
    reg_read(CheckChannel, DmaRegDesc, desc);
    if (status != (32'h4 | (DmaErrDescriptor << 8)) || count != 0 || bytes != 0 || desc != address)
      fail($sformatf("bad descriptor, %s: expected STATUS 00000104 COUNT 0 BYTES 0 DESC %08h, seen %08h %0d %0d %08h",
                     label, address, status, count, bytes, desc));
    if (channel_reads[CheckChannel] != reads || channel_writes[CheckChannel] != writes)
      fail($sformatf("bad descriptor, %s: expected no burst, seen %0d AR and %0d AW after START at cycle %0d",
                     label, channel_reads[CheckChannel] - reads, channel_writes[CheckChannel] - writes, start));
    if (window_writes[CheckChannel] != rows_in || window_reads[CheckChannel] != rows_out)
      fail($sformatf("bad descriptor, %s: expected no TCM row, seen %0d written and %0d read",
                     label, window_writes[CheckChannel] - rows_in, window_reads[CheckChannel] - rows_out));
    reg_write(CheckChannel, DmaRegStatus, 32'h1e);
  endtask

  task automatic descriptor_checks();
    int unsigned misaligned = DescBase + 32'h100 * CheckChannel + 32'h48;
    // A legal run first, so that COUNT and BYTES have something to clear
    edge_good("read before the bad ones", edge_desc(0, 32'h8000_0400, 32'sh100, 2), 32'h0, 1);
    edge_bad("read rows below DRAM", edge_desc(0, 32'h8000_0100, -32'sh100, 3), 32'h0, 1);
    edge_bad("read rows past 0xffffffff", edge_desc(0, 32'hffff_ff00, 32'sh100, 3), 32'h0, 1);
    edge_bad("write rows below DRAM", edge_desc(1, 32'h8000_0100, -32'sh100, 3), 32'h0, 1);
    edge_bad("write rows past 0xffffffff", edge_desc(1, 32'hffff_ff00, 32'sh100, 3), 32'h0, 1);
    edge_good("write before the misaligned NEXT", edge_desc(1, 32'h8000_0400, 32'sh100, 2), 32'h0, 1);
    edge_bad("read with NEXT bits 4:0 set", edge_desc(0, 32'h8000_0400, 32'sh100, 2), misaligned, 0);
    edge_bad("write with NEXT bits 4:0 set", edge_desc(1, 32'h8000_0400, 32'sh100, 2), misaligned, 0);
    // LAST leaves NEXT unchecked
    edge_good("LAST read with NEXT bits 4:0 set", edge_desc(0, 32'h8000_0400, 32'sh100, 2), misaligned, 1);
  endtask

  // A legal LAST descriptor of 65535 DRAM rows fed by one TCM row. The memory
  // answers at once for it, or the run would take half a million cycles.
  task automatic edge_good_long(string label, desc_t d);
    int unsigned saved_latency = latency_max;
    int unsigned saved_ready = ready_percent;
    int unsigned saved_grant = grant_percent;
    latency_max = 0;
    ready_percent = 100;
    grant_percent = 100;
    edge_good(label, d, 32'h0, 1, 8 * 32'hffff);
    latency_max = saved_latency;
    ready_percent = saved_ready;
    grant_percent = saved_grant;
  endtask

  // ROWS THAT END PAST THE TOP, STRIDE EXTREMES, EMPTY DESCRIPTORS
  task automatic range_checks();
    int unsigned misaligned = DescBase + 32'h100 * CheckChannel + 32'h48;
    desc_t empty;
    desc_t d;

    // Last byte of a DRAM row past 0xFFFF_FFFF, and neighbours that end on it
    for (int to_dram = 0; to_dram < 2; to_dram++) begin
      string kind = to_dram ? "write" : "read";
      edge_bad({kind, " with the last row from 0xffffffc0 past the top"},
               sized_desc(to_dram, 32'hffff_ff40, 32'sh80, 2, 32'h80, 32'sh80), 32'h0, 1);
      edge_bad({kind, " with one row from 0xfffffff0 past the top"},
               sized_desc(to_dram, 32'hffff_fff0, 32'sh80, 1, 32'h20, 32'sh20), 32'h0, 1);
      edge_good({kind, " with the last row ending at 0xffffffff"},
                sized_desc(to_dram, 32'hffff_ff00, 32'sh80, 2, 32'h80, 32'sh80), 32'h0, 1);
      edge_good({kind, " with one row ending at 0xffffffff"},
                sized_desc(to_dram, 32'hffff_ffe0, 32'sh80, 1, 32'h20, 32'sh20), 32'h0, 1);
    end

    // Stride -0x8000 with 65535 and 256 rows
    edge_bad("read, stride -0x8000, row 65534 at 0x7ffffff0",
             sized_desc(0, 32'hfffe_fff0, -32'sh8000, 32'hffff, 16, 0), 32'h0, 1);
    edge_bad("write, stride -0x8000, row 65534 at 0x7ffffff0",
             sized_desc(1, 32'hfffe_fff0, -32'sh8000, 32'hffff, 16, 0), 32'h0, 1);
    edge_bad("read, stride -0x8000, row 255 at 0x7ffffff0",
             sized_desc(0, 32'h807f_7ff0, -32'sh8000, 256, 16, 16), 32'h0, 1);
    edge_good("read, stride -0x8000, row 255 at 0x80000000",
              sized_desc(0, 32'h807f_8000, -32'sh8000, 256, 16, 16), 32'h0, 1);
    edge_good_long("write, stride -0x8000, row 65534 at 0x80000000",
                   sized_desc(1, 32'hffff_0000, -32'sh8000, 32'hffff, 16, 0));

    // Stride 0x7ff0 with 65535 and 256 rows
    edge_bad("read, stride 0x7ff0, row 65534 at 0x100000000",
             sized_desc(0, 32'h8010_ffe0, 32'sh7ff0, 32'hffff, 16, 0), 32'h0, 1);
    edge_bad("write, stride 0x7ff0, row 65534 at 0x100000000",
             sized_desc(1, 32'h8010_ffe0, 32'sh7ff0, 32'hffff, 16, 0), 32'h0, 1);
    edge_bad("read, stride 0x7ff0, row 65534 from 0xfffffff0 past the top",
             sized_desc(0, 32'h8010_ffd0, 32'sh7ff0, 32'hffff, 32, 0), 32'h0, 1);
    edge_bad("read, stride 0x7ff0, row 255 at 0x100000000",
             sized_desc(0, 32'hff80_8ff0, 32'sh7ff0, 256, 16, 16), 32'h0, 1);
    edge_good("read, stride 0x7ff0, row 255 at 0xfffffff0",
              sized_desc(0, 32'hff80_8fe0, 32'sh7ff0, 256, 16, 16), 32'h0, 1);
    edge_good_long("write, stride 0x7ff0, row 65534 at 0xfffffff0",
                   sized_desc(1, 32'h8010_ffd0, 32'sh7ff0, 32'hffff, 16, 0));

    // A single row never reaches its stride
    edge_good("read, one row at 0xffffff00, stride 0x7ff0",
              sized_desc(0, 32'hffff_ff00, 32'sh7ff0, 1, 32'h100, 0), 32'h0, 1);
    edge_good("write, one row at 0xffffff00, stride 0x7ff0",
              sized_desc(1, 32'hffff_ff00, 32'sh7ff0, 1, 32'h100, 0), 32'h0, 1);
    edge_good("read, one row at 0x80000000, stride -0x8000",
              sized_desc(0, 32'h8000_0000, -32'sh8000, 1, 32'h100, 0), 32'h0, 1);
    edge_good("write, one row at 0x80000000, stride -0x8000",
              sized_desc(1, 32'h8000_0000, -32'sh8000, 1, 32'h100, 0), 32'h0, 1);

    // Empty descriptors check NEXT and nothing else
    empty = edge_desc(0, 32'h8000_0400, 32'sh100, 0);
    edge_bad("ROWS 0 with NEXT bits 4:0 set", empty, misaligned, 0);
    empty.rows = 3;
    empty.row_bytes = 0;
    edge_bad("ROW_BYTES 0 with NEXT bits 4:0 set", empty, misaligned, 0);
    empty = edge_desc(0, 32'h8000_0408, 32'sh100, 0);
    edge_good("LAST, ROWS 0, SRC bits 3:0 set", empty, 32'h0, 1);
    empty = edge_desc(1, 32'h8000_0404, 32'sh100, 2);
    empty.row_bytes = 0;
    edge_good("LAST, ROW_BYTES 0, DST bits 3:0 set", empty, misaligned, 1);
    // Every field but NEXT is out of range here
    empty.src = 32'h9000_0008;
    empty.dst = 32'ha000_0004;
    empty.rows = 0;
    empty.row_bytes = 32'h18;
    empty.src_stride = 32'sh7;
    empty.dst_stride = -32'sh3;
    edge_good("LAST, ROWS 0, bad direction, fields and NEXT", empty, 32'hffff_ffff, 1);
    d = sized_desc(0, 32'h8000_0800, 32'sh100, 2, 64, 64);
    empty = edge_desc(0, 32'h8000_0408, 32'sh100, 0);
    empty_then_good("ROWS 0 with SRC bits 3:0 set, then a read", empty, d);
    empty = edge_desc(1, 32'h8000_0404, 32'sh100, 2);
    empty.row_bytes = 0;
    d = sized_desc(1, 32'h8000_0800, 32'sh100, 2, 64, 64);
    empty_then_good("ROW_BYTES 0 with DST bits 3:0 set, then a write", empty, d);
  endtask

  // START MEETS A COMMAND ABORT
  // The core START and the abort of the command port are offset by a few
  // cycles both ways, so that one step meets at the channel whatever the two
  // paths take inside the block.
  task automatic start_meets_abort(int offset);
    int unsigned channel = CheckChannel;
    int unsigned address = DescBase + 32'h100 * channel;
    desc_t d;
    word_t status = '0;
    d = edge_desc(0, DramBase + 32'h0500_0000 + 32'h1000 * (offset + 8), 0, 1);
    d.row_bytes = 16 * $urandom_range(4, 16);
    chain[channel].delete();
    chain[channel].push_back(d);
    write_desc(address, d, address + 32'h20, 1);
    snapshot(channel);
    aborted_by_tb[channel] = 1;
    abort_noted[channel] = 1;
    abort_cycle[channel] = '1;
    writes_after_abort[channel] = 0;
    reg_write(channel, DmaRegDesc, address);

    for (int step = -4; step <= 4; step++) begin
      @(negedge clk);
      creg_req = '0;
      cmd.abort_request = 1'b0;
      if (step == 0) begin
        creg_req.valid = 1'b1;
        creg_req.we = 1'b1;
        creg_req.offset = 16'(RegDmaBase) + 16'(32 * channel) + 16'(DmaRegCtrl);
        creg_req.wdata = 32'h1;
      end
      if (step == 1) begin
        creg_req.valid = 1'b1;
        creg_req.offset = 16'(RegDmaBase) + 16'(32 * channel) + 16'(DmaRegStatus);
      end
      if (step == offset) begin
        cmd.abort_request = 1'b1;
        cmd.abort_channel = dma_channel_t'(channel);
        abort_cycle[channel] = cycle + 2;
      end
      #1;
      if (step == 1) status = creg_rsp.rdata;
    end
    @(negedge clk);
    creg_req = '0;
    cmd.abort_request = 1'b0;

    if (!status[0])
      fail($sformatf("START with an abort at offset %0d: STATUS %08h at the load after START, BUSY expected",
                     offset, status));
    wait_idle(5000);
    $display("tb_dma: START with an abort at offset %0d", offset);
    check_channel(channel);
  endtask

  // MAIN
  int unsigned rounds = 40;
  bit directed = 0;

  initial begin
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("rounds=%d", rounds));
    void'($value$plusargs("directed=%d", directed));
    void'($urandom(seed));
    creg_req = '0;
    cmd = '0;
    repeat (3) @(posedge clk);
    #1 rst_n = 1'b1;
    repeat (2) @(posedge clk);

    register_checks();
    legal_descriptors();
    if (directed) begin
      descriptor_checks();
      range_checks();
      for (int offset = -4; offset <= 4; offset++) start_meets_abort(offset);
    end
    for (int unsigned round = 0; round < rounds; round++) begin
      grant_percent = $urandom_range(20, 100);
      ready_percent = $urandom_range(30, 100);
      latency_max   = $urandom_range(0, 60);
      random_round(round < 4 ? 0 : 15, round < 4 ? 0 : 25);
    end
    make_chain(ChainChannel, 4, 0);
    write_chain(ChainChannel);
    snapshot(ChainChannel);
    aborted_by_tb[ChainChannel] = 0;
    reg_write(ChainChannel, DmaRegDesc, DescBase + 32'h100 * ChainChannel);
    reg_write(ChainChannel, DmaRegCtrl, 32'h1);
    ping_pong(8);
    wait_idle(20000);
    check_channel(ChainChannel);
    overlay(32'h8000, 0);
    overlay(0, 0);
    overlay(32'h4000, $urandom_range(20, 600));

    $display(
        "tb_dma: %0d channels, seed %0d rounds %0d: DONE %0d, ABORTED %0d, errors read %0d write %0d tcm %0d descriptor %0d",
        Channels, seed, rounds, checked_done, checked_aborted, checked_error[DmaErrRead],
        checked_error[DmaErrWrite], checked_error[DmaErrTcm], checked_error[DmaErrDescriptor]);
    $display(
        "tb_dma: %0d rows checked, %0d AR and %0d AW bursts, at most %0d outstanding, %0d R and %0d B errors",
        rows_checked, bursts_read, bursts_written, max_outstanding, r_errors, b_errors);
    $display(
        "tb_dma: %0d system-port writes and %0d reads, %0d refused cycles, %0d W gaps after AW",
        sys_writes, sys_reads, sys_waits, w_gaps);
    if (w_gaps != 0) fail("W paused inside a burst whose AW was taken");
    if (checked_done == 0 || checked_aborted == 0 || checked_error[DmaErrRead] == 0 ||
        checked_error[DmaErrWrite] == 0 || checked_error[DmaErrTcm] == 0 || checked_error[DmaErrDescriptor] == 0)
      fail("a channel outcome was never reached");
    if (errors == 0) $display("tb_dma: PASSED");
    else $display("tb_dma: FAILED with %0d errors", errors);
    $finish;
  end

  initial begin
    #50_000_000;
    fail("time-out");
    $display("tb_dma: FAILED with %0d errors", errors);
    $finish;
  end

endmodule
