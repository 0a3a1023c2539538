// AP master on the 64-bit AXI4 slave port.
module mz_ap_bfm
  import mz_pkg::*;
  import mz_tb_pkg::*;
(
    input  logic          clk_i,
    input  logic          rst_ni,
    output mz_axi64_req_t req_o,
    input  mz_axi64_rsp_t rsp_i
);

  // KNOBS
  int unsigned gap_percent = 20;      // idle cycle before a valid
  int unsigned ready_percent = 75;    // BREADY and RREADY asserted
  int unsigned handshake_limit = 2000;
  bit debug = 0;                      // print every handshake

  initial debug = $test$plusargs("ap_debug");

  // CHANNEL DRIVES
  mz_axi64_ax_t aw_q;
  mz_axi64_ax_t ar_q;
  mz_axi64_w_t  w_q;
  logic aw_valid_q;
  logic ar_valid_q;
  logic w_valid_q;
  logic b_ready_q;
  logic r_ready_q;

  assign req_o.aw = aw_q;
  assign req_o.aw_valid = aw_valid_q;
  assign req_o.w = w_q;
  assign req_o.w_valid = w_valid_q;
  assign req_o.b_ready = b_ready_q;
  assign req_o.ar = ar_q;
  assign req_o.ar_valid = ar_valid_q;
  assign req_o.r_ready = r_ready_q;

  initial begin
    aw_q = '0;
    ar_q = '0;
    w_q = '0;
    aw_valid_q = 1'b0;
    ar_valid_q = 1'b0;
    w_valid_q = 1'b0;
    b_ready_q = 1'b0;
    r_ready_q = 1'b0;
  end

  // Drives drop at reset
  always @(negedge rst_ni) begin
    aw_valid_q <= 1'b0;
    ar_valid_q <= 1'b0;
    w_valid_q <= 1'b0;
    b_ready_q <= 1'b0;
    r_ready_q <= 1'b0;
  end

  // STATISTICS
  int unsigned read_latency_max = 0;
  int unsigned read_latency_min = '1;
  int unsigned write_latency_max = 0;
  int unsigned writes_open = 0;
  int unsigned reads_open = 0;

  function automatic void clear_latency();
    read_latency_max = 0;
    read_latency_min = '1;
    write_latency_max = 0;
  endfunction

  // CHANNEL LOCKS
  // Tickets keep the script and the background traffic in arrival order on each direction.
  int unsigned write_next = 0;
  int unsigned write_serving = 0;
  int unsigned read_next = 0;
  int unsigned read_serving = 0;

  // Drives change one time unit after the edge and handshakes are sampled at the
  // falling edge, so the DUT never sees a drive and its own edge together.
  task automatic next_cycle();
    @(posedge clk_i);
    #1;
  endtask

  // A task entered at a rising edge, as after a script wait, must not drive in
  // that time step, or the slave can take the new VALID at that edge and again
  // at the next one. The first drive waits for the window after an edge.
  bit drive_window = 0;
  always @(posedge clk_i) #0.5 drive_window = 1;
  always @(negedge clk_i) drive_window = 0;

  task automatic enter_window();
    if (!drive_window) next_cycle();
  endtask

  task automatic random_gap();
    while ($urandom_range(99) < gap_percent) next_cycle();
  endtask

  // BURST ADDRESSES
  function automatic int unsigned beat_addr(int unsigned start, int unsigned size, int unsigned len,
                                            mz_axi_burst_e burst, int unsigned beat);
    int unsigned bytes = 1 << size;
    int unsigned aligned = start & ~(bytes - 1);
    int unsigned span = bytes * (len + 1);
    int unsigned lower = start & ~(span - 1);
    int unsigned addr;
    case (burst)
      AxiBurstFixed: return start;
      AxiBurstWrap: begin
        addr = aligned + beat * bytes;
        if (addr >= lower + span) addr -= span;
        return addr;
      end
      default: return beat == 0 ? start : aligned + beat * bytes;
    endcase
  endfunction

  // Lanes a beat uses, as a strobe mask over the 8 bytes
  function automatic logic [7:0] beat_lanes(int unsigned addr, int unsigned size);
    int unsigned bytes = 1 << size;
    int unsigned first = addr & 7;
    int unsigned last = ((addr & ~(bytes - 1)) & 7) + bytes - 1;
    logic [7:0] lanes = '0;
    for (int unsigned lane = first; lane <= last; lane++) lanes[lane] = 1'b1;
    return lanes;
  endfunction

  // Script burst legality
  function automatic void check_legal(int unsigned addr, int unsigned len, int unsigned size,
                                      mz_axi_burst_e burst);
    int unsigned last = beat_addr(addr, size, len, burst, len);
    if (burst == AxiBurstIncr && (addr >> 12) != (last >> 12))
      fail($sformatf("script: INCR burst at %08h len=%0d size=%0d crosses a 4 KB boundary", addr, len, size));
    if (burst == AxiBurstWrap && ((addr & ((1 << size) - 1)) != 0 || !(len inside {1, 3, 7, 15})))
      fail($sformatf("script: WRAP burst at %08h len=%0d size=%0d is not legal", addr, len, size));
  endfunction

  // WRITE BURST
  // data holds 8 bytes per beat, strb one mask per beat.
  task automatic write_burst(input int unsigned addr, input int unsigned len, input int unsigned size,
                             input mz_axi_burst_e burst, input byte unsigned data[],
                             input logic [7:0] strb[], output mz_axi_resp_e resp, output bit ok);
    logic [AxiSlvIdWidth-1:0] id = AxiSlvIdWidth'($urandom);
    int unsigned waited;
    int unsigned aw_waited;
    int unsigned w_waited;
    bit aw_done = 0;
    bit w_done = 0;
    longint unsigned start_cycle;
    int unsigned ticket;
    check_legal(addr, len, size, burst);
    ticket = write_next++;
    ok = 0;
    resp = AxiRespOkay;
    while (write_serving != ticket) next_cycle();
    enter_window();
    writes_open++;

    fork
      begin : address_phase
        random_gap();
        aw_q = '0;
        aw_q.id = id;
        aw_q.addr = addr;
        aw_q.len = 8'(len);
        aw_q.size = 3'(size);
        aw_q.burst = burst;
        aw_q.lock = $urandom_range(9) == 0;
        aw_q.cache = 4'($urandom);
        aw_q.prot = 3'($urandom);
        aw_valid_q = rst_ni;
        aw_waited = 0;
        while (aw_valid_q) begin
          @(negedge clk_i);
          if (!rst_ni) break;
          if (rsp_i.aw_ready) begin
            next_cycle();
            aw_valid_q = 1'b0;
            aw_done = 1;
          end else if (++aw_waited > handshake_limit) begin
            fail($sformatf("field=AWREADY expected=1 seen=0 addr=%08h after %0d cycles", addr, aw_waited));
            aw_valid_q = 1'b0;
          end
        end
      end
      begin : data_phase
        for (int unsigned beat = 0; beat <= len && rst_ni; beat++) begin
          random_gap();
          w_q.data = '0;
          for (int lane = 0; lane < 8; lane++) w_q.data[8*lane+:8] = data[8*beat+lane];
          w_q.strb = strb[beat];
          w_q.last = beat == len;
          w_valid_q = rst_ni;
          w_waited = 0;
          while (w_valid_q) begin
            @(negedge clk_i);
            if (!rst_ni) break;
            if (rsp_i.w_ready) begin
              next_cycle();
              w_valid_q = 1'b0;
            end else if (++w_waited > handshake_limit) begin
              fail($sformatf("field=WREADY expected=1 seen=0 addr=%08h beat=%0d", addr, beat));
              w_valid_q = 1'b0;
            end
          end
        end
        w_done = rst_ni;
      end
    join
    start_cycle = cycle;

    // Response
    waited = 0;
    while (aw_done && w_done && rst_ni) begin
      b_ready_q = $urandom_range(99) < ready_percent;
      @(negedge clk_i);
      if (!rst_ni) break;
      if (rsp_i.b_valid && b_ready_q) begin
        if (rsp_i.b.id != id)
          fail($sformatf("field=BID addr=%08h expected=%02h seen=%02h", addr, id, rsp_i.b.id));
        resp = rsp_i.b.resp;
        ok = 1;
        if (32'(cycle - start_cycle) > write_latency_max) write_latency_max = 32'(cycle - start_cycle);
        next_cycle();
        b_ready_q = 1'b0;
        break;
      end
      if (++waited > handshake_limit) begin
        fail($sformatf("field=BVALID expected=1 seen=0 addr=%08h", addr));
        break;
      end
      next_cycle();
    end
    b_ready_q = 1'b0;
    writes_open--;
    write_serving++;
  endtask

  // READ BURST
  task automatic read_burst(input int unsigned addr, input int unsigned len, input int unsigned size,
                            input mz_axi_burst_e burst, output byte unsigned data[],
                            output mz_axi_resp_e resp[], output bit ok);
    logic [AxiSlvIdWidth-1:0] id = AxiSlvIdWidth'($urandom);
    int unsigned waited = 0;
    int unsigned beat = 0;
    bit first_seen = 0;
    longint unsigned start_cycle;
    int unsigned ticket;
    data = new[8 * (len + 1)];
    resp = new[len + 1];
    check_legal(addr, len, size, burst);
    ticket = read_next++;
    ok = 0;
    while (read_serving != ticket) next_cycle();
    enter_window();
    reads_open++;

    random_gap();
    ar_q = '0;
    ar_q.id = id;
    ar_q.addr = addr;
    ar_q.len = 8'(len);
    ar_q.size = 3'(size);
    ar_q.burst = burst;
    ar_q.lock = $urandom_range(9) == 0;
    ar_q.cache = 4'($urandom);
    ar_q.prot = 3'($urandom);
    ar_valid_q = rst_ni;
    while (ar_valid_q) begin
      @(negedge clk_i);
      if (!rst_ni) break;
      if (rsp_i.ar_ready) begin
        next_cycle();
        ar_valid_q = 1'b0;
      end else if (++waited > handshake_limit) begin
        fail($sformatf("field=ARREADY expected=1 seen=0 addr=%08h", addr));
        ar_valid_q = 1'b0;
        waited = 0;
        beat = len + 1;
      end
    end
    start_cycle = cycle;

    // Beats
    waited = 0;
    while (beat <= len && rst_ni) begin
      r_ready_q = $urandom_range(99) < ready_percent;
      @(negedge clk_i);
      if (!rst_ni) break;
      if (rsp_i.r_valid && !first_seen) begin
        first_seen = 1;
        if (32'(cycle - start_cycle) > read_latency_max) read_latency_max = 32'(cycle - start_cycle);
        if (32'(cycle - start_cycle) < read_latency_min) read_latency_min = 32'(cycle - start_cycle);
      end
      if (rsp_i.r_valid && r_ready_q) begin
        if (rsp_i.r.id != id)
          fail($sformatf("field=RID addr=%08h expected=%02h seen=%02h", addr, id, rsp_i.r.id));
        if (rsp_i.r.last != (beat == len))
          fail($sformatf("field=RLAST addr=%08h beat=%0d expected=%0d seen=%0d", addr, beat,
                         beat == len, rsp_i.r.last));
        for (int lane = 0; lane < 8; lane++) data[8*beat+lane] = rsp_i.r.data[8*lane+:8];
        resp[beat] = rsp_i.r.resp;
        beat++;
        waited = 0;
      end else if (++waited > handshake_limit) begin
        fail($sformatf("field=RVALID expected=1 seen=0 addr=%08h beat=%0d", addr, beat));
        break;
      end
      next_cycle();
    end
    r_ready_q = 1'b0;
    ok = beat == len + 1;
    reads_open--;
    read_serving++;
  endtask

  // SIMPLE ACCESSES
  // One beat of 1, 2, 4 or 8 bytes at a naturally aligned address.
  task automatic write_single(input int unsigned addr, input longint unsigned value,
                              input int unsigned bytes, output mz_axi_resp_e resp, output bit ok);
    byte unsigned data[] = new[8];
    logic [7:0] strb[] = new[1];
    int unsigned size = $clog2(bytes);
    for (int unsigned i = 0; i < 8; i++) data[i] = 8'h00;
    for (int unsigned i = 0; i < bytes; i++) data[(addr & 7) + i] = 8'(value >> (8 * i));
    strb[0] = beat_lanes(addr, size);
    write_burst(addr, 0, size, AxiBurstIncr, data, strb, resp, ok);
  endtask

  task automatic read_single(input int unsigned addr, input int unsigned bytes,
                             output longint unsigned value, output mz_axi_resp_e resp, output bit ok);
    byte unsigned data[];
    mz_axi_resp_e resps[];
    read_burst(addr, 0, $clog2(bytes), AxiBurstIncr, data, resps, ok);
    value = 0;
    for (int unsigned i = 0; i < bytes; i++)
      value |= longint'(data[(addr & 7) + i]) << (8 * i);
    resp = resps[0];
  endtask

  // COVERAGE AND TRACE
  // Address handshakes and responses for the cover points
  function automatic void sample(mz_axi64_ax_t ax);
    cover_hit(ax.burst == AxiBurstWrap ? "host_wrap" : ax.burst == AxiBurstFixed ? "host_fixed" : "host_incr");
    if (ax.size < 3) cover_hit("host_narrow");
    if ((ax.addr & ((1 << ax.size) - 1)) != 0) cover_hit("host_unaligned");
    if (ax.len >= 16) cover_hit("host_long_burst");
    if (ax.lock) cover_hit("host_exclusive");
  endfunction

  function automatic void sample_resp(mz_axi_resp_e resp);
    cover_hit(resp == AxiRespOkay ? "host_okay" : resp == AxiRespSlverr ? "host_slverr" :
              resp == AxiRespDecerr ? "host_decerr" : "host_exokay");
  endfunction

  always @(negedge clk_i) begin
    if (rst_ni) begin
      if (req_o.aw_valid && rsp_i.aw_ready) sample(req_o.aw);
      if (req_o.ar_valid && rsp_i.ar_ready) sample(req_o.ar);
      if (rsp_i.b_valid && req_o.b_ready) sample_resp(rsp_i.b.resp);
      if (rsp_i.r_valid && req_o.r_ready) sample_resp(rsp_i.r.resp);
    end
  end

  always @(negedge clk_i) begin
    if (debug && rst_ni) begin
      if (req_o.aw_valid && rsp_i.aw_ready)
        $display("AP %0d AW id=%02h addr=%08h len=%0d size=%0d burst=%0d", cycle, req_o.aw.id, req_o.aw.addr,
                 req_o.aw.len, req_o.aw.size, req_o.aw.burst);
      if (req_o.w_valid && rsp_i.w_ready)
        $display("AP %0d W data=%016h strb=%02h last=%0d", cycle, req_o.w.data, req_o.w.strb, req_o.w.last);
      if (rsp_i.b_valid) $display("AP %0d B id=%02h resp=%0d%s", cycle, rsp_i.b.id, rsp_i.b.resp,
                                  req_o.b_ready ? "" : " (not ready)");
      if (req_o.ar_valid && rsp_i.ar_ready)
        $display("AP %0d AR id=%02h addr=%08h len=%0d size=%0d burst=%0d", cycle, req_o.ar.id, req_o.ar.addr,
                 req_o.ar.len, req_o.ar.size, req_o.ar.burst);
      if (rsp_i.r_valid)
        $display("AP %0d R id=%02h data=%016h resp=%0d last=%0d%s", cycle, rsp_i.r.id, rsp_i.r.data, rsp_i.r.resp,
                 rsp_i.r.last, req_o.r_ready ? "" : " (not ready)");
    end
  end

  // PROTOCOL CHECKS
  always @(negedge clk_i) begin
    if (rst_ni) begin
      if (rsp_i.b_valid && writes_open == 0) fail("field=BVALID expected=0 seen=1 with no write open");
      if (rsp_i.r_valid && reads_open == 0) fail("field=RVALID expected=0 seen=1 with no read open");
    end
  end

endmodule
