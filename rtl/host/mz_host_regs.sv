// Host register block with the mailbox and its core-side view.
module mz_host_regs #(
    parameter mz_pkg::mz_cfg_t Cfg = mz_pkg::MzDefaultCfg,
    parameter type creg_req_t = mz_pkg::mz_creg_req_t,
    parameter type creg_rsp_t = mz_pkg::mz_creg_rsp_t,
    parameter int unsigned NumDoorbells = 16
) (
    input  logic                                               clk_i,
    // Assertions also read the reset in their disable condition
    /* verilator lint_off SYNCASYNCNET */
    input  logic                                               rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic                                               host_wr_valid_i,
    input  logic                     [                   15:3] host_wr_offset_i,
    input  mz_pkg::dword_t                                     host_wr_data_i,
    input  logic                     [                    7:0] host_wr_strb_i,
    output logic                                               host_wr_err_o,
    input  logic                     [                   15:3] host_rd_offset_i,
    input  logic                     [                    1:0] host_rd_lanes_i,
    output mz_pkg::dword_t                                     host_rd_data_o,
    output logic                                               host_rd_err_o,
    input  creg_req_t                                          creg_req_i,
    output creg_rsp_t                                          creg_rsp_o,
    output logic                                               ctrl_write_o,
    output logic                                               ctrl_run_o,
    output logic                                               ctrl_reset_o,
    output logic                                               cmd_write_o,
    output logic                     [                    7:0] cmd_code_o,
    output mz_pkg::word_t            [                    2:0] arg_o,
    output mz_pkg::addr_t                                      boot_pc_o,
    output logic                     [                    2:0] ovl_ch_o,
    input  mz_pkg::word_t                                      core_ctrl_i,
    input  mz_pkg::word_t                                      core_status_i,
    input  mz_pkg::word_t                                      cmd_i,
    input  mz_pkg::word_t                                      cmd_status_i,
    input  mz_pkg::mz_region_state_e [ mz_pkg::NumRegions-1:0] region_state_i,
    input  logic                     [                    1:0] itcm_ways_i,
    input  mz_pkg::word_t            [mz_pkg::DmaChannels-1:0] dma_status_i,
    input  mz_pkg::word_t            [mz_pkg::DmaChannels-1:0] dma_bytes_i,
    output logic                     [       NumDoorbells-1:0] a2d_pending_o,
    output logic                                               ap_irq_o
);

  import mz_pkg::*;

  localparam int unsigned NumLanes = 2;
  localparam int unsigned WordIdxWidth = $clog2(NumDoorbells);
  localparam logic [15:0] MsgBytes = 16'(NumDoorbells * 4);

  localparam logic [15:0] RegId = 16'h0030;
  localparam logic [15:0] RegConfig = 16'h0034;
  localparam logic [15:0] RegDmaView = 16'h0200;  // STATUS and BYTES of channel n at 8n
  localparam logic [15:0] DmaViewBytes = 16'(DmaChannels * 8);

  // IDENTITY
  localparam logic [15:0] IdPart = 16'h4D5A;  // "MZ"
  localparam logic [7:0] IdMajor = 8'd1;
  localparam logic [7:0] IdMinor = 8'd0;
  localparam int unsigned KiB = 1024;

  localparam word_t IdWord = {IdPart, IdMajor, IdMinor};
  localparam word_t ConfigWord = {
    12'd0,
    4'(Cfg.dma_channels),
    4'($clog2(Cfg.dcache_bytes / KiB)),
    4'(Cfg.icache_ways),
    4'($clog2(Cfg.dtcm_bytes / KiB)),
    4'($clog2(Cfg.itcm_region_bytes * Cfg.itcm_regions / KiB))
  };

  // OFFSET CLASSES
  function automatic logic is_dma_view(input logic [15:0] offset);
    return offset >= RegDmaView && offset < RegDmaView + DmaViewBytes;
  endfunction

  function automatic logic host_known(input logic [15:0] offset);
    return (offset <= RegItcmWays) || (offset == RegId) || (offset == RegConfig) ||
        (offset == RegA2dSet) || (offset == RegA2dPending) ||
        (offset == RegD2aPending) || (offset == RegD2aIrqEn) ||
        (offset >= RegA2dMsg && offset < RegD2aMsg + MsgBytes) || is_dma_view(offset);
  endfunction

  function automatic logic core_known(input logic [15:0] offset);
    return (offset == RegRegionState) || (offset == RegItcmWays) ||
        (offset == RegId) || (offset == RegConfig) ||
        (offset == RegA2dPending) || (offset == RegD2aSet) || (offset == RegD2aPending) ||
        (offset >= RegA2dMsg && offset < RegD2aMsg + MsgBytes);
  endfunction

  function automatic logic is_a2d_msg(input logic [15:0] offset);
    return offset >= RegA2dMsg && offset < RegA2dMsg + MsgBytes;
  endfunction

  function automatic logic is_d2a_msg(input logic [15:0] offset);
    return offset >= RegD2aMsg && offset < RegD2aMsg + MsgBytes;
  endfunction

  // STATE
  addr_t boot_pc_q;
  logic [2:0] ovl_ch_q;
  word_t [2:0] arg_q;
  logic [NumDoorbells-1:0] a2d_pending_q;
  logic [NumDoorbells-1:0] d2a_pending_q;
  logic [NumDoorbells-1:0] d2a_irq_en_q;
  word_t a2d_msg_q[NumDoorbells];
  word_t d2a_msg_q[NumDoorbells];
  word_t region_state_word;

  always_comb begin
    region_state_word = '0;
    for (int r = 0; r < NumRegions; r++) begin
      region_state_word[2*r+:2] = region_state_i[r];
    end
  end

  // HOST WRITE LANES
  logic [NumLanes-1:0] lane_active;
  logic [NumLanes-1:0] lane_err;
  logic [NumLanes-1:0] lane_write;
  logic [NumLanes-1:0][15:0] lane_offset;
  word_t [NumLanes-1:0] lane_data;

  always_comb begin
    for (int l = 0; l < NumLanes; l++) begin
      lane_offset[l] = {host_wr_offset_i[15:3], 1'(l), 2'b00};
      lane_data[l] = host_wr_data_i[32*l+:32];
      lane_active[l] = host_wr_strb_i[4*l+:4] != 4'h0;
      lane_err[l] = lane_active[l] &&
          (!host_known(lane_offset[l]) || host_wr_strb_i[4*l+:4] != 4'hf);
    end
  end

  assign host_wr_err_o = |lane_err;
  assign lane_write = host_wr_valid_i ? lane_active : '0;

  // Offset bit 2 picks the lane, and bits 1:0 are never compared
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic host_hit(input logic [15:0] offset);
    return lane_write[offset[2]] && host_wr_offset_i[15:3] == offset[15:3];
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  assign ctrl_write_o = host_hit(RegCoreCtrl);
  assign ctrl_run_o   = lane_data[0][0];
  assign ctrl_reset_o = lane_data[0][1];
  assign cmd_write_o  = host_hit(RegCmd);
  assign cmd_code_o   = lane_data[0][7:0];

  // CORE WRITE
  logic core_write;
  logic [15:0] core_offset;

  assign core_offset = {creg_req_i.offset[15:2], 2'b00};
  assign core_write  = creg_req_i.valid && creg_req_i.we && core_known(core_offset);

  // CONTROL AND COMMAND ARGUMENTS
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      boot_pc_q <= '0;
      ovl_ch_q <= 3'd7;
      arg_q <= '0;
      d2a_irq_en_q <= '0;
    end else begin
      if (host_hit(RegBootPc)) boot_pc_q <= {lane_data[0][AddrWidth-1:2], 2'b00};
      if (host_hit(RegOvlCh)) ovl_ch_q <= lane_data[1][2:0];
      if (host_hit(RegArg0)) arg_q[0] <= lane_data[1];
      if (host_hit(RegArg1)) arg_q[1] <= lane_data[0];
      if (host_hit(RegArg2)) arg_q[2] <= lane_data[1];
      if (host_hit(RegD2aIrqEn)) d2a_irq_en_q <= lane_data[0][NumDoorbells-1:0];
    end
  end

  // DOORBELLS
  // A set and a clear of one bit in the same cycle leave it set, so no
  // doorbell is lost.
  logic [NumDoorbells-1:0] a2d_set;
  logic [NumDoorbells-1:0] a2d_clear;
  logic [NumDoorbells-1:0] d2a_set;
  logic [NumDoorbells-1:0] d2a_clear;

  assign a2d_set = host_hit(RegA2dSet) ? lane_data[0][NumDoorbells-1:0] : '0;
  assign d2a_clear = host_hit(RegD2aPending) ? lane_data[1][NumDoorbells-1:0] : '0;
  assign a2d_clear = (core_write && core_offset == RegA2dPending) ?
      creg_req_i.wdata[NumDoorbells-1:0] : '0;
  assign d2a_set = (core_write && core_offset == RegD2aSet) ?
      creg_req_i.wdata[NumDoorbells-1:0] : '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      a2d_pending_q <= '0;
      d2a_pending_q <= '0;
    end else begin
      a2d_pending_q <= (a2d_pending_q & ~a2d_clear) | a2d_set;
      d2a_pending_q <= (d2a_pending_q & ~d2a_clear) | d2a_set;
    end
  end

  // MESSAGE WORDS
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int n = 0; n < NumDoorbells; n++) begin
        a2d_msg_q[n] <= '0;
        d2a_msg_q[n] <= '0;
      end
    end else begin
      for (int l = 0; l < NumLanes; l++) begin
        if (lane_write[l] && is_a2d_msg(lane_offset[l])) begin
          a2d_msg_q[lane_offset[l][WordIdxWidth+1:2]] <= lane_data[l];
        end
      end
      if (core_write && is_d2a_msg(core_offset)) begin
        d2a_msg_q[core_offset[WordIdxWidth+1:2]] <= creg_req_i.wdata;
      end
    end
  end

  // HOST READ
  // Offsets are word aligned here, so bits 1:0 are never looked at
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic word_t host_read(input logic [15:0] offset);
    word_t value;
    value = '0;
    if (is_a2d_msg(offset)) begin
      value = a2d_msg_q[offset[WordIdxWidth+1:2]];
    end else if (is_d2a_msg(offset)) begin
      value = d2a_msg_q[offset[WordIdxWidth+1:2]];
    end else if (is_dma_view(offset)) begin
      value = offset[2] ? dma_bytes_i[offset[DmaChannelWidth+2:3]] :
          dma_status_i[offset[DmaChannelWidth+2:3]];
    end else begin
      unique case (offset)
        RegCoreCtrl: value = core_ctrl_i;
        RegCoreStatus: value = core_status_i;
        RegBootPc: value = boot_pc_q;
        RegOvlCh: value = word_t'(ovl_ch_q);
        RegCmd: value = cmd_i;
        RegArg0: value = arg_q[0];
        RegArg1: value = arg_q[1];
        RegArg2: value = arg_q[2];
        RegCmdStatus: value = cmd_status_i;
        RegRegionState: value = region_state_word;
        RegItcmWays: value = word_t'(itcm_ways_i);
        RegId: value = IdWord;
        RegConfig: value = ConfigWord;
        RegA2dPending: value = word_t'(a2d_pending_q);
        RegD2aPending: value = word_t'(d2a_pending_q);
        RegD2aIrqEn: value = word_t'(d2a_irq_en_q);
        default: value = '0;
      endcase
    end
    return value;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  always_comb begin
    host_rd_err_o = 1'b0;
    for (int l = 0; l < NumLanes; l++) begin
      host_rd_data_o[32*l+:32] = host_read({host_rd_offset_i[15:3], 1'(l), 2'b00});
      if (host_rd_lanes_i[l] && !host_known({host_rd_offset_i[15:3], 1'(l), 2'b00})) begin
        host_rd_err_o = 1'b1;
      end
    end
  end

  // CORE READ
  always_comb begin
    creg_rsp_o = '0;
    creg_rsp_o.err = creg_req_i.valid && !core_known(core_offset);
    if (is_a2d_msg(core_offset)) begin
      creg_rsp_o.rdata = a2d_msg_q[core_offset[WordIdxWidth+1:2]];
    end else if (is_d2a_msg(core_offset)) begin
      creg_rsp_o.rdata = d2a_msg_q[core_offset[WordIdxWidth+1:2]];
    end else begin
      unique case (core_offset)
        RegRegionState: creg_rsp_o.rdata = region_state_word;
        RegItcmWays: creg_rsp_o.rdata = word_t'(itcm_ways_i);
        RegId: creg_rsp_o.rdata = IdWord;
        RegConfig: creg_rsp_o.rdata = ConfigWord;
        RegA2dPending: creg_rsp_o.rdata = word_t'(a2d_pending_q);
        RegD2aPending: creg_rsp_o.rdata = word_t'(d2a_pending_q);
        default: creg_rsp_o.rdata = '0;
      endcase
    end
  end

  // OUTPUTS
  assign arg_o = arg_q;
  assign boot_pc_o = boot_pc_q;
  assign ovl_ch_o = ovl_ch_q;
  assign a2d_pending_o = a2d_pending_q;
  assign ap_irq_o = |(d2a_pending_q & d2a_irq_en_q);

  // ASSERTIONS
`ifndef SYNTHESIS
  host_write_clean :
  assert property (@(posedge clk_i) disable iff (!rst_ni) host_wr_valid_i |-> !host_wr_err_o);

  core_request_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) creg_req_i.valid |-> !$isunknown(
      {creg_req_i.we, creg_req_i.offset}
  ));
`endif

endmodule
