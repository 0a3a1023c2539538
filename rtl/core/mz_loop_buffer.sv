// Loop buffers: the first eight words of each short loop body, served to F2 in place of a fetch.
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
    input logic [NumLoops-1:0][WordAddrWidth-1:0] loop_last_i,
    input logic                                   clear_all_i,
    input logic [NumLoops-1:0]                    clear_i,       // new start taken in F1

    input logic [NumLoops-1:0] setup_i,  // set-up landing in F2

    // F1 choice, from registers only
    input  logic [WordAddrWidth-1:0]       f1_word_addr_i,
    input  logic                           f2_valid_i,
    input  logic [WordAddrWidth-1:0]       f2_word_addr_i,
    input  logic [    PushWidth-1:0]       f2_count_i,
    input  logic [     NumLoops-1:0]       block_i,         // that buffer starts again this cycle
    output logic                           use_o,
    output logic                           use_loop_o,
    output logic [    SlotWidth-1:0]       use_slot_o,
    output logic [    PushWidth-1:0]       use_span_o,
    output logic [   BlockWords-1:0][31:0] use_word_o,
    output logic                           use_held_o,      // every word is already in the buffer

    // Fill from every block that lands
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

  logic [NumLoops-1:0][BufferWords-1:0][31:0] word_q;
  logic [NumLoops-1:0][BufferWords-1:0] present_q;

  // BODY SIZE
  // Only bodies of at most eight words run from the buffer.
  word_addr_t [NumLoops-1:0] body_words;
  logic [NumLoops-1:0] short_body;

  always_comb begin
    for (int n = 0; n < NumLoops; n++) begin
      body_words[n] = loop_last_i[n] - loop_start_i[n] + word_addr_t'(1);
      short_body[n] = loop_valid_i[n] && (loop_last_i[n] - loop_start_i[n] < word_addr_t'(BufferWords));
    end
  end

  // FILL STAGE
  // A landing block is registered first and written one cycle later, so the
  // buffer write starts from flops. The F2 read takes words from this stage
  // where the buffer does not hold them yet.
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
      if (fill_i) begin
        fill_addr_q <= f2_word_addr_i;
        for (int k = 0; k < BlockWords; k++) begin
          fill_ok_q[k] <= (PushWidth'(k) < f2_count_i) && !fill_fault_i[k];
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (fill_i) begin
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
  // does not land cancels this request too.
  word_addr_t [NumLoops-1:0] position;
  logic [NumLoops-1:0] in_body;
  logic [NumLoops-1:0][PushWidth-1:0] span;
  logic [NumLoops-1:0] ready;

  always_comb begin
    for (int n = 0; n < NumLoops; n++) begin
      position[n] = f1_word_addr_i - loop_start_i[n];
      in_body[n]  = short_body[n] && (position[n] < body_words[n]);
      if (body_words[n] - position[n] < word_addr_t'(BlockWords)) begin
        span[n] = PushWidth'(body_words[n] - position[n]);
      end else begin
        span[n] = PushWidth'(BlockWords);
      end
      ready[n] = in_body[n] && !block_i[n];
      for (int k = 0; k < BlockWords; k++) begin
        word_addr_t addr;
        logic in_f2;

        addr  = f1_word_addr_i + word_addr_t'(k);
        in_f2 = f2_valid_i && (addr - f2_word_addr_i < word_addr_t'(f2_count_i));
        if (PushWidth'(k) < span[n] && !present_q[n][position[n][SlotWidth-1:0]+SlotWidth'(k)]
            && !in_f2 && !staged(
                addr, fill_valid_q, fill_addr_q, fill_ok_q
            )) begin
          ready[n] = 1'b0;
        end
      end
    end
  end

  assign use_o = ready[0] || ready[1];
  assign use_loop_o = !ready[0];
  assign use_slot_o = position[use_loop_o][SlotWidth-1:0];
  assign use_span_o = span[use_loop_o];

  always_comb begin
    use_held_o = 1'b1;
    for (int k = 0; k < BlockWords; k++) begin
      use_word_o[k] = word_q[use_loop_o][use_slot_o+SlotWidth'(k)];
      if (PushWidth'(k) < use_span_o && !present_q[use_loop_o][use_slot_o+SlotWidth'(k)]) begin
        use_held_o = 1'b0;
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
            && (distance < body_words[n]);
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
  always_comb begin
    read_ok_o = 1'b1;
    for (int k = 0; k < BlockWords; k++) begin
      word_addr_t addr;
      logic [1:0] index;

      addr = loop_start_i[read_loop_i] + word_addr_t'(read_slot_i) + word_addr_t'(k);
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
