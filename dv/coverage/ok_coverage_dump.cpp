#include "verilated.h"
#include "verilated_cov.h"

// written to the working folder, where the coverage script picks it up after the run
extern "C" void ok_coverage_dump() {
  Verilated::threadContextp()->coveragep()->write("coverage_dump.dat");
}
