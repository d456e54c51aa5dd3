// Assertion failures counted by the simulator, for the final summary line
#include "verilated.h"

extern "C" int jr_tb_error_count() { return Verilated::threadContextp()->errorCount(); }
