// F2 predecode of loop set-ups, which also forms the stale check and the self mark.
module mz_loop_predecode #(
    // verilator lint_off UNUSEDPARAM
    // Every unit takes the configuration, although this one has no option.
    parameter mz_pkg::mz_cfg_t Cfg = mz_pkg::MzDefaultCfg,
    // verilator lint_on UNUSEDPARAM
    localparam int unsigned BlockWords = mz_pkg::BlockBytes / 4,
    localparam int unsigned PushWidth = $clog2(BlockWords + 1),
    localparam int unsigned WordAddrWidth = mz_pkg::AddrWidth - 2,
    localparam int unsigned NumLoops = 2,
    localparam int unsigned LoopCountWidth = 10
) (
    // Only the assertions read the clock and the reset.
    input logic clk_i,
    input logic rst_ni,

    // Loop state at F1
    input logic [NumLoops-1:0]                     loop_valid_i,
    input logic [NumLoops-1:0]                     loop_known_i,
    input logic [NumLoops-1:0][LoopCountWidth-1:0] loop_count_i,
    input logic [NumLoops-1:0][ WordAddrWidth-1:0] loop_start_i,
    input logic [NumLoops-1:0][ WordAddrWidth-1:0] loop_last_i,

    // F2 block
    input logic                           land_i,
    input logic [WordAddrWidth-1:0]       block_word_addr_i,  // entry word of the block
    input logic [   BlockWords-1:0][31:0] word_i,             // from the entry word on
    input logic [   BlockWords-1:0][31:0] data_i,             // the same before fault marking
    input logic [   BlockWords-1:0]       fault_i,
    input logic [    PushWidth-1:0]       count_i,
    input logic                           marked_i,
    input logic [              1:0]       mark_index_i,       // from the entry word
    input logic                           mark_loop_i,        // the mark is a back edge
    input logic [     NumLoops-1:0]       stale_i,            // looked up before a set-up
    input logic [     NumLoops-1:0]       applied_i,          // set-up taken in F1

    // Set-up found in the block
    output logic [NumLoops-1:0]                     found_o,           // before land_i
    output logic [NumLoops-1:0][              12:0] found_length_o,
    output logic [NumLoops-1:0]                     new_valid_o,
    output logic [NumLoops-1:0]                     new_known_o,
    output logic [NumLoops-1:0][LoopCountWidth-1:0] new_count_o,
    output logic [NumLoops-1:0][LoopCountWidth-1:0] new_count_less_o,  // after a first edge
    output logic [NumLoops-1:0][ WordAddrWidth-1:0] new_start_o,
    output logic [NumLoops-1:0][ WordAddrWidth-1:0] new_last_o,
    output logic [NumLoops-1:0]                     buffer_setup_o,
    output logic [NumLoops-1:0]                     write_setup_o,

    // Self mark
    output logic [     NumLoops-1:0] stale_candidate_o,
    output logic                     self_mark_o,
    output logic [              1:0] self_index_o,       // from the entry word
    output logic [WordAddrWidth-1:0] self_target_o,
    output logic                     self_loop_o
);

  localparam int unsigned BitE = 30;

  import mz_fetch_pkg::is_loop_setup;

  typedef logic [WordAddrWidth-1:0] word_addr_t;
  typedef logic [LoopCountWidth-1:0] count_t;

  // SET-UP WORDS
  // A LOOP word sits in slot 2. It is the last word of its bundle, and the
  // body starts at the next word. A word that only looks like one costs a
  // wrong prediction, which EX2 repairs.
  logic [BlockWords-1:0] is_setup;  // before land_i
  logic [NumLoops-1:0][BlockWords-1:0] setup_of;
  logic [NumLoops-1:0][BlockWords-1:0] chosen;  // the last set-up of the loop
  logic [NumLoops-1:0] found;  // before land_i
  logic [NumLoops-1:0][1:0] found_index;
  logic [NumLoops-1:0][12:0] found_length;
  logic [NumLoops-1:0][10:0] found_count_field;
  logic [NumLoops-1:0] new_valid;
  logic [NumLoops-1:0] new_known;
  count_t [NumLoops-1:0] new_count;
  count_t [NumLoops-1:0] new_count_less;
  word_addr_t [NumLoops-1:0] new_start;
  word_addr_t [NumLoops-1:0] new_last;
  logic [BlockWords-1:0][2:0] word_edge;
  logic [NumLoops-1:0][2:0] found_edge;
  logic [BlockWords-1:0] word_self;  // set-up whose first back edge is marked here
  logic [NumLoops-1:0] found_self;
  logic [NumLoops-1:0] stale_self;
  logic [NumLoops-1:0][2:0] edge_index;  // only read where it lies in the block
  word_addr_t [NumLoops-1:0] stale_distance;
  logic [NumLoops-1:0] stale_base;
  logic [NumLoops-1:0] setup_up_to;  // a set-up at or before the stale word
  logic [NumLoops-1:0] setup_after;
  logic [NumLoops-1:0] chosen_up_to;  // the chosen set-up lies at or before it
  logic [NumLoops-1:0] self_up_to;
  logic [NumLoops-1:0] stale_candidate;
  logic [NumLoops-1:0] self_candidate;  // before land_i
  word_addr_t [NumLoops-1:0] self_start;
  logic self_loop;
  logic [NumLoops-1:0] write_setup;
  word_addr_t [BlockWords-1:0] land_start;  // as if word k set a loop up
  word_addr_t [BlockWords-1:0] land_last;
  count_t [BlockWords-1:0] land_count_less;  // immediate count after a first edge
  word_addr_t [BlockWords-1:0] land_base;  // the word itself
  word_addr_t [BlockWords-1:0] land_base_high;
  logic [BlockWords-1:0][13:0] land_low;

  // ARITHMETIC ON THE RESPONSE
  // ABC maps without the port delays and builds a plain add from the
  // response as a ripple chain, so the adds that take response bits are
  // written as a prefix adder and a zero test.
  function automatic logic [13:0] add_length(input logic [12:0] base, input logic [12:0] length);
    logic [12:0] carry;
    logic [12:0] propagate;
    logic [13:0] sum;

    carry = base & length;
    propagate = base ^ length;
    for (int level = 0; level < 4; level++) begin
      for (int i = 12; i >= (1 << level); i--) begin
        carry[i] = carry[i] || (propagate[i] && carry[i-(1<<level)]);
        propagate[i] = propagate[i] && propagate[i-(1<<level)];
      end
    end
    sum[0] = base[0] ^ length[0];
    for (int i = 1; i < 13; i++) begin
      sum[i] = base[i] ^ length[i] ^ carry[i-1];
    end
    sum[13] = carry[12];
    return sum;
  endfunction

  function automatic count_t decrement(input count_t value);
    count_t result;
    logic   zero_below;

    for (int i = 0; i < LoopCountWidth; i++) begin
      zero_below = 1'b1;
      for (int j = 0; j < i; j++) begin
        zero_below = zero_below && !value[j];
      end
      result[i] = value[i] ^ zero_below;
    end
    return result;
  endfunction

  // A back edge at block word e is possible when the word has E, lies in
  // the block and is not behind the F1 mark.
  function automatic logic mark_allows(input logic [2:0] index);
    return !marked_i || (index < {1'b0, mark_index_i})
        || (mark_loop_i && (index == {1'b0, mark_index_i}));
  endfunction

  // The words are decoded before a faulting word is replaced by a NOP with E,
  // which is no set-up. Only the E bits follow the replacement.
  logic [BlockWords-1:0] word_end;
  logic [BlockWords-1:0] edge_ok;

  always_comb begin
    for (int e = 0; e < BlockWords; e++) begin
      word_end[e] = data_i[e][BitE] || fault_i[e];
      edge_ok[e]  = (PushWidth'(e) < count_i) && mark_allows(3'(e)) && word_end[e];
    end
  end

  // The self mark is decided for every word in parallel, and only then is
  // the set-up word chosen. A first back edge in this block lies at most
  // three words after its set-up, so the low two length bits pick the word
  // where the others are zero. Every gate with land_i is left to the end
  // because the E check of the F2 mark settles late.
  always_comb begin
    for (int k = 0; k < BlockWords; k++) begin
      word_edge[k] = 3'(k) + {1'b0, data_i[k][1:0]};
      word_self[k] = 1'b0;
      for (int e = k; e < BlockWords; e++) begin
        if (data_i[k][1:0] == 2'(e - k)) begin
          word_self[k] = edge_ok[e];
        end
      end
      word_self[k] = word_self[k] && (data_i[k][12:2] == '0)
          && (!data_i[k][23] || (data_i[k][22:14] != '0));
      is_setup[k] = (PushWidth'(k) < count_i) && !fault_i[k] && is_loop_setup(data_i[k]);
      land_start[k] = block_word_addr_i + word_addr_t'(k) + word_addr_t'(1);
      land_base[k] = block_word_addr_i + word_addr_t'(k);
      land_base_high[k] = {land_base[k][WordAddrWidth-1:13], 13'd0};
      land_low[k] = add_length(land_base[k][12:0], data_i[k][12:0]);
      land_last[k] = land_low[k][13] ? land_base_high[k] + word_addr_t'(1 << 13) : land_base_high[k];
      land_last[k][12:0] = land_low[k][12:0];
      land_count_less[k] = decrement(data_i[k][22:13]);
    end
  end

  // The last set-up of each loop in the block wins
  always_comb begin
    for (int n = 0; n < NumLoops; n++) begin
      for (int k = 0; k < BlockWords; k++) begin
        setup_of[n][k] = is_setup[k] && (data_i[k][24] == n[0]);
      end
      for (int k = 0; k < BlockWords; k++) begin
        chosen[n][k] = setup_of[n][k];
        for (int j = k + 1; j < BlockWords; j++) begin
          if (setup_of[n][j]) begin
            chosen[n][k] = 1'b0;
          end
        end
      end
      found[n] = |setup_of[n];
      found_index[n] = '0;
      found_edge[n] = '0;
      found_self[n] = 1'b0;
      found_length[n] = '0;
      found_count_field[n] = '0;
      new_start[n] = '0;
      new_last[n] = '0;
      for (int k = 0; k < BlockWords; k++) begin
        found_index[n] |= 2'(k) & {2{chosen[n][k]}};
        found_edge[n] |= word_edge[k] & {3{chosen[n][k]}};
        found_self[n] |= word_self[k] && chosen[n][k];
        found_length[n] |= data_i[k][12:0] & {13{chosen[n][k]}};
        found_count_field[n] |= data_i[k][23:13] & {11{chosen[n][k]}};
        new_start[n] |= land_start[k] & {WordAddrWidth{chosen[n][k]}};
        new_last[n] |= land_last[k] & {WordAddrWidth{chosen[n][k]}};
      end

      new_known[n] = found_count_field[n][10];
      new_count[n] = new_known[n] ? found_count_field[n][9:0] : '0;
      new_valid[n] = !(new_known[n] && (new_count[n] == '0));
      new_count_less[n] = '1;
      if (new_known[n]) begin
        new_count_less[n] = '0;
        for (int k = 0; k < BlockWords; k++) begin
          new_count_less[n] |= land_count_less[k] & {LoopCountWidth{chosen[n][k]}};
        end
      end
    end
  end

  // STALE CHECK
  // A block that F1 looked up while a set-up of loop n landed is checked
  // here against the new state to save F1 a second fetch of it. A set-up of
  // the same loop in this block ahead of the back edge replaces the check.
  always_comb begin
    for (int n = 0; n < NumLoops; n++) begin
      stale_distance[n] = loop_last_i[n] - block_word_addr_i;
      stale_base[n] = stale_i[n] && loop_valid_i[n]
          && (!loop_known_i[n] || (loop_count_i[n] != count_t'(1)))
          && (stale_distance[n] < word_addr_t'(BlockWords));
      setup_up_to[n] = 1'b0;
      setup_after[n] = 1'b0;
      chosen_up_to[n] = 1'b0;
      self_up_to[n] = 1'b0;
      stale_self[n] = 1'b0;
      for (int k = 0; k < BlockWords; k++) begin
        if (2'(k) <= stale_distance[n][1:0]) begin
          setup_up_to[n]  = setup_up_to[n] || setup_of[n][k];
          chosen_up_to[n] = chosen_up_to[n] || chosen[n][k];
          self_up_to[n]   = self_up_to[n] || (chosen[n][k] && word_self[k]);
        end else begin
          setup_after[n] = setup_after[n] || setup_of[n][k];
        end
        if (stale_distance[n][1:0] == 2'(k)) begin
          stale_self[n] = edge_ok[k];
        end
      end
      stale_candidate[n] = stale_base[n] && (applied_i[n] || !setup_up_to[n] || setup_after[n]);

      edge_index[n] = stale_candidate[n] ? {1'b0, stale_distance[n][1:0]} : found_edge[n];
      self_start[n] = stale_candidate[n] ? loop_start_i[n] : new_start[n];

      // The same choice as stale_candidate, written out so that the self mark
      // does not wait for the compare of the stale word with the set-up.
      if (!stale_base[n]) begin
        self_candidate[n] = !applied_i[n] && found_self[n];
      end else if (applied_i[n]) begin
        self_candidate[n] = stale_self[n];
      end else begin
        self_candidate[n] = self_up_to[n] || (!chosen_up_to[n] && stale_self[n]);
      end
    end
  end

  assign self_loop = !self_candidate[0] || (self_candidate[1] && (edge_index[1] < edge_index[0]));
  assign self_mark_o = land_i && (|self_candidate);
  assign self_index_o = edge_index[self_loop][1:0];
  assign self_target_o = self_start[self_loop];
  assign self_loop_o = self_loop;
  assign stale_candidate_o = stale_candidate;

  // A set-up behind the self mark is not pushed and is not taken either.
  // One that F1 already took still starts its buffer again here.
  logic [NumLoops-1:0] buffer_setup;
  logic [NumLoops-1:0][NumLoops-1:0] before_edge;  // set-up of n before the edge of m

  always_comb begin
    for (int n = 0; n < NumLoops; n++) begin
      for (int m = 0; m < NumLoops; m++) begin
        before_edge[n][m] = {1'b0, found_index[n]} < edge_index[m];
      end
      buffer_setup[n] = land_i && found[n] && (!(|self_candidate) || before_edge[n][self_loop]);
      write_setup[n]  = buffer_setup[n] && !applied_i[n];
    end
  end

  // OUTPUTS
  assign found_o = found;
  assign found_length_o = found_length;
  assign new_valid_o = new_valid;
  assign new_known_o = new_known;
  assign new_count_o = new_count;
  assign new_count_less_o = new_count_less;
  assign new_start_o = new_start;
  assign new_last_o = new_last;
  assign buffer_setup_o = buffer_setup;
  assign write_setup_o = write_setup;

  // ASSERTIONS
`ifndef SYNTHESIS
  self_mark_ends_bundle :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      self_mark_o |-> word_i[self_index_o][BitE]);

  self_mark_after_setup :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      self_mark_o |-> PushWidth'(self_index_o) < count_i);
`endif

endmodule
