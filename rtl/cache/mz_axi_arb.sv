// Shares the 128-bit cache AXI master between the I-cache and the D-cache.
module mz_axi_arb
  import mz_pkg::*;
#(
    parameter type axi_req_t = mz_axi128_req_t,
    parameter type axi_rsp_t = mz_axi128_rsp_t,
    parameter int unsigned WQueueDepth = 4,
    parameter int unsigned NumTracked = 4,
    localparam int unsigned NumClients = 2
) (
    input  logic                      clk_i,
    // Assertions also read the reset in their disable condition
    /* verilator lint_off SYNCASYNCNET */
    input  logic                      rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  axi_req_t [NumClients-1:0] client_req_i,
    output axi_rsp_t [NumClients-1:0] client_rsp_o,
    output axi_req_t                  master_req_o,
    input  axi_rsp_t                  master_rsp_i
);

  localparam int unsigned ClientIdBit = AxiMstIdWidth - 1;
  localparam int unsigned PrefetchIdBit = 2;
  localparam int unsigned QueueIdxWidth = $clog2(WQueueDepth);
  localparam int unsigned IcacheClient = 0;
  localparam int unsigned DcacheClient = 1;
  localparam int unsigned LineOffsetWidth = 6;
  localparam int unsigned LineWidth = AddrWidth - LineOffsetWidth;

  typedef logic [LineWidth-1:0] line_t;

  typedef struct packed {
    logic                     valid;
    logic [AxiMstIdWidth-1:0] id;
    line_t                    first;
    line_t                    last;
  } tracked_t;

  // Lines written by a burst, the whole wrap container for WRAP
  function automatic tracked_t burst_lines(addr_t addr, logic [7:0] len, logic [2:0] size,
                                           mz_axi_burst_e burst, logic [AxiMstIdWidth-1:0] id);
    tracked_t result;
    addr_t    span;
    addr_t    start;
    span  = (addr_t'(len) + 1) << size;
    start = (burst == AxiBurstWrap) ? (addr & ~(span - 1)) : addr;
    if (burst == AxiBurstFixed) span = addr_t'(1) << size;
    result.valid = 1'b1;
    result.id = id;
    result.first = start[AddrWidth-1:LineOffsetWidth];
    result.last = line_t'((start + span - 1) >> LineOffsetWidth);
    return result;
  endfunction

  function automatic logic covers(logic valid, line_t first, line_t last, line_t line);
    return valid && line >= first && line <= last;
  endfunction

  // WRITES WAITING FOR B
  // An I-cache read of a line that a write still owes a B response waits
  // for that response, so code written through the D-cache and cleaned is
  // never read back old, whatever the clean reports.
  // A write is tracked from the cycle after its AW grant to keep the range
  // arithmetic off the ARREADY path, and no I-cache read is granted in the
  // grant cycle itself.
  tracked_t [NumTracked-1:0] track_q;  // oldest first
  tracked_t                  aw_lines;
  logic                      aw_take;
  logic                      track_full;
  logic                      icache_read_blocked;
  line_t                     icache_read_line;

  assign track_full = track_q[NumTracked-1].valid;
  assign icache_read_line = client_req_i[IcacheClient].ar.addr[AddrWidth-1:LineOffsetWidth];

  // READ ADDRESS
  // An I-cache prefetch yields to a D-cache read once and then takes its turn,
  // because the I-cache holds a demand miss behind a presented prefetch.
  logic                           ar_valid_q;
  mz_axi128_ax_t                  ar_q;
  logic                           ar_last_q;
  logic                           prefetch_yielded_q;
  logic                           ar_load;
  logic          [NumClients-1:0] ar_request;
  logic                           ar_grant_valid;
  logic                           ar_grant;

  assign ar_load = !ar_valid_q || master_rsp_i.ar_ready;

  always_comb begin
    icache_read_blocked = aw_take;
    for (int unsigned index = 0; index < NumTracked; index++) begin
      if (covers(
              track_q[index].valid, track_q[index].first, track_q[index].last, icache_read_line
          )) begin
        icache_read_blocked = 1'b1;
      end
    end
    for (int unsigned client = 0; client < NumClients; client++) begin
      ar_request[client] = client_req_i[client].ar_valid;
    end
    ar_request[IcacheClient] = client_req_i[IcacheClient].ar_valid && !icache_read_blocked;
    ar_grant_valid = ar_request != '0;
    if (ar_request == 2'b11) begin
      if (client_req_i[IcacheClient].ar.id[PrefetchIdBit] && !prefetch_yielded_q) begin
        ar_grant = 1'(DcacheClient);
      end else begin
        ar_grant = !ar_last_q;
      end
    end else begin
      ar_grant = ar_request[1];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ar_valid_q <= 1'b0;
      ar_q <= '0;
      ar_last_q <= 1'b1;
    end else if (ar_load) begin
      ar_valid_q <= ar_grant_valid;
      if (ar_grant_valid) begin
        ar_q <= client_req_i[ar_grant].ar;
        ar_last_q <= ar_grant;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      prefetch_yielded_q <= 1'b0;
    end else if (ar_load && ar_grant_valid) begin
      prefetch_yielded_q <= ar_grant == 1'(DcacheClient) && ar_request[IcacheClient] &&
          client_req_i[IcacheClient].ar.id[PrefetchIdBit];
    end
  end

  // WRITE ADDRESS AND ORDER OF W BEATS
  logic                              aw_valid_q;
  mz_axi128_ax_t                     aw_q;
  logic                              aw_last_q;
  logic                              aw_load;
  logic          [   NumClients-1:0] aw_request;
  logic                              aw_grant_valid;
  logic                              aw_grant;
  logic          [  WQueueDepth-1:0] w_client_q;
  logic          [QueueIdxWidth-1:0] w_head_q;
  logic          [QueueIdxWidth-1:0] w_tail_q;
  logic          [  QueueIdxWidth:0] w_count_q;
  logic                              w_head;
  logic                              w_pop;

  // No write is granted while an I-cache read waits in the AR register,
  // because that read was checked against the tracked writes at its grant
  // only, and a write granted after it must not reach the port first.
  logic                              icache_read_queued;

  assign aw_load = !aw_valid_q || master_rsp_i.aw_ready;
  assign icache_read_queued = ar_valid_q && ar_q.id[ClientIdBit] == 1'(IcacheClient);

  always_comb begin
    for (int unsigned client = 0; client < NumClients; client++) begin
      aw_request[client] = client_req_i[client].aw_valid;
    end
    aw_grant_valid = aw_request != '0 && w_count_q != (QueueIdxWidth + 1)'(WQueueDepth) &&
        !track_full && !icache_read_queued;
    aw_grant = (aw_request == 2'b11) ? !aw_last_q : aw_request[1];
  end

  assign aw_take = aw_load && aw_grant_valid;
  assign aw_lines = burst_lines(
      client_req_i[aw_grant].aw.addr,
      client_req_i[aw_grant].aw.len,
      client_req_i[aw_grant].aw.size,
      client_req_i[aw_grant].aw.burst,
      client_req_i[aw_grant].aw.id
  );

  // Retire on B response
  logic                      b_fire;
  tracked_t [NumTracked-1:0] track_kept;

  assign b_fire = master_rsp_i.b_valid && master_req_o.b_ready;

  always_comb begin
    logic removed;
    int unsigned slot;
    removed = 1'b0;
    slot = 0;
    track_kept = '0;
    for (int unsigned index = 0; index < NumTracked; index++) begin
      if (b_fire && !removed && track_q[index].valid &&
          track_q[index].id == master_rsp_i.b.id) begin
        removed = 1'b1;
      end else if (track_q[index].valid) begin
        track_kept[slot] = track_q[index];
        slot++;
      end
    end
    if (aw_take) track_kept[slot] = aw_lines;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      track_q <= '0;
    end else begin
      track_q <= track_kept;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aw_valid_q <= 1'b0;
      aw_q <= '0;
      aw_last_q <= 1'b1;
    end else if (aw_load) begin
      aw_valid_q <= aw_grant_valid;
      if (aw_grant_valid) begin
        aw_q <= client_req_i[aw_grant].aw;
        aw_last_q <= aw_grant;
      end
    end
  end

  assign w_head = w_client_q[w_head_q];
  assign w_pop = w_count_q != '0 && client_req_i[w_head].w_valid && master_rsp_i.w_ready &&
      client_req_i[w_head].w.last;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      w_client_q <= '0;
      w_head_q   <= '0;
      w_tail_q   <= '0;
      w_count_q  <= '0;
    end else begin
      if (aw_take) begin
        w_client_q[w_tail_q] <= aw_grant;
        w_tail_q <= w_tail_q + 1'b1;
      end
      if (w_pop) begin
        w_head_q <= w_head_q + 1'b1;
      end
      w_count_q <= w_count_q + (QueueIdxWidth + 1)'(aw_take) - (QueueIdxWidth + 1)'(w_pop);
    end
  end

  // MASTER PORT
  always_comb begin
    master_req_o = '0;
    master_req_o.ar_valid = ar_valid_q;
    master_req_o.ar = ar_q;
    master_req_o.aw_valid = aw_valid_q;
    master_req_o.aw = aw_q;
    master_req_o.w_valid = w_count_q != '0 && client_req_i[w_head].w_valid;
    master_req_o.w = client_req_i[w_head].w;
    master_req_o.r_ready = client_req_i[master_rsp_i.r.id[ClientIdBit]].r_ready;
    master_req_o.b_ready = client_req_i[master_rsp_i.b.id[ClientIdBit]].b_ready;
  end

  // CLIENT PORTS
  always_comb begin
    for (int unsigned client = 0; client < NumClients; client++) begin
      client_rsp_o[client] = '0;
      client_rsp_o[client].ar_ready = ar_load && ar_grant_valid && ar_grant == 1'(client);
      client_rsp_o[client].aw_ready = aw_take && aw_grant == 1'(client);
      client_rsp_o[client].w_ready = w_count_q != '0 && w_head == 1'(client) &&
          master_rsp_i.w_ready;
      client_rsp_o[client].r = master_rsp_i.r;
      client_rsp_o[client].r_valid = master_rsp_i.r_valid &&
          master_rsp_i.r.id[ClientIdBit] == 1'(client);
      client_rsp_o[client].b = master_rsp_i.b;
      client_rsp_o[client].b_valid = master_rsp_i.b_valid &&
          master_rsp_i.b.id[ClientIdBit] == 1'(client);
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  for (genvar client = 0; client < NumClients; client++) begin : g_client_checks
    ar_id_range :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        client_req_i[client].ar_valid |-> client_req_i[client].ar.id[ClientIdBit] == 1'(client));

    aw_id_range :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        client_req_i[client].aw_valid |-> client_req_i[client].aw.id[ClientIdBit] == 1'(client));
  end

  ar_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      master_req_o.ar_valid && !master_rsp_i.ar_ready |=> master_req_o.ar_valid && $stable(
      master_req_o.ar
  ));

  aw_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      master_req_o.aw_valid && !master_rsp_i.aw_ready |=> master_req_o.aw_valid && $stable(
      master_req_o.aw
  ));

  icache_read_before_write :
  assert property (@(posedge clk_i) disable iff (!rst_ni) icache_read_queued |-> !aw_take);

  b_matches_write :
  assert property (@(posedge clk_i) disable iff (!rst_ni) b_fire |-> track_q[0].valid);

  w_queue_bounded :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      w_count_q <= (QueueIdxWidth + 1)'(WQueueDepth));

  prefetch_yields_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ar_load && ar_request == 2'b11 && prefetch_yielded_q |-> ar_grant == 1'(IcacheClient));

  demand_not_behind_prefetch :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ar_load && ar_request[IcacheClient] && !client_req_i[IcacheClient].ar.id[PrefetchIdBit]
      && !ar_request[DcacheClient] |-> ar_grant == 1'(IcacheClient));
`endif

endmodule
