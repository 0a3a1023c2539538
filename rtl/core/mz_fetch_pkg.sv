// Types shared by the stages of the fetch unit.
package mz_fetch_pkg;

  import mz_pkg::*;

  localparam int unsigned BlockWords = BlockBytes / 4;
  localparam int unsigned WordAddrWidth = AddrWidth - 2;
  localparam int unsigned PushWidth = $clog2(BlockWords + 1);
  localparam int unsigned BlockIdxWidth = $clog2(BlockWords);
  localparam int unsigned BitE = 30;
  localparam word_t FaultWord = 32'h4000_0000;  // NOP with E set

  typedef logic [WordAddrWidth-1:0] word_addr_t;

  typedef enum logic [1:0] {
    PortItcm,
    PortIcache,
    PortNone,
    PortBuffer
  } port_e;

  // QUEUE WORD
  typedef struct packed {
    word_t                     data;
    mz_cause_e                 cause;
    logic [RegionIdxWidth-1:0] region;
    logic                      mark;    // last word of a predicted taken branch
    logic                      call;
    logic                      ret;
    word_addr_t                target;
  } entry_t;

endpackage
