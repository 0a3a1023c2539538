// Data register file in flops, with pair-wide read and write ports.
module mz_regfile
  import mz_pkg::*;
#(
    // verilator lint_off UNUSEDPARAM
    // Every unit takes the configuration, although this one has no option.
    parameter mz_cfg_t     Cfg           = MzDefaultCfg,
    // verilator lint_on UNUSEDPARAM
    parameter int unsigned NumReadPorts  = 9,
    parameter int unsigned NumWritePorts = 3
) (
    input  logic                         clk_i,
    input  logic                         rst_ni,
    input  reg_idx_t [ NumReadPorts-1:0] rd_idx_i,
    input  logic     [ NumReadPorts-1:0] rd_pair_i,
    output dword_t   [ NumReadPorts-1:0] rd_data_o,
    input  logic     [NumWritePorts-1:0] we_i,
    input  logic     [NumWritePorts-1:0] wr_pair_i,
    input  reg_idx_t [NumWritePorts-1:0] wr_idx_i,
    input  dword_t   [NumWritePorts-1:0] wr_data_i
);

  word_t [NumRegs-1:0] regs_q;

  // WRITE DECODE
  logic [NumRegs-1:0][NumWritePorts-1:0] hit;

  always_comb begin
    for (int r = 0; r < NumRegs; r++) begin
      for (int p = 0; p < NumWritePorts; p++) begin
        hit[r][p] = we_i[p] && (wr_idx_i[p][4:1] == 4'(r >> 1))
                  && (wr_pair_i[p] || (wr_idx_i[p][0] == r[0]));
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      regs_q <= '0;
    end else begin
      for (int r = 0; r < NumRegs; r++) begin
        for (int p = 0; p < NumWritePorts; p++) begin
          if (hit[r][p]) begin
            regs_q[r] <= (r % 2 == 1 && wr_pair_i[p]) ? wr_data_i[p][63:32] : wr_data_i[p][31:0];
          end
        end
      end
    end
  end

  // READ
  always_comb begin
    for (int p = 0; p < NumReadPorts; p++) begin
      rd_data_o[p][31:0]  = regs_q[rd_idx_i[p]];
      rd_data_o[p][63:32] = rd_pair_i[p] ? regs_q[{rd_idx_i[p][4:1], 1'b1}] : '0;
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  for (genvar r = 0; r < NumRegs; r++) begin : g_write_check
    one_writer_per_reg :
    assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(hit[r]));
  end

  for (genvar p = 0; p < NumWritePorts; p++) begin : g_pair_check
    pair_even :
    assert property (@(posedge clk_i) disable iff (!rst_ni) we_i[p] && wr_pair_i[p] |-> !wr_idx_i[p][0]);
  end
`endif

endmodule
