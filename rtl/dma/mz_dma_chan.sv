// One DMA channel and its descriptor walk.
module mz_dma_chan
  import mz_pkg::*;
#(
    parameter int unsigned MaxBurstBeats = 8,
    localparam int unsigned BeatsWidth = $clog2(MaxBurstBeats + 1)
) (
    input  logic                         clk_i,
    // Assertions also read the reset in their disable condition
    /* verilator lint_off SYNCASYNCNET */
    input  logic                         rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    // Register writes
    input  logic                         start_i,
    input  logic                         abort_i,
    input  logic                         desc_write_i,
    input  logic        [ AddrWidth-1:5] desc_wdata_i,
    input  logic        [           4:1] status_clear_i,
    // Overlay descriptor
    input  logic                         ovl_start_i,
    input  addr_t                        ovl_src_i,
    input  addr_t                        ovl_dst_i,
    input  word_t                        ovl_len_i,
    // Descriptor rows
    output logic                         desc_req_o,
    output addr_t                        desc_addr_o,
    input  logic                         desc_ack_i,
    input  logic                         desc_rsp_valid_i,
    input  logic                         desc_rsp_row_i,
    input  block_t                       desc_rsp_data_i,
    input  logic                         desc_rsp_err_i,
    // Bursts
    output logic                         burst_valid_o,
    output logic                         burst_write_o,
    output addr_t                        burst_dram_o,
    output addr_t                        burst_tcm_o,
    output logic        [BeatsWidth-1:0] burst_beats_o,
    input  logic                         burst_ack_i,
    // Engine events
    input  logic                         inflight_i,
    input  logic                         landed_i,
    input  logic        [BeatsWidth-1:0] landed_beats_i,
    input  logic                         error_i,
    input  mz_dma_err_e                  error_code_i,
    output logic                         drop_o,
    // Status
    output logic                         busy_o,
    output logic                         done_o,
    output logic                         error_o,
    output logic                         aborted_o,
    output logic                         frame_o,
    output mz_dma_err_e                  err_code_o,
    output addr_t                        desc_o,
    output word_t                        bytes_o,
    output word_t                        count_o
);

  localparam int unsigned RowLsb = $clog2(BlockBytes);
  localparam int unsigned PageLsb = 12;
  localparam int unsigned PageBeatsWidth = PageLsb - RowLsb + 1;

  typedef enum logic [2:0] {
    ChIdle,
    ChFetch,
    ChFetchWait,
    ChCheck,
    ChRun,
    ChDrain,
    ChHold,
    ChStop
  } chan_state_e;

  chan_state_e        state_q;

  // DESCRIPTOR FIELDS
  addr_t              src_row_q;
  addr_t              dst_row_q;
  addr_t              src_current_q;
  addr_t              dst_current_q;
  logic        [15:0] row_bytes_q;
  logic        [15:0] row_left_q;
  logic        [15:0] rows_left_q;
  logic        [15:0] src_stride_q;
  logic        [15:0] dst_stride_q;
  addr_t              next_q;
  logic               ctrl_irq_q;
  logic               ctrl_last_q;
  logic               ctrl_wait_q;
  logic               write_q;
  logic        [ 1:0] desc_rows_q;
  logic               desc_bad_q;
  logic               abort_held_q;  // host abort that met the START

  // STATUS
  addr_t              desc_q;
  word_t              bytes_q;
  word_t              count_q;
  logic               done_q;
  logic               error_q;
  logic               aborted_q;
  logic               frame_q;
  mz_dma_err_e        err_code_q;
  logic               stop_error_q;
  mz_dma_err_e        stop_code_q;

  // DESCRIPTOR CHECK
  mz_target_e         src_target;
  mz_target_e         dst_target;
  logic               dir_read;
  logic               dir_write;
  logic               misaligned;
  logic               empty;

  assign src_target = addr_target(src_row_q);
  assign dst_target = addr_target(dst_row_q);
  assign dir_read = (src_target == TgtDram) && (dst_target inside {TgtDtcm, TgtItcm});
  assign dir_write = (src_target == TgtDtcm) && (dst_target == TgtDram);
  assign misaligned = (src_row_q[3:0] != '0) || (dst_row_q[3:0] != '0) ||
      (row_bytes_q[3:0] != '0) || (src_stride_q[3:0] != '0) || (dst_stride_q[3:0] != '0);
  assign empty = (row_bytes_q == '0) || (rows_left_q == '0);

  // NEXT is checked for an empty descriptor too, so DESC never takes a
  // misaligned address. A LAST descriptor has no NEXT.
  logic next_misaligned;
  assign next_misaligned = !ctrl_last_q && (next_q[4:0] != '0);

  // DRAM ROWS
  // The row addresses of one side form an affine sequence, so all rows lie in
  // DRAM when the first and the last do, counted without wrap. The span of the
  // last row is registered from the descriptor fields, which settle at least a
  // cycle before ChCheck.
  localparam int unsigned UnitWidth = 16 - RowLsb;
  localparam int unsigned SpanWidth = 16 + UnitWidth;

  logic                  dram_src;
  addr_t                 dram_first;
  logic  [UnitWidth-1:0] dram_stride;
  logic                  stride_negative;
  logic  [UnitWidth-1:0] stride_units;
  logic  [SpanWidth-1:0] span_units;
  logic  [SpanWidth-1:0] span_units_q;
  logic                  stride_negative_q;
  logic  [AddrWidth+1:0] dram_span;
  logic  [AddrWidth+1:0] dram_last;
  logic  [  AddrWidth:0] first_end;
  logic  [AddrWidth+1:0] last_end;
  logic                  dram_outside;

  assign dram_src = src_row_q[AddrWidth-1];
  assign dram_first = dram_src ? src_row_q : dst_row_q;
  assign dram_stride = dram_src ? src_stride_q[15:RowLsb] : dst_stride_q[15:RowLsb];

  // An unsigned product of ROWS - 1 and the stride in 16-byte units, with the
  // sign applied after the register. Bits 3:0 of the stride are zero or the
  // descriptor fails on its alignment.
  assign stride_negative = dram_stride[UnitWidth-1];
  assign stride_units = stride_negative ? -dram_stride : dram_stride;
  assign span_units = {UnitWidth'(0), rows_left_q - 16'd1} * {16'd0, stride_units};

  assign dram_span = (AddrWidth + 2)'({span_units_q, RowLsb'(0)});
  assign dram_last = stride_negative_q ? {2'b00, dram_first} - dram_span :
      {2'b00, dram_first} + dram_span;
  assign first_end = {1'b0, dram_first} + (AddrWidth + 1)'(row_bytes_q);
  assign last_end = dram_last + (AddrWidth + 2)'(row_bytes_q);
  assign dram_outside = (dram_first < DramBase) || (first_end > {1'b1, AddrWidth'(0)}) ||
      (dram_last[AddrWidth+1:AddrWidth-1] != 3'b001) || (last_end > {2'b01, AddrWidth'(0)});

  logic check_bad;
  assign check_bad = next_misaligned ||
      (!empty && (misaligned || !(dir_read || dir_write) || dram_outside));

  logic desc_addr_bad;
  assign desc_addr_bad = (addr_target(desc_q) != TgtDtcm) || (desc_q[4:0] != '0);

  // BURST CUT
  // A burst ends at the row end, at a 4 KB page of its DRAM address and at
  // the slot size.
  addr_t                      dram_current;
  logic  [PageBeatsWidth-1:0] page_beats;
  logic  [              11:0] row_beats;
  logic  [    BeatsWidth-1:0] beats;

  assign dram_current = write_q ? dst_current_q : src_current_q;
  assign page_beats = PageBeatsWidth'(1 << (PageLsb - RowLsb)) -
      PageBeatsWidth'(dram_current[PageLsb-1:RowLsb]);
  assign row_beats = row_left_q[15:RowLsb];

  always_comb begin
    beats = BeatsWidth'(MaxBurstBeats);
    if (row_beats < 12'(MaxBurstBeats)) beats = BeatsWidth'(row_beats);
    if (page_beats < PageBeatsWidth'(beats)) beats = BeatsWidth'(page_beats);
  end

  logic last_burst;
  logic row_end;
  logic [15:0] burst_bytes;

  assign burst_bytes = 16'(beats) << RowLsb;
  assign row_end = row_left_q == burst_bytes;
  assign last_burst = row_end && (rows_left_q == 16'd1);

  assign burst_valid_o = state_q == ChRun;
  assign burst_write_o = write_q;
  assign burst_dram_o = dram_current;
  assign burst_tcm_o = write_q ? src_current_q : dst_current_q;
  assign burst_beats_o = beats;

  // DESCRIPTOR ROWS
  assign desc_req_o = (state_q == ChFetch) && !desc_addr_bad;
  assign desc_addr_o = desc_q | addr_t'(desc_rows_q[0] ? 32'h10 : 32'h0);

  // STATE MACHINE
  logic stop_now;
  logic complete;
  logic frame_set;
  logic start_held;

  // A host abort that meets a START of the idle channel stops the run a
  // cycle later. The START is never lost, and the run ends with ABORTED.
  assign start_held = (state_q == ChIdle) && !ovl_start_i && start_i && abort_i;
  assign stop_now = (state_q != ChIdle) && (state_q != ChStop) &&
      (abort_i || abort_held_q || error_i);
  assign complete = (state_q == ChDrain) && !inflight_i && !abort_i && !error_i;
  assign frame_set = complete && ctrl_irq_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= ChIdle;
      desc_rows_q <= '0;
      desc_bad_q <= 1'b0;
      abort_held_q <= 1'b0;
      stop_error_q <= 1'b0;
      stop_code_q <= DmaErrNone;
    end else begin
      abort_held_q <= start_held;

      unique case (state_q)
        ChIdle: begin
          if (ovl_start_i) begin
            state_q <= ChCheck;
          end else if (start_i) begin
            state_q <= ChFetch;
            desc_rows_q <= '0;
            desc_bad_q <= 1'b0;
          end
        end
        ChFetch: begin
          if (desc_addr_bad) begin
            state_q <= ChStop;
            stop_error_q <= 1'b1;
            stop_code_q <= DmaErrDescriptor;
          end else if (desc_ack_i) begin
            desc_rows_q <= desc_rows_q + 2'd1;
            if (desc_rows_q == 2'd1) begin
              state_q <= ChFetchWait;
            end
          end
        end
        ChFetchWait: begin
          if (!inflight_i) begin
            state_q <= desc_bad_q ? ChStop : ChCheck;
            stop_error_q <= desc_bad_q;
            stop_code_q <= DmaErrDescriptor;
          end
        end
        ChCheck: begin
          if (check_bad) begin
            state_q <= ChStop;
            stop_error_q <= 1'b1;
            stop_code_q <= DmaErrDescriptor;
          end else if (empty) begin
            state_q <= ChDrain;
          end else begin
            state_q <= ChRun;
          end
        end
        ChRun:   if (burst_ack_i && last_burst) state_q <= ChDrain;
        ChDrain: begin
          if (!inflight_i) begin
            if (ctrl_last_q) begin
              state_q <= ChIdle;
            end else begin
              state_q <= ChHold;
            end
          end
        end
        ChHold: begin
          if (!ctrl_wait_q || !frame_q) begin
            state_q <= ChFetch;
            desc_rows_q <= '0;
            desc_bad_q <= 1'b0;
          end
        end
        ChStop:  if (!inflight_i) state_q <= ChIdle;
        default: state_q <= ChIdle;
      endcase

      if (desc_rsp_valid_i && desc_rsp_err_i) begin
        desc_bad_q <= 1'b1;
      end

      // The first cause of a stop is the one reported
      if (stop_now) begin
        state_q <= ChStop;
        stop_error_q <= error_i;
        stop_code_q <= error_i ? error_code_i : DmaErrNone;
      end
    end
  end

  // WALK
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      src_row_q <= '0;
      dst_row_q <= '0;
      src_current_q <= '0;
      dst_current_q <= '0;
      row_bytes_q <= '0;
      row_left_q <= '0;
      rows_left_q <= '0;
      src_stride_q <= '0;
      dst_stride_q <= '0;
      next_q <= '0;
      ctrl_irq_q <= 1'b0;
      ctrl_last_q <= 1'b0;
      ctrl_wait_q <= 1'b0;
      write_q <= 1'b0;
      span_units_q <= '0;
      stride_negative_q <= 1'b0;
    end else begin
      span_units_q <= span_units;
      stride_negative_q <= stride_negative;

      // The overlay descriptor has one row
      if (state_q == ChIdle && ovl_start_i) begin
        span_units_q <= '0;
        stride_negative_q <= 1'b0;
        src_row_q <= ovl_src_i;
        dst_row_q <= ovl_dst_i;
        row_bytes_q <= ovl_len_i[15:0];
        rows_left_q <= (ovl_len_i == '0) ? 16'd0 : 16'd1;
        src_stride_q <= '0;
        dst_stride_q <= '0;
        next_q <= '0;
        ctrl_irq_q <= 1'b0;
        ctrl_last_q <= 1'b1;
        ctrl_wait_q <= 1'b0;
      end

      if (desc_rsp_valid_i && !desc_rsp_err_i && (state_q inside {ChFetch, ChFetchWait})) begin
        if (!desc_rsp_row_i) begin
          src_row_q <= desc_rsp_data_i[31:0];
          dst_row_q <= desc_rsp_data_i[63:32];
          row_bytes_q <= desc_rsp_data_i[79:64];
          rows_left_q <= desc_rsp_data_i[95:80];
          src_stride_q <= desc_rsp_data_i[111:96];
          dst_stride_q <= desc_rsp_data_i[127:112];
        end else begin
          next_q <= desc_rsp_data_i[31:0];
          ctrl_irq_q <= desc_rsp_data_i[32];
          ctrl_last_q <= desc_rsp_data_i[33];
          ctrl_wait_q <= desc_rsp_data_i[34];
        end
      end

      if (state_q == ChCheck) begin
        src_current_q <= src_row_q;
        dst_current_q <= dst_row_q;
        row_left_q <= row_bytes_q;
        write_q <= dir_write;
      end

      if (state_q == ChRun && burst_ack_i) begin
        if (row_end) begin
          src_row_q     <= src_row_q + addr_t'(signed'(src_stride_q));
          dst_row_q     <= dst_row_q + addr_t'(signed'(dst_stride_q));
          src_current_q <= src_row_q + addr_t'(signed'(src_stride_q));
          dst_current_q <= dst_row_q + addr_t'(signed'(dst_stride_q));
          row_left_q    <= row_bytes_q;
          rows_left_q   <= rows_left_q - 16'd1;
        end else begin
          src_current_q <= src_current_q + addr_t'(burst_bytes);
          dst_current_q <= dst_current_q + addr_t'(burst_bytes);
          row_left_q    <= row_left_q - burst_bytes;
        end
      end
    end
  end

  // STATUS REGISTERS
  logic start_taken;

  assign start_taken = (state_q == ChIdle) && (ovl_start_i || start_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      desc_q <= '0;
      bytes_q <= '0;
      count_q <= '0;
      done_q <= 1'b0;
      error_q <= 1'b0;
      aborted_q <= 1'b0;
      frame_q <= 1'b0;
      err_code_q <= DmaErrNone;
    end else begin
      if (desc_write_i && state_q == ChIdle) begin
        desc_q <= {desc_wdata_i, 5'd0};
      end
      if (state_q == ChHold && (!ctrl_wait_q || !frame_q)) begin
        desc_q <= next_q;
      end

      if (status_clear_i[1]) done_q <= 1'b0;
      if (status_clear_i[2]) begin
        error_q <= 1'b0;
        err_code_q <= DmaErrNone;
      end
      if (status_clear_i[3]) aborted_q <= 1'b0;
      if (status_clear_i[4]) frame_q <= 1'b0;

      if (start_taken) begin
        bytes_q <= '0;
        count_q <= '0;
        done_q <= 1'b0;
        error_q <= 1'b0;
        aborted_q <= 1'b0;
        err_code_q <= DmaErrNone;
      end
      if (complete && !ctrl_last_q) begin
        bytes_q <= '0;
      end
      if (landed_i) begin
        bytes_q <= bytes_q + (word_t'(landed_beats_i) << RowLsb);
      end

      if (complete) begin
        count_q <= count_q + 32'd1;
        if (ctrl_last_q) done_q <= 1'b1;
      end
      if (frame_set) frame_q <= 1'b1;

      if (state_q == ChStop && !inflight_i) begin
        error_q <= stop_error_q;
        aborted_q <= !stop_error_q;
        err_code_q <= stop_code_q;
      end
    end
  end

  assign drop_o = state_q == ChStop;
  assign busy_o = state_q != ChIdle;
  assign done_o = done_q;
  assign error_o = error_q;
  assign aborted_o = aborted_q;
  assign frame_o = frame_q;
  assign err_code_o = err_code_q;
  assign desc_o = desc_q;
  assign bytes_o = bytes_q;
  assign count_o = count_q;

  // ASSERTIONS
`ifndef SYNTHESIS
  burst_only_when_running :
  assert property (@(posedge clk_i) disable iff (!rst_ni) burst_ack_i |-> burst_valid_o);

  burst_beats_legal :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      burst_valid_o |-> beats != '0 && beats <= BeatsWidth'(MaxBurstBeats));

  burst_inside_page :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      burst_valid_o |-> 13'(dram_current[PageLsb-1:0]) + 13'(burst_bytes) <= 13'(1 << PageLsb));

  descriptor_request_when_fetching :
  assert property (@(posedge clk_i) disable iff (!rst_ni) desc_ack_i |-> desc_req_o);

  check_span_current :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      state_q == ChCheck && !empty |-> span_units_q == span_units &&
      stride_negative_q == stride_negative);

  bad_descriptor_has_no_burst :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      state_q == ChCheck && check_bad |=> state_q == ChStop);

  burst_inside_dram :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      burst_valid_o |-> dram_current >= DramBase &&
      {1'b0, dram_current} + (AddrWidth + 1)'(burst_bytes) <= {1'b1, AddrWidth'(0)});

  desc_aligned :
  assert property (@(posedge clk_i) disable iff (!rst_ni) desc_q[4:0] == '0);

  start_never_lost :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      state_q == ChIdle && (start_i || ovl_start_i) |=> busy_o);
`endif

endmodule
