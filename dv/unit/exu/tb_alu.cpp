#include "Vmz_alu.h"
#include "exu_tb.h"
#include "verilated.h"

int main(int argc, char** argv) {
  Verilated::commandArgs(argc, argv);
  if (argc < 2) {
    std::fprintf(stderr, "usage: %s VECTORS\n", argv[0]);
    return 2;
  }
  auto vectors = exu_read_vectors(argv[1], 4);
  auto* dut = new Vmz_alu;
  ExuScore score{"mz_alu"};

  for (const auto& vector : vectors) {
    dut->fn_i = vector.field[0];
    dut->a_i = vector.field[1];
    dut->b_i = vector.field[2];
    dut->eval();
    score.compare(vector, dut->result_o, vector.field[3], 0);
    score.checked++;
  }

  dut->final();
  delete dut;
  return score.finish(vectors.size());
}
