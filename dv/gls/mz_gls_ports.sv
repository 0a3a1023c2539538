// Prints the width of every mz_dsp port and the bits of its control fields.
module mz_gls_ports;
  import mz_pkg::*;

  mz_axi64_req_t  host_req;
  mz_axi64_rsp_t  host_rsp;
  mz_axi128_req_t cache_req;
  mz_axi128_rsp_t cache_rsp;
  mz_axi128_req_t dma_req;
  mz_axi128_rsp_t dma_rsp;
  mz_apb_req_t    apb_req;
  mz_apb_rsp_t    apb_rsp;
  mz_trace_t      trace;

  // Each line is: direction, port, width, and for an output the mask of the
  // bits that must be known once the reset sequence ends.
  initial begin
    host_rsp = '0;
    host_rsp.aw_ready = 1'b1;
    host_rsp.w_ready = 1'b1;
    host_rsp.b_valid = 1'b1;
    host_rsp.ar_ready = 1'b1;
    host_rsp.r_valid = 1'b1;

    cache_req = '0;
    cache_req.aw_valid = 1'b1;
    cache_req.w_valid = 1'b1;
    cache_req.b_ready = 1'b1;
    cache_req.ar_valid = 1'b1;
    cache_req.r_ready = 1'b1;

    apb_rsp = '0;
    apb_rsp.pready = 1'b1;
    apb_rsp.pslverr = 1'b1;

    trace = '0;
    trace.retire.valid = 1'b1;
    trace.sys_write.valid = 1'b1;
    trace.itcm_write.valid = 1'b1;
    trace.mpu.sw_valid = 1'b1;
    trace.dbg.valid = 1'b1;

    $display("input clk_i 1");
    $display("input rst_ni 1");
    $display("input dbg_presetn_i 1");
    $display("input host_req_i %0d", $bits(host_req));
    $display("input cache_rsp_i %0d", $bits(cache_rsp));
    $display("input dma_rsp_i %0d", $bits(dma_rsp));
    $display("input apb_req_i %0d", $bits(apb_req));
    $display("input irq_i 32");
    $display("output host_rsp_o %0d %h", $bits(host_rsp), host_rsp);
    $display("output cache_req_o %0d %h", $bits(cache_req), cache_req);
    $display("output dma_req_o %0d %h", $bits(dma_req), cache_req);
    $display("output apb_rsp_o %0d %h", $bits(apb_rsp), apb_rsp);
    $display("output ap_irq_o 1 1");
    $display("output trace_o %0d %h", $bits(trace), trace);
    $finish;
  end

endmodule
