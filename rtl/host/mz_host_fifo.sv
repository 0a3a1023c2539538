// Flop FIFO whose ready output is a register that is low during reset.
module mz_host_fifo #(
    parameter int unsigned Depth = 2,
    parameter type data_t = logic,
    localparam int unsigned CountWidth = $clog2(Depth + 1),
    localparam int unsigned PtrWidth = (Depth > 1) ? $clog2(Depth) : 1
) (
    input  logic  clk_i,
    // Assertions also read the reset in their disable condition
    /* verilator lint_off SYNCASYNCNET */
    input  logic  rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic  push_i,
    input  data_t data_i,
    output logic  ready_o,  // one free entry, registered
    input  logic  pop_i,
    output data_t data_o,
    output logic  valid_o
);

  data_t mem_q[Depth];
  logic [PtrWidth-1:0] write_ptr_q;
  logic [PtrWidth-1:0] read_ptr_q;
  logic [CountWidth-1:0] count_q;
  logic [CountWidth-1:0] count_next;
  logic ready_q;

  // POINTERS
  always_comb begin
    count_next = count_q;
    if (push_i && !pop_i) begin
      count_next = count_q + 1'b1;
    end else if (pop_i && !push_i) begin
      count_next = count_q - 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_ptr_q <= '0;
      read_ptr_q <= '0;
      count_q <= '0;
      ready_q <= 1'b0;
    end else begin
      if (push_i) begin
        write_ptr_q <= (write_ptr_q == PtrWidth'(Depth - 1)) ? '0 : write_ptr_q + 1'b1;
      end
      if (pop_i) begin
        read_ptr_q <= (read_ptr_q == PtrWidth'(Depth - 1)) ? '0 : read_ptr_q + 1'b1;
      end
      count_q <= count_next;
      ready_q <= count_next < CountWidth'(Depth);
    end
  end

  // STORAGE
  always_ff @(posedge clk_i) begin
    if (push_i) begin
      mem_q[write_ptr_q] <= data_i;
    end
  end

  assign data_o  = mem_q[read_ptr_q];
  assign valid_o = count_q != '0;
  assign ready_o = ready_q;

  // ASSERTIONS
`ifndef SYNTHESIS
  push_needs_space :
  assert property (@(posedge clk_i) disable iff (!rst_ni) push_i |-> ready_q);

  pop_needs_data :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pop_i |-> valid_o);

  count_in_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) count_q <= CountWidth'(Depth));
`endif

endmodule
