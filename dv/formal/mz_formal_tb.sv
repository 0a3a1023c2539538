// Random stimulus for one formal harness under Verilator.
module mz_formal_tb;

  localparam int unsigned StimulusWidth = `MZ_FORMAL_STIMULUS;
  localparam int unsigned NumWords = (StimulusWidth + 31) / 32;
  localparam int unsigned NumCycles = 40000;
  localparam int unsigned ResetPeriod = 10000;

  logic                            clk;
  logic                            rst_n;
  logic        [StimulusWidth-1:0] stimulus;
  logic        [  32*NumWords-1:0] random_bits;
  logic                            checked;
  int unsigned                     checks;
  int unsigned                     seed;

  `MZ_FORMAL_HARNESS u_harness (
      .clk_i     (clk),
      .rst_ni    (rst_n),
      .stimulus_i(stimulus),
      .checked_o (checked)
  );

  initial clk = 1'b0;
  always #1 clk = ~clk;

  // CHECK COUNT
  always @(posedge clk) begin
    if (rst_n && checked) begin
      checks <= checks + 1;
    end
  end

  // STIMULUS
  // The reset is applied again now and then so that each run also starts
  // from a reset with traffic in flight.
  initial begin
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    void'($urandom(seed));
    checks   = 0;
    rst_n    = 1'b0;
    stimulus = '0;
    repeat (3) @(posedge clk);

    for (int unsigned cycle = 0; cycle < NumCycles; cycle++) begin
      @(negedge clk);
      rst_n = (cycle % ResetPeriod) >= 2;
      for (int unsigned word = 0; word < NumWords; word++) begin
        random_bits[32*word+:32] = $urandom;
      end
      stimulus = random_bits[StimulusWidth-1:0];
    end

    @(negedge clk);
    if (checks == 0) begin
      $fatal(1, "formal-sim: %m counted no checked event");
    end
    $display("formal-sim: %0d cycles, %0d checked events, seed %0d", NumCycles, checks, seed);
    $finish;
  end

endmodule
