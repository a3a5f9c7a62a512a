/* Sparse memory behind the testbench AXI model */
#include <stdint.h>
#include <stdlib.h>
#include <string.h>
#include <time.h>

#include "svdpi.h"
#include "tb_top.h"

static struct lip_sparse_memory *store;
static struct lip_memory port;

static const struct lip_memory *store_port(void)
{
    if (!store) {
        store = lip_sparse_memory_new();
        port = lip_sparse_memory_port(store);
    }
    return &port;
}

void tb_mem_read_bytes(uint64_t address, void *data, size_t bytes)
{
    const struct lip_memory *memory = store_port();

    memory->read(memory->context, address, data, bytes);
}

void tb_mem_write_bytes(uint64_t address, const void *data, size_t bytes)
{
    const struct lip_memory *memory = store_port();

    memory->write(memory->context, address, data, bytes);
}

/* Port for the reference model */
const struct lip_memory *tb_mem_port(void)
{
    return store_port();
}

/* DPI: beats and words */
void tb_mem_read_beat(long long address, svBitVecVal *data)
{
    uint32_t words[8];
    int i;

    tb_mem_read_bytes((uint64_t)address, words, sizeof words);
    for (i = 0; i < 8; i++)
        data[i] = words[i];
}

void tb_mem_write_beat(long long address, const svBitVecVal *data,
                       const svBitVecVal *strobe)
{
    uint8_t bytes[32];
    uint32_t mask = strobe[0];
    int i;

    tb_mem_read_bytes((uint64_t)address, bytes, sizeof bytes);
    for (i = 0; i < 32; i++) {
        if (mask & (1u << i))
            bytes[i] = (uint8_t)(data[i / 4] >> (8 * (i % 4)));
    }
    tb_mem_write_bytes((uint64_t)address, bytes, sizeof bytes);
}

int tb_mem_read32(long long address)
{
    uint32_t word;

    tb_mem_read_bytes((uint64_t)address, &word, sizeof word);
    return (int)word;
}

void tb_mem_write32(long long address, int value)
{
    uint32_t word = (uint32_t)value;

    tb_mem_write_bytes((uint64_t)address, &word, sizeof word);
}

void tb_mem_fill(long long address, long long bytes, int value)
{
    uint32_t word = (uint32_t)value;
    long long i;

    for (i = 0; i + 4 <= bytes; i += 4)
        tb_mem_write_bytes((uint64_t)(address + i), &word, sizeof word);
}

/* The port stays valid, so a new store replaces the old one at once */
void tb_mem_clear(void)
{
    lip_sparse_memory_free(store);
    store = NULL;
    store_port();
}

/*
 * Copies of one memory area, taken at pass boundaries by the AXI model. A
 * copy reads like the whole memory, with the area as it was at the copy.
 */
#define SNAPSHOTS 2

struct snapshot {
    uint64_t address;
    uint64_t bytes;
    uint8_t *data;
};

static struct snapshot snapshots[SNAPSHOTS];

void tb_mem_snapshot(int index, long long address, long long bytes)
{
    struct snapshot *copy = &snapshots[index];

    free(copy->data);
    copy->address = (uint64_t)address;
    copy->bytes = (uint64_t)bytes;
    copy->data = malloc((size_t)bytes);
    tb_mem_read_bytes(copy->address, copy->data, (size_t)bytes);
}

static void snapshot_read(void *context, uint64_t address, void *data,
                          size_t bytes)
{
    const struct snapshot *copy = context;
    uint64_t end = copy->address + copy->bytes;
    uint8_t *out = data;

    while (bytes > 0) {
        size_t chunk = bytes;

        if (address >= copy->address && address < end) {
            if (chunk > end - address)
                chunk = (size_t)(end - address);
            memcpy(out, copy->data + (address - copy->address), chunk);
        } else {
            if (address < copy->address && chunk > copy->address - address)
                chunk = (size_t)(copy->address - address);
            tb_mem_read_bytes(address, out, chunk);
        }
        out += chunk;
        address += chunk;
        bytes -= chunk;
    }
}

static void snapshot_write(void *context, uint64_t address, const void *data,
                           size_t bytes)
{
    (void)context;
    (void)address;
    (void)data;
    (void)bytes;
}

/* NULL while that copy has not been taken */
const struct lip_memory *tb_mem_snapshot_port(int index)
{
    static struct lip_memory ports[SNAPSHOTS];

    if (index < 0 || index >= SNAPSHOTS || !snapshots[index].data)
        return NULL;
    ports[index].context = &snapshots[index];
    ports[index].read = snapshot_read;
    ports[index].write = snapshot_write;
    return &ports[index];
}

double tb_wall_seconds(void)
{
    struct timespec now;

    clock_gettime(CLOCK_MONOTONIC, &now);
    return (double)now.tv_sec + 1e-9 * (double)now.tv_nsec;
}
