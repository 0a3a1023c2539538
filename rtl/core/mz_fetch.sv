// Instruction fetch: block requests, fetch queue and bundle aligner.
module mz_fetch #(
    parameter mz_pkg::mz_cfg_t Cfg = mz_pkg::MzDefaultCfg,
    parameter type fetch_req_t = mz_pkg::mz_fetch_req_t,
    parameter type fetch_rsp_t = mz_pkg::mz_fetch_rsp_t
) (
    input  logic                                               clk_i,
    // The assertions sample rst_ni in disable iff, which Verilator counts as a
    // synchronous use. No flop is built from it.
    // verilator lint_off SYNCASYNCNET
    input  logic                                               rst_ni,
    // verilator lint_on SYNCASYNCNET
    // verilator lint_off UNUSEDSIGNAL
    // Every redirect kind drops all of fetch alike.
    input  mz_pkg::mz_redirect_t                               redirect_i,
    // verilator lint_on UNUSEDSIGNAL
    output fetch_req_t                                         itcm_req_o,
    input  fetch_rsp_t                                         itcm_rsp_i,
    output fetch_req_t                                         icache_req_o,
    input  fetch_rsp_t                                         icache_rsp_i,
    // verilator lint_off UNUSEDSIGNAL
    // The branch target buffer and return stack are trained from this port.
    input  mz_pkg::mz_bp_update_t                              bp_update_i,
    // verilator lint_on UNUSEDSIGNAL
    input  logic                                               flush_region_i,
    input  logic                  [mz_pkg::RegionIdxWidth-1:0] flush_region_idx_i,
    output mz_pkg::mz_bundle_t                                 bundle_o,
    input  logic                                               bundle_ready_i
);

  import mz_pkg::*;

  localparam int unsigned QueueWords = Cfg.fetch_queue_words;
  localparam int unsigned BlockWords = BlockBytes / 4;
  localparam int unsigned ReadWords = NumSlots;
  localparam int unsigned CountWidth = $clog2(QueueWords + 1);
  localparam int unsigned PushWidth = $clog2(BlockWords + 1);
  localparam int unsigned BlockIdxWidth = $clog2(BlockWords);
  localparam int unsigned CreditWidth = CountWidth + 2;
  localparam word_t FaultWord = 32'h4000_0000;  // NOP with E set

  typedef enum logic [1:0] {
    PortItcm,
    PortIcache,
    PortNone
  } port_e;

  typedef struct packed {
    word_t                     data;
    mz_cause_e                 cause;
    logic [RegionIdxWidth-1:0] region;
  } entry_t;

  // F1 STATE
  logic f1_active_q;
  addr_t f1_addr_q;
  addr_t f1_addr_d;
  addr_t f1_block;
  mz_target_e f1_target;
  port_e f1_port;
  logic [CreditWidth-1:0] credit_words;
  logic f1_issue;

  // F2 STATE
  logic f2_valid_q;
  addr_t f2_addr_q;
  port_e f2_port_q;
  logic [RegionIdxWidth-1:0] f2_region_q;
  fetch_rsp_t f2_rsp;
  logic f2_arrive;
  logic f2_drop;
  entry_t [BlockWords-1:0] f2_entry;
  logic [PushWidth-1:0] f2_count;

  // F2 BLOCK REGISTER
  logic hold_valid_q;
  entry_t [BlockWords-1:0] hold_entry_q;
  logic [PushWidth-1:0] hold_count_q;
  logic hold_load;

  // QUEUE AND ALIGNER
  logic [CountWidth-1:0] queue_count;
  entry_t [ReadWords-1:0] queue_head;
  entry_t [QueueWords-1:0] queue_entry;
  logic [QueueWords-1:0] queue_valid;
  logic queue_room;
  logic push_hold;
  logic push_f2;
  logic [PushWidth-1:0] push_count;
  entry_t [BlockWords-1:0] push_entry;
  logic [1:0] align_length;
  logic [1:0] pop_count;
  addr_t pc_q;
  addr_t pc_d;
  logic region_match;
  logic restart;
  logic flush;

  // F1 REQUEST
  // F1 only issues when the block will find room in the queue or the block
  // register, counting every block still in flight, so F2 never has to stall.
  assign f1_block  = {f1_addr_q[AddrWidth-1:4], 4'b0000};
  assign f1_target = addr_target(f1_addr_q);

  always_comb begin
    unique case (f1_target)
      TgtItcm: f1_port = PortItcm;
      TgtDram: f1_port = PortIcache;
      default: f1_port = PortNone;
    endcase
  end

  assign credit_words = CreditWidth'(queue_count)
                      + (hold_valid_q ? CreditWidth'(BlockWords) : '0)
                      + (f2_valid_q ? CreditWidth'(BlockWords) : '0);
  assign f1_issue = f1_active_q && (credit_words <= CreditWidth'(QueueWords));

  always_comb begin
    itcm_req_o = '0;
    itcm_req_o.valid = f1_issue && (f1_port == PortItcm);
    itcm_req_o.addr = f1_block;

    icache_req_o = '0;
    icache_req_o.valid = f1_issue && (f1_port == PortIcache);
    icache_req_o.addr = f1_block;
  end

  // F1 NEXT ADDRESS
  // Predicted targets of the branch target buffer, return stack and loop
  // buffers enter here below the redirect, restart and replay cases.
  always_comb begin
    f1_addr_d = f1_addr_q;
    if (redirect_i.valid) begin
      f1_addr_d = {redirect_i.pc[AddrWidth-1:2], 2'b00};
    end else if (restart) begin
      f1_addr_d = pc_d;
    end else if (f2_drop) begin
      f1_addr_d = f2_addr_q;
    end else if (f1_issue) begin
      f1_addr_d = f1_block + addr_t'(BlockBytes);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      f1_active_q <= 1'b0;
      f1_addr_q   <= '0;
    end else begin
      f1_active_q <= f1_active_q || redirect_i.valid;
      f1_addr_q   <= f1_addr_d;
    end
  end

  // F2 STAGE
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      f2_valid_q  <= 1'b0;
      f2_addr_q   <= '0;
      f2_port_q   <= PortNone;
      f2_region_q <= '0;
    end else begin
      f2_valid_q <= f1_issue && !f2_drop && !flush;
      if (f1_issue) begin
        f2_addr_q   <= f1_addr_q;
        f2_port_q   <= f1_port;
        f2_region_q <= itcm_region(f1_addr_q);
      end
    end
  end

  // A port that withholds rsp.valid has not read the block, so it is
  // requested again rather than waited for.
  assign f2_rsp = (f2_port_q == PortIcache) ? icache_rsp_i : itcm_rsp_i;
  assign f2_arrive = f2_valid_q && ((f2_port_q == PortNone) || f2_rsp.valid);
  assign f2_drop = f2_valid_q && !f2_arrive;
  assign f2_count = PushWidth'(BlockWords) - PushWidth'(f2_addr_q[3:2]);

  // F2 WORD MARKING
  always_comb begin
    for (int unsigned index = 0; index < BlockWords; index++) begin
      logic [BlockIdxWidth-1:0] source;
      mz_cause_e cause;

      source = BlockIdxWidth'(index) + f2_addr_q[3:2];

      unique case (f2_port_q)
        PortItcm: cause = f2_rsp.live ? CauseNone : CauseFetchRegion;
        PortIcache: cause = f2_rsp.bus_err[source] ? CauseFetchBus : CauseNone;
        default: cause = CauseFetchUnmapped;
      endcase

      f2_entry[index].cause  = cause;
      f2_entry[index].region = f2_region_q;
      f2_entry[index].data   = f2_rsp.data[32*source+:32];
      if (cause != CauseNone) begin
        f2_entry[index].data = FaultWord;
      end
    end
  end

  // QUEUE ACCEPTANCE
  // This is the one same-cycle path of the pipeline: a block enters the queue
  // when the words left after this cycle's drain plus a whole block fit.
  assign pop_count = (bundle_o.valid && bundle_ready_i) ? align_length : 2'd0;
  assign queue_room = queue_count <= CountWidth'(QueueWords - BlockWords) + CountWidth'(pop_count);

  assign push_hold = hold_valid_q && queue_room;
  assign push_f2 = !hold_valid_q && f2_arrive && queue_room;
  assign hold_load = f2_arrive && (hold_valid_q || !queue_room);

  always_comb begin
    push_count = '0;
    push_entry = f2_entry;
    if (push_hold) begin
      push_count = hold_count_q;
      push_entry = hold_entry_q;
    end else if (push_f2) begin
      push_count = f2_count;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hold_valid_q <= 1'b0;
      hold_count_q <= '0;
    end else if (flush) begin
      hold_valid_q <= 1'b0;
    end else begin
      hold_valid_q <= hold_load || (hold_valid_q && !queue_room);
      if (hold_load) begin
        hold_count_q <= f2_count;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (hold_load) begin
      hold_entry_q <= f2_entry;
    end
  end

  mz_fetch_queue #(
      .Cfg    (Cfg),
      .entry_t(entry_t)
  ) u_queue (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .flush_i     (flush),
      .push_count_i(push_count),
      .push_entry_i(push_entry),
      .pop_count_i (pop_count),
      .count_o     (queue_count),
      .head_o      (queue_head),
      .entry_o     (queue_entry),
      .valid_o     (queue_valid)
  );

  // ALIGNER
  logic [ReadWords-1:0][XlenWidth-1:0] head_word;
  mz_cause_e [ReadWords-1:0] head_cause;

  always_comb begin
    for (int unsigned index = 0; index < ReadWords; index++) begin
      head_word[index]  = queue_head[index].data;
      head_cause[index] = queue_head[index].cause;
    end
  end

  mz_fetch_align #(
      .Cfg(Cfg)
  ) u_align (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .word_i  (head_word),
      .cause_i (head_cause),
      .count_i (queue_count),
      .pc_i    (pc_q),
      .bundle_o(bundle_o),
      .length_o(align_length)
  );

  // BUNDLE PC
  always_comb begin
    pc_d = pc_q;
    if (pop_count != 2'd0) begin
      pc_d = pc_q + {28'd0, pop_count, 2'b00};
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pc_q <= '0;
    end else if (redirect_i.valid) begin
      pc_q <= {redirect_i.pc[AddrWidth-1:2], 2'b00};
    end else begin
      pc_q <= pc_d;
    end
  end

  // REGION FLUSH
  // Words of the named region that are held anywhere in fetch are dropped and
  // fetched again from the next bundle, so they see the new region state.
  always_comb begin
    region_match = 1'b0;
    for (int unsigned index = 0; index < QueueWords; index++) begin
      if (queue_valid[index] && queue_entry[index].region == flush_region_idx_i) begin
        region_match = 1'b1;
      end
    end
    if (hold_valid_q && hold_entry_q[0].region == flush_region_idx_i) begin
      region_match = 1'b1;
    end
    if (f2_valid_q && f2_region_q == flush_region_idx_i) begin
      region_match = 1'b1;
    end
  end

  assign restart = flush_region_i && region_match && !redirect_i.valid;
  assign flush   = redirect_i.valid || restart;

  // ASSERTIONS
`ifndef SYNTHESIS
  // Address of the next word to enter the queue, to check that the queue
  // holds exactly the words between the bundle PC and that address.
  addr_t stream_addr_q;
  addr_t hold_addr_q;
  addr_t push_addr;

  assign push_addr = push_hold ? hold_addr_q : f2_addr_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stream_addr_q <= '0;
      hold_addr_q   <= '0;
    end else begin
      if (redirect_i.valid) begin
        stream_addr_q <= {redirect_i.pc[AddrWidth-1:2], 2'b00};
      end else if (restart) begin
        stream_addr_q <= pc_d;
      end else if (push_count != '0) begin
        stream_addr_q <= stream_addr_q + {27'd0, push_count, 2'b00};
      end
      if (hold_load) begin
        hold_addr_q <= f2_addr_q;
      end
    end
  end

  queue_matches_stream :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      pc_q + {26'd0, queue_count, 2'b00} == stream_addr_q);

  push_in_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      push_count != '0 && !flush |-> push_addr == stream_addr_q);

  arrival_lands :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      f2_arrive |-> !hold_valid_q || queue_room);

  issue_has_space :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      itcm_req_o.valid || icache_req_o.valid
      |-> 32'(queue_count) + (hold_valid_q ? BlockWords : 0) + (f2_valid_q ? BlockWords : 0)
          + BlockWords <= QueueWords + BlockWords);

  one_port :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(itcm_req_o.valid && icache_req_o.valid));

  idle_until_redirect :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !f1_active_q |-> !itcm_req_o.valid && !icache_req_o.valid && !bundle_o.valid);

  bundle_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      bundle_o.valid && !bundle_ready_i && !flush |=> bundle_o.valid && $stable(
      bundle_o
  ));

  bundle_length :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      bundle_o.valid |-> bundle_o.len != 2'd0 && 32'(bundle_o.len) <= 32'(queue_count));
`endif

endmodule
