/* C side of the top-level testbench */
#ifndef TB_TOP_H
#define TB_TOP_H

#include <stddef.h>
#include <stdint.h>

#include "lip_model.h"

void tb_mem_read_bytes(uint64_t address, void *data, size_t bytes);
void tb_mem_write_bytes(uint64_t address, const void *data, size_t bytes);
const struct lip_memory *tb_mem_port(void);
const struct lip_memory *tb_mem_snapshot_port(int index);
const struct lip_memory *tb_ingest_memory(void);
const struct lip_memory *tb_cs_ingest_memory(void);

#endif
