// Runs the time-0 stop model through its initial blocks.
#include <memory>

#include "Vstops_time0.h"
#include "verilated.h"

int main(int argc, char** argv) {
  const std::unique_ptr<VerilatedContext> context{new VerilatedContext};
  context->commandArgs(argc, argv);

  // Every illegal instance stops, so a stop must not end the run before the others are seen.
  context->fatalOnError(false);

  const std::unique_ptr<Vstops_time0> top{new Vstops_time0{context.get(), "stops_time0"}};
  top->eval();
  top->final();
  return 0;
}
