#include <memory>

#include "verilated.h"
#if VM_COVERAGE
#include "verilated_cov.h"
#endif

// the model's class and header are named by TB_MODEL, which the build defines
#define TB_STRING_(text) #text
#define TB_STRING(text) TB_STRING_(text)
#include TB_STRING(TB_MODEL.h)

// $error and failed assertions count and the run goes on, as in the other simulator, and
// $fatal ends the run through gotFinish so the coverage data is still written
int main(int argc, char** argv) {
    const std::unique_ptr<VerilatedContext> context{new VerilatedContext};
    context->errorLimit(1000000);
    context->fatalOnError(false);
    context->commandArgs(argc, argv);

    const std::unique_ptr<TB_MODEL> top{new TB_MODEL{context.get(), ""}};
    while (!context->gotFinish()) {
        top->eval();
        if (!top->eventsPending()) {
            break;
        }
        context->time(top->nextTimeSlot());
    }
    if (!context->gotFinish()) {
        VL_PRINTF("%%Error: simulation ran out of events before $finish\n");
        context->gotError(true);
    }
    top->final();

#if VM_COVERAGE
    if (context->commandArgsPlusMatch("verilator+coverage+file+")[0] != '\0') {
        context->coveragep()->write();
    }
#endif
    return (context->gotError() || context->errorCount() > 0) ? 1 : 0;
}
