// Store buffer of committed row-sized stores with byte masks, oldest first.
module mz_store_buffer
  import mz_pkg::*;
#(
    parameter mz_cfg_t Cfg = MzDefaultCfg,
    parameter int unsigned NumLookups = 4,
    localparam int unsigned RowBytes = DwordWidth / 8,
    localparam int unsigned RowAddrWidth = AddrWidth - $clog2(RowBytes),
    localparam int unsigned NumEntries = Cfg.store_buffer_entries,
    localparam int unsigned CountWidth = $clog2(NumEntries + 1)
) (
    input  logic                                       clk_i,
    // Assertions also read the reset in their disable condition
    /* verilator lint_off SYNCASYNCNET */
    input  logic                                       rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    // Committed stores, slot 1 first
    input  logic   [NumMemSlots-1:0]                   push_i,
    input  logic   [NumMemSlots-1:0]                   push_creg_i,
    input  logic   [NumMemSlots-1:0]                   push_dram_i,
    input  logic   [NumMemSlots-1:0][RowAddrWidth-1:0] push_row_i,
    input  dword_t [NumMemSlots-1:0]                   push_data_i,
    input  logic   [NumMemSlots-1:0][    RowBytes-1:0] push_mask_i,
    // The two oldest entries and their removal
    output logic   [NumMemSlots-1:0]                   head_valid_o,
    output logic   [NumMemSlots-1:0]                   head_creg_o,
    output logic   [NumMemSlots-1:0]                   head_dram_o,
    output logic   [NumMemSlots-1:0][RowAddrWidth-1:0] head_row_o,
    output dword_t [NumMemSlots-1:0]                   head_data_o,
    output logic   [NumMemSlots-1:0][    RowBytes-1:0] head_mask_o,
    input  logic   [NumMemSlots-1:0]                   head_done_i,
    output logic   [ CountWidth-1:0]                   count_o,
    output logic   [ CountWidth-1:0]                   dram_count_o,
    // Covered bytes and youngest data of a row
    input  logic   [ NumLookups-1:0][RowAddrWidth-1:0] lookup_row_i,
    output logic   [ NumLookups-1:0][    RowBytes-1:0] lookup_hit_o,
    output dword_t [ NumLookups-1:0]                   lookup_data_o
);

  // ENTRIES
  typedef struct packed {
    logic                    creg;
    logic                    dram;
    logic [RowAddrWidth-1:0] row;
    dword_t                  data;
    logic [RowBytes-1:0]     mask;
  } entry_t;

  entry_t [ NumEntries-1:0] entry_q;
  logic   [ CountWidth-1:0] count_q;

  // REMOVAL AND PUSH
  // Entry 1 may leave before entry 0, so every entry above a removed one
  // moves down by the number removed below it.
  logic   [ CountWidth-1:0] removed;
  logic   [ CountWidth-1:0] kept;
  logic   [ CountWidth-1:0] pushed;
  entry_t [ NumEntries-1:0] entry_next;
  entry_t [NumMemSlots-1:0] push_entry;

  assign removed = CountWidth'(head_done_i[0]) + CountWidth'(head_done_i[1]);
  assign kept = count_q - removed;
  assign pushed = CountWidth'(push_i[0]) + CountWidth'(push_i[1]);

  for (genvar s = 0; s < NumMemSlots; s++) begin : g_push_entry
    assign push_entry[s] = '{
            creg: push_creg_i[s],
            dram: push_dram_i[s],
            row: push_row_i[s],
            data: push_data_i[s],
            mask: push_mask_i[s]
        };
  end

  always_comb begin
    entry_next = entry_q;
    for (int i = 0; i < NumEntries; i++) begin
      if (i == 0 && head_done_i == 2'b10) begin
        entry_next[i] = entry_q[0];
      end else if (i + int'(removed) < NumEntries) begin
        entry_next[i] = entry_q[i+int'(removed)];
      end
    end
    if (push_i[0]) begin
      entry_next[kept] = push_entry[0];
    end
    if (push_i[1]) begin
      entry_next[kept+CountWidth'(push_i[0])] = push_entry[1];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q <= '0;
    end else begin
      count_q <= kept + pushed;
    end
  end

  always_ff @(posedge clk_i) begin
    entry_q <= entry_next;
  end

  assign count_o = count_q;

  // DRAM ENTRIES
  always_comb begin
    dram_count_o = '0;
    for (int i = 0; i < NumEntries; i++) begin
      if (count_q > CountWidth'(i) && entry_q[i].dram) begin
        dram_count_o = dram_count_o + 1'b1;
      end
    end
  end

  // HEAD
  for (genvar h = 0; h < NumMemSlots; h++) begin : g_head
    assign head_valid_o[h] = count_q > CountWidth'(h);
    assign head_creg_o[h]  = entry_q[h].creg;
    assign head_dram_o[h]  = entry_q[h].dram;
    assign head_row_o[h]   = entry_q[h].row;
    assign head_data_o[h]  = entry_q[h].data;
    assign head_mask_o[h]  = entry_q[h].mask;
  end

  // LOOKUP
  // The last hit of each byte wins, because later entries are younger.
  for (genvar l = 0; l < NumLookups; l++) begin : g_lookup
    always_comb begin
      lookup_hit_o[l]  = '0;
      lookup_data_o[l] = '0;
      for (int i = 0; i < NumEntries; i++) begin
        if (count_q > CountWidth'(i) && entry_q[i].row == lookup_row_i[l]) begin
          for (int b = 0; b < RowBytes; b++) begin
            if (entry_q[i].mask[b]) begin
              lookup_hit_o[l][b] = 1'b1;
              lookup_data_o[l][b*8+:8] = entry_q[i].data[b*8+:8];
            end
          end
        end
      end
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  no_overflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni) int'(kept) + int'(pushed) <= NumEntries);

  remove_only_valid :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (head_done_i[0] |-> head_valid_o[0]) and (head_done_i[1] |-> head_valid_o[1]));

  push_has_bytes :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (push_i[0] |-> push_mask_i[0] != '0) and (push_i[1] |-> push_mask_i[1] != '0));
`endif

endmodule
