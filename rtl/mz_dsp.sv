// Top level of the manzanita audio DSP subsystem.
module mz_dsp
  import mz_pkg::*;
#(
    parameter mz_cfg_t Cfg = MzDefaultCfg,
    parameter type axi_slv_req_t = mz_axi64_req_t,
    parameter type axi_slv_rsp_t = mz_axi64_rsp_t,
    parameter type axi_mst_req_t = mz_axi128_req_t,
    parameter type axi_mst_rsp_t = mz_axi128_rsp_t,
    parameter type apb_req_t = mz_apb_req_t,
    parameter type apb_rsp_t = mz_apb_rsp_t
) (
    input  logic                clk_i,
    input  logic                rst_ni,
    input  logic                dbg_presetn_i,
    input  axi_slv_req_t        host_req_i,
    output axi_slv_rsp_t        host_rsp_o,
    output axi_mst_req_t        cache_req_o,
    input  axi_mst_rsp_t        cache_rsp_i,
    output axi_mst_req_t        dma_req_o,
    input  axi_mst_rsp_t        dma_rsp_i,
    input  apb_req_t            apb_req_i,
    output apb_rsp_t            apb_rsp_o,
    input  logic         [31:0] irq_i,
    output logic                ap_irq_o,
    output mz_trace_t           trace_o
);

  localparam int unsigned NumSysPorts = 3;

  // RESETS
  logic sys_rst_n;
  logic dbg_rst_n;
  logic core_rst_req_n;
  logic core_rst_n;

  mz_reset_sync u_sys_reset_sync (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .rst_no(sys_rst_n)
  );

  // The synchronized debug reset is a request to mz_debug, which drains and
  // then resets itself from a flop.
  mz_reset_sync u_dbg_reset_sync (
      .clk_i (clk_i),
      .rst_ni(rst_ni & dbg_presetn_i),
      .rst_no(dbg_rst_n)
  );

  // The host drives the core reset from a flop, so its release is already
  // synchronous. Combining with the system reset keeps assertion asynchronous.
  assign core_rst_n = sys_rst_n & core_rst_req_n;

  // CORE
  mz_fetch_req_t                      itcm_fetch_req;
  mz_fetch_rsp_t                      itcm_fetch_rsp;
  mz_fetch_req_t                      icache_fetch_req;
  mz_fetch_rsp_t                      icache_fetch_rsp;
  logic                               icache_mpu_fault;
  logic                               fetch_user;
  mz_dtcm_req_t  [   NumMemSlots-1:0] dtcm_req;
  mz_dtcm_rsp_t  [   NumMemSlots-1:0] dtcm_rsp;
  logic          [               7:0] dtcm_sys_claim;
  mz_creg_req_t                       creg_req;
  mz_creg_rsp_t                       creg_rsp;
  mz_creg_req_t  [ NumCregBlocks-1:0] creg_block_req;
  mz_creg_rsp_t  [ NumCregBlocks-1:0] creg_block_rsp;
  logic                               boot;
  addr_t                              boot_pc;
  logic                               quiesce;
  logic                               core_idle;
  logic                               core_running;
  logic                               core_wfi;
  addr_t                              committed_pc;
  logic                               flush_region;
  logic          [RegionIdxWidth-1:0] flush_region_idx;
  mz_retire_t                         retire;
  // verilog_format: off
  mz_fetch_inval_t                    icache_fetch_inval;
  // verilog_format: on

  mz_dc_load_req_t [NumMemSlots-1:0]  dc_load_req;
  mz_dc_load_rsp_t [NumMemSlots-1:0]  dc_load_rsp;
  logic            [NumMemSlots-1:0]  dc_load_use;
  mz_dc_store_req_t                   dc_store_req;
  logic                               dc_store_gnt;
  logic                               dc_flush;
  logic                               dc_replay;
  logic                               dc_commit;
  logic                               dc_replay_wait;
  logic                               dcache_idle;
  logic                               dcache_bus_err_irq;
  logic                               irq_pending;
  mz_irq_req_t                        irq_req;
  mz_irq_ack_t                        irq_ack;
  mz_mpu_set_t                        mpu_region;
  logic                               mpu_core_switch_req;
  logic                               mpu_core_switch;
  logic                               icache_refetch_req;
  logic                               icache_refetch_done;
  mz_dbg_req_t                        dbg_core_req;
  mz_dbg_rsp_t                        dbg_core_rsp;

  mz_core #(
      .Cfg(Cfg)
  ) u_core (
      .clk_i             (clk_i),
      .rst_ni            (core_rst_n),
      .boot_i            (boot),
      .boot_pc_i         (boot_pc),
      .quiesce_i         (quiesce),
      .idle_o            (core_idle),
      .running_o         (core_running),
      .wfi_o             (core_wfi),
      .committed_pc_o    (committed_pc),
      .irq_pending_i     (irq_pending),
      .irq_req_i         (irq_req),
      .irq_ack_o         (irq_ack),
      .itcm_req_o        (itcm_fetch_req),
      .itcm_rsp_i        (itcm_fetch_rsp),
      .icache_req_o      (icache_fetch_req),
      .icache_rsp_i      (icache_fetch_rsp),
      .icache_mpu_fault_o(icache_mpu_fault),
      .fetch_user_o      (fetch_user),
      .dtcm_req_o        (dtcm_req),
      .dtcm_rsp_i        (dtcm_rsp),
      .dtcm_sys_claim_i  (dtcm_sys_claim),
      .creg_req_o        (creg_req),
      .creg_rsp_i        (creg_rsp),
      .dc_load_req_o     (dc_load_req),
      .dc_load_rsp_i     (dc_load_rsp),
      .dc_load_use_o     (dc_load_use),
      .dc_store_req_o    (dc_store_req),
      .dc_store_gnt_i    (dc_store_gnt),
      .dc_flush_o        (dc_flush),
      .dc_replay_o       (dc_replay),
      .dc_commit_o       (dc_commit),
      .dc_replay_wait_i  (dc_replay_wait),
      .flush_region_i    (flush_region),
      .flush_region_idx_i(flush_region_idx),
      .fetch_inval_i     (icache_fetch_inval),
      .mpu_region_i      (mpu_region),
      .mpu_switch_req_i  (mpu_core_switch_req),
      .mpu_switch_o      (mpu_core_switch),
      .refetch_req_i     (icache_refetch_req),
      .refetch_done_o    (icache_refetch_done),
      .dbg_i             (dbg_core_req),
      .dbg_o             (dbg_core_rsp),
      .retire_o          (retire)
  );

  // CORE-LOCAL REGISTER BLOCKS
  mz_creg_mux #(
      .NumBlocks(NumCregBlocks)
  ) u_creg_mux (
      .core_req_i (creg_req),
      .core_rsp_o (creg_rsp),
      .block_req_o(creg_block_req),
      .block_rsp_i(creg_block_rsp)
  );

  // CACHES
  mz_creg_req_t                          icache_creg_req;
  mz_creg_rsp_t                          icache_creg_rsp;
  logic                                  icache_idle;
  mz_cache_range_t                       icache_seq_inval;
  logic                                  icache_seq_inval_done;
  logic            [                1:0] itcm_ways;
  logic            [Cfg.icache_ways-1:0] icache_release_ways;
  logic                                  icache_release_done;
  mz_way_ram_req_t                       region4_req;
  block_t                                region4_rdata;
  axi_mst_req_t    [                1:0] cache_client_req;
  axi_mst_rsp_t    [                1:0] cache_client_rsp;
  mz_creg_req_t                          dcache_creg_req;
  mz_creg_rsp_t                          dcache_creg_rsp;

  mz_dcache #(
      .Cfg      (Cfg),
      .axi_req_t(axi_mst_req_t),
      .axi_rsp_t(axi_mst_rsp_t)
  ) u_dcache (
      .clk_i        (clk_i),
      .rst_ni       (core_rst_n),
      .load_req_i   (dc_load_req),
      .load_rsp_o   (dc_load_rsp),
      .load_use_i   (dc_load_use),
      .store_req_i  (dc_store_req),
      .store_gnt_o  (dc_store_gnt),
      .flush_i      (dc_flush),
      .replay_i     (dc_replay),
      .commit_i     (dc_commit),
      .replay_wait_o(dc_replay_wait),
      .clean_all_i  (quiesce && core_idle),
      .idle_o       (dcache_idle),
      .creg_req_i   (dcache_creg_req),
      .creg_rsp_o   (dcache_creg_rsp),
      .axi_req_o    (cache_client_req[1]),
      .axi_rsp_i    (cache_client_rsp[1]),
      .bus_err_irq_o(dcache_bus_err_irq)
  );

  // The I-cache takes the lower half of the cache control block and the
  // D-cache the upper half.
  always_comb begin
    icache_creg_req = creg_block_req[CregBlockCache];
    icache_creg_req.valid = creg_block_req[CregBlockCache].valid &&
        !creg_block_req[CregBlockCache].offset[CacheHalfBit];
    dcache_creg_req = creg_block_req[CregBlockCache];
    dcache_creg_req.valid = creg_block_req[CregBlockCache].valid &&
        creg_block_req[CregBlockCache].offset[CacheHalfBit];
    creg_block_rsp[CregBlockCache] = icache_creg_rsp;
    if (creg_block_req[CregBlockCache].offset[CacheHalfBit])
      creg_block_rsp[CregBlockCache] = dcache_creg_rsp;
  end

  mz_icache #(
      .Cfg      (Cfg),
      .axi_req_t(axi_mst_req_t),
      .axi_rsp_t(axi_mst_rsp_t)
  ) u_icache (
      .clk_i           (clk_i),
      .rst_ni          (core_rst_n),
      .sys_rst_ni      (sys_rst_n),
      .fetch_req_i     (icache_fetch_req),
      .fetch_rsp_o     (icache_fetch_rsp),
      .fetch_refused_i (icache_mpu_fault),
      .mpu_region_i    (mpu_region),
      .mpu_user_i      (fetch_user),
      .axi_req_o       (cache_client_req[0]),
      .axi_rsp_i       (cache_client_rsp[0]),
      .creg_req_i      (icache_creg_req),
      .creg_rsp_o      (icache_creg_rsp),
      .seq_inval_i     (icache_seq_inval),
      .seq_inval_done_o(icache_seq_inval_done),
      .fetch_inval_o   (icache_fetch_inval),
      .refetch_req_o   (icache_refetch_req),
      .refetch_done_i  (icache_refetch_done),
      .itcm_ways_i     (itcm_ways),
      .release_ways_i  (icache_release_ways),
      .release_done_o  (icache_release_done),
      .region4_req_i   (region4_req),
      .region4_rdata_o (region4_rdata),
      .quiesce_i       (quiesce),
      .idle_o          (icache_idle)
  );

  mz_axi_arb #(
      .axi_req_t(axi_mst_req_t),
      .axi_rsp_t(axi_mst_rsp_t)
  ) u_cache_arb (
      .clk_i       (clk_i),
      .rst_ni      (sys_rst_n),
      .client_req_i(cache_client_req),
      .client_rsp_o(cache_client_rsp),
      .master_req_o(cache_req_o),
      .master_rsp_i(cache_rsp_i)
  );

  // SYSTEM PORT
  mz_sys_req_t [NumSysPorts-1:0] sys_port_req;
  mz_sys_rsp_t [NumSysPorts-1:0] sys_port_rsp;
  mz_sys_req_t                   sys_req;
  mz_sys_rsp_t                   sys_rsp;

  mz_sys_arb #(
      .Cfg     (Cfg),
      .NumPorts(NumSysPorts)
  ) u_sys_arb (
      .clk_i     (clk_i),
      .rst_ni    (sys_rst_n),
      .port_req_i(sys_port_req),
      .port_rsp_o(sys_port_rsp),
      .sys_req_o (sys_req),
      .sys_rsp_i (sys_rsp)
  );

  // TCM
  logic                                  region_set;
  logic             [RegionIdxWidth-1:0] region_set_idx;
  mz_region_state_e                      region_set_state;
  mz_region_state_e [    NumRegions-1:0] region_state;
  mz_dtcm_write_t                        sys_write;
  mz_itcm_write_t                        itcm_write;

  mz_tcm #(
      .Cfg(Cfg)
  ) u_tcm (
      .clk_i             (clk_i),
      .rst_ni            (sys_rst_n),
      .fetch_req_i       (itcm_fetch_req),
      .fetch_rsp_o       (itcm_fetch_rsp),
      .dtcm_req_i        (dtcm_req),
      .dtcm_rsp_o        (dtcm_rsp),
      .dtcm_sys_claim_o  (dtcm_sys_claim),
      .sys_req_i         (sys_req),
      .sys_rsp_o         (sys_rsp),
      .region_set_i      (region_set),
      .region_set_idx_i  (region_set_idx),
      .region_set_state_i(region_set_state),
      .region_state_o    (region_state),
      .itcm_ways_i       (itcm_ways),
      .region4_req_o     (region4_req),
      .region4_rdata_i   (region4_rdata),
      .sys_write_o       (sys_write),
      .itcm_write_o      (itcm_write)
  );

  // MPU
  mz_hreg_req_t  mpu_host_req;
  mz_hreg_rsp_t  mpu_host_rsp;
  logic          mpu_switch_req;
  logic          mpu_switch_set;
  logic          mpu_switch_done;
  mz_mpu_trace_t mpu_trace;

  mz_mpu #(
      .Cfg(Cfg)
  ) u_mpu (
      .clk_i         (clk_i),
      .rst_ni        (core_rst_n),
      .creg_req_i    (creg_block_req[CregBlockMpu]),
      .creg_rsp_o    (creg_block_rsp[CregBlockMpu]),
      .host_req_i    (mpu_host_req),
      .host_rsp_o    (mpu_host_rsp),
      .switch_req_i  (mpu_switch_req),
      .switch_set_i  (mpu_switch_set),
      .core_running_i(core_running),
      .core_switch_o (mpu_core_switch_req),
      .core_switch_i (mpu_core_switch),
      .switch_done_o (mpu_switch_done),
      .region_o      (mpu_region),
      .trace_o       (mpu_trace)
  );

  // HOST
  logic          [           15:0] a2d_pending;
  logic                            cmd_ended;
  mz_dma_cmd_t                     dma_cmd;
  mz_dma_state_t                   dma_state;
  word_t         [DmaChannels-1:0] dma_status;
  word_t         [DmaChannels-1:0] dma_bytes;

  mz_host #(
      .Cfg      (Cfg),
      .axi_req_t(axi_slv_req_t),
      .axi_rsp_t(axi_slv_rsp_t)
  ) u_host (
      .clk_i             (clk_i),
      .rst_ni            (sys_rst_n),
      .host_req_i        (host_req_i),
      .host_rsp_o        (host_rsp_o),
      .sys_req_o         (sys_port_req[SysSrcHost]),
      .sys_rsp_i         (sys_port_rsp[SysSrcHost]),
      .creg_req_i        (creg_block_req[CregBlockHost]),
      .creg_rsp_o        (creg_block_rsp[CregBlockHost]),
      .region_set_o      (region_set),
      .region_set_idx_o  (region_set_idx),
      .region_set_state_o(region_set_state),
      .region_state_i    (region_state),
      .boot_o            (boot),
      .boot_pc_o         (boot_pc),
      .quiesce_o         (quiesce),
      .core_idle_i       (core_idle && icache_idle && dcache_idle),
      .core_rst_no       (core_rst_req_n),
      .committed_pc_i    (committed_pc),
      .core_running_i    (core_running),
      .core_wfi_i        (core_wfi),
      .flush_region_o    (flush_region),
      .flush_region_idx_o(flush_region_idx),
      .a2d_pending_o     (a2d_pending),
      .cmd_ended_o       (cmd_ended),
      .ap_irq_o          (ap_irq_o),
      .dma_cmd_o         (dma_cmd),
      .dma_state_i       (dma_state),
      .dma_status_i      (dma_status),
      .dma_bytes_i       (dma_bytes),
      .itcm_ways_o       (itcm_ways),
      .icache_inval_o    (icache_seq_inval),
      .inval_done_i      (icache_seq_inval_done),
      .release_ways_o    (icache_release_ways),
      .release_done_i    (icache_release_done),
      .core_halted_i     (dbg_core_rsp.halted),
      .mpu_req_o         (mpu_host_req),
      .mpu_rsp_i         (mpu_host_rsp),
      .mpu_switch_req_o  (mpu_switch_req),
      .mpu_switch_set_o  (mpu_switch_set),
      .mpu_switch_done_i (mpu_switch_done)
  );

  // DMA
  logic [DmaChannels-1:0] dma_irq;

  mz_dma #(
      .Cfg      (Cfg),
      .axi_req_t(axi_mst_req_t),
      .axi_rsp_t(axi_mst_rsp_t)
  ) u_dma (
      .clk_i     (clk_i),
      .rst_ni    (sys_rst_n),
      .creg_req_i(creg_block_req[CregBlockDma]),
      .creg_rsp_o(creg_block_rsp[CregBlockDma]),
      .sys_req_o (sys_port_req[SysSrcDma]),
      .sys_rsp_i (sys_port_rsp[SysSrcDma]),
      .axi_req_o (dma_req_o),
      .axi_rsp_i (dma_rsp_i),
      .cmd_i     (dma_cmd),
      .state_o   (dma_state),
      .status_o  (dma_status[Cfg.dma_channels-1:0]),
      .bytes_o   (dma_bytes[Cfg.dma_channels-1:0]),
      .irq_o     (dma_irq[Cfg.dma_channels-1:0])
  );

  // Channels that are not built read as zero in the host window, and their
  // interrupt sources stay low.
  if (Cfg.dma_channels < DmaChannels) begin : g_dma_unbuilt
    assign dma_status[DmaChannels-1:Cfg.dma_channels] = '0;
    assign dma_bytes[DmaChannels-1:Cfg.dma_channels] = '0;
    assign dma_irq[DmaChannels-1:Cfg.dma_channels] = '0;
  end

  // INTERRUPTS
  // Internal sources 24 to 31, in the order of the interrupt registers
  logic [7:0] internal_irq;
  logic       dbg_perf_irq;
  logic       dbg_monitor_irq;

  always_comb begin
    internal_irq = '0;
    internal_irq[IrqSrcDcacheBusErr-IrqSrcInternal] = dcache_bus_err_irq;
    internal_irq[IrqSrcPerfOverflow-IrqSrcInternal] = dbg_perf_irq;
    internal_irq[IrqSrcDebug-IrqSrcInternal] = dbg_monitor_irq;
    internal_irq[IrqSrcSequencer-IrqSrcInternal] = cmd_ended;
  end

  mz_irq #(
      .Cfg(Cfg)
  ) u_irq (
      .clk_i         (clk_i),
      .rst_ni        (core_rst_n),
      .irq_i         (irq_i),
      .a2d_pending_i (a2d_pending),
      .dma_irq_i     (dma_irq),
      .internal_irq_i(internal_irq),
      .creg_req_i    (creg_block_req[CregBlockIrq]),
      .creg_rsp_o    (creg_block_rsp[CregBlockIrq]),
      .irq_pending_o (irq_pending),
      .irq_req_o     (irq_req),
      .irq_ack_i     (irq_ack)
  );

  // DEBUG
  // An I-cache read with ARID bit 2 set is a prefetch. Any other cache read
  // is a demand miss.
  localparam int unsigned IcachePrefetchIdBit = 2;

  logic          [1:0] cache_fill;
  logic          [1:0] cache_miss;
  logic                icache_prefetch;
  mz_dbg_trace_t       dbg_trace;

  assign cache_fill = {
    cache_client_req[1].ar_valid && cache_client_rsp[1].ar_ready,
    cache_client_req[0].ar_valid && cache_client_rsp[0].ar_ready
  };
  assign icache_prefetch = cache_fill[0] && cache_client_req[0].ar.id[IcachePrefetchIdBit];
  assign cache_miss = {cache_fill[1], cache_fill[0] && !icache_prefetch};

  mz_debug #(
      .Cfg      (Cfg),
      .apb_req_t(apb_req_t),
      .apb_rsp_t(apb_rsp_t)
  ) u_debug (
      .clk_i            (clk_i),
      .rst_ni           (sys_rst_n),
      .dbg_req_ni       (dbg_rst_n),
      .apb_req_i        (apb_req_i),
      .apb_rsp_o        (apb_rsp_o),
      .sys_req_o        (sys_port_req[SysSrcDebug]),
      .sys_rsp_i        (sys_port_rsp[SysSrcDebug]),
      .core_o           (dbg_core_req),
      .core_i           (dbg_core_rsp),
      .cache_miss_i     (cache_miss),
      .icache_prefetch_i(icache_prefetch),
      .perf_irq_o       (dbg_perf_irq),
      .irq_o            (dbg_monitor_irq),
      .trace_o          (dbg_trace)
  );

  // TRACE
  // The trace leaves through a register to keep it off the output budget, and
  // every record takes the same one-cycle delay to keep their order.
  always_ff @(posedge clk_i or negedge sys_rst_n) begin
    if (!sys_rst_n) begin
      trace_o <= '0;
    end else begin
      trace_o.retire <= retire;
      trace_o.sys_write <= sys_write;
      trace_o.itcm_write <= itcm_write;
      trace_o.mpu <= mpu_trace;
      trace_o.dbg <= dbg_trace;
      trace_o.irq.inputs <= {internal_irq, dma_irq};
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  // A flop whose reset is already low when simulation starts takes it at the
  // first clock, so the check starts one edge into the reset.
  masters_quiet_in_reset :
  assert property (@(posedge clk_i) !sys_rst_n |=> sys_rst_n ||
    (!cache_req_o.aw_valid && !cache_req_o.ar_valid && !cache_req_o.w_valid &&
    !dma_req_o.aw_valid && !dma_req_o.ar_valid && !dma_req_o.w_valid));
`endif

endmodule
