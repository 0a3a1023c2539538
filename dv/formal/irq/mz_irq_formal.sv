// Checks the take check and the level stack of mz_irq against the register and choice rules.
module mz_irq_formal
  import mz_pkg::*;
#(
    parameter int unsigned StimulusWidth = 144
) (
    input  logic                     clk_i,
    input  logic                     rst_ni,
    input  logic [StimulusWidth-1:0] stimulus_i,
    output logic                     checked_o
);

  localparam int unsigned NumSources = 1 << IrqSourceWidth;
  localparam int unsigned NumLevels = 1 << IrqLevelWidth;
  localparam int unsigned NumEdge = 16;
  localparam int unsigned EdgeFirst = 16;
  localparam int unsigned PriorityWords = NumSources / 8;
  localparam logic [IrqLevelWidth:0] LevelNone = (IrqLevelWidth + 1)'(NumLevels);

  typedef logic [IrqLevelWidth-1:0] level_t;
  typedef logic [IrqSourceWidth-1:0] source_t;

  // STIMULUS FIELDS
  localparam int unsigned IrqBit = 0;
  localparam int unsigned A2dBit = 32;
  localparam int unsigned EdgeBit = 48;
  localparam int unsigned RegBit = 64;
  localparam int unsigned DataBit = 72;
  localparam int unsigned AckBit = 104;
  localparam int unsigned PcBit = 110;
  localparam int unsigned UsedBits = PcBit + AddrWidth;

  if (UsedBits > StimulusWidth) begin : g_width_check
    $error("mz_irq_formal: StimulusWidth is too small");
  end

  // SOURCES AND REGISTER BUS
  // The register bus reaches every register, the priority words and two
  // reserved offsets. Enter follows irq_pending_o and RETI needs a running
  // level, as the commit stage guarantees.
  logic         [31:0] irq;
  logic         [15:0] a2d_pending;
  logic         [ 7:0] dma_irq;
  logic         [ 7:0] internal_irq;
  mz_creg_req_t        creg_req;
  mz_creg_rsp_t        creg_rsp;
  logic                irq_pending;
  mz_irq_req_t         irq_req;
  mz_irq_ack_t         irq_ack;
  logic         [ 3:0] reg_pick;
  logic         [11:0] reg_offset;
  logic                watch;

  assign irq          = stimulus_i[IrqBit+:32];
  assign a2d_pending  = stimulus_i[A2dBit+:16];
  assign dma_irq      = stimulus_i[EdgeBit+:8];
  assign internal_irq = stimulus_i[EdgeBit+8+:8];
  assign reg_pick     = stimulus_i[RegBit+2+:4];
  assign watch        = stimulus_i[AckBit+4];

  always_comb begin
    unique case (reg_pick)
      4'd0: reg_offset = IrqRegPending0;
      4'd1: reg_offset = IrqRegPending1;
      4'd2: reg_offset = IrqRegSet0;
      4'd3: reg_offset = IrqRegEnable0;
      4'd4: reg_offset = IrqRegEnable1;
      4'd5: reg_offset = IrqRegActive;
      4'd6: reg_offset = 12'h044;
      4'd7: reg_offset = 12'h018;
      default: reg_offset = IrqRegPrio + {7'd0, reg_pick[2:0], 2'b00};
    endcase

    creg_req        = '0;
    creg_req.valid  = stimulus_i[RegBit] && stimulus_i[RegBit+6];
    creg_req.we     = stimulus_i[RegBit+1];
    creg_req.offset = {4'h1, reg_offset};
    creg_req.wdata  = stimulus_i[DataBit+:32];

    irq_ack         = '0;
    irq_ack.enter   = stimulus_i[AckBit] && irq_pending;
    irq_ack.reti    = stimulus_i[AckBit+1] && !irq_ack.enter && irq_req.ilevel != LevelNone;
    irq_ack.status  = stimulus_i[AckBit+2+:2];
    irq_ack.pc      = stimulus_i[PcBit+:AddrWidth];
  end

  mz_irq u_irq (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .irq_i         (irq),
      .a2d_pending_i (a2d_pending),
      .dma_irq_i     (dma_irq),
      .internal_irq_i(internal_irq),
      .creg_req_i    (creg_req),
      .creg_rsp_o    (creg_rsp),
      .irq_pending_o (irq_pending),
      .irq_req_o     (irq_req),
      .irq_ack_i     (irq_ack)
  );

  // SHADOW REGISTERS
  logic                     first_valid_q;
  source_t                  first_source_q;
  level_t                   first_level_q;
  logic                     expected_valid;
  source_t                  expected_source;
  level_t                   expected_level;

  logic                     write;
  logic                     priority_write;
  logic    [   NumEdge-1:0] edge_in;
  logic    [   NumEdge-1:0] edge_set;
  logic    [   NumEdge-1:0] edge_clear;
  logic    [          31:0] irq_q;
  logic    [   NumEdge-1:0] edge_in_q;
  logic    [   NumEdge-1:0] edge_pending_q;
  logic    [NumSources-1:0] enable_q;
  level_t  [NumSources-1:0] priority_q;
  logic    [NumSources-1:0] pending;
  logic    [NumSources-1:0] request;

  assign write          = creg_req.valid && creg_req.we && !(reg_pick inside {4'd6, 4'd7});
  assign priority_write = write && reg_pick[3];
  assign edge_in        = {internal_irq, dma_irq};
  assign pending        = {irq_q, edge_pending_q, a2d_pending};
  assign request        = pending & enable_q;

  always_comb begin
    edge_set   = edge_in & ~edge_in_q;
    edge_clear = '0;
    if (write && reg_pick == 4'd2) begin
      edge_set |= creg_req.wdata[EdgeFirst+:NumEdge];
    end
    if (write && reg_pick == 4'd0) begin
      edge_clear |= creg_req.wdata[EdgeFirst+:NumEdge];
    end
    if (irq_ack.enter) begin
      edge_clear |= NumEdge'((NumSources'(1) << expected_source) >> EdgeFirst);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      irq_q          <= '0;
      edge_in_q      <= '0;
      edge_pending_q <= '0;
      enable_q       <= '0;
      priority_q     <= '0;
    end else begin
      irq_q          <= irq;
      edge_in_q      <= edge_in;
      edge_pending_q <= (edge_pending_q & ~edge_clear) | edge_set;
      if (write && reg_pick == 4'd3) begin
        enable_q[31:0] <= creg_req.wdata;
      end
      if (write && reg_pick == 4'd4) begin
        enable_q[63:32] <= creg_req.wdata;
      end
      if (priority_write) begin
        for (int k = 0; k < 8; k++) begin
          priority_q[8*reg_pick[2:0]+k] <= creg_req.wdata[4*k+:IrqLevelWidth];
        end
      end
    end
  end

  // REFERENCE CHOICE
  // A linear scan from source 63 down keeps the lowest source among equal
  // priorities. The choice is two cycles old when it is checked, and a
  // priority write in either cycle leaves no candidate.
  logic    best_valid;
  source_t best_source;
  level_t  best_level;

  always_comb begin
    best_valid  = 1'b0;
    best_source = '0;
    best_level  = '0;
    for (int i = NumSources - 1; i >= 0; i--) begin
      if (request[i] && (!best_valid || priority_q[i] <= best_level)) begin
        best_valid  = 1'b1;
        best_source = source_t'(i);
        best_level  = priority_q[i];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      first_valid_q   <= 1'b0;
      first_source_q  <= '0;
      first_level_q   <= '0;
      expected_valid  <= 1'b0;
      expected_source <= '0;
      expected_level  <= '0;
    end else begin
      first_valid_q   <= best_valid && !priority_write;
      first_source_q  <= best_source;
      first_level_q   <= best_level;
      expected_valid  <= first_valid_q && !priority_write;
      expected_source <= first_source_q;
      expected_level  <= first_level_q;
    end
  end

  // SHADOW LEVEL STACK
  logic [  NumLevels-1:0] active_q;
  logic [IrqLevelWidth:0] running;

  always_comb begin
    running = LevelNone;
    for (int p = NumLevels - 1; p >= 0; p--) begin
      if (active_q[p]) begin
        running = (IrqLevelWidth + 1)'(p);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= '0;
    end else if (irq_ack.enter) begin
      active_q[expected_level] <= 1'b1;
    end else if (irq_ack.reti) begin
      active_q[running[IrqLevelWidth-1:0]] <= 1'b0;
    end
  end

  // EXPECTED TAKE
  logic take;
  logic take_matches;

  assign take = expected_valid && request[expected_source] && {1'b0, expected_level} < running;
  assign take_matches = irq_pending == take && (!take || irq_req.source == expected_source);

  // WATCHED ENTRY
  // An entry chosen freely keeps its level, PC and STATUS until the RETI
  // that pops its level, which must return them.
  logic         watched_q;
  level_t       watched_level_q;
  addr_t        watched_pc_q;
  logic   [1:0] watched_status_q;
  logic         watched_return;
  logic         return_matches;

  assign watched_return = watched_q && irq_ack.reti && running == {1'b0, watched_level_q};
  assign return_matches = irq_req.ret_pc == watched_pc_q && irq_req.ret_status == watched_status_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      watched_q        <= 1'b0;
      watched_level_q  <= '0;
      watched_pc_q     <= '0;
      watched_status_q <= '0;
    end else if (irq_ack.enter && watch && !watched_q) begin
      watched_q        <= 1'b1;
      watched_level_q  <= expected_level;
      watched_pc_q     <= {irq_ack.pc[31:2], 2'b00};
      watched_status_q <= irq_ack.status;
    end else if (watched_return) begin
      watched_q <= 1'b0;
    end
  end

  assign checked_o = irq_ack.enter || watched_return;

  // STATE CORRESPONDENCE
  // The controller's sticky flops and the saved entry of the watched level
  // are compared with the shadow, because k-induction cannot close without
  // these invariants.
  logic registers_match;
  logic saved_matches;

  assign registers_match = u_irq.irq_q == irq_q && u_irq.edge_in_q == edge_in_q &&
      u_irq.edge_pending_q == edge_pending_q && u_irq.enable_q == enable_q &&
      u_irq.priority_q == priority_q && u_irq.active_q == active_q;
  assign saved_matches = !watched_q || (active_q[watched_level_q] &&
      u_irq.saved_pc_q[watched_level_q] == watched_pc_q &&
      u_irq.saved_status_q[watched_level_q] == watched_status_q);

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
      take_exact : assert (take_matches);
      level_running : assert (irq_req.ilevel == running);
      reti_restores : assert (!watched_return || return_matches);
      shadow_state : assert (registers_match && saved_matches);
    end
  end
`else
  take_exact :
  assert property (@(posedge clk_i) disable iff (!rst_ni) take_matches);

  level_running :
  assert property (@(posedge clk_i) disable iff (!rst_ni) irq_req.ilevel == running);

  reti_restores :
  assert property (@(posedge clk_i) disable iff (!rst_ni) watched_return |-> return_matches);

  shadow_state :
  assert property (@(posedge clk_i) disable iff (!rst_ni) registers_match && saved_matches);
`endif

endmodule
