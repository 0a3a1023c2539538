// Debug host on the APB port.
module mz_apb_bfm
  import mz_pkg::*;
  import mz_tb_pkg::*;
(
    input  logic        clk_i,
    input  logic        dbg_rst_ni,
    output mz_apb_req_t req_o,
    input  mz_apb_rsp_t rsp_i
);

  int unsigned ready_limit = 200;

  initial req_o = '0;

  task automatic next_cycle();
    @(posedge clk_i);
    #1;
  endtask

  // One transfer. ok is clear when PREADY never came within the limit.
  task automatic transfer(input bit write, input logic [11:0] addr, input word_t wdata,
                          output word_t rdata, output bit slverr, output bit ok,
                          output int unsigned wait_cycles);
    req_o = '0;
    req_o.psel = 1'b1;
    req_o.pwrite = write;
    req_o.paddr = addr;
    req_o.pwdata = wdata;
    req_o.pstrb = write ? 4'hf : 4'h0;
    next_cycle();
    req_o.penable = 1'b1;
    ok = 0;
    wait_cycles = 0;
    rdata = '0;
    slverr = 0;
    while (wait_cycles <= ready_limit) begin
      @(negedge clk_i);
      if (rsp_i.pready) begin
        rdata = rsp_i.prdata;
        slverr = rsp_i.pslverr;
        ok = 1;
        break;
      end
      wait_cycles++;
    end
    next_cycle();
    req_o = '0;
  endtask

  // A write left in flight, as a debugger reset along with the port abandons it.
  // PENABLE must still fall after PREADY, or the debug unit takes a second transfer.
  task automatic start_write(input logic [11:0] addr, input word_t wdata);
    req_o = '0;
    req_o.psel = 1'b1;
    req_o.pwrite = 1'b1;
    req_o.paddr = addr;
    req_o.pwdata = wdata;
    req_o.pstrb = 4'hf;
    next_cycle();
    req_o.penable = 1'b1;
    fork
      while (req_o.penable) begin
        @(negedge clk_i);
        if (rsp_i.pready && req_o.penable) begin
          next_cycle();
          req_o = '0;
        end
      end
    join_none
  endtask

  task automatic abandon();
    req_o = '0;
  endtask

  // PREADY DURING THE DEBUG RESET
  // The reset passes a synchronizer, so the first two cycles after dbg_rst_ni
  // falls are not checked.
  int unsigned reset_cycles = 0;
  always @(negedge clk_i) begin
    if (!dbg_rst_ni) begin
      reset_cycles++;
      if (reset_cycles > 2 && rsp_i.pready && req_o.psel && req_o.penable)
        fail("port=apb field=PREADY expected=0 seen=1 during debug reset");
    end else reset_cycles = 0;
  end

endmodule
