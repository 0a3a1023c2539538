// Checks the store buffer drains that mz_lsu_port chooses for order per address.
module mz_lsu_drain_formal
  import mz_pkg::*;
  import mz_lsu_pkg::*;
#(
    parameter int unsigned Entries = 8,
    parameter int unsigned StimulusWidth = 224
) (
    input  logic                     clk_i,
    input  logic                     rst_ni,
    input  logic [StimulusWidth-1:0] stimulus_i,
    output logic                     checked_o
);

  localparam int unsigned CountWidth = $clog2(Entries + 1);
  localparam int unsigned BankWidth = $clog2(MzDefaultCfg.dtcm_banks);
  localparam int unsigned DtcmOffsetWidth = $clog2(MzDefaultCfg.dtcm_bytes);
  localparam int unsigned RowLowBits = BankWidth + 1;

  typedef logic [CountWidth-1:0] count_t;

  function automatic mz_cfg_t sized_cfg();
    mz_cfg_t cfg;
    cfg = MzDefaultCfg;
    cfg.store_buffer_entries = Entries;
    return cfg;
  endfunction

  localparam mz_cfg_t Cfg = sized_cfg();

  // STIMULUS FIELDS
  localparam int unsigned PushBit = 0;  // per slot: push, kind, row, mask
  localparam int unsigned PushBits = 3 + RowLowBits + RowBytes;
  localparam int unsigned DataBit = PushBit + NumMemSlots * PushBits;
  localparam int unsigned PortBit = DataBit + NumMemSlots * DwordWidth;
  localparam int unsigned PortBits = 8 + 2 * RowLowBits;
  localparam int unsigned MiscBit = PortBit + NumMemSlots * PortBits;
  localparam int unsigned UsedBits = MiscBit + 6;

  if (UsedBits > StimulusWidth) begin : g_width_check
    $error("mz_lsu_drain_formal: StimulusWidth is too small");
  end

  // Each store goes to the DTCM, to DRAM or to a core-local register, and
  // the low row bits pick the bank and one of two rows in it
  function automatic row_t row_of(input logic dram, input logic creg,
                                  input logic [RowLowBits-1:0] low);
    addr_t base;
    base = dram ? DramBase : (creg ? CregBase : DtcmBase);
    return row_t'(base >> LaneWidth) | row_t'(low);
  endfunction

  // PUSHES
  // Stores enter at commit, slot 1 first, and only into free entries. A
  // register store writes one 32-bit word.
  count_t                   count;
  count_t                   dram_count;
  logic   [NumMemSlots-1:0] head_valid;
  logic   [NumMemSlots-1:0] head_creg;
  logic   [NumMemSlots-1:0] head_dram;
  row_t   [NumMemSlots-1:0] head_row;
  dword_t [NumMemSlots-1:0] head_data;
  mask_t  [NumMemSlots-1:0] head_mask;
  logic   [NumMemSlots-1:0] head_done;
  logic   [NumMemSlots-1:0] push;
  logic   [NumMemSlots-1:0] push_creg;
  logic   [NumMemSlots-1:0] push_dram;
  row_t   [NumMemSlots-1:0] push_row;
  dword_t [NumMemSlots-1:0] push_data;
  mask_t  [NumMemSlots-1:0] push_mask;
  count_t                   kept;

  always_comb begin
    kept = count - count_t'(head_done[0]) - count_t'(head_done[1]);
    for (int s = 0; s < NumMemSlots; s++) begin
      logic [PushBits-1:0] bits;
      bits = stimulus_i[PushBit+s*PushBits+:PushBits];
      push_dram[s] = bits[1];
      push_creg[s] = !bits[1] && bits[2];
      push_row[s] = row_of(push_dram[s], push_creg[s], bits[3+:RowLowBits]);
      push_mask[s] = bits[3+RowLowBits+:RowBytes];
      if (push_creg[s]) begin
        push_mask[s] = push_mask[s][0] ? 8'hf0 : 8'h0f;
      end else if (push_mask[s] == '0) begin
        push_mask[s] = mask_t'(1);
      end
      push_data[s] = stimulus_i[DataBit+s*DwordWidth+:DwordWidth];
    end
    push[0] = stimulus_i[PushBit] && kept < count_t'(Entries);
    push[1] = stimulus_i[PushBit+PushBits] && kept + count_t'(push[0]) < count_t'(Entries);
  end

  // PIPELINE AND MEMORIES
  // Loads, held EX2 slots and register waits come in freely. The DTCM may
  // refuse any request, and the D-cache grants only a store it is asked for.
  mz_mem_op_t       [NumMemSlots-1:0] op;
  slot_t            [NumMemSlots-1:0] ex1;
  logic             [NumMemSlots-1:0] ex1_dtcm_load;
  logic             [NumMemSlots-1:0] ex1_aligned_load;
  slot_t            [NumMemSlots-1:0] ex2;
  logic             [NumMemSlots-1:0] ex2_issue;
  logic             [NumMemSlots-1:0] creg_wait;
  logic             [NumMemSlots-1:0] creg_grant;
  logic             [NumMemSlots-1:0] dtcm_gnt;
  logic                               hold;
  logic                               dc_store_gnt;
  mz_dtcm_req_t     [NumMemSlots-1:0] dtcm_req;
  mz_creg_req_t                       creg_req;
  mz_dc_load_req_t  [NumMemSlots-1:0] dc_load_req;
  mz_dc_store_req_t                   dc_store_req;

  always_comb begin
    for (int s = 0; s < NumMemSlots; s++) begin
      logic [PortBits-1:0] bits;
      bits = stimulus_i[PortBit+s*PortBits+:PortBits];
      op[s] = '0;
      op[s].valid = bits[0];
      op[s].store = bits[1];
      ex1[s] = '0;
      ex1[s].addr = DtcmBase | addr_t'({bits[8+:RowLowBits], LaneWidth'(0)});
      ex1[s].mask = '1;
      ex1_dtcm_load[s] = bits[0] && !bits[1] && bits[2];
      ex1_aligned_load[s] = bits[0] && !bits[1];
      ex2[s] = '0;
      ex2[s].addr = DtcmBase | addr_t'({bits[8+RowLowBits+:RowLowBits], LaneWidth'(0)});
      ex2[s].dram = bits[3];
      ex2[s].mask = '1;
      ex2_issue[s] = bits[4];
      creg_wait[s] = bits[5];
      dtcm_gnt[s] = bits[6];
    end
    hold = stimulus_i[MiscBit];
    dc_store_gnt = stimulus_i[MiscBit+1] && dc_store_req.valid;
  end

  // BLOCKS
  row_t   lookup_row;
  mask_t  lookup_hit;
  dword_t lookup_data;

  assign lookup_row = '0;

  mz_store_buffer #(
      .Cfg       (Cfg),
      .NumLookups(1)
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
      .head_done_i  (head_done),
      .count_o      (count),
      .dram_count_o (dram_count),
      .lookup_row_i (lookup_row),
      .lookup_hit_o (lookup_hit),
      .lookup_data_o(lookup_data)
  );

  mz_lsu_port #(
      .Cfg(Cfg)
  ) u_port (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .hold_i            (hold),
      .op_i              (op),
      .ex1_i             (ex1),
      .ex1_dtcm_load_i   (ex1_dtcm_load),
      .ex1_aligned_load_i(ex1_aligned_load),
      .ex2_i             (ex2),
      .ex2_issue_i       (ex2_issue),
      .creg_wait_i       (creg_wait),
      .creg_grant_o      (creg_grant),
      .sb_count_i        (count),
      .sb_dram_count_i   (dram_count),
      .head_valid_i      (head_valid),
      .head_creg_i       (head_creg),
      .head_dram_i       (head_dram),
      .head_row_i        (head_row),
      .head_data_i       (head_data),
      .head_mask_i       (head_mask),
      .head_done_o       (head_done),
      .dtcm_req_o        (dtcm_req),
      .dtcm_gnt_i        (dtcm_gnt),
      .creg_req_o        (creg_req),
      .dc_load_req_o     (dc_load_req),
      .dc_store_req_o    (dc_store_req),
      .dc_store_gnt_i    (dc_store_gnt)
  );

  // WRITES LEAVING THE LSU
  // Every store write taken by the DTCM, the D-cache or the register bus
  // must be one of the heads that leave in that cycle, and every head that
  // leaves must be written once.
  localparam int unsigned NumWriters = NumMemSlots + 2;

  logic [NumWriters-1:0]                  writing;
  logic [NumWriters-1:0][NumMemSlots-1:0] carries;
  logic                                   writes_ok;

  always_comb begin
    for (int p = 0; p < NumMemSlots; p++) begin
      writing[p] = dtcm_req[p].valid && dtcm_req[p].we && dtcm_gnt[p];
    end
    writing[NumMemSlots]   = dc_store_req.valid && dc_store_gnt;
    writing[NumMemSlots+1] = creg_req.valid && creg_req.we;

    for (int h = 0; h < NumMemSlots; h++) begin
      logic dtcm;
      dtcm = !head_creg[h] && !head_dram[h];
      for (int p = 0; p < NumMemSlots; p++) begin
        carries[p][h] = dtcm &&
            dtcm_req[p].offset == {head_row[h][DtcmOffsetWidth-LaneWidth-1:0], LaneWidth'(0)} &&
            dtcm_req[p].wdata == head_data[h] && dtcm_req[p].be == head_mask[h];
      end
      carries[NumMemSlots][h] = head_dram[h] && dc_store_req.addr == {head_row[h], LaneWidth'(0)} &&
          dc_store_req.wdata == head_data[h] && dc_store_req.be == head_mask[h];
      carries[NumMemSlots+1][h] = head_creg[h] &&
          creg_req.offset == {head_row[h][12:0], head_mask[h][4], 2'b00} &&
          creg_req.wdata == (head_mask[h][4] ? head_data[h][63:32] : head_data[h][31:0]);
    end

    writes_ok = $countones(writing) == $countones(head_done);
    for (int h = 0; h < NumMemSlots; h++) begin
      logic found;
      found = 1'b0;
      for (int w = 0; w < NumWriters; w++) begin
        found |= writing[w] && carries[w][h];
      end
      writes_ok = writes_ok && (!head_done[h] || (head_valid[h] && found));
    end
  end

  // ORDER
  // Entry 1 leaves with entry 0 or ahead of it only for another row, and
  // only when both are DTCM stores in different banks or one of them goes to
  // DRAM. A register store never leaves from entry 1 nor lets entry 1 pass.
  logic row_ok;
  logic pass_ok;

  assign row_ok = !head_done[1] || head_row[0] != head_row[1];
  assign pass_ok = !head_done[1] || (!head_creg[0] && !head_creg[1] &&
      (head_dram[0] != head_dram[1] ||
      (!head_dram[0] && head_row[0][BankWidth-1:0] != head_row[1][BankWidth-1:0])));

  assign checked_o = head_done[1];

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
      writes_exact : assert (writes_ok);
      row_order : assert (row_ok);
      entry1_passes : assert (pass_ok);
    end
  end
`else
  writes_exact :
  assert property (@(posedge clk_i) disable iff (!rst_ni) writes_ok);

  row_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni) row_ok);

  entry1_passes :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pass_ok);
`endif

endmodule
