#include "svdpi.h"
#include "verilated.h"

extern "C" int tsh_tb_error_count() { return Verilated::threadContextp()->errorCount(); }
