// Two-way branch target buffer of fetch blocks, trained from EX1.
module mz_btb #(
    parameter mz_pkg::mz_cfg_t Cfg = mz_pkg::MzDefaultCfg,
    localparam int unsigned Ways = 2,
    localparam int unsigned Sets = Cfg.btb_entries / Ways,
    localparam int unsigned IndexWidth = $clog2(Sets),
    localparam int unsigned TagWidth = mz_pkg::AddrWidth - 4 - IndexWidth,
    localparam int unsigned WordAddrWidth = mz_pkg::AddrWidth - 2
) (
    input logic clk_i,
    // The assertions sample rst_ni in disable iff, which Verilator counts as a
    // synchronous use. No flop is built from it.
    // verilator lint_off SYNCASYNCNET
    input logic rst_ni,
    // verilator lint_on SYNCASYNCNET
    input logic [WordAddrWidth-1:0] lookup_word_addr_i,  // F1 entry point
    input logic [2:0] lookup_span_i,  // words from the entry point, 1 to 4
    output logic hit_o,  // predicted taken on the path
    output logic [1:0] hit_offset_o,  // block word that ends the branch bundle
    output logic [WordAddrWidth-1:0] target_o,
    output logic call_o,
    output logic return_o,
    // verilator lint_off UNUSEDSIGNAL
    // Only the last word of the bundle locates the entry.
    input mz_pkg::mz_bp_update_t update_i,
    // verilator lint_on UNUSEDSIGNAL
    input logic clear_i,  // drops one ITCM region
    input logic [mz_pkg::RegionIdxWidth-1:0] clear_region_i,
    input mz_pkg::mz_fetch_inval_t inval_i
);

  import mz_pkg::*;

  localparam logic [1:0] CounterWeakTaken = 2'b10;
  localparam logic [2:0] BlockWords = 3'd4;

  typedef struct packed {
    logic [TagWidth-1:0]      tag;
    logic [1:0]               offset;
    logic [1:0]               counter;
    logic                     call;
    logic                     ret;
    logic [WordAddrWidth-1:0] target;
  } entry_t;

  logic [Sets-1:0][Ways-1:0] valid_q;
  entry_t [Sets-1:0][Ways-1:0] entry_q;
  logic [Sets-1:0][Ways-1:0][RegionIdxWidth-1:0] region_q;  // region of the branch
  logic [Sets-1:0] victim_q;  // way replaced next

  // LOOKUP
  // A hit must lie within the span, because a loop buffer group can end
  // before the block does or reach into the next block. Every entry is
  // compared with the lookup address and the set decode only selects among
  // finished results, to keep a set read mux off the path from
  // lookup_word_addr_i to target_o.
  logic [IndexWidth-1:0] lookup_index;
  logic [TagWidth-1:0] lookup_tag;
  logic [Sets-1:0] lookup_set;  // one-hot
  logic [Sets-1:0][Ways-1:0] tag_match;
  logic [Sets-1:0][Ways-1:0] lookup_candidate;
  logic [Sets-1:0] lookup_set_way;  // way each set would give
  logic [Ways-1:0] lookup_hit;

  assign lookup_index = lookup_word_addr_i[2+:IndexWidth];
  assign lookup_tag   = lookup_word_addr_i[WordAddrWidth-1-:TagWidth];

  always_comb begin
    for (int unsigned set = 0; set < Sets; set++) begin
      lookup_set[set] = lookup_index == IndexWidth'(set);
      for (int unsigned way = 0; way < Ways; way++) begin
        tag_match[set][way] = entry_q[set][way].tag == lookup_tag;
        lookup_candidate[set][way] = valid_q[set][way] && tag_match[set][way]
            && (entry_q[set][way].offset >= lookup_word_addr_i[1:0]) && entry_q[set][way].counter[1]
            && (3'(entry_q[set][way].offset - lookup_word_addr_i[1:0]) < lookup_span_i);
      end
      lookup_set_way[set] = lookup_candidate[set][1] && (!lookup_candidate[set][0]
          || (entry_q[set][1].offset < entry_q[set][0].offset));
    end
  end

  always_comb begin
    lookup_hit = '0;
    for (int unsigned set = 0; set < Sets; set++) begin
      lookup_hit = lookup_hit | (lookup_candidate[set] & {Ways{lookup_set[set]}});
    end
  end

  // NEXT BLOCK LOOKUP
  // A hit here counts only when the first block has none. The next block of
  // every set but the last has the lookup tag. That of the last set lies in
  // set 0 under the next tag, so only set 0 compares with the incremented tag.
  logic [Sets-1:0] next_set;  // one-hot
  logic [TagWidth-1:0] wrap_tag;
  logic [2:0] next_words;
  logic next_reach;
  logic [Sets-1:0][Ways-1:0] next_candidate;
  logic [Sets-1:0] next_set_way;
  logic [Ways-1:0] next_hit;

  assign next_set   = {lookup_set[Sets-2:0], lookup_set[Sets-1]};
  assign wrap_tag   = lookup_tag + TagWidth'(1);
  assign next_words = lookup_span_i - (BlockWords - 3'(lookup_word_addr_i[1:0]));
  assign next_reach = lookup_span_i > BlockWords - 3'(lookup_word_addr_i[1:0]);

  always_comb begin
    for (int unsigned set = 0; set < Sets; set++) begin
      for (int unsigned way = 0; way < Ways; way++) begin
        next_candidate[set][way] = valid_q[set][way] && entry_q[set][way].counter[1] && next_reach
            && ((set == 0) ? (entry_q[set][way].tag == wrap_tag) : tag_match[set][way])
            && (3'(entry_q[set][way].offset) < next_words);
      end
      next_set_way[set] = next_candidate[set][1] && (!next_candidate[set][0]
          || (entry_q[set][1].offset < entry_q[set][0].offset));
    end
  end

  always_comb begin
    next_hit = '0;
    for (int unsigned set = 0; set < Sets; set++) begin
      next_hit = next_hit | (next_candidate[set] & {Ways{next_set[set]}});
    end
  end

  // RESULT
  typedef struct packed {
    logic [1:0]               offset;
    logic                     call;
    logic                     ret;
    logic [WordAddrWidth-1:0] target;
  } prediction_t;

  prediction_t [Sets-1:0][Ways-1:0] prediction;
  prediction_t lookup_result;
  prediction_t next_result;
  prediction_t result;
  logic first;

  always_comb begin
    for (int unsigned set = 0; set < Sets; set++) begin
      for (int unsigned way = 0; way < Ways; way++) begin
        prediction[set][way] = '{
            offset: entry_q[set][way].offset,
            call: entry_q[set][way].call,
            ret: entry_q[set][way].ret,
            target: entry_q[set][way].target
        };
      end
    end
  end

  always_comb begin
    lookup_result = '0;
    next_result   = '0;
    for (int unsigned set = 0; set < Sets; set++) begin
      lookup_result = lookup_result
          | (prediction[set][lookup_set_way[set]] & {$bits(prediction_t){lookup_set[set]}});
      next_result = next_result
          | (prediction[set][next_set_way[set]] & {$bits(prediction_t){next_set[set]}});
    end
  end

  assign first        = |lookup_hit;
  assign hit_o        = first || (|next_hit);
  assign result       = first ? lookup_result : next_result;
  assign hit_offset_o = result.offset;
  assign target_o     = result.target;
  assign call_o       = result.call;
  assign return_o     = result.ret;

  // TRAINING
  logic [IndexWidth-1:0] update_index;
  logic [TagWidth-1:0] update_tag;
  entry_t [Ways-1:0] update_entry;
  logic [Ways-1:0] update_match;
  logic update_way;
  logic write;
  entry_t write_entry;

  assign update_index = update_i.last_word[4+:IndexWidth];
  assign update_tag   = update_i.last_word[AddrWidth-1-:TagWidth];
  assign update_entry = entry_q[update_index];

  always_comb begin
    for (int unsigned way = 0; way < Ways; way++) begin
      update_match[way] = valid_q[update_index][way] && (update_entry[way].tag == update_tag)
          && (update_entry[way].offset == update_i.last_word[3:2]);
    end
  end

  // Replacement way
  always_comb begin
    if (|update_match) begin
      update_way = update_match[1];
    end else if (!valid_q[update_index][0]) begin
      update_way = 1'b0;
    end else if (!valid_q[update_index][1]) begin
      update_way = 1'b1;
    end else begin
      update_way = victim_q[update_index];
    end
  end

  // INVALIDATE
  // The range is registered first to start the compare over all entries from flops.
  logic inval_q;
  logic [WordAddrWidth-1:0] inval_base_q;
  logic [WordAddrWidth-1:0] inval_limit_q;
  logic [Sets-1:0][Ways-1:0] inval_match;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      inval_q       <= 1'b0;
      inval_base_q  <= '0;
      inval_limit_q <= '0;
    end else begin
      inval_q <= inval_i.valid;
      if (inval_i.valid) begin
        inval_base_q  <= inval_i.base[AddrWidth-1:2];
        inval_limit_q <= inval_i.limit[AddrWidth-1:2];
      end
    end
  end

  always_comb begin
    for (int unsigned set = 0; set < Sets; set++) begin
      for (int unsigned way = 0; way < Ways; way++) begin
        logic [WordAddrWidth-1:0] branch;

        branch = {entry_q[set][way].tag, IndexWidth'(set), entry_q[set][way].offset};
        inval_match[set][way] = inval_q && (branch >= inval_base_q) && (branch <= inval_limit_q);
      end
    end
  end

  // ENTRY UPDATE
  // Training is blocked in a cycle that drops entries, because a written
  // entry would survive the drop.
  always_comb begin
    write_entry = update_entry[update_way];
    write = 1'b0;
    if (update_i.valid && !clear_i && !inval_q) begin
      if (update_i.taken) begin
        write = 1'b1;
        write_entry.call = update_i.is_call;
        write_entry.ret = update_i.is_return;
        write_entry.target = update_i.target[AddrWidth-1:2];
        if (|update_match) begin
          if (write_entry.counter != 2'b11) begin
            write_entry.counter = write_entry.counter + 2'd1;
          end
        end else begin
          write_entry.tag = update_tag;
          write_entry.offset = update_i.last_word[3:2];
          write_entry.counter = CounterWeakTaken;
        end
      end else if (|update_match) begin
        write = 1'b1;
        if (write_entry.counter != 2'b00) begin
          write_entry.counter = write_entry.counter - 2'd1;
        end
      end
    end
  end

  // ENTRY STORAGE
  logic [Sets-1:0][Ways-1:0] clear_match;

  always_comb begin
    for (int unsigned set = 0; set < Sets; set++) begin
      for (int unsigned way = 0; way < Ways; way++) begin
        clear_match[set][way] = clear_i && (region_q[set][way] == clear_region_i);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q  <= '0;
      victim_q <= '0;
    end else begin
      valid_q <= valid_q & ~clear_match & ~inval_match;
      if (write) begin
        valid_q[update_index][update_way] <= 1'b1;
      end
      if (write && !(|update_match)) begin
        victim_q[update_index] <= !update_way;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (write) begin
      entry_q[update_index][update_way]  <= write_entry;
      region_q[update_index][update_way] <= itcm_region(update_i.last_word);
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  initial begin
    assert (Sets == 2 ** IndexWidth)
    else $fatal(1, "mz_btb: entries must be a power of two");
  end

  hit_on_path :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      hit_o |-> 32'(2'(hit_offset_o - lookup_word_addr_i[1:0])) < 32'(lookup_span_i));

  hit_is_first :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      lookup_hit[0] && lookup_hit[1]
      |-> hit_offset_o <= entry_q[lookup_index][0].offset
      && hit_offset_o <= entry_q[lookup_index][1].offset);

  hit_is_one_kind :
  assert property (@(posedge clk_i) disable iff (!rst_ni) hit_o |-> !(call_o && return_o));

  one_match :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(&update_match));

  ways_differ :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      &valid_q[lookup_index]
      |-> entry_q[lookup_index][0].tag != entry_q[lookup_index][1].tag
      || entry_q[lookup_index][0].offset != entry_q[lookup_index][1].offset);

  region_cleared :
  assert property (@(posedge clk_i) disable iff (!rst_ni) clear_i |=> !(|(valid_q & $past(
      clear_match
  ))));

  inval_cleared :
  assert property (@(posedge clk_i) disable iff (!rst_ni) inval_q |=> !(|(valid_q & $past(
      inval_match
  ))));

  taken_is_trained :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      update_i.valid && update_i.taken && !clear_i && !inval_q
      |-> write && write_entry.tag == update_tag && write_entry.offset == update_i.last_word[3:2]
      && write_entry.counter != 2'b00);

  counter_steps :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      write && (|update_match)
      |-> write_entry.counter == update_entry[update_way].counter
      || write_entry.counter == update_entry[update_way].counter + 2'd1
      || write_entry.counter == update_entry[update_way].counter - 2'd1);
`endif

endmodule
