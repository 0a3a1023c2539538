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

  // The debug unit is not built yet, so its synchronized reset only feeds the
  // idle APB responder below.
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
  logic                               irq_pending;
  mz_irq_req_t                        irq_req;
  mz_irq_ack_t                        irq_ack;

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
      .dtcm_req_o        (dtcm_req),
      .dtcm_rsp_i        (dtcm_rsp),
      .dtcm_sys_claim_i  (dtcm_sys_claim),
      .creg_req_o        (creg_req),
      .creg_rsp_i        (creg_rsp),
      .flush_region_i    (flush_region),
      .flush_region_idx_i(flush_region_idx),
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

  // Blocks of units not built yet answer every offset as reserved
  always_comb begin
    for (int unsigned index = 32'(CregBlockMpu); index < NumCregBlocks; index++) begin
      creg_block_rsp[index] = '0;
      creg_block_rsp[index].err = 1'b1;
    end
  end

  // I-cache stand-in: every DRAM fetch returns a bus error, so it traps
  // precisely instead of waiting for a fill that never comes.
  always_comb begin
    icache_fetch_rsp = '0;
    icache_fetch_rsp.valid = icache_fetch_req.valid;
    icache_fetch_rsp.bus_err = '1;
  end

  // SYSTEM PORT
  mz_sys_req_t [NumSysPorts-1:0] sys_port_req;
  mz_sys_rsp_t [NumSysPorts-1:0] sys_port_rsp;
  mz_sys_req_t                   sys_req;
  mz_sys_rsp_t                   sys_rsp;

  // DMA and debug requesters are not built yet
  assign sys_port_req[SysSrcDma]   = '0;
  assign sys_port_req[SysSrcDebug] = '0;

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
      .itcm_ways_i       (2'd0),
      .sys_write_o       (sys_write)
  );

  // HOST
  logic [15:0] a2d_pending;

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
      .core_idle_i       (core_idle),
      .core_rst_no       (core_rst_req_n),
      .committed_pc_i    (committed_pc),
      .core_running_i    (core_running),
      .core_wfi_i        (core_wfi),
      .flush_region_o    (flush_region),
      .flush_region_idx_o(flush_region_idx),
      .a2d_pending_o     (a2d_pending),
      .ap_irq_o          (ap_irq_o)
  );

  // INTERRUPTS
  // The DMA, debug unit, performance counters, D-cache and command sequencer
  // have no interrupt outputs yet.
  logic [7:0] dma_irq;
  logic [7:0] internal_irq;

  assign dma_irq = '0;
  assign internal_irq = '0;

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

  // UNITS NOT BUILT YET
  // The caches, DMA, interrupt controller and debug unit come later. Their
  // masters stay idle and the APB port answers every transfer with an error.
  assign cache_req_o = '0;
  assign dma_req_o   = '0;

  // Inputs of the units not built yet are read by nothing until they land
  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_inputs;
  assign unused_inputs = ^{irq_i, creg_block_req[NumCregBlocks-1:CregBlockIrq], a2d_pending, cache_rsp_i, dma_rsp_i, icache_fetch_req.addr,
                          sys_port_rsp[SysSrcDma], sys_port_rsp[SysSrcDebug], apb_req_i.pwrite,
                          apb_req_i.paddr, apb_req_i.pwdata, apb_req_i.pstrb, apb_req_i.pprot};
  /* verilator lint_on UNUSEDSIGNAL */

  always_comb begin
    apb_rsp_o = '0;
    apb_rsp_o.pready = dbg_rst_n;
    apb_rsp_o.pslverr = apb_req_i.psel & apb_req_i.penable;
  end

  // TRACE
  // The trace leaves through a register, so the retire and write logic does
  // not add to the output budget. Both records are delayed alike, which keeps
  // their order.
  always_ff @(posedge clk_i or negedge sys_rst_n) begin
    if (!sys_rst_n) begin
      trace_o <= '0;
    end else begin
      trace_o.retire <= retire;
      trace_o.sys_write <= sys_write;
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  masters_idle :
  assert property (@(posedge clk_i) disable iff (!sys_rst_n)
    !cache_req_o.aw_valid && !cache_req_o.ar_valid && !cache_req_o.w_valid
    && !dma_req_o.aw_valid && !dma_req_o.ar_valid && !dma_req_o.w_valid);
`endif

endmodule
