// Shared configuration, address map, encodings and inter-unit structs.
package mz_pkg;

  // CONFIGURATION
  typedef struct packed {
    int unsigned itcm_region_bytes;
    int unsigned itcm_regions;
    int unsigned dtcm_bytes;
    int unsigned dtcm_banks;
    int unsigned icache_bytes;
    int unsigned icache_ways;
    int unsigned dcache_bytes;
    int unsigned dcache_ways;
    int unsigned dcache_mshrs;
    int unsigned line_bytes;
    int unsigned fetch_queue_words;
    int unsigned store_buffer_entries;
    int unsigned store_buffer_kept;
    int unsigned btb_entries;
    int unsigned return_stack_entries;
    int unsigned irq_sources;
    int unsigned irq_priorities;
    int unsigned mpu_regions;
    int unsigned dma_channels;
    int unsigned sys_starve_limit;
  } mz_cfg_t;

  localparam mz_cfg_t MzDefaultCfg = '{
      itcm_region_bytes: 32'd32768,
      itcm_regions: 32'd4,
      dtcm_bytes: 32'd131072,
      dtcm_banks: 32'd8,
      icache_bytes: 32'd32768,
      icache_ways: 32'd4,
      dcache_bytes: 32'd16384,
      dcache_ways: 32'd2,
      dcache_mshrs: 32'd4,
      line_bytes: 32'd64,
      fetch_queue_words: 32'd8,
      store_buffer_entries: 32'd8,
      store_buffer_kept: 32'd2,
      btb_entries: 32'd64,
      return_stack_entries: 32'd8,
      irq_sources: 32'd64,
      irq_priorities: 32'd8,
      mpu_regions: 32'd16,
      dma_channels: 32'd8,
      sys_starve_limit: 32'd4
  };

  // WIDTHS
  localparam int unsigned AddrWidth = 32;
  localparam int unsigned XlenWidth = 32;
  localparam int unsigned DwordWidth = 64;
  localparam int unsigned BlockWidth = 128;
  localparam int unsigned BlockBytes = BlockWidth / 8;
  localparam int unsigned NumSlots = 3;
  localparam int unsigned NumMemSlots = 2;
  localparam int unsigned NumRegs = 32;
  localparam int unsigned NumImmRegs = 4;
  localparam int unsigned NumAgs = 8;
  localparam int unsigned RegIdxWidth = 5;
  localparam int unsigned CrIdxWidth = 6;

  typedef logic [AddrWidth-1:0] addr_t;
  typedef logic [XlenWidth-1:0] word_t;
  typedef logic [DwordWidth-1:0] dword_t;
  typedef logic [BlockWidth-1:0] block_t;
  typedef logic [RegIdxWidth-1:0] reg_idx_t;

  // ADDRESS MAP
  localparam addr_t ItcmBase = 32'h0000_0000;
  localparam addr_t ItcmBytes = 32'h0002_0000;
  localparam addr_t Region4Base = 32'h0002_0000;
  localparam addr_t Region4MaxBytes = 32'h0000_6000;
  localparam addr_t DtcmBase = 32'h0010_0000;
  localparam addr_t DtcmBytes = 32'h0002_0000;
  localparam addr_t CregBase = 32'h0020_0000;
  localparam addr_t CregBytes = 32'h0001_0000;
  localparam addr_t DramBase = 32'h8000_0000;

  localparam int unsigned NumRegions = 5;  // regions 0 to 3 plus converted ways
  localparam int unsigned RegionIdxWidth = 3;

  typedef enum logic [2:0] {
    TgtItcm   = 3'd0,
    TgtDtcm   = 3'd1,
    TgtCreg   = 3'd2,
    TgtDram   = 3'd3,
    TgtNone   = 3'd4
  } mz_target_e;

  // ITCM region index, NumRegions when none
  function automatic logic [RegionIdxWidth-1:0] itcm_region(input addr_t addr);
    if (addr < ItcmBytes) return RegionIdxWidth'(addr[16:15]);
    if (addr < Region4Base + Region4MaxBytes) return RegionIdxWidth'(4);
    return RegionIdxWidth'(NumRegions);
  endfunction

  function automatic mz_target_e addr_target(input addr_t addr);
    if (addr < Region4Base + Region4MaxBytes) return TgtItcm;
    if (addr >= DtcmBase && addr < DtcmBase + DtcmBytes) return TgtDtcm;
    if (addr >= CregBase && addr < CregBase + CregBytes) return TgtCreg;
    if (addr >= DramBase) return TgtDram;
    return TgtNone;
  endfunction

  typedef enum logic [1:0] {
    RegionLoading = 2'd0,
    RegionSealed  = 2'd1,
    RegionLive    = 2'd2
  } mz_region_state_e;

  // HOST AND CORE-LOCAL REGISTER OFFSETS
  localparam logic [15:0] RegCoreCtrl = 16'h0000;
  localparam logic [15:0] RegCoreStatus = 16'h0004;
  localparam logic [15:0] RegBootPc = 16'h0008;
  localparam logic [15:0] RegOvlCh = 16'h000C;
  localparam logic [15:0] RegCmd = 16'h0010;
  localparam logic [15:0] RegArg0 = 16'h0014;
  localparam logic [15:0] RegArg1 = 16'h0018;
  localparam logic [15:0] RegArg2 = 16'h001C;
  localparam logic [15:0] RegCmdStatus = 16'h0020;
  localparam logic [15:0] RegRegionState = 16'h0024;
  localparam logic [15:0] RegItcmWays = 16'h0028;
  localparam logic [15:0] RegA2dSet = 16'h0040;
  localparam logic [15:0] RegA2dPending = 16'h0044;
  localparam logic [15:0] RegD2aSet = 16'h0048;
  localparam logic [15:0] RegD2aPending = 16'h004C;
  localparam logic [15:0] RegD2aIrqEn = 16'h0050;
  localparam logic [15:0] RegA2dMsg = 16'h0080;
  localparam logic [15:0] RegD2aMsg = 16'h00C0;
  localparam logic [15:0] RegIrqBase = 16'h1000;
  localparam logic [15:0] RegMpuBase = 16'h2000;
  localparam logic [15:0] RegCacheBase = 16'h3000;
  localparam logic [15:0] RegDmaBase = 16'h4000;

  // Core-local register blocks, selected by offset bits 15:12
  typedef enum logic [3:0] {
    CregBlockHost  = 4'd0,
    CregBlockIrq   = 4'd1,
    CregBlockMpu   = 4'd2,
    CregBlockCache = 4'd3,
    CregBlockDma   = 4'd4
  } mz_creg_block_e;
  localparam int unsigned NumCregBlocks = 5;

  typedef enum logic [7:0] {
    CmdNone      = 8'h00,
    CmdOvlLoad   = 8'h01,
    CmdOvlCommit = 8'h02,
    CmdRepart    = 8'h03,
    CmdMpuCommit = 8'h04,
    CmdDmaAbort  = 8'h05
  } mz_cmd_e;

  typedef enum logic [7:0] {
    ErrNone        = 8'h00,
    ErrBadCommand  = 8'h01,
    ErrBadArg      = 8'h02,
    ErrRegionState = 8'h03,
    ErrBusy        = 8'h04,
    ErrRegionInUse = 8'h05,
    ErrTransfer    = 8'h06,
    ErrAborted     = 8'h07,
    ErrNotBuilt    = 8'h08
  } mz_cmd_err_e;

  // INSTRUCTION ENCODING
  typedef enum logic [4:0] {
    MajNop   = 5'd0,
    MajAlu   = 5'd1,
    MajAddi  = 5'd2,
    MajAndi  = 5'd3,
    MajOri   = 5'd4,
    MajXori  = 5'd5,
    MajSlti  = 5'd6,
    MajSltiu = 5'd7,
    MajMovi  = 5'd8,
    MajMul   = 5'd9,
    MajDmac  = 5'd10,
    MajDmul  = 5'd11,
    MajXsh   = 5'd12,
    MajLb    = 5'd13,
    MajLbu   = 5'd14,
    MajLh    = 5'd15,
    MajLhu   = 5'd16,
    MajLw    = 5'd17,
    MajLd    = 5'd18,
    MajSb    = 5'd19,
    MajSh    = 5'd20,
    MajSw    = 5'd21,
    MajSd    = 5'd22,
    MajAgm   = 5'd23,
    MajLih   = 5'd24,
    MajBr    = 5'd25,
    MajJ     = 5'd26,
    MajCall  = 5'd27,
    MajSys   = 5'd28,
    MajLoop  = 5'd29
  } mz_major_e;

  typedef enum logic [5:0] {
    AluAdd  = 6'd0,
    AluSub  = 6'd1,
    AluAnd  = 6'd2,
    AluOr   = 6'd3,
    AluXor  = 6'd4,
    AluAndn = 6'd5,
    AluSll  = 6'd6,
    AluSrl  = 6'd7,
    AluSra  = 6'd8,
    AluMin  = 6'd9,
    AluMax  = 6'd10,
    AluMinu = 6'd11,
    AluMaxu = 6'd12,
    AluAdds = 6'd13,
    AluSubs = 6'd14,
    AluSeq  = 6'd15,
    AluSne  = 6'd16,
    AluSlt  = 6'd17,
    AluSltu = 6'd18,
    AluSge  = 6'd19,
    AluSgeu = 6'd20,
    AluShb  = 6'd21,
    AluAbs  = 6'd22,
    AluSlli = 6'd32,
    AluSrli = 6'd33,
    AluSrai = 6'd34,
    AluShbi = 6'd35,
    AluSat  = 6'd36
  } mz_alu_fn_e;

  typedef enum logic [2:0] {
    MulLo   = 3'd0,
    MulHi   = 3'd1,
    MulHiU  = 3'd2,
    MulQ31  = 3'd3,
    MulWide = 3'd4,
    MulWideU = 3'd5
  } mz_mul_fn_e;

  typedef enum logic [3:0] {
    DmacWrap = 4'd0,
    DmacSat  = 4'd1
  } mz_dmac_form_e;

  typedef enum logic [2:0] {
    XshFsr  = 3'd0,
    XshFsl  = 3'd1,
    XshFsri = 3'd2,
    XshFsli = 3'd3,
    XshCls  = 3'd4,
    XshExts = 3'd5,
    XshExtu = 3'd6,
    XshIns  = 3'd7
  } mz_xsh_op_e;

  typedef enum logic [3:0] {
    AgmLb  = 4'd0,
    AgmLbu = 4'd1,
    AgmLh  = 4'd2,
    AgmLhu = 4'd3,
    AgmLw  = 4'd4,
    AgmLd  = 4'd5,
    AgmSb  = 4'd8,
    AgmSh  = 4'd9,
    AgmSw  = 4'd10,
    AgmSd  = 4'd11
  } mz_agm_op_e;

  typedef enum logic [2:0] {
    CondEq  = 3'd0,
    CondNe  = 3'd1,
    CondLt  = 3'd2,
    CondGe  = 3'd3,
    CondLtu = 3'd4,
    CondGeu = 3'd5
  } mz_cond_e;

  typedef enum logic [3:0] {
    SysJr    = 4'd0,
    SysCallr = 4'd1,
    SysRet   = 4'd2,
    SysReti  = 4'd3,
    SysRte   = 4'd4,
    SysTrap  = 4'd5,
    SysIsync = 4'd6,
    SysWfi   = 4'd7,
    SysBkpt  = 4'd8,
    SysMtc   = 4'd9,
    SysMfc   = 4'd10,
    SysMti   = 4'd11,
    SysMfi   = 4'd12
  } mz_sys_fn_e;

  typedef enum logic [1:0] {
    FzSext  = 2'd0,
    FzZext  = 2'd1,
    FzFuse  = 2'd2,
    FzBad   = 2'd3
  } mz_fz_kind_e;

  // Memory access size as log2 of the byte count
  typedef enum logic [1:0] {
    Size8  = 2'd0,
    Size16 = 2'd1,
    Size32 = 2'd2,
    Size64 = 2'd3
  } mz_size_e;

  // CONTROL REGISTERS
  localparam logic [CrIdxWidth-1:0] CrStatus = 6'd0;
  localparam logic [CrIdxWidth-1:0] CrEpc = 6'd1;
  localparam logic [CrIdxWidth-1:0] CrCause = 6'd2;
  localparam logic [CrIdxWidth-1:0] CrFaddr = 6'd3;
  localparam logic [CrIdxWidth-1:0] CrTstatus = 6'd4;
  localparam logic [CrIdxWidth-1:0] CrVbase = 6'd5;
  localparam logic [CrIdxWidth-1:0] CrLs0 = 6'd6;
  localparam logic [CrIdxWidth-1:0] CrLe0 = 6'd7;
  localparam logic [CrIdxWidth-1:0] CrLc0 = 6'd8;
  localparam logic [CrIdxWidth-1:0] CrLs1 = 6'd9;
  localparam logic [CrIdxWidth-1:0] CrLe1 = 6'd10;
  localparam logic [CrIdxWidth-1:0] CrLc1 = 6'd11;
  localparam logic [CrIdxWidth-1:0] CrAgBrev = 6'd12;
  localparam logic [CrIdxWidth-1:0] CrIlevel = 6'd13;
  localparam logic [CrIdxWidth-1:0] CrAgFirst = 6'd32;

  typedef enum logic [1:0] {
    AgBase   = 2'd0,
    AgLen    = 2'd1,
    AgStride = 2'd2,
    AgIndex  = 2'd3
  } mz_ag_field_e;

  localparam int unsigned StatusIeBit = 0;
  localparam int unsigned StatusUserBit = 1;
  localparam addr_t TrapVectorOffset = 32'h0000_0400;

  // TRAP CAUSES
  typedef enum logic [4:0] {
    CauseNone          = 5'd0,
    CauseIllegal       = 5'd1,
    CauseFetchRegion   = 5'd2,
    CauseFetchUnmapped = 5'd3,
    CauseFetchMpu      = 5'd4,
    CauseFetchBus      = 5'd5,
    CauseLoadMisalign  = 5'd6,
    CauseStoreMisalign = 5'd7,
    CauseLoadUnmapped  = 5'd8,
    CauseStoreUnmapped = 5'd9,
    CauseLoadMpu       = 5'd10,
    CauseStoreMpu      = 5'd11,
    CauseLoadBus       = 5'd12,
    CausePrivilege     = 5'd13,
    CauseTrap          = 5'd14,
    CauseBreakpoint    = 5'd15
  } mz_cause_e;

  typedef struct packed {
    logic [18:0] zero;
    logic [4:0]  tcode;
    logic        rsvd;
    logic [1:0]  slot;
    mz_cause_e   code;
  } mz_cause_t;

  // AXI4 CHANNELS
  localparam int unsigned AxiSlvIdWidth = 8;
  localparam int unsigned AxiMstIdWidth = 4;

  typedef enum logic [1:0] {
    AxiBurstFixed = 2'b00,
    AxiBurstIncr  = 2'b01,
    AxiBurstWrap  = 2'b10
  } mz_axi_burst_e;

  typedef enum logic [1:0] {
    AxiRespOkay   = 2'b00,
    AxiRespExokay = 2'b01,
    AxiRespSlverr = 2'b10,
    AxiRespDecerr = 2'b11
  } mz_axi_resp_e;

  typedef struct packed {
    logic [AxiSlvIdWidth-1:0] id;
    addr_t                    addr;
    logic [7:0]               len;
    logic [2:0]               size;
    mz_axi_burst_e            burst;
    logic                     lock;
    logic [3:0]               cache;
    logic [2:0]               prot;
  } mz_axi64_ax_t;

  typedef struct packed {
    logic [63:0] data;
    logic [7:0]  strb;
    logic        last;
  } mz_axi64_w_t;

  typedef struct packed {
    logic [AxiSlvIdWidth-1:0] id;
    mz_axi_resp_e             resp;
  } mz_axi64_b_t;

  typedef struct packed {
    logic [AxiSlvIdWidth-1:0] id;
    logic [63:0]              data;
    mz_axi_resp_e             resp;
    logic                     last;
  } mz_axi64_r_t;

  typedef struct packed {
    mz_axi64_ax_t aw;
    logic         aw_valid;
    mz_axi64_w_t  w;
    logic         w_valid;
    logic         b_ready;
    mz_axi64_ax_t ar;
    logic         ar_valid;
    logic         r_ready;
  } mz_axi64_req_t;

  typedef struct packed {
    logic        aw_ready;
    logic        w_ready;
    mz_axi64_b_t b;
    logic        b_valid;
    logic        ar_ready;
    mz_axi64_r_t r;
    logic        r_valid;
  } mz_axi64_rsp_t;

  typedef struct packed {
    logic [AxiMstIdWidth-1:0] id;
    addr_t                    addr;
    logic [7:0]               len;
    logic [2:0]               size;
    mz_axi_burst_e            burst;
    logic                     lock;
    logic [3:0]               cache;
    logic [2:0]               prot;
  } mz_axi128_ax_t;

  typedef struct packed {
    block_t      data;
    logic [15:0] strb;
    logic        last;
  } mz_axi128_w_t;

  typedef struct packed {
    logic [AxiMstIdWidth-1:0] id;
    mz_axi_resp_e             resp;
  } mz_axi128_b_t;

  typedef struct packed {
    logic [AxiMstIdWidth-1:0] id;
    block_t                   data;
    mz_axi_resp_e             resp;
    logic                     last;
  } mz_axi128_r_t;

  typedef struct packed {
    mz_axi128_ax_t aw;
    logic          aw_valid;
    mz_axi128_w_t  w;
    logic          w_valid;
    logic          b_ready;
    mz_axi128_ax_t ar;
    logic          ar_valid;
    logic          r_ready;
  } mz_axi128_req_t;

  typedef struct packed {
    logic         aw_ready;
    logic         w_ready;
    mz_axi128_b_t b;
    logic         b_valid;
    logic         ar_ready;
    mz_axi128_r_t r;
    logic         r_valid;
  } mz_axi128_rsp_t;

  // APB
  typedef struct packed {
    logic        psel;
    logic        penable;
    logic        pwrite;
    logic [11:0] paddr;
    word_t       pwdata;
    logic [3:0]  pstrb;
    logic [2:0]  pprot;
  } mz_apb_req_t;

  typedef struct packed {
    logic  pready;
    word_t prdata;
    logic  pslverr;
  } mz_apb_rsp_t;

  // FETCH PORT (fetch to ITCM and I-cache)
  // The request names a 16-byte block and is answered in the next cycle. A
  // port that did not read the block (a RAM conflict or an I-cache miss)
  // leaves rsp.valid clear, and fetch asks again.
  typedef struct packed {
    logic  valid;
    addr_t addr;
  } mz_fetch_req_t;

  typedef struct packed {
    logic       valid;
    block_t     data;
    logic       live;       // the block's region was LIVE when read
    logic [3:0] bus_err;    // per word, the fill that brought it failed
  } mz_fetch_rsp_t;

  // FETCH LOOP STATE
  // A count that fetch does not know (a register count it has not been sent)
  // counts down from zero the back edges that fetch has predicted.
  localparam int unsigned FetchLoopCountWidth = 10;

  typedef struct packed {
    logic                           valid;  // back edges still to come
    logic                           known;
    logic [FetchLoopCountWidth-1:0] count;  // passes left, this one included
  } mz_loop_count_t;

  typedef struct packed {
    logic                 counts;           // restore the counts
    logic                 regs;             // restore start and end as well
    mz_loop_count_t [1:0] count;
    addr_t [1:0]          start;
    addr_t [1:0]          end_addr;
  } mz_loop_restore_t;

  // Register count of a LOOP, sent to fetch in the cycle after it commits
  typedef struct packed {
    logic  valid;
    logic  loop_n;
    word_t count;
  } mz_loop_reg_count_t;

  function automatic mz_loop_count_t fetch_loop_count(input word_t count);
    mz_loop_count_t result;
    result.valid = count != '0;
    result.known = count < word_t'(2 ** FetchLoopCountWidth);
    result.count = result.known ? count[FetchLoopCountWidth-1:0] : '0;
    return result;
  endfunction

  // FETCH INVALIDATE (I-cache maintenance and OVL_COMMIT to fetch)
  typedef struct packed {
    logic  valid;
    addr_t base;                    // first byte of the range
    addr_t limit;                   // last byte of the range
  } mz_fetch_inval_t;

  // BUNDLE (aligner to decode)
  typedef struct packed {
    logic       valid;
    addr_t      pc;
    logic [1:0] len;                // words, 1 to 3
    logic [NumSlots-1:0][XlenWidth-1:0] slot;  // expanded slots, NOP where omitted
    logic [NumSlots-1:0][XlenWidth-1:0] word;  // raw words, zero past the length
    logic       illegal;            // slot overflow found by the aligner
    mz_cause_e  fetch_cause;        // CauseNone or a fetch cause
    addr_t      fetch_faddr;
    logic       pred_taken;         // fetch followed a predicted target
    addr_t      pred_target;
    mz_loop_count_t [1:0] loop;     // fetch's loop counts before this bundle
  } mz_bundle_t;

  // BRANCH OUTCOME (EX1 to the predictors)
  typedef struct packed {
    logic  valid;
    addr_t pc;                      // bundle address
    addr_t last_word;               // address of the bundle's last word
    logic  taken;
    addr_t target;
    logic  is_call;
    logic  is_return;
  } mz_bp_update_t;

  // REDIRECT AND FLUSH BUS
  typedef enum logic [1:0] {
    RedirBranch  = 2'd0,            // EX1 mispredict, flush younger than EX1
    RedirCommit  = 2'd1,            // EX2 trap, interrupt, refetch, flush all
    RedirBoot    = 2'd2
  } mz_redir_kind_e;

  typedef struct packed {
    logic           valid;
    mz_redir_kind_e kind;
    addr_t          pc;
    mz_loop_restore_t loop;
  } mz_redirect_t;

  // LOAD AND STORE OPERATIONS (issue to LSU, valid in EX1)
  typedef struct packed {
    logic       valid;
    logic       store;
    mz_size_e   size;
    logic       sign;               // sign-extend a load narrower than 32 bits
    logic       use_ag;
    logic [2:0] ag;
    word_t      base;               // ra for base plus K
    word_t      offset;             // K
    dword_t     wdata;              // store source, a pair for 64 bits
    reg_idx_t   rd;
  } mz_mem_op_t;

  // LSU result of one slot, valid in EX2
  typedef struct packed {
    mz_cause_e  cause;              // CauseNone when the access may commit
    addr_t      addr;
    dword_t     rdata;              // aligned and extended load data
    logic       replay;             // squash the bundle and run it again
  } mz_mem_res_t;

  // DTCM CORE PORT (LSU to mz_tcm)
  typedef struct packed {
    logic       valid;
    logic       we;
    logic [16:0] offset;            // byte offset in the DTCM
    dword_t     wdata;
    logic [7:0] be;
  } mz_dtcm_req_t;

  typedef struct packed {
    logic   gnt;
    logic   rvalid;
    dword_t rdata;
  } mz_dtcm_rsp_t;

  // D-CACHE PORTS (LSU to mz_dcache)
  // A load asks in EX1 and gets its grant in the same cycle. A granted load
  // gets rvalid with hit or err in the next cycle.
  typedef struct packed {
    logic       valid;
    addr_t      addr;               // 8-byte row address, bits 2:0 zero
    logic [7:0] be;
  } mz_dc_load_req_t;

  typedef struct packed {
    logic   gnt;
    logic   rvalid;
    logic   hit;
    logic   err;                    // the line's fill failed
    dword_t rdata;
  } mz_dc_load_rsp_t;

  typedef struct packed {
    logic       valid;
    addr_t      addr;               // 8-byte row address, bits 2:0 zero
    dword_t     wdata;
    logic [7:0] be;
  } mz_dc_store_req_t;

  // SYSTEM PORT (host, DMA and debug to mz_tcm)
  typedef enum logic [1:0] {
    SysSrcHost  = 2'd0,
    SysSrcDma   = 2'd1,
    SysSrcDebug = 2'd2
  } mz_sys_src_e;

  typedef struct packed {
    logic        valid;
    logic        we;
    mz_sys_src_e src;
    addr_t       addr;              // 16-byte aligned for the whole row
    block_t      wdata;
    logic [15:0] be;
  } mz_sys_req_t;

  typedef struct packed {
    logic         gnt;              // request taken this cycle
    logic         rvalid;           // one response per taken request, in order
    block_t       rdata;
    mz_axi_resp_e resp;
  } mz_sys_rsp_t;

  // CORE-LOCAL REGISTER BUS (one cycle, no side effects on read)
  typedef struct packed {
    logic        valid;
    logic        we;
    logic [15:0] offset;
    word_t       wdata;
  } mz_creg_req_t;

  typedef struct packed {
    word_t rdata;
    logic  err;                     // reserved offset
  } mz_creg_rsp_t;

  // RETIRE RECORD (commit stage to trace port)
  typedef struct packed {
    logic     rd_we;
    logic     rd_pair;
    reg_idx_t rd;
    dword_t   rd_data;
    logic     imm_we;
    logic [1:0] imm_idx;
    word_t    imm_data;
  } mz_retire_slot_t;

  typedef struct packed {
    logic       valid;
    addr_t      addr;
    mz_size_e   size;
    dword_t     data;               // in the low bytes, as the register held it
  } mz_retire_store_t;

  typedef struct packed {
    logic       we;
    logic [2:0] ag;
    word_t      index;
  } mz_retire_ag_t;

  typedef struct packed {
    logic  we;
    addr_t start;
    addr_t end_addr;
    word_t count;
  } mz_retire_loop_t;

  typedef struct packed {
    logic                 valid;
    addr_t                pc;
    logic [1:0]           len;
    logic [NumSlots-1:0][XlenWidth-1:0] word;   // raw words, first at index 0
    addr_t                next_pc;
    logic                 trap;
    word_t                cause;
    addr_t                faddr;
    logic                 irq;                  // record of an interrupt entry
    logic [5:0]           irq_source;
    mz_retire_slot_t [NumSlots-1:0] slot;
    mz_retire_store_t [NumMemSlots-1:0] store;
    mz_retire_ag_t [NumMemSlots-1:0] ag;
    logic                 cr_we;
    logic [CrIdxWidth-1:0] cr_idx;
    word_t                cr_data;
    mz_retire_loop_t [1:0] loop;
    logic                 dbg_halt;             // the core halted for the debugger after it
  } mz_retire_t;

  // INTERRUPT CONTROLLER
  localparam int unsigned IrqLevelWidth = 3;
  localparam int unsigned IrqSourceWidth = 6;
  localparam logic [11:0] IrqRegPending0 = 12'h000;
  localparam logic [11:0] IrqRegPending1 = 12'h004;
  localparam logic [11:0] IrqRegSet0 = 12'h008;
  localparam logic [11:0] IrqRegEnable0 = 12'h010;
  localparam logic [11:0] IrqRegEnable1 = 12'h014;
  localparam logic [11:0] IrqRegPrio = 12'h020;  // eight words, four bits per source
  localparam logic [11:0] IrqRegActive = 12'h040;
  localparam addr_t IrqVectorStride = 32'd16;

  // Internal sources, bit n of the internal input is source 24 + n
  localparam int unsigned IrqSrcInternal = 24;
  localparam int unsigned IrqSrcDebug = 24;
  localparam int unsigned IrqSrcPerfOverflow = 25;
  localparam int unsigned IrqSrcDcacheBusErr = 26;
  localparam int unsigned IrqSrcSequencer = 27;

  // Candidate and top of the level stack, mz_irq to the commit stage
  typedef struct packed {
    logic [IrqSourceWidth-1:0] source;
    logic [IrqLevelWidth:0]    ilevel;       // running level, 8 when none
    addr_t                     ret_pc;       // saved by the running level
    logic [1:0]                ret_status;
  } mz_irq_req_t;

  // Entry and RETI, commit stage to mz_irq
  typedef struct packed {
    logic       enter;
    logic       reti;
    addr_t      pc;                          // interrupted PC
    logic [1:0] status;                      // STATUS before entry
  } mz_irq_ack_t;

  // System-port write into the DTCM, as seen by the trace port
  typedef struct packed {
    logic        valid;
    logic [16:0] offset;            // 16-byte aligned
    block_t      data;
    logic [15:0] be;
  } mz_dtcm_write_t;

  // System-port write into the ITCM, as seen by the trace port
  typedef struct packed {
    logic        valid;
    mz_sys_src_e src;
    addr_t       addr;              // 16-byte aligned
    block_t      data;
    logic [15:0] be;
  } mz_itcm_write_t;

  // MPU
  localparam int unsigned MpuGrainBits = 5;  // 32-byte regions
  localparam int unsigned MpuSets = 2;
  localparam int unsigned MpuWriteSlots = 3;  // core, host lane 0, host lane 1
  localparam int unsigned MpuOffsetWidth = 12;

  typedef logic [AddrWidth-1:MpuGrainBits] mpu_grain_t;

  // Permission bits are R, W and X in bits 0, 1 and 2
  typedef struct packed {
    logic       enable;
    logic [2:0] user;
    logic [2:0] supervisor;
    mpu_grain_t base;
    mpu_grain_t limit;
  } mz_mpu_region_t;

  // The region count is fixed here so that the set travels as one type. mz_mpu
  // checks that Cfg.mpu_regions agrees.
  localparam int unsigned MpuRegions = 16;
  typedef mz_mpu_region_t [MpuRegions-1:0] mz_mpu_set_t;

  typedef enum logic [1:0] {
    MpuRead  = 2'd0,
    MpuWrite = 2'd1,
    MpuExec  = 2'd2
  } mz_mpu_access_e;

  typedef struct packed {
    logic                      valid;
    logic [MpuOffsetWidth-1:0] offset;
    word_t                     data;
  } mz_mpu_write_t;

  typedef struct packed {
    mz_mpu_write_t [MpuWriteSlots-1:0] write;
    logic                              sw_valid;
    logic                              sw_set;
  } mz_mpu_trace_t;

  // HOST REGISTER LANES (host slave to a unit's register block)
  // Offsets and strobes are valid in every cycle, so the error answers
  // before wr_valid.
  typedef struct packed {
    logic                       wr_valid;
    logic [MpuOffsetWidth-1:3]  wr_offset;
    dword_t                     wr_data;
    logic [7:0]                 wr_strb;
    logic [MpuOffsetWidth-1:3]  rd_offset;
    logic [1:0]                 rd_lanes;
  } mz_hreg_req_t;

  typedef struct packed {
    logic   wr_err;
    dword_t rd_data;
    logic   rd_err;
  } mz_hreg_rsp_t;

  // DEBUG
  localparam int unsigned NumBreakpoints = 4;
  localparam int unsigned NumWatchpoints = 2;
  localparam int unsigned NumPerfCounters = 9;

  typedef enum logic [2:0] {
    DbgCauseNone       = 3'd0,
    DbgCauseHalt       = 3'd1,
    DbgCauseStep       = 3'd2,
    DbgCauseBreakpoint = 3'd3,
    DbgCauseWatchpoint = 3'd4,
    DbgCauseBkpt       = 3'd5
  } mz_dbg_cause_e;

  typedef enum logic [1:0] {
    DbgRegData = 2'd0,
    DbgRegImm  = 2'd1,
    DbgRegCr   = 2'd2,
    DbgRegPc   = 2'd3
  } mz_dbg_reg_kind_e;

  typedef struct packed {
    logic                  enable;
    logic [AddrWidth-1:2]  addr;
  } mz_dbg_bp_t;

  typedef struct packed {
    addr_t addr;
    addr_t mask;
    logic  read;
    logic  write;
    logic  irq;                      // raise source 24 instead of halting
  } mz_dbg_wp_t;

  typedef struct packed {
    logic                               halt;       // held while the debugger wants a halt
    logic                               step;       // pulse, one bundle while halted
    logic                               bkpt_en;
    mz_dbg_bp_t [NumBreakpoints-1:0]    bp;
    mz_dbg_wp_t [NumWatchpoints-1:0]    wp;
    logic                               reg_valid;  // one access while halted
    logic                               reg_we;
    mz_dbg_reg_kind_e                   reg_kind;
    logic [CrIdxWidth-1:0]              reg_idx;
    word_t                              reg_wdata;
  } mz_dbg_req_t;

  typedef struct packed {
    logic          running;
    logic          halted;
    logic          event_valid;                     // pulse, a halt was taken
    mz_dbg_cause_e event_cause;
    addr_t         pc;                              // committed PC, DPC while halted
    logic          reg_ready;                       // access done, rdata valid
    logic          reg_err;                         // the register cannot be reached
    word_t         reg_rdata;                       // after a write, the value kept
    logic          perf_bundle;
    logic          perf_stall_operand;
    logic          perf_stall_lsu;
    logic          perf_stall_fetch;
    logic          perf_trap;
    logic          wp_irq;                          // pulse, a watchpoint with IRQ set hit
  } mz_dbg_rsp_t;

  typedef struct packed {
    logic                  valid;
    mz_dbg_reg_kind_e      kind;
    logic [CrIdxWidth-1:0] idx;
    word_t                 data;
  } mz_dbg_trace_t;

  // INTERRUPT EDGE TRACE
  typedef struct packed {
    logic [15:0] inputs;            // edge inputs of sources 31:16 as mz_irq samples them
  } mz_irq_trace_t;

  typedef struct packed {
    mz_retire_t     retire;
    mz_dtcm_write_t sys_write;
    mz_itcm_write_t itcm_write;
    mz_mpu_trace_t  mpu;
    mz_dbg_trace_t  dbg;
    mz_irq_trace_t  irq;
  } mz_trace_t;

  // DMA
  // mz_dma builds Cfg.dma_channels channels. The channel fields of the command
  // and state structs and the host window are sized for DmaChannels.
  localparam int unsigned DmaChannels = 8;
  localparam int unsigned DmaChannelWidth = 3;

  typedef logic [DmaChannelWidth-1:0] dma_channel_t;

  function automatic mz_cfg_t cfg_with_dma_channels(input mz_cfg_t cfg,
                                                    input int unsigned channels);
    mz_cfg_t result;
    result = cfg;
    result.dma_channels = channels;
    return result;
  endfunction

  // Two channels keep mz_dma inside one layout run
  localparam mz_cfg_t MzDmaLayoutCfg = cfg_with_dma_channels(MzDefaultCfg, 2);

  // Channel status error codes
  typedef enum logic [2:0] {
    DmaErrNone       = 3'd0,
    DmaErrDescriptor = 3'd1,
    DmaErrRead       = 3'd2,
    DmaErrWrite      = 3'd3,
    DmaErrTcm        = 3'd4
  } mz_dma_err_e;

  // Channel register offsets inside the block, channel n at 0x20 * n
  localparam logic [4:0] DmaRegCtrl = 5'h00;
  localparam logic [4:0] DmaRegStatus = 5'h04;
  localparam logic [4:0] DmaRegDesc = 5'h08;
  localparam logic [4:0] DmaRegBytes = 5'h0C;
  localparam logic [4:0] DmaRegCount = 5'h10;

  // Overlay start and abort from the command sequencer
  typedef struct packed {
    logic         ovl_start;
    dma_channel_t ovl_channel;
    addr_t        ovl_src;
    addr_t        ovl_dst;
    word_t        ovl_len;
    logic         abort_request;
    dma_channel_t abort_channel;
  } mz_dma_cmd_t;

  // Channel state for the command sequencer
  typedef struct packed {
    logic                   ovl_taken;
    logic [DmaChannels-1:0] busy;
    logic [DmaChannels-1:0] done;
    logic [DmaChannels-1:0] error;
    logic [DmaChannels-1:0] aborted;
  } mz_dma_state_t;

  // CACHES
  localparam logic [15:0] RegIcLock = 16'h3000;
  localparam logic [15:0] RegIcInvAddr = 16'h3004;
  localparam logic [15:0] RegIcInvLen = 16'h3008;
  localparam logic [15:0] RegIcInvCtrl = 16'h300C;
  localparam int unsigned CacheHalfBit = 11;  // offset bit that selects the D-cache half

  // Address range of a cache invalidate, first and last byte included
  typedef struct packed {
    logic  valid;
    addr_t base;
    addr_t limit;
  } mz_cache_range_t;

  // Region 4 access to the RAM of a converted I-cache way
  typedef struct packed {
    logic        valid;
    logic        we;
    logic [14:4] offset;            // byte offset inside region 4
    block_t      wdata;
  } mz_way_ram_req_t;

  // LAYOUT AT REDUCED SIZE
  function automatic mz_cfg_t mz_layout_cfg(input int unsigned btb_entries,
                                            input int unsigned dcache_bytes);
    mz_cfg_t cfg = MzDefaultCfg;
    cfg.btb_entries  = btb_entries;
    cfg.dcache_bytes = dcache_bytes;
    return cfg;
  endfunction

endpackage
