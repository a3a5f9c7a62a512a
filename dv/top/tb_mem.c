/* Sparse memory behind the testbench AXI model */
#include <stdint.h>
#include <stdio.h>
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

/*
 * Tracked model memory. Marking starts with the first forget, so that models
 * that never ask for their written bytes pay nothing for them.
 */
static void tracked_read(void *context, uint64_t address, void *data,
                         size_t bytes)
{
    struct tb_tracked_memory *tracked = context;
    struct lip_memory data_port = lip_sparse_memory_port(tracked->data);

    data_port.read(data_port.context, address, data, bytes);
}

static void tracked_write(void *context, uint64_t address, const void *data,
                          size_t bytes)
{
    struct tb_tracked_memory *tracked = context;
    struct lip_memory data_port = lip_sparse_memory_port(tracked->data);
    uint8_t marks[64];

    data_port.write(data_port.context, address, data, bytes);
    if (!tracked->written)
        return;
    memset(marks, 0xFF, sizeof marks);
    while (bytes > 0) {
        size_t chunk = bytes < sizeof marks ? bytes : sizeof marks;
        struct lip_memory written_port =
            lip_sparse_memory_port(tracked->written);

        written_port.write(written_port.context, address, marks, chunk);
        address += chunk;
        bytes -= chunk;
    }
}

struct lip_memory tb_tracked_port(struct tb_tracked_memory *tracked)
{
    struct lip_memory port;

    if (!tracked->data)
        tracked->data = lip_sparse_memory_new();
    port.context = tracked;
    port.read = tracked_read;
    port.write = tracked_write;
    return port;
}

void tb_tracked_forget(struct tb_tracked_memory *tracked)
{
    lip_sparse_memory_free(tracked->written);
    tracked->written = lip_sparse_memory_new();
}

/* Bit i set when the model wrote byte i of the 32-byte beat */
uint32_t tb_tracked_mask(struct tb_tracked_memory *tracked,
                         uint64_t beat_address)
{
    struct lip_memory written_port;
    uint8_t marks[32];
    uint32_t mask = 0;
    int i;

    if (!tracked->written)
        return 0;
    written_port = lip_sparse_memory_port(tracked->written);
    written_port.read(written_port.context, beat_address & ~(uint64_t)31,
                      marks, sizeof marks);
    for (i = 0; i < 32; i++)
        if (marks[i])
            mask |= 1u << i;
    return mask;
}

/* Preset contents, written alike into the testbench memory, unmarked */
void tb_tracked_fill(struct tb_tracked_memory *tracked, uint64_t address,
                     uint64_t bytes, uint32_t value)
{
    struct lip_memory data_port = lip_sparse_memory_port(tracked->data);
    uint64_t i;

    for (i = 0; i + 4 <= bytes; i += 4) {
        lip_memory_write_word(&data_port, address + i, value);
        lip_memory_write_word(store_port(), address + i, value);
    }
}

long long tb_tracked_compare(struct tb_tracked_memory *tracked,
                             uint64_t address, uint64_t bytes,
                             const char *what)
{
    struct lip_memory data_port = lip_sparse_memory_port(tracked->data);
    struct lip_mismatch first;
    uint64_t bad;

    memset(&first, 0, sizeof first);
    bad = lip_model_compare_region(&data_port, store_port(), address, bytes,
                                   &first);
    if (bad)
        printf("%s: %llu words differ in 0x%010llx + 0x%llx, first at "
               "0x%010llx: expected 0x%08x, seen 0x%08x\n",
               what, (unsigned long long)bad, (unsigned long long)address,
               (unsigned long long)bytes, (unsigned long long)first.address,
               first.expected, first.actual);
    return (long long)bad;
}

double tb_wall_seconds(void)
{
    struct timespec now;

    clock_gettime(CLOCK_MONOTONIC, &now);
    return (double)now.tv_sec + 1e-9 * (double)now.tv_nsec;
}
