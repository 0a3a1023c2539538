// Region match and permission check of one address against the active MPU set.
module mz_mpu_check
  import mz_pkg::*;
#(
    parameter int unsigned NumMpuRegions = MpuRegions
) (
    input  mz_mpu_region_t [NumMpuRegions-1:0] region_i,
    // Bits below the 32-byte granule never change the outcome
    /* verilator lint_off UNUSEDSIGNAL */
    input  addr_t                              addr_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                               user_i,
    input  mz_mpu_access_e                     access_i,
    output logic                               allow_o
);

  mpu_grain_t grain;

  assign grain = addr_i[AddrWidth-1:MpuGrainBits];

  // MATCH AND GRANT PER REGION
  // Every input but the address comes from flops, so the permission bit is
  // ready before the compares finish.
  logic [NumMpuRegions-1:0] match;
  logic [NumMpuRegions-1:0] grant;

  for (genvar r = 0; r < NumMpuRegions; r++) begin : g_region
    logic [2:0] perm;

    assign perm = user_i ? region_i[r].user : region_i[r].supervisor;
    assign grant[r] = perm[access_i];
    assign match[r] = region_i[r].enable && (grain >= region_i[r].base) && (grain <= region_i[r].limit);
  end

  // HIGHEST MATCH DECIDES
  logic [NumMpuRegions-1:0] higher;
  logic [NumMpuRegions-1:0] decide;

  always_comb begin
    higher[NumMpuRegions-1] = 1'b0;
    for (int r = NumMpuRegions - 2; r >= 0; r--) begin
      higher[r] = higher[r+1] || match[r+1];
    end
    decide = match & ~higher;
  end

  assign allow_o = (match != '0) ? ((decide & grant) != '0) : !user_i;

  // ASSERTIONS
`ifndef SYNTHESIS
  one_region_decides :
  assert final ($onehot0(decide))
  else $error("mz_mpu_check: more than one region decides");

  no_exec_and_data :
  assert final (access_i != 2'd3)
  else $error("mz_mpu_check: unknown access type");
`endif

endmodule
