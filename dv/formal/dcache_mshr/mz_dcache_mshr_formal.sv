// Checks line ownership, fill beat delivery, the install wait and store progress of mz_dcache_mshr.
module mz_dcache_mshr_formal
  import mz_pkg::*;
#(
    parameter int unsigned CacheBytes = 16384,
    parameter int unsigned LineBits = 4,  // a set bit and the low tag bits, the rest are zero
    parameter int unsigned ByteBits = 8,  // data bits driven per byte, the rest are zero
    parameter int unsigned FreeBound = 48,
    parameter bit StoresOnly = 1'b0,  // store misses only, no errors, walks or stalls
    parameter bit FixedWatch = 1'b0,  // watch byte 5 of row 2 of one line only
    parameter bit LoadsEveryCycle = 1'b0,  // both slots miss whenever the engine lets loads in
    parameter bit HeldStores = 1'b1,  // a refused store is mostly offered again
    parameter int unsigned StimulusWidth = 384
) (
    input  logic                     clk_i,
    input  logic                     rst_ni,
    input  logic [StimulusWidth-1:0] stimulus_i,
    output logic                     checked_o
);

  function automatic mz_cfg_t sized_cfg();
    mz_cfg_t cfg;
    cfg = MzDefaultCfg;
    cfg.dcache_bytes = CacheBytes;
    return cfg;
  endfunction

  localparam mz_cfg_t Cfg = sized_cfg();
  localparam int unsigned NumWays = Cfg.dcache_ways;
  localparam int unsigned LineBytes = Cfg.line_bytes;
  localparam int unsigned LineOffsetWidth = $clog2(LineBytes);
  localparam int unsigned LineWidth = AddrWidth - LineOffsetWidth;
  localparam int unsigned RowsPerLine = LineBytes / BlockBytes;
  localparam int unsigned RowWidth = $clog2(RowsPerLine);
  localparam int unsigned NumMshrs = Cfg.dcache_mshrs;
  localparam int unsigned MshrWidth = $clog2(NumMshrs);
  localparam int unsigned NumAllocs = NumMemSlots + 1;
  localparam int unsigned SetWidth = $clog2(Cfg.dcache_bytes / (NumWays * LineBytes));
  localparam int unsigned ByteWidth = $clog2(BlockBytes);
  localparam int unsigned CleanCycles = RowsPerLine;
  localparam int unsigned DirtyCycles = 2 * RowsPerLine;
  localparam int unsigned WaitWidth = $clog2(FreeBound + 2);
  localparam logic [AxiMstIdWidth-1:0] FillIdBase = 4'd8;

  typedef logic [LineWidth-1:0] line_t;
  typedef logic [RowWidth-1:0] row_t;
  typedef logic [MshrWidth-1:0] mshr_idx_t;
  typedef logic [BlockBytes-1:0] block_mask_t;
  typedef logic [WaitWidth-1:0] wait_t;

  // STIMULUS FIELDS
  localparam int unsigned LoadBit = 0;  // per slot: valid, hit, line, row
  localparam int unsigned LoadBits = 2 + LineBits + RowWidth;
  localparam int unsigned StoreBit = LoadBit + NumMemSlots * LoadBits;
  localparam int unsigned StoreMaskBit = StoreBit + 1 + LineBits + RowWidth;
  localparam int unsigned StoreDataBit = StoreMaskBit + BlockBytes;
  localparam int unsigned SetBit = StoreDataBit + BlockBytes * ByteBits;
  localparam int unsigned WalkBit = SetBit + NumAllocs * (NumWays + 1);
  localparam int unsigned MiscBit = WalkBit + 2 + 2 * LineBits;
  localparam int unsigned RBit = MiscBit + 16;
  localparam int unsigned RDataBit = RBit + 4 + MshrWidth;
  localparam int unsigned WatchBit = RDataBit + BlockBytes * ByteBits;
  localparam int unsigned UsedBits = WatchBit + 1 + LineBits + RowWidth + ByteWidth;

  if (UsedBits > StimulusWidth) begin : g_width_check
    $error("mz_dcache_mshr_formal: StimulusWidth is too small");
  end

  function automatic block_t block_of(input logic [BlockBytes*ByteBits-1:0] bits);
    block_t block;
    block = '0;
    for (int b = 0; b < BlockBytes; b++) begin
      block[b*8+:ByteBits] = bits[b*ByteBits+:ByteBits];
    end
    return block;
  endfunction

  // Lines of two sets, so that misses meet on a set
  function automatic line_t line_of(input logic [LineBits-1:0] bits);
    line_t line;
    line = '0;
    line[0] = bits[0];
    line[SetWidth+:LineBits-1] = bits[LineBits-1:1];
    return line;
  endfunction

  // PORTS OF THE BLOCK
  logic          [NumMemSlots-1:0]              lookup;
  logic          [NumMemSlots-1:0]              lookup_hit;
  addr_t         [NumMemSlots-1:0]              lookup_addr;
  logic          [NumMemSlots-1:0]              lookup_err;
  logic          [NumMemSlots-1:0]              lookup_forward;
  block_t        [NumMemSlots-1:0]              lookup_row;
  logic                                         store;
  line_t                                        store_line;
  row_t                                         store_row;
  block_t                                       store_data;
  block_mask_t                                  store_mask;
  logic                                         store_gnt;
  logic          [  NumAllocs-1:0][NumWays-1:0] set_valid;
  logic          [  NumAllocs-1:0]              set_lru;
  logic                                         walk_busy;
  logic                                         walk_all;
  line_t                                        walk_first;
  line_t                                        walk_last;
  logic                                         walk_clear;
  logic                                         ready;
  mshr_idx_t                                    ready_idx;
  logic          [   SetWidth-1:0]              ready_set;
  logic                                         ready_way;
  logic                                         install_start;
  logic                                         install_done;
  mshr_idx_t                                    install_idx_q;
  line_t                                        install_line;
  logic                                         install_has_store;
  mshr_idx_t                                    read_idx;
  row_t                                         read_row;
  block_t                                       read_data;
  line_t         [   NumMshrs-1:0]              lines;
  logic          [   NumMshrs-1:0]              line_busy;
  logic                                         flush;
  logic                                         replay;
  logic                                         commit;
  logic                                         replay_wait;
  logic                                         busy;
  logic                                         fill_err;
  line_t                                        fill_err_line;
  mz_axi128_ax_t                                ar;
  logic                                         ar_valid;
  logic                                         ar_ready;
  mz_axi128_r_t                                 r;
  logic                                         r_valid;

  // PIPELINE, STORE PORT AND WALK
  // Loads reach EX2 only when the install engine left their grant cycle
  // free. Tag hits, victim ways, walk ranges and write-back conflicts are
  // free, as they come from the tag array and the write-back buffer.
  logic                                         engine_used_q;

  // The store buffer offers a refused store again unchanged. The solver can
  // pick that stimulus itself, so the proofs leave the hold out and only
  // random simulation needs it.
  logic                                         store_hold;
  logic                                         store_waits_q;
  line_t                                        store_line_q;
  row_t                                         store_row_q;
  block_t                                       store_data_q;
  block_mask_t                                  store_mask_q;

  assign store_hold = HeldStores && store_waits_q && stimulus_i[MiscBit+11+:2] != '0;

  always_comb begin
    for (int s = 0; s < NumMemSlots; s++) begin
      logic [LoadBits-1:0] bits;
      bits = stimulus_i[LoadBit+s*LoadBits+:LoadBits];
      lookup[s] = (bits[0] || LoadsEveryCycle) && !engine_used_q && !StoresOnly;
      lookup_hit[s] = bits[1] && !LoadsEveryCycle;
      lookup_addr[s] = {line_of(bits[2+:LineBits]), bits[2+LineBits+:RowWidth], ByteWidth'(0)};
    end

    store = stimulus_i[StoreBit] || store_hold;
    store_line = store_hold ? store_line_q : line_of(stimulus_i[StoreBit+1+:LineBits]);
    store_row = store_hold ? store_row_q : stimulus_i[StoreBit+1+LineBits+:RowWidth];
    store_mask = store_hold ? store_mask_q : stimulus_i[StoreMaskBit+:BlockBytes];
    store_data = store_hold ? store_data_q :
        block_of(stimulus_i[StoreDataBit+:BlockBytes*ByteBits]);

    for (int r = 0; r < NumAllocs; r++) begin
      set_valid[r] = stimulus_i[SetBit+r*(NumWays+1)+:NumWays];
      set_lru[r]   = stimulus_i[SetBit+r*(NumWays+1)+NumWays];
    end

    walk_busy  = stimulus_i[WalkBit] && !StoresOnly;
    walk_all   = stimulus_i[WalkBit+1];
    walk_first = line_of(stimulus_i[WalkBit+2+:LineBits]);
    walk_last  = line_of(stimulus_i[WalkBit+2+LineBits+:LineBits]);

    line_busy  = StoresOnly ? '0 : stimulus_i[MiscBit+:NumMshrs];
    flush      = stimulus_i[MiscBit+4];
    replay     = stimulus_i[MiscBit+5];
    commit     = stimulus_i[MiscBit+6];
    ar_ready   = stimulus_i[MiscBit+7] || StoresOnly;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      store_waits_q <= 1'b0;
      store_line_q  <= '0;
      store_row_q   <= '0;
      store_data_q  <= '0;
      store_mask_q  <= '0;
    end else begin
      store_waits_q <= store && !store_gnt;
      store_line_q  <= store_line;
      store_row_q   <= store_row;
      store_data_q  <= store_data;
      store_mask_q  <= store_mask;
    end
  end

  // INSTALL ENGINE
  // An install starts as soon as the engine is idle and a line is ready,
  // except in the write cycle of a read-modify-write, which never comes twice
  // in a row. It lasts four cycles, or eight when the victim is dirty. A walk
  // may take the idle engine for four cycles while no line is ready.
  logic       stall;
  logic       stall_q;
  logic       walk_job;
  logic       installing_q;
  logic [3:0] engine_left_q;  // cycles of the running job from this one on

  assign stall = stimulus_i[MiscBit+8] && !stall_q && !StoresOnly;
  assign install_start = engine_left_q == '0 && ready && !stall;
  assign walk_job = engine_left_q == '0 && !ready && !stall && stimulus_i[MiscBit+9] && !StoresOnly;
  assign install_done = installing_q && engine_left_q == 4'd1;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stall_q       <= 1'b0;
      engine_left_q <= '0;
      engine_used_q <= 1'b0;
      installing_q  <= 1'b0;
      install_idx_q <= '0;
    end else begin
      stall_q <= stall;
      engine_used_q <= engine_left_q != '0 || install_start || walk_job;
      if (install_start) begin
        engine_left_q <= (stimulus_i[MiscBit+10] && !StoresOnly) ? 4'(DirtyCycles - 1) :
            4'(CleanCycles - 1);
        installing_q <= 1'b1;
        install_idx_q <= ready_idx;
      end else if (walk_job) begin
        engine_left_q <= 4'(RowsPerLine - 1);
      end else if (engine_left_q != '0) begin
        engine_left_q <= engine_left_q - 1'b1;
        if (install_done) begin
          installing_q <= 1'b0;
        end
      end
    end
  end

  // AXI SLAVE
  // One read per ID is open at a time. Beats of open reads come in any
  // interleaving, four per read with LAST on the fourth, and a beat may fail.
  logic      [NumMshrs-1:0]             open_q;
  logic      [NumMshrs-1:0][RowWidth:0] sent_q;
  row_t      [NumMshrs-1:0]             first_row_q;
  line_t     [NumMshrs-1:0]             open_line_q;
  logic                                 ar_fire;
  mshr_idx_t                            ar_idx;
  mshr_idx_t                            r_idx;
  row_t                                 r_row;

  assign ar_fire = ar_valid && ar_ready;
  assign ar_idx  = mshr_idx_t'(ar.id - FillIdBase);
  assign r_idx   = stimulus_i[RBit+4+:MshrWidth];
  assign r_row   = first_row_q[r_idx] + sent_q[r_idx][RowWidth-1:0];

  always_comb begin
    r = '0;
    r_valid = stimulus_i[RBit] && open_q[r_idx];
    r.id = FillIdBase + AxiMstIdWidth'(r_idx);
    r.last = sent_q[r_idx] == (RowWidth + 1)'(RowsPerLine - 1);
    r.resp = (stimulus_i[RBit+1] && stimulus_i[RBit+2] && stimulus_i[RBit+3] && !StoresOnly) ?
        AxiRespSlverr : AxiRespOkay;
    r.data = block_of(stimulus_i[RDataBit+:BlockBytes*ByteBits]);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_q      <= '0;
      sent_q      <= '0;
      first_row_q <= '0;
      open_line_q <= '0;
    end else begin
      if (r_valid) begin
        sent_q[r_idx] <= sent_q[r_idx] + 1'b1;
        if (r.last) begin
          open_q[r_idx] <= 1'b0;
        end
      end
      if (ar_fire) begin
        open_q[ar_idx]      <= 1'b1;
        sent_q[ar_idx]      <= '0;
        first_row_q[ar_idx] <= ar.addr[ByteWidth+:RowWidth];
        open_line_q[ar_idx] <= ar.addr[AddrWidth-1:LineOffsetWidth];
      end
    end
  end

  mz_dcache_mshr #(
      .Cfg(Cfg)
  ) u_mshr (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .lookup_i           (lookup),
      .lookup_hit_i       (lookup_hit),
      .lookup_addr_i      (lookup_addr),
      .lookup_err_o       (lookup_err),
      .lookup_forward_o   (lookup_forward),
      .lookup_row_o       (lookup_row),
      .store_i            (store),
      .store_hit_i        (1'b0),
      .store_line_i       (store_line),
      .store_row_i        (store_row),
      .store_data_i       (store_data),
      .store_mask_i       (store_mask),
      .store_gnt_o        (store_gnt),
      .set_valid_i        (set_valid),
      .set_lru_i          (set_lru),
      .walk_busy_i        (walk_busy),
      .walk_all_i         (walk_all),
      .walk_first_i       (walk_first),
      .walk_last_i        (walk_last),
      .walk_clear_o       (walk_clear),
      .ready_o            (ready),
      .ready_idx_o        (ready_idx),
      .ready_set_o        (ready_set),
      .ready_way_o        (ready_way),
      .install_start_i    (install_start),
      .install_done_i     (install_done),
      .install_idx_i      (install_idx_q),
      .install_line_o     (install_line),
      .install_has_store_o(install_has_store),
      .read_idx_i         (read_idx),
      .read_row_i         (read_row),
      .read_data_o        (read_data),
      .lines_o            (lines),
      .line_busy_i        (line_busy),
      .flush_i            (flush),
      .replay_i           (replay),
      .commit_i           (commit),
      .replay_wait_o      (replay_wait),
      .busy_o             (busy),
      .fill_err_o         (fill_err),
      .fill_err_line_o    (fill_err_line),
      .ar_o               (ar),
      .ar_valid_o         (ar_valid),
      .ar_ready_i         (ar_ready),
      .r_i                (r),
      .r_valid_i          (r_valid)
  );

  // OWNERSHIP
  // The state of each MSHR is read by name, as the block's own assertions
  // do. The codes follow the order of its state type, because Yosys reads no
  // enum member through a hierarchical name.
  localparam logic [2:0] StateFree = 3'd0;
  localparam logic [2:0] StateIssue = 3'd1;
  localparam logic [2:0] StateFill = 3'd2;
  localparam logic [2:0] StateReady = 3'd3;
  localparam logic [2:0] StateInstall = 3'd4;

  logic  [NumMshrs-1:0] held;
  logic  [NumMshrs-1:0] active;
  logic  [NumMshrs-1:0] done_fill;
  logic  [NumMshrs-1:0] waiting;
  logic  [NumMshrs-1:0] filling;
  logic  [NumMshrs-1:0] held_way;
  line_t [NumMshrs-1:0] held_line;
  logic                 owners_distinct;

  for (genvar m = 0; m < NumMshrs; m++) begin : g_state
    logic [2:0] state;

    assign state = u_mshr.mshr_q[m].state;
    assign held[m] = state != StateFree;
    assign active[m] = state inside {StateIssue, StateFill, StateReady, StateInstall};
    assign done_fill[m] = state inside {StateReady, StateInstall};
    assign waiting[m] = state == StateReady;
    assign filling[m] = state inside {StateIssue, StateFill};
    assign held_way[m] = u_mshr.mshr_q[m].way;
    assign held_line[m] = u_mshr.mshr_q[m].line;
  end

  always_comb begin
    owners_distinct = 1'b1;
    for (int m = 0; m < NumMshrs; m++) begin
      for (int n = m + 1; n < NumMshrs; n++) begin
        if (held[m] && held[n] && held_line[m] == held_line[n]) begin
          owners_distinct = 1'b0;
        end
      end
    end
  end

  // WATCHED BYTE
  // A line, row and byte chosen freely are followed while an MSHR holds the
  // line. The byte must read as the latest store to it, or else as the fill
  // beat of its row once that beat is in, both from the line buffer and
  // forwarded to a lookup.
  logic                        watch_q;
  logic                        seen_q;
  line_t                       watch_line_q;
  row_t                        watch_row_q;
  logic      [  ByteWidth-1:0] watch_byte_q;
  logic                        holder_valid;
  mshr_idx_t                   holder;
  logic                        beat_in_q;
  logic                        stored_q;
  logic                        failed_q;
  logic      [            7:0] beat_byte_q;
  logic      [            7:0] store_byte_q;
  logic                        watched_beat;
  logic                        watched_store;
  logic      [            7:0] expected_byte;
  logic                        buffer_ok;
  logic      [NumMemSlots-1:0] forward_ok;

  // A watch starts only on a line that no MSHR holds and no store takes
  line_t                       candidate_line;
  logic                        candidate_taken;

  always_comb begin
    candidate_line  = line_of(FixedWatch ? LineBits'(5) : stimulus_i[WatchBit+1+:LineBits]);
    candidate_taken = store_gnt && store_line == candidate_line;
    for (int m = 0; m < NumMshrs; m++) begin
      if (held[m] && held_line[m] == candidate_line) begin
        candidate_taken = 1'b1;
      end
    end
  end

  always_comb begin
    holder_valid = 1'b0;
    holder = '0;
    for (int m = 0; m < NumMshrs; m++) begin
      if (active[m] && held_line[m] == watch_line_q) begin
        holder_valid = 1'b1;
        holder = mshr_idx_t'(m);
      end
    end
  end

  assign read_idx = holder;
  assign read_row = watch_row_q;
  assign watched_beat = watch_q && holder_valid && r_valid && r_idx == holder &&
      open_line_q[r_idx] == watch_line_q && r_row == watch_row_q;
  assign watched_store = watch_q && store_gnt && store_line == watch_line_q &&
      store_row == watch_row_q && store_mask[watch_byte_q];
  assign expected_byte = stored_q ? store_byte_q : beat_byte_q;

  // The watch ends once the line has been held and is let go
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      watch_q      <= 1'b0;
      seen_q       <= 1'b0;
      watch_line_q <= '0;
      watch_row_q  <= '0;
      watch_byte_q <= '0;
      beat_in_q    <= 1'b0;
      stored_q     <= 1'b0;
      failed_q     <= 1'b0;
      beat_byte_q  <= '0;
      store_byte_q <= '0;
    end else if (!watch_q) begin
      if (stimulus_i[WatchBit] && !candidate_taken) begin
        watch_q <= 1'b1;
        seen_q <= 1'b0;
        watch_line_q <= candidate_line;
        watch_row_q <= FixedWatch ? row_t'(2) : stimulus_i[WatchBit+1+LineBits+:RowWidth];
        watch_byte_q <= FixedWatch ? ByteWidth'(5) :
            stimulus_i[WatchBit+1+LineBits+RowWidth+:ByteWidth];
        beat_in_q <= 1'b0;
        stored_q <= 1'b0;
        failed_q <= 1'b0;
      end
    end else begin
      if (holder_valid) begin
        seen_q <= 1'b1;
      end
      if (!holder_valid) begin
        beat_in_q <= 1'b0;
        stored_q  <= 1'b0;
        failed_q  <= 1'b0;
        if (seen_q && !watched_store) begin
          watch_q <= 1'b0;
        end
      end
      if (watched_beat) begin
        beat_in_q   <= 1'b1;
        beat_byte_q <= r.data[watch_byte_q*8+:8];
      end
      if (holder_valid && r_valid && r_idx == holder && r.resp != AxiRespOkay) begin
        failed_q <= 1'b1;
      end
      if (watched_store) begin
        stored_q     <= 1'b1;
        store_byte_q <= store_data[watch_byte_q*8+:8];
      end
    end
  end

  always_comb begin
    buffer_ok = !(watch_q && holder_valid && (beat_in_q || stored_q)) ||
        read_data[watch_byte_q*8+:8] == expected_byte;
    for (int s = 0; s < NumMemSlots; s++) begin
      forward_ok[s] = 1'b1;
      if (watch_q && holder_valid &&
          lookup_addr[s][AddrWidth-1:LineOffsetWidth] == watch_line_q &&
          lookup_addr[s][ByteWidth+:RowWidth] == watch_row_q) begin
        forward_ok[s] = lookup_forward[s] == (beat_in_q && !failed_q) &&
            (!lookup_forward[s] || lookup_row[s][watch_byte_q*8+:8] == expected_byte);
      end
    end
  end

  // INSTALL WAIT
  // Cycles since each MSHR had every beat of a good fill in
  wait_t [NumMshrs-1:0] wait_q;
  logic                 wait_ok;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wait_q <= '0;
    end else begin
      for (int m = 0; m < NumMshrs; m++) begin
        if (!done_fill[m]) begin
          wait_q[m] <= '0;
        end else if (wait_q[m] <= wait_t'(FreeBound)) begin
          wait_q[m] <= wait_q[m] + 1'b1;
        end
      end
    end
  end

  // Installs of other MSHRs while each waits, which a fair choice keeps
  // below the number of MSHRs
  logic [NumMshrs-1:0][1:0] passed_q;
  logic [NumMshrs-1:0]      passed_again;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      passed_q <= '0;
    end else begin
      for (int m = 0; m < NumMshrs; m++) begin
        if (!waiting[m]) begin
          passed_q[m] <= '0;
        end else if (install_start && ready_idx != mshr_idx_t'(m) && passed_q[m] != '1) begin
          passed_q[m] <= passed_q[m] + 1'b1;
        end
      end
    end
  end

  always_comb begin
    for (int m = 0; m < NumMshrs; m++) begin
      passed_again[m] = waiting[m] && passed_q[m] == 2'(NumMshrs - 1) && install_start &&
          ready_idx != mshr_idx_t'(m);
    end
  end

  always_comb begin
    wait_ok = 1'b1;
    for (int m = 0; m < NumMshrs; m++) begin
      if (wait_q[m] > wait_t'(FreeBound)) begin
        wait_ok = 1'b0;
      end
    end
  end

  // STORE PROGRESS
  // A store has room when an MSHR still filling its line can take it, or
  // when no MSHR holds its line, one is free, its set has a way that no
  // active MSHR claims and no walk covers it. A store refused with room must
  // be taken in the next cycle in which it has room, while it is offered.
  logic  store_room;
  logic  refused_q;  // the store on the port was refused with room
  line_t refused_line_q;
  logic  store_due;
  logic  progress_ok;
  logic  ahead_ok;

  always_comb begin
    logic [NumWays-1:0] claimed;
    logic               line_held;
    logic               line_filling;
    logic               any_free;
    logic               walked;
    claimed = '0;
    line_held = 1'b0;
    line_filling = 1'b0;
    any_free = 1'b0;
    for (int m = 0; m < NumMshrs; m++) begin
      if (held[m] && held_line[m] == store_line) begin
        line_held = 1'b1;
        line_filling = filling[m];
      end
      if (active[m] && held_line[m][SetWidth-1:0] == store_line[SetWidth-1:0]) begin
        claimed[held_way[m]] = 1'b1;
      end
      if (!held[m]) begin
        any_free = 1'b1;
      end
    end
    walked = walk_busy && (walk_all || (store_line >= walk_first && store_line <= walk_last));
    store_room = store && (line_filling || (!line_held && any_free && !(&claimed) && !walked));
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      refused_q      <= 1'b0;
      refused_line_q <= '0;
    end else if (!store || store_gnt) begin
      refused_q <= 1'b0;
    end else if (store_room) begin
      refused_q      <= 1'b1;
      refused_line_q <= store_line;
    end else if (store_line != refused_line_q) begin
      refused_q <= 1'b0;
    end
  end

  assign store_due = refused_q && store_line == refused_line_q && store_room;
  assign progress_ok = !store_due || store_gnt;

  // The block keeps a refused store ahead of the loads for as long as it is
  // counted refused here. Proved beside the bound, this step lets abc pdr
  // close the bound in less than half the time.
  assign ahead_ok = !refused_q || u_mshr.store_first_q;

  assign checked_o = (watch_q && holder_valid && (beat_in_q || stored_q)) || store_due;

  // PROPERTIES
`ifdef FORMAL
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  always_comb begin
    assume (rst_ni == started_q);
  end

  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      one_owner : assert (owners_distinct);
      ar_one_per_id : assert (!(ar_fire && open_q[ar_idx]));
      beat_in_buffer : assert (buffer_ok);
      beat_forwarded : assert (&forward_ok);
      free_bound : assert (wait_ok);
      install_turn : assert (!(|passed_again));
      store_progress : assert (progress_ok);
      store_ahead : assert (ahead_ok);
    end
  end
`else
  one_owner :
  assert property (@(posedge clk_i) disable iff (!rst_ni) owners_distinct);

  ar_one_per_id :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ar_fire |-> !open_q[ar_idx]);

  beat_in_buffer :
  assert property (@(posedge clk_i) disable iff (!rst_ni) buffer_ok);

  beat_forwarded :
  assert property (@(posedge clk_i) disable iff (!rst_ni) &forward_ok);

  free_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) wait_ok);

  install_turn :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(|passed_again));

  store_progress :
  assert property (@(posedge clk_i) disable iff (!rst_ni) progress_ok);

  store_ahead :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ahead_ok);
`endif

endmodule
