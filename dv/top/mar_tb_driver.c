#include <stdint.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "svdpi.h"
#include "mar_regs.h"

/* operations handed to the testbench, which owns all bus timing */
enum {
  OP_END = 0,
  OP_WRITE = 1,
  OP_READ = 2,
  OP_POLL = 3,
  OP_DOORBELL = 4,
  OP_WAIT = 5,
  OP_CHECK_MEM = 6,
  OP_CHECK_IRQ = 7,
  OP_RESET = 8,
  OP_FAIL = 9,
  OP_AFTER = 10,
  OP_DEFER = 11,
  OP_QREQ = 12,
  OP_Q_SPLIT_WRITE = 13,
  OP_Q_HELD_READ = 14,
  OP_IDLE = 15,
  OP_SAMPLE = 16,
  OP_ABORT_AT_DISPATCH = 17,
  OP_WRITE_BEFORE_DOORBELL = 18,
  OP_Q_READ_DURING = 19,
  OP_DUMP_MEM = 20,
  OP_EXPECT_QACTIVE = 21
};

/* events that release a deferred operation */
static const char *const event_names[] = {"cycle",    "time",     "tile_start", "tile_end",
                                          "dispatch", "record",   "decision",   "doorbell",
                                          "record_issue", NULL};

/* registers that the header does not name yet, at their specified offsets */
#ifndef MAR_REG_LEAD_TIME
#define MAR_REG_LEAD_TIME 0x030u
#endif
#ifndef MAR_REG_PWR_TIMEOUT
#define MAR_REG_PWR_TIMEOUT 0x08cu
#endif
#ifndef MAR_REG_PWR_FAILED
#define MAR_REG_PWR_FAILED 0x090u
#endif
#ifndef MAR_CTX_ABORT
#define MAR_CTX_ABORT 0x34u
#endif
#ifndef MAR_CTX_RESUME_TILE
#define MAR_CTX_RESUME_TILE 0x38u
#endif

/* the simulator compiles this file as C++ */
#ifdef __cplusplus
extern "C" {
#endif

/* exported by the testbench */
extern void tb_mem_write32(long long addr, int data);
extern void tb_ring(int ctx, long long base, int log2);
int mar_drv_init(const char *path);
int mar_drv_next(unsigned *addr, unsigned *data, unsigned *mask, unsigned *arg);
unsigned mar_drv_offset(const char *name);

typedef struct {
  const char *name;
  uint32_t offset;
} reg_name_t;

static const reg_name_t global_regs[] = {
    {"ID", MAR_REG_ID},
    {"CONFIG", MAR_REG_CONFIG},
    {"CTRL", MAR_REG_CTRL},
    {"DISCIPLINE", MAR_REG_DISCIPLINE},
    {"PRESCALER", MAR_REG_PRESCALER},
    {"TIME_LO", MAR_REG_TIME_LO},
    {"TIME_HI", MAR_REG_TIME_HI},
    {"STATUS", MAR_REG_STATUS},
    {"IRQ_STATUS", MAR_REG_IRQ_STATUS},
    {"IRQ_ENABLE", MAR_REG_IRQ_ENABLE},
    {"ERR_STATUS", MAR_REG_ERR_STATUS},
    {"ERR_ENABLE", MAR_REG_ERR_ENABLE},
    {"LEAD_TIME", MAR_REG_LEAD_TIME},
    {"PERF_BUSY_LO", MAR_REG_PERF_BUSY_LO},
    {"PERF_BUSY_HI", MAR_REG_PERF_BUSY_HI},
    {"PERF_MAC_LO", MAR_REG_PERF_MAC_LO},
    {"PERF_MAC_HI", MAR_REG_PERF_MAC_HI},
    {"ERR_CAPTURE", MAR_REG_ERR_CAPTURE},
    {"PWR_TIMEOUT", MAR_REG_PWR_TIMEOUT},
    {"PWR_FAILED", MAR_REG_PWR_FAILED},
    {"ERR_ADDR_LO", MAR_REG_ERR_ADDR_LO},
    {"ERR_ADDR_HI", MAR_REG_ERR_ADDR_HI},
    {NULL, 0}};

static const reg_name_t context_regs[] = {
    {"RING_BASE_LO", MAR_CTX_RING_BASE_LO},
    {"RING_BASE_HI", MAR_CTX_RING_BASE_HI},
    {"RING_SIZE", MAR_CTX_RING_SIZE},
    {"DOORBELL", MAR_CTX_DOORBELL},
    {"CONSUMER", MAR_CTX_CONSUMER},
    {"PRIORITY", MAR_CTX_PRIORITY},
    {"PERIOD", MAR_CTX_PERIOD},
    {"DEADLINE", MAR_CTX_DEADLINE},
    {"BUDGET", MAR_CTX_BUDGET},
    {"WINDOW", MAR_CTX_WINDOW},
    {"CONTROL", MAR_CTX_CONTROL},
    {"STATUS", MAR_CTX_STATUS},
    {"RESUME", MAR_CTX_RESUME},
    {"RESUME_TILE", MAR_CTX_RESUME_TILE},
    {"JOBS", MAR_CTX_JOBS},
    {NULL, 0}};

#define QUEUE_MAX 64

typedef struct {
  int op;
  uint32_t addr;
  uint32_t data;
  uint32_t mask;
  uint32_t arg;
} op_t;

static FILE *stim;
static op_t queue[QUEUE_MAX];
static int queue_head;
static int queue_tail;
static int line_number;
static char error_text[256];

static void push(int op, uint32_t addr, uint32_t data, uint32_t mask, uint32_t arg) {
  op_t *slot = &queue[queue_tail++];
  slot->op = op;
  slot->addr = addr;
  slot->data = data;
  slot->mask = mask;
  slot->arg = arg;
}

static int lookup(const reg_name_t *table, const char *name, uint32_t *offset) {
  for (; table->name; table++) {
    if (strcmp(table->name, name) == 0) {
      *offset = table->offset;
      return 1;
    }
  }
  return 0;
}

/* value of key=value in a descriptor or context line */
static uint64_t field(const char *text, const char *key) {
  char pattern[64];
  const char *at;
  snprintf(pattern, sizeof pattern, " %s=", key);
  at = strstr(text, pattern);
  if (!at) {
    snprintf(error_text, sizeof error_text, "line %d: missing field %s", line_number, key);
    return 0;
  }
  return strtoull(at + strlen(pattern), NULL, 0);
}

static void build_descriptor(int ctx, uint32_t index, const char *text, uint64_t ring_base,
                             int ring_log2) {
  uint32_t words[MAR_DESC_WORDS];
  uint64_t slot;
  uint64_t a = field(text, "a");
  uint64_t b = field(text, "b");
  uint64_t c = field(text, "c");
  uint64_t bias = field(text, "bias");
  uint64_t scale = field(text, "scale");
  uint32_t opts = 0;
  int w;

  memset(words, 0, sizeof words);
  words[MAR_DW_CTRL] = MAR_DW0(field(text, "type"), field(text, "flags"), field(text, "fmt_a"),
                               field(text, "fmt_b"), field(text, "fmt_out"), field(text, "shape"),
                               field(text, "trans_a"), field(text, "trans_b"));
  words[MAR_DW_MN] = (uint32_t)(field(text, "m") & 0xffffu) | (uint32_t)(field(text, "n") << 16);
  words[MAR_DW_K] = (uint32_t)(field(text, "k") & 0xffffu) | (uint32_t)(field(text, "kc") << 16);
  if (field(text, "relu")) opts |= MAR_DW3_RELU;
  if (field(text, "bias_en")) opts |= MAR_DW3_BIAS_EN;
  if (field(text, "scale_en")) opts |= MAR_DW3_SCALE_EN;
  if (field(text, "clamp_en")) opts |= MAR_DW3_CLAMP_EN;
  words[MAR_DW_BLOCK] = MAR_DW3(field(text, "mb"), field(text, "nb"), opts);
  words[MAR_DW_CLAMP_MIN] = (uint32_t)field(text, "clamp_min");
  words[MAR_DW_CLAMP_MAX] = (uint32_t)field(text, "clamp_max");
  words[MAR_DW_A_LO] = (uint32_t)a;
  words[MAR_DW_A_HI] = (uint32_t)(a >> 32) & 0xffu;
  words[MAR_DW_A_STRIDE] = (uint32_t)field(text, "a_stride");
  words[MAR_DW_B_LO] = (uint32_t)b;
  words[MAR_DW_B_HI] = (uint32_t)(b >> 32) & 0xffu;
  words[MAR_DW_B_STRIDE] = (uint32_t)field(text, "b_stride");
  words[MAR_DW_C_LO] = (uint32_t)c;
  words[MAR_DW_C_HI] = (uint32_t)(c >> 32) & 0xffu;
  words[MAR_DW_C_STRIDE] = (uint32_t)field(text, "c_stride");
  words[MAR_DW_BIAS_LO] = (uint32_t)bias;
  words[MAR_DW_BIAS_HI] = (uint32_t)(bias >> 32) & 0xffu;
  words[MAR_DW_SCALE_LO] = (uint32_t)scale;
  words[MAR_DW_SCALE_HI] = (uint32_t)(scale >> 32) & 0xffu;
  words[MAR_DW_SEM] = (uint32_t)field(text, "sem") & 0xffu;
  words[MAR_DW_SEM_TARGET] = (uint32_t)field(text, "target");

  /* poison the record so that a missing completion shows in memory */
  words[MAR_RECORD_OFFSET / 4] = 0xdeadbeefu;
  words[MAR_RECORD_OFFSET / 4 + 1] = 0xdeadbeefu;

  slot = ring_base + (uint64_t)MAR_DESC_BYTES * (index & ((1u << ring_log2) - 1u));
  for (w = 0; w < (int)MAR_DESC_WORDS; w++) tb_mem_write32((long long)(slot + 4u * w), (int)words[w]);
  (void)ctx;
}

typedef struct {
  uint64_t base;
  int log2;
} ring_t;

static ring_t rings[256];

static void program_context(int ctx, const char *text) {
  uint64_t base = field(text, "base");
  int log2 = (int)field(text, "log2");
  uint32_t window = MAR_WINDOW(field(text, "window_first"), field(text, "window_lines"));
  rings[ctx].base = base;
  rings[ctx].log2 = log2;
  tb_ring(ctx, (long long)base, log2);
  push(OP_WRITE, MAR_CTX(ctx, MAR_CTX_RING_BASE_LO), (uint32_t)base, 0, 0);
  push(OP_WRITE, MAR_CTX(ctx, MAR_CTX_RING_BASE_HI), (uint32_t)(base >> 32) & 0xffu, 0, 0);
  push(OP_WRITE, MAR_CTX(ctx, MAR_CTX_RING_SIZE), (uint32_t)log2, 0, 0);
  push(OP_WRITE, MAR_CTX(ctx, MAR_CTX_PRIORITY), (uint32_t)field(text, "prio"), 0, 0);
  push(OP_WRITE, MAR_CTX(ctx, MAR_CTX_PERIOD), (uint32_t)field(text, "period"), 0, 0);
  push(OP_WRITE, MAR_CTX(ctx, MAR_CTX_DEADLINE), (uint32_t)field(text, "deadline"), 0, 0);
  push(OP_WRITE, MAR_CTX(ctx, MAR_CTX_BUDGET), (uint32_t)field(text, "budget"), 0, 0);
  push(OP_WRITE, MAR_CTX(ctx, MAR_CTX_WINDOW), window, 0, 0);
  push(OP_WRITE, MAR_CTX(ctx, MAR_CTX_CONTROL), (uint32_t)field(text, "control"), 0, 0);
}

static int event_code(const char *name) {
  int i;
  for (i = 0; event_names[i]; i++) {
    if (strcmp(event_names[i], name) == 0) return i;
  }
  return -1;
}

/* event, context filter (any or a number), count and delay of a deferred operation */
static int parse_trigger(const char *text, uint32_t *trigger, uint32_t *count, uint32_t *delay,
                         int *used) {
  char event[32];
  char filter[16];
  long value;
  long wait;
  int code;
  if (sscanf(text, "%31s %15s %li %li%n", event, filter, &value, &wait, used) != 4) return 0;
  code = event_code(event);
  if (code < 0) return 0;
  /* bits [7:0] event, [15:8] context, [16] any context */
  *trigger = (uint32_t)code;
  if (strcmp(filter, "any") == 0) *trigger |= 1u << 16;
  else *trigger |= (uint32_t)(strtoul(filter, NULL, 0) & 0xffu) << 8;
  *count = (uint32_t)value;
  *delay = (uint32_t)wait;
  return 1;
}

static void parse_line(char *text);

/* turn one stimulus line into queued operations */
static void parse_line(char *text) {
  char word[64];
  char name[64];
  unsigned ctx;
  unsigned index;
  long value;
  long mask;
  long extra;
  long response;
  uint32_t offset;
  uint32_t trigger;
  uint32_t count;
  uint32_t delay;
  int used;
  int rest;

  if (sscanf(text, "%63s%n", word, &used) != 1 || word[0] == '#') return;
  text += used;

  if (strcmp(word, "reg") == 0 && sscanf(text, "%63s %li", name, &value) == 2 &&
      lookup(global_regs, name, &offset)) {
    push(OP_WRITE, offset, (uint32_t)value, 0, 0);
  } else if (strcmp(word, "sem") == 0 && sscanf(text, "%u %li", &index, &value) == 2) {
    push(OP_WRITE, MAR_REG_SEM(index), (uint32_t)value, 0, 0);
  } else if (strcmp(word, "ctx") == 0 && sscanf(text, "%u", &ctx) == 1 && ctx < 256) {
    program_context((int)ctx, text);
  } else if (strcmp(word, "desc") == 0 && sscanf(text, "%u %u%n", &ctx, &index, &used) == 2 &&
             ctx < 256) {
    build_descriptor((int)ctx, index, text + used, rings[ctx].base, rings[ctx].log2);
  } else if (strcmp(word, "doorbell") == 0 && sscanf(text, "%u %li", &ctx, &value) == 2) {
    push(OP_DOORBELL, MAR_CTX(ctx, MAR_CTX_DOORBELL), (uint32_t)value & 0xffffu, 0, ctx);
  } else if (strcmp(word, "poll_consumer") == 0 && sscanf(text, "%u %li", &ctx, &value) == 2) {
    push(OP_POLL, MAR_CTX(ctx, MAR_CTX_CONSUMER), (uint32_t)value & 0xffffu, 0xffffu, ctx);
  } else if (strcmp(word, "expect") == 0 && sscanf(text, "%63s %li %li", name, &mask, &value) == 3 &&
             lookup(global_regs, name, &offset)) {
    push(OP_READ, offset, (uint32_t)value, (uint32_t)mask, 0);
  } else if (strcmp(word, "expect_ctx") == 0 &&
             sscanf(text, "%u %63s %li %li", &ctx, name, &mask, &value) == 4 &&
             lookup(context_regs, name, &offset)) {
    push(OP_READ, MAR_CTX(ctx, offset), (uint32_t)value, (uint32_t)mask, 0);
  } else if (strcmp(word, "expect_sem") == 0 &&
             sscanf(text, "%u %li %li", &index, &mask, &value) == 3) {
    push(OP_READ, MAR_REG_SEM(index), (uint32_t)value, (uint32_t)mask, 0);
  } else if (strcmp(word, "raw_write") == 0 &&
             sscanf(text, "%li %li %li", &extra, &value, &mask) == 3) {
    /* mask carries the expected response code */
    push(OP_WRITE, (uint32_t)extra, (uint32_t)value, 0, (uint32_t)mask);
  } else if (strcmp(word, "raw_read") == 0 &&
             sscanf(text, "%li %li %li %li", &extra, &mask, &value, &response) == 4) {
    push(OP_READ, (uint32_t)extra, (uint32_t)value, (uint32_t)mask, (uint32_t)response);
  } else if (strcmp(word, "wait") == 0 && sscanf(text, "%li", &value) == 1) {
    push(OP_WAIT, 0, (uint32_t)value, 0, 0);
  } else if (strcmp(word, "check_mem") == 0) {
    push(OP_CHECK_MEM, 0, 0, 0, 0);
  } else if (strcmp(word, "check_irq") == 0 &&
             sscanf(text, "%li %li %li", &extra, &value, &mask) == 3) {
    push(OP_CHECK_IRQ, (uint32_t)extra, (uint32_t)value, (uint32_t)mask, 0);
  } else if (strcmp(word, "reset_mid") == 0 && sscanf(text, "%li", &value) == 1) {
    /* with keep, memory holds what the first run left and only the tracking starts again */
    push(OP_RESET, strstr(text, "keep") != NULL ? 1u : 0u, (uint32_t)value, 0, 0);
  } else if (strcmp(word, "sample_ctx") == 0 && sscanf(text, "%u %63s", &ctx, name) == 2 &&
             lookup(context_regs, name, &offset)) {
    /* the value goes to the trace, where the discipline model checks it */
    push(OP_SAMPLE, MAR_CTX(ctx, offset), 0, 0, ctx);
  } else if (strcmp(word, "sample") == 0 && sscanf(text, "%63s", name) == 1 &&
             lookup(global_regs, name, &offset)) {
    push(OP_SAMPLE, offset, 0, 0, 0);
  } else if (strcmp(word, "sample_sem") == 0 && sscanf(text, "%u", &index) == 1) {
    push(OP_SAMPLE, MAR_REG_SEM(index), 0, 0, 0);
  } else if (strcmp(word, "expect_qactive") == 0 && sscanf(text, "%li", &value) == 1) {
    push(OP_EXPECT_QACTIVE, 0, (uint32_t)value, 0, 0);
  } else if (strcmp(word, "dump_mem") == 0) {
    push(OP_DUMP_MEM, 0, 0, 0, 0);
  } else if (strcmp(word, "abort") == 0 && sscanf(text, "%u", &ctx) == 1) {
    push(OP_WRITE, MAR_CTX(ctx, MAR_CTX_ABORT), 1u, 0, 0);
  } else if (strcmp(word, "abort_at_dispatch") == 0 &&
             sscanf(text, "%u %li %li", &ctx, &value, &extra) == 3 && ctx < 256) {
    /* W of the ABORT write lands in the cycle of the value-th dispatch of the context plus extra */
    push(OP_ABORT_AT_DISPATCH, MAR_CTX(ctx, MAR_CTX_ABORT), (uint32_t)value, (uint32_t)extra, ctx);
  } else if (strcmp(word, "write_before_doorbell") == 0 &&
             sscanf(text, "%u %li %li %li", &ctx, &extra, &value, &mask) == 4 && ctx < 256) {
    /* the write at address extra goes out mask idle cycles before the next doorbell of ctx */
    push(OP_WRITE_BEFORE_DOORBELL, (uint32_t)extra, (uint32_t)value, (uint32_t)mask, ctx);
  } else if (strcmp(word, "after") == 0 && parse_trigger(text, &trigger, &count, &delay, &used)) {
    /* the one operation that follows runs once the trigger has fired */
    int before = queue_tail;
    push(OP_AFTER, trigger, count, delay, 0);
    parse_line(text + used);
    if (queue_tail != before + 2 && !error_text[0])
      snprintf(error_text, sizeof error_text, "line %d: 'after' needs exactly one operation",
               line_number);
  } else if (strcmp(word, "defer_doorbell") == 0 && sscanf(text, "%u%n", &ctx, &used) == 1 &&
             parse_trigger(text + used, &trigger, &count, &delay, &rest)) {
    push(OP_DEFER, trigger, count, delay, ctx);
  } else if (strcmp(word, "qreq") == 0 && sscanf(text, "%63s %li", name, &value) == 2) {
    /* expected answer: 0 accept, 1 deny, 2 either; value is the time to stay stopped */
    uint32_t expect = strcmp(name, "accept") == 0 ? 0u : strcmp(name, "deny") == 0 ? 1u : 2u;
    push(OP_QREQ, expect, 0, (uint32_t)value, 0);
  } else if (strcmp(word, "q_read_during") == 0 &&
             sscanf(text, "%63s %li %li %li %li", name, &extra, &mask, &value, &response) == 5) {
    /* a read of extra offered response cycles after qreq_n falls, checked against value under mask */
    uint32_t expect = strcmp(name, "accept") == 0 ? 0u : strcmp(name, "deny") == 0 ? 1u : 2u;
    push(OP_Q_READ_DURING, (uint32_t)extra, (uint32_t)value, (uint32_t)mask,
         expect | ((uint32_t)response << 2));
  } else if (strcmp(word, "q_split_write") == 0 &&
             sscanf(text, "%li %li %li", &extra, &value, &mask) == 3) {
    push(OP_Q_SPLIT_WRITE, (uint32_t)extra, (uint32_t)value, (uint32_t)mask, 0);
  } else if (strcmp(word, "q_held_read") == 0 && sscanf(text, "%li %li", &extra, &mask) == 2) {
    push(OP_Q_HELD_READ, (uint32_t)extra, 0, (uint32_t)mask, 0);
  } else if (strcmp(word, "idle_window") == 0 && sscanf(text, "%li %li", &value, &extra) == 2) {
    /* extra is 1 when the window must be quiet and 0 when it must show activity */
    push(OP_IDLE, 0, (uint32_t)value, 0, (uint32_t)extra);
  } else if (strcmp(word, "sched") == 0) {
    /* settings of the discipline model, which reads them from this file */
  } else if (strcmp(word, "end") == 0) {
    push(OP_END, 0, 0, 0, 0);
  } else {
    snprintf(error_text, sizeof error_text, "line %d: cannot parse '%s%s'", line_number, word, text);
  }
}

int mar_drv_init(const char *path) {
  stim = fopen(path, "r");
  queue_head = 0;
  queue_tail = 0;
  line_number = 0;
  error_text[0] = '\0';
  memset(rings, 0, sizeof rings);
  return stim != NULL;
}

int mar_drv_next(unsigned *addr, unsigned *data, unsigned *mask, unsigned *arg) {
  char text[4096];
  while (queue_head == queue_tail) {
    queue_head = 0;
    queue_tail = 0;
    if (!stim || !fgets(text, sizeof text, stim)) {
      snprintf(error_text, sizeof error_text, "stimulus ended without 'end'");
      break;
    }
    line_number++;
    text[strcspn(text, "\n")] = '\0';
    parse_line(text);
    if (error_text[0]) break;
  }
  if (error_text[0]) {
    fprintf(stderr, "driver: %s\n", error_text);
    return OP_FAIL;
  }
  *addr = queue[queue_head].addr;
  *data = queue[queue_head].data;
  *mask = queue[queue_head].mask;
  *arg = queue[queue_head].arg;
  return queue[queue_head++].op;
}

unsigned mar_drv_offset(const char *name) {
  uint32_t offset = 0xfffu;
  lookup(global_regs, name, &offset);
  return offset;
}

#ifdef __cplusplus
}
#endif
