// Host slave, host registers and command sequencer.
module mz_host #(
    parameter mz_pkg::mz_cfg_t Cfg = mz_pkg::MzDefaultCfg,
    parameter type axi_req_t = mz_pkg::mz_axi64_req_t,
    parameter type axi_rsp_t = mz_pkg::mz_axi64_rsp_t,
    parameter type sys_req_t = mz_pkg::mz_sys_req_t,
    parameter type sys_rsp_t = mz_pkg::mz_sys_rsp_t,
    parameter type creg_req_t = mz_pkg::mz_creg_req_t,
    parameter type creg_rsp_t = mz_pkg::mz_creg_rsp_t,
    parameter type hreg_req_t = mz_pkg::mz_hreg_req_t,
    parameter type hreg_rsp_t = mz_pkg::mz_hreg_rsp_t
) (
    input logic clk_i,
    // Assertions also read the reset in their disable condition
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input axi_req_t host_req_i,
    output axi_rsp_t host_rsp_o,
    output sys_req_t sys_req_o,
    input sys_rsp_t sys_rsp_i,
    input creg_req_t creg_req_i,
    output creg_rsp_t creg_rsp_o,
    output logic region_set_o,
    output logic [mz_pkg::RegionIdxWidth-1:0] region_set_idx_o,
    output mz_pkg::mz_region_state_e region_set_state_o,
    input mz_pkg::mz_region_state_e [mz_pkg::NumRegions-1:0] region_state_i,
    output logic boot_o,
    output mz_pkg::addr_t boot_pc_o,
    output logic quiesce_o,
    input logic core_idle_i,
    output logic core_rst_no,
    input mz_pkg::addr_t committed_pc_i,
    input logic core_running_i,
    input logic core_wfi_i,
    output logic flush_region_o,
    output logic [mz_pkg::RegionIdxWidth-1:0] flush_region_idx_o,
    output logic [15:0] a2d_pending_o,
    output logic cmd_ended_o,
    output logic ap_irq_o,
    output mz_pkg::mz_dma_cmd_t dma_cmd_o,
    input mz_pkg::mz_dma_state_t dma_state_i,
    input mz_pkg::word_t [mz_pkg::DmaChannels-1:0] dma_status_i,
    input mz_pkg::word_t [mz_pkg::DmaChannels-1:0] dma_bytes_i,
    output logic [1:0] itcm_ways_o,
    output mz_pkg::mz_cache_range_t icache_inval_o,
    input logic inval_done_i,
    output logic [Cfg.icache_ways-1:0] release_ways_o,
    input logic release_done_i,
    input logic core_halted_i,
    output hreg_req_t mpu_req_o,
    input hreg_rsp_t mpu_rsp_i,
    output logic mpu_switch_req_o,
    output logic mpu_switch_set_o,
    input logic mpu_switch_done_i
);

  import mz_pkg::*;

  localparam int unsigned RingDepth = 8;
  localparam int unsigned RingIdxWidth = $clog2(RingDepth);
  localparam int unsigned TagDepth = 8;
  localparam int unsigned SysQueueDepth = 2;

  typedef struct packed {
    logic                    read;
    logic [RingIdxWidth-1:0] index;
  } sys_tag_t;

  typedef struct packed {
    logic        we;
    addr_t       addr;
    block_t      wdata;
    logic [15:0] be;
  } sys_entry_t;

  sys_tag_t sys_tag_head;

  // WRITE SIDE
  logic [1:0] itcm_ways;
  logic wr_reg_valid;
  logic [15:3] wr_reg_offset;
  dword_t wr_reg_data;
  logic [7:0] wr_reg_strb;
  logic wr_reg_err;
  logic wr_sys_valid;
  addr_t wr_sys_addr;
  block_t wr_sys_wdata;
  logic [BlockBytes-1:0] wr_sys_be;
  logic [RingIdxWidth-1:0] wr_sys_tag;
  logic wr_sys_grant;
  logic wr_sys_done;

  mz_host_axi_wr #(
      .ax_t     (mz_axi64_ax_t),
      .w_t      (mz_axi64_w_t),
      .b_t      (mz_axi64_b_t),
      .RingDepth(RingDepth)
  ) u_axi_wr (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .aw_i           (host_req_i.aw),
      .aw_valid_i     (host_req_i.aw_valid),
      .aw_ready_o     (host_rsp_o.aw_ready),
      .w_i            (host_req_i.w),
      .w_valid_i      (host_req_i.w_valid),
      .w_ready_o      (host_rsp_o.w_ready),
      .b_o            (host_rsp_o.b),
      .b_valid_o      (host_rsp_o.b_valid),
      .b_ready_i      (host_req_i.b_ready),
      .region_state_i (region_state_i),
      .itcm_ways_i    (itcm_ways),
      .reg_valid_o    (wr_reg_valid),
      .reg_offset_o   (wr_reg_offset),
      .reg_wdata_o    (wr_reg_data),
      .reg_strb_o     (wr_reg_strb),
      .reg_err_i      (wr_reg_err),
      .sys_valid_o    (wr_sys_valid),
      .sys_addr_o     (wr_sys_addr),
      .sys_wdata_o    (wr_sys_wdata),
      .sys_be_o       (wr_sys_be),
      .sys_tag_o      (wr_sys_tag),
      .sys_grant_i    (wr_sys_grant),
      .sys_done_i     (wr_sys_done),
      .sys_done_tag_i (sys_tag_head.index),
      .sys_done_resp_i(sys_rsp_i.resp)
  );

  // READ SIDE
  logic [15:3] rd_reg_offset;
  logic [1:0] rd_reg_lanes;
  dword_t rd_reg_data;
  logic rd_reg_err;
  logic rd_sys_valid;
  addr_t rd_sys_addr;
  logic [RingIdxWidth-1:0] rd_sys_tag;
  logic rd_sys_grant;
  logic rd_sys_done;

  mz_host_axi_rd #(
      .ax_t     (mz_axi64_ax_t),
      .r_t      (mz_axi64_r_t),
      .RingDepth(RingDepth)
  ) u_axi_rd (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .ar_i           (host_req_i.ar),
      .ar_valid_i     (host_req_i.ar_valid),
      .ar_ready_o     (host_rsp_o.ar_ready),
      .r_o            (host_rsp_o.r),
      .r_valid_o      (host_rsp_o.r_valid),
      .r_ready_i      (host_req_i.r_ready),
      .itcm_ways_i    (itcm_ways),
      .reg_offset_o   (rd_reg_offset),
      .reg_lanes_o    (rd_reg_lanes),
      .reg_rdata_i    (rd_reg_data),
      .reg_err_i      (rd_reg_err),
      .sys_valid_o    (rd_sys_valid),
      .sys_addr_o     (rd_sys_addr),
      .sys_tag_o      (rd_sys_tag),
      .sys_grant_i    (rd_sys_grant),
      .sys_done_i     (rd_sys_done),
      .sys_done_tag_i (sys_tag_head.index),
      .sys_done_data_i(sys_rsp_i.rdata),
      .sys_done_resp_i(sys_rsp_i.resp)
  );

  // SYSTEM PORT
  // The tag queue depth bounds the requests in flight.
  logic sys_tag_valid;
  logic sys_tag_ready;
  logic sys_queue_ready;
  logic sys_queue_valid;
  sys_entry_t sys_queue_head;
  sys_entry_t sys_entry;
  sys_tag_t sys_tag;
  logic can_issue;
  logic pick_read;
  logic read_last_q;  // the read side had the last grant

  assign can_issue = sys_queue_ready && sys_tag_ready;
  assign pick_read = rd_sys_valid && (!wr_sys_valid || !read_last_q);
  assign rd_sys_grant = can_issue && pick_read;
  assign wr_sys_grant = can_issue && wr_sys_valid && !pick_read;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_last_q <= 1'b0;
    end else if (rd_sys_grant || wr_sys_grant) begin
      read_last_q <= rd_sys_grant;
    end
  end

  always_comb begin
    if (pick_read) begin
      sys_entry = '{we: 1'b0, addr: rd_sys_addr, wdata: '0, be: '0};
      sys_tag   = '{read: 1'b1, index: rd_sys_tag};
    end else begin
      sys_entry = '{we: 1'b1, addr: wr_sys_addr, wdata: wr_sys_wdata, be: wr_sys_be};
      sys_tag   = '{read: 1'b0, index: wr_sys_tag};
    end
  end

  mz_host_fifo #(
      .Depth (SysQueueDepth),
      .data_t(sys_entry_t)
  ) u_sys_queue (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (rd_sys_grant || wr_sys_grant),
      .data_i (sys_entry),
      .ready_o(sys_queue_ready),
      .pop_i  (sys_queue_valid && sys_rsp_i.gnt),
      .data_o (sys_queue_head),
      .valid_o(sys_queue_valid)
  );

  mz_host_fifo #(
      .Depth (TagDepth),
      .data_t(sys_tag_t)
  ) u_tag_queue (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (rd_sys_grant || wr_sys_grant),
      .data_i (sys_tag),
      .ready_o(sys_tag_ready),
      .pop_i  (sys_rsp_i.rvalid),
      .data_o (sys_tag_head),
      .valid_o(sys_tag_valid)
  );

  always_comb begin
    sys_req_o = '0;
    sys_req_o.valid = sys_queue_valid;
    sys_req_o.we = sys_queue_head.we;
    sys_req_o.src = SysSrcHost;
    sys_req_o.addr = sys_queue_head.addr;
    sys_req_o.wdata = sys_queue_head.wdata;
    sys_req_o.be = sys_queue_head.be;
  end

  assign rd_sys_done = sys_rsp_i.rvalid && sys_tag_head.read;
  assign wr_sys_done = sys_rsp_i.rvalid && !sys_tag_head.read;

  // REGISTERS
  logic ctrl_write;
  logic ctrl_run;
  logic ctrl_reset;
  logic cmd_write;
  logic [7:0] cmd_code;
  word_t [2:0] arg;
  addr_t boot_pc;
  word_t core_ctrl;
  word_t core_status;
  word_t cmd;
  word_t cmd_status;
  logic [2:0] ovl_ch;

  // MPU BLOCK
  // Register beats at 0x2000 to 0x2FFF go to the MPU instead of the host
  // registers. Offsets and strobes pass in every cycle, because the write
  // side asks for the error before it fires.
  logic wr_mpu;
  logic rd_mpu;
  logic host_regs_wr_err;
  dword_t host_regs_rd_data;
  logic host_regs_rd_err;

  assign wr_mpu = wr_reg_offset[15:12] == 4'(CregBlockMpu);
  assign rd_mpu = rd_reg_offset[15:12] == 4'(CregBlockMpu);

  always_comb begin
    mpu_req_o = '0;
    mpu_req_o.wr_valid = wr_reg_valid && wr_mpu;
    mpu_req_o.wr_offset = wr_reg_offset[MpuOffsetWidth-1:3];
    mpu_req_o.wr_data = wr_reg_data;
    mpu_req_o.wr_strb = wr_reg_strb;
    mpu_req_o.rd_offset = rd_reg_offset[MpuOffsetWidth-1:3];
    mpu_req_o.rd_lanes = rd_mpu ? rd_reg_lanes : 2'b00;
  end

  assign wr_reg_err  = wr_mpu ? mpu_rsp_i.wr_err : host_regs_wr_err;
  assign rd_reg_data = rd_mpu ? mpu_rsp_i.rd_data : host_regs_rd_data;
  assign rd_reg_err  = rd_mpu ? mpu_rsp_i.rd_err : host_regs_rd_err;

  mz_host_regs #(
      .Cfg       (Cfg),
      .creg_req_t(creg_req_t),
      .creg_rsp_t(creg_rsp_t)
  ) u_regs (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .host_wr_valid_i (wr_reg_valid && !wr_mpu),
      .host_wr_offset_i(wr_reg_offset),
      .host_wr_data_i  (wr_reg_data),
      .host_wr_strb_i  (wr_reg_strb),
      .host_wr_err_o   (host_regs_wr_err),
      .host_rd_offset_i(rd_reg_offset),
      .host_rd_lanes_i (rd_mpu ? 2'b00 : rd_reg_lanes),
      .host_rd_data_o  (host_regs_rd_data),
      .host_rd_err_o   (host_regs_rd_err),
      .creg_req_i      (creg_req_i),
      .creg_rsp_o      (creg_rsp_o),
      .ctrl_write_o    (ctrl_write),
      .ctrl_run_o      (ctrl_run),
      .ctrl_reset_o    (ctrl_reset),
      .cmd_write_o     (cmd_write),
      .cmd_code_o      (cmd_code),
      .arg_o           (arg),
      .boot_pc_o       (boot_pc),
      .ovl_ch_o        (ovl_ch),
      .core_ctrl_i     (core_ctrl),
      .core_status_i   (core_status),
      .cmd_i           (cmd),
      .cmd_status_i    (cmd_status),
      .region_state_i  (region_state_i),
      .itcm_ways_i     (itcm_ways),
      .dma_status_i    (dma_status_i),
      .dma_bytes_i     (dma_bytes_i),
      .a2d_pending_o   (a2d_pending_o),
      .ap_irq_o        (ap_irq_o)
  );

  // SEQUENCER
  mz_host_seq #(
      .Cfg(Cfg)
  ) u_seq (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .ctrl_write_i      (ctrl_write),
      .ctrl_run_i        (ctrl_run),
      .ctrl_reset_i      (ctrl_reset),
      .cmd_write_i       (cmd_write),
      .cmd_code_i        (cmd_code),
      .arg_i             (arg),
      .boot_pc_i         (boot_pc),
      .core_ctrl_o       (core_ctrl),
      .core_status_o     (core_status),
      .cmd_o             (cmd),
      .cmd_status_o      (cmd_status),
      .cmd_ended_o       (cmd_ended_o),
      .region_state_i    (region_state_i),
      .itcm_ways_o       (itcm_ways),
      .region_set_o      (region_set_o),
      .region_set_idx_o  (region_set_idx_o),
      .region_set_state_o(region_set_state_o),
      .flush_region_o    (flush_region_o),
      .flush_region_idx_o(flush_region_idx_o),
      .boot_o            (boot_o),
      .boot_pc_o         (boot_pc_o),
      .quiesce_o         (quiesce_o),
      .core_idle_i       (core_idle_i),
      .core_rst_no       (core_rst_no),
      .committed_pc_i    (committed_pc_i),
      .core_running_i    (core_running_i),
      .core_wfi_i        (core_wfi_i),
      .ovl_ch_i          (ovl_ch),
      .dma_cmd_o         (dma_cmd_o),
      .dma_state_i       (dma_state_i),
      .icache_inval_o    (icache_inval_o),
      .inval_done_i      (inval_done_i),
      .release_ways_o    (release_ways_o),
      .release_done_i    (release_done_i),
      .core_halted_i     (core_halted_i),
      .mpu_switch_req_o  (mpu_switch_req_o),
      .mpu_switch_set_o  (mpu_switch_set_o),
      .mpu_switch_done_i (mpu_switch_done_i)
  );

  assign itcm_ways_o = itcm_ways;

  // ASSERTIONS
`ifndef SYNTHESIS
  sys_request_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      sys_req_o.valid && !sys_rsp_i.gnt |=> sys_req_o.valid && $stable(
      sys_req_o
  ));

  sys_response_expected :
  assert property (@(posedge clk_i) disable iff (!rst_ni) sys_rsp_i.rvalid |-> sys_tag_valid);

  sys_gnt_with_request :
  assert property (@(posedge clk_i) disable iff (!rst_ni) sys_rsp_i.gnt |-> sys_req_o.valid);

  // A flop whose reset is already low when simulation starts sees no edge and
  // takes the reset at the first clock, so both checks start one edge in.
  no_ready_in_reset :
  assert property (@(posedge clk_i)
      !rst_ni |=> rst_ni || (!host_rsp_o.aw_ready && !host_rsp_o.w_ready && !host_rsp_o.ar_ready));

  no_request_in_reset :
  assert property (@(posedge clk_i) !rst_ni |=> rst_ni || !sys_req_o.valid);
`endif

endmodule
