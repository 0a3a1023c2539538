// DMA burst slots and their data buffer.
module mz_dma_buf
  import mz_pkg::*;
#(
    parameter type sys_req_t = mz_sys_req_t,
    parameter type sys_rsp_t = mz_sys_rsp_t,
    parameter type axi_req_t = mz_axi128_req_t,
    parameter type axi_rsp_t = mz_axi128_rsp_t,
    parameter int unsigned Channels = DmaChannels,
    parameter int unsigned BufSlots = 4,
    parameter int unsigned SlotBeats = 8,
    localparam int unsigned BeatsWidth = $clog2(SlotBeats + 1),
    localparam int unsigned ChannelWidth = $clog2(Channels)
) (
    input  logic                                           clk_i,
    // Assertions also read the reset in their disable condition
    /* verilator lint_off SYNCASYNCNET */
    input  logic                                           rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    // Burst allocation
    input  logic                                           alloc_valid_i,
    input  logic        [ChannelWidth-1:0]                 alloc_channel_i,
    input  logic                                           alloc_write_i,
    input  addr_t                                          alloc_dram_i,
    input  addr_t                                          alloc_tcm_i,
    input  logic        [  BeatsWidth-1:0]                 alloc_beats_i,
    output logic                                           slot_free_o,
    output logic                                           ar_free_o,
    // Descriptor rows
    input  logic                                           desc_valid_i,
    input  logic        [ChannelWidth-1:0]                 desc_channel_i,
    input  logic                                           desc_row_i,
    input  addr_t                                          desc_addr_i,
    output logic                                           desc_ack_o,
    output logic                                           desc_rsp_valid_o,
    output logic        [ChannelWidth-1:0]                 desc_rsp_channel_o,
    output logic                                           desc_rsp_row_o,
    output block_t                                         desc_rsp_data_o,
    output logic                                           desc_rsp_err_o,
    // Channel events
    input  logic        [    Channels-1:0]                 drop_i,
    output logic        [    Channels-1:0]                 inflight_o,
    output logic        [    Channels-1:0]                 landed_o,
    output logic        [    Channels-1:0][BeatsWidth-1:0] landed_beats_o,
    output logic        [    Channels-1:0]                 error_o,
    output mz_dma_err_e [    Channels-1:0]                 error_code_o,
    // Ports
    output sys_req_t                                       sys_req_o,
    input  sys_rsp_t                                       sys_rsp_i,
    output axi_req_t                                       axi_req_o,
    input  axi_rsp_t                                       axi_rsp_i
);

  localparam int unsigned SlotWidth = $clog2(BufSlots);
  localparam int unsigned BeatIdxWidth = $clog2(SlotBeats);
  localparam int unsigned TagDepth = 4;
  localparam int unsigned TagPtrWidth = $clog2(TagDepth);
  localparam int unsigned RowLsb = $clog2(BlockBytes);
  localparam int unsigned NumCandidates = BufSlots + 1;
  localparam int unsigned CandidateWidth = $clog2(NumCandidates);

  typedef logic [SlotWidth-1:0] slot_t;
  typedef logic [BeatsWidth-1:0] beats_t;
  typedef logic [ChannelWidth-1:0] channel_t;

  typedef enum logic [1:0] {
    TagDesc,
    TagDrain,
    TagFill
  } tag_kind_e;

  typedef struct packed {
    tag_kind_e kind;
    slot_t     slot;
    channel_t  channel;
    logic      row;
  } tag_t;

  // SLOT TABLE
  logic [BufSlots-1:0] valid_q;
  logic [BufSlots-1:0] write_q;
  logic [BufSlots-1:0] failed_q;
  logic [BufSlots-1:0] aw_done_q;
  logic [BufSlots-1:0] r_done_q;
  logic [BufSlots-1:0] b_done_q;
  channel_t [BufSlots-1:0] channel_q;
  addr_t [BufSlots-1:0] dram_q;
  addr_t [BufSlots-1:0] tcm_q;
  beats_t [BufSlots-1:0] beats_q;
  beats_t [BufSlots-1:0] placed_q;  // system-port requests loaded
  beats_t [BufSlots-1:0] answered_q;  // system-port responses
  beats_t [BufSlots-1:0] received_q;  // good R beats kept
  beats_t [BufSlots-1:0] sent_q;  // W beats loaded
  logic [BufSlots-1:0][BufSlots-1:0] older_q;  // same channel, allocated earlier
  block_t data_q[BufSlots][SlotBeats];

  // SLOT CONDITIONS
  logic [BufSlots-1:0] stop;
  logic [BufSlots-1:0] placed_all;
  logic [BufSlots-1:0] older_placing;
  logic [BufSlots-1:0] can_drain;
  logic [BufSlots-1:0] can_fill;
  logic [BufSlots-1:0] can_aw;
  logic [BufSlots-1:0] r_pending;
  logic [BufSlots-1:0] b_pending;
  logic [BufSlots-1:0] free_now;

  always_comb begin
    for (int s = 0; s < BufSlots; s++) begin
      stop[s] = failed_q[s] || drop_i[channel_q[s]];
      placed_all[s] = placed_q[s] == beats_q[s];
      r_pending[s] = valid_q[s] && !write_q[s] && !r_done_q[s];
      b_pending[s] = valid_q[s] && write_q[s] && aw_done_q[s] && !b_done_q[s];
    end
    for (int s = 0; s < BufSlots; s++) begin
      older_placing[s] = |(older_q[s] & ~placed_all);
      can_drain[s] = valid_q[s] && !write_q[s] && !stop[s] && (placed_q[s] < received_q[s]) &&
          !older_placing[s];
      can_fill[s] = valid_q[s] && write_q[s] && !stop[s] && !placed_all[s] && !older_placing[s];
      can_aw[s] = valid_q[s] && write_q[s] && !aw_done_q[s] && !stop[s] &&
          (answered_q[s] == beats_q[s]) && !(|(older_q[s] & ~aw_done_q));
      if (write_q[s]) begin
        free_now[s] = valid_q[s] && (b_done_q[s] ||
            (!aw_done_q[s] && stop[s] && (answered_q[s] == placed_q[s])));
      end else begin
        free_now[s] = valid_q[s] && r_done_q[s] && (answered_q[s] == placed_q[s]) &&
            (placed_all[s] || stop[s]);
      end
    end
  end

  // ALLOCATION
  slot_t alloc_slot;

  always_comb begin
    alloc_slot  = '0;
    slot_free_o = 1'b0;
    for (int s = BufSlots - 1; s >= 0; s--) begin
      if (!valid_q[s]) begin
        alloc_slot  = slot_t'(s);
        slot_free_o = 1'b1;
      end
    end
  end

  // SYSTEM-PORT REQUEST
  // The request register holds until granted, and counters advance when a
  // request is loaded, so the next choice already sees it.
  logic                        req_valid_q;
  logic                        req_we_q;
  addr_t                       req_addr_q;
  block_t                      req_wdata_q;
  tag_t                        req_tag_q;
  logic                        req_load;
  logic   [ NumCandidates-1:0] candidate;
  logic   [CandidateWidth-1:0] round_robin_q;
  logic   [CandidateWidth-1:0] choice;
  logic                        choice_valid;

  always_comb begin
    for (int s = 0; s < BufSlots; s++) begin
      candidate[s] = can_drain[s] || can_fill[s];
    end
    candidate[BufSlots] = desc_valid_i;
  end

  always_comb begin
    choice = '0;
    choice_valid = 1'b0;
    for (int k = NumCandidates - 1; k >= 0; k--) begin
      automatic int unsigned index = int'(round_robin_q) + k;
      if (index >= NumCandidates) begin
        index -= NumCandidates;
      end
      if (candidate[index]) begin
        choice = CandidateWidth'(index);
        choice_valid = 1'b1;
      end
    end
  end

  assign req_load   = choice_valid && (!req_valid_q || sys_rsp_i.gnt);
  assign desc_ack_o = req_load && (choice == CandidateWidth'(BufSlots));

  slot_t choice_slot;
  assign choice_slot = slot_t'(choice);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_valid_q <= 1'b0;
      req_we_q <= 1'b0;
      req_addr_q <= '0;
      req_wdata_q <= '0;
      req_tag_q <= '0;
      round_robin_q <= '0;
    end else begin
      if (sys_rsp_i.gnt) begin
        req_valid_q <= 1'b0;
      end
      if (req_load) begin
        req_valid_q <= 1'b1;
        round_robin_q <= (choice == CandidateWidth'(NumCandidates - 1)) ? '0 :
            choice + CandidateWidth'(1);
        if (choice == CandidateWidth'(BufSlots)) begin
          req_we_q <= 1'b0;
          req_addr_q <= desc_addr_i;
          req_wdata_q <= '0;
          req_tag_q <= '{kind: TagDesc, slot: '0, channel: desc_channel_i, row: desc_row_i};
        end else begin
          req_we_q <= !write_q[choice_slot];
          req_addr_q <= tcm_q[choice_slot] + (addr_t'(placed_q[choice_slot]) << RowLsb);
          req_wdata_q <= data_q[choice_slot][placed_q[choice_slot][BeatIdxWidth-1:0]];
          req_tag_q <= '{
              kind: write_q[choice_slot] ? TagFill : TagDrain,
              slot: choice_slot,
              channel: channel_q[choice_slot],
              row: 1'b0
          };
        end
      end
    end
  end

  always_comb begin
    sys_req_o = '0;
    sys_req_o.valid = req_valid_q;
    sys_req_o.we = req_we_q;
    sys_req_o.src = SysSrcDma;
    sys_req_o.addr = req_addr_q;
    sys_req_o.wdata = req_wdata_q;
    sys_req_o.be = '1;
  end

  // RESPONSE TAGS
  tag_t                   tag_q       [TagDepth];
  logic [TagPtrWidth-1:0] tag_wr_q;
  logic [TagPtrWidth-1:0] tag_rd_q;
  logic [  TagPtrWidth:0] tag_count_q;
  tag_t                   rsp_tag;
  logic                   rsp_valid;
  logic                   rsp_ok;

  assign rsp_valid = sys_rsp_i.rvalid;
  assign rsp_tag = tag_q[tag_rd_q];
  assign rsp_ok = sys_rsp_i.resp == AxiRespOkay;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tag_wr_q <= '0;
      tag_rd_q <= '0;
      tag_count_q <= '0;
    end else begin
      if (req_valid_q && sys_rsp_i.gnt) begin
        tag_wr_q <= tag_wr_q + TagPtrWidth'(1);
      end
      if (rsp_valid) begin
        tag_rd_q <= tag_rd_q + TagPtrWidth'(1);
      end
      tag_count_q <= tag_count_q + (TagPtrWidth + 1)'(req_valid_q && sys_rsp_i.gnt) -
          (TagPtrWidth + 1)'(rsp_valid);
    end
  end

  always_ff @(posedge clk_i) begin
    if (req_valid_q && sys_rsp_i.gnt) begin
      tag_q[tag_wr_q] <= req_tag_q;
    end
  end

  assign desc_rsp_valid_o = rsp_valid && (rsp_tag.kind == TagDesc);
  assign desc_rsp_channel_o = rsp_tag.channel;
  assign desc_rsp_row_o = rsp_tag.row;
  assign desc_rsp_data_o = sys_rsp_i.rdata;
  assign desc_rsp_err_o = !rsp_ok;

  // AXI READ
  function automatic mz_axi128_ax_t burst_ax(input channel_t channel, input addr_t addr,
                                             input beats_t beats);
    mz_axi128_ax_t ax;
    ax = '0;
    ax.id = AxiMstIdWidth'(channel);
    ax.addr = addr;
    ax.len = 8'(beats) - 8'd1;
    ax.size = 3'(RowLsb);
    ax.burst = AxiBurstIncr;
    ax.cache = 4'b0011;
    return ax;
  endfunction

  logic          ar_valid_q;
  mz_axi128_ax_t ar_q;
  logic          r_hit;
  slot_t         r_slot;
  logic          r_ok;

  assign ar_free_o = !ar_valid_q;
  assign r_ok = axi_rsp_i.r.resp == AxiRespOkay;

  always_comb begin
    r_hit  = 1'b0;
    r_slot = '0;
    for (int s = 0; s < BufSlots; s++) begin
      if (r_pending[s] && (AxiMstIdWidth'(channel_q[s]) == axi_rsp_i.r.id) &&
          !(|(older_q[s] & r_pending))) begin
        r_hit  = 1'b1;
        r_slot = slot_t'(s);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ar_valid_q <= 1'b0;
      ar_q <= '0;
    end else begin
      if (ar_valid_q && axi_rsp_i.ar_ready) begin
        ar_valid_q <= 1'b0;
      end
      if (alloc_valid_i && !alloc_write_i) begin
        ar_valid_q <= 1'b1;
        ar_q <= burst_ax(alloc_channel_i, alloc_dram_i, alloc_beats_i);
      end
    end
  end

  // AXI WRITE
  logic          aw_valid_q;
  mz_axi128_ax_t aw_q;
  slot_t         aw_slot_q;
  logic          aw_load;
  slot_t         aw_choice;

  // AW round robin
  slot_t         aw_next_q;

  always_comb begin
    aw_choice = '0;
    for (int k = BufSlots - 1; k >= 0; k--) begin
      automatic slot_t index = aw_next_q + slot_t'(k);
      if (can_aw[index]) aw_choice = index;
    end
  end

  assign aw_load = !aw_valid_q && (|can_aw);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aw_valid_q <= 1'b0;
      aw_q <= '0;
      aw_slot_q <= '0;
      aw_next_q <= '0;
    end else begin
      if (aw_valid_q && axi_rsp_i.aw_ready) begin
        aw_valid_q <= 1'b0;
      end
      if (aw_load) begin
        aw_valid_q <= 1'b1;
        aw_q <= burst_ax(channel_q[aw_choice], dram_q[aw_choice], beats_q[aw_choice]);
        aw_slot_q <= aw_choice;
        aw_next_q <= aw_choice + slot_t'(1);
      end
    end
  end

  // W beats in AW order
  slot_t                        w_order_q [BufSlots];
  logic         [SlotWidth-1:0] w_wr_q;
  logic         [SlotWidth-1:0] w_rd_q;
  logic         [  SlotWidth:0] w_count_q;
  logic                         w_valid_q;
  mz_axi128_w_t                 w_q;
  logic                         w_load;
  slot_t                        w_slot;
  logic                         w_last;

  assign w_slot = w_order_q[w_rd_q];
  assign w_load = (w_count_q != '0) && (!w_valid_q || axi_rsp_i.w_ready);
  assign w_last = sent_q[w_slot] == beats_q[w_slot] - beats_t'(1);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      w_wr_q <= '0;
      w_rd_q <= '0;
      w_count_q <= '0;
      w_valid_q <= 1'b0;
      w_q <= '0;
    end else begin
      if (w_valid_q && axi_rsp_i.w_ready) begin
        w_valid_q <= 1'b0;
      end
      if (aw_valid_q && axi_rsp_i.aw_ready) begin
        w_wr_q <= w_wr_q + SlotWidth'(1);
      end
      if (w_load) begin
        w_valid_q <= 1'b1;
        w_q.data  <= data_q[w_slot][sent_q[w_slot][BeatIdxWidth-1:0]];
        w_q.strb  <= '1;
        w_q.last  <= w_last;
        if (w_last) begin
          w_rd_q <= w_rd_q + SlotWidth'(1);
        end
      end
      w_count_q <= w_count_q + (SlotWidth + 1)'(aw_valid_q && axi_rsp_i.aw_ready) -
          (SlotWidth + 1)'(w_load && w_last);
    end
  end

  always_ff @(posedge clk_i) begin
    if (aw_valid_q && axi_rsp_i.aw_ready) begin
      w_order_q[w_wr_q] <= aw_slot_q;
    end
  end

  // B
  logic  b_hit;
  slot_t b_slot;
  logic  b_ok;

  assign b_ok = axi_rsp_i.b.resp == AxiRespOkay;

  always_comb begin
    b_hit  = 1'b0;
    b_slot = '0;
    for (int s = 0; s < BufSlots; s++) begin
      if (b_pending[s] && (AxiMstIdWidth'(channel_q[s]) == axi_rsp_i.b.id) &&
          !(|(older_q[s] & b_pending))) begin
        b_hit  = 1'b1;
        b_slot = slot_t'(s);
      end
    end
  end

  always_comb begin
    axi_req_o = '0;
    axi_req_o.ar = ar_q;
    axi_req_o.ar_valid = ar_valid_q;
    axi_req_o.r_ready = 1'b1;
    axi_req_o.aw = aw_q;
    axi_req_o.aw_valid = aw_valid_q;
    axi_req_o.w = w_q;
    axi_req_o.w_valid = w_valid_q;
    axi_req_o.b_ready = 1'b1;
  end

  // SLOT UPDATE
  logic r_beat;
  logic b_beat;

  assign r_beat = axi_rsp_i.r_valid && r_hit;
  assign b_beat = axi_rsp_i.b_valid && b_hit;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
      write_q <= '0;
      failed_q <= '0;
      aw_done_q <= '0;
      r_done_q <= '0;
      b_done_q <= '0;
      channel_q <= '0;
      dram_q <= '0;
      tcm_q <= '0;
      beats_q <= '0;
      placed_q <= '0;
      answered_q <= '0;
      received_q <= '0;
      sent_q <= '0;
      older_q <= '0;
    end else begin
      for (int s = 0; s < BufSlots; s++) begin
        if (free_now[s]) begin
          valid_q[s] <= 1'b0;
        end
        for (int t = 0; t < BufSlots; t++) begin
          if (free_now[t]) older_q[s][t] <= 1'b0;
        end
      end

      if (alloc_valid_i) begin
        valid_q[alloc_slot] <= 1'b1;
        write_q[alloc_slot] <= alloc_write_i;
        failed_q[alloc_slot] <= 1'b0;
        aw_done_q[alloc_slot] <= 1'b0;
        r_done_q[alloc_slot] <= 1'b0;
        b_done_q[alloc_slot] <= 1'b0;
        channel_q[alloc_slot] <= alloc_channel_i;
        dram_q[alloc_slot] <= alloc_dram_i;
        tcm_q[alloc_slot] <= alloc_tcm_i;
        beats_q[alloc_slot] <= alloc_beats_i;
        placed_q[alloc_slot] <= '0;
        answered_q[alloc_slot] <= '0;
        received_q[alloc_slot] <= '0;
        sent_q[alloc_slot] <= '0;
        for (int t = 0; t < BufSlots; t++) begin
          older_q[alloc_slot][t] <= valid_q[t] && !free_now[t] && (channel_q[t] == alloc_channel_i);
        end
      end

      if (req_load && choice != CandidateWidth'(BufSlots)) begin
        placed_q[choice_slot] <= placed_q[choice_slot] + beats_t'(1);
      end

      if (rsp_valid && rsp_tag.kind != TagDesc) begin
        answered_q[rsp_tag.slot] <= answered_q[rsp_tag.slot] + beats_t'(1);
        if (!rsp_ok) failed_q[rsp_tag.slot] <= 1'b1;
      end

      if (r_beat) begin
        if (r_ok && !failed_q[r_slot]) begin
          received_q[r_slot] <= received_q[r_slot] + beats_t'(1);
        end
        if (!r_ok) failed_q[r_slot] <= 1'b1;
        if (axi_rsp_i.r.last) r_done_q[r_slot] <= 1'b1;
      end

      if (aw_load) begin
        aw_done_q[aw_choice] <= 1'b1;
      end

      if (w_load) begin
        sent_q[w_slot] <= sent_q[w_slot] + beats_t'(1);
      end

      if (b_beat) begin
        b_done_q[b_slot] <= 1'b1;
      end
    end
  end

  // DATA BUFFER
  always_ff @(posedge clk_i) begin
    if (r_beat && r_ok && !failed_q[r_slot]) begin
      data_q[r_slot][received_q[r_slot][BeatIdxWidth-1:0]] <= axi_rsp_i.r.data;
    end
    if (rsp_valid && rsp_tag.kind == TagFill) begin
      data_q[rsp_tag.slot][answered_q[rsp_tag.slot][BeatIdxWidth-1:0]] <= sys_rsp_i.rdata;
    end
  end

  // CHANNEL EVENTS
  always_comb begin
    for (int c = 0; c < Channels; c++) begin
      inflight_o[c] = 1'b0;
      landed_o[c] = 1'b0;
      landed_beats_o[c] = '0;
      error_o[c] = 1'b0;
      error_code_o[c] = DmaErrNone;
    end

    for (int s = 0; s < BufSlots; s++) begin
      if (valid_q[s]) inflight_o[channel_q[s]] = 1'b1;
    end
    for (int e = 0; e < TagDepth; e++) begin
      if (TagPtrWidth'(e) - tag_rd_q < tag_count_q[TagPtrWidth-1:0] || tag_count_q[TagPtrWidth]) begin
        inflight_o[tag_q[e].channel] = 1'b1;
      end
    end
    if (req_valid_q) inflight_o[req_tag_q.channel] = 1'b1;

    if (rsp_valid && rsp_tag.kind == TagDrain && rsp_ok) begin
      landed_o[rsp_tag.channel] = 1'b1;
      landed_beats_o[rsp_tag.channel] = beats_t'(1);
    end
    if (b_beat && b_ok) begin
      landed_o[channel_q[b_slot]] = 1'b1;
      landed_beats_o[channel_q[b_slot]] = beats_q[b_slot];
    end

    if (rsp_valid && rsp_tag.kind != TagDesc && !rsp_ok) begin
      error_o[rsp_tag.channel] = 1'b1;
      error_code_o[rsp_tag.channel] = DmaErrTcm;
    end
    if (r_beat && !r_ok) begin
      error_o[channel_q[r_slot]] = 1'b1;
      error_code_o[channel_q[r_slot]] = DmaErrRead;
    end
    if (b_beat && !b_ok) begin
      error_o[channel_q[b_slot]] = 1'b1;
      error_code_o[channel_q[b_slot]] = DmaErrWrite;
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  initial begin
    assert (BufSlots >= 2 && (BufSlots & (BufSlots - 1)) == 0)
    else $fatal(1, "mz_dma_buf: the slot count must be a power of two");
  end

  alloc_needs_slot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) alloc_valid_i |-> slot_free_o);

  alloc_read_needs_ar :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      alloc_valid_i && !alloc_write_i |-> ar_free_o);

  alloc_beats_legal :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      alloc_valid_i |-> alloc_beats_i != '0 && alloc_beats_i <= beats_t'(SlotBeats));

  request_held_until_granted :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      sys_req_o.valid && !sys_rsp_i.gnt |=> sys_req_o.valid && $stable(
      sys_req_o
  ));

  tag_queue_bounded :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      tag_count_q <= (TagPtrWidth + 1)'(TagDepth));

  response_expected :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rsp_valid |-> tag_count_q != '0);

  r_beat_has_slot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) axi_rsp_i.r_valid |-> r_hit);

  b_has_slot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) axi_rsp_i.b_valid |-> b_hit);

  r_beats_within_burst :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      r_beat && r_ok && !failed_q[r_slot] |-> received_q[r_slot] < beats_q[r_slot]);

  aw_only_when_buffered :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      aw_load |-> answered_q[aw_choice] == beats_q[aw_choice] && !failed_q[aw_choice]);

  w_only_after_aw :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      w_load |-> aw_done_q[w_slot] && sent_q[w_slot] < beats_q[w_slot]);

  ar_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ar_valid_q && !axi_rsp_i.ar_ready |=> ar_valid_q && $stable(
      ar_q
  ));

  aw_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      aw_valid_q && !axi_rsp_i.aw_ready |=> aw_valid_q && $stable(
      aw_q
  ));

  w_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      w_valid_q && !axi_rsp_i.w_ready |=> w_valid_q && $stable(
      w_q
  ));

  burst_inside_page :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ar_valid_q |-> 13'(ar_q.addr[11:0]) + ((13'(ar_q.len) + 13'd1) << RowLsb) <= 13'h1000);
`endif

endmodule
