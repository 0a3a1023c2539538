// Range invalidate walk of the I-cache tags, one set per cycle.
module mz_icache_walk
  import mz_pkg::*;
#(
    parameter int unsigned NumWays = 4,
    parameter int unsigned NumSets = 128,
    parameter int unsigned LineBytes = 64,
    localparam int unsigned SetWidth = $clog2(NumSets),
    localparam int unsigned LineWidth = AddrWidth - $clog2(LineBytes),
    localparam int unsigned TagWidth = LineWidth - SetWidth,
    localparam int unsigned TagRamWidth = 32
) (
    input logic clk_i,
    // Assertions also read the reset in their disable condition
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input mz_cache_range_t walk_req_i,
    output logic walk_accept_o,
    output logic walk_done_o,
    output logic busy_o,
    output logic poison_o,  // poison buffers in the range now
    output logic [LineWidth-1:0] base_line_o,
    output logic [LineWidth-1:0] limit_line_o,
    output logic read_o,  // tag RAMs read for the walk
    output logic [SetWidth-1:0] read_set_o,
    output logic [SetWidth-1:0] cmp_set_o,  // set whose tags arrive now
    input logic [NumWays-1:0] set_valid_i,  // valid cache lines of cmp_set_o
    input logic [NumWays-1:0][TagRamWidth-1:0] set_tags_i,
    output logic [NumWays-1:0] clear_o,
    output mz_fetch_inval_t fetch_inval_o
);

  localparam int unsigned OffsetWidth = AddrWidth - LineWidth;
  localparam int unsigned DrainCycles = 3;
  localparam int unsigned DrainWidth = 2;

  typedef logic [LineWidth-1:0] line_t;

  typedef enum logic [2:0] {
    WalkIdle,
    WalkPoison,
    WalkSets,
    WalkDrain,
    WalkNotify
  } walk_state_e;

  walk_state_e                  state_q;
  line_t                        base_q;
  line_t                        limit_q;
  addr_t                        base_addr_q;
  addr_t                        limit_addr_q;
  logic        [  SetWidth-1:0] set_q;
  logic        [  SetWidth-1:0] left_q;
  logic        [DrainWidth-1:0] drain_q;
  logic                         cmp_q;
  logic        [  SetWidth-1:0] cmp_set_q;
  line_t                        req_base;
  line_t                        req_limit;
  line_t                        span;

  assign walk_accept_o = walk_req_i.valid && state_q == WalkIdle;
  assign walk_done_o = state_q == WalkNotify;
  assign busy_o = state_q != WalkIdle;
  assign poison_o = state_q == WalkPoison;
  assign base_line_o = base_q;
  assign limit_line_o = limit_q;
  assign read_o = state_q == WalkSets;
  assign read_set_o = set_q;
  assign cmp_set_o = cmp_set_q;

  assign req_base = walk_req_i.base[AddrWidth-1:OffsetWidth];
  assign req_limit = walk_req_i.limit[AddrWidth-1:OffsetWidth];
  assign span = req_limit - req_base;

  // LINES OF THE SET IN THE RANGE
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cmp_q <= 1'b0;
      cmp_set_q <= '0;
    end else begin
      cmp_q <= read_o;
      cmp_set_q <= set_q;
    end
  end

  always_comb begin
    for (int unsigned way = 0; way < NumWays; way++) begin
      line_t line;
      line = {set_tags_i[way][TagWidth-1:0], cmp_set_q};
      clear_o[way] = cmp_q && set_valid_i[way] && line >= base_q && line <= limit_q;
    end
  end

  // STEPS
  // A range of more lines than sets visits every set once.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= WalkIdle;
      base_q <= '0;
      limit_q <= '0;
      base_addr_q <= '0;
      limit_addr_q <= '0;
      set_q <= '0;
      left_q <= '0;
      drain_q <= '0;
    end else begin
      unique case (state_q)
        WalkIdle: begin
          if (walk_accept_o) begin
            state_q <= WalkPoison;
            base_q <= req_base;
            limit_q <= req_limit;
            base_addr_q <= walk_req_i.base;
            limit_addr_q <= walk_req_i.limit;
            set_q <= req_base[SetWidth-1:0];
            left_q <= (span >= line_t'(NumSets)) ? '1 : span[SetWidth-1:0];
          end
        end
        WalkPoison: state_q <= WalkSets;
        WalkSets: begin
          set_q  <= set_q + 1'b1;
          left_q <= left_q - 1'b1;
          if (left_q == '0) begin
            state_q <= WalkDrain;
            drain_q <= '0;
          end
        end
        WalkDrain: begin
          drain_q <= drain_q + 1'b1;
          if (drain_q == DrainWidth'(DrainCycles - 1)) state_q <= WalkNotify;
        end
        WalkNotify: state_q <= WalkIdle;
        default: state_q <= WalkIdle;
      endcase
    end
  end

  // The fetch invalidate comes three cycles after the last clear, so a block
  // that a lookup read before the clear has reached fetch's queue by then.
  always_comb begin
    fetch_inval_o = '0;
    fetch_inval_o.valid = walk_done_o;
    fetch_inval_o.base = base_addr_q;
    fetch_inval_o.limit = limit_addr_q;
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  range_ordered :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      walk_accept_o |-> walk_req_i.base <= walk_req_i.limit);

  walk_ends :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      walk_accept_o |-> ##[1:NumSets+DrainCycles+2] walk_done_o);
`endif

endmodule
