/* Abony-MXU reference model: host memory, chain walk and rings */

#include <stdlib.h>
#include <string.h>

#include "abx_model.h"

/* Sparse memory of 4 KiB pages in an open-addressed table */
#define PAGE_BITS 12
#define PAGE_BYTES (1u << PAGE_BITS)

typedef struct mem_page {
    uint64_t number;
    uint8_t *bytes;
} mem_page;

typedef struct mem_error {
    uint64_t first;
    uint64_t last;
    int response;
    int directions;
} mem_error;

struct abx_mem {
    mem_page *pages;
    size_t page_slots;
    size_t page_count;
    mem_error *errors;
    size_t error_count;
    size_t error_slots;
    uint32_t beat_bytes;
};

static size_t page_hash(uint64_t number, size_t slots)
{
    return (size_t)((number * 0x9E3779B97F4A7C15ull) >> 20) & (slots - 1);
}

abx_mem *abx_mem_create(void)
{
    abx_mem *mem = (abx_mem *)calloc(1, sizeof(abx_mem));
    if (mem == NULL) {
        return NULL;
    }
    mem->page_slots = 1024;
    mem->pages = (mem_page *)calloc(mem->page_slots, sizeof(mem_page));
    mem->beat_bytes = 64;
    if (mem->pages == NULL) {
        free(mem);
        return NULL;
    }
    return mem;
}

void abx_mem_clear(abx_mem *mem)
{
    size_t i;
    for (i = 0; i < mem->page_slots; i++) {
        free(mem->pages[i].bytes);
        mem->pages[i].bytes = NULL;
    }
    mem->page_count = 0;
    abx_mem_clear_errors(mem);
}

void abx_mem_free(abx_mem *mem)
{
    if (mem == NULL) {
        return;
    }
    abx_mem_clear(mem);
    free(mem->pages);
    free(mem->errors);
    free(mem);
}

static mem_page *page_find(const abx_mem *mem, uint64_t number)
{
    size_t slot = page_hash(number, mem->page_slots);
    while (mem->pages[slot].bytes != NULL) {
        if (mem->pages[slot].number == number) {
            return &mem->pages[slot];
        }
        slot = (slot + 1) & (mem->page_slots - 1);
    }
    return NULL;
}

static void page_insert(mem_page *pages, size_t slots, uint64_t number, uint8_t *bytes)
{
    size_t slot = page_hash(number, slots);
    while (pages[slot].bytes != NULL) {
        slot = (slot + 1) & (slots - 1);
    }
    pages[slot].number = number;
    pages[slot].bytes = bytes;
}

static uint8_t *page_get(abx_mem *mem, uint64_t number)
{
    mem_page *page = page_find(mem, number);
    uint8_t *bytes;

    if (page != NULL) {
        return page->bytes;
    }

    /* grow the table at half load */
    if (2 * (mem->page_count + 1) > mem->page_slots) {
        size_t slots = 2 * mem->page_slots;
        mem_page *pages = (mem_page *)calloc(slots, sizeof(mem_page));
        size_t i;
        if (pages == NULL) {
            return NULL;
        }
        for (i = 0; i < mem->page_slots; i++) {
            if (mem->pages[i].bytes != NULL) {
                page_insert(pages, slots, mem->pages[i].number, mem->pages[i].bytes);
            }
        }
        free(mem->pages);
        mem->pages = pages;
        mem->page_slots = slots;
    }

    bytes = (uint8_t *)calloc(PAGE_BYTES, 1);
    if (bytes == NULL) {
        return NULL;
    }
    page_insert(mem->pages, mem->page_slots, number, bytes);
    mem->page_count++;
    return bytes;
}

void abx_mem_write(abx_mem *mem, uint64_t address, const uint8_t *data, uint64_t length)
{
    while (length > 0) {
        uint32_t offset = (uint32_t)(address & (PAGE_BYTES - 1));
        uint64_t chunk = PAGE_BYTES - offset;
        uint8_t *bytes = page_get(mem, address >> PAGE_BITS);
        if (chunk > length) {
            chunk = length;
        }
        if (bytes != NULL) {
            memcpy(bytes + offset, data, (size_t)chunk);
        }
        address += chunk;
        data += chunk;
        length -= chunk;
    }
}

void abx_mem_read(const abx_mem *mem, uint64_t address, uint8_t *data, uint64_t length)
{
    while (length > 0) {
        uint32_t offset = (uint32_t)(address & (PAGE_BYTES - 1));
        uint64_t chunk = PAGE_BYTES - offset;
        const mem_page *page = page_find(mem, address >> PAGE_BITS);
        if (chunk > length) {
            chunk = length;
        }
        if (page != NULL) {
            memcpy(data, page->bytes + offset, (size_t)chunk);
        } else {
            memset(data, 0, (size_t)chunk);
        }
        address += chunk;
        data += chunk;
        length -= chunk;
    }
}

int abx_mem_add_error(abx_mem *mem, uint64_t address, uint64_t length, int response,
                      int directions)
{
    if (length == 0) {
        return 0;
    }
    if (mem->error_count == mem->error_slots) {
        size_t slots = mem->error_slots ? 2 * mem->error_slots : 16;
        mem_error *errors = (mem_error *)realloc(mem->errors, slots * sizeof(mem_error));
        if (errors == NULL) {
            return -1;
        }
        mem->errors = errors;
        mem->error_slots = slots;
    }
    mem->errors[mem->error_count].first = address;
    mem->errors[mem->error_count].last = address + length - 1;
    mem->errors[mem->error_count].response = response;
    mem->errors[mem->error_count].directions = directions;
    mem->error_count++;
    return 0;
}

void abx_mem_clear_errors(abx_mem *mem)
{
    mem->error_count = 0;
}

void abx_mem_set_beat(abx_mem *mem, uint32_t beat_bytes)
{
    mem->beat_bytes = beat_bytes ? beat_bytes : 1;
}

/*
 * The device reads whole beats, so a read fails when any beat it touches
 * overlaps an error range, even outside the requested bytes. Returns the
 * lowest failing beat. Writes fail only on the bytes they strobe.
 */
uint64_t abx_mem_fault(const abx_mem *mem, uint64_t address, uint64_t length, int direction,
                       int *response)
{
    uint64_t beat = mem->beat_bytes;
    uint64_t first = address;
    uint64_t last = address + length - 1;
    uint64_t best = 0;
    int found = 0;
    size_t i;

    *response = 0;
    if (length == 0) {
        return 0;
    }
    if (direction == ABX_ERROR_READ) {
        first -= first % beat;
        last = last - last % beat + beat - 1;
    }
    for (i = 0; i < mem->error_count; i++) {
        const mem_error *error = &mem->errors[i];
        uint64_t hit;
        if ((error->directions & direction) == 0 || error->last < first || error->first > last) {
            continue;
        }
        hit = error->first > first ? error->first : first;
        hit -= hit % beat;
        if (!found || hit < best) {
            best = hit;
            *response = error->response;
            found = 1;
        }
    }
    return best;
}

static int mem_port_read(void *context, uint64_t address, uint8_t *data, uint32_t length,
                         uint64_t *fault_beat)
{
    const abx_mem *mem = (const abx_mem *)context;
    int response;
    *fault_beat = abx_mem_fault(mem, address, length, ABX_ERROR_READ, &response);
    abx_mem_read(mem, address, data, length);
    return response;
}

static int mem_port_write_check(void *context, uint64_t address, uint64_t length,
                                uint64_t *fault_beat)
{
    const abx_mem *mem = (const abx_mem *)context;
    int response;
    *fault_beat = abx_mem_fault(mem, address, length, ABX_ERROR_WRITE, &response);
    return response;
}

void abx_mem_port_init(abx_mem_port *port, abx_mem *mem)
{
    port->read = mem_port_read;
    port->write_check = mem_port_write_check;
    port->context = mem;
    port->beat_bytes = mem->beat_bytes;
}

/* Split-ring descriptor */
typedef struct desc {
    uint64_t address;
    uint32_t length;
    uint16_t flags;
    uint16_t next;
} desc;

static uint64_t load_le(const uint8_t *bytes, int count)
{
    uint64_t value = 0;
    int i;
    for (i = count - 1; i >= 0; i--) {
        value = (value << 8) | bytes[i];
    }
    return value;
}

static void store_le(uint8_t *bytes, uint64_t value, int count)
{
    int i;
    for (i = 0; i < count; i++) {
        bytes[i] = (uint8_t)(value >> (8 * i));
    }
}

static int desc_read(const abx_mem_port *mem, uint64_t address, desc *entry, uint64_t *beat)
{
    uint8_t raw[16];
    int response = mem->read(mem->context, address, raw, 16, beat);
    entry->address = load_le(raw, 8);
    entry->length = (uint32_t)load_le(raw + 8, 4);
    entry->flags = (uint16_t)load_le(raw + 12, 2);
    entry->next = (uint16_t)load_le(raw + 14, 2);
    return response;
}

void abx_job_result_init(abx_job_result *result)
{
    memset(result, 0, sizeof(*result));
}

void abx_job_result_free(abx_job_result *result)
{
    free(result->writes);
    free(result->data);
    free(result->unspecified);
    abx_job_result_init(result);
}

static int add_write(abx_job_result *result, uint64_t address, const uint8_t *data, uint64_t length)
{
    abx_write *writes = (abx_write *)realloc(result->writes,
                                             (result->write_count + 1) * sizeof(abx_write));
    uint8_t *bytes;
    if (writes == NULL) {
        return ABX_MODEL_LIMIT;
    }
    result->writes = writes;
    bytes = (uint8_t *)realloc(result->data, (size_t)(result->data_length + length));
    if (bytes == NULL) {
        return ABX_MODEL_LIMIT;
    }
    result->data = bytes;
    memcpy(result->data + result->data_length, data, (size_t)length);
    writes[result->write_count].address = address;
    writes[result->write_count].length = length;
    writes[result->write_count].offset = result->data_length;
    result->write_count++;
    result->data_length += length;
    return 0;
}

static int add_unspecified(abx_job_result *result, uint64_t address, uint64_t length)
{
    abx_write *ranges = (abx_write *)realloc(result->unspecified,
                                             (result->unspecified_count + 1) * sizeof(abx_write));
    if (ranges == NULL) {
        return ABX_MODEL_LIMIT;
    }
    result->unspecified = ranges;
    ranges[result->unspecified_count].address = address;
    ranges[result->unspecified_count].length = length;
    ranges[result->unspecified_count].offset = 0;
    result->unspecified_count++;
    return 0;
}

/* End the job with a code, detail and faulting address */
static int job_fail(abx_job_result *result, uint8_t code, uint8_t detail, uint64_t address)
{
    result->code = code;
    result->detail = detail;
    result->fault.detail = detail;
    result->fault.burst_address = address;
    result->fault.beat_address = address;
    return code;
}

/* Record a read failure of a chain structure, which is one burst */
static int chain_read_fail(abx_job_result *result, const abx_mem_port *mem, uint64_t address,
                           uint64_t beat, uint8_t detail)
{
    return job_fail(result, ABX_ST_READ_ERROR, detail,
                    abx_burst_address(address, beat, mem->beat_bytes));
}

/* Descriptor-table read errors put the queue into needs-reset */
static int ring_read_fail(abx_job_result *result, const abx_mem_port *mem, uint64_t address,
                          uint64_t beat)
{
    result->ring_fault = ABX_RING_READ_ERROR;
    result->ring_fault_address = abx_burst_address(address, beat, mem->beat_bytes);
    return -1;
}

/* Walk steps 1 to 3: collect the descriptors of the chain at head */
static int walk_chain(const abx_queue_regs *regs, uint16_t head, const abx_mem_port *mem,
                      abx_job_result *result, desc *chain, uint32_t *count)
{
    uint64_t table = regs->desc_address;
    uint32_t index_limit = regs->size;
    uint32_t limit;
    int indirect = 0;
    uint64_t address;
    uint64_t beat;
    uint32_t position;
    desc entry;

    *count = 0;
    if (head >= regs->size) {
        return job_fail(result, ABX_ST_CHAIN_INDEX, 0, 0);
    }
    address = table + 16u * head;
    if (desc_read(mem, address, &entry, &beat) != 0) {
        return ring_read_fail(result, mem, address, beat);
    }

    /* an indirect head moves the chain into its table */
    if (entry.flags & ABX_DESC_INDIRECT) {
        if ((entry.flags & ABX_DESC_NEXT) || entry.length == 0 || (entry.length % 16) != 0) {
            return job_fail(result, ABX_ST_CHAIN_INDIRECT, 0, 0);
        }
        indirect = 1;
        table = entry.address;
        index_limit = entry.length / 16;
        if (desc_read(mem, table, &entry, &beat) != 0) {
            return chain_read_fail(result, mem, table, beat, ABX_READ_INDIRECT);
        }
    }
    limit = index_limit < ABX_MAX_CHAIN ? index_limit : ABX_MAX_CHAIN;

    /* check each position, then follow NEXT */
    for (position = 1;; position++) {
        if (entry.flags & ABX_DESC_INDIRECT) {
            return job_fail(result, ABX_ST_CHAIN_INDIRECT, 0, 0);
        }
        if ((position == 1) == ((entry.flags & ABX_DESC_WRITE) != 0)) {
            return job_fail(result, ABX_ST_CHAIN_DIRECTION, 0, 0);
        }
        chain[position - 1] = entry;
        *count = position;
        if ((entry.flags & ABX_DESC_NEXT) == 0) {
            return ABX_ST_OK;
        }
        if (position == limit) {
            return job_fail(result, ABX_ST_CHAIN_LENGTH, 0, 0);
        }
        if (entry.next >= index_limit) {
            return job_fail(result, ABX_ST_CHAIN_INDEX, 0, 0);
        }
        address = table + 16u * entry.next;
        if (desc_read(mem, address, &entry, &beat) != 0) {
            if (indirect) {
                return chain_read_fail(result, mem, address, beat, ABX_READ_INDIRECT);
            }
            return ring_read_fail(result, mem, address, beat);
        }
    }
}

/* Walk step 4: buffer lengths and command alignment */
static int check_buffers(const desc *chain, uint32_t count, abx_job_result *result)
{
    const desc *status = &chain[count - 1];

    if (count == 1) {
        return job_fail(result, ABX_ST_CHAIN_SHORT, 0, 0);
    }
    if (status->length >= 16) {
        result->status_valid = 1;
        result->status_address = status->address;
    }
    if (chain[0].length != 64 || status->length < 16) {
        return job_fail(result, ABX_ST_CHAIN_SHORT, 0, 0);
    }
    if (chain[0].address & 63u) {
        return job_fail(result, ABX_ST_CMD_ALIGN, 0, chain[0].address);
    }
    return ABX_ST_OK;
}

/* Walk step 6: give whole rows of D to the D descriptors in chain order */
static int assign_rows(const desc *chain, uint32_t count, abx_job_result *result)
{
    const abx_cmd *cmd = &result->cmd;
    uint64_t element = abx_output_size(abx_cmd_output_format(cmd));
    uint64_t pitch = (uint64_t)cmd->ldd * element;
    uint64_t row_bytes = (uint64_t)cmd->n * element;
    uint64_t rows = 0;
    uint32_t i;

    if (count < 3) {
        return job_fail(result, ABX_ST_CHAIN_DBUF, 0, 0);
    }
    result->dbuf_count = count - 2;
    for (i = 0; i < result->dbuf_count; i++) {
        const desc *buffer = &chain[1 + i];
        if (buffer->length < row_bytes) {
            return job_fail(result, ABX_ST_CHAIN_DBUF, 0, 0);
        }
        result->dbuf_address[i] = buffer->address;
        result->dbuf_length[i] = buffer->length;
        result->dbuf_first_row[i] = rows > 0xFFFFFFFFu ? 0xFFFFFFFFu : (uint32_t)rows;
        rows += 1 + (buffer->length - row_bytes) / pitch;
    }
    if (rows < cmd->m) {
        return job_fail(result, ABX_ST_CHAIN_DBUF, 0, 0);
    }
    return ABX_ST_OK;
}

/* Address of row m of D */
static uint64_t row_address(const abx_job_result *result, uint32_t row)
{
    const abx_cmd *cmd = &result->cmd;
    uint64_t pitch = (uint64_t)cmd->ldd * abx_output_size(abx_cmd_output_format(cmd));
    uint32_t i = result->dbuf_count - 1;
    while (i > 0 && result->dbuf_first_row[i] > row) {
        i--;
    }
    return result->dbuf_address[i] + (uint64_t)(row - result->dbuf_first_row[i]) * pitch;
}

/* Compute D, check its writes and list them, or list its rows as unspecified */
static int job_store(const abx_mem_port *mem, abx_job_result *result)
{
    const abx_cmd *cmd = &result->cmd;
    uint64_t row_bytes = (uint64_t)cmd->n * abx_output_size(abx_cmd_output_format(cmd));
    uint8_t *d = (uint8_t *)malloc((size_t)(row_bytes * cmd->m));
    abx_fault fault;
    uint64_t beat;
    uint32_t row;
    int code;

    if (d == NULL) {
        return ABX_MODEL_LIMIT;
    }
    result->operand_reads = 1;
    code = abx_gemm(cmd, mem, d, &fault);
    if (code == ABX_ST_READ_ERROR) {
        result->code = ABX_ST_READ_ERROR;
        result->detail = fault.detail;
        result->fault = fault;
    } else if (code != ABX_ST_OK) {
        free(d);
        return code;
    }

    /* the first D row whose write fails decides WRITE_ERROR */
    for (row = 0; row < cmd->m && code == ABX_ST_OK; row++) {
        uint64_t address = row_address(result, row);
        if (mem->write_check != NULL &&
            mem->write_check(mem->context, address, row_bytes, &beat) != 0) {
            code = ABX_ST_WRITE_ERROR;
            result->code = ABX_ST_WRITE_ERROR;
            result->detail = 1;
            result->fault.detail = 1;
            result->fault.beat_address = beat;
            result->fault.burst_address = abx_burst_address(address, beat, mem->beat_bytes);
        }
    }

    /* list D rows as writes, or as unspecified bytes of a failed job */
    for (row = 0; row < cmd->m; row++) {
        uint64_t address = row_address(result, row);
        int added = code == ABX_ST_OK ? add_write(result, address, d + row * row_bytes, row_bytes)
                                      : add_unspecified(result, address, row_bytes);
        if (added != 0) {
            free(d);
            return ABX_MODEL_LIMIT;
        }
    }
    free(d);
    return code;
}

static int job_compute(const abx_build *build, const abx_queue_regs *regs, uint16_t head,
                       const abx_mem_port *mem, abx_job_result *result)
{
    desc chain[ABX_MAX_CHAIN];
    uint32_t count;
    uint8_t raw[64];
    uint64_t beat;
    uint8_t detail;
    int code;

    code = walk_chain(regs, head, mem, result, chain, &count);
    if (code != ABX_ST_OK) {
        return code;
    }
    code = check_buffers(chain, count, result);
    if (code != ABX_ST_OK) {
        return code;
    }

    /* read and check the command block */
    if (mem->read(mem->context, chain[0].address, raw, 64, &beat) != 0) {
        return chain_read_fail(result, mem, chain[0].address, beat, ABX_READ_COMMAND);
    }
    abx_cmd_decode(raw, &result->cmd);
    result->cmd_valid = 1;
    code = abx_cmd_check(&result->cmd, build, &detail);
    if (code != ABX_ST_OK) {
        return job_fail(result, (uint8_t)code, detail, 0);
    }
    code = assign_rows(chain, count, result);
    if (code != ABX_ST_OK) {
        return code;
    }
    result->code = ABX_ST_OK;
    return job_store(mem, result);
}

int abx_job_run(const abx_build *build, const abx_queue_regs *regs, uint16_t head,
                const abx_mem_port *mem, abx_job_result *result)
{
    int code;
    uint64_t d_bytes = 0;
    uint64_t beat;

    abx_job_result_free(result);
    result->head = head;
    code = job_compute(build, regs, head, mem, result);
    if (code == ABX_MODEL_LIMIT) {
        return code;
    }
    if (result->ring_fault != ABX_RING_OK) {
        return -1;
    }

    /*
     * Fill the status block. Retries and cycles are known (0) only for a job
     * that issued no operand read. The design may split operand and D
     * accesses below 4 KiB, so their faulting address is only a range.
     */
    memset(result->status, 0, 16);
    memset(result->status_known, 1, 16);
    result->status[0] = result->code;
    result->status[1] = result->detail;
    if (result->operand_reads) {
        result->status_known[2] = 0;
        memset(result->status_known + 4, 0, 4);
    }
    store_le(result->status + 8, result->fault.burst_address, 8);
    if (result->fault.burst_address != result->fault.beat_address) {
        memset(result->status_known + 8, 0, 8);
    }

    /* used element; a failed status write changes nothing */
    result->used_id = head;
    result->used_len = 0;
    if (result->code == ABX_ST_OK) {
        d_bytes = (uint64_t)result->cmd.m * result->cmd.n *
                  abx_output_size(abx_cmd_output_format(&result->cmd));
    }
    if (result->status_valid) {
        result->used_len = (uint32_t)(d_bytes + 16);
        if (mem->write_check != NULL &&
            mem->write_check(mem->context, result->status_address, 16, &beat) != 0) {
            result->status_write_failed = 1;
            result->status_fault_address =
                abx_burst_address(result->status_address, beat, mem->beat_bytes);
        } else if (add_write(result, result->status_address, result->status, 16) != 0) {
            return ABX_MODEL_LIMIT;
        }
    }
    return result->code;
}

void abx_job_apply(const abx_job_result *result, abx_mem *mem)
{
    uint32_t i;
    for (i = 0; i < result->write_count; i++) {
        abx_mem_write(mem, result->writes[i].address, result->data + result->writes[i].offset,
                      result->writes[i].length);
    }
}

void abx_queue_init(abx_queue *queue, const abx_queue_regs *regs)
{
    memset(queue, 0, sizeof(*queue));
    queue->regs = *regs;
}

/* Enter needs-reset with an error-log code and address */
static int queue_fault(abx_queue *queue, int fault, uint64_t address)
{
    queue->needs_reset = 1;
    queue->fault = fault;
    queue->fault_address = address;
    return -1;
}

/* Write a used-ring field, or enter needs-reset when the write fails */
static int used_write(abx_queue *queue, abx_mem *mem, const abx_mem_port *port, uint64_t address,
                      const uint8_t *data, uint32_t length)
{
    uint64_t beat;
    if (port->write_check(port->context, address, length, &beat) != 0) {
        return queue_fault(queue, ABX_RING_WRITE_ERROR,
                           abx_burst_address(address, beat, port->beat_bytes));
    }
    abx_mem_write(mem, address, data, length);
    return 0;
}

int abx_queue_step(abx_queue *queue, const abx_build *build, abx_mem *mem, abx_job_result *result)
{
    abx_mem_port port;
    uint8_t raw[8];
    uint64_t beat;
    uint64_t address;
    uint16_t avail_idx;
    uint16_t head;
    uint32_t size = queue->regs.size;
    int code;

    abx_mem_port_init(&port, mem);
    abx_job_result_free(result);
    if (queue->needs_reset) {
        return -1;
    }

    /* read avail.idx and check it against LAST_AVAIL and the previous read */
    address = queue->regs.avail_address + 2;
    if (port.read(port.context, address, raw, 2, &beat) != 0) {
        return queue_fault(queue, ABX_RING_READ_ERROR,
                           abx_burst_address(address, beat, port.beat_bytes));
    }
    avail_idx = (uint16_t)load_le(raw, 2);
    if ((uint16_t)(avail_idx - queue->last_avail) > size ||
        (uint16_t)(avail_idx - queue->avail_idx) > size) {
        return queue_fault(queue, ABX_RING_CORRUPT, address);
    }
    queue->avail_idx = avail_idx;
    if (avail_idx == queue->last_avail) {
        return 0;
    }

    /* read the ring entry and accept it */
    address = queue->regs.avail_address + 4 + 2u * (queue->last_avail % size);
    if (port.read(port.context, address, raw, 2, &beat) != 0) {
        return queue_fault(queue, ABX_RING_READ_ERROR,
                           abx_burst_address(address, beat, port.beat_bytes));
    }
    head = (uint16_t)load_le(raw, 2);
    queue->last_avail++;

    /* run the job */
    code = abx_job_run(build, &queue->regs, head, &port, result);
    if (code == ABX_MODEL_LIMIT) {
        return code;
    }
    if (result->ring_fault != ABX_RING_OK) {
        return queue_fault(queue, result->ring_fault, result->ring_fault_address);
    }
    abx_job_apply(result, mem);

    /* write the used element, then used.idx */
    address = queue->regs.used_address + 4 + 8u * (queue->used_idx % size);
    store_le(raw, result->used_id, 4);
    store_le(raw + 4, result->used_len, 4);
    if (used_write(queue, mem, &port, address, raw, 8) != 0) {
        return -1;
    }
    store_le(raw, (uint16_t)(queue->used_idx + 1), 2);
    if (used_write(queue, mem, &port, queue->regs.used_address + 2, raw, 2) != 0) {
        return -1;
    }
    queue->used_idx++;
    return 1;
}
