// Types shared by the stages of the load/store unit.
package mz_lsu_pkg;

  import mz_pkg::*;

  localparam int unsigned RowBytes = DwordWidth / 8;
  localparam int unsigned LaneWidth = $clog2(RowBytes);
  localparam int unsigned RowAddrWidth = AddrWidth - LaneWidth;
  localparam int unsigned AgWidth = $clog2(NumAgs);

  typedef logic [AgWidth-1:0] ag_t;
  typedef logic [RowAddrWidth-1:0] row_t;
  typedef logic [RowBytes-1:0] mask_t;

  // EX2 OPERATION STATE
  typedef struct packed {
    logic               valid;
    logic               store;
    mz_size_e           size;
    logic               sign;
    logic               use_ag;
    logic [AgWidth-1:0] ag;
    word_t              index;
    addr_t              addr;
    mz_cause_e          cause;
    logic               dtcm;
    logic               creg;
    logic               dram;
    logic               replay;
    row_t               row;
    mask_t              mask;
    dword_t             wdata;
    mask_t              forward_mask;
    dword_t             forward_data;
  } slot_t;

  function automatic dword_t merge_bytes(input dword_t old_data, input dword_t new_data,
                                         input mask_t mask);
    dword_t merged;
    for (int b = 0; b < RowBytes; b++) begin
      merged[b*8+:8] = mask[b] ? new_data[b*8+:8] : old_data[b*8+:8];
    end
    return merged;
  endfunction

endpackage
