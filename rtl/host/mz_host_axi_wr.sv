// Write side of the host AXI slave.
module mz_host_axi_wr #(
    parameter type ax_t = mz_pkg::mz_axi64_ax_t,
    parameter type w_t = mz_pkg::mz_axi64_w_t,
    parameter type b_t = mz_pkg::mz_axi64_b_t,
    parameter int unsigned RingDepth = 8,
    localparam int unsigned RingIdxWidth = $clog2(RingDepth)
) (
    input logic clk_i,
    // Assertions also read the reset in their disable condition
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input ax_t aw_i,
    input logic aw_valid_i,
    output logic aw_ready_o,
    input w_t w_i,
    input logic w_valid_i,
    output logic w_ready_o,
    output b_t b_o,
    output logic b_valid_o,
    input logic b_ready_i,
    input mz_pkg::mz_region_state_e [mz_pkg::NumRegions-1:0] region_state_i,
    input logic [1:0] itcm_ways_i,
    output logic reg_valid_o,
    output logic [15:3] reg_offset_o,
    output mz_pkg::dword_t reg_wdata_o,
    output logic [7:0] reg_strb_o,
    input logic reg_err_i,
    output logic sys_valid_o,
    output mz_pkg::addr_t sys_addr_o,
    output mz_pkg::block_t sys_wdata_o,
    output logic [mz_pkg::BlockBytes-1:0] sys_be_o,
    output logic [RingIdxWidth-1:0] sys_tag_o,
    input logic sys_grant_i,
    input logic sys_done_i,
    input logic [RingIdxWidth-1:0] sys_done_tag_i,
    input mz_pkg::mz_axi_resp_e sys_done_resp_i
);

  import mz_pkg::*;

  localparam int unsigned RowOffsetBits = $clog2(BlockBytes);

  // INPUT QUEUES
  // Lock, cache and prot do not change how a beat is served
  /* verilator lint_off UNUSEDSIGNAL */
  ax_t  aw_head;
  /* verilator lint_on UNUSEDSIGNAL */
  logic aw_head_valid;
  logic aw_pop;
  w_t   w_head;
  logic w_head_valid;
  logic w_pop;

  mz_host_fifo #(
      .Depth (2),
      .data_t(ax_t)
  ) u_aw_fifo (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (aw_valid_i && aw_ready_o),
      .data_i (aw_i),
      .ready_o(aw_ready_o),
      .pop_i  (aw_pop),
      .data_o (aw_head),
      .valid_o(aw_head_valid)
  );

  mz_host_fifo #(
      .Depth (2),
      .data_t(w_t)
  ) u_w_fifo (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (w_valid_i && w_ready_o),
      .data_i (w_i),
      .ready_o(w_ready_o),
      .pop_i  (w_pop),
      .data_o (w_head),
      .valid_o(w_head_valid)
  );

  // BEAT WALK
  addr_t beat_addr;
  logic beat_last;
  logic beat_fire;
  logic decode_ready;
  mz_target_e beat_target;
  logic [RegionIdxWidth-1:0] beat_region;

  assign beat_fire = aw_head_valid && w_head_valid && decode_ready;
  assign w_pop = beat_fire;
  assign aw_pop = beat_fire && beat_last;

  mz_host_beat u_beat (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .start_addr_i(aw_head.addr),
      .len_i       (aw_head.len),
      .size_i      (aw_head.size),
      .burst_i     (aw_head.burst),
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
  logic [2:0] decode_size_q;
  mz_axi_burst_e decode_burst_q;
  logic [AxiSlvIdWidth-1:0] decode_id_q;
  logic decode_last_q;
  dword_t decode_data_q;
  logic [7:0] decode_strb_q;
  mz_target_e decode_target_q;
  logic [RegionIdxWidth-1:0] decode_region_q;
  logic decode_fire;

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
      decode_size_q <= aw_head.size;
      decode_burst_q <= aw_head.burst;
      decode_id_q <= aw_head.id;
      decode_last_q <= beat_last;
      decode_data_q <= w_head.data;
      decode_strb_q <= w_head.strb;
      decode_target_q <= beat_target;
      decode_region_q <= beat_region;
    end
  end

  // BEAT CHECKS
  mz_region_state_e decode_region_state;
  mz_axi_resp_e local_resp;
  logic needs_sys;
  logic lower_half;
  logic sys_request;
  logic ring_space;

  assign decode_region_state = (decode_region_q < RegionIdxWidth'(NumRegions)) ?
      region_state_i[decode_region_q] : RegionLoading;

  always_comb begin
    local_resp = AxiRespOkay;
    unique case (decode_target_q)
      TgtItcm: if (decode_region_state != RegionLoading) local_resp = AxiRespSlverr;
      TgtDtcm: local_resp = AxiRespOkay;
      TgtCreg: if (reg_err_i) local_resp = AxiRespSlverr;
      default: local_resp = AxiRespDecerr;
    endcase
  end

  assign needs_sys = (decode_target_q inside {TgtItcm, TgtDtcm}) && (local_resp == AxiRespOkay);

  // ITCM PAIR MERGE
  // The low half of an aligned 64-bit pair waits here for its upper beat,
  // which the burst order guarantees to be the next one. The pair keeps the
  // check made on the low half.
  logic hold_valid_q;
  dword_t hold_data_q;
  logic [7:0] hold_strb_q;

  assign lower_half = !hold_valid_q && needs_sys && (decode_target_q == TgtItcm) &&
      (decode_size_q == 3'd3) && (decode_burst_q != AxiBurstFixed) && !decode_last_q &&
      !decode_addr_q[3];
  assign sys_request = hold_valid_q || (needs_sys && !lower_half);

  assign decode_fire = decode_valid_q &&
      (lower_half || (ring_space && (!sys_request || sys_grant_i)));
  assign decode_ready = !decode_valid_q || decode_fire;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hold_valid_q <= 1'b0;
    end else if (decode_fire) begin
      hold_valid_q <= lower_half;
    end
  end

  always_ff @(posedge clk_i) begin
    if (decode_fire && lower_half) begin
      hold_data_q <= decode_data_q;
      hold_strb_q <= decode_strb_q;
    end
  end

  // SYSTEM PORT REQUEST
  assign sys_valid_o = decode_valid_q && sys_request && ring_space;
  assign sys_addr_o  = {decode_addr_q[AddrWidth-1:RowOffsetBits], RowOffsetBits'(0)};

  always_comb begin
    if (hold_valid_q) begin
      sys_wdata_o = {decode_data_q, hold_data_q};
      sys_be_o = {decode_strb_q, hold_strb_q};
    end else begin
      sys_wdata_o = {decode_data_q, decode_data_q};
      sys_be_o = decode_addr_q[3] ? {decode_strb_q, 8'h00} : {8'h00, decode_strb_q};
    end
  end

  // REGISTER WRITE
  assign reg_offset_o = decode_addr_q[15:3];
  assign reg_wdata_o  = decode_data_q;
  assign reg_strb_o   = decode_strb_q;
  assign reg_valid_o  = decode_fire && (decode_target_q == TgtCreg) && !reg_err_i;

  // COMPLETION RING
  // One entry per beat or merged pair
  typedef struct packed {
    logic                     last;
    logic [AxiSlvIdWidth-1:0] id;
    mz_axi_resp_e             resp;
  } entry_t;

  entry_t entry_push;
  entry_t entry_done;
  entry_t entry_done_old;
  entry_t entry_head;
  logic   ring_push;
  logic   ring_pop;
  logic   head_done;
  logic   head_last;
  logic   b_free;

  assign ring_push = decode_fire && !lower_half;
  assign head_last = entry_head.last;
  assign ring_pop  = head_done && (!head_last || b_free);

  always_comb begin
    entry_push.last = decode_last_q;
    entry_push.id   = decode_id_q;
    entry_push.resp = sys_request ? AxiRespOkay : local_resp;
  end

  always_comb begin
    entry_done = entry_done_old;
    entry_done.resp = sys_done_resp_i;
  end

  mz_host_ring #(
      .payload_t(entry_t),
      .Depth    (RingDepth)
  ) u_ring (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .push_i        (ring_push),
      .push_done_i   (!sys_request),
      .push_payload_i(entry_push),
      .push_tag_o    (sys_tag_o),
      .space_o       (ring_space),
      .done_i        (sys_done_i),
      .done_tag_i    (sys_done_tag_i),
      .done_payload_i(entry_done),
      .done_entry_o  (entry_done_old),
      .pop_i         (ring_pop),
      .head_ready_o  (head_done),
      .head_payload_o(entry_head)
  );

  // B RESPONSE
  // DECERR beats SLVERR beats OKAY, which is the numeric order of the codes.
  mz_axi_resp_e burst_resp_q;
  mz_axi_resp_e merged_resp;
  logic b_valid_q;
  b_t b_q;

  assign merged_resp = (entry_head.resp > burst_resp_q) ? entry_head.resp : burst_resp_q;
  assign b_free = !b_valid_q || b_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      burst_resp_q <= AxiRespOkay;
      b_valid_q <= 1'b0;
    end else begin
      if (ring_pop) begin
        burst_resp_q <= head_last ? AxiRespOkay : merged_resp;
      end
      if (ring_pop && head_last) begin
        b_valid_q <= 1'b1;
      end else if (b_ready_i) begin
        b_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (ring_pop && head_last) begin
      b_q.id   <= entry_head.id;
      b_q.resp <= merged_resp;
    end
  end

  assign b_o = b_q;
  assign b_valid_o = b_valid_q;

  // ASSERTIONS
`ifndef SYNTHESIS
  aw_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      aw_valid_i && !aw_ready_o |=> aw_valid_i && $stable(
      aw_i
  ));

  w_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      w_valid_i && !w_ready_o |=> w_valid_i && $stable(
      w_i
  ));

  b_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      b_valid_o && !b_ready_i |=> b_valid_o && $stable(
      b_o
  ));

  wlast_on_last_beat :
  assert property (@(posedge clk_i) disable iff (!rst_ni) beat_fire |-> w_head.last == beat_last);

  logic [AddrWidth-1:4] pair_row_q;

  always_ff @(posedge clk_i) begin
    if (decode_fire && lower_half) pair_row_q <= decode_addr_q[AddrWidth-1:4];
  end

  pair_upper_follows :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      decode_valid_q && hold_valid_q |->
      decode_addr_q[3] && decode_addr_q[AddrWidth-1:4] == pair_row_q);

  // One B per burst, never ahead of its AW and its last W
  int unsigned aw_open;
  int unsigned w_open;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aw_open <= 0;
      w_open  <= 0;
    end else begin
      aw_open <= aw_open + ((aw_valid_i && aw_ready_o) ? 1 : 0) -
          ((b_valid_o && b_ready_i) ? 1 : 0);
      w_open <= w_open + ((w_valid_i && w_ready_o && w_i.last) ? 1 : 0) -
          ((b_valid_o && b_ready_i) ? 1 : 0);
    end
  end

  b_after_request :
  assert property (@(posedge clk_i) disable iff (!rst_ni) b_valid_o |-> aw_open > 0 && w_open > 0);
`endif

endmodule
