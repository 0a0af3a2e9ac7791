// Card memory model calls outside DPI

#ifndef TB_PERF_MEM_H
#define TB_PERF_MEM_H

#include "svdpi.h"

class VerilatedSerialize;
class VerilatedDeserialize;

extern "C" {
void tb_perf_mem_set_latency(int cycles);
void tb_perf_mem_write(long long line, const svBitVecVal* data);
void tb_perf_mem_read(long long line, svBitVecVal* data);
void tb_perf_mem_reset_stats();
}

void tb_perf_mem_save(VerilatedSerialize& out);
void tb_perf_mem_restore(VerilatedDeserialize& in);

#endif
