// D-cache write-back buffer and the AXI write channels.
module mz_dcache_wb
  import mz_pkg::*;
#(
    parameter int unsigned NumEntries = 2,
    parameter int unsigned NumMshrs = 4,
    parameter int unsigned LineWidth = 26,
    parameter int unsigned RowsPerLine = 4,
    parameter logic [AxiMstIdWidth-1:0] IdBase = 4'd12,
    localparam int unsigned EntryWidth = (NumEntries > 1) ? $clog2(NumEntries) : 1,
    localparam int unsigned RowWidth = $clog2(RowsPerLine)
) (
    input  logic                                          clk_i,
    // Assertions also read the reset in their disable condition
    /* verilator lint_off SYNCASYNCNET */
    input  logic                                          rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    // Allocation by the array engine
    output logic                                          free_o,
    output logic          [EntryWidth-1:0]                free_idx_o,
    input  logic                                          alloc_i,
    input  logic          [ LineWidth-1:0]                alloc_line_i,
    input  logic                                          capture_i,
    input  logic          [EntryWidth-1:0]                capture_idx_i,
    input  logic          [  RowWidth-1:0]                capture_row_i,
    input  block_t                                        capture_data_i,
    // Lines that may not be read yet
    input  logic          [  NumMshrs-1:0][LineWidth-1:0] query_line_i,
    output logic          [  NumMshrs-1:0]                query_busy_o,
    output logic                                          empty_o,
    // Walk write-back marks
    input  logic                                          mark_i,
    output logic                                          marked_o,
    // AXI write channels
    output mz_axi128_ax_t                                 aw_o,
    output logic                                          aw_valid_o,
    input  logic                                          aw_ready_i,
    output mz_axi128_w_t                                  w_o,
    output logic                                          w_valid_o,
    input  logic                                          w_ready_i,
    input  mz_axi128_b_t                                  b_i,
    input  logic                                          b_valid_i,
    // Failed write-back
    output logic                                          err_o,
    output logic          [ LineWidth-1:0]                err_line_o
);

  localparam int unsigned LineOffsetWidth = AddrWidth - LineWidth;

  typedef enum logic [2:0] {
    WbFree,
    WbCollect,
    WbReady,
    WbBurst,
    WbResp
  } state_e;

  state_e [NumEntries-1:0]                  state_q;
  logic   [NumEntries-1:0][  LineWidth-1:0] line_q;
  block_t [NumEntries-1:0][RowsPerLine-1:0] data_q;
  logic   [NumEntries-1:0][RowsPerLine-1:0] rows_q;  // rows captured

  // FREE ENTRY
  always_comb begin
    free_o = 1'b0;
    free_idx_o = '0;
    for (int e = NumEntries - 1; e >= 0; e--) begin
      if (state_q[e] == WbFree) begin
        free_o = 1'b1;
        free_idx_o = EntryWidth'(e);
      end
    end
  end

  // LINE QUERY
  always_comb begin
    query_busy_o = '0;
    for (int m = 0; m < NumMshrs; m++) begin
      for (int e = 0; e < NumEntries; e++) begin
        if (state_q[e] != WbFree && line_q[e] == query_line_i[m]) begin
          query_busy_o[m] = 1'b1;
        end
      end
    end
  end

  always_comb begin
    empty_o = 1'b1;
    for (int e = 0; e < NumEntries; e++) begin
      if (state_q[e] != WbFree) begin
        empty_o = 1'b0;
      end
    end
  end

  // RESPONSE
  logic [EntryWidth-1:0] b_idx;
  logic                  b_id_ours;

  assign b_idx = EntryWidth'(b_i.id - IdBase);
  assign b_id_ours = b_i.id >= IdBase && 32'(b_i.id - IdBase) < NumEntries;
  assign err_o = b_valid_i && b_id_ours && b_i.resp != AxiRespOkay;
  assign err_line_o = line_q[b_idx];

  // WALK MARKS
  // Entries in use when a walk ends hold its last write-backs, and BUSY
  // stays set until their B responses are in.
  logic [NumEntries-1:0] marked_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      marked_q <= '0;
    end else begin
      for (int e = 0; e < NumEntries; e++) begin
        if (mark_i) begin
          marked_q[e] <= state_q[e] != WbFree &&
              !(b_valid_i && b_id_ours && b_idx == EntryWidth'(e));
        end else if (b_valid_i && b_id_ours && b_idx == EntryWidth'(e)) begin
          marked_q[e] <= 1'b0;
        end
      end
    end
  end

  assign marked_o = |marked_q;

  // SENDER
  // One burst at a time
  logic                  send_q;
  logic [EntryWidth-1:0] send_idx_q;
  logic                  aw_done_q;
  logic [  RowWidth-1:0] beat_q;
  logic                  pick;
  logic [EntryWidth-1:0] pick_idx;
  logic                  aw_fire;
  logic                  w_fire;
  logic                  w_last;

  always_comb begin
    pick = 1'b0;
    pick_idx = '0;
    for (int e = NumEntries - 1; e >= 0; e--) begin
      if (state_q[e] == WbReady) begin
        pick = !send_q;
        pick_idx = EntryWidth'(e);
      end
    end
  end

  assign aw_valid_o = send_q && !aw_done_q;
  assign w_valid_o = send_q && aw_done_q;
  assign aw_fire = aw_valid_o && aw_ready_i;
  assign w_fire = w_valid_o && w_ready_i;
  assign w_last = beat_q == RowWidth'(RowsPerLine - 1);

  always_comb begin
    aw_o = '0;
    aw_o.id = IdBase + AxiMstIdWidth'(send_idx_q);
    aw_o.addr = {line_q[send_idx_q], LineOffsetWidth'(0)};
    aw_o.len = 8'(RowsPerLine - 1);
    aw_o.size = 3'($clog2(BlockBytes));
    aw_o.burst = AxiBurstIncr;
    aw_o.cache = 4'b0011;
    w_o = '0;
    w_o.data = data_q[send_idx_q][beat_q];
    w_o.strb = '1;
    w_o.last = w_last;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      send_q <= 1'b0;
      send_idx_q <= '0;
      aw_done_q <= 1'b0;
      beat_q <= '0;
    end else if (pick) begin
      send_q <= 1'b1;
      send_idx_q <= pick_idx;
      aw_done_q <= 1'b0;
      beat_q <= '0;
    end else begin
      if (aw_fire) begin
        aw_done_q <= 1'b1;
      end
      if (w_fire) begin
        beat_q <= beat_q + 1'b1;
        if (w_last) begin
          send_q <= 1'b0;
        end
      end
    end
  end

  // ENTRY STATE
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= '{default: WbFree};
      rows_q  <= '0;
    end else begin
      if (alloc_i) begin
        state_q[free_idx_o] <= WbCollect;
        rows_q[free_idx_o]  <= '0;
      end
      if (capture_i) begin
        rows_q[capture_idx_i][capture_row_i] <= 1'b1;
        if (capture_row_i == RowWidth'(RowsPerLine - 1)) begin
          state_q[capture_idx_i] <= WbReady;
        end
      end
      if (pick) begin
        state_q[pick_idx] <= WbBurst;
      end
      if (w_fire && w_last) begin
        state_q[send_idx_q] <= WbResp;
      end
      if (b_valid_i && b_id_ours) begin
        state_q[b_idx] <= WbFree;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (alloc_i) begin
      line_q[free_idx_o] <= alloc_line_i;
    end
    if (capture_i) begin
      data_q[capture_idx_i][capture_row_i] <= capture_data_i;
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  alloc_needs_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni) alloc_i |-> free_o);

  capture_while_collecting :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      capture_i |-> state_q[capture_idx_i] == WbCollect);

  send_only_complete :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pick |-> &rows_q[pick_idx]);

  b_for_waiting_entry :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      b_valid_i && b_id_ours |-> state_q[b_idx] == WbResp);

  aw_held_until_ready :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      aw_valid_o && !aw_ready_i |=> aw_valid_o && $stable(
      aw_o
  ));

  w_held_until_ready :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      w_valid_o && !w_ready_i |=> w_valid_o && $stable(
      w_o
  ));
`endif

endmodule
