// Interrupt controller with a stack of running levels.
module mz_irq
  import mz_pkg::*;
#(
    parameter mz_cfg_t Cfg = MzDefaultCfg,
    parameter type creg_req_t = mz_creg_req_t,
    parameter type creg_rsp_t = mz_creg_rsp_t
) (
    input logic clk_i,
    // Assertions also read the reset in their disable condition
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    // Sources
    input logic [31:0] irq_i,
    input logic [15:0] a2d_pending_i,
    input logic [ 7:0] dma_irq_i,
    input logic [ 7:0] internal_irq_i,

    // Core-local registers
    input  creg_req_t creg_req_i,
    output creg_rsp_t creg_rsp_o,

    // Commit stage
    output logic        irq_pending_o,
    output mz_irq_req_t irq_req_o,
    input  mz_irq_ack_t irq_ack_i
);

  localparam int unsigned NumSources = 1 << IrqSourceWidth;
  localparam int unsigned NumLevels = 1 << IrqLevelWidth;
  localparam int unsigned NumDoorbells = 16;
  localparam int unsigned NumEdge = 16;
  localparam int unsigned NumLevelSources = 32;
  localparam int unsigned EdgeFirst = NumDoorbells;
  localparam int unsigned PriorityWords = NumSources / 8;
  localparam logic [IrqLevelWidth:0] LevelNone = (IrqLevelWidth + 1)'(NumLevels);

  typedef logic [IrqLevelWidth-1:0] level_t;

  // SOURCE SAMPLING
  logic [NumLevelSources-1:0] irq_q;
  logic [NumEdge-1:0] edge_in;
  logic [NumEdge-1:0] edge_in_q;
  logic [NumEdge-1:0] edge_pending_q;
  logic [NumEdge-1:0] edge_set;
  logic [NumEdge-1:0] edge_clear;
  logic [NumEdge-1:0] register_set;
  logic [NumEdge-1:0] register_clear;
  logic [NumEdge-1:0] entry_clear;
  logic [NumSources-1:0] pending;

  assign edge_in = {internal_irq_i, dma_irq_i};
  assign edge_set = (edge_in & ~edge_in_q) | register_set;
  assign edge_clear = register_clear | entry_clear;

  // A set and a clear in one cycle leave the source pending
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      irq_q <= '0;
      edge_in_q <= '0;
      edge_pending_q <= '0;
    end else begin
      irq_q <= irq_i;
      edge_in_q <= edge_in;
      edge_pending_q <= (edge_pending_q & ~edge_clear) | edge_set;
    end
  end

  assign pending = {irq_q, edge_pending_q, a2d_pending_i};

  // REGISTER ACCESS
  logic [11:0] offset;
  logic known;
  logic write;
  logic is_priority;
  logic [$clog2(PriorityWords)-1:0] priority_word;
  logic [NumSources-1:0] enable_q;
  level_t [NumSources-1:0] priority_q;
  logic [NumLevels-1:0] active_q;

  assign offset = {creg_req_i.offset[11:2], 2'b00};
  assign is_priority = (offset >= IrqRegPrio) && (offset < IrqRegPrio + 12'(4 * PriorityWords));
  assign priority_word = offset[2+:$clog2(PriorityWords)];
  assign known = is_priority || (offset inside {IrqRegPending0, IrqRegPending1, IrqRegSet0,
                                            IrqRegEnable0, IrqRegEnable1, IrqRegActive});
  assign write = creg_req_i.valid && creg_req_i.we && known;

  assign register_clear = (write && offset == IrqRegPending0) ?
      creg_req_i.wdata[EdgeFirst+:NumEdge] : '0;
  assign register_set = (write && offset == IrqRegSet0) ? creg_req_i.wdata[EdgeFirst+:NumEdge] : '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      enable_q   <= '0;
      priority_q <= '0;
    end else if (write) begin
      if (offset == IrqRegEnable0) begin
        enable_q[31:0] <= creg_req_i.wdata;
      end
      if (offset == IrqRegEnable1) begin
        enable_q[63:32] <= creg_req_i.wdata;
      end
      if (is_priority) begin
        for (int k = 0; k < 8; k++) begin
          priority_q[8*priority_word+k] <= creg_req_i.wdata[4*k+:IrqLevelWidth];
        end
      end
    end
  end

  word_t priority_read;

  always_comb begin
    priority_read = '0;
    for (int k = 0; k < 8; k++) begin
      priority_read[4*k+:IrqLevelWidth] = priority_q[8*priority_word+k];
    end
  end

  always_comb begin
    creg_rsp_o = '0;
    creg_rsp_o.err = creg_req_i.valid && !known;
    if (is_priority) begin
      creg_rsp_o.rdata = priority_read;
    end else begin
      unique case (offset)
        IrqRegPending0: creg_rsp_o.rdata = pending[31:0];
        IrqRegPending1: creg_rsp_o.rdata = pending[63:32];
        IrqRegEnable0: creg_rsp_o.rdata = enable_q[31:0];
        IrqRegEnable1: creg_rsp_o.rdata = enable_q[63:32];
        IrqRegActive: creg_rsp_o.rdata = word_t'(active_q);
        default: creg_rsp_o.rdata = '0;
      endcase
    end
  end

  // CANDIDATE
  logic candidate_valid;
  logic [IrqSourceWidth-1:0] candidate_source;
  level_t candidate_level;
  logic [NumSources-1:0] candidate_onehot;

  mz_irq_arb #(
      .Cfg(Cfg)
  ) u_arb (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .request_i(pending & enable_q),
      .level_i  (priority_q),
      .kill_i   (write && is_priority),
      .valid_o  (candidate_valid),
      .source_o (candidate_source),
      .level_o  (candidate_level),
      .onehot_o (candidate_onehot)
  );

  // CANDIDATE CHECK
  // The candidate is two cycles old, so it is checked against this cycle's
  // pending and enable bits and the running level before it may be taken.
  logic [IrqLevelWidth:0] interrupt_level_q;
  logic candidate_live;

  assign candidate_live = |(candidate_onehot & pending & enable_q);
  assign irq_pending_o = candidate_valid && candidate_live &&
      ({1'b0, candidate_level} < interrupt_level_q);

  assign entry_clear = irq_ack_i.enter ? candidate_onehot[EdgeFirst+:NumEdge] : '0;

  // LEVEL STACK
  addr_t [NumLevels-1:0] saved_pc_q;
  logic [NumLevels-1:0][1:0] saved_status_q;
  logic [NumLevels-1:0] active_d;
  logic [IrqLevelWidth:0] interrupt_level_d;
  level_t running;

  assign running = interrupt_level_q[IrqLevelWidth-1:0];

  always_comb begin
    active_d = active_q;
    if (irq_ack_i.enter) begin
      active_d[candidate_level] = 1'b1;
    end else if (irq_ack_i.reti && interrupt_level_q != LevelNone) begin
      active_d[running] = 1'b0;
    end
  end

  // Most urgent active level
  always_comb begin
    interrupt_level_d = LevelNone;
    for (int p = NumLevels - 1; p >= 0; p--) begin
      if (active_d[p]) begin
        interrupt_level_d = (IrqLevelWidth + 1)'(p);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= '0;
      interrupt_level_q <= LevelNone;
      saved_pc_q <= '0;
      saved_status_q <= '0;
    end else begin
      active_q <= active_d;
      interrupt_level_q <= interrupt_level_d;
      if (irq_ack_i.enter) begin
        saved_pc_q[candidate_level] <= {irq_ack_i.pc[31:2], 2'b00};
        saved_status_q[candidate_level] <= irq_ack_i.status;
      end
    end
  end

  always_comb begin
    irq_req_o.source = candidate_source;
    irq_req_o.ilevel = interrupt_level_q;
    irq_req_o.ret_pc = saved_pc_q[running];
    irq_req_o.ret_status = saved_status_q[running];
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  enter_needs_candidate :
  assert property (@(posedge clk_i) disable iff (!rst_ni) irq_ack_i.enter |-> irq_pending_o);

  enter_level_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      irq_ack_i.enter |-> !active_q[candidate_level]);

  enter_or_return :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(irq_ack_i.enter && irq_ack_i.reti));

  reti_needs_level :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      irq_ack_i.reti |-> interrupt_level_q != LevelNone);

  running_is_most_urgent :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (interrupt_level_q == LevelNone) ? (active_q == '0) : (active_q[running]
      && ((active_q & ((NumLevels'(1) << running) - 1)) == '0)));

  request_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) creg_req_i.valid |-> !$isunknown(
      {creg_req_i.we, creg_req_i.offset}
  ));
`endif

endmodule
