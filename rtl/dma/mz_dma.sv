// Descriptor DMA between DRAM and the TCMs.
module mz_dma
  import mz_pkg::*;
#(
    parameter mz_cfg_t Cfg = MzDefaultCfg,
    parameter type creg_req_t = mz_creg_req_t,
    parameter type creg_rsp_t = mz_creg_rsp_t,
    parameter type sys_req_t = mz_sys_req_t,
    parameter type sys_rsp_t = mz_sys_rsp_t,
    parameter type axi_req_t = mz_axi128_req_t,
    parameter type axi_rsp_t = mz_axi128_rsp_t,
    parameter int unsigned BufSlots = 4,
    parameter int unsigned SlotBeats = 8,
    localparam int unsigned Channels = Cfg.dma_channels,
    localparam int unsigned ChannelWidth = $clog2(Channels)
) (
    input  logic                            clk_i,
    // Assertions also read the reset in their disable condition
    /* verilator lint_off SYNCASYNCNET */
    input  logic                            rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  creg_req_t                       creg_req_i,
    output creg_rsp_t                       creg_rsp_o,
    output sys_req_t                        sys_req_o,
    input  sys_rsp_t                        sys_rsp_i,
    output axi_req_t                        axi_req_o,
    input  axi_rsp_t                        axi_rsp_i,
    input  mz_dma_cmd_t                     cmd_i,
    output mz_dma_state_t                   state_o,     // channels not built read idle
    output word_t         [   Channels-1:0] status_o,    // STATUS of every channel, for the host
    output word_t         [   Channels-1:0] bytes_o,     // BYTES of every channel, for the host
    output logic          [   Channels-1:0] irq_o
);

  localparam int unsigned BeatsWidth = $clog2(SlotBeats + 1);
  localparam logic [11:0] BlockBytesUsed = 12'(Channels * 32);

  typedef logic [BeatsWidth-1:0] beats_t;
  typedef logic [ChannelWidth-1:0] channel_t;

  // The arbiters wrap their pointers at a power of two, and the host window
  // and the state struct hold at most DmaChannels channels.
  if (Channels < 2 || Channels > DmaChannels ||
      (Channels & (Channels - 1)) != 0) begin : g_cfg_check
    $error("mz_dma: Cfg.dma_channels must be a power of two from 2 to %0d", DmaChannels);
  end

  // CHANNEL SIGNALS
  logic         [Channels-1:0]      start;
  logic         [Channels-1:0]      abort_pulse;
  logic         [Channels-1:0]      desc_write;
  logic         [Channels-1:0][4:1] status_clear;
  logic         [Channels-1:0]      ovl_start;
  logic         [Channels-1:0]      desc_req;
  addr_t        [Channels-1:0]      desc_addr;
  logic         [Channels-1:0]      desc_ack;
  logic         [Channels-1:0]      desc_rsp_valid;
  logic         [Channels-1:0]      burst_valid;
  logic         [Channels-1:0]      burst_write;
  addr_t        [Channels-1:0]      burst_dram;
  addr_t        [Channels-1:0]      burst_tcm;
  beats_t       [Channels-1:0]      burst_beats;
  logic         [Channels-1:0]      burst_ack;
  logic         [Channels-1:0]      inflight;
  logic         [Channels-1:0]      landed;
  beats_t       [Channels-1:0]      landed_beats;
  logic         [Channels-1:0]      error;
  mz_dma_err_e  [Channels-1:0]      error_code;
  logic         [Channels-1:0]      drop;
  logic         [Channels-1:0]      busy;
  logic         [Channels-1:0]      done;
  logic         [Channels-1:0]      failed;
  logic         [Channels-1:0]      aborted;
  logic         [Channels-1:0]      frame;
  mz_dma_err_e  [Channels-1:0]      err_code;
  addr_t        [Channels-1:0]      desc;
  word_t        [Channels-1:0]      bytes;
  word_t        [Channels-1:0]      count;

  // REGISTER DECODE
  logic                             reg_known;
  channel_t                         reg_channel;
  logic         [         4:0]      reg_offset;

  assign reg_channel = creg_req_i.offset[ChannelWidth+4:5];
  assign reg_offset = creg_req_i.offset[4:0];
  assign reg_known = (creg_req_i.offset[11:0] < BlockBytesUsed) &&
      (reg_offset inside {DmaRegCtrl, DmaRegStatus, DmaRegDesc, DmaRegBytes, DmaRegCount});

  logic reg_write;
  assign reg_write = creg_req_i.valid && creg_req_i.we && reg_known;

  always_comb begin
    for (int c = 0; c < Channels; c++) begin
      automatic logic hit = reg_write && (reg_channel == channel_t'(c));
      // START with ABORT is an abort, which leaves an idle channel idle
      start[c] = hit && (reg_offset == DmaRegCtrl) && creg_req_i.wdata[0] && !creg_req_i.wdata[1];
      abort_pulse[c] = (hit && (reg_offset == DmaRegCtrl) && creg_req_i.wdata[1]) ||
          (cmd_i.abort_request && (cmd_i.abort_channel == dma_channel_t'(c)));
      desc_write[c] = hit && (reg_offset == DmaRegDesc);
      status_clear[c] = (hit && (reg_offset == DmaRegStatus)) ? creg_req_i.wdata[4:1] : '0;
      ovl_start[c] = cmd_i.ovl_start && (cmd_i.ovl_channel == dma_channel_t'(c)) && !busy[c];
    end
  end

  // STATUS WORDS
  word_t [Channels-1:0] status_word;

  always_comb begin
    for (int c = 0; c < Channels; c++) begin
      status_word[c] = {
        21'd0, err_code[c], 3'd0, frame[c], aborted[c], failed[c], done[c], busy[c]
      };
    end
  end

  always_comb begin
    creg_rsp_o = '0;
    creg_rsp_o.err = creg_req_i.valid && !reg_known;
    unique case (reg_offset)
      DmaRegStatus: creg_rsp_o.rdata = status_word[reg_channel];
      DmaRegDesc: creg_rsp_o.rdata = desc[reg_channel];
      DmaRegBytes: creg_rsp_o.rdata = bytes[reg_channel];
      DmaRegCount: creg_rsp_o.rdata = count[reg_channel];
      default: creg_rsp_o.rdata = '0;
    endcase
  end

  // CHANNELS
  logic         desc_rsp_any;
  channel_t     desc_rsp_channel;
  logic         desc_rsp_row;
  block_t       desc_rsp_data;
  logic         desc_rsp_err;

  for (genvar c = 0; c < Channels; c++) begin : g_channel
    assign desc_rsp_valid[c] = desc_rsp_any && (desc_rsp_channel == channel_t'(c));

    mz_dma_chan #(
        .MaxBurstBeats(SlotBeats)
    ) u_chan (
        .clk_i           (clk_i),
        .rst_ni          (rst_ni),
        .start_i         (start[c]),
        .abort_i         (abort_pulse[c]),
        .desc_write_i    (desc_write[c]),
        .desc_wdata_i    (creg_req_i.wdata[AddrWidth-1:5]),
        .status_clear_i  (status_clear[c]),
        .ovl_start_i     (ovl_start[c]),
        .ovl_src_i       (cmd_i.ovl_src),
        .ovl_dst_i       (cmd_i.ovl_dst),
        .ovl_len_i       (cmd_i.ovl_len),
        .desc_req_o      (desc_req[c]),
        .desc_addr_o     (desc_addr[c]),
        .desc_ack_i      (desc_ack[c]),
        .desc_rsp_valid_i(desc_rsp_valid[c]),
        .desc_rsp_row_i  (desc_rsp_row),
        .desc_rsp_data_i (desc_rsp_data),
        .desc_rsp_err_i  (desc_rsp_err),
        .burst_valid_o   (burst_valid[c]),
        .burst_write_o   (burst_write[c]),
        .burst_dram_o    (burst_dram[c]),
        .burst_tcm_o     (burst_tcm[c]),
        .burst_beats_o   (burst_beats[c]),
        .burst_ack_i     (burst_ack[c]),
        .inflight_i      (inflight[c]),
        .landed_i        (landed[c]),
        .landed_beats_i  (landed_beats[c]),
        .error_i         (error[c]),
        .error_code_i    (error_code[c]),
        .drop_o          (drop[c]),
        .busy_o          (busy[c]),
        .done_o          (done[c]),
        .error_o         (failed[c]),
        .aborted_o       (aborted[c]),
        .frame_o         (frame[c]),
        .err_code_o      (err_code[c]),
        .desc_o          (desc[c]),
        .bytes_o         (bytes[c]),
        .count_o         (count[c])
    );
  end

  // BURST ARBITER
  logic                        slot_free;
  logic                        ar_free;
  logic         [Channels-1:0] burst_ready;
  channel_t                    burst_next_q;
  channel_t                    burst_choice;
  logic                        burst_take;

  always_comb begin
    for (int c = 0; c < Channels; c++) begin
      burst_ready[c] = burst_valid[c] && slot_free && (burst_write[c] || ar_free);
    end
  end

  always_comb begin
    burst_choice = '0;
    burst_take   = 1'b0;
    for (int k = Channels - 1; k >= 0; k--) begin
      automatic channel_t index = burst_next_q + channel_t'(k);
      if (burst_ready[index]) begin
        burst_choice = index;
        burst_take   = 1'b1;
      end
    end
  end

  always_comb begin
    burst_ack = '0;
    burst_ack[burst_choice] = burst_take;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      burst_next_q <= '0;
    end else if (burst_take) begin
      burst_next_q <= burst_choice + channel_t'(1);
    end
  end

  // DESCRIPTOR ARBITER
  channel_t     desc_next_q;
  channel_t     desc_choice;
  logic         desc_any;
  logic         desc_taken;

  always_comb begin
    desc_choice = '0;
    desc_any = 1'b0;
    for (int k = Channels - 1; k >= 0; k--) begin
      automatic channel_t index = desc_next_q + channel_t'(k);
      if (desc_req[index]) begin
        desc_choice = index;
        desc_any = 1'b1;
      end
    end
  end

  always_comb begin
    desc_ack = '0;
    desc_ack[desc_choice] = desc_taken;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      desc_next_q <= '0;
    end else if (desc_taken) begin
      desc_next_q <= desc_choice + channel_t'(1);
    end
  end

  // SLOTS AND PORTS
  mz_dma_buf #(
      .sys_req_t(sys_req_t),
      .sys_rsp_t(sys_rsp_t),
      .axi_req_t(axi_req_t),
      .axi_rsp_t(axi_rsp_t),
      .Channels (Channels),
      .BufSlots (BufSlots),
      .SlotBeats(SlotBeats)
  ) u_buf (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .alloc_valid_i     (burst_take),
      .alloc_channel_i   (burst_choice),
      .alloc_write_i     (burst_write[burst_choice]),
      .alloc_dram_i      (burst_dram[burst_choice]),
      .alloc_tcm_i       (burst_tcm[burst_choice]),
      .alloc_beats_i     (burst_beats[burst_choice]),
      .slot_free_o       (slot_free),
      .ar_free_o         (ar_free),
      .desc_valid_i      (desc_any),
      .desc_channel_i    (desc_choice),
      .desc_row_i        (desc_addr[desc_choice][4]),
      .desc_addr_i       (desc_addr[desc_choice]),
      .desc_ack_o        (desc_taken),
      .desc_rsp_valid_o  (desc_rsp_any),
      .desc_rsp_channel_o(desc_rsp_channel),
      .desc_rsp_row_o    (desc_rsp_row),
      .desc_rsp_data_o   (desc_rsp_data),
      .desc_rsp_err_o    (desc_rsp_err),
      .drop_i            (drop),
      .inflight_o        (inflight),
      .landed_o          (landed),
      .landed_beats_o    (landed_beats),
      .error_o           (error),
      .error_code_o      (error_code),
      .sys_req_o         (sys_req_o),
      .sys_rsp_i         (sys_rsp_i),
      .axi_req_o         (axi_req_o),
      .axi_rsp_i         (axi_rsp_i)
  );

  // OUTPUTS
  always_comb begin
    state_o = '0;
    state_o.ovl_taken = |ovl_start;
    state_o.busy = DmaChannels'(busy);
    state_o.done = DmaChannels'(done);
    state_o.error = DmaChannels'(failed);
    state_o.aborted = DmaChannels'(aborted);
  end

  assign status_o = status_word;
  assign bytes_o = bytes;
  assign irq_o = frame | failed;

  // ASSERTIONS
`ifndef SYNTHESIS
  one_burst_per_cycle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(burst_ack));

  overlay_start_only_when_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      state_o.ovl_taken |=> |($past(ovl_start) & busy));

  overlay_start_needs_channel :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      cmd_i.ovl_start && 32'(cmd_i.ovl_channel) >= Channels |-> !state_o.ovl_taken);

  register_access_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) creg_req_i.valid |-> !$isunknown(
      {creg_req_i.we, creg_req_i.offset}
  ));
`endif

endmodule
