// Unit testbench of mz_sys_arb with a random-latency in-order slave.
module tb_sys_arb;
  import mz_pkg::*;

  localparam int unsigned NumPorts = 3;
  localparam int unsigned Cycles = 50000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #5 clk = ~clk;

  mz_sys_req_t [NumPorts-1:0] port_req;
  mz_sys_rsp_t [NumPorts-1:0] port_rsp;
  mz_sys_req_t                sys_req;
  mz_sys_rsp_t                sys_rsp;

  mz_sys_arb #(
      .NumPorts(NumPorts)
  ) dut (
      .clk_i     (clk),
      .rst_ni    (rst_n),
      .port_req_i(port_req),
      .port_rsp_o(port_rsp),
      .sys_req_o (sys_req),
      .sys_rsp_i (sys_rsp)
  );

  int errors = 0;
  int cycle = 0;

  function automatic void fail(string msg);
    errors++;
    if (errors <= 20) $display("ERROR cycle %0d: %s", cycle, msg);
  endfunction

  // Each request carries its port and sequence number in wdata
  int     sent          [NumPorts];
  int     granted       [NumPorts];
  int     answered      [NumPorts];
  int     waiting       [NumPorts];
  int     max_wait = 0;

  // The slave grants at random, answers in order after 1 to 4 cycles, and
  // returns the request's wdata as read data.
  block_t slave_data    [       $];
  int     slave_due     [       $];
  int     gnt_rate = 70;

  always_comb begin
    sys_rsp = '0;
    sys_rsp.gnt = sys_req.valid && gnt_now;
    if (slave_due.size() != 0 && slave_due[0] <= cycle) begin
      sys_rsp.rvalid = 1'b1;
      sys_rsp.rdata  = slave_data[0];
    end
  end

  bit gnt_now = 1'b0;
  bit stop = 1'b0;
  bit taken[NumPorts];
  int passed_over[NumPorts];  // grants to other ports while this one waited

  // Requests change only at the falling edge
  always @(negedge clk) begin
    gnt_now = $urandom_range(0, 99) < gnt_rate;
    for (int p = 0; p < NumPorts; p++) begin
      if (taken[p]) begin
        port_req[p].valid = 1'b0;
        taken[p] = 1'b0;
      end
      if (!stop && !port_req[p].valid && $urandom_range(0, 99) < 40) begin
        port_req[p] = '0;
        port_req[p].valid = 1'b1;
        port_req[p].we = 1'($urandom_range(0, 1));
        port_req[p].addr = $urandom;
        port_req[p].wdata = {32'(p), 32'(sent[p]), $urandom, $urandom};
        sent[p]++;
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n) begin
      cycle++;
      if (sys_rsp.rvalid) begin
        void'(slave_data.pop_front());
        void'(slave_due.pop_front());
      end
      for (int p = 0; p < NumPorts; p++) begin
        if (port_rsp[p].rvalid) begin
          if (port_rsp[p].rdata[127:96] != 32'(p) || port_rsp[p].rdata[95:64] != 32'(answered[p])) begin
            fail($sformatf(
                 "port %0d response %0d carries port %0d sequence %0d",
                 p,
                 answered[p],
                 port_rsp[p].rdata[127:96],
                 port_rsp[p].rdata[95:64]
                 ));
          end
          answered[p]++;
        end
        if (port_rsp[p].gnt) begin
          if (!port_req[p].valid) fail($sformatf("port %0d granted without a request", p));
          granted[p]++;
          waiting[p] = 0;
          passed_over[p] = 0;
          taken[p] = 1'b1;
        end else if (port_req[p].valid) begin
          if (sys_req.valid && sys_rsp.gnt) begin
            passed_over[p]++;
            if (passed_over[p] >= NumPorts)
              fail($sformatf("port %0d passed over %0d times", p, passed_over[p]));
          end
          waiting[p]++;
          if (waiting[p] > max_wait) max_wait = waiting[p];
        end
      end
      if (sys_req.valid && sys_rsp.gnt) begin
        int grants;
        grants = 0;
        for (int p = 0; p < NumPorts; p++) grants += int'(port_rsp[p].gnt);
        if (grants != 1) fail("downstream grant not passed to exactly one port");
        if (int'(sys_req.src) >= NumPorts || !port_rsp[sys_req.src].gnt) fail("source field wrong");
        slave_data.push_back(sys_req.wdata);
        slave_due.push_back(cycle + $urandom_range(1, 4));
      end
      if (cycle > Cycles + 1000) begin
        fail("watchdog expired");
        $finish;
      end
    end
  end

  // A refused request must stay on the port unchanged
  mz_sys_req_t last_req;
  bit          last_refused = 1'b0;

  always @(posedge clk) begin
    if (rst_n) begin
      if (last_refused && sys_req !== last_req) fail("refused request changed on the port");
      last_refused = sys_req.valid && !sys_rsp.gnt;
      last_req = sys_req;
    end
  end

  initial begin
    int unsigned seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    for (int p = 0; p < NumPorts; p++) begin
      port_req[p] = '0;
      sent[p] = 0;
      granted[p] = 0;
      answered[p] = 0;
      waiting[p] = 0;
      taken[p] = 1'b0;
      passed_over[p] = 0;
    end
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    repeat (Cycles / 2) @(negedge clk);
    gnt_rate = 100;
    repeat (Cycles / 2) @(negedge clk);
    stop = 1'b1;
    repeat (40) @(negedge clk);
    for (int p = 0; p < NumPorts; p++) begin
      if (port_req[p].valid) fail($sformatf("port %0d request never granted", p));
    end
    for (int p = 0; p < NumPorts; p++) begin
      if (answered[p] != granted[p])
        fail($sformatf("port %0d: %0d grants, %0d responses", p, granted[p], answered[p]));
    end
    $display("tb_sys_arb: seed %0d, grants %0d %0d %0d, longest wait %0d cycles", seed, granted[0],
             granted[1], granted[2], max_wait);
    if (errors != 0) begin
      $display("tb_sys_arb: FAILED with %0d errors", errors);
      $fatal(1);
    end
    $display("tb_sys_arb: PASSED");
    $finish;
  end

endmodule
