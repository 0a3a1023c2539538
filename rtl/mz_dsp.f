rtl/mz_pkg.sv
rtl/core/mz_issue_pkg.sv
rtl/common/mz_ram_sp.sv
rtl/common/mz_reset_sync.sv
rtl/common/mz_creg_mux.sv
rtl/core/exu/mz_alu.sv
rtl/core/exu/mz_mul32.sv
rtl/core/exu/mz_dmac.sv
rtl/core/exu/mz_xshift.sv
rtl/core/mz_fetch_pkg.sv
rtl/mpu/mz_mpu_check.sv
rtl/core/mz_btb.sv
rtl/core/mz_return_stack.sv
rtl/core/mz_loop_predecode.sv
rtl/core/mz_loop_predict.sv
rtl/core/mz_loop_buffer.sv
rtl/core/mz_fetch_queue.sv
rtl/core/mz_fetch_align.sv
rtl/core/mz_fetch_f2.sv
rtl/core/mz_loop_align.sv
rtl/core/mz_fetch_al.sv
rtl/core/mz_fetch.sv
rtl/core/mz_decode.sv
rtl/core/mz_regfile.sv
rtl/core/mz_scoreboard.sv
rtl/core/mz_commit_loop.sv
rtl/core/mz_commit_debug.sv
rtl/core/mz_commit.sv
rtl/core/mz_issue.sv
rtl/core/mz_exu_operand.sv
rtl/core/mz_exu.sv
rtl/core/mz_agu.sv
rtl/core/mz_store_buffer.sv
rtl/core/mz_lsu_pkg.sv
rtl/core/mz_lsu_ex1.sv
rtl/core/mz_lsu_port.sv
rtl/core/mz_lsu.sv
rtl/core/mz_core.sv
rtl/irq/mz_irq_arb.sv
rtl/irq/mz_irq.sv
rtl/mem/mz_dtcm.sv
rtl/mem/mz_itcm.sv
rtl/mem/mz_sys_arb.sv
rtl/mem/mz_tcm.sv
rtl/cache/mz_axi_arb.sv
rtl/cache/mz_icache_regs.sv
rtl/cache/mz_icache_walk.sv
rtl/cache/mz_icache_victim.sv
rtl/cache/mz_icache_fill.sv
rtl/cache/mz_icache.sv
rtl/cache/mz_dcache_wb.sv
rtl/cache/mz_dcache_regs.sv
rtl/cache/mz_dcache_mshr.sv
rtl/cache/mz_dcache.sv
rtl/host/mz_host.sv
rtl/host/mz_host_axi_rd.sv
rtl/host/mz_host_axi_wr.sv
rtl/host/mz_host_beat.sv
rtl/host/mz_host_decode.sv
rtl/host/mz_host_fifo.sv
rtl/host/mz_host_ring.sv
rtl/host/mz_host_regs.sv
rtl/host/mz_host_seq.sv
rtl/dma/mz_dma_chan.sv
rtl/dma/mz_dma_buf.sv
rtl/dma/mz_dma.sv
rtl/mpu/mz_mpu.sv
rtl/debug/mz_debug.sv
rtl/mz_dsp.sv
