// Core-local register bus split into 4 KB blocks by offset bits 15:12.
module mz_creg_mux
  import mz_pkg::*;
#(
    parameter int unsigned NumBlocks  = 5,
    parameter type         creg_req_t = mz_creg_req_t,
    parameter type         creg_rsp_t = mz_creg_rsp_t
) (
    input  creg_req_t                 core_req_i,
    output creg_rsp_t                 core_rsp_o,
    output creg_req_t [NumBlocks-1:0] block_req_o,
    input  creg_rsp_t [NumBlocks-1:0] block_rsp_i
);

  localparam int unsigned BlockLsb = 12;
  localparam int unsigned BlockIdxWidth = 4;

  logic [BlockIdxWidth-1:0] block;
  logic                     mapped;
  logic [    NumBlocks-1:0] block_valid;

  assign block  = core_req_i.offset[BlockLsb+:BlockIdxWidth];
  assign mapped = 32'(block) < NumBlocks;

  // REQUEST FAN-OUT
  always_comb begin
    for (int unsigned index = 0; index < NumBlocks; index++) begin
      block_req_o[index] = core_req_i;
      block_req_o[index].valid = core_req_i.valid && 32'(block) == index;
      block_valid[index] = block_req_o[index].valid;
    end
  end

  // RESPONSE
  always_comb begin
    core_rsp_o = '0;
    core_rsp_o.err = 1'b1;
    for (int unsigned index = 0; index < NumBlocks; index++) begin
      if (mapped && 32'(block) == index) begin
        core_rsp_o = block_rsp_i[index];
      end
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  one_block_selected :
  assert final ($onehot0(block_valid))
  else $error("mz_creg_mux: more than one block selected");

  no_block_without_request :
  assert final (core_req_i.valid || block_valid == '0)
  else $error("mz_creg_mux: block selected without a request");
`endif

endmodule
