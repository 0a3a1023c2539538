// D-cache maintenance registers and range walk.
module mz_dcache_regs
  import mz_pkg::*;
#(
    parameter type creg_req_t = mz_creg_req_t,
    parameter type creg_rsp_t = mz_creg_rsp_t,
    parameter int unsigned LineWidth = 26,
    parameter int unsigned NumSets = 128,
    localparam int unsigned SetWidth = $clog2(NumSets),
    localparam int unsigned CountWidth = SetWidth + 1
) (
    input  logic                      clk_i,
    // Assertions also read the reset in their disable condition
    /* verilator lint_off SYNCASYNCNET */
    input  logic                      rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  creg_req_t                 creg_req_i,
    output creg_rsp_t                 creg_rsp_o,
    // Core-reset clean
    input  logic                      clean_all_i,
    output logic                      clean_done_o,
    // Walk
    output logic                      busy_o,        // a walk is started or running
    output logic                      run_o,         // MSHRs of the range are done
    input  logic                      mshr_clear_i,  // no MSHR holds a line of the range
    output logic                      all_o,         // the range is every line
    output logic      [LineWidth-1:0] first_o,
    output logic      [LineWidth-1:0] last_o,
    output logic      [          1:0] op_o,          // bit 0 clean, bit 1 invalidate
    output logic      [ SetWidth-1:0] set_o,
    input  logic                      advance_i,     // the current set is done
    output logic                      done_o,        // the walk is past its last set
    input  logic                      wb_pending_i,  // its write-backs wait for B
    // Bus error record
    input  logic                      err_i,
    input  logic                      err_wb_i,
    input  logic      [LineWidth-1:0] err_line_i,
    output logic                      irq_o
);

  localparam int unsigned LineOffsetWidth = AddrWidth - LineWidth;
  localparam logic [10:0] OffStart = 11'h000;
  localparam logic [10:0] OffEnd = 11'h004;
  localparam logic [10:0] OffCmd = 11'h008;
  localparam logic [10:0] OffStatus = 11'h00C;
  localparam logic [10:0] OffErr = 11'h010;
  localparam logic [10:0] OffErrAddr = 11'h014;

  typedef enum logic [1:0] {
    WalkIdle,
    WalkDrain,
    WalkRun
  } walk_e;

  logic  [ LineWidth-1:0] start_q;
  logic  [ LineWidth-1:0] end_q;
  walk_e                  walk_q;
  logic  [           1:0] op_q;
  logic                   all_q;
  logic                   reset_walk_q;
  logic                   clean_done_q;
  logic  [ LineWidth-1:0] first_q;
  logic  [ LineWidth-1:0] last_q;
  logic  [CountWidth-1:0] count_q;  // sets to visit
  logic  [CountWidth-1:0] done_q;  // sets visited
  logic                   err_pending_q;
  logic                   err_wb_q;
  logic  [ LineWidth-1:0] err_line_q;

  // DECODE
  // Offsets 0x000 to 0x7FF of the block belong to the I-cache.
  logic                   ours;
  logic                   known;
  logic  [          10:0] offset;
  logic                   write;
  word_t                  rdata;

  assign ours   = creg_req_i.offset[11];
  assign offset = creg_req_i.offset[10:0];
  assign write  = creg_req_i.valid && creg_req_i.we && ours;

  always_comb begin
    known = 1'b1;
    rdata = '0;
    unique case (offset)
      OffStart: rdata = {start_q, LineOffsetWidth'(0)};
      OffEnd: rdata = {end_q, LineOffsetWidth'(0)};
      OffCmd: rdata = '0;
      OffStatus: rdata = {16'd0, 8'(done_q), 7'd0, busy_o || wb_pending_i};
      OffErr: rdata = {30'd0, err_wb_q, err_pending_q};
      OffErrAddr: rdata = {err_line_q, LineOffsetWidth'(0)};
      default: known = 1'b0;
    endcase
  end

  always_comb begin
    creg_rsp_o = '0;
    creg_rsp_o.rdata = rdata;
    creg_rsp_o.err = !(ours && known);
  end

  // RANGE
  logic                  cmd_start;
  logic                  reset_start;
  logic [   LineWidth:0] span;
  logic [CountWidth-1:0] span_sets;

  assign cmd_start = write && offset == OffCmd && creg_req_i.wdata[1:0] != 2'b00 &&
      walk_q == WalkIdle && !wb_pending_i;
  assign reset_start = clean_all_i && !clean_done_q && walk_q == WalkIdle && !cmd_start;
  assign span = {1'b0, end_q} - {1'b0, start_q};

  always_comb begin
    if (span[LineWidth]) begin
      span_sets = '0;
    end else if (span >= (LineWidth + 1)'(NumSets)) begin
      span_sets = CountWidth'(NumSets);
    end else begin
      span_sets = CountWidth'(span) + 1'b1;
    end
  end

  // WALK
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      start_q <= '0;
      end_q <= '0;
      walk_q <= WalkIdle;
      op_q <= '0;
      all_q <= 1'b0;
      reset_walk_q <= 1'b0;
      clean_done_q <= 1'b0;
      first_q <= '0;
      last_q <= '0;
      count_q <= '0;
      done_q <= '0;
    end else begin
      if (write && offset == OffStart) begin
        start_q <= creg_req_i.wdata[AddrWidth-1:LineOffsetWidth];
      end
      if (write && offset == OffEnd) begin
        end_q <= creg_req_i.wdata[AddrWidth-1:LineOffsetWidth];
      end
      if (!clean_all_i) begin
        clean_done_q <= 1'b0;
      end

      unique case (walk_q)
        WalkIdle: begin
          if (cmd_start) begin
            walk_q <= WalkDrain;
            op_q <= creg_req_i.wdata[1:0];
            all_q <= 1'b0;
            reset_walk_q <= 1'b0;
            first_q <= start_q;
            last_q <= end_q;
            count_q <= span_sets;
            done_q <= '0;
          end else if (reset_start) begin
            walk_q <= WalkDrain;
            op_q <= 2'b01;
            all_q <= 1'b1;
            reset_walk_q <= 1'b1;
            first_q <= '0;
            last_q <= '1;
            count_q <= CountWidth'(NumSets);
            done_q <= '0;
          end
        end
        WalkDrain: begin
          if (mshr_clear_i) begin
            walk_q <= WalkRun;
          end
        end
        WalkRun: begin
          if (done_q == count_q) begin
            walk_q <= WalkIdle;
            if (reset_walk_q) begin
              clean_done_q <= clean_all_i;
            end
          end else if (advance_i) begin
            done_q <= done_q + 1'b1;
          end
        end
        default: walk_q <= WalkIdle;
      endcase
    end
  end

  assign busy_o = walk_q != WalkIdle;
  assign done_o = walk_q == WalkRun && done_q == count_q;
  assign run_o = walk_q == WalkRun && done_q != count_q;
  assign all_o = all_q;
  assign first_o = first_q;
  assign last_o = last_q;
  assign op_o = op_q;
  assign set_o = first_q[SetWidth-1:0] + SetWidth'(done_q);
  assign clean_done_o = clean_done_q;

  // BUS ERROR RECORD
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      err_pending_q <= 1'b0;
      err_wb_q <= 1'b0;
      err_line_q <= '0;
    end else if (err_i) begin
      err_pending_q <= 1'b1;
      err_wb_q <= err_wb_i;
      err_line_q <= err_line_i;
    end else if (write && offset == OffErr) begin
      err_pending_q <= err_pending_q && !creg_req_i.wdata[0];
      err_wb_q <= err_wb_q && !creg_req_i.wdata[1];
    end
  end

  assign irq_o = err_pending_q;

  // ASSERTIONS
`ifndef SYNTHESIS
  advance_only_while_running :
  assert property (@(posedge clk_i) disable iff (!rst_ni) advance_i |-> run_o);

  visits_bounded :
  assert property (@(posedge clk_i) disable iff (!rst_ni) done_q <= count_q);
`endif

endmodule
