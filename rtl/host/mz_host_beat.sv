// AXI burst walker that yields one beat address per advance.
module mz_host_beat (
    input  logic                        clk_i,
    // Assertions also read the reset in their disable condition
    /* verilator lint_off SYNCASYNCNET */
    input  logic                        rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  mz_pkg::addr_t               start_addr_i,
    input  logic                  [7:0] len_i,
    input  logic                  [2:0] size_i,
    input  mz_pkg::mz_axi_burst_e       burst_i,
    input  logic                        advance_i,     // the current beat leaves this cycle
    output mz_pkg::addr_t               beat_addr_o,
    output logic                        beat_last_o
);

  localparam int unsigned PageBits = 12;

  mz_pkg::addr_t addr_q;
  logic [7:0] count_q;
  logic started_q;

  logic [PageBits-1:0] size_mask;
  logic [PageBits-1:0] wrap_mask;
  logic [PageBits-1:0] aligned;
  logic [PageBits-1:0] incremented;
  logic [PageBits-1:0] next_low;

  // CURRENT BEAT
  assign beat_addr_o = started_q ? addr_q : start_addr_i;
  assign beat_last_o = count_q == len_i;

  // NEXT ADDRESS
  // Only the page offset moves, because bursts never cross a 4 KB page. A
  // WRAP length is a power of two, so its container mask needs no adder.
  assign size_mask = PageBits'((1 << size_i) - 1);
  assign wrap_mask = PageBits'({len_i[3:0], 7'h7f} >> (3'd7 - size_i));
  assign aligned = beat_addr_o[PageBits-1:0] & ~size_mask;
  assign incremented = aligned + (size_mask + 1'b1);

  always_comb begin
    unique case (burst_i)
      mz_pkg::AxiBurstFixed: next_low = beat_addr_o[PageBits-1:0];
      mz_pkg::AxiBurstWrap:
      next_low = (beat_addr_o[PageBits-1:0] & ~wrap_mask) | (incremented & wrap_mask);
      default: next_low = incremented;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      addr_q <= '0;
      count_q <= '0;
      started_q <= 1'b0;
    end else if (advance_i) begin
      if (beat_last_o) begin
        count_q   <= '0;
        started_q <= 1'b0;
      end else begin
        addr_q <= {beat_addr_o[mz_pkg::AddrWidth-1:PageBits], next_low};
        count_q <= count_q + 1'b1;
        started_q <= 1'b1;
      end
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  size_fits_bus :
  assert property (@(posedge clk_i) disable iff (!rst_ni) advance_i |-> size_i <= 3'd3);

  wrap_length_legal :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      advance_i && burst_i == mz_pkg::AxiBurstWrap |->
      len_i inside {8'd1, 8'd3, 8'd7, 8'd15});
`endif

endmodule
