#include "Vmz_xshift.h"
#include "exu_tb.h"
#include "verilated.h"

int main(int argc, char** argv) {
  Verilated::commandArgs(argc, argv);
  if (argc < 2) {
    std::fprintf(stderr, "usage: %s VECTORS\n", argv[0]);
    return 2;
  }
  auto vectors = exu_read_vectors(argv[1], 8);
  auto* dut = new Vmz_xshift;
  ExuScore score{"mz_xshift"};

  for (const auto& vector : vectors) {
    dut->valid_i = 1;
    dut->op_i = vector.field[0];
    dut->lo_i = vector.field[1];
    dut->hi_i = vector.field[2];
    dut->amount_i = vector.field[3];
    dut->pos_i = vector.field[4];
    dut->len_i = vector.field[5];
    dut->old_i = vector.field[6];
    dut->eval();
    score.compare(vector, dut->result_o, vector.field[7], 0);
    score.checked++;
  }

  dut->final();
  delete dut;
  return score.finish(vectors.size());
}
