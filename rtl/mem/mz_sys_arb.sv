// Round-robin arbiter of the system port with in-order response routing.
module mz_sys_arb
  import mz_pkg::*;
#(
    parameter mz_cfg_t Cfg = MzDefaultCfg,
    parameter type sys_req_t = mz_sys_req_t,
    parameter type sys_rsp_t = mz_sys_rsp_t,
    parameter int unsigned NumPorts = 3,
    parameter int unsigned RspDepth = 4,
    localparam int unsigned PortWidth = (NumPorts > 1) ? $clog2(NumPorts) : 1
) (
    input  logic                    clk_i,
    // Assertions also read the reset in their disable condition
    /* verilator lint_off SYNCASYNCNET */
    input  logic                    rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  sys_req_t [NumPorts-1:0] port_req_i,
    output sys_rsp_t [NumPorts-1:0] port_rsp_o,
    output sys_req_t                sys_req_o,
    input  sys_rsp_t                sys_rsp_i
);

  localparam int unsigned PtrWidth = $clog2(RspDepth);
  localparam int unsigned CountWidth = $clog2(RspDepth + 1);

  typedef logic [PortWidth-1:0] port_t;

  // The configuration has no arbiter option
  mz_cfg_t unused_cfg;
  assign unused_cfg = Cfg;

  // RESPONSE ORDER QUEUE
  port_t                  order_q       [RspDepth];
  logic  [  PtrWidth-1:0] order_wr_q;
  logic  [  PtrWidth-1:0] order_rd_q;
  logic  [CountWidth-1:0] order_count_q;
  logic                   order_full;
  logic                   push;
  logic                   pop;

  assign order_full = order_count_q == CountWidth'(RspDepth);

  // PORT CHOICE
  // A refused request stays on the port until granted, because the TCM
  // counts its wait and claims banks for it.
  logic  locked_q;
  port_t locked_port_q;
  port_t next_q;
  port_t choice;
  logic  choice_valid;

  always_comb begin
    choice = locked_port_q;
    choice_valid = locked_q;
    if (!locked_q) begin
      for (int k = NumPorts - 1; k >= 0; k--) begin
        automatic int unsigned candidate = int'(next_q) + k;
        if (candidate >= NumPorts) begin
          candidate -= NumPorts;
        end
        if (port_req_i[candidate].valid) begin
          choice = port_t'(candidate);
          choice_valid = 1'b1;
        end
      end
    end
  end

  always_comb begin
    sys_req_o = port_req_i[choice];
    sys_req_o.src = mz_sys_src_e'(choice);
    sys_req_o.valid = choice_valid && (locked_q || !order_full);
  end

  assign push = sys_req_o.valid && sys_rsp_i.gnt;
  assign pop  = sys_rsp_i.rvalid;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      locked_q <= 1'b0;
      locked_port_q <= '0;
      next_q <= '0;
    end else begin
      locked_q <= sys_req_o.valid && !sys_rsp_i.gnt;
      locked_port_q <= choice;
      if (push) begin
        next_q <= (choice == port_t'(NumPorts - 1)) ? '0 : choice + port_t'(1);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      order_wr_q <= '0;
      order_rd_q <= '0;
      order_count_q <= '0;
    end else begin
      if (push) begin
        order_wr_q <= order_wr_q + PtrWidth'(1);
      end
      if (pop) begin
        order_rd_q <= order_rd_q + PtrWidth'(1);
      end
      order_count_q <= order_count_q + CountWidth'(push) - CountWidth'(pop);
    end
  end

  always_ff @(posedge clk_i) begin
    if (push) begin
      order_q[order_wr_q] <= choice;
    end
  end

  // RESPONSES
  always_comb begin
    for (int p = 0; p < NumPorts; p++) begin
      port_rsp_o[p] = sys_rsp_i;
      port_rsp_o[p].gnt = push && (choice == port_t'(p));
      port_rsp_o[p].rvalid = pop && (order_q[order_rd_q] == port_t'(p));
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  initial begin
    assert (RspDepth >= 2 && (RspDepth & (RspDepth - 1)) == 0)
    else $fatal(1, "mz_sys_arb: response depth must be a power of two");
  end

  response_expected :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pop |-> order_count_q != '0);

  no_push_when_full :
  assert property (@(posedge clk_i) disable iff (!rst_ni) push |-> !order_full || pop);

  locked_port_still_valid :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      locked_q |-> port_req_i[locked_port_q].valid);
`endif

endmodule
