// DRAM model behind a 128-bit AXI4 master port.
module mz_axi_mem_bfm
  import mz_pkg::*;
  import mz_tb_pkg::*;
  import mz_dram_pkg::*;
#(
    parameter string Name = "mem",
    parameter int unsigned IdFirst = 0,
    parameter int unsigned IdLast = 15
) (
    input  logic           clk_i,
    input  logic           rst_ni,
    input  mz_axi128_req_t req_i,
    output mz_axi128_rsp_t rsp_o
);

  // KNOBS
  // Drawn from the seed at time zero, and a script may set them again.
  bit expect_idle = 0;
  int unsigned ready_percent = 70;    // AWREADY, WREADY and ARREADY
  int unsigned valid_percent = 80;    // RVALID and BVALID once a response is due
  int unsigned error_percent = 0;     // SLVERR on a whole transaction
  int unsigned latency_min = 0;
  int unsigned latency_max = 40;
  bit snapshot_reads = 0;             // read data is taken at AR, so a later write does not reach it
  int unsigned bursts_allowed = Name == "dma" ? 4 : 0;  // reads and writes open together, 0 for any
  bit read_after_write_check = Name == "cache";          // a read may not overlap a write still waiting for B

  initial begin
    ready_percent = 30 + $urandom_range(70);
    valid_percent = 50 + $urandom_range(50);
    latency_max = $urandom_range(4, 60);
  end

  // ERROR INJECTION
  typedef struct {
    int unsigned first;
    int unsigned last;
    bit on_read;
    bit on_write;
    mz_axi_resp_e resp;               // OKAY for a rule that only delays
    int unsigned delay;               // extra cycles before the response
    int remaining;                    // transactions still to match, negative for every one
  } error_rule_t;

  error_rule_t error_rules[$];
  int unsigned errors_injected = 0;

  function automatic void add_error(int unsigned first, int unsigned bytes, bit on_read, bit on_write,
                                    mz_axi_resp_e resp, int unsigned delay, int count);
    error_rules.push_back('{first: first, last: first + bytes - 1, on_read: on_read, on_write: on_write,
                            resp: resp, delay: delay, remaining: count});
  endfunction

  // First live rule over one 16-byte block. The caller takes its count once per transaction.
  function automatic int rule_for(int unsigned block, bit write);
    foreach (error_rules[i]) begin
      if (error_rules[i].remaining == 0) continue;
      if (write ? !error_rules[i].on_write : !error_rules[i].on_read) continue;
      if (block + 15 >= error_rules[i].first && block <= error_rules[i].last) return i;
    end
    return -1;
  endfunction

  // TRANSACTIONS
  typedef struct {
    mz_axi128_ax_t ax;
    longint unsigned due;
    bit error;
    mz_axi_resp_e resp;               // whole-transaction response of a write
    mz_axi_resp_e beat_resp[$];       // per-beat responses of a read
    byte unsigned data[$];            // read data taken at AR when snapshot_reads is set
    int unsigned epoch;               // I-cache release epoch when the read was accepted
    int unsigned handle;              // the DMA model's burst, on the DMA master
  } pending_t;

  pending_t aw_queue[$];
  pending_t b_pending[$];
  pending_t r_pending[$];
  mz_axi128_w_t w_beats[$];           // W may run ahead of its AW
  int unsigned w_beat = 0;

  // STATISTICS
  longint unsigned reads_seen = 0;
  longint unsigned writes_seen = 0;
  int unsigned reads_open_max = 0;
  int unsigned dcache_reads_open_max = 0;  // since the last clear, IDs 8 and up
  int unsigned ar_line_count[int unsigned];  // accepted reads by 64-byte line, for scripts to wait on
  int unsigned error_beats[int unsigned];    // read beats taken with an error response, by 16-byte block

  function automatic int unsigned beat_addr(mz_axi128_ax_t ax, int unsigned beat);
    int unsigned bytes = 1 << ax.size;
    int unsigned aligned = ax.addr & ~(bytes - 1);
    int unsigned span = bytes * (ax.len + 1);
    int unsigned lower = ax.addr & ~(span - 1);
    int unsigned addr;
    if (ax.burst == AxiBurstFixed) return ax.addr;
    if (ax.burst == AxiBurstWrap) begin
      addr = aligned + beat * bytes;
      return addr >= lower + span ? addr - span : addr;
    end
    return beat == 0 ? ax.addr : aligned + beat * bytes;
  endfunction

  function automatic int unsigned latency();
    return latency_min >= latency_max ? latency_min : $urandom_range(latency_min, latency_max);
  endfunction

  // Oldest eligible transaction of a random ID keeps order within each ID.
  function automatic int pick(ref pending_t list[$]);
    int choices[$];
    for (int i = 0; i < list.size(); i++) begin
      bit older_same_id = 0;
      for (int j = 0; j < i; j++) if (list[j].ax.id == list[i].ax.id) older_same_id = 1;
      if (!older_same_id && list[i].due <= cycle) choices.push_back(i);
    end
    if (choices.size() == 0) return -1;
    return choices[$urandom_range(choices.size() - 1)];
  endfunction

  function automatic bit overlaps(mz_axi128_ax_t a, mz_axi128_ax_t b);
    int unsigned a_first = a.addr & ~32'hf;
    int unsigned b_first = b.addr & ~32'hf;
    int unsigned a_last = a_first + 16 * (a.len + 1) - 1;
    int unsigned b_last = b_first + 16 * (b.len + 1) - 1;
    if (a.burst == AxiBurstWrap) a_first = a.addr & ~(16 * (a.len + 1) - 1);
    if (b.burst == AxiBurstWrap) b_first = b.addr & ~(16 * (b.len + 1) - 1);
    if (a.burst == AxiBurstWrap) a_last = a_first + 16 * (a.len + 1) - 1;
    if (b.burst == AxiBurstWrap) b_last = b_first + 16 * (b.len + 1) - 1;
    return a_first <= b_last && b_first <= a_last;
  endfunction

  function automatic pending_t accept_read(mz_axi128_ax_t ax);
    pending_t read;
    bit whole = $urandom_range(99) < error_percent;
    int rule_used[$];
    read.ax = ax;
    read.due = cycle + latency();
    read.epoch = icache_release_epoch;
    if (snapshot_reads)
      for (int unsigned beat = 0; beat <= ax.len; beat++)
        for (int unsigned lane = 0; lane < 16; lane++)
          read.data.push_back(dram_read((beat_addr(ax, beat) & ~32'hf) + lane));
    read.error = 0;
    read.resp = AxiRespOkay;
    for (int unsigned beat = 0; beat <= ax.len; beat++) begin
      int rule = rule_for(beat_addr(ax, beat) & ~32'hf, 0);
      mz_axi_resp_e resp = whole ? AxiRespSlverr : AxiRespOkay;
      if (rule >= 0) begin
        if (error_rules[rule].resp != AxiRespOkay) resp = error_rules[rule].resp;
        if (!(rule inside {rule_used})) begin
          rule_used.push_back(rule);
          read.due += error_rules[rule].delay;
        end
      end
      read.beat_resp.push_back(resp);
      if (resp != AxiRespOkay) read.error = 1;
    end
    foreach (rule_used[i]) if (error_rules[rule_used[i]].remaining > 0) error_rules[rule_used[i]].remaining--;
    if (read.error) errors_injected++;
    return read;
  endfunction

  function automatic pending_t accept_write(mz_axi128_ax_t ax);
    pending_t write;
    int rule_used[$];
    write.ax = ax;
    write.due = 0;
    write.error = 0;
    write.resp = AxiRespOkay;
    if ($urandom_range(99) < error_percent) begin
      write.error = 1;
      write.resp = AxiRespSlverr;
    end
    for (int unsigned beat = 0; beat <= ax.len; beat++) begin
      int rule = rule_for(beat_addr(ax, beat) & ~32'hf, 1);
      if (rule >= 0 && error_rules[rule].resp != AxiRespOkay) begin
        write.error = 1;
        write.resp = error_rules[rule].resp;
      end
      if (rule >= 0 && !(rule inside {rule_used})) begin
        rule_used.push_back(rule);
        write.due += error_rules[rule].delay;
      end
    end
    foreach (rule_used[i]) if (error_rules[rule_used[i]].remaining > 0) error_rules[rule_used[i]].remaining--;
    if (write.error) errors_injected++;
    return write;
  endfunction

  // BURST SHAPES
  // Cache fills are 64-byte WRAP bursts, write-backs 64-byte INCR bursts from the line
  // base, and the D-cache keeps one transaction per ID. DMA bursts are INCR of 1 to 8 beats.
  function automatic bit id_open(int unsigned id);
    foreach (r_pending[i]) if (r_pending[i].ax.id == id) return 1;
    foreach (aw_queue[i]) if (aw_queue[i].ax.id == id) return 1;
    foreach (b_pending[i]) if (b_pending[i].ax.id == id) return 1;
    return 0;
  endfunction

  function automatic void check_shape(string channel, mz_axi128_ax_t ax);
    string what = "";
    if (ax.size != 4) what = "size";
    else if (Name == "cache" && channel == "AR") begin
      if (ax.burst != AxiBurstWrap || ax.len != 3) what = "fill burst";
      else if (ax.id >= 12) what = "read ID";
      else if (ax.id >= 8 && id_open(ax.id)) what = "second D-cache transaction on one ID";
      else if (ax.id < 8) foreach (r_pending[i])
        if (r_pending[i].ax.id < 8 && (r_pending[i].ax.addr >> 6) == (ax.addr >> 6) &&
            r_pending[i].epoch == icache_release_epoch && !r_pending[i].error)
          what = "second I-cache read of one line";
    end else if (Name == "cache") begin
      if (ax.burst != AxiBurstIncr || ax.len != 3 || (ax.addr & 32'h3f) != 0) what = "write-back burst";
      else if (!(ax.id inside {12, 13})) what = "write ID";
      else if (id_open(ax.id)) what = "second D-cache transaction on one ID";
    end else if (ax.burst != AxiBurstIncr || ax.len > 7) what = "DMA burst";
    if (what != "")
      fail($sformatf("port=%s field=%s addr=%08h id=%0d burst=%0d len=%0d size=%0d seen=bad %s", Name, channel,
                     ax.addr, ax.id, ax.burst, ax.len, ax.size, what));
  endfunction

  // I-CACHE REFETCHES
  // A line whose fill was still out when a range invalidate or OVL_COMMIT started,
  // and which the I-cache then reads again, counts as refetched.
  function automatic void note_icache_read(mz_axi128_ax_t ax);
    int unsigned line = ax.addr >> 6;
    if (Name != "cache" || ax.id >= 8) return;
    foreach (r_pending[i])
      if (r_pending[i].ax.id < 8 && (r_pending[i].ax.addr >> 6) == line && r_pending[i].epoch != icache_release_epoch &&
          !r_pending[i].error)
        icache_released[line] = 1;
    if (icache_released.exists(line)) begin
      icache_released.delete(line);
      icache_refetched[line] = 1;
    end
  endfunction

  function automatic void note_icache_fill_end(pending_t read);
    if (Name == "cache" && read.ax.id < 8 && read.epoch != icache_release_epoch && !read.error)
      icache_released[read.ax.addr >> 6] = 1;
  endfunction

  // A write that gets an error response writes nothing.
  function automatic void write_beat(pending_t write, int unsigned beat, mz_axi128_w_t w);
    int unsigned addr = beat_addr(write.ax, beat) & ~32'hf;
    if (w.strb != '1) fail($sformatf("port=%s addr=%08h field=WSTRB expected=ffff seen=%04h", Name, addr, w.strb));
    for (int unsigned lane = 0; lane < 16; lane++) begin
      if (!w.strb[lane]) continue;
      if (write.error) lost[addr+lane] = 1;
      else if (Name == "cache") note_cache_write(addr + lane, w.data[8*lane+:8]);
    end
    if (Name == "dma") mz_dma_model_pkg::write_beat(write.handle, beat, w.data, write.error);
    if (w.last != (beat == write.ax.len)) fail($sformatf("port=%s field=WLAST beat=%0d expected=%0d seen=%0d", Name,
                                                        beat, beat == write.ax.len, w.last));
  endfunction

  // RESPONSE DRIVE
  mz_axi128_rsp_t rsp_q;
  assign rsp_o = rsp_q;

  int r_index = -1;
  int unsigned r_beat = 0;
  int b_index = -1;
  bit r_shown = 0;                    // the current beat is on the bus and must not change

  initial rsp_q = '0;

  // EDGES
  // The testbench runs these for both memory models from one block, the cache model first.
  // Both draw from the one $urandom stream of Verilator, and two blocks of their own would take
  // the edge in an order that Verilator picks for each build.
  task automatic reset_edge();
    rsp_q <= '0;
    aw_queue.delete();
    b_pending.delete();
    r_pending.delete();
    w_beats.delete();
    w_beat = 0;
    r_index = -1;
    r_beat = 0;
    b_index = -1;
    r_shown = 0;
  endtask

  task automatic clock_edge();
    // Handshakes of this edge
    if (req_i.aw_valid && rsp_q.aw_ready) begin
      automatic pending_t write = accept_write(req_i.aw);
      check_shape("AW", req_i.aw);
      if (Name == "dma") write.handle = mz_dma_model_pkg::burst_seen(1, req_i.aw);
      aw_queue.push_back(write);
      writes_seen++;
    end
    if (req_i.w_valid && rsp_q.w_ready) w_beats.push_back(req_i.w);
    while (aw_queue.size() != 0 && w_beats.size() != 0) begin
      write_beat(aw_queue[0], w_beat, w_beats.pop_front());
      if (w_beat == aw_queue[0].ax.len) begin
        automatic pending_t done = aw_queue.pop_front();
        done.due = cycle + latency() + done.due;
        b_pending.push_back(done);
        w_beat = 0;
      end else w_beat++;
    end
    if (req_i.ar_valid && rsp_q.ar_ready) begin
      if (read_after_write_check) begin
        foreach (aw_queue[i])
          if (overlaps(aw_queue[i].ax, req_i.ar))
            fail($sformatf("port=%s addr=%08h field=AR expected=after B of write %08h seen=read", Name,
                           req_i.ar.addr, aw_queue[i].ax.addr));
        foreach (b_pending[i])
          if (overlaps(b_pending[i].ax, req_i.ar))
            fail($sformatf("port=%s addr=%08h field=AR expected=after B of write %08h seen=read", Name,
                           req_i.ar.addr, b_pending[i].ax.addr));
      end
      check_shape("AR", req_i.ar);
      note_icache_read(req_i.ar);
      r_pending.push_back(accept_read(req_i.ar));
      if (Name == "dma") r_pending[$].handle = mz_dma_model_pkg::burst_seen(0, req_i.ar);
      reads_seen++;
      if (ar_line_count.exists(req_i.ar.addr & ~32'h3f)) ar_line_count[req_i.ar.addr&~32'h3f]++;
      else ar_line_count[req_i.ar.addr&~32'h3f] = 1;
      if (r_pending.size() > reads_open_max) reads_open_max = r_pending.size();
      begin
        automatic int unsigned dcache_reads = 0;
        foreach (r_pending[i]) if (r_pending[i].ax.id >= 8) dcache_reads++;
        if (dcache_reads > dcache_reads_open_max) dcache_reads_open_max = dcache_reads;
      end
    end
    if (bursts_allowed != 0 && r_pending.size() + aw_queue.size() + b_pending.size() > bursts_allowed)
      fail($sformatf("port=%s field=BURSTS_OUTSTANDING expected<=%0d seen=%0d", Name, bursts_allowed,
                     r_pending.size() + aw_queue.size() + b_pending.size()));
    if (rsp_q.b_valid && req_i.b_ready) begin
      if (Name == "dma") mz_dma_model_pkg::write_done(b_pending[b_index].handle, b_pending[b_index].resp);
      if (Name == "cache" && b_pending[b_index].resp != AxiRespOkay) mzm_dcache_error(1, b_pending[b_index].ax.addr);
      b_pending.delete(b_index);
      b_index = -1;
    end
    if (rsp_q.r_valid && req_i.r_ready) begin
      automatic int unsigned block = beat_addr(r_pending[r_index].ax, r_beat) & ~32'hf;
      r_shown = 0;
      if (rsp_q.r.resp != AxiRespOkay) begin
        if (error_beats.exists(block)) error_beats[block]++;
        else error_beats[block] = 1;
      end
      if (Name == "dma")
        mz_dma_model_pkg::read_beat(r_pending[r_index].handle, rsp_q.r.data, rsp_q.r.resp,
                                    r_beat == r_pending[r_index].ax.len);
      if (Name == "cache" && r_pending[r_index].ax.id >= 8 && r_beat == r_pending[r_index].ax.len &&
          r_pending[r_index].error)
        dram_fill_failed(r_pending[r_index].ax.addr & ~32'h3f);
      if (r_beat == r_pending[r_index].ax.len) begin
        note_icache_fill_end(r_pending[r_index]);
        r_pending.delete(r_index);
        r_index = -1;
        r_beat = 0;
      end else r_beat++;
    end

    // Next drives
    rsp_q.aw_ready <= $urandom_range(99) < ready_percent;
    rsp_q.w_ready <= $urandom_range(99) < ready_percent;
    rsp_q.ar_ready <= $urandom_range(99) < ready_percent;
    if (b_index < 0 && $urandom_range(99) < valid_percent) b_index = pick(b_pending);
    rsp_q.b_valid <= b_index >= 0;
    if (b_index >= 0) begin
      rsp_q.b.id <= b_pending[b_index].ax.id;
      rsp_q.b.resp <= b_pending[b_index].resp;
    end
    if (r_index < 0 && $urandom_range(99) < valid_percent) r_index = pick(r_pending);
    if (r_index >= 0 && !r_shown) begin
      automatic int unsigned addr = beat_addr(r_pending[r_index].ax, r_beat);
      block_t data;
      for (int unsigned lane = 0; lane < 16; lane++) begin
        if (r_pending[r_index].data.size() != 0) data[8*lane+:8] = r_pending[r_index].data[16*r_beat+lane];
        else data[8*lane+:8] = dram_read((addr & ~32'hf) + lane);
      end
      rsp_q.r_valid <= 1'b1;
      rsp_q.r.id <= r_pending[r_index].ax.id;
      rsp_q.r.data <= data;
      rsp_q.r.resp <= r_pending[r_index].beat_resp[r_beat];
      if (Name == "cache" && r_pending[r_index].beat_resp[r_beat] != AxiRespOkay) read_error_blocks[addr&~32'hf] = 1;
      rsp_q.r.last <= r_beat == r_pending[r_index].ax.len;
      r_shown = 1;
    end else if (r_index < 0) rsp_q.r_valid <= 1'b0;
  endtask

  // CHECKS
  always @(negedge clk_i) begin
    if (rst_ni && expect_idle && (req_i.aw_valid || req_i.w_valid || req_i.ar_valid))
      fail($sformatf("port=%s field=VALID expected=0 seen=1 (master not built)", Name));
    if (!rst_ni && (req_i.aw_valid || req_i.w_valid || req_i.ar_valid))
      fail($sformatf("port=%s field=VALID expected=0 seen=1 during system reset", Name));
  end

  mz_axi_check #(
      .Name(Name),
      .IdFirst(IdFirst),
      .IdLast(IdLast)
  ) u_check (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .req_i(req_i),
      .rsp_i(rsp_o)
  );

  final
    $display("AXI port=%s reads=%0d writes=%0d reads_open_max=%0d errors_injected=%0d", Name, reads_seen,
             writes_seen, reads_open_max, errors_injected);

endmodule
