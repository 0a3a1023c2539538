// Fetch queue, a ring of instruction words filled a block at a time.
module mz_fetch_queue #(
    parameter mz_pkg::mz_cfg_t Cfg = mz_pkg::MzDefaultCfg,
    parameter type entry_t = logic,
    localparam int unsigned Depth = Cfg.fetch_queue_words,
    localparam int unsigned BlockWords = mz_pkg::BlockBytes / 4,
    localparam int unsigned ReadWords = mz_pkg::NumSlots,
    localparam int unsigned PtrWidth = $clog2(Depth),
    localparam int unsigned CountWidth = $clog2(Depth + 1),
    localparam int unsigned PushWidth = $clog2(BlockWords + 1),
    localparam int unsigned BlockIdxWidth = $clog2(BlockWords)
) (
    input  logic                    clk_i,
    input  logic                    rst_ni,
    input  logic                    flush_i,
    input  logic   [ PushWidth-1:0] push_count_i,   // words, from entry 0
    input  logic   [ PushWidth-1:0] write_count_i,  // words written, at least push_count_i
    input  entry_t [BlockWords-1:0] push_entry_i,
    input  logic   [           1:0] pop_count_i,
    output logic   [CountWidth-1:0] count_o,
    output entry_t [ ReadWords-1:0] head_o,
    output entry_t [     Depth-1:0] entry_o,
    output logic   [     Depth-1:0] valid_o
);

  logic [PtrWidth-1:0] head_q;
  logic [PtrWidth-1:0] tail_q;
  logic [CountWidth-1:0] count_q;
  entry_t [Depth-1:0] entry_q;

  // POINTERS
  // The pushed count settles late in F2, so the sum for each count is formed
  // first and the count picks one of them.
  logic [PtrWidth-1:0] tail_d;
  logic [CountWidth-1:0] count_d;
  logic [CountWidth-1:0] count_after_pop;

  assign count_after_pop = count_q - CountWidth'(pop_count_i);

  always_comb begin
    tail_d  = '0;
    count_d = '0;
    for (int words = 0; words <= BlockWords; words++) begin
      if (push_count_i == PushWidth'(words)) begin
        tail_d |= tail_q + PtrWidth'(words);
        count_d |= count_after_pop + CountWidth'(words);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_q  <= '0;
      tail_q  <= '0;
      count_q <= '0;
    end else if (flush_i) begin
      head_q  <= '0;
      tail_q  <= '0;
      count_q <= '0;
    end else begin
      head_q  <= head_q + PtrWidth'(pop_count_i);
      tail_q  <= tail_d;
      count_q <= count_d;
    end
  end

  // WORD STORAGE
  for (genvar slot = 0; slot < Depth; slot++) begin : g_entry
    logic [PtrWidth-1:0] offset;
    logic [PtrWidth-1:0] distance;  // from the head, kept to the pointer width
    assign offset   = PtrWidth'(slot) - tail_q;
    assign distance = PtrWidth'(slot) - head_q;

    always_ff @(posedge clk_i) begin
      if (PushWidth'(offset) < write_count_i) begin
        entry_q[slot] <= push_entry_i[offset[BlockIdxWidth-1:0]];
      end
    end

    assign valid_o[slot] = CountWidth'(distance) < count_q;
  end

  // HEAD WORDS
  always_comb begin
    for (int unsigned index = 0; index < ReadWords; index++) begin
      head_o[index] = entry_q[head_q+PtrWidth'(index)];
    end
  end

  assign count_o = count_q;
  assign entry_o = entry_q;

  // ASSERTIONS
`ifndef SYNTHESIS
  initial begin
    assert (Depth == 2 ** PtrWidth)
    else $fatal(1, "mz_fetch_queue: depth must be a power of two");
    assert (Depth >= BlockWords + ReadWords)
    else $fatal(1, "mz_fetch_queue: depth below one block plus one bundle");
  end

  no_overflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !flush_i |-> 32'(count_q) + 32'(push_count_i) - 32'(pop_count_i) <= Depth);

  no_underflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !flush_i |-> CountWidth'(pop_count_i) <= count_q);

  count_in_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) count_q <= CountWidth'(Depth));

  pointers_agree :
  assert property (@(posedge clk_i) disable iff (!rst_ni) tail_q == head_q + PtrWidth'(count_q));
`endif

endmodule
