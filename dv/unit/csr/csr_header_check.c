/* Register header check: a register test written against include/pyl2_regs.h alone, whose
 * steps tb_csr_header.sv runs on pyl2_csr. Expected values come from the interface
 * specification (registers section) and the build's parameters, never from the block. */

#include <stdint.h>
#include <stdio.h>

#include "pyl2_regs.h"

#ifdef __cplusplus /* Verilator builds it as C++ */
extern "C" {
#endif

/* Step kinds, shared with tb_csr_header.sv */
enum {
  STEP_WRITE = 0,      /* APB write: addr, data, strb; checks PSLVERR */
  STEP_READ = 1,       /* APB read: addr; checks PSLVERR and (data & compare) */
  STEP_ERROR = 2,      /* one error report: arg0 source class, arg1 kind name, arg2 client,
                          arg3 bank, data set, strb way, line */
  STEP_EVENT = 3,      /* one cycle of one event: arg0 event name, arg1 bank or client */
  STEP_CMO_FINISH = 4, /* the stand-in engine ends the busy command: arg0 1 with an error */
  STEP_OBSERVE = 5     /* reads a block output: arg0 observation name, arg1 index */
};

/* Error report source classes and kind names (interface specification, section 8 order) */
enum { FROM_BANK, FROM_FABRIC, FROM_MEMORY, FROM_DMA };
enum { KIND_DATA_CE, KIND_DATA_UE, KIND_TAG_PARITY, KIND_MEM_READ, KIND_MEM_WRITE, KIND_PROTOCOL,
       KIND_POISON_IN };

/* Event names (the counter table's order) and the block outputs the bench can observe */
enum { EV_HITS, EV_MISSES, EV_WRITEBACKS, EV_PROBES, EV_PF_ISSUED, EV_PF_USEFUL, EV_DMA_READS,
       EV_DMA_WRITES, EV_INJECTED };
enum { OBS_PF_EN, OBS_SCRUB_EN, OBS_PF_THRESHOLD, OBS_SCRUB_INTERVAL, OBS_PART_MASK, OBS_IRQ,
       OBS_INJECT_ARM, OBS_INJECT_DOUBLE, OBS_INJECT_TAG, OBS_INJECT_WAY, OBS_CMO_OP,
       OBS_CMO_SCOPE, OBS_CMO_LINE_LO, OBS_CMO_SET, OBS_CMO_WAY, OBS_CMO_BANK };
/* OBS_CMO_OP answers 0 clean, 1 invalidate, 2 flush (pyl2_pkg names); OBS_CMO_SCOPE 0 by
 * address, 1 by set/way, 2 whole cache */

/* Fields a read is decoded into with PYL2_FIELD_GET */
enum { DEC_NONE, DEC_VERSION_MAJOR, DEC_VERSION_MINOR, DEC_CLIENTS, DEC_BANKS, DEC_WAYS, DEC_ADDR_BITS, DEC_KIB,
       DEC_MSHRS, DEC_BEAT_BYTES, DEC_INFO_KIND, DEC_INFO_CLIENT, DEC_INFO_BANK, DEC_INFO_SOURCE, DEC_INFO_WAY,
       DEC_SETWAY_SET, DEC_SETWAY_WAY, DEC_SETWAY_BANK, DEC_INJECT_BANK, DEC_INJECT_WAY, DEC_CMO_OP, DEC_CMO_SCOPE };

static uint32_t decoded(int decode, uint32_t reg) {
  switch (decode) {
    case DEC_VERSION_MAJOR: return PYL2_FIELD_GET(reg, PYL2_VERSION_MAJOR);
    case DEC_VERSION_MINOR: return PYL2_FIELD_GET(reg, PYL2_VERSION_MINOR);
    case DEC_CLIENTS: return PYL2_FIELD_GET(reg, PYL2_CONFIG0_CLIENTS);
    case DEC_BANKS: return PYL2_FIELD_GET(reg, PYL2_CONFIG0_BANKS);
    case DEC_WAYS: return PYL2_FIELD_GET(reg, PYL2_CONFIG0_WAYS);
    case DEC_ADDR_BITS: return PYL2_FIELD_GET(reg, PYL2_CONFIG0_ADDR_BITS);
    case DEC_KIB: return PYL2_FIELD_GET(reg, PYL2_CONFIG1_KIB);
    case DEC_MSHRS: return PYL2_FIELD_GET(reg, PYL2_CONFIG1_MSHRS);
    case DEC_BEAT_BYTES: return PYL2_FIELD_GET(reg, PYL2_CONFIG1_BEAT_BYTES);
    case DEC_INFO_KIND: return PYL2_FIELD_GET(reg, PYL2_ERR_INFO_KIND);
    case DEC_INFO_CLIENT: return PYL2_FIELD_GET(reg, PYL2_ERR_INFO_CLIENT);
    case DEC_INFO_BANK: return PYL2_FIELD_GET(reg, PYL2_ERR_INFO_BANK);
    case DEC_INFO_SOURCE: return PYL2_FIELD_GET(reg, PYL2_ERR_INFO_SOURCE);
    case DEC_INFO_WAY: return PYL2_FIELD_GET(reg, PYL2_ERR_INFO_WAY);
    case DEC_SETWAY_SET: return PYL2_FIELD_GET(reg, PYL2_CMO_SETWAY_SET);
    case DEC_SETWAY_WAY: return PYL2_FIELD_GET(reg, PYL2_CMO_SETWAY_WAY);
    case DEC_SETWAY_BANK: return PYL2_FIELD_GET(reg, PYL2_CMO_SETWAY_BANK);
    case DEC_INJECT_BANK: return PYL2_FIELD_GET(reg, PYL2_ERR_INJECT_BANK);
    case DEC_INJECT_WAY: return PYL2_FIELD_GET(reg, PYL2_ERR_INJECT_WAY);
    case DEC_CMO_OP: return PYL2_FIELD_GET(reg, PYL2_CMO_CMD_OP);
    case DEC_CMO_SCOPE: return PYL2_FIELD_GET(reg, PYL2_CMO_CMD_SCOPE);
    default: return reg;
  }
}

#define MAX_STEPS 4096
#define MAX_GROUPS 16

typedef struct {
  int kind;
  uint32_t addr;
  uint32_t data;
  uint32_t strb;
  int arg[4];
  uint64_t line;
  uint32_t expect;
  uint32_t compare;
  int expect_error;
  int decode; /* a read decoded with PYL2_FIELD_GET, compared with expect */
  int group;
  char what[96];
} step_t;

static step_t steps[MAX_STEPS];
static int step_count;
static int step_next;
static const char *group_names[MAX_GROUPS];
static int group_failures[MAX_GROUPS];
static int group_count;
static int current_group;

static struct {
  uint32_t clients, banks, ways, kib, mshrs, data_bits, addr_bits;
} build;

static step_t *add(int kind, const char *what) {
  step_t *s;
  if (step_count >= MAX_STEPS) {
    group_failures[current_group]++;
    printf("  header check: step table full at %s\n", what);
    return &steps[MAX_STEPS - 1];
  }
  s = &steps[step_count++];
  s->kind = kind;
  s->group = current_group;
  s->compare = 0xFFFFFFFFu;
  snprintf(s->what, sizeof s->what, "%s", what);
  return s;
}

static void group(const char *name) {
  current_group = group_count++;
  group_names[current_group] = name;
  group_failures[current_group] = 0;
}

/* A header constant checked against the specification's value, with no bus access */
static void constant(const char *what, uint32_t header_value, uint32_t spec_value) {
  if (header_value != spec_value) {
    group_failures[current_group]++;
    printf("  %s: FAIL %s: header 0x%08x, specification 0x%08x\n", group_names[current_group], what,
           header_value, spec_value);
  }
}

static void wr(uint32_t addr, uint32_t data, const char *what) {
  step_t *s = add(STEP_WRITE, what);
  s->addr = addr;
  s->data = data;
  s->strb = 0xF;
}

static void wr_error(uint32_t addr, uint32_t data, const char *what) {
  step_t *s = add(STEP_WRITE, what);
  s->addr = addr;
  s->data = data;
  s->strb = 0xF;
  s->expect_error = 1;
}

static void rd(uint32_t addr, uint32_t expect, const char *what) {
  step_t *s = add(STEP_READ, what);
  s->addr = addr;
  s->expect = expect;
}

/* Read, comparing only the bits of compare */
static void rd_field(uint32_t addr, uint32_t compare, uint32_t expect, const char *what) {
  step_t *s = add(STEP_READ, what);
  s->addr = addr;
  s->compare = compare;
  s->expect = expect & compare;
}

/* Read, decoding one field with PYL2_FIELD_GET */
static void rd_decode(uint32_t addr, int decode, uint32_t expect, const char *what) {
  step_t *s = add(STEP_READ, what);
  s->addr = addr;
  s->decode = decode;
  s->expect = expect;
}

static void rd_error(uint32_t addr, const char *what) {
  step_t *s = add(STEP_READ, what);
  s->addr = addr;
  s->expect = 0; /* spec: read data 0 with PSLVERR */
  s->expect_error = 1;
}

static void observe(int name, int index, uint32_t expect, const char *what) {
  step_t *s = add(STEP_OBSERVE, what);
  s->arg[0] = name;
  s->arg[1] = index;
  s->expect = expect;
}

static void report(int source, int kind, int client, int bank, uint32_t set, uint32_t way, uint64_t line,
                   const char *what) {
  step_t *s = add(STEP_ERROR, what);
  s->arg[0] = source;
  s->arg[1] = kind;
  s->arg[2] = client;
  s->arg[3] = bank;
  s->data = set;
  s->strb = way;
  s->line = line;
}

static void event(int name, int index, const char *what) {
  step_t *s = add(STEP_EVENT, what);
  s->arg[0] = name;
  s->arg[1] = index;
}

static void cmo_finish(int error, const char *what) {
  step_t *s = add(STEP_CMO_FINISH, what);
  s->arg[0] = error;
}

static uint32_t ones(uint32_t bits) { return bits >= 32 ? 0xFFFFFFFFu : (1u << bits) - 1u; }

static uint32_t log2_exact(uint32_t value) {
  uint32_t bits = 0;
  while ((1u << bits) < value) bits++;
  return bits;
}

static void plan_reset_values(void) {
  uint32_t all_ways = ones(build.ways) & PYL2_PART_MASK_MASK;
  unsigned i;
  group("hdr_reset_values");
  constant("PYL2_ID_VALUE", PYL2_ID_VALUE, 0x50594C32u);
  constant("PYL2_VERSION_VALUE", PYL2_VERSION_VALUE, 0x00010000u);
  constant("PYL2_PF_THRESHOLD_RESET", PYL2_PF_THRESHOLD_RESET, 4u);
  constant("PYL2_SCRUB_INTERVAL_RESET", PYL2_SCRUB_INTERVAL_RESET, 0x1000u);
  rd(PYL2_ID, PYL2_ID_VALUE, "ID");
  rd(PYL2_VERSION, PYL2_VERSION_VALUE, "VERSION");
  rd_field(PYL2_VERSION, PYL2_VERSION_MAJOR_MASK, PYL2_FIELD_SET(PYL2_VERSION_MAJOR, 1), "VERSION.MAJOR 1");
  rd_field(PYL2_VERSION, PYL2_VERSION_MINOR_MASK, PYL2_FIELD_SET(PYL2_VERSION_MINOR, 0), "VERSION.MINOR 0");
  rd_decode(PYL2_VERSION, DEC_VERSION_MAJOR, 1, "VERSION.MAJOR decoded");
  rd_decode(PYL2_VERSION, DEC_VERSION_MINOR, 0, "VERSION.MINOR decoded");
  rd(PYL2_CTRL, 0, "CTRL");
  rd(PYL2_PF_THRESHOLD, PYL2_FIELD_SET(PYL2_PF_THRESHOLD, PYL2_PF_THRESHOLD_RESET), "PF_THRESHOLD");
  rd(PYL2_SCRUB_INTERVAL, PYL2_FIELD_SET(PYL2_SCRUB_INTERVAL, PYL2_SCRUB_INTERVAL_RESET), "SCRUB_INTERVAL");
  rd(PYL2_IRQ_STATUS, 0, "IRQ_STATUS");
  rd(PYL2_IRQ_ENABLE, 0, "IRQ_ENABLE");
  rd(PYL2_CMO_CMD, 0, "CMO_CMD");
  rd(PYL2_CMO_ADDR_LO, 0, "CMO_ADDR_LO");
  rd(PYL2_CMO_ADDR_HI, 0, "CMO_ADDR_HI");
  rd(PYL2_CMO_SETWAY, 0, "CMO_SETWAY");
  rd(PYL2_CMO_STATUS, 0, "CMO_STATUS");
  rd(PYL2_ERR_CE_INFO, 0, "ERR_CE_INFO");
  rd(PYL2_ERR_CE_SET, 0, "ERR_CE_SET");
  rd(PYL2_ERR_CE_ADDR_LO, 0, "ERR_CE_ADDR_LO");
  rd(PYL2_ERR_CE_ADDR_HI, 0, "ERR_CE_ADDR_HI");
  rd(PYL2_ERR_CE_COUNT, 0, "ERR_CE_COUNT");
  rd(PYL2_ERR_UE_INFO, 0, "ERR_UE_INFO");
  rd(PYL2_ERR_UE_SET, 0, "ERR_UE_SET");
  rd(PYL2_ERR_UE_ADDR_LO, 0, "ERR_UE_ADDR_LO");
  rd(PYL2_ERR_UE_ADDR_HI, 0, "ERR_UE_ADDR_HI");
  rd(PYL2_ERR_UE_COUNT, 0, "ERR_UE_COUNT");
  rd(PYL2_ERR_INJECT, 0, "ERR_INJECT");
  rd(PYL2_PART_MASK(0), all_ways, "PART_MASK(0): all existing ways");
  rd(PYL2_PART_MASK(build.clients - 1), all_ways, "PART_MASK(CLIENTS-1): all existing ways");
  for (i = 0; i < PYL2_COUNTERS; i++) rd(PYL2_COUNTER(i), 0, "COUNTER(i)");
  observe(OBS_PF_THRESHOLD, 0, PYL2_PF_THRESHOLD_RESET, "prefetch threshold out of reset");
  observe(OBS_SCRUB_INTERVAL, 0, PYL2_SCRUB_INTERVAL_RESET, "scrub interval out of reset");
}

static void plan_config(void) {
  group("hdr_config");
  rd_field(PYL2_CONFIG0, PYL2_CONFIG0_CLIENTS_MASK, PYL2_FIELD_SET(PYL2_CONFIG0_CLIENTS, build.clients),
           "CONFIG0.CLIENTS");
  rd_field(PYL2_CONFIG0, PYL2_CONFIG0_BANKS_MASK, PYL2_FIELD_SET(PYL2_CONFIG0_BANKS, build.banks), "CONFIG0.BANKS");
  rd_field(PYL2_CONFIG0, PYL2_CONFIG0_WAYS_MASK, PYL2_FIELD_SET(PYL2_CONFIG0_WAYS, build.ways), "CONFIG0.WAYS");
  rd_field(PYL2_CONFIG0, PYL2_CONFIG0_ADDR_BITS_MASK, PYL2_FIELD_SET(PYL2_CONFIG0_ADDR_BITS, build.addr_bits),
           "CONFIG0.ADDR_BITS");
  rd_field(PYL2_CONFIG1, PYL2_CONFIG1_KIB_MASK, PYL2_FIELD_SET(PYL2_CONFIG1_KIB, build.kib), "CONFIG1.KIB");
  rd_field(PYL2_CONFIG1, PYL2_CONFIG1_MSHRS_MASK, PYL2_FIELD_SET(PYL2_CONFIG1_MSHRS, build.mshrs), "CONFIG1.MSHRS");
  rd_field(PYL2_CONFIG1, PYL2_CONFIG1_BEAT_BYTES_MASK, PYL2_FIELD_SET(PYL2_CONFIG1_BEAT_BYTES, build.data_bits / 8),
           "CONFIG1.BEAT_BYTES");
  rd_decode(PYL2_CONFIG0, DEC_CLIENTS, build.clients, "CONFIG0.CLIENTS decoded");
  rd_decode(PYL2_CONFIG0, DEC_BANKS, build.banks, "CONFIG0.BANKS decoded");
  rd_decode(PYL2_CONFIG0, DEC_WAYS, build.ways, "CONFIG0.WAYS decoded");
  rd_decode(PYL2_CONFIG0, DEC_ADDR_BITS, build.addr_bits, "CONFIG0.ADDR_BITS decoded");
  rd_decode(PYL2_CONFIG1, DEC_KIB, build.kib, "CONFIG1.KIB decoded");
  rd_decode(PYL2_CONFIG1, DEC_MSHRS, build.mshrs, "CONFIG1.MSHRS decoded");
  rd_decode(PYL2_CONFIG1, DEC_BEAT_BYTES, build.data_bits / 8, "CONFIG1.BEAT_BYTES decoded");
  /* the fields cover the whole registers: no bit of either is left undescribed */
  constant("CONFIG0 field masks cover [31:0]",
           PYL2_CONFIG0_CLIENTS_MASK | PYL2_CONFIG0_BANKS_MASK | PYL2_CONFIG0_WAYS_MASK | PYL2_CONFIG0_ADDR_BITS_MASK,
           0xFFFFFFFFu);
  constant("CONFIG1 field masks cover [31:0]",
           PYL2_CONFIG1_KIB_MASK | PYL2_CONFIG1_MSHRS_MASK | PYL2_CONFIG1_BEAT_BYTES_MASK, 0xFFFFFFFFu);
}

/* An RW register: all ones read back as exactly the header's implemented bits, zero as zero */
static void rw_all_bits(uint32_t addr, uint32_t implemented, const char *what) {
  wr(addr, 0xFFFFFFFFu, what);
  rd(addr, implemented, what);
  wr(addr, 0, what);
  rd(addr, 0, what);
}

static void plan_read_write(void) {
  uint32_t setway_bank = (build.banks - 1) & (PYL2_CMO_SETWAY_BANK_MASK >> PYL2_CMO_SETWAY_BANK_SHIFT);
  uint32_t set_bits = log2_exact(build.kib * 1024u / (64u * build.ways * build.banks));
  uint32_t cmo_set = 0x5A5Au & ones(set_bits);
  uint32_t line_lo;
  group("hdr_read_write");
  /* CTRL: each enable reaches its own output */
  rw_all_bits(PYL2_CTRL, PYL2_CTRL_PF_EN_MASK | PYL2_CTRL_SCRUB_EN_MASK, "CTRL all bits");
  wr(PYL2_CTRL, PYL2_FIELD_SET(PYL2_CTRL_PF_EN, 1), "CTRL.PF_EN");
  rd(PYL2_CTRL, PYL2_CTRL_PF_EN_MASK, "CTRL.PF_EN");
  observe(OBS_PF_EN, 0, 1, "CTRL.PF_EN turns the prefetcher on");
  observe(OBS_SCRUB_EN, 0, 0, "CTRL.PF_EN leaves scrub off");
  wr(PYL2_CTRL, PYL2_FIELD_SET(PYL2_CTRL_SCRUB_EN, 1), "CTRL.SCRUB_EN");
  rd(PYL2_CTRL, PYL2_CTRL_SCRUB_EN_MASK, "CTRL.SCRUB_EN");
  observe(OBS_PF_EN, 0, 0, "CTRL.SCRUB_EN leaves the prefetcher off");
  observe(OBS_SCRUB_EN, 0, 1, "CTRL.SCRUB_EN turns scrub on");
  wr(PYL2_CTRL, 0, "CTRL off");
  /* PF_THRESHOLD, SCRUB_INTERVAL */
  rw_all_bits(PYL2_PF_THRESHOLD, PYL2_PF_THRESHOLD_MASK, "PF_THRESHOLD all bits");
  wr(PYL2_PF_THRESHOLD, PYL2_FIELD_SET(PYL2_PF_THRESHOLD, 0x25), "PF_THRESHOLD 0x25");
  observe(OBS_PF_THRESHOLD, 0, 0x25, "PF_THRESHOLD value");
  rw_all_bits(PYL2_SCRUB_INTERVAL, PYL2_SCRUB_INTERVAL_MASK, "SCRUB_INTERVAL all bits");
  wr(PYL2_SCRUB_INTERVAL, PYL2_FIELD_SET(PYL2_SCRUB_INTERVAL, 0xA5C3), "SCRUB_INTERVAL 0xA5C3");
  observe(OBS_SCRUB_INTERVAL, 0, 0xA5C3, "SCRUB_INTERVAL value");
  /* IRQ_ENABLE: the five causes */
  rw_all_bits(PYL2_IRQ_ENABLE, PYL2_IRQ_ALL, "IRQ_ENABLE all bits");
  constant("PYL2_IRQ_ALL is the OR of the causes",
           PYL2_IRQ_CE | PYL2_IRQ_UE | PYL2_IRQ_PROTOCOL | PYL2_IRQ_CMO_DONE | PYL2_IRQ_CMO_ERR, PYL2_IRQ_ALL);
  /* CMO address and set/way */
  rw_all_bits(PYL2_CMO_ADDR_LO, PYL2_CMO_ADDR_LO_MASK, "CMO_ADDR_LO all bits");
  rw_all_bits(PYL2_CMO_ADDR_HI, ones(build.addr_bits - 32), "CMO_ADDR_HI all bits (ADDR_BITS-33:0)");
  rw_all_bits(PYL2_CMO_SETWAY, PYL2_CMO_SETWAY_SET_MASK | PYL2_CMO_SETWAY_WAY_MASK | PYL2_CMO_SETWAY_BANK_MASK,
              "CMO_SETWAY all bits");
  /* each write of CMO_CMD starts a command, which the stand-in engine ends before the next */
  wr(PYL2_CMO_CMD, 0xFFFFFFFFu, "CMO_CMD all bits");
  rd(PYL2_CMO_CMD, PYL2_CMO_CMD_OP_MASK | PYL2_CMO_CMD_SCOPE_MASK, "CMO_CMD all bits");
  cmo_finish(1, "reserved command ends");
  wr(PYL2_CMO_CMD, 0, "CMO_CMD zero");
  rd(PYL2_CMO_CMD, 0, "CMO_CMD zero");
  cmo_finish(0, "clean by address ends");
  wr(PYL2_CMO_STATUS, PYL2_CMO_STATUS_DONE | PYL2_CMO_STATUS_ERROR, "CMO_STATUS clear");
  wr(PYL2_IRQ_STATUS, PYL2_IRQ_ALL, "IRQ_STATUS clear");
  rd(PYL2_CMO_STATUS, 0, "CMO_STATUS after clearing");
  /* a set/way flush: the command's fields as the engine gets them */
  wr(PYL2_CMO_SETWAY,
     PYL2_FIELD_SET(PYL2_CMO_SETWAY_SET, cmo_set) | PYL2_FIELD_SET(PYL2_CMO_SETWAY_WAY, build.ways - 1) |
         PYL2_FIELD_SET(PYL2_CMO_SETWAY_BANK, setway_bank),
     "CMO_SETWAY fields");
  rd_decode(PYL2_CMO_SETWAY, DEC_SETWAY_SET, cmo_set, "CMO_SETWAY.SET decoded");
  rd_decode(PYL2_CMO_SETWAY, DEC_SETWAY_WAY, build.ways - 1, "CMO_SETWAY.WAY decoded");
  rd_decode(PYL2_CMO_SETWAY, DEC_SETWAY_BANK, setway_bank, "CMO_SETWAY.BANK decoded");
  line_lo = 0x89ABCDC0u & PYL2_CMO_ADDR_LO_MASK;
  wr(PYL2_CMO_ADDR_LO, line_lo, "CMO_ADDR_LO");
  wr(PYL2_CMO_ADDR_HI, 0, "CMO_ADDR_HI");
  wr(PYL2_CMO_CMD, PYL2_FIELD_SET(PYL2_CMO_CMD_OP, PYL2_CMO_OP_FLUSH) | PYL2_FIELD_SET(PYL2_CMO_CMD_SCOPE, PYL2_CMO_SCOPE_SETWAY),
     "CMO_CMD flush by set/way");
  rd_decode(PYL2_CMO_CMD, DEC_CMO_OP, PYL2_CMO_OP_FLUSH, "CMO_CMD.OP decoded");
  rd_decode(PYL2_CMO_CMD, DEC_CMO_SCOPE, PYL2_CMO_SCOPE_SETWAY, "CMO_CMD.SCOPE decoded");
  observe(OBS_CMO_OP, 0, 2, "CMO_CMD.OP flush");
  observe(OBS_CMO_SCOPE, 0, 1, "CMO_CMD.SCOPE by set/way");
  observe(OBS_CMO_SET, 0, cmo_set, "CMO_SETWAY.SET");
  observe(OBS_CMO_WAY, 0, build.ways - 1, "CMO_SETWAY.WAY");
  observe(OBS_CMO_BANK, 0, setway_bank, "CMO_SETWAY.BANK");
  observe(OBS_CMO_LINE_LO, 0, line_lo >> 6, "CMO_ADDR_LO line");
  cmo_finish(0, "flush by set/way ends");
  wr(PYL2_CMO_STATUS, PYL2_CMO_STATUS_DONE, "CMO_STATUS.DONE clear");
  wr(PYL2_CMO_CMD, PYL2_FIELD_SET(PYL2_CMO_CMD_OP, PYL2_CMO_OP_INVALIDATE) | PYL2_FIELD_SET(PYL2_CMO_CMD_SCOPE, PYL2_CMO_SCOPE_ALL),
     "CMO_CMD invalidate, whole cache");
  observe(OBS_CMO_OP, 0, 1, "CMO_CMD.OP invalidate");
  observe(OBS_CMO_SCOPE, 0, 2, "CMO_CMD.SCOPE whole cache");
  cmo_finish(0, "invalidate ends");
  wr(PYL2_CMO_CMD, PYL2_FIELD_SET(PYL2_CMO_CMD_OP, PYL2_CMO_OP_CLEAN) | PYL2_FIELD_SET(PYL2_CMO_CMD_SCOPE, PYL2_CMO_SCOPE_ADDRESS),
     "CMO_CMD clean by address");
  observe(OBS_CMO_OP, 0, 0, "CMO_CMD.OP clean");
  observe(OBS_CMO_SCOPE, 0, 0, "CMO_CMD.SCOPE by address");
  cmo_finish(0, "clean ends");
  wr(PYL2_CMO_STATUS, PYL2_CMO_STATUS_DONE | PYL2_CMO_STATUS_ERROR, "CMO_STATUS clear");
  wr(PYL2_IRQ_STATUS, PYL2_IRQ_ALL, "IRQ_STATUS clear");
  /* ERR_INJECT: every field, and ARM clearing itself when the armed bank reports */
  rw_all_bits(PYL2_ERR_INJECT,
              PYL2_ERR_INJECT_ARM | PYL2_ERR_INJECT_DOUBLE | PYL2_ERR_INJECT_TAG | PYL2_ERR_INJECT_BANK_MASK |
                  PYL2_ERR_INJECT_WAY_MASK,
              "ERR_INJECT all bits");
  wr(PYL2_ERR_INJECT,
     PYL2_ERR_INJECT_ARM | PYL2_ERR_INJECT_DOUBLE | PYL2_FIELD_SET(PYL2_ERR_INJECT_BANK, build.banks - 1) |
         PYL2_FIELD_SET(PYL2_ERR_INJECT_WAY, 5),
     "ERR_INJECT arm, double, last bank, way 5");
  observe(OBS_INJECT_ARM, 0, 1u << (build.banks - 1), "ERR_INJECT arms the last bank only");
  observe(OBS_INJECT_DOUBLE, 0, 1, "ERR_INJECT.DOUBLE");
  observe(OBS_INJECT_TAG, 0, 0, "ERR_INJECT.TAG off");
  observe(OBS_INJECT_WAY, 0, 5, "ERR_INJECT.WAY");
  rd_decode(PYL2_ERR_INJECT, DEC_INJECT_BANK, build.banks - 1, "ERR_INJECT.BANK decoded");
  rd_decode(PYL2_ERR_INJECT, DEC_INJECT_WAY, 5, "ERR_INJECT.WAY decoded");
  event(EV_INJECTED, (int)build.banks - 1, "armed bank stores its flip");
  rd(PYL2_ERR_INJECT, PYL2_ERR_INJECT_DOUBLE | PYL2_FIELD_SET(PYL2_ERR_INJECT_BANK, build.banks - 1) |
                          PYL2_FIELD_SET(PYL2_ERR_INJECT_WAY, 5),
     "ERR_INJECT.ARM reads 0 after the write");
  wr(PYL2_ERR_INJECT, PYL2_ERR_INJECT_ARM | PYL2_ERR_INJECT_TAG, "ERR_INJECT arm, tag, bank 0");
  observe(OBS_INJECT_ARM, 0, 1, "ERR_INJECT arms bank 0");
  observe(OBS_INJECT_TAG, 0, 1, "ERR_INJECT.TAG");
  observe(OBS_INJECT_DOUBLE, 0, 0, "ERR_INJECT.DOUBLE off");
  wr(PYL2_ERR_INJECT, 0, "ERR_INJECT disarm");
  observe(OBS_INJECT_ARM, 0, 0, "ERR_INJECT disarmed");
  /* PART_MASK at the first and last client; the next offset is unmapped */
  {
    uint32_t clients[2] = {0, build.clients - 1};
    int k;
    for (k = 0; k < 2; k++) {
      uint32_t pattern = 0x5u & ones(build.ways);
      wr(PYL2_PART_MASK(clients[k]), 0xFFFFFFFFu, "PART_MASK all bits");
      rd(PYL2_PART_MASK(clients[k]), ones(build.ways) & PYL2_PART_MASK_MASK, "PART_MASK: bits >= WAYS read 0");
      wr(PYL2_PART_MASK(clients[k]), PYL2_PART_MASK_MASK & pattern, "PART_MASK ways 0 and 2");
      rd(PYL2_PART_MASK(clients[k]), pattern, "PART_MASK ways 0 and 2");
      observe(OBS_PART_MASK, (int)clients[k], pattern, "PART_MASK reaches its client");
      if (build.clients > 1)
        observe(OBS_PART_MASK, (int)(k == 0 ? build.clients - 1 : 0), ones(build.ways),
                "PART_MASK of the other end client untouched");
      wr(PYL2_PART_MASK(clients[k]), PYL2_PART_MASK_MASK, "PART_MASK back to all ways");
    }
    if (build.clients < 64) rd_error(PYL2_PART_MASK(build.clients), "PART_MASK(CLIENTS) is unmapped");
  }
}

static void plan_read_only(void) {
  uint32_t ro[] = {PYL2_ID, PYL2_VERSION, PYL2_CONFIG0, PYL2_CONFIG1, PYL2_ERR_CE_SET, PYL2_ERR_CE_ADDR_LO,
                   PYL2_ERR_CE_ADDR_HI, PYL2_ERR_UE_SET, PYL2_ERR_UE_ADDR_LO, PYL2_ERR_UE_ADDR_HI};
  unsigned k;
  group("hdr_read_only");
  for (k = 0; k < sizeof ro / sizeof ro[0]; k++) wr_error(ro[k], 0xFFFFFFFFu, "write to an RO register");
  rd(PYL2_ID, PYL2_ID_VALUE, "ID after a write");
  rd(PYL2_VERSION, PYL2_VERSION_VALUE, "VERSION after a write");
  rd_field(PYL2_CONFIG0, PYL2_CONFIG0_CLIENTS_MASK, PYL2_FIELD_SET(PYL2_CONFIG0_CLIENTS, build.clients),
           "CONFIG0 after a write");
  rd_field(PYL2_CONFIG1, PYL2_CONFIG1_KIB_MASK, PYL2_FIELD_SET(PYL2_CONFIG1_KIB, build.kib), "CONFIG1 after a write");
  rd(PYL2_ERR_CE_SET, 0, "ERR_CE_SET after a write");
  rd(PYL2_ERR_UE_ADDR_LO, 0, "ERR_UE_ADDR_LO after a write");
}

/* One interrupt cause: set by its event, seen on the line only when enabled, cleared by its
 * own W1C bit and by no other */
static void irq_cause(uint32_t bit, const char *what) {
  rd(PYL2_IRQ_STATUS, bit, what);
  observe(OBS_IRQ, 0, 0, "irq_o low while the cause is not enabled");
  wr(PYL2_IRQ_ENABLE, bit, "IRQ_ENABLE the cause");
  observe(OBS_IRQ, 0, 1, "irq_o high with the cause enabled");
  wr(PYL2_IRQ_ENABLE, PYL2_IRQ_ALL & ~bit, "IRQ_ENABLE the other causes");
  observe(OBS_IRQ, 0, 0, "irq_o low with only the other causes enabled");
  wr(PYL2_IRQ_STATUS, PYL2_IRQ_ALL & ~bit, "IRQ_STATUS W1C of the other bits");
  rd(PYL2_IRQ_STATUS, bit, "IRQ_STATUS kept after clearing the other bits");
  wr(PYL2_IRQ_STATUS, bit, "IRQ_STATUS W1C of the cause");
  rd(PYL2_IRQ_STATUS, 0, "IRQ_STATUS after W1C");
  wr(PYL2_IRQ_ENABLE, 0, "IRQ_ENABLE off");
}

static void clear_logs(void) {
  wr(PYL2_ERR_CE_INFO, PYL2_ERR_INFO_VALID, "ERR_CE_INFO clear");
  wr(PYL2_ERR_UE_INFO, PYL2_ERR_INFO_VALID, "ERR_UE_INFO clear");
  wr(PYL2_ERR_CE_COUNT, 0, "ERR_CE_COUNT clear");
  wr(PYL2_ERR_UE_COUNT, 0, "ERR_UE_COUNT clear");
}

static void plan_w1c(void) {
  group("hdr_w1c_interrupts");
  report(FROM_BANK, KIND_DATA_CE, 0, 0, 1, 0, 0x40, "correctable error");
  irq_cause(PYL2_IRQ_CE, "IRQ_STATUS.CE");
  report(FROM_BANK, KIND_DATA_UE, 0, 0, 1, 0, 0x40, "uncorrectable error");
  irq_cause(PYL2_IRQ_UE, "IRQ_STATUS.UE");
  report(FROM_FABRIC, KIND_PROTOCOL, 0, 0, 1, 0, 0x40, "protocol error");
  irq_cause(PYL2_IRQ_PROTOCOL, "IRQ_STATUS.PROTOCOL");
  clear_logs();
  /* CMO_STATUS: BUSY while running, RO; DONE and ERROR W1C */
  wr(PYL2_CMO_CMD, PYL2_FIELD_SET(PYL2_CMO_CMD_OP, PYL2_CMO_OP_CLEAN) | PYL2_FIELD_SET(PYL2_CMO_CMD_SCOPE, PYL2_CMO_SCOPE_ALL),
     "CMO_CMD clean, whole cache");
  rd(PYL2_CMO_STATUS, PYL2_CMO_STATUS_BUSY, "CMO_STATUS.BUSY while running");
  wr(PYL2_CMO_STATUS, PYL2_CMO_STATUS_BUSY | PYL2_CMO_STATUS_DONE | PYL2_CMO_STATUS_ERROR,
     "CMO_STATUS write while busy");
  rd(PYL2_CMO_STATUS, PYL2_CMO_STATUS_BUSY, "CMO_STATUS.BUSY is RO");
  wr_error(PYL2_CMO_CMD, 0, "CMO_CMD write while busy");
  cmo_finish(0, "command ends without error");
  rd(PYL2_CMO_STATUS, PYL2_CMO_STATUS_DONE, "CMO_STATUS.DONE");
  irq_cause(PYL2_IRQ_CMO_DONE, "IRQ_STATUS.CMO_DONE");
  wr(PYL2_CMO_STATUS, PYL2_CMO_STATUS_ERROR, "CMO_STATUS W1C of ERROR only");
  rd(PYL2_CMO_STATUS, PYL2_CMO_STATUS_DONE, "CMO_STATUS.DONE kept");
  wr(PYL2_CMO_STATUS, PYL2_CMO_STATUS_DONE, "CMO_STATUS W1C of DONE");
  rd(PYL2_CMO_STATUS, 0, "CMO_STATUS after W1C");
  wr(PYL2_CMO_CMD, PYL2_FIELD_SET(PYL2_CMO_CMD_OP, PYL2_CMO_OP_FLUSH) | PYL2_FIELD_SET(PYL2_CMO_CMD_SCOPE, PYL2_CMO_SCOPE_ALL),
     "CMO_CMD flush, whole cache");
  cmo_finish(1, "command ends with an error");
  rd(PYL2_CMO_STATUS, PYL2_CMO_STATUS_ERROR, "CMO_STATUS.ERROR");
  irq_cause(PYL2_IRQ_CMO_ERR, "IRQ_STATUS.CMO_ERR");
  wr(PYL2_CMO_STATUS, PYL2_CMO_STATUS_DONE, "CMO_STATUS W1C of DONE only");
  rd(PYL2_CMO_STATUS, PYL2_CMO_STATUS_ERROR, "CMO_STATUS.ERROR kept");
  wr(PYL2_CMO_STATUS, PYL2_CMO_STATUS_ERROR, "CMO_STATUS W1C of ERROR");
  rd(PYL2_CMO_STATUS, 0, "CMO_STATUS after W1C");
}

static void plan_error_logs(void) {
  uint32_t info_fields = PYL2_ERR_INFO_VALID | PYL2_ERR_INFO_MORE | PYL2_ERR_INFO_KIND_MASK |
                         PYL2_ERR_INFO_CLIENT_MASK | PYL2_ERR_INFO_BANK_MASK | PYL2_ERR_INFO_SOURCE_MASK |
                         PYL2_ERR_INFO_WAY_MASK;
  uint32_t set_bits = log2_exact(build.kib * 1024u / (64u * build.ways * build.banks));
  uint32_t set = 0x2AAAu & ones(set_bits);
  uint32_t client = build.clients - 1;
  uint32_t bank = build.banks - 1;
  uint32_t way = build.ways - 1;
  uint64_t line = (0x0123456789ABCDEFull >> 6) & ((1ull << (build.addr_bits - 6)) - 1);
  uint64_t address = line << 6;
  uint32_t expect_info = PYL2_ERR_INFO_VALID | PYL2_FIELD_SET(PYL2_ERR_INFO_KIND, PYL2_ERR_DATA_CE) |
                         PYL2_FIELD_SET(PYL2_ERR_INFO_CLIENT, client) | PYL2_FIELD_SET(PYL2_ERR_INFO_BANK, bank) |
                         PYL2_FIELD_SET(PYL2_ERR_INFO_SOURCE, PYL2_ERR_SOURCE_BANK) |
                         PYL2_FIELD_SET(PYL2_ERR_INFO_WAY, way);
  struct {
    int kind;
    uint32_t header_kind;
    const char *name;
  } ue_kinds[] = {{KIND_DATA_UE, PYL2_ERR_DATA_UE, "DATA_UE"},       {KIND_TAG_PARITY, PYL2_ERR_TAG_PARITY, "TAG_PARITY"},
                  {KIND_MEM_READ, PYL2_ERR_MEM_READ, "MEM_READ"},    {KIND_MEM_WRITE, PYL2_ERR_MEM_WRITE, "MEM_WRITE"},
                  {KIND_PROTOCOL, PYL2_ERR_PROTOCOL, "PROTOCOL"},    {KIND_POISON_IN, PYL2_ERR_POISON_IN, "POISON_IN"}};
  struct {
    int from;
    uint32_t header_source;
  } sources[] = {{FROM_FABRIC, PYL2_ERR_SOURCE_FABRIC}, {FROM_MEMORY, PYL2_ERR_SOURCE_MEMORY},
                 {FROM_DMA, PYL2_ERR_SOURCE_DMA}, {FROM_BANK, PYL2_ERR_SOURCE_BANK}};
  unsigned k;
  group("hdr_error_logs");
  /* CE log: every field of one correctable error from the last bank */
  report(FROM_BANK, KIND_DATA_CE, (int)client, (int)bank, set, way, line, "correctable error, last bank");
  rd_field(PYL2_ERR_CE_INFO, info_fields, expect_info, "ERR_CE_INFO fields");
  rd_field(PYL2_ERR_CE_INFO, PYL2_ERR_INFO_KIND_MASK, PYL2_FIELD_SET(PYL2_ERR_INFO_KIND, PYL2_ERR_DATA_CE),
           "ERR_CE_INFO.KIND DATA_CE");
  rd_field(PYL2_ERR_CE_INFO, PYL2_ERR_INFO_CLIENT_MASK, PYL2_FIELD_SET(PYL2_ERR_INFO_CLIENT, client),
           "ERR_CE_INFO.CLIENT");
  rd_field(PYL2_ERR_CE_INFO, PYL2_ERR_INFO_BANK_MASK, PYL2_FIELD_SET(PYL2_ERR_INFO_BANK, bank), "ERR_CE_INFO.BANK");
  rd_field(PYL2_ERR_CE_INFO, PYL2_ERR_INFO_WAY_MASK, PYL2_FIELD_SET(PYL2_ERR_INFO_WAY, way), "ERR_CE_INFO.WAY");
  rd_decode(PYL2_ERR_CE_INFO, DEC_INFO_KIND, PYL2_ERR_DATA_CE, "ERR_CE_INFO.KIND decoded");
  rd_decode(PYL2_ERR_CE_INFO, DEC_INFO_CLIENT, client, "ERR_CE_INFO.CLIENT decoded");
  rd_decode(PYL2_ERR_CE_INFO, DEC_INFO_BANK, bank, "ERR_CE_INFO.BANK decoded");
  rd_decode(PYL2_ERR_CE_INFO, DEC_INFO_SOURCE, PYL2_ERR_SOURCE_BANK, "ERR_CE_INFO.SOURCE decoded");
  rd_decode(PYL2_ERR_CE_INFO, DEC_INFO_WAY, way, "ERR_CE_INFO.WAY decoded");
  rd_field(PYL2_ERR_CE_SET, PYL2_ERR_SET_MASK, set, "ERR_CE_SET");
  rd(PYL2_ERR_CE_ADDR_LO, (uint32_t)address, "ERR_CE_ADDR_LO");
  rd(PYL2_ERR_CE_ADDR_HI, (uint32_t)(address >> 32), "ERR_CE_ADDR_HI");
  rd(PYL2_ERR_CE_COUNT, 1, "ERR_CE_COUNT one");
  rd(PYL2_ERR_UE_INFO, 0, "ERR_UE_INFO untouched by a correctable error");
  report(FROM_BANK, KIND_DATA_CE, 0, 0, 0, 0, 0x40, "second correctable error");
  rd(PYL2_ERR_CE_INFO, expect_info | PYL2_ERR_INFO_MORE, "ERR_CE_INFO.MORE, fields kept");
  rd(PYL2_ERR_CE_COUNT, 2, "ERR_CE_COUNT two");
  wr(PYL2_ERR_CE_INFO, ~PYL2_ERR_INFO_VALID, "ERR_CE_INFO write without VALID");
  rd(PYL2_ERR_CE_INFO, expect_info | PYL2_ERR_INFO_MORE, "ERR_CE_INFO kept");
  wr(PYL2_ERR_CE_INFO, PYL2_ERR_INFO_VALID, "ERR_CE_INFO W1C of VALID");
  rd(PYL2_ERR_CE_INFO, 0, "ERR_CE_INFO cleared whole");
  rd(PYL2_ERR_CE_ADDR_LO, 0, "ERR_CE_ADDR_LO cleared");
  wr(PYL2_ERR_CE_COUNT, 0x12345678u, "ERR_CE_COUNT write clears");
  rd(PYL2_ERR_CE_COUNT, 0, "ERR_CE_COUNT after a write");
  /* UE log: each other kind, from the last bank */
  for (k = 0; k < sizeof ue_kinds / sizeof ue_kinds[0]; k++) {
    report(FROM_BANK, ue_kinds[k].kind, (int)client, (int)bank, set, way, line, ue_kinds[k].name);
    rd_field(PYL2_ERR_UE_INFO, PYL2_ERR_INFO_VALID | PYL2_ERR_INFO_KIND_MASK,
             PYL2_ERR_INFO_VALID | PYL2_FIELD_SET(PYL2_ERR_INFO_KIND, ue_kinds[k].header_kind), ue_kinds[k].name);
    rd_decode(PYL2_ERR_UE_INFO, DEC_INFO_KIND, ue_kinds[k].header_kind, ue_kinds[k].name);
    rd(PYL2_ERR_CE_INFO, 0, "ERR_CE_INFO untouched by an uncorrectable error");
    rd_field(PYL2_ERR_UE_SET, PYL2_ERR_SET_MASK, set, "ERR_UE_SET");
    rd(PYL2_ERR_UE_ADDR_LO, (uint32_t)address, "ERR_UE_ADDR_LO");
    rd(PYL2_ERR_UE_ADDR_HI, (uint32_t)(address >> 32), "ERR_UE_ADDR_HI");
    rd(PYL2_ERR_UE_COUNT, 1, "ERR_UE_COUNT one");
    clear_logs();
  }
  /* SOURCE of each reporting side */
  for (k = 0; k < sizeof sources / sizeof sources[0]; k++) {
    report(sources[k].from, KIND_PROTOCOL, 0, 0, 0, 0, 0x40, "protocol error by source");
    rd_field(PYL2_ERR_UE_INFO, PYL2_ERR_INFO_VALID | PYL2_ERR_INFO_SOURCE_MASK | PYL2_ERR_INFO_KIND_MASK,
             PYL2_ERR_INFO_VALID | PYL2_FIELD_SET(PYL2_ERR_INFO_SOURCE, sources[k].header_source) |
                 PYL2_FIELD_SET(PYL2_ERR_INFO_KIND, PYL2_ERR_PROTOCOL),
             "ERR_UE_INFO.SOURCE");
    rd_decode(PYL2_ERR_UE_INFO, DEC_INFO_SOURCE, sources[k].header_source, "ERR_UE_INFO.SOURCE decoded");
    clear_logs();
  }
  wr(PYL2_IRQ_STATUS, PYL2_IRQ_ALL, "IRQ_STATUS clear");
}

static void plan_counters(void) {
  struct {
    int event;
    uint32_t index;
    const char *name;
  } counters[] = {{EV_HITS, PYL2_COUNTER_HITS, "HITS"},
                  {EV_MISSES, PYL2_COUNTER_MISSES, "MISSES"},
                  {EV_WRITEBACKS, PYL2_COUNTER_WRITEBACKS, "WRITEBACKS"},
                  {EV_PROBES, PYL2_COUNTER_PROBES, "PROBES"},
                  {EV_PF_ISSUED, PYL2_COUNTER_PF_ISSUED, "PF_ISSUED"},
                  {EV_PF_USEFUL, PYL2_COUNTER_PF_USEFUL, "PF_USEFUL"},
                  {EV_DMA_READS, PYL2_COUNTER_DMA_READS, "DMA_READS"},
                  {EV_DMA_WRITES, PYL2_COUNTER_DMA_WRITES, "DMA_WRITES"}};
  unsigned k, i;
  group("hdr_counters");
  constant("PYL2_COUNTERS", PYL2_COUNTERS, 8);
  for (k = 0; k < sizeof counters / sizeof counters[0]; k++) {
    /* one event in the last bank (PROBES: a B message of the last client) */
    event(counters[k].event, counters[k].event == EV_PROBES ? (int)build.clients - 1 : (int)build.banks - 1,
          counters[k].name);
    for (i = 0; i < PYL2_COUNTERS; i++) {
      rd(PYL2_COUNTER(i), i == counters[k].index ? 1u : 0u,
         i == counters[k].index ? "COUNTER of the event counts it" : "other COUNTER stays 0");
    }
    wr(PYL2_COUNTER(counters[k].index), 0xFFFFFFFFu, "COUNTER write clears");
    rd(PYL2_COUNTER(counters[k].index), 0, "COUNTER after a write");
  }
  rd_error(PYL2_COUNTER(PYL2_COUNTERS), "COUNTER(PYL2_COUNTERS) is unmapped");
}

/* DPI-C: the bench gives the build, then fetches steps and returns each one's result */
void header_plan(int clients, int banks, int ways, int kib, int mshrs, int data_bits, int addr_bits) {
  build.clients = (uint32_t)clients;
  build.banks = (uint32_t)banks;
  build.ways = (uint32_t)ways;
  build.kib = (uint32_t)kib;
  build.mshrs = (uint32_t)mshrs;
  build.data_bits = (uint32_t)data_bits;
  build.addr_bits = (uint32_t)addr_bits;
  step_count = 0;
  step_next = 0;
  group_count = 0;
  plan_reset_values();
  plan_config();
  plan_read_write();
  plan_read_only();
  plan_w1c();
  plan_error_logs();
  plan_counters();
}

int header_next(int *kind, int *addr, int *data, int *strb, int *arg0, int *arg1, int *arg2, int *arg3,
                long long *line) {
  const step_t *s;
  if (step_next >= step_count) return 0;
  s = &steps[step_next];
  *kind = s->kind;
  *addr = (int)s->addr;
  *data = (int)s->data;
  *strb = (int)s->strb;
  *arg0 = s->arg[0];
  *arg1 = s->arg[1];
  *arg2 = s->arg[2];
  *arg3 = s->arg[3];
  *line = (long long)s->line;
  return 1;
}

void header_result(int value, int error) {
  const step_t *s = &steps[step_next++];
  uint32_t seen = (uint32_t)value;
  const char *name = group_names[s->group];
  if (s->kind == STEP_READ || s->kind == STEP_WRITE) {
    if (error != s->expect_error) {
      group_failures[s->group]++;
      printf("  %s: FAIL %s: %s 0x%03x PSLVERR %d, expected %d\n", name, s->what,
             s->kind == STEP_READ ? "read" : "write", s->addr, error, s->expect_error);
      return;
    }
  }
  if (s->decode != DEC_NONE) {
    if (decoded(s->decode, seen) != s->expect) {
      group_failures[s->group]++;
      printf("  %s: FAIL %s: read 0x%03x = 0x%08x decodes to 0x%x, expected 0x%x\n", name, s->what, s->addr, seen,
             decoded(s->decode, seen), s->expect);
    }
    return;
  }
  if ((s->kind == STEP_READ || s->kind == STEP_OBSERVE) && (seen & s->compare) != s->expect) {
    group_failures[s->group]++;
    if (s->kind == STEP_READ)
      printf("  %s: FAIL %s: read 0x%03x = 0x%08x, bits 0x%08x expected 0x%08x\n", name, s->what, s->addr, seen,
             s->compare, s->expect);
    else
      printf("  %s: FAIL %s: seen 0x%x, expected 0x%x\n", name, s->what, seen, s->expect);
  }
}

/* Prints PASS or FAIL per group; returns the number of failed groups */
int header_report(int *passed) {
  int g, failed = 0;
  *passed = 0;
  if (step_next != step_count) {
    printf("  header check: FAIL %d of %d steps run\n", step_next, step_count);
    failed++;
  }
  for (g = 0; g < group_count; g++) {
    if (group_failures[g] == 0) {
      printf("PASS %s\n", group_names[g]);
      (*passed)++;
    } else {
      printf("FAIL %s (%d errors)\n", group_names[g], group_failures[g]);
      failed++;
    }
  }
  fflush(stdout);
  return failed;
}

#ifdef __cplusplus
}
#endif
