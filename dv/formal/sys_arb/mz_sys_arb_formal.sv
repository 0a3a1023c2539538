// Checks grants, waiting and response routing of mz_sys_arb.
module mz_sys_arb_formal
  import mz_pkg::*;
#(
    parameter int unsigned RspDepth = 4,
    parameter int unsigned StimulusWidth = 64
) (
    input  logic                     clk_i,
    input  logic                     rst_ni,
    input  logic [StimulusWidth-1:0] stimulus_i,
    output logic                     checked_o
);

  localparam int unsigned NumPorts = 3;
  localparam int unsigned PortBits = 12;
  localparam int unsigned SlaveBit = NumPorts * PortBits;
  localparam int unsigned WatchBit = SlaveBit + 4;
  localparam int unsigned OpenWidth = 4;

  typedef logic [1:0] port_t;
  typedef logic [OpenWidth-1:0] open_t;

  mz_sys_req_t [NumPorts-1:0] port_req;
  mz_sys_rsp_t [NumPorts-1:0] port_rsp;
  mz_sys_req_t                sys_req;
  mz_sys_rsp_t                sys_rsp;

  mz_sys_arb #(
      .NumPorts(NumPorts),
      .RspDepth(RspDepth)
  ) u_arb (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .port_req_i(port_req),
      .port_rsp_o(port_rsp),
      .sys_req_o (sys_req),
      .sys_rsp_i (sys_rsp)
  );

  // REQUESTERS
  // A requester keeps its request, payload included, until it is granted.
  logic        [NumPorts-1:0] hold_q;
  mz_sys_req_t [NumPorts-1:0] held_q;
  logic        [NumPorts-1:0] grant;

  always_comb begin
    for (int p = 0; p < NumPorts; p++) begin
      logic [PortBits-1:0] bits;
      mz_sys_req_t fresh;
      bits = stimulus_i[p*PortBits+:PortBits];
      fresh = '0;
      fresh.valid = bits[0] && bits[1];
      fresh.we = bits[2];
      fresh.addr[6:4] = bits[5:3];
      fresh.wdata[3:0] = bits[9:6];
      fresh.be[1:0] = bits[11:10];
      port_req[p] = hold_q[p] ? held_q[p] : fresh;
      grant[p] = port_rsp[p].gnt;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hold_q <= '0;
      held_q <= '0;
    end else begin
      for (int p = 0; p < NumPorts; p++) begin
        hold_q[p] <= port_req[p].valid && !grant[p];
        held_q[p] <= port_req[p];
      end
    end
  end

  // SLAVE
  // The TCM answers every taken request once and in order, at the earliest
  // in the cycle after it was taken.
  open_t open_q;
  logic  taken;

  assign taken = sys_req.valid && sys_rsp.gnt;

  always_comb begin
    sys_rsp = '0;
    sys_rsp.gnt = stimulus_i[SlaveBit];
    sys_rsp.rvalid = stimulus_i[SlaveBit+1] && open_q != '0;
    sys_rsp.rdata[1:0] = stimulus_i[SlaveBit+2+:2];
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_q <= '0;
    end else begin
      open_q <= open_q + open_t'(taken) - open_t'(sys_rsp.rvalid);
    end
  end

  // REFUSED REQUEST
  logic refused_q;
  mz_sys_req_t refused_req_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      refused_q     <= 1'b0;
      refused_req_q <= '0;
    end else begin
      refused_q     <= sys_req.valid && !sys_rsp.gnt;
      refused_req_q <= sys_req;
    end
  end

  // WAITING PORTS
  // Grants to the other ports are counted while a port waits with its
  // request up, and round robin allows two of them.
  logic [NumPorts-1:0][1:0] passed_q;
  logic [NumPorts-1:0]      overtaken;

  always_comb begin
    for (int p = 0; p < NumPorts; p++) begin
      overtaken[p] = port_req[p].valid && !grant[p] && (grant & ~(NumPorts'(1) << p)) != '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      passed_q <= '0;
    end else begin
      for (int p = 0; p < NumPorts; p++) begin
        if (!port_req[p].valid || grant[p]) begin
          passed_q[p] <= '0;
        end else if (overtaken[p] && passed_q[p] != 2'd3) begin
          passed_q[p] <= passed_q[p] + 1'b1;
        end
      end
    end
  end

  // WATCHED REQUEST
  // A grant chosen freely is followed until its response, which must come
  // after the responses of the requests taken before it.
  logic  watched_q;
  port_t watched_port_q;
  open_t ahead_q;
  logic  watch_start;
  logic  watched_response;

  assign watch_start = stimulus_i[WatchBit] && taken && !watched_q;
  assign watched_response = watched_q && sys_rsp.rvalid && ahead_q == '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      watched_q      <= 1'b0;
      watched_port_q <= '0;
      ahead_q        <= '0;
    end else if (watch_start) begin
      watched_q      <= 1'b1;
      watched_port_q <= port_t'(sys_req.src);
      ahead_q        <= open_q - open_t'(sys_rsp.rvalid);
    end else if (watched_q && sys_rsp.rvalid) begin
      if (ahead_q == '0) begin
        watched_q <= 1'b0;
      end else begin
        ahead_q <= ahead_q - 1'b1;
      end
    end
  end

  // EXPECTED RESULTS
  logic grant_ok;
  logic forward_ok;
  logic refused_ok;
  logic starvation_ok;
  logic route_ok;
  logic [NumPorts-1:0] response;

  always_comb begin
    grant_ok = 1'b1;
    starvation_ok = 1'b1;
    for (int p = 0; p < NumPorts; p++) begin
      grant_ok = grant_ok && grant[p] == (taken && sys_req.src == mz_sys_src_e'(p));
      starvation_ok = starvation_ok && !(overtaken[p] && passed_q[p] >= 2'd2);
      response[p] = port_rsp[p].rvalid;
    end
    forward_ok = !sys_req.valid || (int'(sys_req.src) < NumPorts &&
        port_req[sys_req.src].valid && port_req[sys_req.src].we == sys_req.we &&
        port_req[sys_req.src].addr == sys_req.addr &&
        port_req[sys_req.src].wdata == sys_req.wdata && port_req[sys_req.src].be == sys_req.be);
    refused_ok = !refused_q || (sys_req.valid && sys_req == refused_req_q);
    route_ok = response == (sys_rsp.rvalid ? response & -response : '0) &&
        (!watched_response || response == NumPorts'(1) << watched_port_q);
  end

  assign checked_o = watched_response;

  // PROPERTIES
`ifdef FORMAL
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  always_comb begin
    assume (rst_ni == started_q);
  end

  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      grant_single : assert (grant_ok);
      grant_forwarded : assert (forward_ok);
      refused_stays : assert (refused_ok);
      starvation : assert (starvation_ok);
      response_routed : assert (route_ok);
    end
  end
`else
  grant_single :
  assert property (@(posedge clk_i) disable iff (!rst_ni) grant_ok);

  grant_forwarded :
  assert property (@(posedge clk_i) disable iff (!rst_ni) forward_ok);

  refused_stays :
  assert property (@(posedge clk_i) disable iff (!rst_ni) refused_ok);

  starvation :
  assert property (@(posedge clk_i) disable iff (!rst_ni) starvation_ok);

  response_routed :
  assert property (@(posedge clk_i) disable iff (!rst_ni) route_ok);
`endif

endmodule
