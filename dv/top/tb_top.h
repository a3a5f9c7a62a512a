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

/* Model memory that can also mark every byte the model writes */
struct tb_tracked_memory {
    struct lip_sparse_memory *data;
    struct lip_sparse_memory *written;
};

struct lip_memory tb_tracked_port(struct tb_tracked_memory *tracked);
void tb_tracked_forget(struct tb_tracked_memory *tracked);
uint32_t tb_tracked_mask(struct tb_tracked_memory *tracked,
                         uint64_t beat_address);
void tb_tracked_fill(struct tb_tracked_memory *tracked, uint64_t address,
                     uint64_t bytes, uint32_t value);
long long tb_tracked_compare(struct tb_tracked_memory *tracked,
                             uint64_t address, uint64_t bytes,
                             const char *what);

#endif
