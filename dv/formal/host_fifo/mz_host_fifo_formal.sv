// Checks that mz_host_fifo delivers every pushed word once and in order.
module mz_host_fifo_formal #(
    parameter int unsigned Depth = 8,
    parameter int unsigned StimulusWidth = 64
) (
    input  logic                     clk_i,
    input  logic                     rst_ni,
    input  logic [StimulusWidth-1:0] stimulus_i,
    output logic                     checked_o
);

  localparam int unsigned DataWidth = 8;
  localparam int unsigned CountWidth = $clog2(Depth + 1);

  typedef logic [DataWidth-1:0] data_t;

  // STIMULUS
  // Pushes and pops are masked with ready and valid, so the FIFO only sees
  // legal traffic without an assumption on its inputs.
  logic  push;
  logic  pop;
  logic  ready;
  logic  valid;
  logic  watch;
  data_t data_in;
  data_t data_out;

  assign push    = stimulus_i[0] && ready;
  assign pop     = stimulus_i[1] && valid;
  assign watch   = stimulus_i[2];
  assign data_in = stimulus_i[3+:DataWidth];

  mz_host_fifo #(
      .Depth (Depth),
      .data_t(data_t)
  ) u_fifo (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (push),
      .data_i (data_in),
      .ready_o(ready),
      .pop_i  (pop),
      .data_o (data_out),
      .valid_o(valid)
  );

  // SHADOW COUNT
  logic [CountWidth-1:0] count_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q <= '0;
    end else begin
      count_q <= count_q + CountWidth'(push) - CountWidth'(pop);
    end
  end

  // The registered ready is still low in the first cycle after reset
  logic settled_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      settled_q <= 1'b0;
    end else begin
      settled_q <= 1'b1;
    end
  end

  // WATCHED WORD
  // A push chosen freely is followed through the FIFO. The words ahead of
  // it are counted down on every pop, so it must be at the head when the
  // count reaches zero.
  logic                   watched_q;
  logic  [CountWidth-1:0] ahead_q;
  data_t                  watched_data_q;
  logic                   watch_start;
  logic                   watched_at_head;

  assign watch_start     = push && watch && !watched_q;
  assign watched_at_head = watched_q && ahead_q == '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      watched_q      <= 1'b0;
      ahead_q        <= '0;
      watched_data_q <= '0;
    end else if (watch_start) begin
      watched_q      <= 1'b1;
      ahead_q        <= count_q - CountWidth'(pop);
      watched_data_q <= data_in;
    end else if (watched_q && pop) begin
      if (watched_at_head) begin
        watched_q <= 1'b0;
      end else begin
        ahead_q <= ahead_q - 1'b1;
      end
    end
  end

  assign checked_o = watched_at_head && pop;

  // PROPERTIES
`ifdef FORMAL
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  always_comb begin
    assume (rst_ni == started_q);
  end

  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      valid_matches_count : assert (valid == (count_q != '0));
      ready_has_space : assert (!ready || count_q < CountWidth'(Depth));
      ready_matches_count : assert (!settled_q || ready == (count_q < CountWidth'(Depth)));
      watched_inside : assert (!watched_q || ahead_q < count_q);
      head_is_watched : assert (!watched_at_head || data_out == watched_data_q);
    end
  end
`else
  valid_matches_count :
  assert property (@(posedge clk_i) disable iff (!rst_ni) valid == (count_q != '0));

  ready_has_space :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ready |-> count_q < CountWidth'(Depth));

  ready_matches_count :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      settled_q |-> ready == (count_q < CountWidth'(Depth)));

  watched_inside :
  assert property (@(posedge clk_i) disable iff (!rst_ni) watched_q |-> ahead_q < count_q);

  head_is_watched :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      watched_at_head |-> data_out == watched_data_q);
`endif

endmodule
