// Banked DTCM with locked read-modify-write.
module mz_dtcm
  import mz_pkg::*;
#(
    parameter mz_cfg_t Cfg = MzDefaultCfg,
    parameter type dtcm_req_t = mz_dtcm_req_t,
    parameter type dtcm_rsp_t = mz_dtcm_rsp_t,
    localparam int unsigned NumBanks = Cfg.dtcm_banks,
    localparam int unsigned OffsetWidth = $clog2(Cfg.dtcm_bytes)
) (
    input  logic                             clk_i,
    input  logic                             rst_ni,
    input  logic                             port_open_i,       // low in the first cycle after reset
    // Core ports
    input  dtcm_req_t      [NumMemSlots-1:0] core_req_i,
    output dtcm_rsp_t      [NumMemSlots-1:0] core_rsp_o,
    // System port, already decoded to the DTCM
    input  logic                             sys_valid_i,
    input  logic                             sys_we_i,
    // The system port addresses whole rows, so the low offset bits are unused
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic           [OffsetWidth-1:0] sys_offset_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  block_t                           sys_wdata_i,
    input  logic           [ BlockBytes-1:0] sys_be_i,
    output logic                             sys_gnt_o,
    output block_t                           sys_rdata_o,
    output logic                             sys_wb_pending_o,
    // Starvation claims
    input  logic           [   NumBanks-1:0] claim_now_i,       // system owns these banks now
    input  logic           [   NumBanks-1:0] claim_next_i,      // and these in the next cycle
    output mz_dtcm_write_t                   sys_write_o
);

  localparam int unsigned RowBytes = DwordWidth / 8;
  localparam int unsigned HalfBytes = XlenWidth / 8;
  localparam int unsigned NumHalves = RowBytes / HalfBytes;
  localparam int unsigned BankWidth = $clog2(NumBanks);
  localparam int unsigned BankLsb = $clog2(RowBytes);
  localparam int unsigned RowLsb = BankLsb + BankWidth;
  localparam int unsigned Depth = Cfg.dtcm_bytes / (NumBanks * RowBytes);
  localparam int unsigned RowWidth = $clog2(Depth);
  localparam int unsigned MacroWidth = 39;
  localparam int unsigned SpareWidth = MacroWidth - XlenWidth;
  localparam int unsigned PairLsb = BankLsb + 1;
  localparam int unsigned BlockLsb = $clog2(BlockBytes);
  localparam int unsigned TraceOffsetWidth = $bits(sys_write_o.offset);

  typedef logic [BankWidth-1:0] bank_t;
  typedef logic [RowWidth-1:0] row_t;

  // Bank users
  typedef enum logic [2:0] {
    UseNone,
    UseWriteBack,
    UseCore0,
    UseCore1,
    UseSys
  } bank_use_e;

  function automatic logic partial_half(input logic [HalfBytes-1:0] be);
    return (be != '0) && (be != '1);
  endfunction

  function automatic logic needs_rmw(input logic we, input logic [RowBytes-1:0] be);
    logic rmw;
    rmw = 1'b0;
    for (int h = 0; h < NumHalves; h++) begin
      rmw |= partial_half(be[h*HalfBytes+:HalfBytes]);
    end
    return we && rmw;
  endfunction

  function automatic dword_t merge_bytes(input dword_t old_data, input dword_t new_data,
                                         input logic [RowBytes-1:0] be);
    dword_t merged;
    for (int b = 0; b < RowBytes; b++) begin
      merged[b*8+:8] = be[b] ? new_data[b*8+:8] : old_data[b*8+:8];
    end
    return merged;
  endfunction

  // CORE PORT DECODE
  bank_t [NumMemSlots-1:0] core_bank;
  row_t  [NumMemSlots-1:0] core_row;
  logic  [NumMemSlots-1:0] core_rmw;
  logic  [NumMemSlots-1:0] core_gnt;

  // Write-back state, one per bank
  logic  [NumBanks-1:0]    wb_valid_q;
  logic  [NumBanks-1:0]    wb_sys_q;
  row_t  [NumBanks-1:0]    wb_row_q;
  dword_t [NumBanks-1:0]   wb_data_q;
  logic  [NumBanks-1:0][RowBytes-1:0] wb_be_q;

  for (genvar p = 0; p < NumMemSlots; p++) begin : g_core_decode
    assign core_bank[p] = core_req_i[p].offset[BankLsb+:BankWidth];
    assign core_row[p]  = core_req_i[p].offset[RowLsb+:RowWidth];
    assign core_rmw[p]  = needs_rmw(core_req_i[p].we, core_req_i[p].be);
  end

  // A read-modify-write is not started on a bank the system owns next cycle,
  // because its write-back would take that cycle.
  always_comb begin
    core_gnt = '0;
    for (int p = 0; p < NumMemSlots; p++) begin
      core_gnt[p] = port_open_i && core_req_i[p].valid && !wb_valid_q[core_bank[p]] &&
          !claim_now_i[core_bank[p]] && !(core_rmw[p] && claim_next_i[core_bank[p]]);
    end
    if (core_gnt[0] && core_req_i[1].valid && core_bank[0] == core_bank[1]) begin
      core_gnt[1] = 1'b0;
    end
  end

  // SYSTEM PORT DECODE
  bank_t sys_bank_lo;
  bank_t sys_bank_hi;
  row_t  sys_row;
  logic  sys_need_lo;
  logic  sys_need_hi;
  logic  sys_rmw;
  logic  sys_blocked;

  assign sys_bank_lo = {sys_offset_i[PairLsb+:BankWidth-1], 1'b0};
  assign sys_bank_hi = {sys_offset_i[PairLsb+:BankWidth-1], 1'b1};
  assign sys_row = sys_offset_i[RowLsb+:RowWidth];
  assign sys_need_lo = !sys_we_i || (sys_be_i[RowBytes-1:0] != '0);
  assign sys_need_hi = !sys_we_i || (sys_be_i[BlockBytes-1:RowBytes] != '0);
  assign sys_rmw = needs_rmw(
      sys_we_i, sys_be_i[RowBytes-1:0]
  ) || needs_rmw(
      sys_we_i, sys_be_i[BlockBytes-1:RowBytes]
  );

  function automatic logic bank_taken(input bank_t bank, input logic [NumBanks-1:0] wb_busy,
                                      input logic [NumMemSlots-1:0] gnt,
                                      input bank_t [NumMemSlots-1:0] banks);
    logic taken;
    taken = wb_busy[bank];
    for (int p = 0; p < NumMemSlots; p++) begin
      taken |= gnt[p] && (banks[p] == bank);
    end
    return taken;
  endfunction

  assign sys_blocked = (sys_need_lo && bank_taken(
      sys_bank_lo, wb_valid_q, core_gnt, core_bank
  )) || (sys_need_hi && bank_taken(
      sys_bank_hi, wb_valid_q, core_gnt, core_bank
  ));
  assign sys_gnt_o = sys_valid_i && !sys_blocked;

  // BANK SELECT
  bank_use_e [NumBanks-1:0] bank_use;

  always_comb begin
    for (int b = 0; b < NumBanks; b++) begin
      bank_use[b] = UseNone;
      if (wb_valid_q[b]) begin
        bank_use[b] = UseWriteBack;
      end else if (core_gnt[0] && core_bank[0] == bank_t'(b)) begin
        bank_use[b] = UseCore0;
      end else if (core_gnt[1] && core_bank[1] == bank_t'(b)) begin
        bank_use[b] = UseCore1;
      end else if (sys_gnt_o && ((sys_need_lo && sys_bank_lo == bank_t'(b)) ||
                                 (sys_need_hi && sys_bank_hi == bank_t'(b)))) begin
        bank_use[b] = UseSys;
      end
    end
  end

  // BANKS
  dword_t [NumBanks-1:0] bank_rdata;
  logic [NumBanks-1:0] wb_valid_d;
  logic [NumBanks-1:0] wb_sys_d;
  row_t [NumBanks-1:0] wb_row_d;
  dword_t [NumBanks-1:0] wb_data_d;
  logic [NumBanks-1:0][RowBytes-1:0] wb_be_d;

  for (genvar b = 0; b < NumBanks; b++) begin : g_bank
    logic                  access_we;
    row_t                  access_row;
    dword_t                access_wdata;
    logic   [RowBytes-1:0] access_be;
    dword_t                merged;

    always_comb begin
      access_we = 1'b0;
      access_row = '0;
      access_wdata = '0;
      access_be = '0;
      unique case (bank_use[b])
        UseCore0: begin
          access_we = core_req_i[0].we;
          access_row = core_row[0];
          access_wdata = core_req_i[0].wdata;
          access_be = core_req_i[0].be;
        end
        UseCore1: begin
          access_we = core_req_i[1].we;
          access_row = core_row[1];
          access_wdata = core_req_i[1].wdata;
          access_be = core_req_i[1].be;
        end
        UseSys: begin
          access_we = sys_we_i;
          access_row = sys_row;
          access_wdata = b[0] ? sys_wdata_i[DwordWidth+:DwordWidth] : sys_wdata_i[0+:DwordWidth];
          access_be = b[0] ? sys_be_i[RowBytes+:RowBytes] : sys_be_i[0+:RowBytes];
        end
        default: ;
      endcase
    end

    assign merged = merge_bytes(bank_rdata[b], wb_data_q[b], wb_be_q[b]);

    // Next write-back
    always_comb begin
      wb_valid_d[b] = (bank_use[b] != UseNone) && (bank_use[b] != UseWriteBack) &&
          needs_rmw(access_we, access_be);
      wb_sys_d[b] = bank_use[b] == UseSys;
      wb_row_d[b] = access_row;
      wb_data_d[b] = access_wdata;
      wb_be_d[b] = access_be;
    end

    for (genvar h = 0; h < NumHalves; h++) begin : g_half
      logic                  half_req;
      logic                  half_we;
      logic [ HalfBytes-1:0] half_be;
      logic [ XlenWidth-1:0] half_wdata;
      logic [MacroWidth-1:0] macro_wdata;
      // The spare bits read back as the zeros written
      /* verilator lint_off UNUSEDSIGNAL */
      logic [MacroWidth-1:0] macro_rdata;
      /* verilator lint_on UNUSEDSIGNAL */

      assign half_be = access_be[h*HalfBytes+:HalfBytes];

      // A full half is written at once. A partial half is read now and
      // written back in the next cycle while the bank stays locked.
      always_comb begin
        half_req = 1'b0;
        half_we = 1'b0;
        half_wdata = access_wdata[h*XlenWidth+:XlenWidth];
        if (bank_use[b] == UseWriteBack) begin
          half_req = wb_be_q[b][h*HalfBytes+:HalfBytes] != '0;
          half_we = 1'b1;
          half_wdata = merged[h*XlenWidth+:XlenWidth];
        end else if (bank_use[b] != UseNone) begin
          half_req = !access_we || (half_be != '0);
          half_we  = access_we && (half_be == '1);
        end
      end

      assign macro_wdata = {SpareWidth'(0), half_wdata};

      mz_ram_sp #(
          .Depth(Depth),
          .Width(MacroWidth)
      ) u_ram (
          .clk_i  (clk_i),
          .req_i  (half_req),
          .we_i   (half_we),
          .addr_i (bank_use[b] == UseWriteBack ? wb_row_q[b] : access_row),
          .wdata_i(macro_wdata),
          .rdata_o(macro_rdata)
      );

      assign bank_rdata[b][h*XlenWidth+:XlenWidth] = macro_rdata[XlenWidth-1:0];
    end
  end

  // WRITE-BACK STATE
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wb_valid_q <= '0;
      wb_sys_q   <= '0;
    end else begin
      wb_valid_q <= wb_valid_d;
      wb_sys_q   <= wb_sys_d & wb_valid_d;
    end
  end

  always_ff @(posedge clk_i) begin
    for (int b = 0; b < NumBanks; b++) begin
      if (wb_valid_d[b]) begin
        wb_row_q[b]  <= wb_row_d[b];
        wb_data_q[b] <= wb_data_d[b];
        wb_be_q[b]   <= wb_be_d[b];
      end
    end
  end

  assign sys_wb_pending_o = |(wb_valid_q & wb_sys_q);

  // READ RESPONSES
  logic  [NumMemSlots-1:0] core_rvalid_q;
  bank_t [NumMemSlots-1:0] core_bank_q;
  bank_t                   sys_pair_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      core_rvalid_q <= '0;
      core_bank_q <= '0;
      sys_pair_q <= '0;
    end else begin
      for (int p = 0; p < NumMemSlots; p++) begin
        core_rvalid_q[p] <= core_gnt[p] && !core_req_i[p].we;
        if (core_gnt[p]) begin
          core_bank_q[p] <= core_bank[p];
        end
      end
      if (sys_gnt_o) begin
        sys_pair_q <= sys_bank_lo;
      end
    end
  end

  always_comb begin
    for (int p = 0; p < NumMemSlots; p++) begin
      core_rsp_o[p] = '0;
      core_rsp_o[p].gnt = core_gnt[p];
      core_rsp_o[p].rvalid = core_rvalid_q[p];
      core_rsp_o[p].rdata = bank_rdata[core_bank_q[p]];
    end
  end

  assign sys_rdata_o = {bank_rdata[sys_pair_q|bank_t'(1)], bank_rdata[sys_pair_q]};

  // WRITE TRACE
  // A direct write is traced in its grant cycle. A read-modify-write is
  // traced in its write-back cycle, when the locked banks take the data.
  mz_dtcm_write_t trace_q;
  logic [TraceOffsetWidth-1:0] trace_offset;

  assign trace_offset = TraceOffsetWidth'({sys_offset_i[OffsetWidth-1:BlockLsb], BlockLsb'(0)});

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      trace_q <= '0;
    end else begin
      trace_q.valid <= sys_gnt_o && sys_we_i && sys_rmw;
      if (sys_gnt_o && sys_we_i && sys_rmw) begin
        trace_q.offset <= trace_offset;
        trace_q.data <= sys_wdata_i;
        trace_q.be <= sys_be_i;
      end
    end
  end

  always_comb begin
    sys_write_o = trace_q;
    if (sys_gnt_o && sys_we_i && !sys_rmw) begin
      sys_write_o.valid = 1'b1;
      sys_write_o.offset = trace_offset;
      sys_write_o.data = sys_wdata_i;
      sys_write_o.be = sys_be_i;
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  initial begin
    assert (NumBanks >= 2 && (NumBanks & (NumBanks - 1)) == 0)
    else $fatal(1, "mz_dtcm: bank count must be a power of two");
  end

  one_grant_per_bank :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(core_gnt[0] && core_gnt[1] && core_bank[0] == core_bank[1]));

  write_back_owns_bank :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      wb_valid_q != '0 |-> (wb_valid_q & wb_valid_d) == '0);

  claimed_bank_not_core :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      core_gnt[0] |-> !claim_now_i[core_bank[0]]);

  trace_not_doubled :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      trace_q.valid |-> !(sys_gnt_o && sys_we_i));
`endif

endmodule
