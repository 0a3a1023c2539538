// Bypass multiplexer of one read port, per 32-bit half.
module mz_exu_operand
  import mz_pkg::*;
  import mz_issue_pkg::*;
#(
    // verilator lint_off UNUSEDPARAM
    // Every unit takes the configuration, although this one has no option.
    parameter mz_cfg_t Cfg = MzDefaultCfg
    // verilator lint_on UNUSEDPARAM
) (
    input  mz_bypass_select_t [           1:0] sel_i,
    input  dword_t                             rf_data_i,
    input  dword_t            [NumWriters-1:0] writer_data_i,
    output dword_t                             data_o
);

  word_t [1:0] rf_half;
  word_t [1:0] half;

  assign rf_half[0] = rf_data_i[31:0];
  assign rf_half[1] = rf_data_i[63:32];

  // The late writer data passes only an AND-OR and one 2:1 mux, because the select is ready early
  always_comb begin
    for (int h = 0; h < 2; h++) begin
      word_t low_or;
      word_t high_or;
      low_or  = '0;
      high_or = '0;
      for (int w = 0; w < NumWriters; w++) begin
        low_or  = low_or | ({32{sel_i[h].writer[w]}} & writer_data_i[w][31:0]);
        high_or = high_or | ({32{sel_i[h].writer[w]}} & writer_data_i[w][63:32]);
      end
      half[h] = ({32{sel_i[h].rf}} & rf_half[h]) | (sel_i[h].upper ? high_or : low_or);
    end
  end

  assign data_o = {half[1], half[0]};

endmodule
