#include <memory>

#include "verilated.h"

#define COVERAGE_STRING(x) #x
#define COVERAGE_HEADER(x) COVERAGE_STRING(x)
#include COVERAGE_HEADER(TOP_CLASS.h)

int main(int argc, char** argv) {
    const std::unique_ptr<VerilatedContext> context{new VerilatedContext};
    context->threads(1);
    context->commandArgs(argc, argv);

    // a failed check ends the run as in the simulator, but the coverage of the cycles
    // before it is still written
    context->fatalOnError(false);
    context->errorLimit(1 << 30);

    const std::unique_ptr<TOP_CLASS> top{new TOP_CLASS{context.get(), ""}};
    while (!context->gotFinish()) {
        top->eval();
        if (!top->eventsPending()) break;
        context->time(top->nextTimeSlot());
    }
    if (!context->gotFinish()) VL_PRINTF("simulation stopped without $finish\n");

    top->final();
    context->coveragep()->write();
    return context->gotError() ? 1 : 0;
}
