// Two-way write-back D-cache for DRAM data, with four MSHRs and a write-back buffer.
module mz_dcache
  import mz_pkg::*;
#(
    parameter mz_cfg_t Cfg = MzDefaultCfg,
    parameter type axi_req_t = mz_axi128_req_t,
    parameter type axi_rsp_t = mz_axi128_rsp_t,
    parameter type creg_req_t = mz_creg_req_t,
    parameter type creg_rsp_t = mz_creg_rsp_t,
    parameter type load_req_t = mz_dc_load_req_t,
    parameter type load_rsp_t = mz_dc_load_rsp_t,
    parameter type store_req_t = mz_dc_store_req_t
) (
    input  logic                         clk_i,
    // Assertions also read the reset in their disable condition
    /* verilator lint_off SYNCASYNCNET */
    input  logic                         rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    // LSU
    input  load_req_t  [NumMemSlots-1:0] load_req_i,
    output load_rsp_t  [NumMemSlots-1:0] load_rsp_o,
    input  logic       [NumMemSlots-1:0] load_use_i,     // EX2, the lookup's data is needed
    input  store_req_t                   store_req_i,
    output logic                         store_gnt_o,
    input  logic                         flush_i,
    input  logic                         replay_i,
    input  logic                         commit_i,
    output logic                         replay_wait_o,
    // Core-reset sequence
    input  logic                         clean_all_i,
    output logic                         idle_o,
    // Registers
    input  creg_req_t                    creg_req_i,
    output creg_rsp_t                    creg_rsp_o,
    // AXI master
    output axi_req_t                     axi_req_o,
    input  axi_rsp_t                     axi_rsp_i,
    output logic                         bus_err_irq_o
);

  localparam int unsigned NumWays = Cfg.dcache_ways;
  localparam int unsigned LineBytes = Cfg.line_bytes;
  localparam int unsigned NumSets = Cfg.dcache_bytes / (NumWays * LineBytes);
  localparam int unsigned SetWidth = $clog2(NumSets);
  localparam int unsigned LineOffsetWidth = $clog2(LineBytes);
  localparam int unsigned LineWidth = AddrWidth - LineOffsetWidth;
  localparam int unsigned TagWidth = LineWidth - SetWidth;
  localparam int unsigned RowsPerLine = LineBytes / BlockBytes;
  localparam int unsigned RowWidth = $clog2(RowsPerLine);
  localparam int unsigned NumColumns = BlockWidth / XlenWidth;
  localparam int unsigned ColumnBytes = XlenWidth / 8;
  localparam int unsigned RamDepth = NumSets * RowsPerLine;
  localparam int unsigned RamAddrWidth = $clog2(RamDepth);
  localparam int unsigned NumMshrs = Cfg.dcache_mshrs;
  localparam int unsigned MshrWidth = $clog2(NumMshrs);
  localparam int unsigned NumWbEntries = 2;
  localparam int unsigned WbWidth = $clog2(NumWbEntries);
  localparam logic [AxiMstIdWidth-1:0] FillIdBase = 4'd8;
  localparam logic [AxiMstIdWidth-1:0] WbIdBase = 4'd12;
  localparam int unsigned NumAllocs = NumMemSlots + 1;  // two loads and the store port

  typedef logic [LineWidth-1:0] line_t;
  typedef logic [TagWidth-1:0] tag_t;
  typedef logic [SetWidth-1:0] set_t;
  typedef logic [RamAddrWidth-1:0] ram_addr_t;
  typedef logic [NumColumns-1:0] columns_t;
  typedef logic [BlockBytes-1:0] block_mask_t;

  typedef enum logic [2:0] {
    MshrFree,
    MshrIssue,    // waiting to send its read
    MshrFill,     // read sent, beats arriving
    MshrReady,    // every beat in, waiting for the engine
    MshrInstall,  // engine writes the line
    MshrError     // failed fill kept for a squashed load
  } mshr_state_e;

  typedef struct packed {
    mshr_state_e         state;
    line_t               line;
    logic                way;
    logic [RowWidth-1:0] first_row;
    logic [RowWidth:0]   beats;
    logic                err;
    logic                owed;
    logic                has_store;
  } mshr_t;

  // Columns of a 64-bit row from its half of the block and its byte enables
  function automatic columns_t row_columns(input logic upper, input logic [7:0] be);
    logic [1:0] pair;
    pair = {be[7:4] != '0, be[3:0] != '0};
    return upper ? {pair, 2'b00} : {2'b00, pair};
  endfunction

  function automatic logic active(input mshr_state_e state);
    return state inside {MshrIssue, MshrFill, MshrReady, MshrInstall};
  endfunction

  // TAGS
  tag_t        [ NumSets-1:0][    NumWays-1:0] tag_q;
  logic        [ NumSets-1:0][    NumWays-1:0] valid_q;
  logic        [ NumSets-1:0][    NumWays-1:0] dirty_q;
  logic        [ NumSets-1:0]                  lru_q;  // way to replace next

  mshr_t       [NumMshrs-1:0]                  mshr_q;
  block_t      [NumMshrs-1:0][RowsPerLine-1:0] mshr_data_q;
  block_mask_t [NumMshrs-1:0][RowsPerLine-1:0] mshr_mask_q;

  // WALK
  logic                                        walk_busy;
  logic                                        walk_run;
  logic                                        walk_all;
  line_t                                       walk_first;
  line_t                                       walk_last;
  logic        [         1:0]                  walk_op;
  set_t                                        walk_set;
  logic                                        walk_advance;
  logic                                        walk_mshr_clear;
  logic                                        clean_done;
  logic                                        walk_done;
  logic                                        wb_marked;

  function automatic logic in_walk(input line_t line, input logic all, input line_t first,
                                   input line_t last);
    return all || (line >= first && line <= last);
  endfunction

  // ARRAY ENGINE STATE
  typedef enum logic [1:0] {
    EngIdle,
    EngRead,
    EngWrite
  } engine_e;

  engine_e                       eng_q;
  logic        [   RowWidth-1:0] eng_row_q;
  logic                          eng_way_q;
  set_t                          eng_set_q;
  logic        [  MshrWidth-1:0] eng_mshr_q;
  logic                          eng_fill_q;  // rows are written after the victim is read
  logic        [    WbWidth-1:0] eng_wb_q;
  logic                          eng_start;
  logic                          inst_start;  // a filled line starts its install
  logic        [  MshrWidth-1:0] inst_idx;

  // Read-modify-write of a partial store column
  logic                          rmw_q;
  logic                          rmw_way_q;
  ram_addr_t                     rmw_addr_q;
  columns_t                      rmw_cols_q;
  block_t                        rmw_data_q;
  block_mask_t                   rmw_mask_q;

  // LOAD GRANT (EX1)
  // The engine takes every column of its way, and loads read both ways, so no
  // load is granted while it runs.
  columns_t    [NumMemSlots-1:0] load_cols;
  ram_addr_t   [NumMemSlots-1:0] load_addr;
  logic        [NumMemSlots-1:0] load_gnt;
  logic                          eng_use;

  assign eng_use = eng_q != EngIdle || eng_start;

  for (genvar s = 0; s < NumMemSlots; s++) begin : g_load_cols
    assign load_cols[s] = row_columns(load_req_i[s].addr[3], load_req_i[s].be);
    assign load_addr[s] = load_req_i[s].addr[LineOffsetWidth+SetWidth-1:$clog2(BlockBytes)];
  end

  assign load_gnt[0] = load_req_i[0].valid && !eng_use && !(rmw_q && (rmw_cols_q & load_cols[0]) != '0);
  assign load_gnt[1] = load_req_i[1].valid && !eng_use && !(rmw_q && (rmw_cols_q & load_cols[1]) != '0) &&
      !(load_gnt[0] && (load_cols[0] & load_cols[1]) != '0 && load_addr[0] != load_addr[1]);

  // STORE LOOKUP
  line_t                     st_line;
  set_t                      st_set;
  columns_t                  st_cols;
  ram_addr_t                 st_addr;
  logic        [NumWays-1:0] st_way_hit;
  logic                      st_hit;
  logic                      st_way;
  logic                      st_full;
  logic                      st_hit_ok;
  block_t                    st_block;
  block_mask_t               st_block_mask;

  assign st_line = store_req_i.addr[AddrWidth-1:LineOffsetWidth];
  assign st_set = set_t'(st_line);
  assign st_cols = row_columns(store_req_i.addr[3], store_req_i.be);
  assign st_addr = store_req_i.addr[LineOffsetWidth+SetWidth-1:$clog2(BlockBytes)];
  assign st_block = store_req_i.addr[3] ? {store_req_i.wdata, 64'd0} : {64'd0, store_req_i.wdata};
  assign st_block_mask = store_req_i.addr[3] ? {store_req_i.be, 8'd0} : {8'd0, store_req_i.be};

  for (genvar w = 0; w < NumWays; w++) begin : g_st_hit
    assign st_way_hit[w] = valid_q[st_set][w] && tag_q[st_set][w] == tag_t'((st_line) >> SetWidth);
  end

  assign st_hit = |st_way_hit;
  assign st_way = st_way_hit[1];

  always_comb begin
    st_full = 1'b1;
    for (int c = 0; c < NumColumns; c++) begin
      if (st_cols[c] && st_block_mask[c*ColumnBytes+:ColumnBytes] != '1) begin
        st_full = 1'b0;
      end
    end
  end

  // A store may not dirty a line in the cycle the walk decides on its set
  assign st_hit_ok = store_req_i.valid && st_hit && !eng_use && !rmw_q &&
      !(walk_run && st_set == walk_set) &&
      !(load_gnt[0] && (load_cols[0] & st_cols) != '0) &&
      !(load_gnt[1] && (load_cols[1] & st_cols) != '0);

  // EX2 LOOKUP
  logic   [NumMemSlots-1:0]                  lk_valid_q;
  addr_t  [NumMemSlots-1:0]                  lk_addr_q;
  line_t  [NumMemSlots-1:0]                  lk_line;
  logic   [NumMemSlots-1:0][    NumWays-1:0] lk_way_hit;
  logic   [NumMemSlots-1:0]                  lk_hit;
  logic   [NumMemSlots-1:0]                  lk_err;
  logic   [NumMemSlots-1:0]                  lk_miss;
  logic   [NumMemSlots-1:0]                  lk_fwd;
  block_t [NumMemSlots-1:0]                  lk_fwd_row;
  word_t  [    NumWays-1:0][ NumColumns-1:0] ram_rdata;

  // Rows of each MSHR whose beats are in and good
  logic   [   NumMshrs-1:0][RowsPerLine-1:0] arrived;

  always_comb begin
    for (int m = 0; m < NumMshrs; m++) begin
      for (int row = 0; row < RowsPerLine; row++) begin
        logic [RowWidth-1:0] order;
        order = RowWidth'(row) - mshr_q[m].first_row;
        arrived[m][row] = !mshr_q[m].err && ((mshr_q[m].state == MshrFill &&
            (RowWidth + 1)'(order) < mshr_q[m].beats) ||
            mshr_q[m].state inside {MshrReady, MshrInstall});
      end
    end
  end

  for (genvar s = 0; s < NumMemSlots; s++) begin : g_lookup
    set_t lk_set;

    assign lk_line[s] = lk_addr_q[s][AddrWidth-1:LineOffsetWidth];
    assign lk_set = set_t'(lk_line[s]);

    for (genvar w = 0; w < NumWays; w++) begin : g_way
      assign lk_way_hit[s][w] = valid_q[lk_set][w] && tag_q[lk_set][w] == tag_t'((lk_line[s]) >> SetWidth);
    end

    assign lk_hit[s] = |lk_way_hit[s];

    always_comb begin
      lk_err[s] = 1'b0;
      for (int m = 0; m < NumMshrs; m++) begin
        if (mshr_q[m].state == MshrError && mshr_q[m].line == lk_line[s]) begin
          lk_err[s] = 1'b1;
        end
      end
    end

    // A line still in its MSHR answers from the line buffer once the beat
    // of the load is in, so a squashed load runs again without waiting for
    // the rest of the fill.
    always_comb begin
      lk_fwd[s] = 1'b0;
      lk_fwd_row[s] = '0;
      for (int m = 0; m < NumMshrs; m++) begin
        if (mshr_q[m].line == lk_line[s] && arrived[m][lk_addr_q[s][LineOffsetWidth-1:4]]) begin
          lk_fwd[s] = 1'b1;
          lk_fwd_row[s] = mshr_data_q[m][lk_addr_q[s][LineOffsetWidth-1:4]];
        end
      end
    end

    assign lk_miss[s] = lk_valid_q[s] && load_use_i[s] && !lk_hit[s] && !lk_fwd[s] && !lk_err[s];

    always_comb begin
      logic way;
      logic [XlenWidth-1:0] low;
      logic [XlenWidth-1:0] high;
      way  = lk_way_hit[s][1];
      low  = ram_rdata[way][{lk_addr_q[s][3], 1'b0}];
      high = ram_rdata[way][{lk_addr_q[s][3], 1'b1}];
      if (lk_fwd[s]) begin
        {high, low} = lk_addr_q[s][3] ? lk_fwd_row[s][127:64] : lk_fwd_row[s][63:0];
      end
      load_rsp_o[s] = '0;
      load_rsp_o[s].gnt = load_gnt[s];
      load_rsp_o[s].rvalid = lk_valid_q[s];
      load_rsp_o[s].hit = lk_hit[s] || lk_fwd[s];
      load_rsp_o[s].err = lk_err[s];
      load_rsp_o[s].rdata = {high, low};
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lk_valid_q <= '0;
    end else begin
      lk_valid_q <= load_gnt;
    end
  end

  always_ff @(posedge clk_i) begin
    for (int s = 0; s < NumMemSlots; s++) begin
      if (load_gnt[s]) begin
        lk_addr_q[s] <= load_req_i[s].addr;
      end
    end
  end

  // MSHR ALLOCATION
  // Requesters in order: slot 1 load, slot 2 load, the store port. Each joins
  // an MSHR of its line or takes a free one with a victim way that no other
  // MSHR of the set claims.
  logic  [NumAllocs-1:0]                want;
  line_t [NumAllocs-1:0]                want_line;
  logic  [NumAllocs-1:0]                got;
  logic  [NumAllocs-1:0]                is_new;
  logic  [NumAllocs-1:0][MshrWidth-1:0] got_idx;
  logic  [NumAllocs-1:0]                new_way;
  logic                                 flush_abandon;  // no squashed bundle is left
  logic  [ NumMshrs-1:0]                installing;

  logic                                 st_line_error;

  always_comb begin
    st_line_error = 1'b0;
    for (int m = 0; m < NumMshrs; m++) begin
      if (mshr_q[m].state == MshrError && mshr_q[m].line == st_line) begin
        st_line_error = 1'b1;
      end
    end
  end

  // A store to a line kept for a failed load waits until the load is abandoned
  assign flush_abandon = (flush_i && !replay_i) || commit_i;
  assign want[0] = lk_miss[0];
  assign want[1] = lk_miss[1];
  assign want[2] = store_req_i.valid && !st_hit && !st_line_error;
  assign want_line[0] = lk_line[0];
  assign want_line[1] = lk_line[1];
  assign want_line[2] = st_line;

  for (genvar m = 0; m < NumMshrs; m++) begin : g_installing
    assign installing[m] = mshr_q[m].state == MshrInstall ||
        (inst_start && inst_idx == MshrWidth'(m));
  end

  always_comb begin
    logic [NumMshrs-1:0] taken;
    logic [NumMshrs-1:0] claim_valid;
    set_t [NumMshrs-1:0] claim_set;
    logic [NumMshrs-1:0] claim_way;

    got = '0;
    is_new = '0;
    got_idx = '0;
    new_way = '0;
    for (int m = 0; m < NumMshrs; m++) begin
      taken[m] = mshr_q[m].state != MshrFree;
      claim_valid[m] = active(mshr_q[m].state);
      claim_set[m] = set_t'(mshr_q[m].line);
      claim_way[m] = mshr_q[m].way;
    end

    for (int r = 0; r < NumAllocs; r++) begin
      logic joined;
      logic [NumWays-1:0] claimed;
      set_t set;
      joined = 1'b0;
      set = set_t'(want_line[r]);

      // Join
      for (int m = 0; m < NumMshrs; m++) begin
        if (want[r] && active(mshr_q[m].state) && mshr_q[m].line == want_line[r]) begin
          joined = 1'b1;
          got[r] = r < NumMemSlots || !installing[m];
          got_idx[r] = MshrWidth'(m);
        end
      end
      for (int q = 0; q < r; q++) begin
        if (want[r] && got[q] && is_new[q] && want_line[q] == want_line[r]) begin
          joined = 1'b1;
          got[r] = 1'b1;
          got_idx[r] = got_idx[q];
        end
      end

      // New MSHR
      claimed = '0;
      for (int m = 0; m < NumMshrs; m++) begin
        if (claim_valid[m] && claim_set[m] == set) begin
          claimed[claim_way[m]] = 1'b1;
        end
      end
      if (want[r] && !joined && !(walk_busy && in_walk(
              want_line[r], walk_all, walk_first, walk_last
          )) && !(&claimed) && !(&taken)) begin
        got[r] = 1'b1;
        is_new[r] = 1'b1;
        if (!valid_q[set][0] && !claimed[0]) new_way[r] = 1'b0;
        else if (!valid_q[set][1] && !claimed[1]) new_way[r] = 1'b1;
        else if (!claimed[lru_q[set]]) new_way[r] = lru_q[set];
        else new_way[r] = !lru_q[set];
        for (int m = NumMshrs - 1; m >= 0; m--) begin
          if (!taken[m]) begin
            got_idx[r] = MshrWidth'(m);
          end
        end
        taken[got_idx[r]] = 1'b1;
        claim_valid[got_idx[r]] = 1'b1;
        claim_set[got_idx[r]] = set;
        claim_way[got_idx[r]] = new_way[r];
      end
    end
  end

  assign store_gnt_o = st_hit ? st_hit_ok : got[NumMemSlots];

  // AR CHANNEL
  logic                  ar_valid_q;
  logic  [MshrWidth-1:0] ar_mshr_q;
  logic  [ NumMshrs-1:0] wb_line_busy;
  line_t [ NumMshrs-1:0] mshr_lines;
  logic                  ar_fire;
  logic                  ar_pick;
  logic  [MshrWidth-1:0] ar_pick_idx;

  for (genvar m = 0; m < NumMshrs; m++) begin : g_mshr_lines
    assign mshr_lines[m] = mshr_q[m].line;
  end

  assign ar_fire = ar_valid_q && axi_rsp_i.ar_ready;

  always_comb begin
    ar_pick = 1'b0;
    ar_pick_idx = '0;
    for (int m = NumMshrs - 1; m >= 0; m--) begin
      if (mshr_q[m].state == MshrIssue && !wb_line_busy[m] &&
          !(ar_valid_q && ar_mshr_q == MshrWidth'(m))) begin
        ar_pick = !ar_valid_q || ar_fire;
        ar_pick_idx = MshrWidth'(m);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ar_valid_q <= 1'b0;
      ar_mshr_q  <= '0;
    end else if (ar_pick) begin
      ar_valid_q <= 1'b1;
      ar_mshr_q  <= ar_pick_idx;
    end else if (ar_fire) begin
      ar_valid_q <= 1'b0;
    end
  end

  // R CHANNEL
  logic                 r_fire;
  logic                 r_ours;
  logic [MshrWidth-1:0] r_mshr;
  logic [ RowWidth-1:0] r_row;
  logic                 r_done;
  logic                 r_failed;

  assign r_ours = axi_rsp_i.r.id >= FillIdBase && axi_rsp_i.r.id < FillIdBase + AxiMstIdWidth'(NumMshrs);
  assign r_fire = axi_rsp_i.r_valid && r_ours;
  assign r_mshr = MshrWidth'(axi_rsp_i.r.id - FillIdBase);
  assign r_row = mshr_q[r_mshr].first_row + mshr_q[r_mshr].beats[RowWidth-1:0];
  assign r_done = r_fire && axi_rsp_i.r.last;
  assign r_failed = mshr_q[r_mshr].err || axi_rsp_i.r.resp != AxiRespOkay;

  // ENGINE START
  // A line whose beats are all in is installed first, then the walk may
  // write back a dirty line of its set. Neither starts in the write cycle of
  // a read-modify-write, which holds its column.
  logic               wb_free;
  logic [WbWidth-1:0] wb_free_idx;
  logic               inst_pick;
  set_t               inst_set;
  logic               inst_way;
  logic               inst_dirty;
  logic [NumWays-1:0] walk_hit;
  logic [NumWays-1:0] walk_dirty;
  logic               walk_evict;
  logic               walk_evict_way;
  logic               walk_start;

  always_comb begin
    inst_pick = 1'b0;
    inst_idx  = '0;
    for (int m = NumMshrs - 1; m >= 0; m--) begin
      if (mshr_q[m].state == MshrReady) begin
        inst_pick = 1'b1;
        inst_idx  = MshrWidth'(m);
      end
    end
  end

  assign inst_set   = set_t'(mshr_q[inst_idx].line);
  assign inst_way   = mshr_q[inst_idx].way;
  assign inst_dirty = valid_q[inst_set][inst_way] && dirty_q[inst_set][inst_way];
  assign inst_start = eng_q == EngIdle && !rmw_q && inst_pick && (!inst_dirty || wb_free);

  for (genvar w = 0; w < NumWays; w++) begin : g_walk_hit
    assign walk_hit[w] = walk_run && valid_q[walk_set][w] && in_walk(
        {tag_q[walk_set][w], walk_set}, walk_all, walk_first, walk_last
    );
    assign walk_dirty[w] = walk_hit[w] && walk_op[0] && dirty_q[walk_set][w];
  end

  assign walk_evict = |walk_dirty;
  assign walk_evict_way = !walk_dirty[0];
  assign walk_start = eng_q == EngIdle && !rmw_q && !inst_pick && walk_evict && wb_free;
  assign eng_start = inst_start || walk_start;
  assign walk_advance = walk_run && !walk_evict;

  // A walk starts once no MSHR is filling a line of its range
  always_comb begin
    walk_mshr_clear = 1'b1;
    for (int m = 0; m < NumMshrs; m++) begin
      if (active(mshr_q[m].state) && in_walk(mshr_q[m].line, walk_all, walk_first, walk_last)) begin
        walk_mshr_clear = 1'b0;
      end
    end
  end

  // ENGINE
  logic  [ NumWays-1:0] eng_read_now;
  logic  [ NumWays-1:0] eng_write_now;
  logic                 eng_way_now;
  logic                 wb_alloc;
  line_t                wb_alloc_line;
  logic                 cap_q;
  logic  [ WbWidth-1:0] cap_wb_q;
  logic  [RowWidth-1:0] cap_row_q;
  logic                 cap_way_q;
  logic                 eng_last;

  assign wb_alloc = (inst_start && inst_dirty) || walk_start;
  assign wb_alloc_line = inst_start ? {tag_q[inst_set][inst_way], inst_set} :
      {tag_q[walk_set][walk_evict_way], walk_set};
  assign eng_last = eng_row_q == RowWidth'(RowsPerLine - 1);

  logic                eng_reading;
  logic [RowWidth-1:0] eng_row_now;

  assign eng_reading = |eng_read_now;
  assign eng_row_now = eng_q == EngIdle ? '0 : eng_row_q;

  // The start cycle already moves row 0
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      eng_q <= EngIdle;
      eng_row_q <= '0;
      eng_way_q <= 1'b0;
      eng_set_q <= '0;
      eng_mshr_q <= '0;
      eng_fill_q <= 1'b0;
      eng_wb_q <= '0;
      cap_q <= 1'b0;
      cap_wb_q <= '0;
      cap_row_q <= '0;
      cap_way_q <= 1'b0;
    end else begin
      cap_q <= eng_reading;
      cap_wb_q <= eng_q == EngIdle ? wb_free_idx : eng_wb_q;
      cap_row_q <= eng_row_now;
      cap_way_q <= eng_way_now;
      unique case (eng_q)
        EngIdle: begin
          eng_row_q <= RowWidth'(1);
          if (inst_start) begin
            eng_q <= inst_dirty ? EngRead : EngWrite;
            eng_way_q <= inst_way;
            eng_set_q <= inst_set;
            eng_mshr_q <= inst_idx;
            eng_fill_q <= 1'b1;
            eng_wb_q <= wb_free_idx;
          end else if (walk_start) begin
            eng_q <= EngRead;
            eng_way_q <= walk_evict_way;
            eng_set_q <= walk_set;
            eng_fill_q <= 1'b0;
            eng_wb_q <= wb_free_idx;
          end
        end
        EngRead: begin
          eng_row_q <= eng_row_q + 1'b1;
          if (eng_last) begin
            eng_q <= eng_fill_q ? EngWrite : EngIdle;
            eng_row_q <= '0;
          end
        end
        EngWrite: begin
          eng_row_q <= eng_row_q + 1'b1;
          if (eng_last) begin
            eng_q <= EngIdle;
          end
        end
        default: eng_q <= EngIdle;
      endcase
    end
  end

  // DATA ARRAY
  logic      [NumWays-1:0][NumColumns-1:0] ram_req;
  logic      [NumWays-1:0][NumColumns-1:0] ram_we;
  ram_addr_t [NumWays-1:0][NumColumns-1:0] ram_addr;
  word_t     [NumWays-1:0][NumColumns-1:0] ram_wdata;
  logic                                    st_rmw;
  logic                                    st_write;
  block_t                                  rmw_merged;
  ram_addr_t                               eng_addr;
  block_t                                  eng_wdata;

  assign st_rmw   = st_hit_ok && !st_full;
  assign st_write = st_hit_ok && st_full;

  always_comb begin
    for (int b = 0; b < BlockBytes; b++) begin
      rmw_merged[b*8+:8] = rmw_mask_q[b] ? rmw_data_q[b*8+:8] :
          ram_rdata[rmw_way_q][b/ColumnBytes][(b%ColumnBytes)*8+:8];
    end
  end

  // The engine's first cycle comes straight from the start decision
  assign eng_way_now = eng_q == EngIdle ? (inst_start ? inst_way : walk_evict_way) : eng_way_q;
  assign eng_addr = eng_q == EngIdle ? {(inst_start ? inst_set : walk_set), RowWidth'(0)} :
      {eng_set_q, eng_row_q};
  assign eng_wdata = mshr_data_q[eng_q == EngIdle ? inst_idx : eng_mshr_q][eng_q == EngIdle ?
      RowWidth'(0) : eng_row_q];

  always_comb begin
    for (int w = 0; w < NumWays; w++) begin
      eng_read_now[w] = eng_way_now == w[0] &&
          ((eng_q == EngIdle && (walk_start || (inst_start && inst_dirty))) || eng_q == EngRead);
      eng_write_now[w] = eng_way_now == w[0] &&
          ((eng_q == EngIdle && inst_start && !inst_dirty) || eng_q == EngWrite);
    end
  end

  always_comb begin
    for (int w = 0; w < NumWays; w++) begin
      for (int c = 0; c < NumColumns; c++) begin
        ram_req[w][c] = 1'b0;
        ram_we[w][c] = 1'b0;
        ram_addr[w][c] = '0;
        ram_wdata[w][c] = '0;
        if (eng_read_now[w] || eng_write_now[w]) begin
          ram_req[w][c] = 1'b1;
          ram_we[w][c] = eng_write_now[w];
          ram_addr[w][c] = eng_addr;
          ram_wdata[w][c] = eng_wdata[c*XlenWidth+:XlenWidth];
        end else if (rmw_q && rmw_way_q == w[0] && rmw_cols_q[c]) begin
          ram_req[w][c] = 1'b1;
          ram_we[w][c] = 1'b1;
          ram_addr[w][c] = rmw_addr_q;
          ram_wdata[w][c] = rmw_merged[c*XlenWidth+:XlenWidth];
        end else if ((st_rmw || st_write) && st_way == w[0] && st_cols[c]) begin
          ram_req[w][c] = 1'b1;
          ram_we[w][c] = st_write;
          ram_addr[w][c] = st_addr;
          ram_wdata[w][c] = st_block[c*XlenWidth+:XlenWidth];
        end else if (load_gnt[0] && load_cols[0][c]) begin
          ram_req[w][c]  = 1'b1;
          ram_addr[w][c] = load_addr[0];
        end else if (load_gnt[1] && load_cols[1][c]) begin
          ram_req[w][c]  = 1'b1;
          ram_addr[w][c] = load_addr[1];
        end
      end
    end
  end

  for (genvar w = 0; w < NumWays; w++) begin : g_way
    for (genvar c = 0; c < NumColumns; c++) begin : g_column
      word_t rdata;

      mz_ram_sp #(
          .Depth(RamDepth),
          .Width(XlenWidth)
      ) u_ram (
          .clk_i  (clk_i),
          .req_i  (ram_req[w][c]),
          .we_i   (ram_we[w][c]),
          .addr_i (ram_addr[w][c]),
          .wdata_i(ram_wdata[w][c]),
          .rdata_o(rdata)
      );

      assign ram_rdata[w][c] = rdata;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rmw_q <= 1'b0;
    end else begin
      rmw_q <= st_rmw;
    end
  end

  always_ff @(posedge clk_i) begin
    if (st_rmw) begin
      rmw_way_q  <= st_way;
      rmw_addr_q <= st_addr;
      rmw_cols_q <= st_cols;
      rmw_data_q <= st_block;
      rmw_mask_q <= st_block_mask;
    end
  end

  // WRITE-BACK BUFFER
  logic   wb_empty;
  logic   wb_err;
  line_t  wb_err_line;
  block_t cap_data;

  always_comb begin
    for (int c = 0; c < NumColumns; c++) begin
      cap_data[c*XlenWidth+:XlenWidth] = ram_rdata[cap_way_q][c];
    end
  end

  mz_dcache_wb #(
      .NumEntries (NumWbEntries),
      .NumMshrs   (NumMshrs),
      .LineWidth  (LineWidth),
      .RowsPerLine(RowsPerLine),
      .IdBase     (WbIdBase)
  ) u_wb (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .free_o        (wb_free),
      .free_idx_o    (wb_free_idx),
      .alloc_i       (wb_alloc),
      .alloc_line_i  (wb_alloc_line),
      .capture_i     (cap_q),
      .capture_idx_i (cap_wb_q),
      .capture_row_i (cap_row_q),
      .capture_data_i(cap_data),
      .query_line_i  (mshr_lines),
      .query_busy_o  (wb_line_busy),
      .empty_o       (wb_empty),
      .mark_i        (walk_done),
      .marked_o      (wb_marked),
      .aw_o          (axi_req_o.aw),
      .aw_valid_o    (axi_req_o.aw_valid),
      .aw_ready_i    (axi_rsp_i.aw_ready),
      .w_o           (axi_req_o.w),
      .w_valid_o     (axi_req_o.w_valid),
      .w_ready_i     (axi_rsp_i.w_ready),
      .b_i           (axi_rsp_i.b),
      .b_valid_i     (axi_rsp_i.b_valid),
      .err_o         (wb_err),
      .err_line_o    (wb_err_line)
  );

  always_comb begin
    axi_req_o.b_ready = 1'b1;
    axi_req_o.r_ready = 1'b1;
    axi_req_o.ar_valid = ar_valid_q;
    axi_req_o.ar = '0;
    axi_req_o.ar.id = FillIdBase + AxiMstIdWidth'(ar_mshr_q);
    axi_req_o.ar.addr = {mshr_q[ar_mshr_q].line, mshr_q[ar_mshr_q].first_row, 4'd0};
    axi_req_o.ar.len = 8'(RowsPerLine - 1);
    axi_req_o.ar.size = 3'($clog2(BlockBytes));
    axi_req_o.ar.burst = AxiBurstWrap;
    axi_req_o.ar.cache = 4'b0011;
  end

  // MSHR UPDATE
  logic  fill_err;
  line_t fill_err_line;

  assign fill_err = r_done && r_failed && mshr_q[r_mshr].has_store;
  assign fill_err_line = mshr_q[r_mshr].line;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int m = 0; m < NumMshrs; m++) begin
        mshr_q[m] <= '0;
        mshr_q[m].state <= MshrFree;
      end
    end else begin
      // Once a bundle commits or is abandoned, no squashed load waits for a
      // fill, and a failed one is no longer kept
      if (flush_abandon) begin
        for (int m = 0; m < NumMshrs; m++) begin
          mshr_q[m].owed <= 1'b0;
          if (mshr_q[m].state == MshrError) begin
            mshr_q[m].state <= MshrFree;
          end
        end
      end

      if (ar_fire) begin
        mshr_q[ar_mshr_q].state <= MshrFill;
      end

      if (r_fire) begin
        mshr_q[r_mshr].beats <= mshr_q[r_mshr].beats + 1'b1;
        mshr_q[r_mshr].err   <= r_failed;
        if (axi_rsp_i.r.last) begin
          if (!r_failed) begin
            mshr_q[r_mshr].state <= MshrReady;
          end else if (mshr_q[r_mshr].owed && !flush_abandon) begin
            mshr_q[r_mshr].state <= MshrError;
          end else begin
            mshr_q[r_mshr].state <= MshrFree;
          end
        end
      end

      if (inst_start) begin
        mshr_q[inst_idx].state <= MshrInstall;
      end
      if (eng_q == EngWrite && eng_last) begin
        mshr_q[eng_mshr_q].state <= MshrFree;
      end

      for (int r = 0; r < NumAllocs; r++) begin
        if (got[r]) begin
          if (is_new[r]) begin
            mshr_q[got_idx[r]].state <= MshrIssue;
            mshr_q[got_idx[r]].line <= want_line[r];
            mshr_q[got_idx[r]].way <= new_way[r];
            mshr_q[got_idx[r]].first_row <= r < NumMemSlots ? lk_addr_q[r][LineOffsetWidth-1:$clog2(
                BlockBytes
            )] : store_req_i.addr[LineOffsetWidth-1:$clog2(
                BlockBytes
            )];
            mshr_q[got_idx[r]].beats <= '0;
            mshr_q[got_idx[r]].err <= 1'b0;
            mshr_q[got_idx[r]].has_store <= 1'b0;
            mshr_q[got_idx[r]].owed <= 1'b0;
          end
          if (r < NumMemSlots && !flush_abandon) begin
            mshr_q[got_idx[r]].owed <= 1'b1;
          end
        end
      end
      if (got[NumMemSlots]) begin
        mshr_q[got_idx[NumMemSlots]].has_store <= 1'b1;
      end
    end
  end

  // Line buffers: fill beats go under the store mask, then the store bytes
  always_ff @(posedge clk_i) begin
    for (int m = 0; m < NumMshrs; m++) begin
      for (int row = 0; row < RowsPerLine; row++) begin
        block_t      data;
        block_mask_t mask;
        data = mshr_data_q[m][row];
        mask = mshr_mask_q[m][row];
        for (int r = 0; r < NumAllocs; r++) begin
          if (got[r] && is_new[r] && got_idx[r] == MshrWidth'(m)) begin
            mask = '0;
          end
        end
        if (r_fire && r_mshr == MshrWidth'(m) && r_row == RowWidth'(row)) begin
          for (int b = 0; b < BlockBytes; b++) begin
            if (!mask[b]) begin
              data[b*8+:8] = axi_rsp_i.r.data[b*8+:8];
            end
          end
        end
        if (got[NumMemSlots] && got_idx[NumMemSlots] == MshrWidth'(m) &&
            st_addr[RowWidth-1:0] == RowWidth'(row)) begin
          for (int b = 0; b < BlockBytes; b++) begin
            if (st_block_mask[b]) begin
              data[b*8+:8] = st_block[b*8+:8];
            end
          end
          mask |= st_block_mask;
        end
        mshr_data_q[m][row] <= data;
        mshr_mask_q[m][row] <= mask;
      end
    end
  end

  // TAG UPDATE
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
      dirty_q <= '0;
      lru_q   <= '0;
    end else begin
      for (int s = 0; s < NumMemSlots; s++) begin
        if (lk_valid_q[s] && lk_hit[s]) begin
          lru_q[set_t'(lk_line[s])] <= !lk_way_hit[s][1];
        end
      end
      if (st_hit_ok) begin
        dirty_q[st_set][st_way] <= 1'b1;
        lru_q[st_set] <= !st_way;
      end

      // The walk drops lines of its range when it invalidates
      if (walk_advance && walk_op[1]) begin
        for (int w = 0; w < NumWays; w++) begin
          if (walk_hit[w]) begin
            valid_q[walk_set][w] <= 1'b0;
            dirty_q[walk_set][w] <= 1'b0;
          end
        end
      end
      if (walk_start) begin
        dirty_q[walk_set][walk_evict_way] <= 1'b0;
        if (walk_op[1]) begin
          valid_q[walk_set][walk_evict_way] <= 1'b0;
        end
      end

      if (inst_start) begin
        valid_q[inst_set][inst_way] <= 1'b0;
        dirty_q[inst_set][inst_way] <= 1'b0;
      end
      if (eng_q == EngWrite && eng_last) begin
        valid_q[eng_set_q][eng_way_q] <= 1'b1;
        dirty_q[eng_set_q][eng_way_q] <= mshr_q[eng_mshr_q].has_store;
        lru_q[eng_set_q] <= !eng_way_q;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (eng_q == EngWrite && eng_last) begin
      tag_q[eng_set_q][eng_way_q] <= tag_t'((mshr_q[eng_mshr_q].line) >> SetWidth);
    end
  end

  // REPLAY WAIT
  // Issue waits until every MSHR a squashed load waits on has the load's
  // beat, or has failed. A load that got no MSHR waits until one is freed or
  // the walk that held it ends.
  logic [NumMshrs-1:0][RowsPerLine-1:0] need_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      need_q <= '0;
    end else begin
      for (int m = 0; m < NumMshrs; m++) begin
        logic [RowsPerLine-1:0] need;
        need = flush_abandon ? '0 : need_q[m];
        for (int r = 0; r < NumAllocs; r++) begin
          if (got[r] && is_new[r] && got_idx[r] == MshrWidth'(m)) begin
            need = '0;
          end
        end
        for (int r = 0; r < NumMemSlots; r++) begin
          if (got[r] && got_idx[r] == MshrWidth'(m) && !flush_abandon) begin
            need[lk_addr_q[r][LineOffsetWidth-1:4]] = 1'b1;
          end
        end
        need_q[m] <= need;
      end
    end
  end

  logic starved_q;
  logic walk_busy_q;
  logic any_freed;
  logic starve;

  assign any_freed = (eng_q == EngWrite && eng_last) || (r_done && r_failed) ||
      (walk_busy_q && !walk_busy);
  assign starve = (lk_miss[0] && !got[0]) || (lk_miss[1] && !got[1]);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      starved_q   <= 1'b0;
      walk_busy_q <= 1'b0;
    end else begin
      walk_busy_q <= walk_busy;
      if (flush_abandon || any_freed) begin
        starved_q <= 1'b0;
      end else if (starve) begin
        starved_q <= 1'b1;
      end
    end
  end

  always_comb begin
    replay_wait_o = starved_q;
    for (int m = 0; m < NumMshrs; m++) begin
      if (mshr_q[m].owed && active(mshr_q[m].state) && (need_q[m] & ~arrived[m]) != '0) begin
        replay_wait_o = 1'b1;
      end
    end
  end

  // REGISTERS AND WALK
  mz_dcache_regs #(
      .creg_req_t(creg_req_t),
      .creg_rsp_t(creg_rsp_t),
      .LineWidth (LineWidth),
      .NumSets   (NumSets)
  ) u_regs (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .creg_req_i  (creg_req_i),
      .creg_rsp_o  (creg_rsp_o),
      .clean_all_i (clean_all_i),
      .clean_done_o(clean_done),
      .busy_o      (walk_busy),
      .run_o       (walk_run),
      .mshr_clear_i(walk_mshr_clear),
      .all_o       (walk_all),
      .first_o     (walk_first),
      .last_o      (walk_last),
      .op_o        (walk_op),
      .set_o       (walk_set),
      .advance_i   (walk_advance),
      .done_o      (walk_done),
      .wb_pending_i(wb_marked),
      .err_i       (fill_err || wb_err),
      .err_wb_i    (!fill_err),
      .err_line_i  (fill_err ? fill_err_line : wb_err_line),
      .irq_o       (bus_err_irq_o)
  );

  // IDLE
  always_comb begin
    idle_o = clean_done && wb_empty && !ar_valid_q && eng_q == EngIdle && !rmw_q;
    for (int m = 0; m < NumMshrs; m++) begin
      if (active(mshr_q[m].state)) begin
        idle_o = 1'b0;
      end
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  for (genvar m = 0; m < NumMshrs; m++) begin : g_mshr_checks
    beats_in_fill_only :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        r_fire && r_mshr == MshrWidth'(m) |-> mshr_q[m].state == MshrFill);

    for (genvar n = m + 1; n < NumMshrs; n++) begin : g_pair
      one_mshr_per_line :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
          mshr_q[m].state != MshrFree && mshr_q[n].state != MshrFree |->
          mshr_q[m].line != mshr_q[n].line);
    end
  end

  ar_held_until_ready :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      axi_req_o.ar_valid && !axi_rsp_i.ar_ready |=> axi_req_o.ar_valid && $stable(
      axi_req_o.ar
  ));

  r_id_is_ours :
  assert property (@(posedge clk_i) disable iff (!rst_ni) axi_rsp_i.r_valid |-> r_ours);

  load_and_store_never_share_column :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      store_gnt_o && st_hit |-> !(load_gnt[0] && (load_cols[0] & st_cols) != '0));

  hit_in_one_way :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(lk_valid_q[0] && (&lk_way_hit[0])) && !(lk_valid_q[1] && (&lk_way_hit[1])));

  install_without_load :
  assert property (@(posedge clk_i) disable iff (!rst_ni) eng_use |-> load_gnt == '0);
`endif

endmodule
