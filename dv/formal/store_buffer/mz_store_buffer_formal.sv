// Checks mz_store_buffer for order, loss and duplication, and its forwarding.
module mz_store_buffer_formal
  import mz_pkg::*;
#(
    parameter int unsigned Entries = 8,
    parameter int unsigned NumLookups = 4,
    parameter int unsigned ByteBits = 8,  // data bits driven per byte, the rest are zero
    parameter int unsigned StimulusWidth = 224
) (
    input  logic                     clk_i,
    input  logic                     rst_ni,
    input  logic [StimulusWidth-1:0] stimulus_i,
    output logic                     checked_o
);

  localparam int unsigned RowBytes = DwordWidth / 8;
  localparam int unsigned RowAddrWidth = AddrWidth - $clog2(RowBytes);
  localparam int unsigned CountWidth = $clog2(Entries + 1);
  localparam int unsigned PushRowBits = 2;
  localparam int unsigned LookupRowBits = 3;

  typedef logic [RowAddrWidth-1:0] row_t;
  typedef logic [RowBytes-1:0] mask_t;
  typedef logic [CountWidth-1:0] count_t;

  function automatic mz_cfg_t sized_cfg();
    mz_cfg_t cfg;
    cfg = MzDefaultCfg;
    cfg.store_buffer_entries = Entries;
    return cfg;
  endfunction

  localparam mz_cfg_t Cfg = sized_cfg();

  // STIMULUS FIELDS
  localparam int unsigned PushBit = 0;
  localparam int unsigned DoneBit = 2;
  localparam int unsigned CregBit = 6;
  localparam int unsigned DramBit = 8;
  localparam int unsigned RowBit = 10;
  localparam int unsigned MaskBit = RowBit + NumMemSlots * PushRowBits;
  localparam int unsigned DataBit = MaskBit + NumMemSlots * RowBytes;
  localparam int unsigned LookupBit = DataBit + NumMemSlots * RowBytes * ByteBits;
  localparam int unsigned UsedBits = LookupBit + NumLookups * LookupRowBits;

  if (UsedBits > StimulusWidth) begin : g_width_check
    $error("mz_store_buffer_formal: StimulusWidth is too small");
  end

  // PUSHES
  // Pushes are limited to the free entries and removals to held entries.
  // Entry 1 is removed alone only when its row differs from entry 0, as the
  // LSU does, which keeps the stores to one row in order.
  count_t                   count_q;
  count_t                   removed;
  count_t                   kept;
  logic   [NumMemSlots-1:0] push;
  logic   [NumMemSlots-1:0] push_creg;
  logic   [NumMemSlots-1:0] push_dram;
  row_t   [NumMemSlots-1:0] push_row;
  dword_t [NumMemSlots-1:0] push_data;
  mask_t  [NumMemSlots-1:0] push_mask;
  logic   [NumMemSlots-1:0] done;
  logic   [NumMemSlots-1:0] head_valid;
  logic   [NumMemSlots-1:0] head_creg;
  logic   [NumMemSlots-1:0] head_dram;
  row_t   [NumMemSlots-1:0] head_row;
  dword_t [NumMemSlots-1:0] head_data;
  mask_t  [NumMemSlots-1:0] head_mask;
  count_t                   count;
  count_t                   dram_count;
  row_t   [ NumLookups-1:0] lookup_row;
  mask_t  [ NumLookups-1:0] lookup_hit;
  dword_t [ NumLookups-1:0] lookup_data;

  always_comb begin
    for (int s = 0; s < NumMemSlots; s++) begin
      push_creg[s] = stimulus_i[CregBit+s];
      push_dram[s] = stimulus_i[DramBit+s];
      push_row[s]  = row_t'(stimulus_i[RowBit+s*PushRowBits+:PushRowBits]);
      push_mask[s] = stimulus_i[MaskBit+s*RowBytes+:RowBytes];
      if (push_mask[s] == '0) begin
        push_mask[s] = mask_t'(1);
      end
      push_data[s] = '0;
      for (int b = 0; b < RowBytes; b++) begin
        push_data[s][b*8+:ByteBits] = stimulus_i[DataBit+(s*RowBytes+b)*ByteBits+:ByteBits];
      end
    end
    for (int l = 0; l < NumLookups; l++) begin
      lookup_row[l] = row_t'(stimulus_i[LookupBit+l*LookupRowBits+:LookupRowBits]);
    end

    done[0] = stimulus_i[DoneBit] && count_q >= count_t'(1);
    done[1] = stimulus_i[DoneBit+1] && count_q >= count_t'(2) &&
        (done[0] || head_row[0] != head_row[1]);
    removed = count_t'(done[0]) + count_t'(done[1]);
    kept = count_q - removed;

    push[0] = stimulus_i[PushBit] && kept < count_t'(Entries);
    push[1] = stimulus_i[PushBit+1] && kept + count_t'(push[0]) < count_t'(Entries);
  end

  mz_store_buffer #(
      .Cfg       (Cfg),
      .NumLookups(NumLookups)
  ) u_buffer (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .push_i       (push),
      .push_creg_i  (push_creg),
      .push_dram_i  (push_dram),
      .push_row_i   (push_row),
      .push_data_i  (push_data),
      .push_mask_i  (push_mask),
      .head_valid_o (head_valid),
      .head_creg_o  (head_creg),
      .head_dram_o  (head_dram),
      .head_row_o   (head_row),
      .head_data_o  (head_data),
      .head_mask_o  (head_mask),
      .head_done_i  (done),
      .count_o      (count),
      .dram_count_o (dram_count),
      .lookup_row_i (lookup_row),
      .lookup_hit_o (lookup_hit),
      .lookup_data_o(lookup_data)
  );

  // REFERENCE QUEUE
  // The harness keeps its own copy of the held stores, oldest first, and
  // compares the heads, the count and every lookup with it.
  typedef struct packed {
    logic   creg;
    logic   dram;
    row_t   row;
    dword_t data;
    mask_t  mask;
  } store_t;

  store_t [Entries-1:0] store_q;
  store_t [Entries-1:0] store_next;
  count_t               dram_count_q;

  always_comb begin
    int unsigned held;
    store_next = store_q;
    held = 0;
    for (int i = 0; i < Entries; i++) begin
      if (count_q > count_t'(i) && !(i < NumMemSlots && done[i])) begin
        store_next[held] = store_q[i];
        held++;
      end
    end
    for (int s = 0; s < NumMemSlots; s++) begin
      if (push[s] && held < Entries) begin
        store_next[held] = '{
            creg: push_creg[s],
            dram: push_dram[s],
            row: push_row[s],
            data: push_data[s],
            mask: push_mask[s]
        };
        held++;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q      <= '0;
      dram_count_q <= '0;
      store_q      <= '0;
    end else begin
      count_q <= kept + count_t'(push[0]) + count_t'(push[1]);
      dram_count_q <= dram_count_q + count_t'(push[0] && push_dram[0]) +
          count_t'(push[1] && push_dram[1]) - count_t'(done[0] && store_q[0].dram) -
          count_t'(done[1] && store_q[1].dram);
      store_q <= store_next;
    end
  end

  // EXPECTED RESULTS
  // For each byte the youngest held store that writes it is the one a lookup
  // must return.
  logic                    count_ok;
  logic                    head_ok;
  logic   [NumLookups-1:0] forward_ok;
  logic   [NumLookups-1:0] hit_ok;
  mask_t  [NumLookups-1:0] expected_hit;
  dword_t [NumLookups-1:0] expected_data;

  always_comb begin
    count_ok = count == count_q && dram_count == dram_count_q;
    head_ok  = 1'b1;
    for (int h = 0; h < NumMemSlots; h++) begin
      count_ok = count_ok && head_valid[h] == (count_q > count_t'(h));
      if (count_q > count_t'(h)) begin
        head_ok = head_ok && head_row[h] == store_q[h].row && head_data[h] == store_q[h].data &&
            head_mask[h] == store_q[h].mask && head_creg[h] == store_q[h].creg &&
            head_dram[h] == store_q[h].dram;
      end
    end

    for (int l = 0; l < NumLookups; l++) begin
      expected_hit[l]  = '0;
      expected_data[l] = '0;
      for (int i = 0; i < Entries; i++) begin
        for (int b = 0; b < RowBytes; b++) begin
          if (count_q > count_t'(i) && store_q[i].row == lookup_row[l] && store_q[i].mask[b]) begin
            expected_hit[l][b] = 1'b1;
            expected_data[l][b*8+:8] = store_q[i].data[b*8+:8];
          end
        end
      end
      hit_ok[l] = lookup_hit[l] == expected_hit[l];
      forward_ok[l] = 1'b1;
      for (int b = 0; b < RowBytes; b++) begin
        if (expected_hit[l][b]) begin
          forward_ok[l] = forward_ok[l] && lookup_data[l][b*8+:8] == expected_data[l][b*8+:8];
        end
      end
    end
  end

  assign checked_o = done[0] || done[1];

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
      count_matches : assert (count_ok);
      heads_match : assert (head_ok);
      forward_youngest : assert (&forward_ok);
      forward_hit : assert (&hit_ok);
    end
  end
`else
  count_matches :
  assert property (@(posedge clk_i) disable iff (!rst_ni) count_ok);

  heads_match :
  assert property (@(posedge clk_i) disable iff (!rst_ni) head_ok);

  forward_youngest :
  assert property (@(posedge clk_i) disable iff (!rst_ni) &forward_ok);

  forward_hit :
  assert property (@(posedge clk_i) disable iff (!rst_ni) &hit_ok);
`endif

endmodule
