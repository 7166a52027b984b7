/* Reference model DPI-C wrappers */

#include <string.h>

#include "abx_model.h"
#include "svdpi.h"

/* Verilator builds C sources as C++, and DPI needs C linkage */
#ifdef __cplusplus
extern "C" {
#endif

#define DPI_QUEUES 8

static abx_mem *model_mem;
static abx_build model_build;
static abx_queue model_queue[DPI_QUEUES];
static abx_job_result model_result;

static abx_mem *memory(void)
{
    if (model_mem == NULL) {
        model_mem = abx_mem_create();
        abx_build_server(&model_build);
    }
    return model_mem;
}

static int queue_ok(int queue)
{
    return queue >= 0 && queue < DPI_QUEUES;
}

static void put_byte(const svOpenArrayHandle array, int index, uint8_t value)
{
    if (index < svSize(array, 1)) {
        *(uint8_t *)svGetArrElemPtr1(array, svLow(array, 1) + index) = value;
    }
}

void abx_model_init(int build)
{
    abx_mem *mem = memory();
    abx_mem_clear(mem);
    abx_job_result_free(&model_result);
    memset(model_queue, 0, sizeof(model_queue));
    if (build == 1) {
        abx_build_edge(&model_build);
    } else if (build == 2) {
        abx_build_small(&model_build);
    } else {
        abx_build_server(&model_build);
    }
    abx_mem_set_beat(mem, model_build.beat_bytes);
}

void abx_model_mem_write(long long address, char data)
{
    uint8_t byte = (uint8_t)data;
    abx_mem_write(memory(), (uint64_t)address, &byte, 1);
}

void abx_model_mem_load(long long address, const svOpenArrayHandle data)
{
    int low = svLow(data, 1);
    int size = svSize(data, 1);
    int i;
    for (i = 0; i < size; i++) {
        uint8_t byte = *(const uint8_t *)svGetArrElemPtr1(data, low + i);
        abx_mem_write(memory(), (uint64_t)address + (uint64_t)i, &byte, 1);
    }
}

char abx_model_mem_read(long long address)
{
    uint8_t byte;
    abx_mem_read(memory(), (uint64_t)address, &byte, 1);
    return (char)byte;
}

void abx_model_mem_error(long long address, long long length, int response, int directions)
{
    abx_mem_add_error(memory(), (uint64_t)address, (uint64_t)length, response, directions);
}

void abx_model_mem_clear_errors(void)
{
    abx_mem_clear_errors(memory());
}

void abx_model_queue_config(int queue, long long desc_address, long long avail_address,
                            long long used_address, int size)
{
    abx_queue_regs regs;
    if (!queue_ok(queue)) {
        return;
    }
    regs.desc_address = (uint64_t)desc_address;
    regs.avail_address = (uint64_t)avail_address;
    regs.used_address = (uint64_t)used_address;
    regs.size = (uint32_t)size;
    abx_queue_init(&model_queue[queue], &regs);
}

void abx_model_queue_reset(int queue)
{
    abx_queue_regs regs;
    if (!queue_ok(queue)) {
        return;
    }
    regs = model_queue[queue].regs;
    abx_queue_init(&model_queue[queue], &regs);
}

int abx_model_queue_step(int queue)
{
    if (!queue_ok(queue)) {
        return ABX_MODEL_LIMIT;
    }
    return abx_queue_step(&model_queue[queue], &model_build, memory(), &model_result);
}

void abx_model_queue_state(int queue, int *last_avail, int *used_idx, int *needs_reset,
                           int *fault_code, long long *fault_address)
{
    const abx_queue *state;
    if (!queue_ok(queue)) {
        return;
    }
    state = &model_queue[queue];
    *last_avail = state->last_avail;
    *used_idx = state->used_idx;
    *needs_reset = state->needs_reset;
    *fault_code = state->fault;
    *fault_address = (long long)state->fault_address;
}

int abx_model_run_job(int queue, int head)
{
    abx_mem_port port;
    if (!queue_ok(queue)) {
        return ABX_MODEL_LIMIT;
    }
    abx_mem_port_init(&port, memory());
    return abx_job_run(&model_build, &model_queue[queue].regs, (uint16_t)head, &port,
                       &model_result);
}

void abx_model_job_result(int *code, int *detail, long long *fault_burst, long long *fault_beat,
                          int *used_id, int *used_len)
{
    *code = model_result.ring_fault ? -1 : model_result.code;
    *detail = model_result.detail;
    *fault_burst = (long long)model_result.fault.burst_address;
    *fault_beat = (long long)model_result.fault.beat_address;
    *used_id = (int)model_result.used_id;
    *used_len = (int)model_result.used_len;
}

int abx_model_job_status(long long *address, const svOpenArrayHandle data,
                         const svOpenArrayHandle known)
{
    int i;

    *address = (long long)model_result.status_address;
    for (i = 0; i < 16; i++) {
        put_byte(data, i, model_result.status[i]);
        put_byte(known, i, model_result.status_known[i]);
    }
    if (!model_result.status_valid) {
        return 0;
    }
    return model_result.status_write_failed ? 2 : 1;
}

int abx_model_job_write_count(void)
{
    return (int)model_result.write_count;
}

void abx_model_job_write(int index, long long *address, int *length)
{
    *address = 0;
    *length = 0;
    if (index < 0 || (uint32_t)index >= model_result.write_count) {
        return;
    }
    *address = (long long)model_result.writes[index].address;
    *length = (int)model_result.writes[index].length;
}

int abx_model_job_write_data(int index, long long offset, const svOpenArrayHandle data)
{
    const abx_write *write;
    int count = 0;

    if (index < 0 || (uint32_t)index >= model_result.write_count || offset < 0) {
        return 0;
    }
    write = &model_result.writes[index];
    while (count < svSize(data, 1) && (uint64_t)offset + (uint64_t)count < write->length) {
        put_byte(data, count, model_result.data[write->offset + (uint64_t)offset + count]);
        count++;
    }
    return count;
}

char abx_model_job_write_byte(int index, long long offset)
{
    const abx_write *write;

    if (index < 0 || (uint32_t)index >= model_result.write_count || offset < 0) {
        return 0;
    }
    write = &model_result.writes[index];
    if ((uint64_t)offset >= write->length) {
        return 0;
    }
    return (char)model_result.data[write->offset + (uint64_t)offset];
}

int abx_model_job_unspecified_count(void)
{
    return (int)model_result.unspecified_count;
}

void abx_model_job_unspecified(int index, long long *address, long long *length)
{
    *address = 0;
    *length = 0;
    if (index < 0 || (uint32_t)index >= model_result.unspecified_count) {
        return;
    }
    *address = (long long)model_result.unspecified[index].address;
    *length = (long long)model_result.unspecified[index].length;
}

void abx_model_job_apply(void)
{
    abx_job_apply(&model_result, memory());
}

#ifdef __cplusplus
}
#endif
