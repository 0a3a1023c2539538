// Four-way instruction cache for DRAM code.
module mz_icache
  import mz_pkg::*;
#(
    parameter mz_cfg_t Cfg = MzDefaultCfg,
    parameter type axi_req_t = mz_axi128_req_t,
    parameter type axi_rsp_t = mz_axi128_rsp_t,
    parameter type creg_req_t = mz_creg_req_t,
    parameter type creg_rsp_t = mz_creg_rsp_t,
    localparam int unsigned NumWays = Cfg.icache_ways
) (
    input  logic                          clk_i,
    // Assertions also read the reset in their disable condition
    /* verilator lint_off SYNCASYNCNET */
    input  logic                          rst_ni,            // core domain
    /* verilator lint_on SYNCASYNCNET */
    input  logic                          sys_rst_ni,        // region 4 path
    input  mz_fetch_req_t                 fetch_req_i,
    output mz_fetch_rsp_t                 fetch_rsp_o,
    input  logic                          fetch_refused_i,   // MPU refused the last request
    input  mz_mpu_set_t                   mpu_region_i,
    input  logic                          mpu_user_i,
    output axi_req_t                      axi_req_o,
    input  axi_rsp_t                      axi_rsp_i,
    input  creg_req_t                     creg_req_i,
    output creg_rsp_t                     creg_rsp_o,
    input  mz_cache_range_t               seq_inval_i,
    output logic                          seq_inval_done_o,
    output mz_fetch_inval_t               fetch_inval_o,
    output logic                          refetch_req_o,
    input  logic                          refetch_done_i,
    input  logic            [        1:0] itcm_ways_i,
    input  logic            [NumWays-1:0] release_ways_i,
    output logic                          release_done_o,
    input  mz_way_ram_req_t               region4_req_i,
    output block_t                        region4_rdata_o,
    input  logic                          quiesce_i,
    output logic                          idle_o
);

  localparam int unsigned LineBytes = Cfg.line_bytes;
  localparam int unsigned NumSets = Cfg.icache_bytes / (NumWays * LineBytes);
  localparam int unsigned BeatsPerLine = LineBytes / BlockBytes;
  localparam int unsigned SetWidth = $clog2(NumSets);
  localparam int unsigned BeatWidth = $clog2(BeatsPerLine);
  localparam int unsigned OffsetWidth = $clog2(LineBytes);
  localparam int unsigned BlockOffsetWidth = $clog2(BlockBytes);
  localparam int unsigned LineWidth = AddrWidth - OffsetWidth;
  localparam int unsigned TagWidth = LineWidth - SetWidth;
  localparam int unsigned RowWidth = SetWidth + BeatWidth;
  localparam int unsigned RamDepth = NumSets * BeatsPerLine;
  localparam int unsigned WayIdxWidth = $clog2(NumWays);
  localparam int unsigned NumBuffers = 2;
  localparam int unsigned BufferIdxWidth = 1;
  localparam int unsigned PlruWidth = NumWays - 1;
  localparam int unsigned TagRamDepth = 2 * NumSets;
  localparam int unsigned TagRamWidth = 32;
  localparam int unsigned LineGrains = LineBytes >> MpuGrainBits;

  typedef logic [TagWidth-1:0] tag_t;
  typedef logic [SetWidth-1:0] set_t;
  typedef logic [BeatWidth-1:0] beat_t;
  typedef logic [LineWidth-1:0] line_t;
  typedef logic [RowWidth-1:0] row_t;
  typedef logic [NumWays-1:0] way_mask_t;
  typedef logic [WayIdxWidth-1:0] way_t;
  typedef logic [PlruWidth-1:0] plru_t;
  typedef logic [BeatsPerLine-1:0] beat_mask_t;

  typedef struct packed {
    logic found;
    way_t way;
  } victim_t;

  function automatic logic [BufferIdxWidth-1:0] first_index(logic [NumBuffers-1:0] mask);
    logic [BufferIdxWidth-1:0] result;
    result = '0;
    for (int unsigned index = NumBuffers; index > 0; index--) begin
      if (mask[index-1]) result = BufferIdxWidth'(index - 1);
    end
    return result;
  endfunction

  // PSEUDO-LRU
  // Each bit points to the half that holds the next victim.
  function automatic plru_t plru_touch(plru_t bits, way_t way);
    plru_t next;
    next = bits;
    next[0] = !way[1];
    if (way[1]) next[2] = !way[0];
    else next[1] = !way[0];
    return next;
  endfunction

  // WAY MAP
  // Ways 3, 2 and 1 become region 4 in that order.
  way_mask_t converted;
  way_mask_t cache_way;
  way_mask_t lock;

  always_comb begin
    for (int unsigned way = 0; way < NumWays; way++) begin
      converted[way] = (NumWays - way) <= 32'(itcm_ways_i);
    end
  end

  assign cache_way = ~converted & ~release_ways_i;

  // STATE
  way_mask_t [NumSets-1:0] valid_q;
  plru_t [NumSets-1:0] plru_q;

  // LINE BUFFER STATE
  logic [NumBuffers-1:0] buffer_valid;
  line_t [NumBuffers-1:0] buffer_line;
  way_t [NumBuffers-1:0] buffer_way;
  logic [NumBuffers-1:0] buffer_install;  // a victim way will receive the line
  logic [NumBuffers-1:0] buffer_prefetch;
  logic [NumBuffers-1:0] buffer_answers;  // fetch may be answered from it
  beat_mask_t [NumBuffers-1:0] buffer_arrived;
  beat_mask_t [NumBuffers-1:0] buffer_err;
  block_t [NumBuffers-1:0][BeatsPerLine-1:0] buffer_data;
  logic [NumBuffers-1:0] buffer_done;
  logic [NumBuffers-1:0] buffer_complete;
  logic [NumBuffers-1:0] buffer_withdraw;
  set_t [NumBuffers-1:0] buffer_set;

  always_comb begin
    for (int unsigned index = 0; index < NumBuffers; index++) begin
      buffer_set[index] = buffer_line[index][SetWidth-1:0];
    end
  end

  // Ways that a buffer will install into, per set
  function automatic way_mask_t reserved_ways(
      set_t set, logic [NumBuffers-1:0] valid, logic [NumBuffers-1:0] alloc,
      set_t [NumBuffers-1:0] sets, way_t [NumBuffers-1:0] ways);
    way_mask_t mask;
    mask = '0;
    for (int unsigned index = 0; index < NumBuffers; index++) begin
      if (valid[index] && alloc[index] && sets[index] == set) mask[ways[index]] = 1'b1;
    end
    return mask;
  endfunction

  // WALK RANGE
  mz_cache_range_t walk_req;
  logic            walk_accept;
  logic            walk_done;
  logic            walk_busy;
  logic            walk_poison;
  line_t           walk_base;
  line_t           walk_limit;
  set_t            walk_set;
  way_mask_t       walk_clear;

  // LOOKUP
  // The line buffers are compared in the request cycle and the tags in the next.
  line_t           req_line;
  set_t            req_set;
  beat_t           req_beat;

  assign req_line = fetch_req_i.addr[AddrWidth-1:OffsetWidth];
  assign req_set  = req_line[SetWidth-1:0];
  assign req_beat = fetch_req_i.addr[OffsetWidth-1:BlockOffsetWidth];

  logic [    NumBuffers-1:0] buffer_line_hit;
  logic [    NumBuffers-1:0] buffer_hit;
  logic                      any_line_hit;
  logic                      buffer_answer;
  logic [BufferIdxWidth-1:0] buffer_answer_idx;
  logic                      lookup_wanted;
  logic                      lookup_go;

  always_comb begin
    for (int unsigned index = 0; index < NumBuffers; index++) begin
      buffer_line_hit[index] = fetch_req_i.valid && buffer_valid[index] && buffer_answers[index] &&
          buffer_line[index] == req_line;
      buffer_hit[index] = buffer_line_hit[index] && buffer_arrived[index][req_beat];
    end
  end

  assign any_line_hit = |buffer_line_hit;
  assign buffer_answer = |buffer_hit;
  assign buffer_answer_idx = BufferIdxWidth'(buffer_hit[1]);
  assign lookup_wanted = fetch_req_i.valid && !any_line_hit;

  // INSTALL
  // A buffer writes its arrived blocks into the victim way in cycles without
  // a lookup. With both buffers taken a miss may be waiting for one, so the
  // writes then go first and the lookup gets no answer.
  logic  [NumBuffers-1:0] install_pending;
  beat_t [NumBuffers-1:0] install_beat;
  logic                   install_urgent;

  assign install_urgent = &buffer_valid;

  way_mask_t                                      write_go;
  logic      [   NumWays-1:0][BufferIdxWidth-1:0] writer;
  logic      [NumBuffers-1:0]                     buffer_write;

  always_comb begin
    buffer_write = '0;
    for (int unsigned way = 0; way < NumWays; way++) begin
      logic found;
      found = 1'b0;
      writer[way] = '0;
      for (int unsigned index = NumBuffers; index > 0; index--) begin
        if (install_pending[index-1] && buffer_way[index-1] == way_t'(way)) begin
          found = 1'b1;
          writer[way] = BufferIdxWidth'(index - 1);
        end
      end
      write_go[way] = found && !converted[way] && (!lookup_wanted || install_urgent);
      if (write_go[way]) buffer_write[writer[way]] = 1'b1;
    end
  end

  // TAG RAMS
  // One 256 x 32 macro per way, of which the lower 128 rows hold the tags.
  // The walk goes first, then the tag write of an allocation, then a lookup,
  // then the check of a prefetch.
  logic                                alloc_write_q;
  set_t                                alloc_set_q;
  way_t                                alloc_way_q;
  tag_t                                alloc_tag_q;
  logic                                walk_read;
  set_t                                walk_read_set;
  logic                                prefetch_read_go;
  set_t                                prefetch_set;
  logic                                tag_read;
  set_t                                tag_set;
  logic [NumWays-1:0][TagRamWidth-1:0] tag_rdata;

  assign lookup_go = lookup_wanted && !walk_read && !alloc_write_q && write_go == '0;
  assign tag_read  = walk_read || lookup_go || prefetch_read_go;
  assign tag_set   = walk_read ? walk_read_set : (lookup_go ? req_set : prefetch_set);

  for (genvar way = 0; way < NumWays; way++) begin : g_tag
    logic tag_we;

    assign tag_we = alloc_write_q && alloc_way_q == way_t'(way);

    mz_ram_sp #(
        .Depth(TagRamDepth),
        .Width(TagRamWidth)
    ) u_tag_ram (
        .clk_i  (clk_i),
        .req_i  ((tag_read && !converted[way]) || tag_we),
        .we_i   (tag_we),
        .addr_i ({1'b0, tag_we ? alloc_set_q : tag_set}),
        .wdata_i(TagRamWidth'(alloc_tag_q)),
        .rdata_o(tag_rdata[way])
    );
  end

  // DATA RAMS
  way_mask_t               ram_req;
  way_mask_t               ram_we;
  row_t      [NumWays-1:0] ram_addr;
  block_t    [NumWays-1:0] ram_wdata;
  block_t    [NumWays-1:0] ram_rdata;
  way_t                    region4_way;
  row_t                    region4_row;

  assign region4_way = way_t'(NumWays - 1) - way_t'(region4_req_i.offset[14:13]);
  assign region4_row = region4_req_i.offset[12:4];

  always_comb begin
    for (int unsigned way = 0; way < NumWays; way++) begin
      logic [BufferIdxWidth-1:0] source;
      source = writer[way];
      if (converted[way]) begin
        ram_req[way] = region4_req_i.valid && region4_way == way_t'(way);
        ram_we[way] = region4_req_i.we;
        ram_addr[way] = region4_row;
        ram_wdata[way] = region4_req_i.wdata;
      end else begin
        ram_req[way] = lookup_go || write_go[way];
        ram_we[way] = write_go[way];
        ram_addr[way] = write_go[way] ? {buffer_set[source], install_beat[source]} :
            {req_set, req_beat};
        ram_wdata[way] = buffer_data[source][install_beat[source]];
      end
    end
  end

  for (genvar way = 0; way < NumWays; way++) begin : g_way
    mz_ram_sp #(
        .Depth(RamDepth),
        .Width(BlockWidth)
    ) u_ram (
        .clk_i  (clk_i),
        .req_i  (ram_req[way]),
        .we_i   (ram_we[way]),
        .addr_i (ram_addr[way]),
        .wdata_i(ram_wdata[way]),
        .rdata_o(ram_rdata[way])
    );
  end

  // REGION 4 READ DATA
  way_t region4_way_q;

  always_ff @(posedge clk_i or negedge sys_rst_ni) begin
    if (!sys_rst_ni) begin
      region4_way_q <= '0;
    end else if (region4_req_i.valid) begin
      region4_way_q <= region4_way;
    end
  end

  assign region4_rdata_o = ram_rdata[region4_way_q];

  // TAG COMPARE
  logic      lookup_valid_q;
  line_t     lookup_line_q;
  beat_t     lookup_beat_q;
  set_t      lookup_set;
  tag_t      lookup_tag;
  way_mask_t way_hit;
  way_t      hit_way;
  logic      lookup_in_buffer;
  logic      miss;

  assign lookup_set = lookup_line_q[SetWidth-1:0];
  assign lookup_tag = lookup_line_q[LineWidth-1:SetWidth];

  always_comb begin
    hit_way = '0;
    for (int unsigned way = 0; way < NumWays; way++) begin
      way_hit[way] = lookup_valid_q && valid_q[lookup_set][way] && cache_way[way] &&
          tag_rdata[way][TagWidth-1:0] == lookup_tag;
      if (way_hit[way]) hit_way = way_t'(way);
    end
    lookup_in_buffer = 1'b0;
    for (int unsigned index = 0; index < NumBuffers; index++) begin
      if (buffer_valid[index] && buffer_answers[index] && buffer_line[index] == lookup_line_q) begin
        lookup_in_buffer = 1'b1;
      end
    end
  end

  assign miss = lookup_valid_q && way_hit == '0 && !lookup_in_buffer;

  // RESPONSE
  logic                       rsp_from_buffer_q;
  logic  [BufferIdxWidth-1:0] rsp_buffer_idx_q;
  beat_t                      rsp_beat_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lookup_valid_q <= 1'b0;
      lookup_line_q <= '0;
      lookup_beat_q <= '0;
      rsp_from_buffer_q <= 1'b0;
      rsp_buffer_idx_q <= '0;
      rsp_beat_q <= '0;
    end else begin
      lookup_valid_q <= lookup_go;
      lookup_line_q <= req_line;
      lookup_beat_q <= req_beat;
      rsp_from_buffer_q <= buffer_answer;
      rsp_buffer_idx_q <= buffer_answer_idx;
      rsp_beat_q <= req_beat;
    end
  end

  always_comb begin
    fetch_rsp_o = '0;
    fetch_rsp_o.valid = rsp_from_buffer_q || way_hit != '0;
    fetch_rsp_o.live = 1'b1;
    fetch_rsp_o.data = rsp_from_buffer_q ? buffer_data[rsp_buffer_idx_q][rsp_beat_q] :
        ram_rdata[hit_way];
    fetch_rsp_o.bus_err = {
      BlockBytes / 4{rsp_from_buffer_q && buffer_err[rsp_buffer_idx_q][rsp_beat_q]}
    };
  end

  // An error block stops its buffer answering, so the fetch after the trap
  // handler reads DRAM again instead of finding the same error.
  logic error_answered;

  assign error_answered = buffer_answer && buffer_err[buffer_answer_idx][req_beat];

  // DEMAND ALLOCATION
  // A buffer that answers the request of this cycle is not taken, because
  // its data and error bits are read in the next cycle. Fetch checks the
  // request against the MPU in the request cycle and registers the result,
  // so a refused miss is known here and starts no fill.
  logic    [    NumBuffers-1:0] buffer_free;
  logic    [    NumBuffers-1:0] buffer_reclaim;
  logic                         demand_blocked;
  logic                         demand_alloc;
  logic    [BufferIdxWidth-1:0] demand_idx;
  victim_t                      demand_victim;

  always_comb begin
    for (int unsigned index = 0; index < NumBuffers; index++) begin
      buffer_free[index] = !buffer_valid[index];
      buffer_reclaim[index] = buffer_valid[index] && buffer_done[index] && !buffer_install[index] &&
          !buffer_line_hit[index];
    end
  end

  assign demand_blocked = quiesce_i || walk_busy;

  always_comb begin
    demand_alloc = miss && !demand_blocked && !fetch_refused_i;
    if (buffer_free != '0) demand_idx = first_index(buffer_free);
    else if (buffer_reclaim != '0) demand_idx = first_index(buffer_reclaim);
    else if (buffer_withdraw != '0) demand_idx = first_index(buffer_withdraw);
    else begin
      demand_idx   = '0;
      demand_alloc = 1'b0;
    end
  end

  mz_icache_victim #(
      .NumWays(NumWays)
  ) u_demand_victim (
      .candidate_i(cache_way & ~lock & ~reserved_ways(
          lookup_set, buffer_valid, buffer_install, buffer_set, buffer_way
      )),
      .valid_i(valid_q[lookup_set]),
      .plru_i(plru_q[lookup_set]),
      .found_o(demand_victim.found),
      .way_o(demand_victim.way)
  );

  // PREFETCH
  // A line is prefetched only when the active MPU set allows the fetch of
  // every granule in it.
  logic                         trigger_valid;
  line_t                        trigger_line;
  logic                         prefetch_pending_q;
  logic                         prefetch_compare_q;
  line_t                        prefetch_line_q;
  line_t                        prefetch_compare_line_q;
  set_t                         prefetch_compare_set;
  tag_t                         prefetch_compare_tag;
  logic                         prefetch_in_cache;
  logic                         prefetch_in_buffer;
  logic                         prefetch_alloc;
  logic    [BufferIdxWidth-1:0] prefetch_idx;
  victim_t                      prefetch_victim;
  logic                         buffer_first_hit;
  logic    [    LineGrains-1:0] prefetch_grain_allow;
  logic                         prefetch_compare_allow_q;

  assign buffer_first_hit = buffer_answer && buffer_prefetch[buffer_answer_idx] && !error_answered;

  always_comb begin
    trigger_valid = 1'b0;
    trigger_line  = '0;
    if (demand_alloc) begin
      trigger_valid = lookup_line_q != '1;
      trigger_line  = lookup_line_q + 1'b1;
    end else if (buffer_first_hit) begin
      trigger_valid = buffer_line[buffer_answer_idx] != '1;
      trigger_line  = buffer_line[buffer_answer_idx] + 1'b1;
    end
  end

  assign prefetch_set = prefetch_line_q[SetWidth-1:0];
  assign prefetch_compare_set = prefetch_compare_line_q[SetWidth-1:0];
  assign prefetch_compare_tag = prefetch_compare_line_q[LineWidth-1:SetWidth];
  assign prefetch_read_go = prefetch_pending_q && !walk_read && !alloc_write_q && !lookup_go;

  for (genvar grain = 0; grain < LineGrains; grain++) begin : g_prefetch_check
    mz_mpu_check u_check (
        .region_i(mpu_region_i),
        .addr_i  ({prefetch_line_q, OffsetWidth'(grain << MpuGrainBits)}),
        .user_i  (mpu_user_i),
        .access_i(MpuExec),
        .allow_o (prefetch_grain_allow[grain])
    );
  end

  always_comb begin
    prefetch_in_cache  = 1'b0;
    prefetch_in_buffer = 1'b0;
    for (int unsigned way = 0; way < NumWays; way++) begin
      if (valid_q[prefetch_compare_set][way] && cache_way[way] &&
          tag_rdata[way][TagWidth-1:0] == prefetch_compare_tag) begin
        prefetch_in_cache = 1'b1;
      end
    end
    for (int unsigned index = 0; index < NumBuffers; index++) begin
      if (buffer_valid[index] && buffer_line[index] == prefetch_compare_line_q) begin
        prefetch_in_buffer = 1'b1;
      end
    end
  end

  mz_icache_victim #(
      .NumWays(NumWays)
  ) u_prefetch_victim (
      .candidate_i(cache_way & ~lock & ~reserved_ways(
          prefetch_compare_set, buffer_valid, buffer_install, buffer_set, buffer_way
      )),
      .valid_i(valid_q[prefetch_compare_set]),
      .plru_i(plru_q[prefetch_compare_set]),
      .found_o(prefetch_victim.found),
      .way_o(prefetch_victim.way)
  );

  assign prefetch_idx = first_index(buffer_free);
  assign prefetch_alloc = prefetch_compare_q && prefetch_compare_allow_q && !prefetch_in_cache &&
      !prefetch_in_buffer && prefetch_victim.found && buffer_free != '0 && !demand_alloc &&
      !quiesce_i && !walk_busy;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      prefetch_pending_q <= 1'b0;
      prefetch_compare_q <= 1'b0;
      prefetch_line_q <= '0;
      prefetch_compare_line_q <= '0;
      prefetch_compare_allow_q <= 1'b0;
    end else begin
      prefetch_compare_q <= prefetch_read_go;
      if (prefetch_read_go) begin
        prefetch_compare_line_q  <= prefetch_line_q;
        prefetch_compare_allow_q <= &prefetch_grain_allow;
      end
      if (trigger_valid) begin
        prefetch_pending_q <= 1'b1;
        prefetch_line_q <= trigger_line;
      end else if (prefetch_read_go) begin
        prefetch_pending_q <= 1'b0;
      end
    end
  end

  // WALK
  mz_icache_walk #(
      .NumWays  (NumWays),
      .NumSets  (NumSets),
      .LineBytes(LineBytes)
  ) u_walk (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .walk_req_i   (walk_req),
      .walk_accept_o(walk_accept),
      .walk_done_o  (walk_done),
      .busy_o       (walk_busy),
      .poison_o     (walk_poison),
      .base_line_o  (walk_base),
      .limit_line_o (walk_limit),
      .read_o       (walk_read),
      .read_set_o   (walk_read_set),
      .cmp_set_o    (walk_set),
      .set_valid_i  (valid_q[walk_set] & cache_way),
      .set_tags_i   (tag_rdata),
      .clear_o      (walk_clear),
      .fetch_inval_o(fetch_inval_o)
  );

  mz_icache_regs #(
      .NumWays   (NumWays),
      .creg_req_t(creg_req_t),
      .creg_rsp_t(creg_rsp_t)
  ) u_regs (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .creg_req_i      (creg_req_i),
      .creg_rsp_o      (creg_rsp_o),
      .lock_o          (lock),
      .seq_inval_i     (seq_inval_i),
      .seq_inval_done_o(seq_inval_done_o),
      .walk_req_o      (walk_req),
      .walk_accept_i   (walk_accept),
      .walk_done_i     (walk_done),
      .refetch_req_o   (refetch_req_o),
      .refetch_done_i  (refetch_done_i)
  );

  // LINE BUFFERS
  mz_icache_fill #(
      .NumWays  (NumWays),
      .NumSets  (NumSets),
      .LineBytes(LineBytes),
      .axi_req_t(axi_req_t),
      .axi_rsp_t(axi_rsp_t)
  ) u_fill (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .axi_req_o       (axi_req_o),
      .axi_rsp_i       (axi_rsp_i),
      .alloc_i         (demand_alloc || prefetch_alloc),
      .alloc_idx_i     (demand_alloc ? demand_idx : prefetch_idx),
      .alloc_line_i    (demand_alloc ? lookup_line_q : prefetch_compare_line_q),
      .alloc_way_i     (demand_alloc ? demand_victim.way : prefetch_victim.way),
      .alloc_install_i (demand_alloc ? demand_victim.found : 1'b1),
      .alloc_prefetch_i(!demand_alloc),
      .alloc_start_i   (demand_alloc ? lookup_beat_q : '0),
      .answer_i        (buffer_answer),
      .answer_idx_i    (buffer_answer_idx),
      .answer_error_i  (error_answered),
      .write_i         (buffer_write),
      .poison_i        (walk_poison),
      .poison_base_i   (walk_base),
      .poison_limit_i  (walk_limit),
      .valid_o         (buffer_valid),
      .line_o          (buffer_line),
      .way_o           (buffer_way),
      .install_o       (buffer_install),
      .prefetch_o      (buffer_prefetch),
      .answers_o       (buffer_answers),
      .arrived_o       (buffer_arrived),
      .err_o           (buffer_err),
      .data_o          (buffer_data),
      .done_o          (buffer_done),
      .complete_o      (buffer_complete),
      .withdraw_o      (buffer_withdraw),
      .write_pending_o (install_pending),
      .write_beat_o    (install_beat)
  );

  // TAGS, VALID BITS AND PSEUDO-LRU
  // The victim's valid bit is cleared at the allocation and its tag written
  // in the next cycle, from registers.
  logic    alloc_any;
  set_t    alloc_set;
  victim_t alloc_victim;
  tag_t    alloc_tag;

  assign alloc_any = demand_alloc || prefetch_alloc;
  assign alloc_set = demand_alloc ? lookup_set : prefetch_compare_set;
  assign alloc_victim = demand_alloc ? demand_victim : prefetch_victim;
  assign alloc_tag = demand_alloc ? lookup_tag : prefetch_compare_tag;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      alloc_write_q <= 1'b0;
      alloc_set_q   <= '0;
      alloc_way_q   <= '0;
      alloc_tag_q   <= '0;
    end else begin
      alloc_write_q <= alloc_any && alloc_victim.found;
      alloc_set_q   <= alloc_set;
      alloc_way_q   <= alloc_victim.way;
      alloc_tag_q   <= alloc_tag;
    end
  end

  way_mask_t [NumSets-1:0] valid_next;

  always_comb begin
    for (int unsigned set = 0; set < NumSets; set++) begin
      for (int unsigned way = 0; way < NumWays; way++) begin
        logic set_bit;
        logic clear_bit;
        set_bit = 1'b0;
        for (int unsigned index = 0; index < NumBuffers; index++) begin
          if (buffer_complete[index] && buffer_set[index] == set_t'(set) &&
              buffer_way[index] == way_t'(way)) begin
            set_bit = 1'b1;
          end
        end
        clear_bit = release_ways_i[way] ||
            (alloc_any && alloc_victim.found && alloc_set == set_t'(set) &&
             alloc_victim.way == way_t'(way)) ||
            (walk_clear[way] && walk_set == set_t'(set));
        valid_next[set][way] = (valid_q[set][way] || set_bit) && !clear_bit;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
      plru_q  <= '0;
    end else begin
      valid_q <= valid_next;
      if (way_hit != '0) begin
        plru_q[lookup_set] <= plru_touch(plru_q[lookup_set], hit_way);
      end
      if (alloc_any && alloc_victim.found) begin
        plru_q[alloc_set] <= plru_touch(plru_q[alloc_set], alloc_victim.way);
      end
    end
  end

  // WAY RELEASE
  logic release_done_q;
  logic release_busy;

  always_comb begin
    release_busy = 1'b0;
    for (int unsigned index = 0; index < NumBuffers; index++) begin
      if (buffer_valid[index] && buffer_install[index] && release_ways_i[buffer_way[index]]) begin
        release_busy = 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      release_done_q <= 1'b0;
    end else begin
      release_done_q <= release_ways_i != '0 && !release_busy;
    end
  end

  assign release_done_o = release_done_q && release_ways_i != '0;

  // IDLE
  always_comb begin
    idle_o = 1'b1;
    for (int unsigned index = 0; index < NumBuffers; index++) begin
      if (buffer_valid[index] && !buffer_done[index]) idle_o = 1'b0;
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  initial begin
    assert (NumWays == 4 && BeatsPerLine == 4 && NumBuffers == 2)
    else $fatal(1, "mz_icache: the pseudo-LRU tree and the IDs assume 4 ways, 4 beats, 2 buffers");
  end

  one_hit_way :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(way_hit));

  hit_not_in_buffer :
  assert property (@(posedge clk_i) disable iff (!rst_ni) way_hit != '0 |-> !lookup_in_buffer);

  answer_has_data :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      rsp_from_buffer_q |-> buffer_arrived[rsp_buffer_idx_q][rsp_beat_q]);

  victim_stays_cache :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      buffer_valid[0] && buffer_install[0] |-> !converted[buffer_way[0]]);

  installs_only_cache_ways :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (write_go & converted) == '0);

  region4_not_in_cache :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      region4_req_i.valid |-> converted[region4_way]);
`endif

endmodule
