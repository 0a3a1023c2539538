// Loop buffers that serve short loop bodies to F2 in place of a fetch.
module mz_loop_buffer #(
    // verilator lint_off UNUSEDPARAM
    // Every unit takes the configuration, although this one has no option.
    parameter mz_pkg::mz_cfg_t Cfg = mz_pkg::MzDefaultCfg,
    // verilator lint_on UNUSEDPARAM
    localparam int unsigned BlockWords = mz_pkg::BlockBytes / 4,
    localparam int unsigned PushWidth = $clog2(BlockWords + 1),
    localparam int unsigned WordAddrWidth = mz_pkg::AddrWidth - 2,
    localparam int unsigned NumLoops = 2,
    localparam int unsigned BufferWords = 8,
    localparam int unsigned SlotWidth = $clog2(BufferWords)
) (
    input logic clk_i,
    // The assertions sample rst_ni in disable iff, which Verilator counts as a
    // synchronous use. No flop is built from it.
    // verilator lint_off SYNCASYNCNET
    input logic rst_ni,
    // verilator lint_on SYNCASYNCNET

    // Loop state
    input logic [NumLoops-1:0]                    loop_valid_i,
    input logic [NumLoops-1:0][WordAddrWidth-1:0] loop_start_i,
    input logic [NumLoops-1:0]                    loop_short_i,   // at most eight body words
    input logic [NumLoops-1:0][    SlotWidth-1:0] loop_length_i,  // body words minus one
    input logic                                   clear_all_i,
    input logic [NumLoops-1:0]                    clear_i,        // new start taken in F1

    input logic [NumLoops-1:0] setup_i,  // set-up landing in F2

    // F1 choice, from registers only
    input  logic [WordAddrWidth-1:0] f1_word_addr_i,
    input  logic                     f2_valid_i,
    input  logic [WordAddrWidth-1:0] f2_word_addr_i,
    input  logic [    PushWidth-1:0] f2_count_i,
    input  logic [     NumLoops-1:0] block_i,         // that buffer starts again this cycle
    output logic                     use_o,
    output logic                     use_loop_o,
    output logic [    SlotWidth-1:0] use_slot_o,
    output logic [    PushWidth-1:0] use_span_o,

    // Both buffers at the F1 address
    output logic [NumLoops-1:0][BlockWords-1:0][31:0] view_word_o,
    output logic [NumLoops-1:0]                       view_held_o,  // every word is in the buffer

    // Fill from each landing block
    input logic                        fill_i,
    input logic [BlockWords-1:0][31:0] fill_word_i,  // from the entry word on
    input logic [BlockWords-1:0]       fill_fault_i,

    // F2 read
    input  logic                        read_loop_i,
    input  logic [ SlotWidth-1:0]       read_slot_i,
    input  logic [ PushWidth-1:0]       read_span_i,
    output logic [BlockWords-1:0][31:0] read_word_o,
    output logic                        read_ok_o
);

  typedef logic [WordAddrWidth-1:0] word_addr_t;
  typedef logic [WordAddrWidth-3:0] block_addr_t;
  typedef logic [4:0] distance_t;  // two's complement words

  // BUFFER WORDS
  logic [NumLoops-1:0][BufferWords-1:0][31:0] word_q;
  logic [NumLoops-1:0][BufferWords-1:0] present_q;

  // BODY SIZE
  logic [NumLoops-1:0][SlotWidth:0] body_words;
  logic [NumLoops-1:0] short_body;

  always_comb begin
    for (int n = 0; n < NumLoops; n++) begin
      body_words[n] = {1'b0, loop_length_i[n]} + (SlotWidth + 1)'(1);
      short_body[n] = loop_valid_i[n] && loop_short_i[n];
    end
  end

  // FILL STAGE
  // A landing block is registered first and written one cycle later, to
  // start the buffer write from flops. The F2 read takes words from this stage
  // where the buffer does not hold them yet. The stage loads every F2 block
  // and only its valid bit waits for the landing, which settles late.
  logic fill_valid_q;
  word_addr_t fill_addr_q;
  logic [BlockWords-1:0][31:0] fill_word_q;
  logic [BlockWords-1:0] fill_ok_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fill_valid_q <= 1'b0;
      fill_addr_q  <= '0;
      fill_ok_q    <= '0;
    end else begin
      fill_valid_q <= fill_i && !clear_all_i;
      if (f2_valid_i) begin
        fill_addr_q <= f2_word_addr_i;
        for (int k = 0; k < BlockWords; k++) begin
          fill_ok_q[k] <= (PushWidth'(k) < f2_count_i) && !fill_fault_i[k];
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (f2_valid_i) begin
      fill_word_q <= fill_word_i;
    end
  end

  function automatic logic staged(input word_addr_t addr, input logic valid, input word_addr_t base,
                                  input logic [BlockWords-1:0] ok);
    word_addr_t distance;

    distance = addr - base;
    return valid && (distance < word_addr_t'(BlockWords)) && ok[distance[1:0]];
  endfunction

  // F1 CHOICE
  // A word counts as held when it is in the buffer, in the fill stage or in
  // the block now in F2, which lands before the buffer is read. A block that
  // does not land cancels this request too. The F1 address is compared by
  // block, and positions come from the low bits, because this choice feeds
  // the F1 lookups and the loop state in the same cycle.
  function automatic distance_t block_distance(input word_addr_t addr, input word_addr_t base);
    block_addr_t addr_block;
    block_addr_t base_block;
    distance_t   low;

    addr_block = addr[WordAddrWidth-1:2];
    base_block = base[WordAddrWidth-1:2];
    low = distance_t'(addr[1:0]) - distance_t'(base[1:0]);
    if (addr_block == base_block) begin
      return low;
    end else if (addr_block == base_block + block_addr_t'(1)) begin
      return low + distance_t'(BlockWords);
    end else if (addr_block + block_addr_t'(1) == base_block) begin
      return low - distance_t'(BlockWords);
    end
    return distance_t'(-16);  // out of reach of every word of a group
  endfunction

  function automatic logic in_range(input distance_t distance, input logic [PushWidth-1:0] count);
    return !distance[4] && (distance[3:0] < 4'(count));
  endfunction

  logic [WordAddrWidth-4:0] f1_high;
  logic [NumLoops-1:0] near;
  logic [NumLoops-1:0][SlotWidth-1:0] position;
  logic [NumLoops-1:0] in_body;
  logic [NumLoops-1:0][SlotWidth:0] rest;
  logic [NumLoops-1:0][PushWidth-1:0] span;
  logic [NumLoops-1:0] ready;
  distance_t f2_distance;
  distance_t fill_distance;
  logic [BlockWords-1:0] in_f2;
  logic [BlockWords-1:0] in_fill;

  assign f1_high = f1_word_addr_i[WordAddrWidth-1:SlotWidth];
  assign f2_distance = block_distance(f1_word_addr_i, f2_word_addr_i);
  assign fill_distance = block_distance(f1_word_addr_i, fill_addr_q);

  always_comb begin
    for (int k = 0; k < BlockWords; k++) begin
      distance_t f2_word_distance;
      distance_t fill_word_distance;

      f2_word_distance = f2_distance + distance_t'(k);
      fill_word_distance = fill_distance + distance_t'(k);
      in_f2[k] = f2_valid_i && in_range(f2_word_distance, f2_count_i);
      in_fill[k] = fill_valid_q && in_range(fill_word_distance, PushWidth'(BlockWords)) &&
          fill_ok_q[fill_word_distance[1:0]];
    end
  end

  always_comb begin
    for (int n = 0; n < NumLoops; n++) begin
      logic [WordAddrWidth-4:0] start_high;
      logic [SlotWidth-1:0] start_low;

      start_high = loop_start_i[n][WordAddrWidth-1:SlotWidth];
      start_low = loop_start_i[n][SlotWidth-1:0];
      position[n] = f1_word_addr_i[SlotWidth-1:0] - start_low;
      near[n] = ((f1_high == start_high) && (f1_word_addr_i[SlotWidth-1:0] >= start_low))
          || ((f1_high == start_high + (WordAddrWidth - 3)'(1))
          && (f1_word_addr_i[SlotWidth-1:0] < start_low));
      in_body[n] = short_body[n] && near[n] && (position[n] <= loop_length_i[n]);
      rest[n] = body_words[n] - {1'b0, position[n]};
      span[n] = (rest[n] < (SlotWidth + 1)'(BlockWords)) ? PushWidth'(rest[n])
                                                          : PushWidth'(BlockWords);
      ready[n] = in_body[n] && !block_i[n];
      for (int k = 0; k < BlockWords; k++) begin
        if (PushWidth'(k) < span[n] && !present_q[n][position[n]+SlotWidth'(k)]
            && !in_f2[k] && !in_fill[k]) begin
          ready[n] = 1'b0;
        end
      end
    end
  end

  assign use_o = ready[0] || ready[1];
  assign use_loop_o = !ready[0];
  assign use_slot_o = position[use_loop_o];
  assign use_span_o = span[use_loop_o];

  // Both buffers are read, each at its position, to find a set-up among the
  // words before the buffer is chosen.
  always_comb begin
    for (int n = 0; n < NumLoops; n++) begin
      view_held_o[n] = 1'b1;
      for (int k = 0; k < BlockWords; k++) begin
        view_word_o[n][k] = word_q[n][position[n]+SlotWidth'(k)];
        if (PushWidth'(k) < span[n] && !present_q[n][position[n]+SlotWidth'(k)]) begin
          view_held_o[n] = 1'b0;
        end
      end
    end
  end

  // FILL
  // A set-up clears the buffer of its loop at once, and the fill stage then
  // writes the words that lie in the new body, since the start has moved.
  logic [NumLoops-1:0][BlockWords-1:0] fill_hit;
  logic [NumLoops-1:0][BlockWords-1:0][SlotWidth-1:0] fill_slot;

  always_comb begin
    for (int n = 0; n < NumLoops; n++) begin
      for (int k = 0; k < BlockWords; k++) begin
        word_addr_t distance;

        distance = fill_addr_q + word_addr_t'(k) - loop_start_i[n];
        fill_slot[n][k] = distance[SlotWidth-1:0];
        fill_hit[n][k] = fill_valid_q && fill_ok_q[k] && short_body[n]
            && (distance < word_addr_t'(body_words[n]));
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      present_q <= '0;
    end else begin
      for (int n = 0; n < NumLoops; n++) begin
        if (clear_all_i || clear_i[n] || setup_i[n]) begin
          present_q[n] <= '0;
        end else begin
          for (int k = 0; k < BlockWords; k++) begin
            if (fill_hit[n][k]) begin
              present_q[n][fill_slot[n][k]] <= 1'b1;
            end
          end
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int n = 0; n < NumLoops; n++) begin
      for (int k = 0; k < BlockWords; k++) begin
        if (fill_hit[n][k]) begin
          word_q[n][fill_slot[n][k]] <= fill_word_q[k];
        end
      end
    end
  end

  // F2 READ
  // The group starts at the F2 address, which is the loop start plus the
  // slot. It is taken from the F2 register to keep the start and its adder
  // off the path into the F2 predecode.
  always_comb begin
    read_ok_o = 1'b1;
    for (int k = 0; k < BlockWords; k++) begin
      word_addr_t addr;
      logic [1:0] index;

      addr = f2_word_addr_i + word_addr_t'(k);
      index = 2'(addr - fill_addr_q);
      read_word_o[k] = word_q[read_loop_i][read_slot_i+SlotWidth'(k)];
      if (!present_q[read_loop_i][read_slot_i+SlotWidth'(k)]) begin
        read_word_o[k] = fill_word_q[index];
        if (PushWidth'(k) < read_span_i && !staged(
                addr, fill_valid_q, fill_addr_q, fill_ok_q
            )) begin
          read_ok_o = 1'b0;
        end
      end
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  use_inside_body :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      use_o |-> use_span_o != '0 && 32'(use_slot_o) + 32'(use_span_o) <= BufferWords);
`endif

endmodule
