// Two-stage choice of the most urgent requesting interrupt source.
module mz_irq_arb
  import mz_pkg::*;
#(
    parameter mz_cfg_t Cfg = MzDefaultCfg,
    localparam int unsigned NumSources = 1 << IrqSourceWidth
) (
    input logic clk_i,
    input logic rst_ni,

    input logic [NumSources-1:0]                    request_i,
    input logic [NumSources-1:0][IrqLevelWidth-1:0] level_i,
    input logic                                     kill_i,     // priorities change this cycle

    output logic                      valid_o,
    output logic [IrqSourceWidth-1:0] source_o,
    output logic [ IrqLevelWidth-1:0] level_o,
    output logic [    NumSources-1:0] onehot_o
);

  localparam int unsigned GroupSize = 8;
  localparam int unsigned NumGroups = NumSources / GroupSize;

  typedef struct packed {
    logic                      valid;
    logic [IrqLevelWidth-1:0]  level;
    logic [IrqSourceWidth-1:0] source;
  } entry_t;

  // Lower level wins, the lower source on a tie
  function automatic entry_t pick(input entry_t low, input entry_t high);
    return (low.valid && (!high.valid || low.level <= high.level)) ? low : high;
  endfunction

  function automatic entry_t best_of_eight(input entry_t [GroupSize-1:0] entry);
    entry_t [3:0] quarter;
    entry_t [1:0] half;
    for (int i = 0; i < 4; i++) begin
      quarter[i] = pick(entry[2*i], entry[2*i+1]);
    end
    for (int i = 0; i < 2; i++) begin
      half[i] = pick(quarter[2*i], quarter[2*i+1]);
    end
    return pick(half[0], half[1]);
  endfunction

  // STAGE 1
  entry_t [NumGroups-1:0] group_d;
  entry_t [NumGroups-1:0] group_q;

  always_comb begin
    for (int g = 0; g < NumGroups; g++) begin
      entry_t [GroupSize-1:0] member;
      for (int m = 0; m < GroupSize; m++) begin
        member[m].valid  = request_i[g*GroupSize+m];
        member[m].level  = level_i[g*GroupSize+m];
        member[m].source = IrqSourceWidth'(g * GroupSize + m);
      end
      group_d[g] = best_of_eight(member);
    end
  end

  // STAGE 2
  entry_t                  best_d;
  entry_t                  best_q;
  logic   [NumSources-1:0] onehot_q;

  assign best_d = best_of_eight(group_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      group_q  <= '0;
      best_q   <= '0;
      onehot_q <= '0;
    end else begin
      group_q  <= group_d;
      best_q   <= best_d;
      onehot_q <= best_d.valid ? NumSources'(1) << best_d.source : '0;
      if (kill_i) begin
        for (int g = 0; g < NumGroups; g++) begin
          group_q[g].valid <= 1'b0;
        end
        best_q.valid <= 1'b0;
        onehot_q <= '0;
      end
    end
  end

  assign valid_o  = best_q.valid;
  assign source_o = best_q.source;
  assign level_o  = best_q.level;
  assign onehot_o = onehot_q;

  // ASSERTIONS
`ifndef SYNTHESIS
  groups_fill_sources :
  assert property (@(posedge clk_i) NumGroups == GroupSize && Cfg.irq_sources == NumSources);

  onehot_matches_source :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      valid_o |-> onehot_o == (NumSources'(1) << source_o));

  empty_without_candidate :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !valid_o |-> onehot_o == '0);
`endif

endmodule
