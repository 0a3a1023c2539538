// D-cache miss status registers and their line buffers.
module mz_dcache_mshr
  import mz_pkg::*;
#(
    parameter mz_cfg_t Cfg = MzDefaultCfg,
    localparam int unsigned NumWays = Cfg.dcache_ways,
    localparam int unsigned LineBytes = Cfg.line_bytes,
    localparam int unsigned LineOffsetWidth = $clog2(LineBytes),
    localparam int unsigned LineWidth = AddrWidth - LineOffsetWidth,
    localparam int unsigned RowsPerLine = LineBytes / BlockBytes,
    localparam int unsigned RowWidth = $clog2(RowsPerLine),
    localparam int unsigned NumMshrs = Cfg.dcache_mshrs,
    localparam int unsigned MshrWidth = $clog2(NumMshrs),
    localparam int unsigned NumAllocs = NumMemSlots + 1,  // two loads and the store port
    localparam int unsigned SetWidth = $clog2(Cfg.dcache_bytes / (NumWays * LineBytes))
) (
    input  logic                                           clk_i,
    // Assertions also read the reset in their disable condition
    /* verilator lint_off SYNCASYNCNET */
    input  logic                                           rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    // EX2 lookups whose data is used
    input  logic          [NumMemSlots-1:0]                lookup_i,
    input  logic          [NumMemSlots-1:0]                lookup_hit_i,
    input  addr_t         [NumMemSlots-1:0]                lookup_addr_i,
    output logic          [NumMemSlots-1:0]                lookup_err_o,
    output logic          [NumMemSlots-1:0]                lookup_forward_o,
    output block_t        [NumMemSlots-1:0]                lookup_row_o,
    // Store drains, offered an MSHR before their tag result is known
    input  logic                                           store_i,
    input  logic                                           store_hit_i,
    input  logic          [  LineWidth-1:0]                store_line_i,
    input  logic          [   RowWidth-1:0]                store_row_i,
    input  block_t                                         store_data_i,
    input  logic          [ BlockBytes-1:0]                store_mask_i,
    output logic                                           store_gnt_o,
    // Ways of the set of each requester
    input  logic          [  NumAllocs-1:0][  NumWays-1:0] set_valid_i,
    input  logic          [  NumAllocs-1:0]                set_lru_i,
    // Walk
    input  logic                                           walk_busy_i,
    input  logic                                           walk_all_i,
    input  logic          [  LineWidth-1:0]                walk_first_i,
    input  logic          [  LineWidth-1:0]                walk_last_i,
    output logic                                           walk_clear_o,
    // Install
    output logic                                           ready_o,
    output logic          [  MshrWidth-1:0]                ready_idx_o,
    output logic          [   SetWidth-1:0]                ready_set_o,
    output logic                                           ready_way_o,
    input  logic                                           install_start_i,
    input  logic                                           install_done_i,
    input  logic          [  MshrWidth-1:0]                install_idx_i,
    output logic          [  LineWidth-1:0]                install_line_o,
    output logic                                           install_has_store_o,
    input  logic          [  MshrWidth-1:0]                read_idx_i,
    input  logic          [   RowWidth-1:0]                read_row_i,
    output block_t                                         read_data_o,
    // Lines whose write-back has no response yet
    output logic          [   NumMshrs-1:0][LineWidth-1:0] lines_o,
    input  logic          [   NumMshrs-1:0]                line_busy_i,
    // Pipeline
    input  logic                                           flush_i,
    input  logic                                           replay_i,
    input  logic                                           commit_i,
    output logic                                           replay_wait_o,
    output logic                                           busy_o,
    output logic                                           fill_err_o,
    output logic          [  LineWidth-1:0]                fill_err_line_o,
    // AXI read channels
    output mz_axi128_ax_t                                  ar_o,
    output logic                                           ar_valid_o,
    input  logic                                           ar_ready_i,
    input  mz_axi128_r_t                                   r_i,
    input  logic                                           r_valid_i
);

  localparam logic [AxiMstIdWidth-1:0] FillIdBase = 4'd8;

  typedef logic [LineWidth-1:0] line_t;
  typedef logic [SetWidth-1:0] set_t;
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

  function automatic logic active(input mshr_state_e state);
    return state inside {MshrIssue, MshrFill, MshrReady, MshrInstall};
  endfunction

  function automatic logic in_walk(input line_t line, input logic all, input line_t first,
                                   input line_t last);
    return all || (line >= first && line <= last);
  endfunction

  mshr_t       [NumMshrs-1:0]                  mshr_q;
  block_t      [NumMshrs-1:0][RowsPerLine-1:0] data_q;
  block_mask_t [NumMshrs-1:0][RowsPerLine-1:0] mask_q;  // store bytes

  // ARRIVED ROWS
  logic        [NumMshrs-1:0][RowsPerLine-1:0] arrived;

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

  // LOOKUPS
  // A line still in its MSHR answers from the line buffer once the beat of
  // the load is in, so a squashed load runs again without waiting for the
  // rest of the fill.
  line_t [NumMemSlots-1:0] lookup_line;
  logic  [NumMemSlots-1:0] lookup_miss;

  for (genvar s = 0; s < NumMemSlots; s++) begin : g_lookup
    logic [RowWidth-1:0] row;

    assign lookup_line[s] = lookup_addr_i[s][AddrWidth-1:LineOffsetWidth];
    assign row = lookup_addr_i[s][LineOffsetWidth-1:$clog2(BlockBytes)];

    always_comb begin
      lookup_err_o[s] = 1'b0;
      lookup_forward_o[s] = 1'b0;
      lookup_row_o[s] = '0;
      for (int m = 0; m < NumMshrs; m++) begin
        if (mshr_q[m].line == lookup_line[s]) begin
          if (mshr_q[m].state == MshrError) begin
            lookup_err_o[s] = 1'b1;
          end
          if (arrived[m][row]) begin
            lookup_forward_o[s] = 1'b1;
            lookup_row_o[s] = data_q[m][row];
          end
        end
      end
    end

    assign lookup_miss[s] = lookup_i[s] && !lookup_hit_i[s] && !lookup_forward_o[s] &&
        !lookup_err_o[s];
  end

  // ALLOCATION
  localparam int unsigned StorePort = NumMemSlots;

  logic  [NumAllocs-1:0]                want;
  line_t [NumAllocs-1:0]                want_line;
  logic  [NumAllocs-1:0]                got;
  logic  [NumAllocs-1:0]                is_new;
  logic  [NumAllocs-1:0][MshrWidth-1:0] got_idx;
  logic  [NumAllocs-1:0]                new_way;
  logic                                 settled;  // no squashed bundle is left
  logic  [ NumMshrs-1:0]                installing;
  line_t                                store_line;
  set_t                                 store_set;
  logic                                 store_line_error;

  assign store_line = store_line_i;
  assign store_set  = set_t'(store_line_i);

  always_comb begin
    store_line_error = 1'b0;
    for (int m = 0; m < NumMshrs; m++) begin
      if (mshr_q[m].state == MshrError && mshr_q[m].line == store_line) begin
        store_line_error = 1'b1;
      end
    end
  end

  // A store to a line kept for a failed load waits until the load is settled
  assign settled = (flush_i && !replay_i) || commit_i;
  assign want[0] = lookup_miss[0];
  assign want[1] = lookup_miss[1];
  assign want[StorePort] = store_i && !store_line_error;
  assign want_line[0] = lookup_line[0];
  assign want_line[1] = lookup_line[1];
  assign want_line[StorePort] = store_line;

  for (genvar m = 0; m < NumMshrs; m++) begin : g_installing
    assign installing[m] = mshr_q[m].state == MshrInstall ||
        (install_start_i && ready_idx_o == MshrWidth'(m));
  end

  // STORE PORT
  // The store is decided on the registered MSHRs alone, because the EX2 tag
  // compare reaches the load allocation too late for store_gnt_o. A store that
  // needs a new MSHR is refused while the EX2 lookups may allocate in its set
  // or take every free MSHR, and then goes ahead of the loads until taken.
  logic                 store_joined;  // an active MSHR holds the line
  logic                 store_join_ok;
  logic [MshrWidth-1:0] store_join_idx;
  logic                 store_new_ok;
  logic [MshrWidth-1:0] store_new_idx;  // highest free MSHR, the loads take the lowest
  logic                 store_way;
  logic [  MshrWidth:0] free_count;
  logic                 store_guard;
  logic                 store_got;
  logic                 store_first_q;
  logic                 store_reserve;

  always_comb begin
    logic [NumWays-1:0] claimed;
    store_joined = 1'b0;
    store_join_ok = 1'b0;
    store_join_idx = '0;
    store_new_idx = '0;
    free_count = '0;
    claimed = '0;
    for (int m = 0; m < NumMshrs; m++) begin
      if (active(mshr_q[m].state) && mshr_q[m].line == store_line) begin
        store_joined   = 1'b1;
        store_join_ok  = !installing[m];
        store_join_idx = MshrWidth'(m);
      end
      if (active(mshr_q[m].state) && set_t'(mshr_q[m].line) == store_set) begin
        claimed[mshr_q[m].way] = 1'b1;
      end
      if (mshr_q[m].state == MshrFree) begin
        free_count = free_count + 1'b1;
        store_new_idx = MshrWidth'(m);
      end
    end

    if (!set_valid_i[StorePort][0] && !claimed[0]) store_way = 1'b0;
    else if (!set_valid_i[StorePort][1] && !claimed[1]) store_way = 1'b1;
    else if (!claimed[set_lru_i[StorePort]]) store_way = set_lru_i[StorePort];
    else store_way = !set_lru_i[StorePort];

    store_new_ok = !store_joined && free_count != '0 && !(&claimed) &&
        !(walk_busy_i && in_walk(store_line, walk_all_i, walk_first_i, walk_last_i));
  end

  always_comb begin
    store_guard = free_count <= (MshrWidth + 1)'(lookup_i[0]) + (MshrWidth + 1)'(lookup_i[1]);
    for (int s = 0; s < NumMemSlots; s++) begin
      if (lookup_i[s] && set_t'(lookup_line[s]) == store_set) begin
        store_guard = 1'b1;
      end
    end
  end

  assign store_got = want[StorePort] &&
      (store_joined ? store_join_ok : store_new_ok && (store_first_q || !store_guard));

  // The tag hit of the store is too late for the loads, so a store ahead of
  // them holds its MSHR and its set whether it hits or not.
  assign store_reserve = store_first_q && store_got && !store_joined;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      store_first_q <= 1'b0;
    end else begin
      store_first_q <= want[StorePort] && !store_hit_i && !store_got &&
          (store_first_q || store_new_ok);
    end
  end

  // LOADS
  always_comb begin
    logic [NumMshrs-1:0] taken;
    logic [NumMshrs-1:0] claim_valid;
    set_t [NumMshrs-1:0] claim_set;
    logic [NumMshrs-1:0] claim_way;

    got = '0;
    is_new = '0;
    got_idx = '0;
    new_way = '0;
    got[StorePort] = store_got;
    is_new[StorePort] = !store_joined;
    got_idx[StorePort] = store_joined ? store_join_idx : store_new_idx;
    new_way[StorePort] = store_way;
    for (int m = 0; m < NumMshrs; m++) begin
      taken[m] = mshr_q[m].state != MshrFree || (store_reserve && store_new_idx == MshrWidth'(m));
      claim_valid[m] = active(mshr_q[m].state);
      claim_set[m] = set_t'(mshr_q[m].line);
      claim_way[m] = mshr_q[m].way;
    end

    for (int r = 0; r < NumMemSlots; r++) begin
      logic joined;
      logic [NumWays-1:0] claimed;
      set_t set;
      joined = 1'b0;
      set = set_t'(want_line[r]);

      // Join
      for (int m = 0; m < NumMshrs; m++) begin
        if (want[r] && active(mshr_q[m].state) && mshr_q[m].line == want_line[r]) begin
          joined = 1'b1;
          got[r] = 1'b1;
          got_idx[r] = MshrWidth'(m);
        end
      end
      if (want[r] && store_reserve && store_line == want_line[r]) begin
        joined = 1'b1;
        got[r] = 1'b1;
        got_idx[r] = store_new_idx;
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
      if (store_reserve && store_set == set) begin
        claimed = '1;
      end
      if (want[r] && !joined && !(walk_busy_i && in_walk(
              want_line[r], walk_all_i, walk_first_i, walk_last_i
          )) && !(&claimed) && !(&taken)) begin
        got[r] = 1'b1;
        is_new[r] = 1'b1;
        if (!set_valid_i[r][0] && !claimed[0]) new_way[r] = 1'b0;
        else if (!set_valid_i[r][1] && !claimed[1]) new_way[r] = 1'b1;
        else if (!claimed[set_lru_i[r]]) new_way[r] = set_lru_i[r];
        else new_way[r] = !set_lru_i[r];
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

  // The store port is offered an MSHR whether or not its line hits, and the
  // hit only gates the update
  logic [NumAllocs-1:0] granted;

  assign store_gnt_o = got[StorePort];
  assign granted = {got[StorePort] && !store_hit_i, got[NumMemSlots-1:0]};

  // AR CHANNEL
  logic                 ar_valid_q;
  logic [MshrWidth-1:0] ar_mshr_q;
  logic                 ar_fire;
  logic                 ar_pick;
  logic [MshrWidth-1:0] ar_pick_idx;

  for (genvar m = 0; m < NumMshrs; m++) begin : g_lines
    assign lines_o[m] = mshr_q[m].line;
  end

  assign ar_fire = ar_valid_q && ar_ready_i;

  always_comb begin
    ar_pick = 1'b0;
    ar_pick_idx = '0;
    for (int m = NumMshrs - 1; m >= 0; m--) begin
      if (mshr_q[m].state == MshrIssue && !line_busy_i[m] &&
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

  always_comb begin
    ar_o = '0;
    ar_o.id = FillIdBase + AxiMstIdWidth'(ar_mshr_q);
    ar_o.addr = {mshr_q[ar_mshr_q].line, mshr_q[ar_mshr_q].first_row, 4'd0};
    ar_o.len = 8'(RowsPerLine - 1);
    ar_o.size = 3'($clog2(BlockBytes));
    ar_o.burst = AxiBurstWrap;
    ar_o.cache = 4'b0011;
  end

  assign ar_valid_o = ar_valid_q;

  // R CHANNEL
  logic                 r_fire;
  logic                 r_ours;
  logic [MshrWidth-1:0] r_mshr;
  logic [ RowWidth-1:0] r_row;
  logic                 r_done;
  logic                 r_failed;

  assign r_ours = r_i.id >= FillIdBase && r_i.id < FillIdBase + AxiMstIdWidth'(NumMshrs);
  assign r_fire = r_valid_i && r_ours;
  assign r_mshr = MshrWidth'(r_i.id - FillIdBase);
  assign r_row = mshr_q[r_mshr].first_row + mshr_q[r_mshr].beats[RowWidth-1:0];
  assign r_done = r_fire && r_i.last;
  assign r_failed = mshr_q[r_mshr].err || r_i.resp != AxiRespOkay;

  assign fill_err_o = r_done && r_failed && mshr_q[r_mshr].has_store;
  assign fill_err_line_o = mshr_q[r_mshr].line;

  // INSTALL
  // Round robin from the last install
  logic [NumMshrs-1:0] ready_mask;
  logic [NumMshrs-1:0] after_last_q;  // above the last MSHR installed
  logic [NumMshrs-1:0] ready_after;

  for (genvar m = 0; m < NumMshrs; m++) begin : g_ready
    assign ready_mask[m] = mshr_q[m].state == MshrReady;
  end

  assign ready_after = ready_mask & after_last_q;

  always_comb begin
    ready_o = |ready_mask;
    ready_idx_o = '0;
    for (int m = NumMshrs - 1; m >= 0; m--) begin
      if (ready_mask[m]) begin
        ready_idx_o = MshrWidth'(m);
      end
    end
    for (int m = NumMshrs - 1; m >= 0; m--) begin
      if (ready_after[m]) begin
        ready_idx_o = MshrWidth'(m);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      after_last_q <= '0;
    end else if (install_start_i) begin
      for (int m = 0; m < NumMshrs; m++) begin
        after_last_q[m] <= MshrWidth'(m) > ready_idx_o;
      end
    end
  end

  assign ready_set_o = set_t'(mshr_q[ready_idx_o].line);
  assign ready_way_o = mshr_q[ready_idx_o].way;
  assign install_line_o = mshr_q[install_idx_i].line;
  assign install_has_store_o = mshr_q[install_idx_i].has_store;
  assign read_data_o = data_q[read_idx_i][read_row_i];

  // A walk starts once no MSHR is filling a line of its range. The answer is
  // registered to keep the range compares off the port, and it is taken only
  // from a cycle in which the walk was busy. No MSHR of the range is
  // allocated from then on, so a clear answer cannot go stale.
  logic walk_clear;
  logic walk_clear_q;

  always_comb begin
    walk_clear = 1'b1;
    busy_o = 1'b0;
    for (int m = 0; m < NumMshrs; m++) begin
      if (active(mshr_q[m].state)) begin
        busy_o = 1'b1;
        if (in_walk(mshr_q[m].line, walk_all_i, walk_first_i, walk_last_i)) begin
          walk_clear = 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      walk_clear_q <= 1'b0;
    end else begin
      walk_clear_q <= walk_busy_i && walk_clear;
    end
  end

  assign walk_clear_o = walk_clear_q;

  // MSHR UPDATE
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int m = 0; m < NumMshrs; m++) begin
        mshr_q[m] <= '0;
        mshr_q[m].state <= MshrFree;
      end
    end else begin
      // Once a bundle commits or is abandoned, no squashed load waits for a
      // fill, and a failed one is no longer kept.
      if (settled) begin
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
        if (r_i.last) begin
          if (!r_failed) begin
            mshr_q[r_mshr].state <= MshrReady;
          end else if (mshr_q[r_mshr].owed && !settled) begin
            mshr_q[r_mshr].state <= MshrError;
          end else begin
            mshr_q[r_mshr].state <= MshrFree;
          end
        end
      end

      if (install_start_i) begin
        mshr_q[ready_idx_o].state <= MshrInstall;
      end
      if (install_done_i) begin
        mshr_q[install_idx_i].state <= MshrFree;
      end

      // A load may join the new MSHR of a store ahead of it, so every new
      // MSHR is set up before the loads mark theirs.
      for (int r = 0; r < NumAllocs; r++) begin
        if (granted[r] && is_new[r]) begin
          mshr_q[got_idx[r]].state <= MshrIssue;
          mshr_q[got_idx[r]].line <= want_line[r];
          mshr_q[got_idx[r]].way <= new_way[r];
          mshr_q[got_idx[r]].first_row <= r < NumMemSlots ?
              lookup_addr_i[r][LineOffsetWidth-1:$clog2(
              BlockBytes
          )] : store_row_i;
          mshr_q[got_idx[r]].beats <= '0;
          mshr_q[got_idx[r]].err <= 1'b0;
          mshr_q[got_idx[r]].has_store <= 1'b0;
          mshr_q[got_idx[r]].owed <= 1'b0;
        end
      end
      for (int r = 0; r < NumMemSlots; r++) begin
        if (granted[r] && !settled) begin
          mshr_q[got_idx[r]].owed <= 1'b1;
        end
      end
      if (granted[StorePort]) begin
        mshr_q[got_idx[StorePort]].has_store <= 1'b1;
      end
    end
  end

  // LINE BUFFERS
  // Fill beats go under the store mask, then the store bytes
  always_ff @(posedge clk_i) begin
    for (int m = 0; m < NumMshrs; m++) begin
      for (int row = 0; row < RowsPerLine; row++) begin
        block_t      data;
        block_mask_t mask;
        data = data_q[m][row];
        mask = mask_q[m][row];
        for (int r = 0; r < NumAllocs; r++) begin
          if (granted[r] && is_new[r] && got_idx[r] == MshrWidth'(m)) begin
            mask = '0;
          end
        end
        if (r_fire && r_mshr == MshrWidth'(m) && r_row == RowWidth'(row)) begin
          for (int b = 0; b < BlockBytes; b++) begin
            if (!mask[b]) begin
              data[b*8+:8] = r_i.data[b*8+:8];
            end
          end
        end
        if (granted[StorePort] && got_idx[StorePort] == MshrWidth'(m) &&
            store_row_i == RowWidth'(row)) begin
          for (int b = 0; b < BlockBytes; b++) begin
            if (store_mask_i[b]) begin
              data[b*8+:8] = store_data_i[b*8+:8];
            end
          end
          mask |= store_mask_i;
        end
        data_q[m][row] <= data;
        mask_q[m][row] <= mask;
      end
    end
  end

  // REPLAY WAIT
  // Issue waits until every MSHR a squashed load waits on has the load's
  // beat, or has failed. A load that got no MSHR waits until one is freed or
  // the walk that held it ends.
  logic [NumMshrs-1:0][RowsPerLine-1:0] need_q;
  logic                                 starved_q;
  logic                                 walk_busy_q;
  logic                                 any_freed;
  logic                                 starve;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      need_q <= '0;
    end else begin
      for (int m = 0; m < NumMshrs; m++) begin
        logic [RowsPerLine-1:0] need;
        need = settled ? '0 : need_q[m];
        for (int r = 0; r < NumAllocs; r++) begin
          if (granted[r] && is_new[r] && got_idx[r] == MshrWidth'(m)) begin
            need = '0;
          end
        end
        for (int r = 0; r < NumMemSlots; r++) begin
          if (granted[r] && got_idx[r] == MshrWidth'(m) && !settled) begin
            need[lookup_addr_i[r][LineOffsetWidth-1:$clog2(BlockBytes)]] = 1'b1;
          end
        end
        need_q[m] <= need;
      end
    end
  end

  assign any_freed = install_done_i || (r_done && r_failed) || (walk_busy_q && !walk_busy_i);
  assign starve = (lookup_miss[0] && !got[0]) || (lookup_miss[1] && !got[1]);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      starved_q   <= 1'b0;
      walk_busy_q <= 1'b0;
    end else begin
      walk_busy_q <= walk_busy_i;
      if (settled || any_freed) begin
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

  // ASSERTIONS
`ifndef SYNTHESIS
  for (genvar m = 0; m < NumMshrs; m++) begin : g_checks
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

  // A load and the store never take new MSHRs of one set in one cycle
  for (genvar s = 0; s < NumMemSlots; s++) begin : g_store_checks
    store_new_apart :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        granted[StorePort] && is_new[StorePort] && granted[s] && is_new[s] |->
        got_idx[s] != got_idx[StorePort] && set_t'(want_line[s]) != store_set);
  end

  // A store miss refused beside the EX2 lookups while it could take a new
  // MSHR is taken in the next cycle in which it can, as long as it is offered
  store_taken_when_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      want[StorePort] && !store_hit_i && store_new_ok && !store_got ##1
      (want[StorePort] && !store_hit_i && !store_got && store_line == $past(store_line)) [*0:$] ##1
      want[StorePort] && !store_hit_i && store_new_ok && store_line == $past(store_line) |->
      store_got);

  ar_held_until_ready :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ar_valid_o && !ar_ready_i |=> ar_valid_o && $stable(
      ar_o
  ));

  r_id_is_ours :
  assert property (@(posedge clk_i) disable iff (!rst_ni) r_valid_i |-> r_ours);

  install_of_ready_line :
  assert property (@(posedge clk_i) disable iff (!rst_ni) install_start_i |-> ready_o);

  offered_line_ready :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ready_o |-> mshr_q[ready_idx_o].state == MshrReady);
`endif

endmodule
