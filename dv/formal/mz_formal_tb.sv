// Random stimulus for every formal harness under Verilator.
module mz_formal_tb;

  localparam int unsigned NumHarnesses = 8;
  localparam int unsigned StimulusWidth = 384;
  localparam int unsigned NumWords = StimulusWidth / 32;
  localparam int unsigned NumCycles = 40000;
  localparam int unsigned ResetPeriod = 10000;
  localparam string Names[NumHarnesses] = '{
      "host_fifo",
      "store_buffer",
      "axi_arb",
      "irq_arb",
      "sys_arb",
      "irq",
      "dcache_mshr",
      "lsu_drain"
  };

  logic                                              clk;
  logic                                              rst_n;
  logic        [NumHarnesses-1:0][StimulusWidth-1:0] stimulus;
  logic        [NumHarnesses-1:0]                    checked;
  int unsigned                                       checks   [NumHarnesses];
  int unsigned                                       seed;
  int unsigned                                       missing;

  // HARNESSES
  // Each harness gets its own random bits and takes the low ones it needs.
  mz_host_fifo_formal u_host_fifo (
      .clk_i     (clk),
      .rst_ni    (rst_n),
      .stimulus_i(stimulus[0][63:0]),
      .checked_o (checked[0])
  );

  mz_store_buffer_formal u_store_buffer (
      .clk_i     (clk),
      .rst_ni    (rst_n),
      .stimulus_i(stimulus[1][223:0]),
      .checked_o (checked[1])
  );

  mz_axi_arb_formal u_axi_arb (
      .clk_i     (clk),
      .rst_ni    (rst_n),
      .stimulus_i(stimulus[2][95:0]),
      .checked_o (checked[2])
  );

  mz_irq_arb_formal u_irq_arb (
      .clk_i     (clk),
      .rst_ni    (rst_n),
      .stimulus_i(stimulus[3][329:0]),
      .checked_o (checked[3])
  );

  mz_sys_arb_formal u_sys_arb (
      .clk_i     (clk),
      .rst_ni    (rst_n),
      .stimulus_i(stimulus[4][63:0]),
      .checked_o (checked[4])
  );

  mz_irq_formal u_irq (
      .clk_i     (clk),
      .rst_ni    (rst_n),
      .stimulus_i(stimulus[5][143:0]),
      .checked_o (checked[5])
  );

  mz_dcache_mshr_formal u_dcache_mshr (
      .clk_i     (clk),
      .rst_ni    (rst_n),
      .stimulus_i(stimulus[6][383:0]),
      .checked_o (checked[6])
  );

  mz_lsu_drain_formal u_lsu_drain (
      .clk_i     (clk),
      .rst_ni    (rst_n),
      .stimulus_i(stimulus[7][223:0]),
      .checked_o (checked[7])
  );

  initial clk = 1'b0;
  always #1 clk = ~clk;

  // CHECK COUNTS
  always @(posedge clk) begin
    for (int h = 0; h < NumHarnesses; h++) begin
      if (rst_n && checked[h]) begin
        checks[h] <= checks[h] + 1;
      end
    end
  end

  // STIMULUS
  // The reset is applied again now and then, so that the harnesses also
  // start from a reset with traffic in flight.
  initial begin
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    void'($urandom(seed));
    for (int h = 0; h < NumHarnesses; h++) begin
      checks[h] = 0;
    end
    rst_n    = 1'b0;
    stimulus = '0;
    repeat (3) @(posedge clk);

    for (int unsigned cycle = 0; cycle < NumCycles; cycle++) begin
      @(negedge clk);
      rst_n = (cycle % ResetPeriod) >= 2;
      for (int h = 0; h < NumHarnesses; h++) begin
        for (int unsigned word = 0; word < NumWords; word++) begin
          stimulus[h][32*word+:32] = $urandom;
        end
      end
    end

    @(negedge clk);
    missing = 0;
    for (int h = 0; h < NumHarnesses; h++) begin
      $display("formal-sim: %s %0d cycles, %0d checked events, seed %0d", Names[h], NumCycles,
               checks[h], seed);
      if (checks[h] == 0) begin
        missing++;
      end
    end
    if (missing != 0) begin
      $fatal(1, "formal-sim: %0d harnesses counted no checked event", missing);
    end
    $finish;
  end

endmodule
