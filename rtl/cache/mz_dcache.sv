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
  localparam logic [AxiMstIdWidth-1:0] WbIdBase = 4'd12;
  localparam int unsigned NumAllocs = NumMemSlots + 1;  // two loads and the store port

  typedef logic [LineWidth-1:0] line_t;
  typedef logic [TagWidth-1:0] tag_t;
  typedef logic [SetWidth-1:0] set_t;
  typedef logic [RamAddrWidth-1:0] ram_addr_t;
  typedef logic [NumColumns-1:0] columns_t;
  typedef logic [BlockBytes-1:0] block_mask_t;

  // Columns of a 64-bit row from its half of the block and its byte enables
  function automatic columns_t row_columns(input logic upper, input logic [7:0] be);
    logic [1:0] pair;
    pair = {be[7:4] != '0, be[3:0] != '0};
    return upper ? {pair, 2'b00} : {2'b00, pair};
  endfunction

  // TAGS
  tag_t  [NumSets-1:0][NumWays-1:0] tag_q;
  logic  [NumSets-1:0][NumWays-1:0] valid_q;
  logic  [NumSets-1:0][NumWays-1:0] dirty_q;
  logic  [NumSets-1:0]              lru_q;  // way to replace next

  // WALK
  logic                             walk_busy;
  logic                             walk_run;
  logic                             walk_all;
  line_t                            walk_first;
  line_t                            walk_last;
  logic  [        1:0]              walk_op;
  set_t                             walk_set;
  logic                             walk_advance;
  logic                             walk_mshr_clear;
  logic                             clean_done;
  logic                             walk_done;
  logic                             wb_marked;

  function automatic logic in_walk(input line_t line, input logic all, input line_t first,
                                   input line_t last);
    return all || (line >= first && line <= last);
  endfunction

  // ARRAY ENGINE STATE
  typedef enum logic [1:0] {
    EngineIdle,
    EngineRead,
    EngineWrite
  } engine_e;

  engine_e                       engine_q;
  logic        [   RowWidth-1:0] engine_row_q;
  logic                          engine_way_q;
  set_t                          engine_set_q;
  logic        [  MshrWidth-1:0] engine_mshr_q;
  logic                          engine_fill_q;  // rows are written after the victim is read
  logic        [    WbWidth-1:0] engine_wb_q;
  logic                          engine_start;
  logic                          install_start;  // a filled line starts its install
  logic        [  MshrWidth-1:0] install_idx;
  set_t                          install_set;
  logic                          engine_last;
  logic        [   RowWidth-1:0] engine_row_now;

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
  logic        [NumMemSlots-1:0] load_behind;  // on the columns of a hit store ahead of it
  logic                          engine_busy;
  logic                          store_clashed_q;  // the waiting hit store met a load once
  logic                          store_ahead_q;
  columns_t                      store_ahead_cols_q;

  assign engine_busy = engine_q != EngineIdle || engine_start;

  for (genvar s = 0; s < NumMemSlots; s++) begin : g_load_cols
    assign load_cols[s] = row_columns(load_req_i[s].addr[3], load_req_i[s].be);
    assign load_addr[s] = load_req_i[s].addr[LineOffsetWidth+SetWidth-1:$clog2(BlockBytes)];
  end

  // The registered columns keep the store address off the load grants
  for (genvar s = 0; s < NumMemSlots; s++) begin : g_load_behind
    assign load_behind[s] = store_ahead_q && (store_ahead_cols_q & load_cols[s]) != '0;
  end

  assign load_gnt[0] = load_req_i[0].valid && !engine_busy && !load_behind[0] &&
      !(rmw_q && (rmw_cols_q & load_cols[0]) != '0);
  assign load_gnt[1] = load_req_i[1].valid && !engine_busy && !load_behind[1] &&
      !(rmw_q && (rmw_cols_q & load_cols[1]) != '0) &&
      !(load_gnt[0] && (load_cols[0] & load_cols[1]) != '0 && load_addr[0] != load_addr[1]);

  // STORE LOOKUP
  // Every entry compares its own tag with the store address, and the set
  // index only drives a one-hot AND-OR of the results. A set mux ahead of the
  // compare was too slow for the path from store_req_i to store_gnt_o, which
  // has only the time between the two port budgets.
  line_t                     store_line;
  set_t                      store_set;
  tag_t                      store_tag;
  columns_t                  store_cols;
  ram_addr_t                 store_addr;
  logic        [NumWays-1:0] store_way_hit;
  logic                      store_hit;
  logic                      store_way;
  logic                      store_full;
  logic                      store_free;  // all but the hit
  logic                      store_room;  // no engine, read-modify-write or walk in the way
  logic                      store_clash;  // a granted load on its columns
  logic                      store_hit_ok;
  logic        [NumWays-1:0] store_way_ok;
  block_t                    store_block;
  block_mask_t               store_block_mask;

  // Per-entry results
  logic [NumSets-1:0]              store_set_select;  // one-hot
  logic [NumSets-1:0][NumWays-1:0] store_entry_hit;

  assign store_line = store_req_i.addr[AddrWidth-1:LineOffsetWidth];
  assign store_set = set_t'(store_line);
  assign store_cols = row_columns(store_req_i.addr[3], store_req_i.be);
  assign store_addr = store_req_i.addr[LineOffsetWidth+SetWidth-1:$clog2(BlockBytes)];
  assign store_block = store_req_i.addr[3] ? {store_req_i.wdata, 64'd0} :
      {64'd0, store_req_i.wdata};
  assign store_block_mask = store_req_i.addr[3] ? {store_req_i.be, 8'd0} : {8'd0, store_req_i.be};

  assign store_tag = tag_t'(store_line >> SetWidth);

  always_comb begin
    store_way_hit = '0;
    for (int unsigned set = 0; set < NumSets; set++) begin
      store_set_select[set] = store_set == set_t'(set);
      for (int unsigned way = 0; way < NumWays; way++) begin
        store_entry_hit[set][way] = valid_q[set][way] && tag_q[set][way] == store_tag;
      end
      store_way_hit = store_way_hit | (store_entry_hit[set] & {NumWays{store_set_select[set]}});
    end
  end

  assign store_hit = |store_way_hit;
  assign store_way = store_way_hit[1];

  always_comb begin
    store_full = 1'b1;
    for (int c = 0; c < NumColumns; c++) begin
      if (store_cols[c] && store_block_mask[c*ColumnBytes+:ColumnBytes] != '1) begin
        store_full = 1'b0;
      end
    end
  end

  // A store may not dirty a line in the cycle the walk decides on its set
  assign store_room = !engine_busy && !rmw_q && !(walk_run && store_set == walk_set);
  assign store_clash = (load_gnt[0] && (load_cols[0] & store_cols) != '0) ||
      (load_gnt[1] && (load_cols[1] & store_cols) != '0);
  assign store_free = store_req_i.valid && store_room && !store_clash;
  assign store_hit_ok = store_hit && store_free;
  assign store_way_ok = store_free ? store_way_hit : '0;

  // A hit store refused a second time for a load on its columns goes ahead
  // of the loads on those columns until it is taken, so a loop reading them in
  // every cycle cannot hold it, and the store buffer behind it, without bound.
  // The first refusal only arms the flag, because a store usually finds a
  // free cycle next and the loads then lose nothing (fir64_dram).
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      store_clashed_q <= 1'b0;
      store_ahead_q <= 1'b0;
    end else begin
      store_clashed_q <= store_req_i.valid && store_hit && !store_free &&
          (store_clashed_q || store_clash);
      store_ahead_q <= store_req_i.valid && store_hit && !store_free &&
          (store_ahead_q || (store_clashed_q && store_clash));
    end
  end

  always_ff @(posedge clk_i) begin
    if (!store_ahead_q) begin
      store_ahead_cols_q <= store_cols;
    end
  end

  // EX2 LOOKUP
  logic   [NumMemSlots-1:0]                 lookup_valid_q;
  addr_t  [NumMemSlots-1:0]                 lookup_addr_q;
  line_t  [NumMemSlots-1:0]                 lookup_line;
  logic   [NumMemSlots-1:0][   NumWays-1:0] lookup_way_hit;
  logic   [NumMemSlots-1:0]                 lookup_hit;
  logic   [NumMemSlots-1:0]                 lookup_err;
  logic   [NumMemSlots-1:0]                 lookup_forward;
  block_t [NumMemSlots-1:0]                 lookup_forward_row;
  word_t  [    NumWays-1:0][NumColumns-1:0] ram_rdata;

  for (genvar s = 0; s < NumMemSlots; s++) begin : g_lookup
    set_t lookup_set;

    assign lookup_line[s] = lookup_addr_q[s][AddrWidth-1:LineOffsetWidth];
    assign lookup_set = set_t'(lookup_line[s]);

    for (genvar w = 0; w < NumWays; w++) begin : g_way
      assign lookup_way_hit[s][w] = valid_q[lookup_set][w] &&
          tag_q[lookup_set][w] == tag_t'((lookup_line[s]) >> SetWidth);
    end

    assign lookup_hit[s] = |lookup_way_hit[s];

    always_comb begin
      logic way;
      logic [XlenWidth-1:0] low;
      logic [XlenWidth-1:0] high;
      way  = lookup_way_hit[s][1];
      low  = ram_rdata[way][{lookup_addr_q[s][3], 1'b0}];
      high = ram_rdata[way][{lookup_addr_q[s][3], 1'b1}];
      if (lookup_forward[s]) begin
        {high, low} = lookup_addr_q[s][3] ? lookup_forward_row[s][127:64] :
            lookup_forward_row[s][63:0];
      end
      load_rsp_o[s] = '0;
      load_rsp_o[s].gnt = load_gnt[s];
      load_rsp_o[s].rvalid = lookup_valid_q[s];
      load_rsp_o[s].hit = lookup_hit[s] || lookup_forward[s];
      load_rsp_o[s].err = lookup_err[s];
      load_rsp_o[s].rdata = {high, low};
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lookup_valid_q <= '0;
    end else begin
      lookup_valid_q <= load_gnt;
    end
  end

  always_ff @(posedge clk_i) begin
    for (int s = 0; s < NumMemSlots; s++) begin
      if (load_gnt[s]) begin
        lookup_addr_q[s] <= load_req_i[s].addr;
      end
    end
  end

  // MSHRS
  logic   [NumAllocs-1:0][NumWays-1:0] set_valid;
  logic   [NumAllocs-1:0]              set_lru;
  logic                                store_merged;
  logic   [ NumMshrs-1:0]              wb_line_busy;
  line_t  [ NumMshrs-1:0]              mshr_lines;
  logic                                mshr_busy;
  logic                                fill_err;
  line_t                               fill_err_line;
  logic                                install_pick;
  logic                                install_way;
  logic                                install_done;
  line_t                               install_line;
  logic                                install_has_store;
  logic   [MshrWidth-1:0]              engine_read_idx;
  block_t                              engine_wdata;

  for (genvar s = 0; s < NumMemSlots; s++) begin : g_set_ways
    assign set_valid[s] = valid_q[set_t'(lookup_line[s])];
    assign set_lru[s]   = lru_q[set_t'(lookup_line[s])];
  end

  assign set_valid[NumMemSlots] = valid_q[store_set];
  assign set_lru[NumMemSlots] = lru_q[store_set];
  assign install_done = engine_q == EngineWrite && engine_last;

  mz_dcache_mshr #(
      .Cfg(Cfg)
  ) u_mshr (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .lookup_i           (lookup_valid_q & load_use_i),
      .lookup_hit_i       (lookup_hit),
      .lookup_addr_i      (lookup_addr_q),
      .lookup_err_o       (lookup_err),
      .lookup_forward_o   (lookup_forward),
      .lookup_row_o       (lookup_forward_row),
      .store_i            (store_req_i.valid),
      .store_hit_i        (store_hit),
      .store_line_i       (store_line),
      .store_row_i        (store_addr[RowWidth-1:0]),
      .store_data_i       (store_block),
      .store_mask_i       (store_block_mask),
      .store_gnt_o        (store_merged),
      .set_valid_i        (set_valid),
      .set_lru_i          (set_lru),
      .walk_busy_i        (walk_busy),
      .walk_all_i         (walk_all),
      .walk_first_i       (walk_first),
      .walk_last_i        (walk_last),
      .walk_clear_o       (walk_mshr_clear),
      .ready_o            (install_pick),
      .ready_idx_o        (install_idx),
      .ready_set_o        (install_set),
      .ready_way_o        (install_way),
      .install_start_i    (install_start),
      .install_done_i     (install_done),
      .install_idx_i      (engine_mshr_q),
      .install_line_o     (install_line),
      .install_has_store_o(install_has_store),
      .read_idx_i         (engine_read_idx),
      .read_row_i         (engine_row_now),
      .read_data_o        (engine_wdata),
      .lines_o            (mshr_lines),
      .line_busy_i        (wb_line_busy),
      .flush_i            (flush_i),
      .replay_i           (replay_i),
      .commit_i           (commit_i),
      .replay_wait_o      (replay_wait_o),
      .busy_o             (mshr_busy),
      .fill_err_o         (fill_err),
      .fill_err_line_o    (fill_err_line),
      .ar_o               (axi_req_o.ar),
      .ar_valid_o         (axi_req_o.ar_valid),
      .ar_ready_i         (axi_rsp_i.ar_ready),
      .r_i                (axi_rsp_i.r),
      .r_valid_i          (axi_rsp_i.r_valid)
  );

  // The tag hit selects the grant last. The array enables take the hit of
  // each way and the tag updates that of each entry, so the grant does not
  // wait behind their buffer tree.
  assign store_gnt_o = store_hit ? store_free : store_merged;

  // ENGINE START
  // A line whose beats are all in is installed before the walk may write
  // back a dirty line. Neither starts in the write cycle of a
  // read-modify-write, which holds its column.
  logic               wb_free;
  logic [WbWidth-1:0] wb_free_idx;
  logic               install_dirty;
  logic [NumWays-1:0] walk_hit;
  logic [NumWays-1:0] walk_dirty;
  logic               walk_evict;
  logic               walk_evict_way;
  logic               walk_start;

  assign install_dirty = valid_q[install_set][install_way] && dirty_q[install_set][install_way];
  assign install_start = engine_q == EngineIdle && !rmw_q && install_pick &&
      (!install_dirty || wb_free);

  for (genvar w = 0; w < NumWays; w++) begin : g_walk_hit
    assign walk_hit[w] = walk_run && valid_q[walk_set][w] && in_walk(
        {tag_q[walk_set][w], walk_set}, walk_all, walk_first, walk_last
    );
    assign walk_dirty[w] = walk_hit[w] && walk_op[0] && dirty_q[walk_set][w];
  end

  assign walk_evict = |walk_dirty;
  assign walk_evict_way = !walk_dirty[0];
  assign walk_start = engine_q == EngineIdle && !rmw_q && !install_pick && walk_evict && wb_free;
  assign engine_start = install_start || walk_start;
  assign walk_advance = walk_run && !walk_evict;

  // ENGINE
  logic  [ NumWays-1:0] engine_read_now;
  logic  [ NumWays-1:0] engine_write_now;
  logic                 engine_way_now;
  logic                 wb_alloc;
  line_t                wb_alloc_line;
  logic                 capture_q;
  logic  [ WbWidth-1:0] capture_wb_q;
  logic  [RowWidth-1:0] capture_row_q;
  logic                 capture_way_q;

  assign wb_alloc = (install_start && install_dirty) || walk_start;
  assign wb_alloc_line = install_start ? {tag_q[install_set][install_way], install_set} :
      {tag_q[walk_set][walk_evict_way], walk_set};
  assign engine_last = engine_row_q == RowWidth'(RowsPerLine - 1);

  logic engine_reading;

  assign engine_reading = |engine_read_now;
  assign engine_row_now = engine_q == EngineIdle ? '0 : engine_row_q;

  // The start cycle already moves row 0
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      engine_q <= EngineIdle;
      engine_row_q <= '0;
      engine_way_q <= 1'b0;
      engine_set_q <= '0;
      engine_mshr_q <= '0;
      engine_fill_q <= 1'b0;
      engine_wb_q <= '0;
      capture_q <= 1'b0;
      capture_wb_q <= '0;
      capture_row_q <= '0;
      capture_way_q <= 1'b0;
    end else begin
      capture_q <= engine_reading;
      capture_wb_q <= engine_q == EngineIdle ? wb_free_idx : engine_wb_q;
      capture_row_q <= engine_row_now;
      capture_way_q <= engine_way_now;
      unique case (engine_q)
        EngineIdle: begin
          engine_row_q <= RowWidth'(1);
          if (install_start) begin
            engine_q <= install_dirty ? EngineRead : EngineWrite;
            engine_way_q <= install_way;
            engine_set_q <= install_set;
            engine_mshr_q <= install_idx;
            engine_fill_q <= 1'b1;
            engine_wb_q <= wb_free_idx;
          end else if (walk_start) begin
            engine_q <= EngineRead;
            engine_way_q <= walk_evict_way;
            engine_set_q <= walk_set;
            engine_fill_q <= 1'b0;
            engine_wb_q <= wb_free_idx;
          end
        end
        EngineRead: begin
          engine_row_q <= engine_row_q + 1'b1;
          if (engine_last) begin
            engine_q <= engine_fill_q ? EngineWrite : EngineIdle;
            engine_row_q <= '0;
          end
        end
        EngineWrite: begin
          engine_row_q <= engine_row_q + 1'b1;
          if (engine_last) begin
            engine_q <= EngineIdle;
          end
        end
        default: engine_q <= EngineIdle;
      endcase
    end
  end

  // DATA ARRAY
  logic      [NumWays-1:0][NumColumns-1:0] ram_req;
  logic      [NumWays-1:0][NumColumns-1:0] ram_we;
  ram_addr_t [NumWays-1:0][NumColumns-1:0] ram_addr;
  word_t     [NumWays-1:0][NumColumns-1:0] ram_wdata;
  logic                                    store_rmw;
  block_t                                  rmw_merged;
  ram_addr_t                               engine_addr;

  assign store_rmw = store_hit_ok && !store_full;

  always_comb begin
    for (int b = 0; b < BlockBytes; b++) begin
      rmw_merged[b*8+:8] = rmw_mask_q[b] ? rmw_data_q[b*8+:8] :
          ram_rdata[rmw_way_q][b/ColumnBytes][(b%ColumnBytes)*8+:8];
    end
  end

  // The engine's first cycle comes straight from the start decision
  assign engine_way_now = engine_q == EngineIdle ? (install_start ? install_way : walk_evict_way) :
      engine_way_q;
  assign engine_addr = engine_q == EngineIdle ?
      {(install_start ? install_set : walk_set), RowWidth'(0)} : {engine_set_q, engine_row_q};
  assign engine_read_idx = engine_q == EngineIdle ? install_idx : engine_mshr_q;

  always_comb begin
    for (int w = 0; w < NumWays; w++) begin
      engine_read_now[w] = engine_way_now == w[0] &&
          ((engine_q == EngineIdle && (walk_start || (install_start && install_dirty))) ||
           engine_q == EngineRead);
      engine_write_now[w] = engine_way_now == w[0] &&
          ((engine_q == EngineIdle && install_start && !install_dirty) || engine_q == EngineWrite);
    end
  end

  always_comb begin
    for (int w = 0; w < NumWays; w++) begin
      for (int c = 0; c < NumColumns; c++) begin
        ram_req[w][c] = 1'b0;
        ram_we[w][c] = 1'b0;
        // The store is placed last, since its grant keeps the loads off its
        // columns, so only its enables wait for the tag hit.
        ram_addr[w][c] = store_addr;
        ram_wdata[w][c] = store_block[c*XlenWidth+:XlenWidth];
        if (engine_read_now[w] || engine_write_now[w]) begin
          ram_req[w][c] = 1'b1;
          ram_we[w][c] = engine_write_now[w];
          ram_addr[w][c] = engine_addr;
          ram_wdata[w][c] = engine_wdata[c*XlenWidth+:XlenWidth];
        end else if (rmw_q && rmw_way_q == w[0] && rmw_cols_q[c]) begin
          ram_req[w][c] = 1'b1;
          ram_we[w][c] = 1'b1;
          ram_addr[w][c] = rmw_addr_q;
          ram_wdata[w][c] = rmw_merged[c*XlenWidth+:XlenWidth];
        end else if (load_gnt[0] && load_cols[0][c]) begin
          ram_req[w][c]  = 1'b1;
          ram_addr[w][c] = load_addr[0];
        end else if (load_gnt[1] && load_cols[1][c]) begin
          ram_req[w][c]  = 1'b1;
          ram_addr[w][c] = load_addr[1];
        end else if (store_way_ok[w] && store_cols[c]) begin
          ram_req[w][c] = 1'b1;
          ram_we[w][c]  = store_full;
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
      rmw_q <= store_rmw;
    end
  end

  // Loaded in every cycle but the write cycle, to keep the tag hit off their
  // enables. Only a granted store is ever written back from them.
  always_ff @(posedge clk_i) begin
    if (!rmw_q) begin
      rmw_way_q  <= store_way;
      rmw_addr_q <= store_addr;
      rmw_cols_q <= store_cols;
      rmw_data_q <= store_block;
      rmw_mask_q <= store_block_mask;
    end
  end

  // WRITE-BACK BUFFER
  logic   wb_empty;
  logic   wb_err;
  line_t  wb_err_line;
  block_t capture_data;

  always_comb begin
    for (int c = 0; c < NumColumns; c++) begin
      capture_data[c*XlenWidth+:XlenWidth] = ram_rdata[capture_way_q][c];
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
      .capture_i     (capture_q),
      .capture_idx_i (capture_wb_q),
      .capture_row_i (capture_row_q),
      .capture_data_i(capture_data),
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
  end

  // TAG UPDATE
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
      dirty_q <= '0;
      lru_q   <= '0;
    end else begin
      for (int s = 0; s < NumMemSlots; s++) begin
        if (lookup_valid_q[s] && lookup_hit[s]) begin
          lru_q[set_t'(lookup_line[s])] <= !lookup_way_hit[s][1];
        end
      end

      // Store hit of each entry
      for (int set = 0; set < NumSets; set++) begin
        for (int w = 0; w < NumWays; w++) begin
          if (store_free && store_set_select[set] && store_entry_hit[set][w]) begin
            dirty_q[set][w] <= 1'b1;
            lru_q[set] <= !w[0];
          end
        end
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

      if (install_start) begin
        valid_q[install_set][install_way] <= 1'b0;
        dirty_q[install_set][install_way] <= 1'b0;
      end
      if (install_done) begin
        valid_q[engine_set_q][engine_way_q] <= 1'b1;
        dirty_q[engine_set_q][engine_way_q] <= install_has_store;
        lru_q[engine_set_q] <= !engine_way_q;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (install_done) begin
      tag_q[engine_set_q][engine_way_q] <= tag_t'(install_line >> SetWidth);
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
    idle_o = clean_done && wb_empty && !mshr_busy && !axi_req_o.ar_valid &&
        engine_q == EngineIdle && !rmw_q;
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  load_and_store_never_share_column :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      store_gnt_o && store_hit |-> !(load_gnt[0] && (load_cols[0] & store_cols) != '0));

  // A hit store refused for a load on its columns is taken by the second
  // later cycle with room, as long as it is offered and still hits. The wait
  // is tracked in flops because Verilator matches a [*0:$] repetition even
  // where its operand is false, which fired the check on stores taken in time.
  logic check_refused_q;  // refused for a load on its columns
  logic check_passed_q;  // then passed over in a cycle with room
  logic check_waiting;

  assign check_waiting = store_req_i.valid && store_hit && !store_gnt_o;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      check_refused_q <= 1'b0;
      check_passed_q <= 1'b0;
    end else begin
      check_refused_q <= check_waiting &&
          (store_clash || (check_refused_q && $stable(store_req_i)));
      check_passed_q <= check_waiting && check_refused_q && $stable(store_req_i) &&
          (check_passed_q || store_room);
    end
  end

  hit_store_taken_when_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      check_passed_q && $stable(store_req_i) && store_req_i.valid && store_hit &&
      store_room |-> store_gnt_o);

  hit_in_one_way :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(lookup_valid_q[0] && (&lookup_way_hit[0])) && !(lookup_valid_q[1] && (&lookup_way_hit[1])));

  install_without_load :
  assert property (@(posedge clk_i) disable iff (!rst_ni) engine_busy |-> load_gnt == '0);
`endif

endmodule
