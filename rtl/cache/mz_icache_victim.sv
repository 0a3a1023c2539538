// Victim way choice for one I-cache set.
module mz_icache_victim #(
    parameter  int unsigned NumWays     = 4,
    localparam int unsigned WayIdxWidth = $clog2(NumWays)
) (
    input  logic [    NumWays-1:0] candidate_i,
    input  logic [    NumWays-1:0] valid_i,
    input  logic [    NumWays-2:0] plru_i,       // each bit points to the half of the next victim
    output logic                   found_o,
    output logic [WayIdxWidth-1:0] way_o
);

  typedef logic [WayIdxWidth-1:0] way_t;

  logic [NumWays-1:0] empty;
  way_t               lru;

  assign empty = candidate_i & ~valid_i;
  assign lru = plru_i[0] ? {1'b1, plru_i[2]} : {1'b0, plru_i[1]};
  assign found_o = candidate_i != '0;

  // A locked or reserved LRU way passes the choice to the next candidate above it
  always_comb begin
    way_o = '0;
    if (empty != '0) begin
      for (int unsigned way = NumWays; way > 0; way--) begin
        if (empty[way-1]) way_o = way_t'(way - 1);
      end
    end else if (candidate_i[lru]) begin
      way_o = lru;
    end else begin
      for (int unsigned step = NumWays - 1; step > 0; step--) begin
        if (candidate_i[lru+way_t'(step)]) way_o = lru + way_t'(step);
      end
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  initial begin
    assert (NumWays == 4)
    else $fatal(1, "mz_icache_victim: the pseudo-LRU tree is built for 4 ways");
  end

  victim_is_candidate :
  assert final (!found_o || candidate_i[way_o])
  else $error("mz_icache_victim: victim is not a candidate");
`endif

endmodule
