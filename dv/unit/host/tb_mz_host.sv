// Unit testbench of mz_host against the host reference model.
module tb_mz_host;

  import mz_pkg::*;
  import mz_host_model_pkg::*;

  localparam int unsigned MaxCycles = 400_000;
  localparam int unsigned MaxErrors = 20;
  localparam int unsigned MaxOpen = 12;

  // TRANSACTION RECORDS
  class wr_burst;
    int serial;
    mz_axi64_ax_t ax;
    bit [1:0] exp_resp;
    bit [1:0] got_resp;
    int unsigned lo;
    int unsigned hi;
    bit done;
  endclass

  class rd_burst;
    int serial;
    mz_axi64_ax_t ax;
    bit [63:0] exp_data[$];
    bit [7:0] exp_mask[$];
    bit [1:0] exp_resp[$];
    bit [63:0] got_data[$];
    bit [1:0] got_resp[$];
    int unsigned lo;
    int unsigned hi;
    bit check_data;
    bit done;
  endclass

  typedef struct {
    bit [31:0] addr;
    bit [15:0] be;
  } row_write_t;

  // CLOCK, RESET, COUNTERS
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int unsigned cycle = 0;
  int errors = 0;

  always #5 clk = ~clk;

  function automatic void fail(string msg);
    errors++;
    $display("ERROR cycle %0d: %s", cycle, msg);
    if (errors >= MaxErrors) $fatal(1, "too many errors");
  endfunction

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > MaxCycles) $fatal(1, "watchdog: %0d cycles", cycle);
  end

  // DUT
  mz_axi64_ax_t aw;
  logic aw_valid = 1'b0;
  mz_axi64_w_t w;
  logic w_valid = 1'b0;
  logic b_ready = 1'b0;
  mz_axi64_ax_t ar;
  logic ar_valid = 1'b0;
  logic r_ready = 1'b0;
  mz_axi64_req_t host_req;
  mz_axi64_rsp_t host_rsp;

  assign host_req = '{
          aw: aw,
          aw_valid: aw_valid,
          w: w,
          w_valid: w_valid,
          b_ready: b_ready,
          ar: ar,
          ar_valid: ar_valid,
          r_ready: r_ready
      };

  mz_sys_req_t sys_req;
  mz_sys_rsp_t sys_rsp;
  logic sys_gnt_en = 1'b0;
  logic sys_rvalid = 1'b0;
  block_t sys_rdata = '0;
  mz_axi_resp_e sys_resp = AxiRespOkay;

  assign sys_rsp = '{
          gnt: sys_req.valid && sys_gnt_en,
          rvalid: sys_rvalid,
          rdata: sys_rdata,
          resp: sys_resp
      };

  mz_creg_req_t creg_req = '0;
  mz_creg_rsp_t creg_rsp;
  logic region_set;
  logic [RegionIdxWidth-1:0] region_set_idx;
  mz_region_state_e region_set_state;
  mz_region_state_e [NumRegions-1:0] region_state;
  logic boot;
  addr_t boot_pc;
  logic quiesce;
  logic core_idle = 1'b1;
  logic core_rst_n;
  addr_t committed_pc = '0;
  logic core_running = 1'b0;
  logic core_wfi = 1'b0;
  logic flush_region;
  logic [RegionIdxWidth-1:0] flush_region_idx;
  logic [15:0] a2d_pending;
  logic cmd_ended;
  logic ap_irq;
  mz_dma_cmd_t dma_cmd;
  mz_dma_state_t dma_state;
  word_t [DmaChannels-1:0] dma_status;
  word_t [DmaChannels-1:0] dma_bytes;

  // The MPU block is not in this bench, so its lanes answer as reserved
  // offsets, and the set switch completes one cycle after its request.
  mz_hreg_req_t mpu_req;
  mz_hreg_rsp_t mpu_rsp;
  logic mpu_switch_req;
  logic mpu_switch_set;
  logic mpu_switch_done = 1'b0;

  assign mpu_rsp = '{wr_err: 1'b1, rd_data: '0, rd_err: 1'b1};

  always_ff @(posedge clk) begin
    mpu_switch_done <= mpu_switch_req && !mpu_switch_done;
  end

  mz_host dut (
      .clk_i             (clk),
      .rst_ni            (rst_n),
      .host_req_i        (host_req),
      .host_rsp_o        (host_rsp),
      .sys_req_o         (sys_req),
      .sys_rsp_i         (sys_rsp),
      .creg_req_i        (creg_req),
      .creg_rsp_o        (creg_rsp),
      .region_set_o      (region_set),
      .region_set_idx_o  (region_set_idx),
      .region_set_state_o(region_set_state),
      .region_state_i    (region_state),
      .boot_o            (boot),
      .boot_pc_o         (boot_pc),
      .quiesce_o         (quiesce),
      .core_idle_i       (core_idle),
      .core_rst_no       (core_rst_n),
      .committed_pc_i    (committed_pc),
      .core_running_i    (core_running),
      .core_wfi_i        (core_wfi),
      .flush_region_o    (flush_region),
      .flush_region_idx_o(flush_region_idx),
      .a2d_pending_o     (a2d_pending),
      .cmd_ended_o       (cmd_ended),
      .ap_irq_o          (ap_irq),
      .dma_cmd_o         (dma_cmd),
      .dma_state_i       (dma_state),
      .dma_status_i      (dma_status),
      .dma_bytes_i       (dma_bytes),
      .itcm_ways_o       (itcm_ways),
      .icache_inval_o    (icache_inval),
      .inval_done_i      (inval_done),
      .release_ways_o    (release_ways),
      .release_done_i    (release_done),
      .core_halted_i     (1'b0),
      .mpu_req_o         (mpu_req),
      .mpu_rsp_i         (mpu_rsp),
      .mpu_switch_req_o  (mpu_switch_req),
      .mpu_switch_set_o  (mpu_switch_set),
      .mpu_switch_done_i (mpu_switch_done)
  );

  // DMA STAND-IN
  // An overlay start keeps its channel busy until an abort, so the overlay
  // commands are checked without a transfer.
  logic [DmaChannels-1:0] dma_busy;
  logic [DmaChannels-1:0] dma_aborted;
  int dma_starts = 0;
  int dma_aborts = 0;

  always_comb begin
    dma_state = '0;
    dma_state.ovl_taken = dma_cmd.ovl_start && !dma_busy[dma_cmd.ovl_channel];
    dma_state.busy = dma_busy;
    dma_state.aborted = dma_aborted;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      dma_busy <= '0;
      dma_aborted <= '0;
    end else begin
      if (dma_state.ovl_taken) begin
        dma_busy[dma_cmd.ovl_channel] <= 1'b1;
        dma_aborted[dma_cmd.ovl_channel] <= 1'b0;
        dma_starts++;
        if (dma_cmd.ovl_len != 32'h8000 || dma_cmd.ovl_src != 32'h8040_0000 ||
            dma_cmd.ovl_dst != 32'h8000)
          fail($sformatf("overlay start src %h dst %h len %h", dma_cmd.ovl_src, dma_cmd.ovl_dst,
                         dma_cmd.ovl_len));
      end
      if (dma_cmd.abort_request && dma_busy[dma_cmd.abort_channel]) begin
        dma_busy[dma_cmd.abort_channel] <= 1'b0;
        dma_aborted[dma_cmd.abort_channel] <= 1'b1;
        dma_aborts++;
      end
    end
  end

  // I-CACHE STAND-IN
  // A way release and a range invalidate end after a few cycles.
  logic [1:0] itcm_ways;
  mz_cache_range_t icache_inval;
  logic inval_done = 1'b0;
  logic [3:0] release_ways;
  logic release_done = 1'b0;
  int icache_wait = 0;

  always @(posedge clk) begin
    if ((release_ways != '0 && !release_done) || (icache_inval.valid && !inval_done)) begin
      icache_wait <= icache_wait + 1;
    end else begin
      icache_wait <= 0;
    end
    release_done <= release_ways != '0 && icache_wait >= 3;
    inval_done <= icache_inval.valid && icache_wait >= 5 && !inval_done;
  end

  // MODEL AND TRAFFIC STATE
  host_model model = new();

  // Channel STATUS and BYTES follow the model a cycle later
  always @(posedge clk) begin
    for (int c = 0; c < DmaChannels; c++) begin
      dma_status[c] <= model.dma_status[c];
      dma_bytes[c]  <= model.dma_bytes[c];
    end
  end

  mz_axi64_ax_t aw_queue[$];
  mz_axi64_w_t w_queue[$];
  mz_axi64_ax_t ar_queue[$];
  wr_burst wr_open[$];
  rd_burst rd_open[$];
  int serial = 0;
  int b_count = 0;
  int r_count = 0;
  int b_resp_count[4];
  int r_resp_count[4];

  // Traffic knobs, changed by the test phases
  int aw_rate = 70;
  int w_rate = 70;
  int ar_rate = 70;
  int b_rate = 70;
  int r_rate = 70;
  int gnt_rate = 70;
  int stall_rate = 2;  // percent of cycles that start a long ready-low stretch
  int b_stall = 0;
  int r_stall = 0;
  bit core_control_quiet = 1;  // CORE_CTRL, CORE_STATUS and CMD do not change
  bit ready_drop = 0;  // BREADY and RREADY low in the cycle after each handshake

  // TRAFFIC GENERATION
  function automatic int unsigned size_bytes(int size);
    return 32'd1 << size;
  endfunction

  function automatic bit [31:0] beat_address(mz_axi64_ax_t ax, int i);
    int unsigned bytes = size_bytes(int'(ax.size));
    bit [31:0] aligned = ax.addr & ~(bytes - 1);
    int unsigned container;
    bit [31:0] low;
    case (ax.burst)
      AxiBurstFixed: return ax.addr;
      AxiBurstWrap: begin
        container = (int'(ax.len) + 1) * bytes;
        low = ax.addr & ~(container - 1);
        return low + ((ax.addr - low + i * bytes) % container);
      end
      default: return (i == 0) ? ax.addr : aligned + i * bytes;
    endcase
  endfunction

  // Byte range a burst touches, with the register block taken as one range
  // because writes there change other registers.
  function automatic void footprint(mz_axi64_ax_t ax, output int unsigned lo,
                                    output int unsigned hi);
    int unsigned bytes = size_bytes(int'(ax.size));
    int unsigned container;
    if (ax.addr >= RegBase && ax.addr < RegBase + RegBytes) begin
      lo = RegBase;
      hi = RegBase + RegBytes;
      return;
    end
    case (ax.burst)
      AxiBurstFixed: begin
        lo = ax.addr & ~(bytes - 1);
        hi = lo + bytes;
      end
      AxiBurstWrap: begin
        container = (int'(ax.len) + 1) * bytes;
        lo = ax.addr & ~(container - 1);
        hi = lo + container;
      end
      default: begin
        lo = ax.addr;
        hi = (ax.addr & ~(bytes - 1)) + (int'(ax.len) + 1) * bytes;
      end
    endcase
  endfunction

  function automatic bit conflicts(int unsigned lo, int unsigned hi, bit is_write);
    foreach (wr_open[i]) if (lo < wr_open[i].hi && wr_open[i].lo < hi) return 1;
    if (is_write) foreach (rd_open[i]) if (lo < rd_open[i].hi && rd_open[i].lo < hi) return 1;
    return 0;
  endfunction

  function automatic bit [7:0] random_strobe(bit [31:0] addr, int size);
    int unsigned bytes = size_bytes(size);
    bit [7:0] legal = 0;
    bit [31:0] container = addr & ~(bytes - 1);
    for (bit [31:0] b = addr; b < container + bytes; b++) legal[b[2:0]] = 1'b1;
    if ($urandom_range(99) < 75) return legal;
    return legal & 8'($urandom());
  endfunction

  // Queue a write burst and apply it to the model
  function automatic wr_burst issue_write(mz_axi64_ax_t ax, bit [63:0] data[$], bit [7:0] strb[$]);
    wr_burst item = new();
    bit [1:0] resp = Okay;
    item.serial = serial++;
    item.ax = ax;
    footprint(ax, item.lo, item.hi);
    for (int i = 0; i <= int'(ax.len); i++) begin
      bit [1:0] beat_resp = model.write_beat(beat_address(ax, i), data[i], strb[i]);
      if (beat_resp > resp) resp = beat_resp;
      w_queue.push_back('{data: data[i], strb: strb[i], last: i == int'(ax.len)});
    end
    item.exp_resp = resp;
    aw_queue.push_back(ax);
    wr_open.push_back(item);
    return item;
  endfunction

  function automatic rd_burst issue_read(mz_axi64_ax_t ax, bit check_data);
    rd_burst item = new();
    item.serial = serial++;
    item.ax = ax;
    item.check_data = check_data;
    footprint(ax, item.lo, item.hi);
    for (int i = 0; i <= int'(ax.len); i++) begin
      bit [63:0] data;
      bit [ 7:0] mask;
      item.exp_resp.push_back(model.read_beat(beat_address(ax, i), int'(ax.size), data, mask));
      item.exp_data.push_back(data);
      item.exp_mask.push_back(mask);
    end
    ar_queue.push_back(ax);
    rd_open.push_back(item);
    return item;
  endfunction

  // Random address pool and its byte range
  function automatic void pick_pool(bit is_write, output int unsigned lo, output int unsigned hi);
    int pick = $urandom_range(99);
    int unsigned offset;
    if (pick < 35) begin
      // ITCM, mostly the LOADING region
      int region = ($urandom_range(99) < 70) ? 2 : $urandom_range(3);
      offset = $urandom_range(3) * 32'h800;
      lo = region * ItcmRegionBytes + offset;
      hi = lo + 32'h800;
    end else if (pick < 60) begin
      lo = mz_host_model_pkg::DtcmBase + $urandom_range(1) * 32'h1000;
      hi = lo + 32'h1000;
    end else if (pick < 82) begin
      int window = $urandom_range(is_write ? 3 : 2);
      case (window)
        0: begin
          lo = RegBase + (is_write ? 32'h080 : (core_control_quiet ? 32'h000 : 32'h018));
          hi = RegBase + 32'h200;
        end
        1: begin
          lo = RegBase + 32'h1000;
          hi = RegBase + 32'h1100;
        end
        2: begin
          lo = RegBase + 32'hff00;
          hi = RegBase + 32'h10000;
        end
        default: begin
          lo = RegBase + 32'h018;
          hi = RegBase + 32'h060;
        end
      endcase
    end else if (pick < 88) begin
      lo = mz_host_model_pkg::Region4Base + $urandom_range(2) * 32'h2000;
      hi = lo + 32'h800;
    end else begin
      case ($urandom_range(
          3
      ))
        0: lo = 32'h0003_0000;
        1: lo = 32'h0021_0000;
        2: lo = 32'h8000_0000 + $urandom_range(255) * 32'h1000;
        default: lo = 32'hffff_f000;
      endcase
      hi = lo + 32'h1000;
    end
  endfunction

  function automatic bit random_ax(bit is_write, output mz_axi64_ax_t ax);
    int unsigned lo;
    int unsigned hi;
    int unsigned f_lo;
    int unsigned f_hi;
    int unsigned bytes;
    pick_pool(is_write, lo, hi);
    for (int attempt = 0; attempt < 20; attempt++) begin
      ax = '0;
      ax.id = 8'($urandom_range(15));
      ax.size = ($urandom_range(99) < 55) ? 3'd3 : 3'($urandom_range(2));
      bytes = size_bytes(int'(ax.size));
      ax.lock = $urandom_range(9) == 0;
      ax.cache = 4'($urandom());
      ax.prot = 3'($urandom());
      case ($urandom_range(
          9
      ))
        0, 1: begin
          ax.burst = AxiBurstWrap;
          ax.len   = 8'((2 << $urandom_range(3)) - 1);
        end
        2: begin
          ax.burst = AxiBurstFixed;
          ax.len   = 8'($urandom_range(7));
        end
        default: begin
          ax.burst = AxiBurstIncr;
          ax.len   = ($urandom_range(9) == 0) ? 8'($urandom_range(63)) : 8'($urandom_range(15));
        end
      endcase
      ax.addr = lo + $urandom_range(hi - lo - 1);
      if (ax.burst == AxiBurstWrap || $urandom_range(3) != 0) ax.addr &= ~(bytes - 1);
      footprint(ax, f_lo, f_hi);
      if (lo >= RegBase && lo < RegBase + RegBytes) begin
        // the register footprint is the whole block, so check the real range
        int unsigned real_lo = (ax.burst == AxiBurstWrap) ?
            (ax.addr & ~((int'(ax.len) + 1) * bytes - 1)) : (ax.addr & ~(bytes - 1));
        int unsigned real_hi = (ax.burst == AxiBurstFixed) ? real_lo + bytes :
            real_lo + (int'(ax.len) + 1) * bytes;
        f_lo = real_lo;
        f_hi = real_hi;
      end
      if (f_lo >= lo && f_hi <= hi && (f_lo >> 12) == ((f_hi - 1) >> 12)) return 1;
    end
    return 0;
  endfunction

  // RANDOM TRAFFIC
  function automatic void random_write(mz_axi64_ax_t ax);
    bit [63:0] data[$];
    bit [ 7:0] strb[$];
    for (int i = 0; i <= int'(ax.len); i++) begin
      data.push_back({$urandom(), $urandom()});
      strb.push_back(random_strobe(beat_address(ax, i), int'(ax.size)));
    end
    void'(issue_write(ax, data, strb));
  endfunction

  int random_writes_left = 0;
  int random_reads_left = 0;

  always @(posedge clk) begin
    mz_axi64_ax_t ax;
    int unsigned  lo;
    int unsigned  hi;
    if (rst_n && random_writes_left > 0 && wr_open.size() < MaxOpen && $urandom_range(
            99
        ) < 60) begin
      if (random_ax(1'b1, ax)) begin
        footprint(ax, lo, hi);
        if (!conflicts(lo, hi, 1'b1)) begin
          random_write(ax);
          random_writes_left--;
        end
      end
    end
    if (rst_n && random_reads_left > 0 && rd_open.size() < MaxOpen && $urandom_range(99) < 60) begin
      if (random_ax(1'b0, ax)) begin
        footprint(ax, lo, hi);
        if (!conflicts(lo, hi, 1'b0)) begin
          void'(issue_read(ax, 1'b1));
          random_reads_left--;
        end
      end
    end
  end

  // AXI MASTER
  always @(posedge clk) begin
    bit busy;
    bit b_drop;
    bit r_drop;

    busy = aw_valid && aw_queue.size() > 0;
    if (aw_valid && host_rsp.aw_ready) begin
      void'(aw_queue.pop_front());
      busy = 0;
    end
    if (!busy) begin
      if (aw_queue.size() > 0 && $urandom_range(99) < aw_rate) begin
        aw <= aw_queue[0];
        aw_valid <= 1'b1;
      end else begin
        aw_valid <= 1'b0;
      end
    end

    busy = w_valid && w_queue.size() > 0;
    if (w_valid && host_rsp.w_ready) begin
      void'(w_queue.pop_front());
      busy = 0;
    end
    if (!busy) begin
      if (w_queue.size() > 0 && $urandom_range(99) < w_rate) begin
        w <= w_queue[0];
        w_valid <= 1'b1;
      end else begin
        w_valid <= 1'b0;
      end
    end

    busy = ar_valid && ar_queue.size() > 0;
    if (ar_valid && host_rsp.ar_ready) begin
      void'(ar_queue.pop_front());
      busy = 0;
    end
    if (!busy) begin
      if (ar_queue.size() > 0 && $urandom_range(99) < ar_rate) begin
        ar <= ar_queue[0];
        ar_valid <= 1'b1;
      end else begin
        ar_valid <= 1'b0;
      end
    end

    // Ready with long low stretches
    if (b_stall > 0) b_stall <= b_stall - 1;
    else if ($urandom_range(99) < stall_rate) b_stall <= 20 + $urandom_range(60);
    b_drop = ready_drop && host_rsp.b_valid && b_ready;
    b_ready <= (b_stall == 0) && ($urandom_range(99) < b_rate) && !b_drop;
    if (r_stall > 0) r_stall <= r_stall - 1;
    else if ($urandom_range(99) < stall_rate) r_stall <= 20 + $urandom_range(60);
    r_drop = ready_drop && host_rsp.r_valid && r_ready;
    r_ready <= (r_stall == 0) && ($urandom_range(99) < r_rate) && !r_drop;
  end

  // HANDSHAKE ACCOUNTING
  // Counts kept from the channel handshakes alone, independent of the open
  // burst lists, so a response offered twice or for a request never accepted
  // is seen even when its ID matches another open burst.
  int unsigned aw_taken = 0;
  int unsigned w_last_taken = 0;
  int unsigned b_taken = 0;
  int unsigned r_beats_owed = 0;
  int r_ready_drops = 0;  // RVALID high and RREADY low right after an R handshake
  int b_ready_drops = 0;
  int ar_while_r_held = 0;  // AR accepted while an R beat waits for RREADY
  int aw_while_b_held = 0;
  int ar_after_r_last = 0;  // AR accepted at the edge after the last beat of a read
  bit r_taken_q = 0;
  bit b_taken_q = 0;
  bit r_last_taken_q = 0;

  always @(posedge clk) begin
    if (!rst_n) begin
      aw_taken = 0;
      w_last_taken = 0;
      b_taken = 0;
      r_beats_owed = 0;
      r_taken_q = 0;
      b_taken_q = 0;
      r_last_taken_q = 0;
    end else begin
      if (host_rsp.r_valid && r_beats_owed == 0) fail("RVALID with no read open");
      if (host_rsp.b_valid && (aw_taken == b_taken || w_last_taken == b_taken)) begin
        fail("BVALID with no write open");
      end

      if (r_taken_q && host_rsp.r_valid && !r_ready) r_ready_drops++;
      if (b_taken_q && host_rsp.b_valid && !b_ready) b_ready_drops++;
      if (ar_valid && host_rsp.ar_ready && host_rsp.r_valid && !r_ready) ar_while_r_held++;
      if (aw_valid && host_rsp.aw_ready && host_rsp.b_valid && !b_ready) aw_while_b_held++;
      if (ar_valid && host_rsp.ar_ready && r_last_taken_q) ar_after_r_last++;

      if (ar_valid && host_rsp.ar_ready) r_beats_owed += int'(ar.len) + 1;
      if (host_rsp.r_valid && r_ready && r_beats_owed != 0) r_beats_owed--;
      if (aw_valid && host_rsp.aw_ready) aw_taken++;
      if (w_valid && host_rsp.w_ready && w.last) w_last_taken++;
      if (host_rsp.b_valid && b_ready) b_taken++;
      r_taken_q = host_rsp.r_valid && r_ready;
      b_taken_q = host_rsp.b_valid && b_ready;
      r_last_taken_q = host_rsp.r_valid && r_ready && host_rsp.r.last;
    end
  end

  // B AND R CHECKS
  always @(posedge clk) begin
    if (rst_n && host_rsp.b_valid && b_ready) begin
      int index;
      index = -1;
      foreach (wr_open[i]) begin
        if (wr_open[i].ax.id == host_rsp.b.id) begin
          index = i;
          break;
        end
      end
      if (index < 0) begin
        fail($sformatf("B with id %0d and no open write", host_rsp.b.id));
      end else begin
        wr_burst item;
        item = wr_open[index];
        item.got_resp = host_rsp.b.resp;
        item.done = 1;
        if (item.got_resp != item.exp_resp) begin
          fail($sformatf(
               "write %0d addr %h len %0d size %0d burst %0d: B %0d, expected %0d",
               item.serial,
               item.ax.addr,
               item.ax.len,
               item.ax.size,
               item.ax.burst,
               item.got_resp,
               item.exp_resp
               ));
        end
        wr_open.delete(index);
        b_count++;
        b_resp_count[host_rsp.b.resp]++;
      end
    end

    if (rst_n && host_rsp.r_valid && r_ready) begin
      int index;
      index = -1;
      foreach (rd_open[i]) begin
        if (rd_open[i].ax.id == host_rsp.r.id) begin
          index = i;
          break;
        end
      end
      if (index < 0) begin
        fail($sformatf("R with id %0d and no open read", host_rsp.r.id));
      end else begin
        rd_burst item;
        int beat;
        bit [63:0] mask64;
        item   = rd_open[index];
        beat   = item.got_data.size();
        mask64 = 0;
        for (int b = 0; b < 8; b++) if (item.exp_mask[beat][b]) mask64[8*b+:8] = 8'hff;
        r_resp_count[host_rsp.r.resp]++;
        item.got_data.push_back(host_rsp.r.data);
        item.got_resp.push_back(host_rsp.r.resp);
        if (host_rsp.r.resp != item.exp_resp[beat]) begin
          fail($sformatf(
               "read %0d beat %0d addr %h: resp %0d, expected %0d",
               item.serial,
               beat,
               beat_address(
                   item.ax, beat
               ),
               host_rsp.r.resp,
               item.exp_resp[beat]
               ));
        end else if (item.check_data && item.exp_resp[beat] == Okay &&
                     ((host_rsp.r.data ^ item.exp_data[beat]) & mask64) != 0) begin
          fail($sformatf(
               "read %0d beat %0d addr %h size %0d: data %h, expected %h mask %h",
               item.serial,
               beat,
               beat_address(
                   item.ax, beat
               ),
               item.ax.size,
               host_rsp.r.data,
               item.exp_data[beat],
               item.exp_mask[beat]
               ));
        end
        if (host_rsp.r.last != (beat == int'(item.ax.len))) begin
          fail($sformatf(
               "read %0d: RLAST %0d on beat %0d of %0d",
               item.serial,
               host_rsp.r.last,
               beat,
               item.ax.len + 1
               ));
        end
        if (beat == int'(item.ax.len)) begin
          item.done = 1;
          rd_open.delete(index);
          r_count++;
        end
      end
    end
  end

  // SYSTEM PORT MODEL
  // Stands in for mz_tcm: same-cycle grant at a random rate, in-order
  // responses after a random latency, and the region states.
  byte unsigned tcm_itcm[Region4Limit];
  byte unsigned tcm_dtcm[mz_host_model_pkg::DtcmBytes];
  int tcm_region[NumRegions];

  // Rows the system-port model answers with SLVERR, to check that the host
  // passes such errors on
  localparam int unsigned PoisonLo = 32'h0010_0f00;
  localparam int unsigned PoisonHi = 32'h0010_0f40;

  int poison_hits = 0;
  int region_delay = 1;
  int sys_slow_rate = 10;  // percent of requests with a latency of up to 13 cycles
  int sys_latency_max = 2;
  int region_pending_at[NumRegions] = '{default: -1};
  int region_pending_state[NumRegions];
  row_write_t itcm_writes[$];
  int sys_requests = 0;

  typedef struct {
    int unsigned due;
    block_t data;
    mz_axi_resp_e resp;
  } sys_pending_t;
  sys_pending_t sys_pending[$];

  always_comb begin
    for (int r = 0; r < NumRegions; r++) region_state[r] = mz_region_state_e'(tcm_region[r]);
  end

  always @(posedge clk) begin
    sys_gnt_en <= $urandom_range(99) < gnt_rate;
    if (!rst_n) begin
      // mz_tcm is in the system reset domain as well
      sys_rvalid <= 1'b0;
      sys_pending.delete();
      foreach (tcm_region[r]) begin
        tcm_region[r] <= Loading;
        region_pending_at[r] = -1;
      end
      if (sys_req.valid) fail("system port request during reset");
    end else begin
      if (sys_req.valid && sys_rsp.gnt) begin
        sys_pending_t item;
        int unsigned base;
        int region;
        bit is_itcm;
        bit is_dtcm;
        base = {sys_req.addr[31:4], 4'h0};
        region = -1;
        is_itcm = base < Region4Limit;
        is_dtcm = base >= mz_host_model_pkg::DtcmBase && base < mz_host_model_pkg::DtcmBase + mz_host_model_pkg::DtcmBytes;
        sys_requests++;
        item.resp = AxiRespOkay;
        item.data = '0;
        if (sys_req.src != SysSrcHost) fail("system port request with a wrong source");
        if (sys_req.addr[3:0] != 0) fail("system port address not row aligned");
        if (is_itcm)
          region = (base < mz_host_model_pkg::Region4Base) ? int'(base / ItcmRegionBytes) : 4;
        if (!is_itcm && !is_dtcm) begin
          fail($sformatf("system port request to %h", sys_req.addr));
          item.resp = AxiRespDecerr;
        end else if (is_dtcm && base >= PoisonLo && base < PoisonHi) begin
          item.resp = AxiRespSlverr;
          poison_hits++;
        end else if (sys_req.we) begin
          if (is_itcm) itcm_writes.push_back('{addr: base, be: sys_req.be});
          if (is_itcm && tcm_region[region] != Loading) begin
            // No commit runs with ITCM writes in flight here, so the host
            // must have stopped this write itself.
            fail($sformatf(
                 "host sent a write to %h in region %0d, which is not LOADING", sys_req.addr, region
                 ));
            item.resp = AxiRespSlverr;
          end else begin
            for (int b = 0; b < 16; b++) begin
              if (sys_req.be[b]) begin
                if (is_itcm) tcm_itcm[base+b] = sys_req.wdata[8*b+:8];
                else tcm_dtcm[base+b-mz_host_model_pkg::DtcmBase] = sys_req.wdata[8*b+:8];
              end
            end
          end
        end else begin
          for (int b = 0; b < 16; b++) begin
            item.data[8*b+:8] = is_itcm ? tcm_itcm[base+b] : tcm_dtcm[base+b-mz_host_model_pkg::DtcmBase];
          end
        end
        item.due = cycle + 1 + (($urandom_range(99) < sys_slow_rate) ? $urandom_range(12) :
                                $urandom_range(sys_latency_max));
        sys_pending.push_back(item);
      end
      if (sys_pending.size() > 0 && sys_pending[0].due <= cycle) begin
        sys_rvalid <= 1'b1;
        sys_rdata  <= sys_pending[0].data;
        sys_resp   <= sys_pending[0].resp;
        void'(sys_pending.pop_front());
      end else begin
        sys_rvalid <= 1'b0;
        sys_rdata  <= 'x;
      end

      // region requests from the sequencer
      if (region_set) begin
        if (region_set_idx >= NumRegions) fail("region request with a bad index");
        else begin
          region_pending_at[region_set_idx] = cycle + region_delay;
          region_pending_state[region_set_idx] = int'(region_set_state);
        end
      end
      for (int r = 0; r < NumRegions; r++) begin
        if (region_pending_at[r] >= 0 && region_pending_at[r] <= cycle) begin
          tcm_region[r] <= region_pending_state[r];
          region_pending_at[r] = -1;
        end
      end
    end
  end

  // CORE-SIDE MONITORS
  int boot_count = 0;
  addr_t last_boot_pc;
  int flush_count[NumRegions];
  int set_count[NumRegions];
  int core_reset_cycles = 0;

  always @(posedge clk) begin
    if (rst_n) begin
      if (boot) begin
        boot_count++;
        last_boot_pc = boot_pc;
      end
      if (flush_region) flush_count[flush_region_idx]++;
      if (region_set) set_count[region_set_idx]++;
      if (!core_rst_n) core_reset_cycles++;
      if (wr_open.size() == 0 && !creg_req.valid && ap_irq !== model.ap_irq())
        fail($sformatf("ap_irq_o %0d, expected %0d", ap_irq, model.ap_irq()));
      if (wr_open.size() == 0 && !creg_req.valid && a2d_pending !== model.a2d_pending) begin
        fail($sformatf("a2d_pending_o %h, expected %h", a2d_pending, model.a2d_pending));
      end
    end else begin
      if (host_rsp.aw_ready || host_rsp.w_ready || host_rsp.ar_ready) begin
        fail("a ready is high during reset");
      end
      if (host_rsp.b_valid || host_rsp.r_valid) fail("a response is valid during reset");
    end
  end

  // DIRECTED HELPERS
  task automatic wait_cycles(int n);
    repeat (n) @(posedge clk);
  endtask

  // Inputs and backdoor state change away from the clock edge
  task automatic set_core(bit running, bit idle, addr_t pc);
    @(negedge clk);
    core_running = running;
    core_idle = idle;
    committed_pc = pc;
    model.in_running = running;
    model.committed_pc = pc;
  endtask

  task automatic set_region(int region, int state);
    @(negedge clk);
    region_pending_at[region] = cycle;
    region_pending_state[region] = state;
    model.region_state[region] = state;
    @(posedge clk);
  endtask

  task automatic wait_idle();
    while (wr_open.size() != 0 || rd_open.size() != 0 || random_writes_left > 0 ||
           random_reads_left > 0) begin
      @(posedge clk);
    end
  endtask

  function automatic mz_axi64_ax_t make_ax(bit [31:0] addr, int size, int len,
                                           mz_axi_burst_e burst);
    mz_axi64_ax_t ax = '0;
    ax.id = 8'($urandom_range(15));
    ax.addr = addr;
    ax.size = 3'(size);
    ax.len = 8'(len);
    ax.burst = burst;
    return ax;
  endfunction

  task automatic write_burst(mz_axi64_ax_t ax, bit [63:0] data[$], bit [7:0] strb[$],
                             output bit [1:0] resp);
    wr_burst item;
    int unsigned lo;
    int unsigned hi;
    footprint(ax, lo, hi);
    while (conflicts(lo, hi, 1'b1)) @(posedge clk);
    item = issue_write(ax, data, strb);
    while (!item.done) @(posedge clk);
    resp = item.got_resp;
  endtask

  task automatic read_burst(mz_axi64_ax_t ax, bit check_data, output rd_burst item);
    int unsigned lo;
    int unsigned hi;
    footprint(ax, lo, hi);
    while (conflicts(lo, hi, 1'b0)) @(posedge clk);
    item = issue_read(ax, check_data);
    while (!item.done) @(posedge clk);
  endtask

  task automatic write32(bit [31:0] addr, bit [31:0] value, output bit [1:0] resp);
    bit [63:0] data[$];
    bit [ 7:0] strb[$];
    data.push_back({value, value});
    strb.push_back(addr[2] ? 8'hf0 : 8'h0f);
    write_burst(make_ax(addr, 2, 0, AxiBurstIncr), data, strb, resp);
  endtask

  task automatic reg_write(bit [15:0] offset, bit [31:0] value);
    bit [1:0] resp;
    write32(RegBase + offset, value, resp);
    if (resp != Okay) fail($sformatf("register write %h: resp %0d", offset, resp));
  endtask

  // Register read without the model compare, for registers that change
  task automatic reg_read(bit [15:0] offset, output bit [31:0] value);
    rd_burst item;
    read_burst(make_ax(RegBase + offset, 2, 0, AxiBurstIncr), 1'b0, item);
    value = offset[2] ? item.got_data[0][63:32] : item.got_data[0][31:0];
    if (item.got_resp[0] != Okay)
      fail($sformatf("register read %h: resp %0d", offset, item.got_resp[0]));
  endtask

  task automatic creg_access(bit we, bit [15:0] offset, bit [31:0] wdata, output bit [31:0] rdata,
                             output bit err);
    @(posedge clk);
    creg_req <= '{valid: 1'b1, we: we, offset: offset, wdata: wdata};
    @(posedge clk);
    rdata = creg_rsp.rdata;
    err   = creg_rsp.err;
    creg_req <= '0;
  endtask

  // COMMANDS
  // Every command that ends gives one cmd_ended_o pulse, after its CMD write
  // and before the first status read with BUSY clear. Nothing else pulses.
  int unsigned cmd_end_pulses = 0;
  int unsigned cmd_end_expected = 0;

  always @(negedge clk) begin
    if (cmd_ended === 1'b1) cmd_end_pulses++;
    else if (rst_n && cmd_ended !== 1'b0) fail("cmd_ended_o unknown");
  end

  task automatic command_ended(string name, int unsigned pulses_before);
    cmd_end_expected++;
    if (cmd_end_pulses != pulses_before + 1)
      fail($sformatf("%s: %0d cmd_ended_o pulses, expected one", name, cmd_end_pulses - pulses_before));
  endtask

  task automatic run_command(bit [31:0] code, bit [31:0] arg0, bit [31:0] arg1, bit [31:0] arg2,
                             string name);
    bit [31:0] status;
    int expected;
    int polls = 0;
    int unsigned pulses_before = cmd_end_pulses;
    reg_write(16'h014, arg0);
    reg_write(16'h018, arg1);
    reg_write(16'h01c, arg2);
    expected = model.command_write(code);
    reg_write(16'h010, code);
    do begin
      reg_read(16'h020, status);
      polls++;
      if (polls > 2000) $fatal(1, "%s: command never ends", name);
    end while (status[0]);
    command_ended(name, pulses_before);
    model.command_end(expected);
    if (itcm_ways != 2'(model.itcm_ways))
      fail($sformatf("%s: way count %0d, model %0d", name, itcm_ways, model.itcm_ways));
    if (status[1] != 1'b1 || status[2] != 1'b0 || int'(status[15:8]) != expected) begin
      fail($sformatf("%s: CMD_STATUS %h, expected DONE and ERR %0d", name, status, expected));
    end else begin
      $display("cycle %0d: %s ended with ERR %0d", cycle, name, expected);
    end
  endtask

  task automatic check_reg(bit [15:0] offset, string name);
    bit [31:0] value;
    reg_read(offset, value);
    if (value != model.host_reg_read(offset)) begin
      fail($sformatf("%s reads %h, expected %h", name, value, model.host_reg_read(offset)));
    end
  endtask

  // ITCM row writes expected from one burst, by the merge rule
  function automatic void expected_rows(mz_axi64_ax_t ax, bit [7:0] strb[$],
                                        ref row_write_t rows[$]);
    rows.delete();
    for (int i = 0; i <= int'(ax.len); i++) begin
      bit [31:0] a = beat_address(ax, i);
      bit [31:0] row = {a[31:4], 4'h0};
      if (ax.size == 3 && ax.burst != AxiBurstFixed && !a[3] && i < int'(ax.len) && beat_address(
              ax, i + 1
          ) == a + 8) begin
        rows.push_back('{addr: row, be: {strb[i+1], strb[i]}});
        i++;
      end else begin
        rows.push_back('{addr: row, be: a[3] ? {strb[i], 8'h00} : {8'h00, strb[i]}});
      end
    end
  endfunction

  task automatic merge_case(mz_axi64_ax_t ax, string name);
    bit [63:0] data[$];
    bit [7:0] strb[$];
    bit [1:0] resp;
    row_write_t rows[$];
    for (int i = 0; i <= int'(ax.len); i++) begin
      data.push_back({$urandom(), $urandom()});
      strb.push_back(random_strobe(beat_address(ax, i), int'(ax.size)) | (($urandom_range(1
                     ) == 0) ? 8'h00 : 8'hff) & ((ax.size == 3) ? 8'hff : 8'h00));
    end
    expected_rows(ax, strb, rows);
    itcm_writes.delete();
    write_burst(ax, data, strb, resp);
    if (resp != Okay) fail($sformatf("%s: resp %0d", name, resp));
    if (itcm_writes.size() != rows.size()) begin
      fail($sformatf("%s: %0d row writes, expected %0d", name, itcm_writes.size(), rows.size()));
    end else begin
      foreach (rows[i]) begin
        if (itcm_writes[i] != rows[i]) begin
          fail($sformatf(
               "%s: row write %0d at %h be %h, expected %h be %h",
               name,
               i,
               itcm_writes[i].addr,
               itcm_writes[i].be,
               rows[i].addr,
               rows[i].be
               ));
        end
      end
    end
  endtask

  // MEMORY COMPARE
  task automatic compare_memories(string when);
    int mismatches = 0;
    for (int unsigned a = 0; a < Region4Limit; a++) begin
      if (model.itcm[a] != tcm_itcm[a]) begin
        if (mismatches < 5)
          fail($sformatf("%s: ITCM byte %h is %h, expected %h", when, a, tcm_itcm[a], model.itcm[a]
               ));
        mismatches++;
      end
    end
    for (int unsigned a = 0; a < mz_host_model_pkg::DtcmBytes; a++) begin
      if (model.dtcm[a] != tcm_dtcm[a]) begin
        if (mismatches < 5)
          fail($sformatf(
               "%s: DTCM byte %h is %h, expected %h",
               when,
               mz_host_model_pkg::DtcmBase + a,
               tcm_dtcm[a],
               model.dtcm[a]
               ));
        mismatches++;
      end
    end
    $display("cycle %0d: memory compare %s, %0d mismatching bytes", cycle, when, mismatches);
  endtask

  // SYSTEM RESET
  task automatic system_reset(int hold_cycles);
    @(negedge clk);
    rst_n = 1'b0;
    aw_queue.delete();
    w_queue.delete();
    ar_queue.delete();
    wr_open.delete();
    rd_open.delete();
    random_writes_left = 0;
    random_reads_left  = 0;
    creg_req <= '0;
    model.reset();
    model.poison_lo = PoisonLo;
    model.poison_hi = PoisonHi;
    model.itcm = tcm_itcm;
    model.dtcm = tcm_dtcm;
    model.in_running = core_running;
    model.in_wfi = core_wfi;
    model.committed_pc = committed_pc;
    repeat (hold_cycles) @(posedge clk);
  endtask

  // Offer transfers while still in reset, release, and check that they
  // complete with the right results.
  task automatic release_with_traffic(string name);
    bit [63:0] data[$];
    bit [7:0] strb[$];
    wr_burst write_reg;
    wr_burst write_dtcm;
    rd_burst read_reg;
    rd_burst read_dtcm;
    int start;
    data.push_back(64'h1234_5678_9abc_def0);
    strb.push_back(8'hff);
    write_reg = issue_write(make_ax(RegBase + 32'h088, 3, 0, AxiBurstIncr), data, strb);
    data[0] = {$urandom(), $urandom()};
    write_dtcm =
        issue_write(make_ax(mz_host_model_pkg::DtcmBase + 32'h40, 3, 0, AxiBurstIncr), data, strb);
    read_reg = issue_read(make_ax(RegBase + 32'h008, 3, 0, AxiBurstIncr), 1'b1);
    read_dtcm = issue_read(make_ax(mz_host_model_pkg::DtcmBase + 32'h80, 3, 1, AxiBurstIncr), 1'b1);
    aw_rate = 100;
    w_rate = 100;
    ar_rate = 100;
    @(posedge clk);
    @(negedge clk);
    if (!aw_valid || !w_valid || !ar_valid) fail($sformatf("%s: transfers not offered", name));
    rst_n = 1'b1;
    start = cycle;
    fork
      begin
        // The readies are flops that rise at the first edge after release
        @(posedge clk);
        @(posedge clk);
        if (aw_valid && host_rsp.aw_ready && w_valid && host_rsp.w_ready && ar_valid &&
            host_rsp.ar_ready) begin
          $display("cycle %0d: %s, AW, W and AR offered at release accepted in the first cycle",
                   cycle, name);
        end else begin
          fail($sformatf("%s: AW, W or AR offered at release not accepted in the first cycle", name
               ));
        end
      end
    join_none
    while (!(write_reg.done && write_dtcm.done && read_reg.done && read_dtcm.done)) begin
      @(posedge clk);
      if (cycle - start > 200) begin
        fail($sformatf("%s: transfers offered at release did not complete", name));
        break;
      end
    end
    $display("cycle %0d: %s, transfers offered at release done in %0d cycles", cycle, name,
             cycle - start);
    aw_rate = 70;
    w_rate  = 70;
    ar_rate = 70;
  endtask

  // TEST
  initial begin
    static int unsigned seed = 1;
    static int num_bursts = 3000;
    bit [1:0] resp;
    bit [31:0] value;
    bit err;
    rd_burst item;
    bit [63:0] data[$];
    bit [7:0] strb[$];
    static
    bit [15:0]
    core_reserved[8] = '{16'h000, 16'h010, 16'h040, 16'h050, 16'h100, 16'h200, 16'h1000, 16'hfffc};

    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("bursts=%d", num_bursts));
    void'($urandom(seed));
    $display("tb_mz_host: seed %0d, %0d random bursts each way", seed, num_bursts);

    for (int unsigned a = 0; a < Region4Limit; a++) model.itcm[a] = 8'($urandom());
    for (int unsigned a = 0; a < mz_host_model_pkg::DtcmBytes; a++) model.dtcm[a] = 8'($urandom());
    tcm_itcm = model.itcm;
    tcm_dtcm = model.dtcm;
    model.poison_lo = PoisonLo;
    model.poison_hi = PoisonHi;

    // POWER-ON RESET WITH TRANSFERS OFFERED
    rst_n = 1'b0;
    repeat (8) @(posedge clk);
    release_with_traffic("power-on reset");
    // HALTED is a debugger halt, so a held core reads 0 in every bit
    reg_read(16'h004, value);
    if (value != 0) fail($sformatf("CORE_STATUS after power-on reset reads %h, expected 0", value));

    // BOOT
    for (int block = 0; block < 16; block++) begin
      data.delete();
      strb.delete();
      for (int i = 0; i < 16; i++) begin
        data.push_back({$urandom(), $urandom()});
        strb.push_back(8'hff);
      end
      itcm_writes.delete();
      write_burst(make_ax(block * 128, 3, 15, AxiBurstIncr), data, strb, resp);
      if (resp != Okay) fail($sformatf("boot image block %0d: resp %0d", block, resp));
      if (itcm_writes.size() != 8)
        fail($sformatf("boot block %0d: %0d row writes, expected 8", block, itcm_writes.size()));
      foreach (itcm_writes[i]) if (itcm_writes[i].be != 16'hffff) fail("boot row not full");
    end
    read_burst(make_ax(0, 3, 255, AxiBurstIncr), 1'b1, item);
    run_command(OvlCommit, 0, 0, 0, "OVL_COMMIT region=0");
    check_reg(16'h024, "REGION_STATE");
    if (flush_count[0] != 1) fail($sformatf("region 0 flushed %0d times", flush_count[0]));
    if (set_count[0] != 2) fail($sformatf("region 0 set %0d times", set_count[0]));
    reg_write(16'h008, 32'h0000_0103);
    check_reg(16'h008, "BOOT_PC");
    reg_write(16'h000, 32'h1);
    model.write_run();
    wait_cycles(4);
    if (boot_count != 1 || last_boot_pc != 32'h100) begin
      fail($sformatf("boot pulses %0d, pc %h", boot_count, last_boot_pc));
    end
    set_core(1'b1, 1'b1, 32'h0);
    check_reg(16'h000, "CORE_CTRL");
    check_reg(16'h004, "CORE_STATUS");
    reg_write(16'h000, 32'h1);
    wait_cycles(4);
    if (boot_count != 1) fail("RUN while running started the core again");
    write32(32'h40, 32'hdead_beef, resp);
    if (resp != Slverr) fail($sformatf("write to a LIVE region: resp %0d", resp));

    // COMMAND CHECKS
    set_core(1'b1, 1'b1, 32'h0000_0200);
    run_command(0, 0, 0, 0, "CMD 0");
    run_command(9, 0, 0, 0, "CMD 9");
    run_command(32'h1ff, 0, 0, 0, "CMD 0x1ff");
    run_command(OvlCommit, 5, 0, 0, "OVL_COMMIT region=5");
    run_command(OvlCommit, 4, 0, 0, "OVL_COMMIT region=4");
    run_command(OvlCommit, 0, 0, 0, "OVL_COMMIT region=0 again");
    run_command(OvlLoad, 1, 32'h8040_0000, 32'h8000, "OVL_LOAD region=1");
    run_command(OvlLoad, 1, 32'h8040_0000, 32'h8010, "OVL_LOAD len too long");
    run_command(OvlLoad, 1, 32'h8040_0008, 32'h100, "OVL_LOAD src unaligned");
    run_command(OvlLoad, 1, 32'h8040_0000, 32'h18, "OVL_LOAD len unaligned");
    run_command(OvlLoad, 0, 32'h8040_0000, 32'h100, "OVL_LOAD region of the PC");
    run_command(OvlLoad, 32'h100, 32'h8040_0000, 32'h100, "OVL_LOAD region=256");
    run_command(Repart, 4, 0, 0, "REPART 4");
    run_command(Repart, 2, 0, 0, "REPART 2");
    run_command(Repart, 2, 0, 0, "REPART 2 again");
    run_command(Repart, 3, 0, 0, "REPART 3");
    set_core(1'b1, 1'b1, 32'h0002_4010);
    run_command(Repart, 1, 0, 0, "REPART 1 with the PC in region 4");
    set_core(1'b1, 1'b1, 32'h0000_0200);
    run_command(Repart, 1, 0, 0, "REPART 1");
    run_command(Repart, 0, 0, 0, "REPART 0");
    run_command(Repart, 2, 0, 0, "REPART 2 from none");
    run_command(MpuCommit, 2, 0, 0, "MPU_COMMIT 2");
    run_command(MpuCommit, 1, 0, 0, "MPU_COMMIT 1");
    run_command(DmaAbort, 8, 0, 0, "DMA_ABORT 8");
    run_command(DmaAbort, 7, 0, 0, "DMA_ABORT 7");
    check_reg(16'h010, "CMD");
    if (dma_starts != 1 || dma_aborts != 1)
      fail($sformatf("overlay starts %0d and aborts %0d, expected one each", dma_starts, dma_aborts));
    run_command(OvlCommit, 1, 0, 0, "OVL_COMMIT region=1 after the abort");
    check_reg(16'h024, "REGION_STATE");

    // COMMAND REFUSED WHILE BUSY
    // Region 3 is sealed behind the host's back, as a finished transfer
    // would, and the region update is slowed to keep the commit busy.
    set_region(3, Sealed);
    region_delay = 150;
    reg_write(16'h014, 3);
    begin
      int expected;
      int unsigned pulses_before;
      pulses_before = cmd_end_pulses;
      expected = model.command_write(OvlCommit);
      reg_write(16'h010, OvlCommit);
      reg_read(16'h020, value);
      if (value[0] != 1'b1) fail($sformatf("OVL_COMMIT region=3 not busy: %h", value));
      reg_write(16'h010, DmaAbort);
      void'(model.command_write(DmaAbort));
      reg_read(16'h020, value);
      if (value[2:0] != 3'b101 || value[15:8] != 0) begin
        fail($sformatf("refused command: CMD_STATUS %h, expected BUSY and REFUSED", value));
      end
      check_reg(16'h010, "CMD during a refused write");
      if (cmd_end_pulses != pulses_before) fail("cmd_ended_o pulse for a refused write");
      do reg_read(16'h020, value); while (value[0]);
      command_ended("OVL_COMMIT region=3 after a refused write", pulses_before);
      model.command_end(expected);
      if (value[2:0] != 3'b110 || value[15:8] != 0) begin
        fail($sformatf("commit after refusal: CMD_STATUS %h, expected DONE and REFUSED", value));
      end
      if (set_count[3] != 1) fail($sformatf("sealed region 3 set %0d times", set_count[3]));
      check_reg(16'h024, "REGION_STATE");
    end
    region_delay = 1;
    run_command(MpuCommit, 0, 0, 0, "MPU_COMMIT 0 clears REFUSED");
    check_reg(16'h020, "CMD_STATUS");

    // Region 1 stays SEALED and region 2 LOADING for the random phase
    set_region(1, Sealed);

    // ITCM PAIR MERGE
    merge_case(make_ax(32'h0001_0000, 3, 15, AxiBurstIncr), "INCR 16x8 aligned");
    merge_case(make_ax(32'h0001_0108, 3, 6, AxiBurstIncr), "INCR 7x8 odd start");
    merge_case(make_ax(32'h0001_0208, 3, 3, AxiBurstWrap), "WRAP 4x8 from byte 8");
    merge_case(make_ax(32'h0001_0310, 3, 7, AxiBurstWrap), "WRAP 8x8 from byte 16");
    merge_case(make_ax(32'h0001_0400, 3, 3, AxiBurstFixed), "FIXED 4x8");
    merge_case(make_ax(32'h0001_0500, 2, 7, AxiBurstIncr), "INCR 8x4");
    merge_case(make_ax(32'h0001_0600, 3, 0, AxiBurstIncr), "single 8");

    // MAILBOX
    reg_write(16'h094, 32'hcafe_0005);
    reg_write(16'h040, 32'h0000_0020);
    wait_cycles(2);
    creg_access(1'b0, 16'h094, 0, value, err);
    if (err || value != 32'hcafe_0005)
      fail($sformatf("core read of A2D_MSG[5]: %h err %0d", value, err));
    creg_access(1'b0, 16'h044, 0, value, err);
    if (err || value != 32'h20) fail($sformatf("core read of A2D_PENDING: %h err %0d", value, err));
    creg_access(1'b1, 16'h044, 32'h20, value, err);
    void'(model.core_reg_write(16'h044, 32'h20));
    creg_access(1'b1, 16'h0c8, 32'h5555_aaaa, value, err);
    void'(model.core_reg_write(16'h0c8, 32'h5555_aaaa));
    creg_access(1'b1, 16'h048, 32'h4, value, err);
    void'(model.core_reg_write(16'h048, 32'h4));
    creg_access(1'b1, 16'h080, 32'h1, value, err);  // read-only from the core
    if (err) fail("core write of A2D_MSG[0] flagged");
    wait_cycles(2);
    check_reg(16'h04c, "D2A_PENDING");
    check_reg(16'h0c8, "D2A_MSG[2]");
    check_reg(16'h080, "A2D_MSG[0]");
    reg_write(16'h050, 32'h4);
    wait_cycles(2);
    if (!ap_irq) fail("ap_irq_o low with an enabled doorbell pending");
    reg_write(16'h04c, 32'h4);
    wait_cycles(2);
    foreach (model.d2a_msg[n]) begin
      bit [15:0] offset;
      offset = 16'h0c0 + 16'(4 * n);
      creg_access(1'b0, offset, 0, value, err);
      if (err || value != model.d2a_msg[n]) fail($sformatf("core read of D2A_MSG[%0d]", n));
    end
    // Unaligned 64-bit register reads transfer only the upper lane
    read_burst(make_ax(RegBase + 32'h04c, 3, 0, AxiBurstIncr), 1'b1, item);
    if (item.got_resp[0] != Okay) fail("unaligned read of D2A_PENDING not OKAY");
    read_burst(make_ax(RegBase + 32'h02c, 3, 0, AxiBurstIncr), 1'b1, item);
    if (item.got_resp[0] != Slverr) fail("unaligned read of reserved 0x02c not SLVERR");
    read_burst(make_ax(RegBase + 32'h028, 3, 0, AxiBurstIncr), 1'b1, item);
    if (item.got_resp[0] != Slverr) fail("read of ITCM_WAYS and reserved 0x02c not SLVERR");
    read_burst(make_ax(RegBase + 32'h04e, 1, 0, AxiBurstIncr), 1'b1, item);
    if (item.got_resp[0] != Okay) fail("halfword read of D2A_PENDING not OKAY");

    // A doorbell set by the host while the core clears it in every cycle
    // must still be seen for a cycle, so no doorbell is lost.
    begin
      int seen;
      seen = 0;
      @(posedge clk);
      creg_req <= '{valid: 1'b1, we: 1'b1, offset: 16'h044, wdata: 32'h2};
      fork
        reg_write(16'h040, 32'h2);
        repeat (60) begin
          @(posedge clk);
          if (a2d_pending[1]) seen++;
        end
      join
      creg_req <= '0;
      void'(model.core_reg_write(16'h044, 32'h2));
      wait_cycles(2);
      if (seen != 1) fail($sformatf("doorbell set during a clear seen for %0d cycles", seen));
    end

    // IDENTITY AND DMA CHANNEL VIEW
    check_reg(16'h030, "ID");
    check_reg(16'h034, "CONFIG");
    reg_write(16'h030, 32'h1234_5678);
    check_reg(16'h030, "ID after a host write");
    creg_access(1'b0, 16'h030, 0, value, err);
    if (err || value != IdValue) fail($sformatf("core read of ID: %h err %0d", value, err));
    creg_access(1'b0, 16'h034, 0, value, err);
    if (err || value != ConfigValue) fail($sformatf("core read of CONFIG: %h err %0d", value, err));
    for (int round = 0; round < 4; round++) begin
      for (int c = 0; c < DmaChannels; c++) begin
        model.dma_status[c] = $urandom();
        model.dma_bytes[c] = $urandom();
      end
      wait_cycles(2);
      for (int c = 0; c < DmaChannels; c++) begin
        check_reg(16'h200 + 16'(8 * c), $sformatf("DMA_STATUS[%0d]", c));
        check_reg(16'h204 + 16'(8 * c), $sformatf("DMA_BYTES[%0d]", c));
      end
    end
    read_burst(make_ax(RegBase + 32'h238, 3, 1, AxiBurstIncr), 1'b1, item);
    if (item.got_resp[0] != Okay || item.got_resp[1] != Slverr)
      fail("read across the end of the DMA channel view not OKAY then SLVERR");

    foreach (core_reserved[i]) begin
      bit expected_err;
      creg_access(1'b0, core_reserved[i], 0, value, err);
      void'(model.core_reg_read(core_reserved[i], expected_err));
      if (err != expected_err || !err) begin
        fail($sformatf("core access to %h: err %0d", core_reserved[i], err));
      end
    end

    // RANDOM TRAFFIC WITH A SYSTEM RESET IN THE MIDDLE
    random_writes_left = num_bursts / 2;
    random_reads_left  = num_bursts / 2;
    wait_idle();
    $display("cycle %0d: first random half done, %0d B and %0d R bursts so far", cycle, b_count,
             r_count);
    compare_memories("after the first half");

    random_writes_left = num_bursts / 2;
    random_reads_left  = num_bursts / 2;
    wait_cycles(400 + $urandom_range(200));
    $display("cycle %0d: system reset with %0d writes and %0d reads open", cycle, wr_open.size(),
             rd_open.size());
    system_reset(6);
    release_with_traffic("mid-traffic reset");
    set_core(1'b0, 1'b1, 32'h0);
    check_reg(16'h000, "CORE_CTRL after reset");
    check_reg(16'h004, "CORE_STATUS after reset");
    reg_read(16'h004, value);
    if (value != 0)
      fail($sformatf("CORE_STATUS after the system reset reads %h, expected 0", value));
    check_reg(16'h024, "REGION_STATE after reset");

    // Boot again, then run the second half with every channel busy
    run_command(OvlCommit, 0, 0, 0, "OVL_COMMIT region=0 after reset");
    set_region(1, Sealed);
    set_region(3, Sealed);
    random_writes_left = num_bursts;
    random_reads_left = num_bursts;
    stall_rate = 1;
    wait_idle();
    compare_memories("after the second half");

    // FULL RATE
    aw_rate = 100;
    w_rate = 100;
    ar_rate = 100;
    b_rate = 100;
    r_rate = 100;
    gnt_rate = 100;
    stall_rate = 0;
    sys_slow_rate = 0;
    sys_latency_max = 0;
    begin
      int start;
      int beats;
      // A response stall drawn in the last phase runs for up to 80 cycles
      wait (b_stall == 0 && r_stall == 0);
      start = cycle;
      beats = 0;
      data.delete();
      strb.delete();
      for (int i = 0; i < 64; i++) begin
        data.push_back({$urandom(), $urandom()});
        strb.push_back(8'hff);
      end
      for (int n = 0; n < 8; n++) begin
        void'(issue_write(
            make_ax(
                mz_host_model_pkg::DtcmBase + 32'h1000 + n * 512, 3, 63, AxiBurstIncr
            ),
            data,
            strb
        ));
        void'(issue_read(make_ax(RegBase + 32'h080, 3, 63, AxiBurstFixed), 1'b1));
        beats += 128;
      end
      wait_idle();
      $display("cycle %0d: %0d beats of parallel DTCM writes and register reads in %0d cycles",
               cycle, beats, cycle - start);
      if (cycle - start > beats / 2 + 40) fail("parallel write and read traffic too slow");
    end
    compare_memories("at the end");

    // RESPONSE HANDSHAKES
    // Single-beat reads and writes back to back, with BREADY and RREADY low
    // in the cycle after every handshake and new requests offered while a
    // response waits.
    ready_drop = 1;
    begin
      automatic int drops_before = r_ready_drops + b_ready_drops;
      automatic int held_before = ar_while_r_held + aw_while_b_held;
      automatic int after_last_before = ar_after_r_last;
      static bit [15:0] read_offsets[4] = '{16'h04c, 16'h0c0, 16'h088, 16'h0fc};
      for (int n = 0; n < 64; n++) begin
        data.delete();
        strb.delete();
        data.push_back({$urandom(), $urandom()});
        strb.push_back(8'hff);
        void'(issue_write(
            make_ax(mz_host_model_pkg::DtcmBase + 32'h1800 + n * 8, 3, 0, AxiBurstIncr), data, strb
        ));
        void'(issue_read(make_ax(RegBase + read_offsets[n%4], 2, 0, AxiBurstIncr), 1'b1));
        void'(issue_read(
            make_ax(mz_host_model_pkg::DtcmBase + 32'h1c00 + n * 8, 3, 0, AxiBurstIncr), 1'b1
        ));
        if (n % 8 == 7) wait_cycles($urandom_range(3));
      end
      wait_idle();
      r_rate = 60;
      b_rate = 60;
      for (int n = 0; n < 64; n++) begin
        data.delete();
        strb.delete();
        data.push_back({$urandom(), $urandom()});
        strb.push_back(8'hff);
        void'(issue_write(
            make_ax(mz_host_model_pkg::DtcmBase + 32'h1800 + n * 8, 3, 0, AxiBurstIncr), data, strb
        ));
        void'(issue_read(make_ax(RegBase + read_offsets[n%4], 2, 0, AxiBurstIncr), 1'b1));
      end
      wait_idle();
      $display(
          "cycle %0d: directed handshakes, %0d ready drops, %0d requests during a held response, %0d AR after RLAST",
          cycle, r_ready_drops + b_ready_drops - drops_before,
          ar_while_r_held + aw_while_b_held - held_before, ar_after_r_last - after_last_before);
    end
    ready_drop = 0;
    r_rate = 100;
    b_rate = 100;
    $display(
        "cycle %0d: ready low after a handshake R %0d B %0d, AR during held R %0d, AW during held B %0d, AR after RLAST %0d",
        cycle, r_ready_drops, b_ready_drops, ar_while_r_held, aw_while_b_held, ar_after_r_last);
    if (r_ready_drops == 0 || b_ready_drops == 0 || ar_while_r_held == 0 || aw_while_b_held == 0 ||
        ar_after_r_last == 0) begin
      fail("a response handshake case was never reached");
    end
    compare_memories("after the response handshakes");

    // CORE RESET SEQUENCE
    reg_write(16'h000, 32'h1);
    model.write_run();
    wait_cycles(4);
    set_core(1'b1, 1'b0, 32'h0);
    core_reset_cycles = 0;
    reg_write(16'h000, 32'h2);
    model.core_runs = 0;
    model.core_resetting = 1;
    wait_cycles(2);
    if (!quiesce) fail("quiesce_o low after RESET");
    check_reg(16'h000, "CORE_CTRL while resetting");
    check_reg(16'h004, "CORE_STATUS while resetting");
    reg_write(16'h000, 32'h1);
    wait_cycles(30);
    if (core_reset_cycles != 0) fail("core reset before the core was idle");
    if (boot_count != 2) fail($sformatf("RUN during the reset sequence: %0d boots", boot_count));
    // The host port and the TCMs stay in service through the core reset
    aw_rate = 70;
    w_rate = 70;
    ar_rate = 70;
    b_rate = 70;
    r_rate = 70;
    gnt_rate = 70;
    core_control_quiet = 0;
    random_writes_left = 60;
    random_reads_left = 60;
    wait_cycles(10);
    set_core(1'b1, 1'b1, 32'h0);
    wait_idle();
    core_control_quiet = 1;
    set_core(1'b0, 1'b1, 32'h0);
    model.core_resetting = 0;
    model.core_held = 1;
    compare_memories("after traffic through the core reset");
    if (core_reset_cycles == 0) fail("core reset never asserted");
    if (!core_rst_n || quiesce) fail("core reset sequence did not end");
    check_reg(16'h000, "CORE_CTRL after the core reset");
    check_reg(16'h004, "CORE_STATUS after the core reset");
    reg_read(16'h004, value);
    if (value != 0) fail($sformatf("CORE_STATUS after the core reset reads %h, expected 0", value));
    check_reg(16'h024, "REGION_STATE after the core reset");
    reg_write(16'h000, 32'h1);
    model.write_run();
    wait_cycles(4);
    if (boot_count != 3) fail("RUN after the core reset did not boot");

    $display("tb_mz_host: %0d B and %0d R bursts checked, %0d system-port requests, %0d cycles",
             b_count, r_count, sys_requests, cycle);
    $display(
        "tb_mz_host: B responses OKAY %0d SLVERR %0d DECERR %0d, R beats OKAY %0d SLVERR %0d DECERR %0d",
        b_resp_count[0], b_resp_count[2], b_resp_count[3], r_resp_count[0], r_resp_count[2],
        r_resp_count[3]);
    begin
      int full_rows;
      full_rows = 0;
      foreach (itcm_writes[i]) if (itcm_writes[i].be == 16'hffff) full_rows++;
      $display("tb_mz_host: %0d ITCM row writes since the last merge case, %0d of them full rows",
               itcm_writes.size(), full_rows);
    end
    $display("tb_mz_host: %0d system-port requests answered SLVERR by the port model", poison_hits);
    if (r_beats_owed != 0 || aw_taken != b_taken || w_last_taken != b_taken) begin
      fail($sformatf(
           "%0d R beats owed, %0d AW and %0d last W against %0d B",
           r_beats_owed,
           aw_taken,
           w_last_taken,
           b_taken
           ));
    end
    if (poison_hits == 0) fail("no system-port error was injected");
    $display("tb_mz_host: %0d commands ended, %0d cmd_ended_o pulses", cmd_end_expected, cmd_end_pulses);
    if (cmd_end_pulses != cmd_end_expected || cmd_end_expected < 20)
      fail("cmd_ended_o pulses do not match the commands that ended");
    if (errors != 0) $fatal(1, "tb_mz_host: FAILED with %0d errors", errors);
    $display("tb_mz_host: PASSED");
    $finish;
  end

endmodule
