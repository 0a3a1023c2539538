// The two I-cache line buffers and the AXI read channels that fill them.
module mz_icache_fill
  import mz_pkg::*;
#(
    parameter int unsigned NumWays = 4,
    parameter int unsigned NumSets = 128,
    parameter int unsigned LineBytes = 64,
    parameter type axi_req_t = mz_axi128_req_t,
    parameter type axi_rsp_t = mz_axi128_rsp_t,
    localparam int unsigned NumBuffers = 2,
    localparam int unsigned BufferIdxWidth = 1,
    localparam int unsigned BeatsPerLine = LineBytes / BlockBytes,
    localparam int unsigned BeatWidth = $clog2(BeatsPerLine),
    localparam int unsigned LineWidth = AddrWidth - $clog2(LineBytes),
    localparam int unsigned WayIdxWidth = $clog2(NumWays)
) (
    input logic clk_i,
    // Assertions also read the reset in their disable condition
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    output axi_req_t axi_req_o,
    input axi_rsp_t axi_rsp_i,
    input logic alloc_i,
    input logic [BufferIdxWidth-1:0] alloc_idx_i,
    input logic [LineWidth-1:0] alloc_line_i,
    input logic [WayIdxWidth-1:0] alloc_way_i,
    input logic alloc_install_i,  // a victim way was found
    input logic alloc_prefetch_i,
    input logic [BeatWidth-1:0] alloc_start_i,
    input logic answer_i,
    input logic [BufferIdxWidth-1:0] answer_idx_i,
    input logic answer_error_i,
    input logic [NumBuffers-1:0] write_i,
    input logic poison_i,
    input logic [LineWidth-1:0] poison_base_i,
    input logic [LineWidth-1:0] poison_limit_i,
    output logic [NumBuffers-1:0] valid_o,
    output logic [NumBuffers-1:0][LineWidth-1:0] line_o,
    output logic [NumBuffers-1:0][WayIdxWidth-1:0] way_o,
    output logic [NumBuffers-1:0] install_o,
    output logic [NumBuffers-1:0] prefetch_o,
    output logic [NumBuffers-1:0] answers_o,
    output logic [NumBuffers-1:0][BeatsPerLine-1:0] arrived_o,
    output logic [NumBuffers-1:0][BeatsPerLine-1:0] err_o,
    output block_t [NumBuffers-1:0][BeatsPerLine-1:0] data_o,
    output logic [NumBuffers-1:0] done_o,
    output logic [NumBuffers-1:0] complete_o,
    output logic [NumBuffers-1:0] withdraw_o,
    output logic [NumBuffers-1:0] write_pending_o,
    output logic [NumBuffers-1:0][BeatWidth-1:0] write_beat_o
);

  localparam int unsigned SetWidth = $clog2(NumSets);
  localparam int unsigned BlockOffsetWidth = $clog2(BlockBytes);
  localparam int unsigned CountWidth = BeatWidth + 1;
  localparam int unsigned PrefetchIdBit = 2;

  typedef logic [BeatWidth-1:0] beat_t;
  typedef logic [LineWidth-1:0] line_t;
  typedef logic [WayIdxWidth-1:0] way_t;
  typedef logic [BeatsPerLine-1:0] beat_mask_t;

  function automatic logic [BufferIdxWidth-1:0] first_index(logic [NumBuffers-1:0] mask);
    logic [BufferIdxWidth-1:0] result;
    result = '0;
    for (int unsigned index = NumBuffers; index > 0; index--) begin
      if (mask[index-1]) result = BufferIdxWidth'(index - 1);
    end
    return result;
  endfunction

  // STATE
  logic [NumBuffers-1:0] buffer_valid_q;
  line_t [NumBuffers-1:0] buffer_line_q;
  way_t [NumBuffers-1:0] buffer_way_q;
  logic [NumBuffers-1:0] buffer_alloc_q;  // a victim way will receive the line
  logic [NumBuffers-1:0] buffer_prefetch_q;
  logic [NumBuffers-1:0] buffer_ar_q;  // read request not accepted yet
  logic [NumBuffers-1:0] buffer_answer_q;  // fetch may be answered from it
  beat_t [NumBuffers-1:0] buffer_start_q;
  logic [NumBuffers-1:0][CountWidth-1:0] buffer_count_q;
  beat_mask_t [NumBuffers-1:0] buffer_arrived_q;
  beat_mask_t [NumBuffers-1:0] buffer_err_q;
  beat_mask_t [NumBuffers-1:0] buffer_written_q;
  block_t [NumBuffers-1:0][BeatsPerLine-1:0] buffer_data_q;

  logic [NumBuffers-1:0] buffer_done;

  always_comb begin
    for (int unsigned index = 0; index < NumBuffers; index++) begin
      buffer_done[index] = buffer_count_q[index] == CountWidth'(BeatsPerLine);
    end
  end

  // INSTALL BEATS
  always_comb begin
    for (int unsigned index = 0; index < NumBuffers; index++) begin
      beat_mask_t open_beats;
      open_beats = buffer_arrived_q[index] & ~buffer_written_q[index];
      write_pending_o[index] = buffer_valid_q[index] && buffer_alloc_q[index] && open_beats != '0;
      write_beat_o[index] = '0;
      for (int unsigned beat = BeatsPerLine; beat > 0; beat--) begin
        if (open_beats[beat-1]) write_beat_o[index] = beat_t'(beat - 1);
      end
    end
  end

  // AXI READ ADDRESS
  // A presented request holds until its handshake, even a prefetch with a
  // demand miss waiting behind it, because the arbiter's client port is AXI.
  logic [    NumBuffers-1:0] ar_wait;
  logic                      ar_valid;
  logic [BufferIdxWidth-1:0] ar_idx;
  logic                      ar_fire;
  logic                      ar_held_q;
  logic [BufferIdxWidth-1:0] ar_held_idx_q;
  logic [    NumBuffers-1:0] demand_wait;
  logic [    NumBuffers-1:0] prefetch_wait;

  always_comb begin
    for (int unsigned index = 0; index < NumBuffers; index++) begin
      ar_wait[index] = buffer_valid_q[index] && buffer_ar_q[index];
      demand_wait[index] = ar_wait[index] && !buffer_prefetch_q[index];
      prefetch_wait[index] = ar_wait[index] && buffer_prefetch_q[index];
    end
    ar_valid = ar_wait != '0;
    if (ar_held_q) begin
      ar_idx = ar_held_idx_q;
    end else if (demand_wait != '0) begin
      ar_idx = first_index(demand_wait);
    end else begin
      ar_idx = first_index(prefetch_wait);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ar_held_q <= 1'b0;
      ar_held_idx_q <= '0;
    end else begin
      ar_held_q <= ar_valid && !axi_rsp_i.ar_ready;
      ar_held_idx_q <= ar_idx;
    end
  end

  assign ar_fire = ar_valid && axi_rsp_i.ar_ready;

  always_comb begin
    axi_req_o = '0;
    axi_req_o.ar_valid = ar_valid;
    axi_req_o.ar.id = AxiMstIdWidth'(ar_idx);
    axi_req_o.ar.id[PrefetchIdBit] = buffer_prefetch_q[ar_idx];
    axi_req_o.ar.addr = {buffer_line_q[ar_idx], buffer_start_q[ar_idx], BlockOffsetWidth'(0)};
    axi_req_o.ar.len = 8'(BeatsPerLine - 1);
    axi_req_o.ar.size = 3'(BlockOffsetWidth);
    axi_req_o.ar.burst = AxiBurstWrap;
    axi_req_o.ar.cache = 4'b0011;
    axi_req_o.ar.prot = 3'b100;
    axi_req_o.r_ready = 1'b1;
    axi_req_o.b_ready = 1'b1;
  end

  // Prefetch withdraw
  always_comb begin
    for (int unsigned index = 0; index < NumBuffers; index++) begin
      withdraw_o[index] = prefetch_wait[index] && ar_idx != BufferIdxWidth'(index);
    end
  end

  // AXI READ DATA
  logic                       r_fire;
  logic  [BufferIdxWidth-1:0] r_idx;
  beat_t                      r_beat;
  logic                       r_err;

  assign r_fire = axi_rsp_i.r_valid;
  assign r_idx  = axi_rsp_i.r.id[BufferIdxWidth-1:0];
  assign r_beat = buffer_start_q[r_idx] + beat_t'(buffer_count_q[r_idx]);
  assign r_err  = axi_rsp_i.r.resp != AxiRespOkay;

  // LINE BUFFERS
  logic [NumBuffers-1:0] buffer_complete;
  logic [NumBuffers-1:0] buffer_release;  // also a failed line after its last beat
  logic [NumBuffers-1:0] buffer_poison;

  always_comb begin
    for (int unsigned index = 0; index < NumBuffers; index++) begin
      buffer_complete[index] = buffer_valid_q[index] && buffer_alloc_q[index] &&
          buffer_written_q[index] == '1;
      buffer_release[index] = buffer_complete[index] || (buffer_valid_q[index] &&
          buffer_done[index] && (!buffer_answer_q[index] || buffer_err_q[index] != '0));
      buffer_poison[index] = poison_i && buffer_valid_q[index] &&
          buffer_line_q[index] >= poison_base_i && buffer_line_q[index] <= poison_limit_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      buffer_valid_q <= '0;
      buffer_line_q <= '0;
      buffer_way_q <= '0;
      buffer_alloc_q <= '0;
      buffer_prefetch_q <= '0;
      buffer_ar_q <= '0;
      buffer_answer_q <= '0;
      buffer_start_q <= '0;
      buffer_count_q <= '0;
      buffer_arrived_q <= '0;
      buffer_err_q <= '0;
      buffer_written_q <= '0;
    end else begin
      for (int unsigned index = 0; index < NumBuffers; index++) begin
        logic [BufferIdxWidth-1:0] this_idx;
        this_idx = BufferIdxWidth'(index);

        if (buffer_release[index]) begin
          buffer_valid_q[index] <= 1'b0;
        end
        if (ar_fire && ar_idx == this_idx) begin
          buffer_ar_q[index] <= 1'b0;
        end
        if (write_i[index]) begin
          buffer_written_q[index][write_beat_o[index]] <= 1'b1;
        end
        if (r_fire && r_idx == this_idx) begin
          buffer_count_q[index] <= buffer_count_q[index] + 1'b1;
          buffer_arrived_q[index][r_beat] <= 1'b1;
          buffer_err_q[index][r_beat] <= r_err;
          if (r_err) begin
            buffer_alloc_q[index] <= 1'b0;
            if (buffer_prefetch_q[index]) buffer_answer_q[index] <= 1'b0;
          end
        end
        if (answer_i && answer_idx_i == this_idx) begin
          buffer_prefetch_q[index] <= 1'b0;
          if (answer_error_i) buffer_answer_q[index] <= 1'b0;
        end
        if (buffer_poison[index]) begin
          buffer_alloc_q[index]  <= 1'b0;
          buffer_answer_q[index] <= 1'b0;
        end

        if (alloc_i && alloc_idx_i == this_idx) begin
          buffer_valid_q[index] <= 1'b1;
          buffer_line_q[index] <= alloc_line_i;
          buffer_way_q[index] <= alloc_way_i;
          buffer_alloc_q[index] <= alloc_install_i;
          buffer_prefetch_q[index] <= alloc_prefetch_i;
          buffer_ar_q[index] <= 1'b1;
          buffer_answer_q[index] <= 1'b1;
          buffer_start_q[index] <= alloc_start_i;
          buffer_count_q[index] <= '0;
          buffer_arrived_q[index] <= '0;
          buffer_err_q[index] <= '0;
          buffer_written_q[index] <= '0;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (r_fire) begin
      buffer_data_q[r_idx][r_beat] <= axi_rsp_i.r.data;
    end
  end

  // OUTPUTS
  assign valid_o = buffer_valid_q;
  assign line_o = buffer_line_q;
  assign way_o = buffer_way_q;
  assign install_o = buffer_alloc_q;
  assign prefetch_o = buffer_prefetch_q;
  assign answers_o = buffer_answer_q;
  assign arrived_o = buffer_arrived_q;
  assign err_o = buffer_err_q;
  assign data_o = buffer_data_q;
  assign done_o = buffer_done;
  assign complete_o = buffer_complete;

  // The I-cache never writes, so the write-channel responses go unread
  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_write_channels;
  assign unused_write_channels = ^{axi_rsp_i.aw_ready, axi_rsp_i.w_ready, axi_rsp_i.b};
  /* verilator lint_on UNUSEDSIGNAL */

  // ASSERTIONS
`ifndef SYNTHESIS
  ar_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ar_valid && !axi_rsp_i.ar_ready |=> ar_valid && $stable(
      axi_req_o.ar
  ));

  ar_held_waits :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ar_held_q |-> ar_wait[ar_held_idx_q]);

  alloc_spares_presented :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      alloc_i && ar_valid |-> alloc_idx_i != ar_idx);

  r_expected :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      axi_rsp_i.r_valid |-> buffer_valid_q[r_idx] && !buffer_ar_q[r_idx] && !buffer_done[r_idx]);

  r_last_matches :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      axi_rsp_i.r_valid |->
      axi_rsp_i.r.last == (buffer_count_q[r_idx] == CountWidth'(BeatsPerLine - 1)));

  no_b_response :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !axi_rsp_i.b_valid);

  one_buffer_per_line :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      buffer_valid_q[0] && buffer_valid_q[1] && buffer_answer_q[0] && buffer_answer_q[1] |->
      buffer_line_q[0] != buffer_line_q[1]);

  no_shared_victim :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      buffer_valid_q[0] && buffer_valid_q[1] && buffer_alloc_q[0] && buffer_alloc_q[1] &&
      buffer_line_q[0][SetWidth-1:0] == buffer_line_q[1][SetWidth-1:0] |->
      buffer_way_q[0] != buffer_way_q[1]);

  for (genvar index = 0; index < NumBuffers; index++) begin : g_buffer_checks
    failed_line_not_answered_after_end :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        answer_i && answer_idx_i == BufferIdxWidth'(index) && buffer_err_q[index] != '0 &&
        buffer_done[index] |-> $rose(buffer_done[index]));
  end
`endif

endmodule
