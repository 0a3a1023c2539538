// In-order completion ring of the host slave.
module mz_host_ring #(
    parameter type payload_t = logic,
    parameter int unsigned Depth = 8,
    localparam int unsigned IdxWidth = $clog2(Depth)
) (
    input  logic                    clk_i,
    // Assertions also read the reset in their disable condition
    /* verilator lint_off SYNCASYNCNET */
    input  logic                    rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic                    push_i,
    input  logic                    push_done_i,     // entry complete on arrival
    input  payload_t                push_payload_i,
    output logic     [IdxWidth-1:0] push_tag_o,
    output logic                    space_o,
    input  logic                    done_i,
    input  logic     [IdxWidth-1:0] done_tag_i,
    input  payload_t                done_payload_i,
    output payload_t                done_entry_o,    // payload at done_tag_i before the update
    input  logic                    pop_i,
    output logic                    head_ready_o,
    output payload_t                head_payload_o
);

  localparam int unsigned CountWidth = $clog2(Depth + 1);

  logic     [     Depth-1:0] entry_valid_q;
  logic     [     Depth-1:0] entry_done_q;
  payload_t                  entry_payload_q[Depth];
  logic     [  IdxWidth-1:0] write_ptr_q;
  logic     [  IdxWidth-1:0] read_ptr_q;
  logic     [CountWidth-1:0] count_q;

  assign space_o = count_q < CountWidth'(Depth);
  assign push_tag_o = write_ptr_q;
  assign head_ready_o = entry_valid_q[read_ptr_q] && entry_done_q[read_ptr_q];
  assign head_payload_o = entry_payload_q[read_ptr_q];
  assign done_entry_o = entry_payload_q[done_tag_i];

  // POINTERS AND STATE
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      entry_valid_q <= '0;
      entry_done_q <= '0;
      write_ptr_q <= '0;
      read_ptr_q <= '0;
      count_q <= '0;
    end else begin
      if (push_i) begin
        entry_valid_q[write_ptr_q] <= 1'b1;
        entry_done_q[write_ptr_q] <= push_done_i;
        write_ptr_q <= write_ptr_q + 1'b1;
      end
      if (done_i) begin
        entry_done_q[done_tag_i] <= 1'b1;
      end
      if (pop_i) begin
        entry_valid_q[read_ptr_q] <= 1'b0;
        read_ptr_q <= read_ptr_q + 1'b1;
      end
      count_q <= count_q + CountWidth'(push_i) - CountWidth'(pop_i);
    end
  end

  // PAYLOAD
  always_ff @(posedge clk_i) begin
    if (push_i) begin
      entry_payload_q[write_ptr_q] <= push_payload_i;
    end
    if (done_i) begin
      entry_payload_q[done_tag_i] <= done_payload_i;
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  push_has_space :
  assert property (@(posedge clk_i) disable iff (!rst_ni) push_i |-> space_o);

  ring_no_overflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni) push_i |-> !entry_valid_q[write_ptr_q]);

  done_has_entry :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      done_i |-> entry_valid_q[done_tag_i] && !entry_done_q[done_tag_i]);

  pop_only_done :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pop_i |-> head_ready_o);

  count_matches_valid :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(count_q) == $countones(
      entry_valid_q
  ));
`endif

endmodule
