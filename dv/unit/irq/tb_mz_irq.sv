// Unit testbench of mz_irq against its own model of pending, priority and nesting rules.
module tb_mz_irq;
  import mz_pkg::*;

  localparam int NumSources = 64;
  localparam int NumLevels = 8;
  localparam int LevelNone = 8;
  localparam int EdgeFirst = 16;
  localparam int NumEdge = 16;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #5 clk = ~clk;

  // DUT
  logic [31:0] irq;
  logic [15:0] a2d;
  logic [7:0] dma_irq;
  logic [7:0] internal_irq;
  mz_creg_req_t creg_req;
  mz_creg_rsp_t creg_rsp;
  logic irq_pending;
  mz_irq_req_t irq_req;
  mz_irq_ack_t irq_ack;

  mz_irq u_dut (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .irq_i         (irq),
      .a2d_pending_i (a2d),
      .dma_irq_i     (dma_irq),
      .internal_irq_i(internal_irq),
      .creg_req_i    (creg_req),
      .creg_rsp_o    (creg_rsp),
      .irq_pending_o (irq_pending),
      .irq_req_o     (irq_req),
      .irq_ack_i     (irq_ack)
  );

  // MODEL STATE
  logic [31:0] m_irq_q;
  logic [NumEdge-1:0] m_edge_in_q;
  logic [NumEdge-1:0] m_edge_pending;
  logic [NumSources-1:0] m_enable;
  int m_priority[NumSources];
  logic [NumLevels-1:0] m_active;
  logic [31:0] m_saved_pc[NumLevels];
  logic [1:0] m_saved_status[NumLevels];

  // Best request and priority-write flag of the last two cycles
  int best_history[2];
  int best_priority_history[2];
  bit kill_history[2];

  function automatic logic [NumSources-1:0] m_pending();
    return {m_irq_q, m_edge_pending, a2d};
  endfunction

  function automatic int m_level();
    for (int p = 0; p < NumLevels; p++) begin
      if (m_active[p]) return p;
    end
    return LevelNone;
  endfunction

  // Lowest priority number first, then the lowest source
  function automatic int m_best();
    logic [NumSources-1:0] request;
    int best;
    request = m_pending() & m_enable;
    best = -1;
    for (int s = 0; s < NumSources; s++) begin
      if (request[s] && (best < 0 || m_priority[s] < m_priority[best])) best = s;
    end
    return best;
  endfunction

  function automatic logic [31:0] m_read(input int offset, output bit err);
    logic [31:0] value;
    logic [NumSources-1:0] pending;
    pending = m_pending();
    err = 1'b0;
    value = '0;
    if (offset >= 'h020 && offset < 'h040) begin
      for (int k = 0; k < 8; k++) value[4*k+:4] = 4'(m_priority[8*((offset-'h020)/4)+k]);
    end else begin
      case (offset)
        'h000:   value = pending[31:0];
        'h004:   value = pending[63:32];
        'h008:   value = '0;
        'h010:   value = m_enable[31:0];
        'h014:   value = m_enable[63:32];
        'h040:   value = 32'(m_active);
        default: err = 1'b1;
      endcase
    end
    return value;
  endfunction

  // STIMULUS AND CHECKS
  int errors = 0;
  int cycles;
  int cycle;
  int seed;
  int n_enter = 0;
  int n_reti = 0;
  int n_preempt = 0;
  int n_kill_seen = 0;
  int n_clear_race = 0;
  int n_reads = 0;
  int max_depth = 0;
  int worst_wait = 0;
  int wait_cycles = 0;
  int ie_percent;
  int reti_percent;
  bit sparse;

  task automatic fail(input string what);
    errors++;
    if (errors <= 20) $display("ERROR cycle=%0d %s", cycle, what);
  endtask

  function automatic int depth();
    int count = 0;
    for (int p = 0; p < NumLevels; p++) count += int'(m_active[p]);
    return count;
  endfunction

  task automatic drive_sources();
    for (int b = 0; b < 32; b++) begin
      if ($urandom_range(999) < 8) irq[b] = ~irq[b];
    end
    for (int b = 0; b < 16; b++) begin
      if ($urandom_range(999) < 6) a2d[b] = ~a2d[b];
    end
    dma_irq = '0;
    internal_irq = '0;
    for (int b = 0; b < 8; b++) begin
      if ($urandom_range(999) < 10) dma_irq[b] = 1'b1;
      if ($urandom_range(999) < 10) internal_irq[b] = 1'b1;
    end
  endtask

  task automatic drive_register();
    int pick;
    int offset;
    creg_req = '0;
    pick = $urandom_range(99);
    if (pick < 30) begin
      return;
    end
    case ($urandom_range(
        9
    ))
      0: offset = 'h000;
      1: offset = 'h004;
      2: offset = 'h008;
      3: offset = 'h010;
      4: offset = 'h014;
      5, 6: offset = 'h020 + 4 * $urandom_range(7);
      7: offset = 'h040;
      8: offset = 4 * $urandom_range('h3FF);
      default: offset = 'h00C + 4 * $urandom_range(1);
    endcase
    creg_req.valid = 1'b1;
    creg_req.offset = 16'h1000 | 16'(offset);
    creg_req.we = (pick < 55);
    creg_req.wdata = $urandom;
    if (offset == 'h010 || offset == 'h014) begin
      if (sparse) creg_req.wdata &= $urandom & $urandom;
      else creg_req.wdata |= $urandom;
    end
  endtask

  // Sources 16 to 23 at priorities 7 down to 0, raised one by one, so every level nests
  task automatic ladder_register(input int step);
    int phase_step;
    creg_req   = '0;
    phase_step = step % 400;
    if (step < 3) begin
      creg_req.valid = 1'b1;
      creg_req.we = 1'b1;
      creg_req.offset = step == 0 ? 16'h1010 : step == 1 ? 16'h1014 : 16'h1028;
      creg_req.wdata = step == 0 ? 32'h00FF_0000 : step == 1 ? 32'h0 : 32'h0123_4567;
    end else if (phase_step >= 10 && phase_step < 170 && phase_step % 20 == 10) begin
      creg_req.valid = 1'b1;
      creg_req.we = 1'b1;
      creg_req.offset = 16'h1008;
      creg_req.wdata = 32'h1 << (16 + (phase_step - 10) / 20);
    end
  endtask

  // Model update at the coming clock edge
  task automatic model_step();
    logic [NumEdge-1:0] edge_in;
    logic [NumEdge-1:0] set;
    logic [NumEdge-1:0] clear;
    int offset;
    bit known;
    bit err;
    int level;

    edge_in = {internal_irq, dma_irq};
    set = edge_in & ~m_edge_in_q;
    clear = '0;
    offset = int'(creg_req.offset[11:0]) & 'hFFC;
    void'(m_read(offset, err));
    known = !err;

    // Entry uses the priorities from before this cycle's write
    level = m_level();
    if (irq_ack.enter) begin
      int source = int'(irq_req.source);
      m_active[m_priority[source]] = 1'b1;
      m_saved_pc[m_priority[source]] = {irq_ack.pc[31:2], 2'b00};
      m_saved_status[m_priority[source]] = irq_ack.status;
      if (source >= EdgeFirst && source < EdgeFirst + NumEdge) clear[source-EdgeFirst] = 1'b1;
    end else if (irq_ack.reti) begin
      m_active[level] = 1'b0;
    end

    if (creg_req.valid && creg_req.we && known) begin
      case (offset)
        'h000: clear |= creg_req.wdata[EdgeFirst+:NumEdge];
        'h008: set |= creg_req.wdata[EdgeFirst+:NumEdge];
        'h010: m_enable[31:0] = creg_req.wdata;
        'h014: m_enable[63:32] = creg_req.wdata;
        default: begin
          if (offset >= 'h020 && offset < 'h040) begin
            for (int k = 0; k < 8; k++)
            m_priority[8*((offset-'h020)/4)+k] = int'(creg_req.wdata[4*k+:3]);
          end
        end
      endcase
    end

    if ((set & clear) != '0) n_clear_race++;
    m_edge_pending = (m_edge_pending & ~clear) | set;
    m_edge_in_q = edge_in;
    m_irq_q = irq;
  endtask

  task automatic check_cycle();
    int level;
    int expected_source;
    bit expected_pending;
    bit err;
    logic [31:0] value;
    logic [NumSources-1:0] pending;

    level   = m_level();
    pending = m_pending();

    if (int'(irq_req.ilevel) != level)
      fail($sformatf("ilevel seen=%0d expected=%0d", irq_req.ilevel, level));
    if (level != LevelNone) begin
      if (irq_req.ret_pc != m_saved_pc[level] || irq_req.ret_status != m_saved_status[level]) begin
        fail($sformatf(
             "top of stack level=%0d pc seen=%h expected=%h",
             level,
             irq_req.ret_pc,
             m_saved_pc[level]
             ));
      end
    end

    // The candidate is the best request of two cycles ago, checked against this cycle
    expected_source = best_history[1];
    expected_pending = !kill_history[0] && !kill_history[1] && expected_source >= 0
        && pending[expected_source] && m_enable[expected_source]
        && best_priority_history[1] < level;
    if (irq_pending !== expected_pending) begin
      fail($sformatf(
           "irq_pending seen=%0b expected=%0b source=%0d",
           irq_pending,
           expected_pending,
           expected_source
           ));
    end else if (irq_pending && int'(irq_req.source) != expected_source) begin
      fail($sformatf("source seen=%0d expected=%0d", irq_req.source, expected_source));
    end

    // Legality on its own terms
    if (irq_pending) begin
      int source = int'(irq_req.source);
      if (!pending[source] || !m_enable[source] || m_priority[source] >= level) begin
        fail($sformatf("illegal candidate %0d", source));
      end
    end

    // Longest run of cycles with a takeable request and no candidate, for the summary
    if (m_best() >= 0 && m_priority[m_best()] < level && !irq_pending) wait_cycles++;
    else wait_cycles = 0;
    if (wait_cycles > worst_wait) worst_wait = wait_cycles;

    if (creg_req.valid) begin
      value = m_read(int'(creg_req.offset[11:0]) & 'hFFC, err);
      if (creg_rsp.err !== err)
        fail($sformatf("err offset=%h seen=%0b", creg_req.offset, creg_rsp.err));
      if (!creg_req.we && !err) begin
        n_reads++;
        if (creg_rsp.rdata !== value) begin
          fail($sformatf(
               "read offset=%h seen=%h expected=%h", creg_req.offset, creg_rsp.rdata, value));
        end
      end
    end
  endtask

  task automatic drive_core();
    int level;
    level   = m_level();
    irq_ack = '0;
    if (irq_pending && $urandom_range(99) < ie_percent) begin
      irq_ack.enter = 1'b1;
      irq_ack.pc = $urandom & 32'hFFFF_FFFC;
      irq_ack.status = 2'($urandom);
      n_enter++;
      if (level != LevelNone) n_preempt++;
    end else if (level != LevelNone && $urandom_range(99) < reti_percent) begin
      irq_ack.reti = 1'b1;
      n_reti++;
    end
  endtask

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("cycles=%d", cycles)) cycles = 200000;
    void'($urandom(seed));
    irq = '0;
    a2d = '0;
    dma_irq = '0;
    internal_irq = '0;
    creg_req = '0;
    irq_ack = '0;
    m_irq_q = '0;
    m_edge_in_q = '0;
    m_edge_pending = '0;
    m_enable = '0;
    m_active = '0;
    for (int s = 0; s < NumSources; s++) m_priority[s] = 0;
    for (int p = 0; p < NumLevels; p++) begin
      m_saved_pc[p] = '0;
      m_saved_status[p] = '0;
    end
    best_history = '{-1, -1};
    best_priority_history = '{0, 0};
    kill_history = '{0, 0};
    ie_percent = 80;
    reti_percent = 12;
    sparse = 1'b0;

    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    for (int n = 0; n < cycles; n++) begin
      int best;
      bit kill;
      @(negedge clk);
      cycle = n;
      // Quiet and busy phases, so nesting goes deep and the stack also empties
      if (n % 5000 == 0) begin
        ie_percent = (n / 5000) % 4 == 0 ? 20 : (n / 5000) % 4 == 3 ? 100 : 90;
        sparse = (n / 5000) % 4 == 2;
        reti_percent = sparse ? 1 : 12;
      end
      drive_sources();
      if ((n / 5000) % 4 == 3) begin
        dma_irq = '0;
        internal_irq = '0;
        reti_percent = ((n % 5000) % 400) < 200 ? 0 : 20;
        ladder_register(n % 5000);
      end else begin
        drive_register();
      end
      #1;
      drive_core();
      #1;
      check_cycle();

      best = m_best();
      kill = creg_req.valid && creg_req.we && (int'(creg_req.offset[11:0]) >= 'h020)
          && (int'(creg_req.offset[11:0]) < 'h040);
      if (kill) n_kill_seen++;
      best_history[1] = best_history[0];
      best_priority_history[1] = best_priority_history[0];
      kill_history[1] = kill_history[0];
      best_history[0] = best;
      best_priority_history[0] = best >= 0 ? m_priority[best] : 0;
      kill_history[0] = kill;

      if (depth() > max_depth) max_depth = depth();
      model_step();
    end

    $display("tb_mz_irq: seed=%0d cycles=%0d entries=%0d preemptions=%0d returns=%0d", seed,
             cycles, n_enter, n_preempt, n_reti);
    $display(
        "tb_mz_irq: max_depth=%0d reads=%0d priority_writes=%0d set_clear_races=%0d worst_wait=%0d",
        max_depth, n_reads, n_kill_seen, n_clear_race, worst_wait);
    if (n_enter < 1000 || n_preempt < 100 || max_depth < NumLevels || n_clear_race < 1
        || n_reads < 1000) begin
      fail("too little exercised");
    end
    if (errors != 0) begin
      $display("tb_mz_irq: FAILED with %0d errors", errors);
      $fatal(1);
    end
    $display("tb_mz_irq: PASSED");
    $finish;
  end

endmodule
