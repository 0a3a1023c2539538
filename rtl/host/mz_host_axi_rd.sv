// Read side of the host AXI slave.
module mz_host_axi_rd #(
    parameter type ax_t = mz_pkg::mz_axi64_ax_t,
    parameter type r_t = mz_pkg::mz_axi64_r_t,
    parameter int unsigned RingDepth = 8,
    localparam int unsigned RingIdxWidth = $clog2(RingDepth)
) (
    input  logic                                    clk_i,
    // Assertions also read the reset in their disable condition
    /* verilator lint_off SYNCASYNCNET */
    input  logic                                    rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  ax_t                                     ar_i,
    input  logic                                    ar_valid_i,
    output logic                                    ar_ready_o,
    output r_t                                      r_o,
    output logic                                    r_valid_o,
    input  logic                                    r_ready_i,
    input  logic                 [             1:0] itcm_ways_i,
    output logic                 [            15:3] reg_offset_o,
    output logic                 [             1:0] reg_lanes_o,
    input  mz_pkg::dword_t                          reg_rdata_i,
    input  logic                                    reg_err_i,
    output logic                                    sys_valid_o,
    output mz_pkg::addr_t                           sys_addr_o,
    output logic                 [RingIdxWidth-1:0] sys_tag_o,
    input  logic                                    sys_grant_i,
    input  logic                                    sys_done_i,
    input  logic                 [RingIdxWidth-1:0] sys_done_tag_i,
    input  mz_pkg::block_t                          sys_done_data_i,
    input  mz_pkg::mz_axi_resp_e                    sys_done_resp_i
);

  import mz_pkg::*;

  localparam int unsigned RowOffsetBits = $clog2(BlockBytes);

  // INPUT QUEUE
  // Lock, cache and prot do not change how a beat is served
  /* verilator lint_off UNUSEDSIGNAL */
  ax_t  ar_head;
  /* verilator lint_on UNUSEDSIGNAL */
  logic ar_head_valid;
  logic ar_pop;

  mz_host_fifo #(
      .Depth (2),
      .data_t(ax_t)
  ) u_ar_fifo (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (ar_valid_i && ar_ready_o),
      .data_i (ar_i),
      .ready_o(ar_ready_o),
      .pop_i  (ar_pop),
      .data_o (ar_head),
      .valid_o(ar_head_valid)
  );

  // BEAT WALK
  addr_t beat_addr;
  logic beat_last;
  logic beat_fire;
  logic decode_ready;
  mz_target_e beat_target;
  // Reads never depend on the region state
  /* verilator lint_off UNUSEDSIGNAL */
  logic [RegionIdxWidth-1:0] beat_region;
  /* verilator lint_on UNUSEDSIGNAL */

  assign beat_fire = ar_head_valid && decode_ready;
  assign ar_pop = beat_fire && beat_last;

  mz_host_beat u_beat (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .start_addr_i(ar_head.addr),
      .len_i       (ar_head.len),
      .size_i      (ar_head.size),
      .burst_i     (ar_head.burst),
      .advance_i   (beat_fire),
      .beat_addr_o (beat_addr),
      .beat_last_o (beat_last)
  );

  mz_host_decode u_decode (
      .addr_i     (beat_addr),
      .itcm_ways_i(itcm_ways_i),
      .target_o   (beat_target),
      .region_o   (beat_region)
  );

  // DECODE STAGE
  logic decode_valid_q;
  logic [AddrWidth-1:3] decode_addr_q;
  logic [1:0] decode_lanes_q;
  logic [AxiSlvIdWidth-1:0] decode_id_q;
  logic decode_last_q;
  mz_target_e decode_target_q;
  logic decode_fire;
  logic [1:0] beat_lanes;

  // A beat covers its address up to the end of its size container, so an
  // unaligned 64-bit beat in the upper half reaches only lane 1.
  assign beat_lanes = beat_addr[2] ? 2'b10 : ((ar_head.size >= 3'd3) ? 2'b11 : 2'b01);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      decode_valid_q <= 1'b0;
    end else if (decode_ready) begin
      decode_valid_q <= beat_fire;
    end
  end

  always_ff @(posedge clk_i) begin
    if (beat_fire) begin
      decode_addr_q <= beat_addr[AddrWidth-1:3];
      decode_lanes_q <= beat_lanes;
      decode_id_q <= ar_head.id;
      decode_last_q <= beat_last;
      decode_target_q <= beat_target;
    end
  end

  // BEAT CHECKS
  mz_axi_resp_e local_resp;
  logic needs_sys;
  logic ring_space;

  always_comb begin
    local_resp = AxiRespOkay;
    unique case (decode_target_q)
      TgtItcm, TgtDtcm: local_resp = AxiRespOkay;
      TgtCreg: if (reg_err_i) local_resp = AxiRespSlverr;
      default: local_resp = AxiRespDecerr;
    endcase
  end

  assign needs_sys = decode_target_q inside {TgtItcm, TgtDtcm};
  assign decode_fire = decode_valid_q && ring_space && (!needs_sys || sys_grant_i);
  assign decode_ready = !decode_valid_q || decode_fire;

  assign reg_offset_o = decode_addr_q[15:3];
  assign reg_lanes_o = (decode_target_q == TgtCreg) ? decode_lanes_q : 2'b00;

  // SYSTEM PORT REQUEST
  assign sys_valid_o = decode_valid_q && needs_sys && ring_space;
  assign sys_addr_o = {decode_addr_q[AddrWidth-1:RowOffsetBits], RowOffsetBits'(0)};

  // COMPLETION RING
  typedef struct packed {
    logic                     last;
    logic                     upper;
    logic [AxiSlvIdWidth-1:0] id;
    mz_axi_resp_e             resp;
    dword_t                   data;
  } entry_t;

  entry_t entry_push;
  entry_t entry_done;
  entry_t entry_done_old;
  // The upper flag only serves the done update
  /* verilator lint_off UNUSEDSIGNAL */
  entry_t entry_head;
  /* verilator lint_on UNUSEDSIGNAL */
  logic head_ready;
  logic ring_pop;
  logic r_valid_q;
  r_t r_q;

  always_comb begin
    entry_push.last = decode_last_q;
    entry_push.upper = decode_addr_q[3];
    entry_push.id = decode_id_q;
    entry_push.resp = local_resp;
    entry_push.data = (decode_target_q == TgtCreg) ? reg_rdata_i : '0;
  end

  always_comb begin
    entry_done = entry_done_old;
    entry_done.resp = sys_done_resp_i;
    entry_done.data = entry_done_old.upper ? sys_done_data_i[BlockWidth-1:DwordWidth] :
        sys_done_data_i[DwordWidth-1:0];
  end

  assign ring_pop = head_ready && (!r_valid_q || r_ready_i);

  mz_host_ring #(
      .payload_t(entry_t),
      .Depth    (RingDepth)
  ) u_ring (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .push_i        (decode_fire),
      .push_done_i   (!needs_sys),
      .push_payload_i(entry_push),
      .push_tag_o    (sys_tag_o),
      .space_o       (ring_space),
      .done_i        (sys_done_i),
      .done_tag_i    (sys_done_tag_i),
      .done_payload_i(entry_done),
      .done_entry_o  (entry_done_old),
      .pop_i         (ring_pop),
      .head_ready_o  (head_ready),
      .head_payload_o(entry_head)
  );

  // R OUTPUT
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      r_valid_q <= 1'b0;
    end else if (ring_pop) begin
      r_valid_q <= 1'b1;
    end else if (r_ready_i) begin
      r_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (ring_pop) begin
      r_q.id   <= entry_head.id;
      r_q.data <= entry_head.data;
      r_q.resp <= entry_head.resp;
      r_q.last <= entry_head.last;
    end
  end

  assign r_o = r_q;
  assign r_valid_o = r_valid_q;

  // ASSERTIONS
`ifndef SYNTHESIS
  ar_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ar_valid_i && !ar_ready_o |=> ar_valid_i && $stable(
      ar_i
  ));

  r_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      r_valid_o && !r_ready_i |=> r_valid_o && $stable(
      r_o
  ));

  // Burst order and RLAST check
  int unsigned len_queue  [$];
  int unsigned beats_sent;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      len_queue.delete();
      beats_sent <= 0;
    end else begin
      if (ar_valid_i && ar_ready_o) begin
        len_queue.push_back(int'(ar_i.len));
      end
      if (r_valid_o && r_ready_i) begin
        if (len_queue.size() == 0) begin
          $error("mz_host_axi_rd: R beat without an open burst");
        end else if (r_o.last != (beats_sent == len_queue[0])) begin
          $error("mz_host_axi_rd: RLAST on beat %0d of a %0d-beat burst", beats_sent + 1,
                 len_queue[0] + 1);
        end
        if (r_o.last) begin
          beats_sent <= 0;
          if (len_queue.size() != 0) void'(len_queue.pop_front());
        end else begin
          beats_sent <= beats_sent + 1;
        end
      end
    end
  end
`endif

endmodule
