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
    logic                      mark;       // last word of a predicted taken branch
    logic                      call;
    logic                      ret;
    logic                      loop_edge;  // the mark is a loop back edge
    logic                      loop_n;
    word_addr_t                target;
  } entry_t;

  // LOOP SET-UP
  // A LOOP sits in slot 2, so a word with E and major opcode 29 is taken as
  // one. A word that only looks like a LOOP costs a wrong prediction.
  function automatic logic is_loop_setup(input word_t word);
    return word[BitE] && (word[29:25] == 5'd29) && (word[12:0] != '0)
        && (word[23] || (word[17:13] == '0));
  endfunction

  // The field is bits 23:13 of the LOOP word, the imm bit and the count.
  function automatic mz_loop_count_t setup_count(input logic [10:0] field);
    mz_loop_count_t result;
    result.known = field[10];
    result.count = field[10] ? field[9:0] : '0;
    result.valid = !(field[10] && (field[9:0] == '0));
    return result;
  endfunction

  // REGISTER COUNT
  // An unknown count holds the negated number of back edges predicted since
  // its set-up. The count becomes known when what is left lies from 1 to 1023.
  function automatic mz_loop_count_t merge_reg_count(
      input logic valid, input logic [FetchLoopCountWidth-1:0] current, input word_t count);
    logic [FetchLoopCountWidth-1:0] edges;
    word_t left;
    mz_loop_count_t result;

    edges = -current;
    left = count - word_t'(edges);
    result.valid = valid;
    result.known = (count > word_t'(edges)) && (left < word_t'(2 ** FetchLoopCountWidth));
    result.count = left[FetchLoopCountWidth-1:0];
    return result;
  endfunction

endpackage
