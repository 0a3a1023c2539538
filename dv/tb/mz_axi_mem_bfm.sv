// DRAM behind a 128-bit AXI4 master: random latency, reordering across IDs, error injection.
module mz_axi_mem_bfm
  import mz_pkg::*;
  import mz_tb_pkg::*;
#(
    parameter string Name = "mem"
) (
    input  logic           clk_i,
    input  logic           rst_ni,
    input  mz_axi128_req_t req_i,
    output mz_axi128_rsp_t rsp_o
);

  // KNOBS
  bit expect_idle = 1;                // the master behind this port is not built
  int unsigned ready_percent = 70;
  int unsigned error_percent = 0;     // SLVERR on a whole transaction
  int unsigned latency_max = 40;

  // MEMORY
  // Bytes never written read as a hash of their address, so stale data shows.
  byte unsigned mem[int unsigned];

  function automatic byte unsigned mem_read(int unsigned addr);
    if (mem.exists(addr)) return mem[addr];
    return 8'(addr ^ (addr >> 8) ^ (addr >> 16) ^ 8'h5a);
  endfunction

  typedef struct {
    mz_axi128_ax_t ax;
    longint unsigned due;
    bit error;
  } pending_t;

  pending_t aw_queue[$];
  pending_t b_pending[$];
  pending_t r_pending[$];
  int unsigned w_beat = 0;
  bit w_error = 0;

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

  // RESPONSE DRIVE
  mz_axi128_rsp_t rsp_q;
  assign rsp_o = rsp_q;

  int r_index = -1;
  int unsigned r_beat = 0;
  int b_index = -1;

  initial rsp_q = '0;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp_q <= '0;
      aw_queue.delete();
      b_pending.delete();
      r_pending.delete();
      w_beat = 0;
      r_index = -1;
      b_index = -1;
    end else begin
      // Handshakes of this edge
      if (req_i.aw_valid && rsp_q.aw_ready)
        aw_queue.push_back('{ax: req_i.aw, due: 0, error: $urandom_range(99) < error_percent});
      if (req_i.w_valid && rsp_q.w_ready) begin
        if (aw_queue.size() == 0) fail($sformatf("port=%s field=WVALID before AW", Name));
        else begin
          automatic int unsigned addr = beat_addr(aw_queue[0].ax, w_beat);
          automatic int unsigned bytes = 1 << aw_queue[0].ax.size;
          for (int unsigned lane = 0; lane < 16; lane++) begin
            if (req_i.w.strb[lane] && !aw_queue[0].error)
              mem[(addr & ~32'hf) + lane] = req_i.w.data[8*lane+:8];
          end
          if (req_i.w.last != (w_beat == aw_queue[0].ax.len))
            fail($sformatf("port=%s field=WLAST beat=%0d", Name, w_beat));
          if (bytes > 16) fail($sformatf("port=%s field=AWSIZE seen=%0d", Name, aw_queue[0].ax.size));
          if (w_beat == aw_queue[0].ax.len) begin
            automatic pending_t done = aw_queue.pop_front();
            done.due = cycle + $urandom_range(latency_max);
            b_pending.push_back(done);
            w_beat = 0;
          end else w_beat++;
        end
      end
      if (req_i.ar_valid && rsp_q.ar_ready)
        r_pending.push_back('{ax: req_i.ar, due: cycle + $urandom_range(latency_max),
                              error: $urandom_range(99) < error_percent});
      if (rsp_q.b_valid && req_i.b_ready) begin
        b_pending.delete(b_index);
        b_index = -1;
      end
      if (rsp_q.r_valid && req_i.r_ready) begin
        if (r_beat == r_pending[r_index].ax.len) begin
          r_pending.delete(r_index);
          r_index = -1;
          r_beat = 0;
        end else r_beat++;
      end

      // Next drives
      rsp_q.aw_ready <= $urandom_range(99) < ready_percent;
      rsp_q.w_ready <= $urandom_range(99) < ready_percent;
      rsp_q.ar_ready <= $urandom_range(99) < ready_percent;
      if (b_index < 0) b_index = pick(b_pending);
      rsp_q.b_valid <= b_index >= 0;
      if (b_index >= 0) begin
        rsp_q.b.id <= b_pending[b_index].ax.id;
        rsp_q.b.resp <= b_pending[b_index].error ? AxiRespSlverr : AxiRespOkay;
      end
      if (r_index < 0) r_index = pick(r_pending);
      if (r_index >= 0) begin
        automatic int unsigned addr = beat_addr(r_pending[r_index].ax, r_beat);
        block_t data;
        for (int unsigned lane = 0; lane < 16; lane++) data[8*lane+:8] = mem_read((addr & ~32'hf) + lane);
        rsp_q.r_valid <= 1'b1;
        rsp_q.r.id <= r_pending[r_index].ax.id;
        rsp_q.r.data <= data;
        rsp_q.r.resp <= r_pending[r_index].error ? AxiRespSlverr : AxiRespOkay;
        rsp_q.r.last <= r_beat == r_pending[r_index].ax.len;
      end else rsp_q.r_valid <= 1'b0;
    end
  end

  // CHECKS
  always @(negedge clk_i) begin
    if (rst_ni && expect_idle && (req_i.aw_valid || req_i.w_valid || req_i.ar_valid))
      fail($sformatf("port=%s field=VALID expected=0 seen=1 (master not built)", Name));
    if (!rst_ni && (req_i.aw_valid || req_i.w_valid || req_i.ar_valid))
      fail($sformatf("port=%s field=VALID expected=0 seen=1 during system reset", Name));
  end

endmodule
