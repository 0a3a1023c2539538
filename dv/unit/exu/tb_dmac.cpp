#include "Vmz_dmac.h"
#include "exu_tb.h"
#include "verilated.h"

int main(int argc, char** argv) {
  Verilated::commandArgs(argc, argv);
  if (argc < 2) {
    std::fprintf(stderr, "usage: %s VECTORS [SEED]\n", argv[0]);
    return 2;
  }
  auto vectors = exu_read_vectors(argv[1], 8);
  std::mt19937_64 rng(argc > 2 ? std::strtoull(argv[2], nullptr, 0) : 1);
  auto* dut = new Vmz_dmac;
  ExuScore score{"mz_dmac"};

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
  // EX1 inputs carry random values during stalls and bubbles. The unit
  // registers acc_i, so acc_i carries the accumulator of the operation that is
  // in EX3 in the next cycle, and is random when there is none. DMUL vectors
  // carry a random accumulator that the unit must ignore.
  long ex2 = -1;
  long ex3 = -1;
  size_t next = 0;
  uint64_t cycle = 0;
  uint64_t stalls = 0;
  while (next < vectors.size() || ex2 >= 0 || ex3 >= 0) {
    bool advance = (rng() % 4) != 0;
    bool issue = advance && next < vectors.size() && (rng() % 8) != 0;
    dut->advance_i = advance;
    if (issue) {
      const auto& field = vectors[next].field;
      dut->valid_i = 1;
      dut->form_i = field[0];
      dut->three_reg_i = field[1];
      dut->sh_i = field[2];
      dut->x0_i = field[3];
      dut->x1_i = field[4];
      dut->t_i = field[5];
    } else {
      dut->valid_i = advance ? 0 : (rng() & 1);
      dut->three_reg_i = rng() & 1;
      dut->form_i = rng() & 1;
      dut->sh_i = dut->three_reg_i ? (rng() % 32) : (rng() % 64);
      dut->x0_i = rng();
      dut->x1_i = rng();
      dut->t_i = rng();
    }
    long next_ex3 = advance ? ex2 : ex3;
    dut->acc_i = next_ex3 >= 0 ? vectors[next_ex3].field[6] : rng();
    stalls += !advance;

    dut->clk_i = 0;
    dut->eval();
    if (ex3 >= 0) {
      score.compare(vectors[ex3], dut->result_o, vectors[ex3].field[7], cycle);
      if (advance) score.checked++;
    }

    dut->clk_i = 1;
    dut->eval();
    cycle++;
    if (advance) {
      ex3 = ex2;
      ex2 = issue ? static_cast<long>(next++) : -1;
    }
  }

  std::printf("mz_dmac: %" PRIu64 " cycles, %" PRIu64 " stall cycles\n", cycle, stalls);
  dut->final();
  delete dut;
  return score.finish(vectors.size());
}
