rtl/mz_pkg.sv
rtl/core/mz_issue_pkg.sv
rtl/common/mz_ram_sp.sv
rtl/common/mz_reset_sync.sv
rtl/common/mz_creg_mux.sv
rtl/core/exu/mz_alu.sv
rtl/core/exu/mz_mul32.sv
rtl/core/exu/mz_dmac.sv
rtl/core/exu/mz_xshift.sv
rtl/core/mz_btb.sv
rtl/core/mz_return_stack.sv
rtl/core/mz_loop_predict.sv
rtl/core/mz_loop_buffer.sv
rtl/core/mz_fetch_queue.sv
rtl/core/mz_fetch_align.sv
rtl/core/mz_fetch.sv
rtl/core/mz_decode.sv
rtl/core/mz_regfile.sv
rtl/core/mz_scoreboard.sv
rtl/core/mz_commit.sv
rtl/core/mz_issue.sv
rtl/core/mz_exu_operand.sv
rtl/core/mz_exu.sv
rtl/core/mz_agu.sv
rtl/core/mz_store_buffer.sv
rtl/core/mz_lsu.sv
rtl/core/mz_core.sv
rtl/irq/mz_irq_arb.sv
rtl/irq/mz_irq.sv
rtl/mem/mz_dtcm.sv
rtl/mem/mz_itcm.sv
rtl/mem/mz_sys_arb.sv
rtl/mem/mz_tcm.sv
rtl/host/mz_host.sv
rtl/host/mz_host_axi_rd.sv
rtl/host/mz_host_axi_wr.sv
rtl/host/mz_host_beat.sv
rtl/host/mz_host_decode.sv
rtl/host/mz_host_fifo.sv
rtl/host/mz_host_regs.sv
rtl/host/mz_host_seq.sv
rtl/mz_dsp.sv
