#include "Vmz_mul32.h"
#include "exu_tb.h"
#include "verilated.h"

int main(int argc, char** argv) {
  Verilated::commandArgs(argc, argv);
  if (argc < 2) {
    std::fprintf(stderr, "usage: %s VECTORS [SEED]\n", argv[0]);
    return 2;
  }
  auto vectors = exu_read_vectors(argv[1], 4);
  std::mt19937_64 rng(argc > 2 ? std::strtoull(argv[2], nullptr, 0) : 1);
  auto* dut = new Vmz_mul32;
  ExuScore score{"mz_mul32"};

  // RESET
  dut->clk_i = 0;
  dut->rst_ni = 0;
  dut->advance_i = 0;
  dut->valid_i = 0;
  dut->eval();
  for (int edge = 0; edge < 4; edge++) {
    dut->clk_i = !dut->clk_i;
    dut->eval();
  }
  dut->rst_ni = 1;

  // PIPELINE
  // While advance_i is low the EX1 inputs carry random values, so a register
  // that loads during a stall corrupts the result.
  long ex2 = -1;
  size_t next = 0;
  uint64_t cycle = 0;
  uint64_t stalls = 0;
  while (next < vectors.size() || ex2 >= 0) {
    bool advance = (rng() % 4) != 0;
    bool issue = advance && next < vectors.size() && (rng() % 8) != 0;
    dut->advance_i = advance;
    if (issue) {
      dut->valid_i = 1;
      dut->fn_i = vectors[next].field[0];
      dut->a_i = vectors[next].field[1];
      dut->b_i = vectors[next].field[2];
    } else {
      dut->valid_i = advance ? 0 : (rng() & 1);
      dut->fn_i = rng() % 6;
      dut->a_i = rng();
      dut->b_i = rng();
    }
    stalls += !advance;

    dut->clk_i = 0;
    dut->eval();
    if (ex2 >= 0) {
      score.compare(vectors[ex2], dut->result_o, vectors[ex2].field[3], cycle);
      if (advance) score.checked++;
    }

    dut->clk_i = 1;
    dut->eval();
    cycle++;
    if (advance) ex2 = issue ? static_cast<long>(next++) : -1;
  }

  std::printf("mz_mul32: %" PRIu64 " cycles, %" PRIu64 " stall cycles\n", cycle, stalls);
  dut->final();
  delete dut;
  return score.finish(vectors.size());
}
