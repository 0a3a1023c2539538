// Checks the candidate of mz_irq_arb against the requests of two cycles before.
module mz_irq_arb_formal
  import mz_pkg::*;
#(
    parameter int unsigned StimulusWidth = 330
) (
    input  logic                     clk_i,
    input  logic                     rst_ni,
    input  logic [StimulusWidth-1:0] stimulus_i,
    output logic                     checked_o
);

  localparam int unsigned NumSources = 1 << IrqSourceWidth;
  localparam int unsigned DelayCycles = 2;

  typedef logic [IrqLevelWidth-1:0] level_t;

  // STIMULUS
  // Each source requests in about one cycle of four, so that simulation sees
  // cycles with few requests as well as many.
  logic   [NumSources-1:0] request;
  level_t [NumSources-1:0] level;
  logic                    kill;

  assign request = stimulus_i[0+:NumSources] & stimulus_i[NumSources+:NumSources];
  assign level   = stimulus_i[2*NumSources+:NumSources*IrqLevelWidth];
  assign kill    = stimulus_i[5*NumSources] && stimulus_i[5*NumSources+1];

  logic                        valid;
  logic   [IrqSourceWidth-1:0] source;
  level_t                      chosen_level;
  logic   [    NumSources-1:0] onehot;

  mz_irq_arb u_arb (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .request_i(request),
      .level_i (level),
      .kill_i  (kill),
      .valid_o (valid),
      .source_o(source),
      .level_o (chosen_level),
      .onehot_o(onehot)
  );

  // DELAYED REQUESTS
  logic   [DelayCycles-1:0][NumSources-1:0] request_q;
  level_t [DelayCycles-1:0][NumSources-1:0] level_q;
  logic   [DelayCycles-1:0]                 kill_q;
  logic   [DelayCycles-1:0]                 history_q;  // cycles since reset

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      request_q <= '0;
      level_q   <= '0;
      kill_q    <= '0;
      history_q <= '0;
    end else begin
      request_q <= {request_q[0], request};
      level_q   <= {level_q[0], level};
      kill_q    <= {kill_q[0], kill};
      history_q <= {history_q[0], 1'b1};
    end
  end

  // REFERENCE CHOICE
  // A linear scan from source 63 down to 0 keeps the lowest source among
  // equal priorities, independently of the tree in the arbiter.
  logic                        expected_valid;
  logic   [IrqSourceWidth-1:0] expected_source;
  level_t                      expected_level;

  always_comb begin
    expected_valid  = 1'b0;
    expected_source = '0;
    expected_level  = '0;
    for (int i = NumSources - 1; i >= 0; i--) begin
      if (request_q[1][i] && (!expected_valid || level_q[1][i] <= expected_level)) begin
        expected_valid  = 1'b1;
        expected_source = IrqSourceWidth'(i);
        expected_level  = level_q[1][i];
      end
    end
  end

  logic settled;
  logic killed;
  logic candidate_matches;

  assign settled = history_q[1] && !kill_q[0] && !kill_q[1];
  assign killed = kill_q[0] || (history_q[1] && kill_q[1]);
  assign candidate_matches = valid == expected_valid &&
      (!valid || (source == expected_source && chosen_level == expected_level));

  assign checked_o = settled && valid;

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
      candidate_exact : assert (!settled || candidate_matches);
      kill_clears : assert (!killed || !valid);
      onehot_source : assert (onehot == (valid ? NumSources'(1) << source : '0));
    end
  end
`else
  candidate_exact :
  assert property (@(posedge clk_i) disable iff (!rst_ni) settled |-> candidate_matches);

  kill_clears :
  assert property (@(posedge clk_i) disable iff (!rst_ni) killed |-> !valid);

  onehot_source :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      onehot == (valid ? NumSources'(1) << source : '0));
`endif

endmodule
