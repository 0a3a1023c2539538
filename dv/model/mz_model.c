#include "mz_model.h"

#include <stdint.h>
#include <stdlib.h>
#include <string.h>

/* ADDRESS MAP */
#define ITCM_REGION_SIZE 0x8000u
#define ITCM_FIXED_SIZE 0x20000u
#define ITCM_WAY_SIZE 0x2000u
#define ITCM_MAX_SIZE (ITCM_FIXED_SIZE + 3u * ITCM_WAY_SIZE)
#define DTCM_BASE 0x00100000u
#define DTCM_SIZE 0x20000u
#define CREG_BASE 0x00200000u
#define CREG_SIZE 0x10000u
#define DRAM_BASE 0x80000000u
#define DRAM_PAGE_BITS 16
#define DRAM_PAGE_SIZE (1u << DRAM_PAGE_BITS)
#define DRAM_PAGES (0x80000000u >> DRAM_PAGE_BITS)

/* HOST REGISTER OFFSETS */
#define REG_REGION_STATE 0x024u
#define REG_ITCM_WAYS 0x028u
#define REG_ID 0x030u
#define REG_CONFIG 0x034u
#define REG_A2D_SET 0x040u
#define REG_A2D_PENDING 0x044u
#define REG_D2A_SET 0x048u
#define REG_D2A_PENDING 0x04Cu
#define REG_D2A_IRQ_EN 0x050u
#define REG_A2D_MSG 0x080u
#define REG_D2A_MSG 0x0C0u
#define HOST_BLOCK_SIZE 0x1000u
#define UNIT_BLOCK_SIZE 0x1000u
#define IRQC_BLOCK 0x1000u
#define MPU_BLOCK 0x2000u

#define STATUS_IE 0x1u
#define STATUS_USER 0x2u
#define ILEVEL_NONE 8u
#define IRQ_STACK_DEPTH 16
#define TRAP_VECTOR_OFFSET 0x400u

/* MAJOR OPCODES */
enum {
  OP_NOP = 0, OP_ALU = 1, OP_ADDI = 2, OP_ANDI = 3, OP_ORI = 4, OP_XORI = 5,
  OP_SLTI = 6, OP_SLTIU = 7, OP_MOVI = 8, OP_MUL = 9, OP_DMAC = 10, OP_DMUL = 11,
  OP_XSH = 12, OP_LB = 13, OP_LBU = 14, OP_LH = 15, OP_LHU = 16, OP_LW = 17,
  OP_LD = 18, OP_SB = 19, OP_SH = 20, OP_SW = 21, OP_SD = 22, OP_AGM = 23,
  OP_LIH = 24, OP_BR = 25, OP_J = 26, OP_CALL = 27, OP_SYS = 28, OP_LOOP = 29
};

/* SYS FUNCTIONS */
enum {
  SYS_JR = 0, SYS_CALLR = 1, SYS_RET = 2, SYS_RETI = 3, SYS_RTE = 4, SYS_TRAP = 5,
  SYS_ISYNC = 6, SYS_WFI = 7, SYS_BKPT = 8, SYS_MTC = 9, SYS_MFC = 10, SYS_MTI = 11,
  SYS_MFI = 12
};

/* SLOT UNITS */
#define SLOTS_ANY 0x7u
#define SLOTS_XU 0x3u
#define SLOTS_MEM 0x6u
#define SLOTS_CTL 0x4u

typedef struct {
  uint32_t pc, status, level;
} irq_frame_t;

typedef struct {
  uint32_t pc, len, next_pc, trap, cause, faddr;
  uint32_t rd_we[3], rd_pair[3], rd[3], rd_lo[3], rd_hi[3];
  uint32_t imm_we[3], imm_idx[3], imm_data[3];
  uint32_t st_valid[2], st_addr[2], st_size[2], st_lo[2], st_hi[2];
  uint32_t ag_we[2], ag_idx[2], ag_val[2];
  uint32_t cr_we, cr_idx, cr_data;
  uint32_t loop_we[2], loop_start[2], loop_end[2], loop_count[2];
  uint32_t word[3];
} record_t;

/* what one operation of a bundle writes, for the bundle-wide rules */
typedef struct {
  uint32_t data_mask;
  int imm;
  int ag;
  int mtc_cr;
  int loop;
} writes_t;

typedef struct {
  int rd_we, rd_pair, rd;
  uint64_t rd_val;
  int imm_we, imm_idx;
  uint32_t imm_val;
  int st_valid, st_size;
  uint32_t st_addr;
  uint64_t st_data;
  int ag_we, ag_idx;
  uint32_t ag_val;
  int cr_we, cr_idx;
  uint32_t cr_val;
  int taken;
  uint32_t target;
  int loop_set, loop_n;
  uint32_t loop_start, loop_end, loop_count;
  int trap;
  uint32_t trap_code, trap_faddr, trap_tcode;
  int wfi, reti, rte;
} result_t;

static struct {
  uint32_t r[32];
  uint32_t imm[4];
  uint32_t cr[64];
  uint32_t pc;
  irq_frame_t irq_stack[IRQ_STACK_DEPTH];
  int irq_depth;
  uint32_t irq_level[64];
  int waiting;
  int error;

  uint8_t itcm[ITCM_MAX_SIZE];
  uint8_t dtcm[DTCM_SIZE];
  uint8_t *dram[DRAM_PAGES];
  int region_state[5];
  int itcm_ways;

  uint32_t a2d_pending, d2a_pending, d2a_irq_en;
  uint32_t a2d_msg[16], d2a_msg[16];
  uint32_t host_reg[HOST_BLOCK_SIZE / 4];

  record_t rec;
} m;

/* MPU ACCESS TYPES */
enum { MPU_READ = 0, MPU_WRITE = 1, MPU_EXEC = 2 };  /* permission bit of each */

/* ARITHMETIC HELPERS */
static int64_t asr64(int64_t x, unsigned n) {
  if (n > 63) n = 63;
  return x >= 0 ? (int64_t)((uint64_t)x >> n) : (int64_t)~(~(uint64_t)x >> n);
}

static uint32_t sat32(int64_t x) {
  if (x > INT32_MAX) return 0x7FFFFFFFu;
  if (x < INT32_MIN) return 0x80000000u;
  return (uint32_t)x;
}

static int64_t sx32(uint32_t x) { return (int64_t)(int32_t)x; }

static int64_t sx16(uint32_t x) { return (int64_t)(int16_t)(uint16_t)x; }

static uint32_t sext(uint32_t x, unsigned bits) {
  uint32_t sign = 1u << (bits - 1);
  x &= (bits == 32) ? 0xFFFFFFFFu : ((1u << bits) - 1u);
  return (x ^ sign) - sign;
}

static uint32_t rev32(uint32_t x) {
  uint32_t y = 0;
  for (int i = 0; i < 32; i++) y |= ((x >> i) & 1u) << (31 - i);
  return y;
}

static uint32_t field_mask(unsigned len) { return len >= 32 ? 0xFFFFFFFFu : ((1u << len) - 1u); }

/* MEMORY */
/* DRAM never written reads as a hash of the address, the same one the testbench's AXI memory uses */
static uint8_t dram_hash(uint32_t a) { return (uint8_t)(a ^ (a >> 8) ^ (a >> 16) ^ 0x5Au); }

static uint8_t *dram_byte(uint32_t addr, int allocate) {
  uint32_t offset = addr - DRAM_BASE;
  uint32_t page = offset >> DRAM_PAGE_BITS;
  if (!m.dram[page]) {
    if (!allocate) return NULL;
    m.dram[page] = (uint8_t *)malloc(DRAM_PAGE_SIZE);
    if (!m.dram[page]) {
      m.error = MZM_ERR_NO_MEMORY;
      return NULL;
    }
    uint32_t first = DRAM_BASE + (page << DRAM_PAGE_BITS);
    for (uint32_t i = 0; i < DRAM_PAGE_SIZE; i++) m.dram[page][i] = dram_hash(first + i);
  }
  return &m.dram[page][offset & (DRAM_PAGE_SIZE - 1u)];
}

static uint32_t itcm_size(void) { return ITCM_FIXED_SIZE + (uint32_t)m.itcm_ways * ITCM_WAY_SIZE; }

static int in_itcm(uint32_t a) { return a < itcm_size(); }
static int in_dtcm(uint32_t a) { return a >= DTCM_BASE && a - DTCM_BASE < DTCM_SIZE; }
static int in_creg(uint32_t a) { return a >= CREG_BASE && a - CREG_BASE < CREG_SIZE; }
static int in_dram(uint32_t a) { return a >= DRAM_BASE; }

static int itcm_region(uint32_t a) { return a < ITCM_FIXED_SIZE ? (int)(a / ITCM_REGION_SIZE) : 4; }

/* plain byte access to the memories, no core-local registers */
static uint8_t mem_get(uint32_t a) {
  if (in_itcm(a)) return m.itcm[a];
  if (in_dtcm(a)) return m.dtcm[a - DTCM_BASE];
  if (in_dram(a)) {
    uint8_t *p = dram_byte(a, 0);
    return p ? *p : dram_hash(a);
  }
  return 0;
}

/* DRAM bytes that a failed D-cache fill may have set back to their DRAM value. The model
   keeps the newest store and the DRAM value beside it until a load or a write decides. */
#define OPEN_BYTES 256
static struct {
  uint32_t addr;
  uint8_t alt;
} open_byte[OPEN_BYTES];
static int open_count;

static int open_find(uint32_t a) {
  for (int i = 0; i < open_count; i++)
    if (open_byte[i].addr == a) return i;
  return -1;
}

static void open_forget(uint32_t a) {
  int i = open_find(a);
  if (i >= 0) open_byte[i] = open_byte[--open_count];
}

static void mem_put(uint32_t a, uint8_t v) {
  if (in_itcm(a)) {
    m.itcm[a] = v;
  } else if (in_dtcm(a)) {
    m.dtcm[a - DTCM_BASE] = v;
  } else if (in_dram(a)) {
    uint8_t *p = dram_byte(a, 1);
    if (p) *p = v;
    if (open_count) open_forget(a);
  }
}

static uint64_t mem_get_n(uint32_t a, int size) {
  uint64_t v = 0;
  for (int i = size - 1; i >= 0; i--) v = (v << 8) | mem_get(a + (uint32_t)i);
  return v;
}

static void mem_put_n(uint32_t a, int size, uint64_t v) {
  for (int i = 0; i < size; i++) mem_put(a + (uint32_t)i, (uint8_t)(v >> (8 * i)));
}

/* CACHE AND DMA REGISTERS */
/* Offset of a status register the last load read, 0 for none */
static uint32_t status_read;
/* Bits of a load that may read either way, per destination register of the last step */
static uint32_t loose_bits;
static uint32_t loose_regs[32];

#define IC_LOCK 0x3000u
#define IC_INV_ADDR 0x3004u
#define IC_INV_LEN 0x3008u
#define IC_INV_CTRL 0x300Cu
#define DC_START 0x3800u
#define DC_END 0x3804u
#define DC_CMD 0x3808u
#define DC_STATUS 0x380Cu
#define DC_ERR 0x3810u
#define DC_ERR_ADDR 0x3814u
#define DMA_FIRST 0x4000u
#define DMA_CHANNEL_BYTES 0x20u
#define DMA_CHANNELS 8u
#define DMA_CTRL 0x00u
#define DMA_COUNT 0x10u

static struct {
  uint32_t ic_lock, ic_inv_addr, ic_inv_len;
  uint32_t dc_start, dc_end;
} mr;

/* A bus error the testbench saw injected, for the next bundle only. Kind 0 covers a
   fetch block of 16 bytes and kind 1 a load line of 64 bytes. */
static struct {
  int armed;
  int kind;
  uint32_t addr;
} bus_error;

static int bus_error_hit(int kind, uint32_t a) {
  if (!bus_error.armed || bus_error.kind != kind) return 0;
  uint32_t mask = kind == 0 ? ~15u : ~63u;
  return (a & mask) == (bus_error.addr & mask);
}

/* DTCM words that the AP writes while the core polls them, so their loads race the write */
#define SYNC_WORDS 8
#define SYNC_VALUES 16
static uint32_t sync_words[SYNC_WORDS];
static int sync_count;

/* A load reads its bank after the bundle before it has committed, so it may return the
   value the word held at that step or after any later system-port write. A load of a
   word that took more values than are kept here cannot be decided and fails its check. */
static uint32_t sync_seen[SYNC_WORDS][SYNC_VALUES];
static int sync_seen_count[SYNC_WORDS];
static int sync_overflow[SYNC_WORDS];

/* Values a load of the last step may have given its destination register, where a sync
   word or an open byte makes more than one legal. -1 marks a load the model cannot decide. */
#define LOAD_CHOICES 256
static uint64_t load_choice[32][LOAD_CHOICES];
static int load_choice_count[32];
static uint32_t load_choice_addr[32];
static int load_choice_size[32];
static int load_choice_open[32];  /* the load read open bytes */
static uint32_t load_choice_status[32];  /* the status register the load read, 0 for none */

static int sync_word_index(uint32_t a) {
  for (int i = 0; i < sync_count; i++)
    if ((a & ~3u) == sync_words[i]) return i;
  return -1;
}

static int sync_word_hit(uint32_t a, int size) {
  return sync_word_index(a) >= 0 || (size == 8 && sync_word_index(a + 4u) >= 0);
}

static void status_reset_caches(void);

static void mem_creg_reset(void) {
  memset(&mr, 0, sizeof mr);
  status_reset_caches();
}

static int dma_offset(uint32_t off) {
  if (off < DMA_FIRST || off >= DMA_FIRST + DMA_CHANNELS * DMA_CHANNEL_BYTES) return -1;
  return (int)((off - DMA_FIRST) % DMA_CHANNEL_BYTES);
}

static int mem_creg_exists(uint32_t off) {
  if (off >= IC_LOCK && off <= IC_INV_CTRL) return 1;
  if (off >= DC_START && off <= DC_ERR_ADDR) return 1;
  int d = dma_offset(off);
  return d >= 0 && (uint32_t)d <= DMA_COUNT;
}

static uint32_t mem_creg_read(uint32_t off) {
  switch (off) {
    case IC_LOCK: return mr.ic_lock;
    case IC_INV_ADDR: return mr.ic_inv_addr;
    case IC_INV_LEN: return mr.ic_inv_len;
    case DC_START: return mr.dc_start;
    case DC_END: return mr.dc_end;
    case DC_CMD: return 0;
    default: break;
  }
  if (dma_offset(off) == (int)DMA_CTRL) return 0;
  status_read = off;
  return 0;
}

static void status_write(uint32_t off, uint32_t v);

/* Maintenance walks and channel starts have no effect on the model's memory. Tests
   invalidate only lines without dirty data, and DMA bytes reach the model from the trace. */
static void mem_creg_write(uint32_t off, uint32_t v) {
  switch (off) {
    case IC_LOCK: mr.ic_lock = v & 0xFu; break;
    case IC_INV_ADDR: mr.ic_inv_addr = v; break;
    case IC_INV_LEN: mr.ic_inv_len = v; break;
    case DC_START: mr.dc_start = v & ~0x3Fu; break;
    case DC_END: mr.dc_end = v & ~0x3Fu; break;
    default: status_write(off, v); break;
  }
}

/* UNIT REGISTER BLOCKS */
static int irqc_reg_exists(uint32_t off);
static uint32_t irqc_reg_read(uint32_t off);
static void irqc_reg_write(uint32_t off, uint32_t v);
static void irqc_unsettle(void);
static void irqc_record(void);
static void irqc_enter(int source);
static int irqc_wake(void);
static int irqc_wfi_resume(void);
static int mpu_reg_exists(uint32_t off);
static uint32_t mpu_reg_read(uint32_t off);
static void mpu_reg_write(uint32_t off, uint32_t v);
static void mpu_host_write_byte(uint32_t off, uint8_t data);
static int mpu_allows(uint32_t addr, int access);
static int dbg_bkpt_nop(void);
static void dbg_note_access(uint32_t addr, int store);
static void dbg_clear(void);

/* IDENTITY */
/* Memory sizes, cache shapes and channel count of MzDefaultCfg */
#define ID_PART 0x4D5Au
#define ID_MAJOR 1u
#define ID_MINOR 0u
#define MODEL_ICACHE_WAYS 4u
#define MODEL_DCACHE_SIZE 0x4000u

static uint32_t log2_kib(uint32_t bytes) {
  uint32_t n = 0;
  while ((1024u << n) < bytes) n++;
  return n;
}

static uint32_t id_word(void) { return (ID_PART << 16) | (ID_MAJOR << 8) | ID_MINOR; }

static uint32_t config_word(void) {
  return log2_kib(ITCM_FIXED_SIZE) | (log2_kib(DTCM_SIZE) << 4) | (MODEL_ICACHE_WAYS << 8) |
         (log2_kib(MODEL_DCACHE_SIZE) << 12) | (DMA_CHANNELS << 16);
}

/* CORE-LOCAL REGISTERS */
static uint32_t region_state_word(void) {
  uint32_t v = 0;
  for (int r = 0; r < 5; r++) v |= ((uint32_t)m.region_state[r] & 3u) << (2 * r);
  return v;
}

static int creg_core_exists(uint32_t off) {
  if (off >= IRQC_BLOCK && off < IRQC_BLOCK + UNIT_BLOCK_SIZE) return irqc_reg_exists(off - IRQC_BLOCK);
  if (off >= MPU_BLOCK && off < MPU_BLOCK + UNIT_BLOCK_SIZE) return mpu_reg_exists(off - MPU_BLOCK);
  if (off == REG_REGION_STATE || off == REG_ITCM_WAYS) return 1;
  if (off == REG_ID || off == REG_CONFIG) return 1;
  if (off == REG_A2D_PENDING || off == REG_D2A_SET || off == REG_D2A_PENDING) return 1;
  if (off >= REG_A2D_MSG && off < REG_A2D_MSG + 64u) return 1;
  if (off >= REG_D2A_MSG && off < REG_D2A_MSG + 64u) return 1;
  return mem_creg_exists(off);
}

static uint32_t creg_core_read(uint32_t off) {
  if (off >= IRQC_BLOCK && off < IRQC_BLOCK + UNIT_BLOCK_SIZE) return irqc_reg_read(off - IRQC_BLOCK);
  if (off >= MPU_BLOCK && off < MPU_BLOCK + UNIT_BLOCK_SIZE) return mpu_reg_read(off - MPU_BLOCK);
  if (off == REG_REGION_STATE) return region_state_word();
  if (off == REG_ITCM_WAYS) return (uint32_t)m.itcm_ways;
  if (off == REG_ID) return id_word();
  if (off == REG_CONFIG) return config_word();
  if (off == REG_A2D_PENDING) return m.a2d_pending;
  if (off == REG_D2A_PENDING) return m.d2a_pending;
  if (off >= REG_A2D_MSG && off < REG_A2D_MSG + 64u) return m.a2d_msg[(off - REG_A2D_MSG) / 4];
  if (off >= REG_D2A_MSG && off < REG_D2A_MSG + 64u) return m.d2a_msg[(off - REG_D2A_MSG) / 4];
  return mem_creg_read(off);
}

static void creg_core_write(uint32_t off, uint32_t v) {
  if (off >= IRQC_BLOCK && off < IRQC_BLOCK + UNIT_BLOCK_SIZE) {
    irqc_reg_write(off - IRQC_BLOCK, v);
  } else if (off >= MPU_BLOCK && off < MPU_BLOCK + UNIT_BLOCK_SIZE) {
    mpu_reg_write(off - MPU_BLOCK, v);
  } else if (off == REG_A2D_PENDING) {
    irqc_unsettle();
    m.a2d_pending &= ~(v & 0xFFFFu);
  } else if (off == REG_D2A_SET) {
    m.d2a_pending |= v & 0xFFFFu;
  } else if (off >= REG_D2A_MSG && off < REG_D2A_MSG + 64u) {
    m.d2a_msg[(off - REG_D2A_MSG) / 4] = v;
  } else {
    mem_creg_write(off, v);
  }
}

static uint32_t *host_word(uint32_t off) {
  if (off >= REG_A2D_MSG && off < REG_A2D_MSG + 64u) return &m.a2d_msg[(off - REG_A2D_MSG) / 4];
  if (off >= REG_D2A_MSG && off < REG_D2A_MSG + 64u) return &m.d2a_msg[(off - REG_D2A_MSG) / 4];
  if (off == REG_D2A_IRQ_EN) return &m.d2a_irq_en;
  if (off < HOST_BLOCK_SIZE) return &m.host_reg[off / 4];
  return NULL;
}

static uint32_t host_read_word(uint32_t off) {
  if (off >= MPU_BLOCK && off < MPU_BLOCK + UNIT_BLOCK_SIZE) return mpu_reg_read(off - MPU_BLOCK);
  if (off == REG_REGION_STATE) return region_state_word();
  if (off == REG_ITCM_WAYS) return (uint32_t)m.itcm_ways;
  if (off == REG_ID) return id_word();
  if (off == REG_CONFIG) return config_word();
  if (off == REG_A2D_PENDING) return m.a2d_pending;
  if (off == REG_D2A_PENDING) return m.d2a_pending;
  if (off == REG_A2D_SET) return 0;
  uint32_t *p = host_word(off);
  return p ? *p : 0;
}

/* a host write of one byte lane, with the W1S and W1C rules applied to its bits */
static void host_write_byte(uint32_t off, uint8_t data) {
  uint32_t word = off & ~3u;
  unsigned shift = 8u * (off & 3u);
  uint32_t bits = (uint32_t)data << shift;
  if (off >= MPU_BLOCK && off < MPU_BLOCK + UNIT_BLOCK_SIZE) {
    mpu_host_write_byte(off - MPU_BLOCK, data);
  } else if (word == REG_A2D_SET) {
    m.a2d_pending |= bits & 0xFFFFu;
  } else if (word == REG_D2A_PENDING) {
    m.d2a_pending &= ~(bits & 0xFFFFu);
  } else if (word == REG_REGION_STATE || word == REG_ITCM_WAYS || word == REG_ID || word == REG_CONFIG ||
             word == REG_A2D_PENDING || word == REG_D2A_SET ||
             (word >= REG_D2A_MSG && word < REG_D2A_MSG + 64u)) {
    /* read-only or absent on the host side */
  } else {
    uint32_t *p = host_word(word);
    if (p) *p = (*p & ~(0xFFu << shift)) | bits;
  }
}

/* ACCESS CHECKS */
static uint32_t fetch_fault(uint32_t a) {
  if (bus_error_hit(0, a)) return MZM_CAUSE_FETCH_BUS;
  if (a < ITCM_FIXED_SIZE || in_itcm(a))
    return m.region_state[itcm_region(a)] == MZM_LIVE ? 0 : MZM_CAUSE_FETCH_REGION;
  if (in_dram(a)) return 0;
  return MZM_CAUSE_FETCH_UNMAPPED;
}

static uint32_t data_fault(uint32_t a, int size, int store) {
  if (a & (uint32_t)(size - 1))
    return store ? MZM_CAUSE_STORE_MISALIGNED : MZM_CAUSE_LOAD_MISALIGNED;
  if (in_dtcm(a) || in_dram(a)) return 0;
  if (in_creg(a)) {
    if (size != 4) return store ? MZM_CAUSE_STORE_UNMAPPED : MZM_CAUSE_LOAD_UNMAPPED;
    if (m.cr[MZM_CR_STATUS] & STATUS_USER) return MZM_CAUSE_PRIVILEGE;
    if (!creg_core_exists(a - CREG_BASE))
      return store ? MZM_CAUSE_STORE_UNMAPPED : MZM_CAUSE_LOAD_UNMAPPED;
    return 0;
  }
  return store ? MZM_CAUSE_STORE_UNMAPPED : MZM_CAUSE_LOAD_UNMAPPED;
}

/* The MPU comes after every other check, except that an unmapped fetch stays unmapped. */
static uint32_t fetch_check(uint32_t a) {
  uint32_t code = fetch_fault(a);
  if (code == MZM_CAUSE_FETCH_UNMAPPED) return code;
  if (!mpu_allows(a, MPU_EXEC)) return MZM_CAUSE_FETCH_MPU;
  return code;
}

static uint32_t data_check(uint32_t a, int size, int store) {
  uint32_t code = data_fault(a, size, store);
  if (code) return code;
  if (!mpu_allows(a, store ? MPU_WRITE : MPU_READ)) return store ? MZM_CAUSE_STORE_MPU : MZM_CAUSE_LOAD_MPU;
  return 0;
}

static uint64_t data_read(uint32_t a, int size) {
  /* a core-local load waits until the store buffer has drained */
  if (in_creg(a)) {
    mzm_irq_settle();
    return creg_core_read(a - CREG_BASE);
  }
  return mem_get_n(a, size);
}

static void data_write(uint32_t a, int size, uint64_t v) {
  if (in_creg(a)) {
    creg_core_write(a - CREG_BASE, (uint32_t)v);
    return;
  }
  mem_put_n(a, size, v);
}

/* CONTROL REGISTERS */
static int cr_exists(unsigned cr) { return cr <= MZM_CR_ILEVEL || (cr >= 32 && cr < 64); }

static uint32_t cr_write_mask(unsigned cr) {
  switch (cr) {
    case MZM_CR_STATUS:
    case MZM_CR_TSTATUS: return STATUS_IE | STATUS_USER;
    case MZM_CR_EPC:
    case MZM_CR_LS0:
    case MZM_CR_LE0:
    case MZM_CR_LS1:
    case MZM_CR_LE1: return ~3u;
    case MZM_CR_CAUSE: return 0x1F7Fu;
    case MZM_CR_VBASE: return ~0x7FFu;
    case MZM_CR_AGBREV: return 0xFFu;
    default: return 0xFFFFFFFFu;
  }
}

static int cr_loop(unsigned cr) {
  if (cr >= MZM_CR_LS0 && cr <= MZM_CR_LC0) return 0;
  if (cr >= MZM_CR_LS1 && cr <= MZM_CR_LC1) return 1;
  return -1;
}

/* DECODE AND LEGALITY */
static uint32_t f_rd(uint32_t w) { return (w >> 20) & 31u; }
static uint32_t f_ra(uint32_t w) { return (w >> 15) & 31u; }
static uint32_t f_rb(uint32_t w) { return (w >> 10) & 31u; }
static uint32_t f_fn(uint32_t w) { return w & 0x3FFu; }
static uint32_t f_fz(uint32_t w) { return (w >> 12) & 7u; }

static unsigned slots_of(uint32_t major) {
  if (major <= OP_MOVI || major == OP_LIH) return SLOTS_ANY;
  if (major <= OP_XSH) return SLOTS_XU;
  if (major <= OP_AGM) return SLOTS_MEM;
  if (major <= OP_LOOP) return SLOTS_CTL;
  return 0;
}

static int alu_fn_valid(uint32_t fn) { return fn <= 22 || (fn >= 32 && fn <= 36) || fn == 99; }

static int agm_size(uint32_t mop) {
  static const int size[12] = {1, 1, 2, 2, 4, 8, 0, 0, 1, 2, 4, 8};
  return mop < 12 ? size[mop] : 0;
}

static uint32_t pair_bits(uint32_t reg) { return 3u << reg; }

/* returns 1 when the operation alone makes the bundle illegal */
static int check_op(uint32_t w, int slot, writes_t *wr) {
  uint32_t major = (w >> 25) & 31u;
  uint32_t rd = f_rd(w), ra = f_ra(w), rb = f_rb(w), fn = f_fn(w);
  wr->data_mask = 0;
  wr->imm = -1;
  wr->ag = -1;
  wr->mtc_cr = -1;
  wr->loop = -1;

  if (!(slots_of(major) & (1u << slot))) return 1;

  switch (major) {
    case OP_NOP: return (w & 0x1FFFFFFu) != 0;

    case OP_ALU:
      if (!alu_fn_valid(fn)) return 1;
      if (fn == 22 && rb != 0) return 1;
      wr->data_mask = 1u << rd;
      return 0;

    case OP_ADDI: case OP_ANDI: case OP_ORI: case OP_XORI: case OP_SLTI: case OP_SLTIU:
      if (f_fz(w) == 2 || f_fz(w) == 3) return 1;
      wr->data_mask = 1u << rd;
      return 0;

    case OP_MOVI:
      if (f_fz(w) == 2 || f_fz(w) == 3 || ra != 0) return 1;
      wr->data_mask = 1u << rd;
      return 0;

    case OP_MUL:
      if (fn > 5) return 1;
      if (fn >= 4) {
        if (rd & 1u) return 1;
        wr->data_mask = pair_bits(rd);
      } else {
        wr->data_mask = 1u << rd;
      }
      return 0;

    case OP_DMAC:
      if ((fn >> 6) > 1 || (ra & 1u)) return 1;
      wr->data_mask = 1u << rd;
      return 0;

    case OP_DMUL:
      wr->data_mask = 1u << rd;
      return 0;

    case OP_XSH: {
      uint32_t op = fn >> 7;
      switch (op) {
        case 0: case 1:
          if ((fn & 0x7Fu) || (ra & 1u)) return 1;
          break;
        case 2: case 3:
          if (rb || (fn & 0x60u) || (ra & 1u)) return 1;
          break;
        case 4:
          if (rb || (fn & 0x7Fu)) return 1;
          break;
        default:
          if ((fn & 0x60u) || rb + (fn & 31u) + 1u > 32u) return 1;
          break;
      }
      wr->data_mask = 1u << rd;
      return 0;
    }

    case OP_LB: case OP_LBU: case OP_LH: case OP_LHU: case OP_LW: case OP_LD:
      if (f_fz(w) == 2 || f_fz(w) == 3) return 1;
      if (major == OP_LD) {
        if (rd & 1u) return 1;
        wr->data_mask = pair_bits(rd);
      } else {
        wr->data_mask = 1u << rd;
      }
      return 0;

    case OP_SB: case OP_SH: case OP_SW: case OP_SD:
      if (f_fz(w) == 2 || f_fz(w) == 3) return 1;
      if (major == OP_SD && (rd & 1u)) return 1;
      return 0;

    case OP_AGM: {
      uint32_t mop = (w >> 13) & 15u;
      if ((w & 0x1FFFu) || !agm_size(mop)) return 1;
      if ((mop == 5 || mop == 11) && (rd & 1u)) return 1;
      if (mop < 8) wr->data_mask = (mop == 5) ? pair_bits(rd) : (1u << rd);
      wr->ag = (int)((w >> 17) & 7u);
      return 0;
    }

    case OP_LIH:
      if (w & 0x01C00000u) return 1;
      wr->imm = (int)((w >> 20) & 3u);
      return 0;

    case OP_BR: return ((w >> 22) & 7u) > 5;

    case OP_J: return 0;

    case OP_CALL:
      wr->data_mask = 1u << 31;
      return 0;

    case OP_SYS: {
      uint32_t sfn = (w >> 11) & 15u, cr = (w >> 5) & 63u;
      uint32_t allowed;
      switch (sfn) {
        case SYS_JR: case SYS_CALLR: allowed = 0x000F8000u; break;
        case SYS_RET: case SYS_RETI: case SYS_RTE: case SYS_ISYNC: case SYS_WFI: case SYS_BKPT: allowed = 0; break;
        case SYS_TRAP: allowed = 0x1Fu; break;
        case SYS_MTC: allowed = 0x000F87E0u; break;
        case SYS_MFC: allowed = 0x01F007E0u; break;
        case SYS_MTI: allowed = 0x000F8003u; break;
        case SYS_MFI: allowed = 0x01F00003u; break;
        default: return 1;
      }
      if (w & 0x01FF87FFu & ~allowed) return 1;
      if (sfn == SYS_CALLR) wr->data_mask = 1u << 31;
      if (sfn == SYS_MFC || sfn == SYS_MFI) wr->data_mask = 1u << rd;
      if (sfn == SYS_MTI) wr->imm = (int)(w & 3u);
      if (sfn == SYS_MTC || sfn == SYS_MFC) {
        if (!cr_exists(cr)) return 1;
      }
      if (sfn == SYS_MTC) {
        if (cr == MZM_CR_ILEVEL) return 1;
        wr->mtc_cr = (int)cr;
        wr->loop = cr_loop(cr);
      }
      return 0;
    }

    case OP_LOOP:
      if (!((w >> 23) & 1u) && ((w >> 13) & 31u)) return 1;
      if ((w & 0x1FFFu) == 0) return 1;
      wr->loop = (int)((w >> 24) & 1u);
      return 0;

    default: return 1;
  }
}

static int bundle_illegal(const uint32_t *slot_word, const int *slot_used) {
  writes_t wr[3];
  for (int s = 0; s < 3; s++) {
    if (!slot_used[s]) {
      memset(&wr[s], 0, sizeof wr[s]);
      wr[s].imm = wr[s].ag = wr[s].mtc_cr = wr[s].loop = -1;
      continue;
    }
    if (check_op(slot_word[s], s, &wr[s])) return 1;
  }
  for (int a = 0; a < 3; a++) {
    for (int b = a + 1; b < 3; b++) {
      if (wr[a].data_mask & wr[b].data_mask) return 1;
      if (wr[a].imm >= 0 && wr[a].imm == wr[b].imm) return 1;
      if (wr[a].ag >= 0 && wr[a].ag == wr[b].ag) return 1;
      if (wr[a].mtc_cr >= 0 && wr[a].mtc_cr == wr[b].mtc_cr) return 1;
      if (wr[a].loop >= 0 && wr[a].loop == wr[b].loop) return 1;
    }
  }
  for (int a = 0; a < 3; a++) {
    int cr = wr[a].mtc_cr;
    if (cr < 32) continue;
    for (int b = 0; b < 3; b++)
      if (b != a && wr[b].ag == (cr - 32) / 4) return 1;
  }
  return 0;
}

/* EXECUTION */
static uint32_t imm_k(uint32_t w) {
  uint32_t imm12 = w & 0xFFFu, fz = f_fz(w);
  if (fz == 0) return sext(imm12, 12);
  if (fz == 1) return imm12;
  return (m.imm[fz - 4] & 0xFFFFF000u) | imm12;
}

static uint32_t shb(uint32_t a, int s) {
  if (s >= 0) return sat32(sx32(a) * ((int64_t)1 << s));
  unsigned n = (unsigned)(-s);
  return (uint32_t)asr64(sx32(a) + ((int64_t)1 << (n - 1)), n);
}

static uint32_t alu(uint32_t fn, uint32_t a, uint32_t b, uint32_t rb_field) {
  unsigned sh = b & 31u;
  switch (fn) {
    case 0: return a + b;
    case 1: return a - b;
    case 2: return a & b;
    case 3: return a | b;
    case 4: return a ^ b;
    case 5: return a & ~b;
    case 6: return a << sh;
    case 7: return a >> sh;
    case 8: return (uint32_t)asr64(sx32(a), sh);
    case 9: return (int32_t)a < (int32_t)b ? a : b;
    case 10: return (int32_t)a > (int32_t)b ? a : b;
    case 11: return a < b ? a : b;
    case 12: return a > b ? a : b;
    case 13: return sat32(sx32(a) + sx32(b));
    case 14: return sat32(sx32(a) - sx32(b));
    case 15: return a == b;
    case 16: return a != b;
    case 17: return (int32_t)a < (int32_t)b;
    case 18: return a < b;
    case 19: return (int32_t)a >= (int32_t)b;
    case 20: return a >= b;
    case 21: return shb(a, (int)(int32_t)sext(b & 63u, 6));
    case 22: return sat32(sx32(a) < 0 ? -sx32(a) : sx32(a));
    case 32: return a << rb_field;
    case 33: return a >> rb_field;
    case 34: return (uint32_t)asr64(sx32(a), rb_field);
    case 35: return shb(a, (int)rb_field);
    case 99: return shb(a, (int)rb_field - 32);
    case 36: {
      int64_t hi = ((int64_t)1 << rb_field) - 1, lo = -((int64_t)1 << rb_field);
      int64_t x = sx32(a);
      return (uint32_t)(x > hi ? hi : x < lo ? lo : x);
    }
    default: return 0;
  }
}

static uint64_t mul(uint32_t fn, uint32_t a, uint32_t b) {
  int64_t sp = sx32(a) * sx32(b);
  uint64_t up = (uint64_t)a * (uint64_t)b;
  switch (fn) {
    case 0: return (uint32_t)up;
    case 1: return (uint32_t)((uint64_t)sp >> 32);
    case 2: return (uint32_t)(up >> 32);
    case 3: return sat32(asr64(sp + ((int64_t)1 << 30), 31));
    case 4: return (uint64_t)sp;
    default: return up;
  }
}

static int64_t dual_sum(uint32_t x0, uint32_t x1, uint32_t coeff) {
  return sx32(x0) * sx16(coeff & 0xFFFFu) + sx32(x1) * sx16(coeff >> 16);
}

static uint32_t xsh(uint32_t w, uint32_t rd_val) {
  uint32_t fn = f_fn(w), ra = f_ra(w), rb = f_rb(w);
  uint32_t a = m.r[ra];
  uint64_t pair = ((uint64_t)m.r[(ra + 1u) & 31u] << 32) | a;
  unsigned pos = rb, len = (fn & 31u) + 1u;
  switch (fn >> 7) {
    case 0: return (uint32_t)(pair >> (m.r[rb] & 31u));
    case 1: return (uint32_t)((pair << (m.r[rb] & 31u)) >> 32);
    case 2: return (uint32_t)(pair >> (fn & 31u));
    case 3: return (uint32_t)((pair << (fn & 31u)) >> 32);
    case 4: {
      uint32_t count = 0, sign = a >> 31;
      for (int i = 30; i >= 0 && ((a >> i) & 1u) == sign; i--) count++;
      return count;
    }
    case 5: return sext((a >> pos) & field_mask(len), len);
    case 6: return (a >> pos) & field_mask(len);
    default: {
      uint32_t mask = field_mask(len) << pos;
      return (rd_val & ~mask) | ((a << pos) & mask);
    }
  }
}

static uint32_t ag_next(int g, int size) {
  uint32_t base = 32u + 4u * (uint32_t)g;
  uint32_t len = m.cr[base + 1], s = m.cr[base + 2], index = m.cr[base + 3];
  if ((m.cr[MZM_CR_AGBREV] >> g) & 1u) {
    uint32_t mask = ~((uint32_t)size - 1u);
    return rev32(rev32(index & mask) + rev32(s & mask)) & mask;
  }
  uint32_t t = index + s;
  if (len == 0) return t;
  if ((int32_t)s >= 0 && t >= len) return t - len;
  if ((int32_t)s < 0 && (int32_t)t < 0) return t + len;
  return t;
}

static void set_trap(result_t *res, uint32_t code, uint32_t faddr) {
  res->trap = 1;
  res->trap_code = code;
  res->trap_faddr = faddr;
}

static uint32_t sync_word_value(int w) { return (uint32_t)mem_get_n(sync_words[w], 4); }

static void sync_restart(void) {
  for (int w = 0; w < sync_count; w++) {
    sync_seen[w][0] = sync_word_value(w);
    sync_seen_count[w] = 1;
    sync_overflow[w] = 0;
  }
}

/* One value for each combination of the values its words held. A pair load covers two words. */
static void sync_load(uint32_t rd, uint32_t addr, int size, int sign) {
  int first = sync_word_index(addr);
  int second = size == 8 ? sync_word_index(addr + 4u) : -1;
  int first_count = first >= 0 ? sync_seen_count[first] : 1;
  int second_count = second >= 0 ? sync_seen_count[second] : 1;
  int count = 0;
  if ((first >= 0 && sync_overflow[first]) || (second >= 0 && sync_overflow[second]) ||
      first_count * second_count > SYNC_VALUES) {
    load_choice_count[rd] = -1;
    return;
  }
  for (int i = 0; i < first_count; i++) {
    for (int j = 0; j < second_count; j++) {
      uint64_t v = 0;
      for (int b = size - 1; b >= 0; b--) {
        uint32_t a = addr + (uint32_t)b;
        int w = sync_word_index(a);
        uint8_t byte = w < 0 ? mem_get(a) : (uint8_t)(sync_seen[w][w == first ? i : j] >> (8u * (a & 3u)));
        v = (v << 8) | byte;
      }
      if (size < 8 && sign) v = sext((uint32_t)v, 8u * (unsigned)size);
      int known = 0;
      for (int k = 0; k < count; k++) known |= load_choice[rd][k] == v;
      if (!known) load_choice[rd][count++] = v;
    }
  }
  load_choice_count[rd] = count;
  load_choice_size[rd] = size;
  load_choice_open[rd] = 0;
}

static int open_hit(uint32_t addr, int size) {
  if (!open_count) return 0;
  for (int b = 0; b < size; b++)
    if (open_find(addr + (uint32_t)b) >= 0) return 1;
  return 0;
}

/* Each open byte of the load gives its model value or its DRAM value, so a load of k
   open bytes has 2^k legal values. */
static void open_load(uint32_t rd, uint32_t addr, int size, int sign) {
  int slot[8], open = 0;
  for (int b = 0; b < size; b++) {
    int i = open_find(addr + (uint32_t)b);
    if (i >= 0) slot[open++] = b;
  }
  for (int pick = 0; pick < 1 << open; pick++) {
    uint64_t v = 0;
    for (int b = size - 1; b >= 0; b--) {
      uint32_t a = addr + (uint32_t)b;
      uint8_t byte = mem_get(a);
      for (int k = 0; k < open; k++)
        if (slot[k] == b && (pick >> k & 1)) byte = open_byte[open_find(a)].alt;
      v = (v << 8) | byte;
    }
    if (size < 8 && sign) v = sext((uint32_t)v, 8u * (unsigned)size);
    load_choice[rd][pick] = v;
  }
  load_choice_count[rd] = 1 << open;
  load_choice_addr[rd] = addr;
  load_choice_size[rd] = size;
  load_choice_open[rd] = 1;
}

/* STATUS REGISTERS */
/* A walk, a fill or a channel changes these registers at a time the model does not
   know. A start opens a window in which BUSY may read either way, and the first load
   that reads BUSY 0 closes it. Fields the end of the operation fixes are exact after that. */
#define WALK_SETS 128u
#define WALKS 4
#define ERROR_STATES 32
#define DESC_SEEN 16
#define DMA_STATUS 0x04u
#define DMA_DESC 0x08u
#define DMA_BYTES 0x0Cu
#define DMA_END_BITS 0x70Eu /* DONE, ERROR, ABORTED and ERR */
#define BEFORE_WORDS 8
enum { DMA_SHORT_NONE, DMA_SHORT_EITHER, DMA_SHORT_TAKEN };

static int icinv_open;

static struct {
  int open;
  uint32_t low;                 /* sets the last load saw visited while BUSY was set */
  uint32_t sets[WALKS];         /* set counts of the walks that may be the one running */
  int walks;
  uint32_t last;
} walk;

/* DC_ERR and DC_ERR_ADDR as they may stand, oldest first. A failed fill adds a state
   because its MSHR may or may not have held store bytes, and a load drops the states
   older than the first one it matches. */
static struct {
  uint32_t flags[ERROR_STATES];
  uint32_t addr[ERROR_STATES];
  int count;
  int overflow;
} dcerr;

static struct {
  int phase;                    /* MZM_DMA_IDLE, MZM_DMA_RUN or MZM_DMA_ENDING */
  uint32_t ends;                /* MZM_DMA_END_* the run may end with */
  uint32_t frame, bytes, bytes_limit, count, desc;
  int open;
  int end_fixed;                /* a load read the end, which is end_value from then on */
  uint32_t end_value;
  uint32_t cleared;             /* end bits written 1 after the end was read */
  uint32_t either;              /* end bits written 1 while the window was open */
  uint32_t extra_ends;          /* ABORT met a run the design may not have ended */
  uint32_t count_low;
  uint32_t desc_seen[DESC_SEEN];
  int desc_count;
  int before_start;             /* OVL_LOAD may not have started the channel yet */
  uint32_t before_words[BEFORE_WORDS]; /* STATUS ends the channel showed before that */
  int before_count;
  uint32_t before_runs;         /* COUNT before that */
  uint32_t before_bytes;
  int short_end;                /* DMA_SHORT_*, an abort that may have beaten the last completion */
  uint32_t short_bytes, short_desc; /* BYTES and DESC of the end one descriptor short */
  int short_irq;                /* that descriptor has IRQ, so FRAME may read either way */
} dma[DMA_CHANNELS];

static void status_reset_caches(void) {
  icinv_open = 0;
  memset(&walk, 0, sizeof walk);
  memset(&dcerr, 0, sizeof dcerr);
  dcerr.count = 1;
}

static void status_reset_dma(void) {
  memset(dma, 0, sizeof dma);
  for (uint32_t n = 0; n < DMA_CHANNELS; n++) dma[n].desc_count = 1;
}

static uint32_t walk_sets(void) {
  if (mr.dc_end < mr.dc_start) return 0;
  uint32_t lines = ((mr.dc_end - mr.dc_start) >> 6) + 1u;
  return lines < WALK_SETS ? lines : WALK_SETS;
}

/* A DC_CMD write in an open window may have been dropped or may start a walk. */
static void walk_start(void) {
  if (!walk.open) walk.walks = 0;
  if (walk.walks < WALKS) walk.sets[walk.walks++] = walk_sets();
  else walk.sets[WALKS - 1] = walk_sets() > walk.sets[WALKS - 1] ? walk_sets() : walk.sets[WALKS - 1];
  walk.open = 1;
  walk.low = 0;
}

static void desc_note(int n, uint32_t desc) {
  if (dma[n].desc_seen[dma[n].desc_count - 1] == desc) return;
  if (!dma[n].open) {
    dma[n].desc_seen[0] = desc;
    dma[n].desc_count = 1;
  } else if (dma[n].desc_count < DESC_SEEN) {
    dma[n].desc_seen[dma[n].desc_count++] = desc;
  } else {
    memmove(dma[n].desc_seen + 1, dma[n].desc_seen + 2, (DESC_SEEN - 2) * sizeof(uint32_t));
    dma[n].desc_seen[DESC_SEEN - 1] = desc;
  }
}

static void dma_new_run(int n) {
  dma[n].open = 1;
  dma[n].end_fixed = 0;
  dma[n].cleared = 0;
  dma[n].either = 0;
  dma[n].extra_ends = 0;
  dma[n].count_low = 0;
  dma[n].desc_seen[0] = dma[n].desc_seen[dma[n].desc_count - 1];
  dma[n].desc_count = 1;
  dma[n].before_start = 0;
  dma[n].short_end = DMA_SHORT_NONE;
}

/* A load read the end one descriptor short, which holds until the next START. */
static void dma_take_short(int n) {
  dma[n].short_end = DMA_SHORT_TAKEN;
  dma[n].count--;
  dma[n].bytes = dma[n].short_bytes;
  dma[n].desc = dma[n].short_desc;
  desc_note(n, dma[n].desc);
}

static void status_write(uint32_t off, uint32_t v) {
  if (off == IC_INV_CTRL && (v & 1u)) icinv_open = 1;
  if (off == DC_CMD && (v & 3u)) walk_start();
  if (off == DC_ERR)
    for (int i = 0; i < dcerr.count; i++) dcerr.flags[i] &= ~(v & 3u);
  int d = dma_offset(off);
  if (d < 0) return;
  int n = (int)((off - DMA_FIRST) / DMA_CHANNEL_BYTES);
  if (d == (int)DMA_CTRL && (v & 2u)) {
    if (dma[n].open && dma[n].phase != MZM_DMA_RUN) dma[n].extra_ends |= MZM_DMA_END_ABORTED;
  } else if (d == (int)DMA_CTRL && (v & 1u)) {
    dma_new_run(n);
  } else if (d == (int)DMA_STATUS) {
    uint32_t bits = v & 0xEu;
    if (bits & 4u) bits |= 0x700u;
    if (!dma[n].open) dma[n].cleared |= bits;
    else if (dma[n].phase != MZM_DMA_RUN) dma[n].either |= bits;
  }
}

/* A set larger than the table is undecided, which fails its check. */
static void choice_add(uint32_t rd, uint64_t v) {
  if (load_choice_count[rd] < 0) return;
  for (int k = 0; k < load_choice_count[rd]; k++)
    if (load_choice[rd][k] == v) return;
  if (load_choice_count[rd] == LOAD_CHOICES) load_choice_count[rd] = -1;
  else load_choice[rd][load_choice_count[rd]++] = v;
}

static uint32_t dma_end_word(uint32_t end) {
  uint32_t w = 0;
  if (end & MZM_DMA_END_DONE) w |= 0x2u;
  if (end & MZM_DMA_END_ABORTED) w |= 0x8u;
  for (uint32_t code = 1; code <= 4; code++)
    if (end & (MZM_DMA_END_ERROR << (code - 1))) w |= 0x4u | code << 8;
  return w;
}

/* Every end the run may have, with each bit a W1C met in the window set or clear */
static int dma_end_words(int n, uint32_t *out) {
  uint32_t words[6];
  int count = 0, total = 0;
  if (dma[n].end_fixed) {
    words[count++] = dma[n].end_value;
  } else {
    uint32_t ends = dma[n].ends | dma[n].extra_ends;
    for (uint32_t bit = 1; bit < 1u << 6; bit <<= 1)
      if (ends & bit) words[count++] = dma_end_word(bit);
    if (!count) words[count++] = 0;
  }
  for (int i = 0; i < count; i++) {
    uint32_t word = words[i] & ~dma[n].cleared;
    uint32_t free_bits = word & dma[n].either & 0xEu;
    for (uint32_t sub = free_bits;; sub = (sub - 1) & free_bits) {
      uint32_t w = word & ~sub;
      if (!(w & 4u)) w &= ~0x700u;
      out[total++] = w;
      if (!sub) break;
    }
  }
  return total;
}

static void dma_status_ends(uint32_t rd, int n, uint32_t frame_bits) {
  uint32_t words[48];
  int count = dma_end_words(n, words);
  for (int i = 0; i < count; i++)
    for (uint32_t f = 0; f < 2; f++)
      if (frame_bits >> f & 1) choice_add(rd, words[i] | f << 4);
}

/* What a channel shows before OVL_LOAD has started it again */
static void dma_note_before(int n) {
  uint32_t words[48];
  int count = dma_end_words(n, words);
  dma[n].before_count = count < BEFORE_WORDS ? count : BEFORE_WORDS;
  memcpy(dma[n].before_words, words, (size_t)dma[n].before_count * sizeof(uint32_t));
  dma[n].before_start = 1;
  dma[n].before_runs = dma[n].count;
  dma[n].before_bytes = dma[n].bytes;
}

/* Sets the legal values of a status load into rd, or its loose bits for BYTES in a window. */
static uint32_t status_load(uint32_t rd, uint32_t off) {
  load_choice_count[rd] = 0;
  load_choice_size[rd] = 4;
  load_choice_open[rd] = 0;
  load_choice_status[rd] = off;
  if (off == IC_INV_CTRL) {
    choice_add(rd, 0);
    if (icinv_open) choice_add(rd, 1);
  } else if (off == DC_STATUS) {
    if (!walk.open) {
      choice_add(rd, walk.last << 8);
    } else {
      uint32_t most = 0;
      for (int i = 0; i < walk.walks; i++) {
        choice_add(rd, walk.sets[i] << 8);
        if (walk.sets[i] > most) most = walk.sets[i];
      }
      for (uint32_t c = walk.low; c <= most; c++) choice_add(rd, c << 8 | 1u);
    }
  } else if (off == DC_ERR || off == DC_ERR_ADDR) {
    for (int i = dcerr.count - 1; i >= 0; i--) choice_add(rd, off == DC_ERR ? dcerr.flags[i] : dcerr.addr[i]);
    if (dcerr.overflow) load_choice_count[rd] = -1;
  } else {
    int n = (int)((off - DMA_FIRST) / DMA_CHANNEL_BYTES);
    uint32_t d = (uint32_t)dma_offset(off);
    if (d == DMA_STATUS) {
      if (dma[n].open) {
        if (dma[n].phase != MZM_DMA_RUN) dma_status_ends(rd, n, 3u);
        choice_add(rd, 1u);
        choice_add(rd, 1u | 1u << 4);
        for (int i = 0; dma[n].before_start && i < dma[n].before_count; i++) {
          choice_add(rd, dma[n].before_words[i]);
          choice_add(rd, dma[n].before_words[i] | 1u << 4);
        }
      } else {
        dma_status_ends(rd, n, dma[n].short_end && dma[n].short_irq ? 3u : 1u << dma[n].frame);
      }
    } else if (d == DMA_DESC) {
      for (int i = dma[n].desc_count - 1; i >= 0; i--) choice_add(rd, dma[n].desc_seen[i]);
      if (dma[n].short_end == DMA_SHORT_EITHER) choice_add(rd, dma[n].short_desc);
    } else if (d == DMA_BYTES) {
      if (dma[n].open) {
        uint32_t limit = dma[n].bytes_limit;
        if (dma[n].before_start && dma[n].before_bytes > limit) limit = dma[n].before_bytes;
        uint32_t width = 0;
        while (width < 32 && limit >> width) width++;
        loose_bits = (uint32_t)(((uint64_t)1 << width) - 1) & ~0xFu;
        load_choice_status[rd] = 0;
        return dma[n].bytes;
      }
      choice_add(rd, dma[n].bytes);
      if (dma[n].short_end == DMA_SHORT_EITHER) choice_add(rd, dma[n].short_bytes);
    } else {
      choice_add(rd, dma[n].count);
      if (dma[n].short_end == DMA_SHORT_EITHER) choice_add(rd, dma[n].count - 1u);
      if (dma[n].open && dma[n].before_start) choice_add(rd, dma[n].before_runs);
      if (dma[n].open)
        for (uint32_t c = dma[n].count_low; c < dma[n].count && load_choice_count[rd] >= 0; c++) choice_add(rd, c);
    }
  }
  return load_choice_count[rd] > 0 ? (uint32_t)load_choice[rd][0] : 0;
}

/* A load that passed its check settles what it read. */
static void status_take(uint32_t off, uint32_t v) {
  if (off == IC_INV_CTRL && !(v & 1u)) icinv_open = 0;
  if (off == DC_STATUS && !(v & 1u)) {
    walk.open = 0;
    walk.last = v >> 8 & 0xFFu;
  } else if (off == DC_STATUS) {
    walk.low = v >> 8 & 0xFFu;
  }
  if (off == DC_ERR || off == DC_ERR_ADDR) {
    int first = 0;
    while (first < dcerr.count && (off == DC_ERR ? dcerr.flags[first] : dcerr.addr[first]) != v) first++;
    if (first == dcerr.count) return;
    memmove(dcerr.flags, dcerr.flags + first, (size_t)(dcerr.count - first) * sizeof(uint32_t));
    memmove(dcerr.addr, dcerr.addr + first, (size_t)(dcerr.count - first) * sizeof(uint32_t));
    dcerr.count -= first;
  }
  int d = dma_offset(off);
  if (d < 0) return;
  int n = (int)((off - DMA_FIRST) / DMA_CHANNEL_BYTES);
  if (dma[n].short_end == DMA_SHORT_EITHER) {
    uint32_t normal = d == (int)DMA_COUNT ? dma[n].count : d == (int)DMA_BYTES ? dma[n].bytes : dma[n].desc;
    uint32_t short_value = d == (int)DMA_COUNT ? dma[n].count - 1u : d == (int)DMA_BYTES ? dma[n].short_bytes
                                                                                          : dma[n].short_desc;
    int settles = !dma[n].open && (d == (int)DMA_COUNT || d == (int)DMA_BYTES || d == (int)DMA_DESC);
    if (settles && normal != short_value) {
      if (v == short_value) dma_take_short(n);
      else if (v == normal) dma[n].short_end = DMA_SHORT_NONE;
    }
  }
  if (d == (int)DMA_STATUS && (v & 1u)) dma[n].before_start = 0;
  if (d == (int)DMA_STATUS && !(v & 1u) && dma[n].before_start) {
    for (int i = 0; i < dma[n].before_count; i++)
      if (dma[n].before_words[i] == (v & DMA_END_BITS)) return;
  }
  if (d == (int)DMA_STATUS && !(v & 1u)) {
    dma[n].open = 0;
    dma[n].before_start = 0;
    dma[n].end_fixed = 1;
    dma[n].end_value = v & DMA_END_BITS;
    dma[n].cleared = 0;
    dma[n].either = 0;
    dma[n].desc_seen[0] = dma[n].desc;
    dma[n].desc_count = 1;
  } else if (d == (int)DMA_DESC) {
    int first = 0;
    while (first < dma[n].desc_count && dma[n].desc_seen[first] != v) first++;
    if (first == dma[n].desc_count) return;
    memmove(dma[n].desc_seen, dma[n].desc_seen + first, (size_t)(dma[n].desc_count - first) * sizeof(uint32_t));
    dma[n].desc_count -= first;
  } else if (d == (int)DMA_COUNT) {
    dma[n].count_low = v;
  }
}

static void mem_op(result_t *res, uint32_t rd, int load, int size, int sign, uint32_t addr) {
  uint32_t code = data_check(addr, size, !load);
  if (code) {
    set_trap(res, code, addr);
    return;
  }
  if (load && in_dram(addr) && bus_error_hit(1, addr)) {
    set_trap(res, MZM_CAUSE_LOAD_BUS, addr);
    return;
  }
  dbg_note_access(addr, !load);
  if (load) {
    status_read = 0;
    loose_bits = 0;
    uint64_t v = data_read(addr, size);
    if (status_read) {
      v = status_load(rd, status_read);
      if (loose_bits) loose_regs[rd] = loose_bits;
    } else if (sync_word_hit(addr, size)) sync_load(rd, addr, size, sign);
    else if (open_hit(addr, size)) open_load(rd, addr, size, sign);
    else if (loose_bits && size == 4) loose_regs[rd] = loose_bits;
    res->rd_we = 1;
    res->rd = (int)rd;
    if (size == 8) {
      res->rd_pair = 1;
      res->rd_val = v;
    } else {
      res->rd_val = sign ? sext((uint32_t)v, 8u * (unsigned)size) : (uint32_t)v;
    }
  } else {
    res->st_valid = 1;
    res->st_addr = addr;
    res->st_size = size;
    if (size == 8)
      res->st_data = ((uint64_t)m.r[rd + 1u] << 32) | m.r[rd];
    else
      res->st_data = m.r[rd] & field_mask(8u * (unsigned)size);
  }
}

static void exec_op(uint32_t w, uint32_t pc, uint32_t fall, result_t *res) {
  uint32_t major = (w >> 25) & 31u;
  uint32_t rd = f_rd(w), ra = f_ra(w), rb = f_rb(w), fn = f_fn(w);
  uint32_t a = m.r[ra], b = m.r[rb];
  int user = (m.cr[MZM_CR_STATUS] & STATUS_USER) != 0;

  switch (major) {
    case OP_NOP: return;

    case OP_ALU:
      res->rd_we = 1;
      res->rd = (int)rd;
      res->rd_val = alu(fn, a, b, rb);
      return;

    case OP_ADDI: case OP_ANDI: case OP_ORI: case OP_XORI: case OP_SLTI: case OP_SLTIU: case OP_MOVI: {
      uint32_t k = imm_k(w), v;
      switch (major) {
        case OP_ADDI: v = a + k; break;
        case OP_ANDI: v = a & k; break;
        case OP_ORI: v = a | k; break;
        case OP_XORI: v = a ^ k; break;
        case OP_SLTI: v = (int32_t)a < (int32_t)k; break;
        case OP_SLTIU: v = a < k; break;
        default: v = k; break;
      }
      res->rd_we = 1;
      res->rd = (int)rd;
      res->rd_val = v;
      return;
    }

    case OP_MUL:
      res->rd_we = 1;
      res->rd = (int)rd;
      res->rd_pair = fn >= 4;
      res->rd_val = mul(fn, a, b);
      return;

    case OP_DMAC: {
      int64_t acc = asr64(dual_sum(m.r[ra], m.r[ra + 1u], b), fn & 63u);
      uint32_t old = m.r[rd];
      res->rd_we = 1;
      res->rd = (int)rd;
      res->rd_val = (fn >> 6) ? sat32(sx32(old) + acc) : (uint32_t)((uint64_t)old + (uint64_t)acc);
      return;
    }

    case OP_DMUL: {
      uint32_t rc = (w >> 5) & 31u;
      res->rd_we = 1;
      res->rd = (int)rd;
      res->rd_val = sat32(asr64(dual_sum(a, b, m.r[rc]), w & 31u));
      return;
    }

    case OP_XSH:
      res->rd_we = 1;
      res->rd = (int)rd;
      res->rd_val = xsh(w, m.r[rd]);
      return;

    case OP_LB: case OP_LBU: case OP_LH: case OP_LHU: case OP_LW: case OP_LD: {
      static const int size[6] = {1, 1, 2, 2, 4, 8};
      static const int sign[6] = {1, 0, 1, 0, 0, 0};
      unsigned i = major - OP_LB;
      mem_op(res, rd, 1, size[i], sign[i], a + imm_k(w));
      return;
    }

    case OP_SB: case OP_SH: case OP_SW: case OP_SD: {
      int size = 1 << (major - OP_SB);
      mem_op(res, rd, 0, size, 0, a + imm_k(w));
      return;
    }

    case OP_AGM: {
      uint32_t mop = (w >> 13) & 15u;
      int g = (int)((w >> 17) & 7u), size = agm_size(mop);
      uint32_t addr = m.cr[32u + 4u * (uint32_t)g] + m.cr[35u + 4u * (uint32_t)g];
      mem_op(res, rd, mop < 8, size, mop == 0 || mop == 2, addr);
      if (!res->trap) {
        res->ag_we = 1;
        res->ag_idx = g;
        res->ag_val = ag_next(g, size);
      }
      return;
    }

    case OP_LIH:
      res->imm_we = 1;
      res->imm_idx = (int)((w >> 20) & 3u);
      res->imm_val = (w & 0xFFFFFu) << 12;
      return;

    case OP_BR: {
      uint32_t x = m.r[(w >> 17) & 31u], y = m.r[(w >> 12) & 31u];
      int take;
      switch ((w >> 22) & 7u) {
        case 0: take = x == y; break;
        case 1: take = x != y; break;
        case 2: take = (int32_t)x < (int32_t)y; break;
        case 3: take = (int32_t)x >= (int32_t)y; break;
        case 4: take = x < y; break;
        default: take = x >= y; break;
      }
      if (take) {
        res->taken = 1;
        res->target = pc + 4u * sext(w & 0xFFFu, 12);
      }
      return;
    }

    case OP_J: case OP_CALL:
      res->taken = 1;
      res->target = pc + 4u * sext(w & 0x1FFFFFFu, 25);
      if (major == OP_CALL) {
        res->rd_we = 1;
        res->rd = 31;
        res->rd_val = fall;
      }
      return;

    case OP_SYS: {
      uint32_t sfn = (w >> 11) & 15u, cr = (w >> 5) & 63u, imm5 = w & 31u;
      int supervisor = sfn == SYS_RETI || sfn == SYS_RTE || sfn == SYS_WFI || sfn == SYS_MTC || sfn == SYS_MFC;
      if (supervisor && user) {
        set_trap(res, MZM_CAUSE_PRIVILEGE, pc);
        return;
      }
      switch (sfn) {
        case SYS_JR:
        case SYS_CALLR:
          res->taken = 1;
          res->target = a & ~3u;
          if (sfn == SYS_CALLR) {
            res->rd_we = 1;
            res->rd = 31;
            res->rd_val = fall;
          }
          return;
        case SYS_RET:
          res->taken = 1;
          res->target = m.r[31] & ~3u;
          return;
        case SYS_RETI:
          if (m.irq_depth == 0) {
            set_trap(res, MZM_CAUSE_ILLEGAL, pc);
            return;
          }
          res->taken = 1;
          res->reti = 1;
          res->target = fall;
          return;
        case SYS_RTE:
          res->taken = 1;
          res->rte = 1;
          res->target = m.cr[MZM_CR_EPC] & ~3u;
          return;
        case SYS_TRAP:
          set_trap(res, MZM_CAUSE_TRAP, pc);
          res->trap_tcode = imm5;
          return;
        case SYS_ISYNC: return;
        case SYS_WFI: res->wfi = 1; return;
        case SYS_BKPT:
          if (!dbg_bkpt_nop()) set_trap(res, MZM_CAUSE_BREAKPOINT, pc);
          return;
        case SYS_MTC:
          res->cr_we = 1;
          res->cr_idx = (int)cr;
          res->cr_val = a & cr_write_mask(cr);
          return;
        case SYS_MFC:
          res->rd_we = 1;
          res->rd = (int)rd;
          res->rd_val = m.cr[cr];
          return;
        case SYS_MTI:
          res->imm_we = 1;
          res->imm_idx = (int)(imm5 & 3u);
          res->imm_val = a & 0xFFFFF000u;
          return;
        default:
          res->rd_we = 1;
          res->rd = (int)rd;
          res->rd_val = m.imm[imm5 & 3u];
          return;
      }
    }

    default: {
      uint32_t n = (w >> 24) & 1u;
      uint32_t count = ((w >> 23) & 1u) ? (w >> 13) & 0x3FFu : m.r[(w >> 18) & 31u];
      res->loop_set = 1;
      res->loop_n = (int)n;
      res->loop_start = fall;
      res->loop_end = fall + 4u * (w & 0x1FFFu);
      res->loop_count = count;
      if (count == 0) {
        res->taken = 1;
        res->target = res->loop_end;
      }
      return;
    }
  }
}

/* TRAP ENTRY */
static void enter_trap(uint32_t code, int slot, uint32_t tcode, uint32_t faddr, uint32_t epc) {
  uint32_t cause = code | ((uint32_t)slot << 5) | (tcode << 8);
  m.cr[MZM_CR_EPC] = epc & ~3u;
  m.cr[MZM_CR_CAUSE] = cause;
  m.cr[MZM_CR_FADDR] = faddr;
  m.cr[MZM_CR_TSTATUS] = m.cr[MZM_CR_STATUS];
  m.cr[MZM_CR_STATUS] &= ~(STATUS_USER | STATUS_IE);
  m.pc = m.cr[MZM_CR_VBASE] + TRAP_VECTOR_OFFSET;
  m.rec.trap = 1;
  m.rec.cause = cause;
  m.rec.faddr = faddr;
  m.rec.next_pc = m.pc;
}

/* STEP */
static int step_bundle(void) {
  uint32_t pc = m.pc;
  uint32_t words[3] = {0, 0, 0};
  uint32_t slot_word[3] = {0, 0, 0};
  int slot_used[3] = {0, 0, 0};
  int len = 0, ended = 0;

  memset(&m.rec, 0, sizeof m.rec);
  memset(loose_regs, 0, sizeof loose_regs);
  memset(load_choice_count, 0, sizeof load_choice_count);
  memset(load_choice_open, 0, sizeof load_choice_open);
  memset(load_choice_status, 0, sizeof load_choice_status);
  dbg_clear();
  if (m.error) return m.error;
  if (m.waiting && !irqc_wfi_resume()) return MZM_STEP_WAIT;
  m.rec.pc = pc;

  /* fetch */
  while (len < 3 && !ended) {
    uint32_t addr = pc + 4u * (uint32_t)len;
    uint32_t code = fetch_check(addr);
    if (code) {
      m.rec.len = (uint32_t)len + 1u;
      enter_trap(code, 0, 0, addr, pc);
      return MZM_STEP_TRAP;
    }
    words[len] = (uint32_t)mem_get_n(addr, 4);
    m.rec.word[len] = words[len];
    ended = (words[len] >> 30) & 1u;
    len++;
  }
  m.rec.len = (uint32_t)len;
  uint32_t fall = pc + 4u * (uint32_t)len;

  /* slot assignment */
  int illegal = !ended;
  int counter = 0;
  for (int i = 0; i < len && !illegal; i++) {
    counter += (int)(words[i] >> 31);
    if (counter >= 3) {
      illegal = 1;
      break;
    }
    slot_word[counter] = words[i];
    slot_used[counter] = 1;
    counter++;
  }
  if (!illegal) illegal = bundle_illegal(slot_word, slot_used);
  if (illegal) {
    enter_trap(MZM_CAUSE_ILLEGAL, 0, 0, pc, pc);
    return MZM_STEP_TRAP;
  }

  /* execute against the state before the bundle */
  result_t res[3];
  memset(res, 0, sizeof res);
  for (int s = 0; s < 3; s++) {
    if (!slot_used[s]) continue;
    exec_op(slot_word[s], pc, fall, &res[s]);
    if (res[s].trap) {
      uint32_t epc = res[s].trap_code == MZM_CAUSE_TRAP ? fall : pc;
      enter_trap(res[s].trap_code, s, res[s].trap_tcode, res[s].trap_faddr, epc);
      return MZM_STEP_TRAP;
    }
  }

  /* loop state before the bundle */
  uint32_t ls[2] = {m.cr[MZM_CR_LS0], m.cr[MZM_CR_LS1]};
  uint32_t le[2] = {m.cr[MZM_CR_LE0], m.cr[MZM_CR_LE1]};
  uint32_t lc[2] = {m.cr[MZM_CR_LC0], m.cr[MZM_CR_LC1]};
  int loop_written[2] = {0, 0};
  int taken = 0;
  uint32_t next = fall;
  uint32_t epc_before = m.cr[MZM_CR_EPC], tstatus_before = m.cr[MZM_CR_TSTATUS];

  /* commit registers */
  for (int s = 0; s < 3; s++) {
    result_t *r = &res[s];
    if (r->rd_we) {
      m.rec.rd_we[s] = 1;
      m.rec.rd[s] = (uint32_t)r->rd;
      m.rec.rd_pair[s] = (uint32_t)r->rd_pair;
      m.rec.rd_lo[s] = (uint32_t)r->rd_val;
      if (r->rd_pair) {
        m.rec.rd_hi[s] = (uint32_t)(r->rd_val >> 32);
        m.r[r->rd] = (uint32_t)r->rd_val;
        m.r[r->rd + 1] = (uint32_t)(r->rd_val >> 32);
      } else {
        m.r[r->rd] = (uint32_t)r->rd_val;
      }
    }
    if (r->imm_we) {
      m.rec.imm_we[s] = 1;
      m.rec.imm_idx[s] = (uint32_t)r->imm_idx;
      m.rec.imm_data[s] = r->imm_val;
      m.imm[r->imm_idx] = r->imm_val;
    }
    if (r->taken) {
      taken = 1;
      next = r->target;
    }
  }

  /* RETI issues once older stores have drained, but its own stores follow it */
  if (res[2].reti) mzm_irq_settle();

  /* commit memory in slot order, so slot 2 wins on a shared byte */
  for (int s = 1; s < 3; s++) {
    result_t *r = &res[s];
    if (r->st_valid) {
      m.rec.st_valid[s - 1] = 1;
      m.rec.st_addr[s - 1] = r->st_addr;
      m.rec.st_size[s - 1] = (uint32_t)(r->st_size == 8 ? 3 : r->st_size == 4 ? 2 : r->st_size == 2 ? 1 : 0);
      m.rec.st_lo[s - 1] = (uint32_t)r->st_data;
      m.rec.st_hi[s - 1] = (uint32_t)(r->st_data >> 32);
      data_write(r->st_addr, r->st_size, r->st_data);
    }
    if (r->ag_we) {
      m.rec.ag_we[s - 1] = 1;
      m.rec.ag_idx[s - 1] = (uint32_t)r->ag_idx;
      m.rec.ag_val[s - 1] = r->ag_val;
      m.cr[35 + 4 * r->ag_idx] = r->ag_val;
    }
  }

  /* commit control */
  result_t *c = &res[2];
  if (c->cr_we) {
    m.rec.cr_we = 1;
    m.rec.cr_idx = (uint32_t)c->cr_idx;
    m.rec.cr_data = c->cr_val;
    m.cr[c->cr_idx] = c->cr_val;
    int n = cr_loop((unsigned)c->cr_idx);
    if (n >= 0) loop_written[n] = 1;
  }
  if (c->loop_set) {
    int n = c->loop_n;
    loop_written[n] = 1;
    m.cr[MZM_CR_LS0 + 3 * n] = c->loop_start;
    m.cr[MZM_CR_LE0 + 3 * n] = c->loop_end;
    m.cr[MZM_CR_LC0 + 3 * n] = c->loop_count;
  }
  if (c->rte) {
    next = epc_before & ~3u;
    m.cr[MZM_CR_STATUS] = tstatus_before;
  }
  if (c->reti && m.irq_depth > 0) {
    irq_frame_t *f = &m.irq_stack[--m.irq_depth];
    next = f->pc;
    m.cr[MZM_CR_STATUS] = f->status;
    m.cr[MZM_CR_ILEVEL] = f->level;
  }

  /* loop back edges */
  if (!taken) {
    int done = 0;
    for (int n = 0; n < 2 && !done; n++) {
      if (loop_written[n] || lc[n] == 0 || fall != le[n]) continue;
      uint32_t count = lc[n] - 1u;
      m.cr[MZM_CR_LC0 + 3 * n] = count;
      if (count != 0) {
        next = ls[n];
        done = 1;
      }
      m.rec.loop_we[n] = 1;
    }
  }
  for (int n = 0; n < 2; n++) {
    if (c->loop_set && c->loop_n == n) m.rec.loop_we[n] = 1;
    if (m.rec.loop_we[n]) {
      m.rec.loop_start[n] = m.cr[MZM_CR_LS0 + 3 * n];
      m.rec.loop_end[n] = m.cr[MZM_CR_LE0 + 3 * n];
      m.rec.loop_count[n] = m.cr[MZM_CR_LC0 + 3 * n];
    }
  }

  m.pc = next;
  m.rec.next_pc = next;
  if (c->wfi && !irqc_wake()) m.waiting = 1;
  return MZM_STEP_OK;
}

int mzm_step(void) {
  int status = step_bundle();
  sync_restart();
  irqc_record();
  return status;
}

/* DPI ACCESSORS */
void mzm_reset(unsigned int boot_pc) {
  memset(m.r, 0, sizeof m.r);
  memset(m.imm, 0, sizeof m.imm);
  memset(m.cr, 0, sizeof m.cr);
  memset(&m.rec, 0, sizeof m.rec);
  m.cr[MZM_CR_ILEVEL] = ILEVEL_NONE;
  m.pc = boot_pc & ~3u;
  mem_creg_reset();
  m.irq_depth = 0;
  m.waiting = 0;
  m.error = 0;
  sync_restart();
}

void mzm_clear_memory(void) {
  memset(m.itcm, 0, sizeof m.itcm);
  memset(m.dtcm, 0, sizeof m.dtcm);
  open_count = 0;
  status_reset_dma();
  for (uint32_t p = 0; p < DRAM_PAGES; p++) {
    free(m.dram[p]);
    m.dram[p] = NULL;
  }
  memset(m.region_state, 0, sizeof m.region_state);
  m.itcm_ways = 0;
  m.a2d_pending = m.d2a_pending = m.d2a_irq_en = 0;
  memset(m.a2d_msg, 0, sizeof m.a2d_msg);
  memset(m.d2a_msg, 0, sizeof m.d2a_msg);
  memset(m.host_reg, 0, sizeof m.host_reg);
  memset(m.irq_level, 0, sizeof m.irq_level);
  mzm_core_reset();
  mzm_set_irq_lines(0);
  mzm_set_irq_recent(0);
  sync_restart();
}

void mzm_write8(unsigned int addr, unsigned char data) {
  if (in_creg(addr)) {
    host_write_byte(addr - CREG_BASE, data);
    return;
  }
  mem_put(addr, data);
}

unsigned char mzm_read8(unsigned int addr) {
  if (in_creg(addr)) {
    uint32_t off = addr - CREG_BASE;
    return (unsigned char)(host_read_word(off & ~3u) >> (8u * (off & 3u)));
  }
  return mem_get(addr);
}

void mzm_set_region_state(int region, int state) {
  if (region >= 0 && region < 5) m.region_state[region] = state & 3;
}

void mzm_set_itcm_ways(int ways) {
  if (ways >= 0 && ways <= 3) m.itcm_ways = ways;
}

void mzm_set_irq_level(int source, int level) {
  if (source >= 0 && source < 64) m.irq_level[source] = (uint32_t)level;
}

unsigned int mzm_last(int field, int index) {
  const record_t *r = &m.rec;
  unsigned s = (unsigned)index;
  if (s > 2) return 0;
  int two = s < 2;
  switch (field) {
    case MZM_PC: return r->pc;
    case MZM_LEN: return r->len;
    case MZM_NEXT_PC: return r->next_pc;
    case MZM_TRAP: return r->trap;
    case MZM_CAUSE: return r->cause;
    case MZM_FADDR: return r->faddr;
    case MZM_RD_WE: return r->rd_we[s];
    case MZM_RD_PAIR: return r->rd_pair[s];
    case MZM_RD: return r->rd[s];
    case MZM_RD_LO: return r->rd_lo[s];
    case MZM_RD_HI: return r->rd_hi[s];
    case MZM_IMM_WE: return r->imm_we[s];
    case MZM_IMM_IDX: return r->imm_idx[s];
    case MZM_IMM_DATA: return r->imm_data[s];
    case MZM_ST_VALID: return two ? r->st_valid[s] : 0;
    case MZM_ST_ADDR: return two ? r->st_addr[s] : 0;
    case MZM_ST_SIZE: return two ? r->st_size[s] : 0;
    case MZM_ST_LO: return two ? r->st_lo[s] : 0;
    case MZM_ST_HI: return two ? r->st_hi[s] : 0;
    case MZM_AG_WE: return two ? r->ag_we[s] : 0;
    case MZM_AG_IDX: return two ? r->ag_idx[s] : 0;
    case MZM_AG_VAL: return two ? r->ag_val[s] : 0;
    case MZM_CR_WE: return r->cr_we;
    case MZM_CR_IDX: return r->cr_idx;
    case MZM_CR_DATA: return r->cr_data;
    case MZM_LOOP_WE: return two ? r->loop_we[s] : 0;
    case MZM_LOOP_START: return two ? r->loop_start[s] : 0;
    case MZM_LOOP_END: return two ? r->loop_end[s] : 0;
    case MZM_LOOP_COUNT: return two ? r->loop_count[s] : 0;
    case MZM_WORD: return r->word[s];
    default: return 0;
  }
}

unsigned int mzm_get_reg(int r) { return (r >= 0 && r < 32) ? m.r[r] : 0; }

unsigned int mzm_get_imm(int k) { return (k >= 0 && k < 4) ? m.imm[k] : 0; }

unsigned int mzm_get_cr(int cr) { return (cr >= 0 && cr < 64) ? m.cr[cr] : 0; }

unsigned int mzm_get_pc(void) { return m.pc; }

int mzm_waiting(void) { return m.waiting; }

int mzm_irq_depth(void) { return m.irq_depth; }

void mzm_irq(int source) {
  if (source < 0 || source >= 64) {
    m.error = MZM_ERR_IRQ_SOURCE;
    return;
  }
  if (m.irq_depth >= IRQ_STACK_DEPTH) {
    m.error = MZM_ERR_IRQ_STACK;
    return;
  }
  irq_frame_t *f = &m.irq_stack[m.irq_depth++];
  f->pc = m.pc;
  f->status = m.cr[MZM_CR_STATUS];
  f->level = m.cr[MZM_CR_ILEVEL];
  m.cr[MZM_CR_STATUS] &= ~STATUS_USER;
  m.cr[MZM_CR_ILEVEL] = m.irq_level[source];
  m.pc = m.cr[MZM_CR_VBASE] + 16u * (uint32_t)source;
  m.waiting = 0;
  irqc_enter(source);
  irqc_record();
}

unsigned int mzm_loose_bits(int r) { return r >= 0 && r < 32 ? loose_regs[r] : 0; }

void mzm_set_reg(int r, unsigned int value) {
  if (r >= 0 && r < 32) m.r[r] = value;
}

void mzm_bus_error(int kind, unsigned int addr) {
  bus_error.armed = kind >= 0;
  bus_error.kind = kind;
  bus_error.addr = addr;
}

void mzm_sync_word(unsigned int addr) {
  if (sync_count < SYNC_WORDS && sync_word_index(addr) < 0) sync_words[sync_count++] = addr & ~3u;
  sync_restart();
}

void mzm_sync_note(void) {
  for (int w = 0; w < sync_count; w++) {
    uint32_t v = sync_word_value(w);
    if (v == sync_seen[w][sync_seen_count[w] - 1]) continue;
    if (sync_seen_count[w] < SYNC_VALUES) sync_seen[w][sync_seen_count[w]++] = v;
    else sync_overflow[w] = 1;
  }
}

int mzm_open_byte(unsigned int addr, unsigned char alt) {
  if (!in_dram(addr)) return -1;
  if (alt == mem_get(addr)) {
    open_forget(addr);
    return 0;
  }
  int i = open_find(addr);
  if (i < 0) {
    if (open_count == OPEN_BYTES) return -1;
    i = open_count++;
  }
  open_byte[i].addr = addr;
  open_byte[i].alt = alt;
  return 0;
}

int mzm_open_alt(unsigned int addr) {
  int i = open_find(addr);
  return i < 0 ? -1 : open_byte[i].alt;
}

int mzm_choice_count(int r) { return r >= 0 && r < 32 ? load_choice_count[r] : 0; }

unsigned int mzm_choice_status(int r) { return r >= 0 && r < 32 ? load_choice_status[r] : 0u; }

unsigned int mzm_choice_value(int r, int k, int half) {
  if (r < 0 || r >= 32 || k < 0 || k >= load_choice_count[r]) return 0;
  return (unsigned int)(load_choice[r][k] >> (half ? 32 : 0));
}

/* A load of open bytes also settles them to the bytes the design read. */
void mzm_take_load(int r, unsigned int lo, unsigned int hi) {
  if (r < 0 || r >= 32) return;
  m.r[r] = lo;
  if (load_choice_size[r] == 8 && r < 31) m.r[r + 1] = hi;
  uint64_t v = ((uint64_t)hi << 32) | lo;
  if (load_choice_status[r]) status_take(load_choice_status[r], lo);
  if (!load_choice_open[r]) return;
  for (int b = 0; b < load_choice_size[r]; b++) mem_put(load_choice_addr[r] + (uint32_t)b, (uint8_t)(v >> (8 * b)));
}

void mzm_dcache_error(int writeback, unsigned int line) {
  uint32_t flags = writeback ? 3u : 1u;
  line &= ~0x3Fu;
  if (dcerr.flags[dcerr.count - 1] == flags && dcerr.addr[dcerr.count - 1] == line) return;
  if (dcerr.count == ERROR_STATES) {
    dcerr.overflow = 1;
    return;
  }
  dcerr.flags[dcerr.count] = flags;
  dcerr.addr[dcerr.count++] = line;
}

void mzm_dma_state(int n, int started, int phase, unsigned int ends, unsigned int frame, unsigned int bytes,
                   unsigned int bytes_limit, unsigned int count, unsigned int desc) {
  if (n < 0 || n >= (int)DMA_CHANNELS) return;
  if (started == MZM_DMA_OVERLAY) dma_note_before(n);
  if (started) dma_new_run(n);
  if (started == MZM_DMA_OVERLAY) dma[n].before_start = 1;
  dma[n].phase = phase;
  dma[n].ends = ends;
  dma[n].frame = frame & 1u;
  dma[n].bytes = bytes;
  dma[n].bytes_limit = bytes_limit;
  dma[n].count = count;
  dma[n].desc = desc;
  if (dma[n].short_end == DMA_SHORT_TAKEN) {
    dma[n].count = count - 1u;
    dma[n].bytes = dma[n].short_bytes;
    dma[n].desc = dma[n].short_desc;
  }
  desc_note(n, dma[n].desc);
}

void mzm_dma_short(int n, unsigned int bytes, unsigned int desc, int irq) {
  if (n < 0 || n >= (int)DMA_CHANNELS || !dma[n].open || dma[n].count == 0) return;
  dma[n].short_end = DMA_SHORT_EITHER;
  dma[n].short_bytes = bytes;
  dma[n].short_desc = desc;
  dma[n].short_irq = irq;
}

/* INTERRUPT CONTROLLER */
#define IRQ_REG_PENDING0 0x000u
#define IRQ_REG_PENDING1 0x004u
#define IRQ_REG_SET0 0x008u
#define IRQ_REG_ENABLE0 0x010u
#define IRQ_REG_ENABLE1 0x014u
#define IRQ_REG_PRIO 0x020u
#define IRQ_REG_ACTIVE 0x040u
#define IRQ_EDGE_MASK 0xFFFF0000u
#define IRQ_PRIO_MASK 0x77777777u

typedef struct {
  uint64_t enable;
  uint32_t edge;    /* sticky pending bits of sources 16 to 31 */
  uint32_t doorbell;
  uint32_t level[64];
} irqc_regs_t;

static struct {
  uint32_t lines;  /* irq_i as the testbench drives it, sources 32 to 63 */
  uint32_t recent; /* lines that fell in the last cycles, still seen by the sampling flops */
  uint64_t enable;
  uint32_t edge;
  /* Core stores into the block take effect when they leave the store buffer, so
     until a core-local load or the testbench settles them, an entry that was
     legal before the stores is accepted as well. */
  int unsettled;
  irqc_regs_t before;
  uint32_t inputs;  /* edge inputs of sources 31:16 in the last trace cycle */
  uint32_t cleared; /* edge bits cleared by stores that may not have drained */
  /* An edge that rose while a clear of its bit may still sit in the store buffer is
     pending or not depending on the drain cycle. Such bits are accepted at entry but
     never demanded, and a read of IRQ_PENDING0 may show them either way. */
  uint32_t unsure;
  /* A load of IRQ_PENDING0 reads the register before its record leaves, so in the
     three records after an edge it may read that edge's bit either way. fresh[0]
     collects the edges since the last record. */
  uint32_t fresh[3];
} irqc;

static uint64_t irqc_pending(void) {
  return (uint64_t)(m.a2d_pending & 0xFFFFu) | (uint64_t)(irqc.edge & IRQ_EDGE_MASK) | ((uint64_t)irqc.lines << 32);
}

static void irqc_unsettle(void) {
  if (irqc.unsettled) return;
  irqc.unsettled = 1;
  irqc.before.enable = irqc.enable;
  irqc.before.edge = irqc.edge;
  irqc.before.doorbell = m.a2d_pending;
  memcpy(irqc.before.level, m.irq_level, sizeof irqc.before.level);
}

static void irqc_reset(void) {
  irqc.enable = 0;
  irqc.edge = 0;
  irqc.unsettled = 0;
  irqc.inputs = 0;
  irqc.cleared = 0;
  irqc.unsure = 0;
  memset(irqc.fresh, 0, sizeof irqc.fresh);
  memset(m.irq_level, 0, sizeof m.irq_level);
}

static uint32_t irqc_active(void) {
  uint32_t mask = 0;
  for (int i = 0; i < m.irq_depth; i++) {
    uint32_t entered = i + 1 < m.irq_depth ? m.irq_stack[i + 1].level : m.cr[MZM_CR_ILEVEL];
    if (entered < ILEVEL_NONE) mask |= 1u << entered;
  }
  return mask;
}

static int irqc_reg_exists(uint32_t off) {
  switch (off) {
    case IRQ_REG_PENDING0: case IRQ_REG_PENDING1: case IRQ_REG_SET0: case IRQ_REG_ENABLE0:
    case IRQ_REG_ENABLE1: case IRQ_REG_ACTIVE: return 1;
    default: return off >= IRQ_REG_PRIO && off < IRQ_REG_PRIO + 32u && !(off & 3u);
  }
}

static uint32_t irqc_reg_read(uint32_t off) {
  switch (off) {
    case IRQ_REG_PENDING0:
      loose_bits = irqc.unsure | irqc.fresh[0] | irqc.fresh[1] | irqc.fresh[2];
      return (uint32_t)irqc_pending();
    case IRQ_REG_PENDING1: return irqc.lines;
    case IRQ_REG_ENABLE0: return (uint32_t)irqc.enable;
    case IRQ_REG_ENABLE1: return (uint32_t)(irqc.enable >> 32);
    case IRQ_REG_ACTIVE: return irqc_active();
    case IRQ_REG_SET0: return 0;
    default: {
      uint32_t v = 0, first = 2u * (off - IRQ_REG_PRIO);
      for (uint32_t k = 0; k < 8; k++) v |= (m.irq_level[first + k] & 7u) << (4u * k);
      return v;
    }
  }
}

static void irqc_reg_write(uint32_t off, uint32_t v) {
  irqc_unsettle();
  switch (off) {
    case IRQ_REG_PENDING0:
      irqc.edge &= ~(v & IRQ_EDGE_MASK);
      irqc.cleared |= v & IRQ_EDGE_MASK;
      break;
    case IRQ_REG_SET0: irqc.edge |= v & IRQ_EDGE_MASK; break;
    case IRQ_REG_ENABLE0: irqc.enable = (irqc.enable & 0xFFFFFFFF00000000ull) | v; break;
    case IRQ_REG_ENABLE1: irqc.enable = (irqc.enable & 0xFFFFFFFFull) | ((uint64_t)v << 32); break;
    case IRQ_REG_PENDING1: case IRQ_REG_ACTIVE: break;
    default: {
      uint32_t first = 2u * (off - IRQ_REG_PRIO);
      v &= IRQ_PRIO_MASK;
      for (uint32_t k = 0; k < 8; k++) m.irq_level[first + k] = (v >> (4u * k)) & 7u;
      break;
    }
  }
}

/* a source that entry could take, STATUS.IE aside */
static int irqc_requests(int s, int relaxed) {
  uint64_t bit = 1ull << s;
  uint64_t pending = irqc_pending() | ((uint64_t)irqc.recent << 32);
  uint64_t enable = irqc.enable;
  int urgent = m.irq_level[s] < m.cr[MZM_CR_ILEVEL];
  if (relaxed && irqc.unsettled) {
    pending |= (uint64_t)(irqc.before.doorbell & 0xFFFFu) | (uint64_t)(irqc.before.edge & IRQ_EDGE_MASK);
    enable |= irqc.before.enable;
    urgent |= irqc.before.level[s] < m.cr[MZM_CR_ILEVEL];
  }
  if (!relaxed) pending = irqc_pending() & ~(uint64_t)irqc.unsure;
  if (!(pending & bit)) return MZM_IRQ_NOT_PENDING;
  if (!(enable & bit)) return MZM_IRQ_NOT_ENABLED;
  if (!urgent) return MZM_IRQ_AT_LEVEL;
  return MZM_IRQ_LEGAL;
}

static int irqc_wake(void) {
  for (int s = 0; s < 64; s++)
    if (irqc_requests(s, 1) == MZM_IRQ_LEGAL) return 1;
  return 0;
}

/* a waiting WFI lets the next bundle run only where IE is clear, otherwise an entry must come first */
static int irqc_wfi_resume(void) {
  if (m.cr[MZM_CR_STATUS] & STATUS_IE) return 0;
  if (!irqc_wake()) return 0;
  m.waiting = 0;
  return 1;
}

int mzm_irq_legal(int source) {
  if (source < 0 || source >= 64) return MZM_IRQ_BAD_SOURCE;
  int code = irqc_requests(source, 1);
  if (code != MZM_IRQ_LEGAL) return code;
  if (!(m.cr[MZM_CR_STATUS] & STATUS_IE)) return MZM_IRQ_MASKED;
  if (m.irq_depth >= IRQ_STACK_DEPTH) return MZM_IRQ_STACK_FULL;
  return MZM_IRQ_LEGAL;
}

int mzm_irq_best(void) {
  int best = -1;
  if (!(m.cr[MZM_CR_STATUS] & STATUS_IE)) return -1;
  for (int s = 0; s < 64; s++) {
    if (irqc_requests(s, 0) != MZM_IRQ_LEGAL) continue;
    if (best < 0 || m.irq_level[s] < m.irq_level[best]) best = s;
  }
  return best;
}

static void irqc_enter(int source) {
  if (source < 16 || source >= 32) return;
  irqc.edge &= ~(1u << source);
  irqc.unsure &= ~(1u << source);
}

void mzm_irq_edges(unsigned int inputs) {
  uint32_t rising = ((uint32_t)inputs & ~irqc.inputs & 0xFFFFu) << 16;
  irqc.inputs = inputs & 0xFFFFu;
  irqc.fresh[0] |= rising;
  if (!rising) return;
  uint32_t raced = irqc.unsettled ? rising & irqc.cleared : 0;
  irqc.edge |= rising;
  irqc.unsure = (irqc.unsure & ~rising) | raced;
}

static void irqc_record(void) {
  irqc.fresh[2] = irqc.fresh[1];
  irqc.fresh[1] = irqc.fresh[0];
  irqc.fresh[0] = 0;
}

void mzm_irq_edges_unsure(unsigned int bits) {
  uint32_t sources = ((uint32_t)bits & 0xFFFFu) << 16;
  irqc.edge |= sources;
  irqc.unsure |= sources;
}

unsigned int mzm_irq_unsure(void) { return irqc.unsure; }

void mzm_set_irq_lines(unsigned int lines) { irqc.lines = lines; }

void mzm_set_irq_recent(unsigned int lines) { irqc.recent = lines; }

void mzm_irq_settle(void) {
  irqc.unsettled = 0;
  irqc.cleared = 0;
}

int mzm_irq_unsettled(void) { return irqc.unsettled; }

unsigned int mzm_irq_pending(int half) { return (unsigned int)(irqc_pending() >> (half ? 32 : 0)); }

static void mpu_reset(void);

void mzm_core_reset(void) {
  status_reset_caches();
  irqc_reset();
  mpu_reset();
}

/* MPU */
#define MPU_REG_STATUS 0x000u
#define MPU_REG_REGIONS 0x100u
#define MPU_SET_STRIDE 0x100u
#define MPU_GRAIN_MASK 0xFFFFFFE0u
#define MPU_PERM_MASK 0x177u
#define MPU_PERM_EN 0x100u
#define MPU_USER_SHIFT 4

static struct {
  uint32_t base[2][16], limit[2][16], perm[2][16];
  int active;
} mpu;

/* the register behind an offset of the block, or NULL for a reserved one */
static uint32_t *mpu_reg(uint32_t off, uint32_t *mask, int *set) {
  if (off < MPU_REG_REGIONS || off >= MPU_REG_REGIONS + 2u * MPU_SET_STRIDE || (off & 3u)) return NULL;
  uint32_t rel = off - MPU_REG_REGIONS;
  int s = (int)(rel / MPU_SET_STRIDE), r = (int)((rel % MPU_SET_STRIDE) / 16u);
  *set = s;
  switch (rel & 15u) {
    case 0: *mask = MPU_GRAIN_MASK; return &mpu.base[s][r];
    case 4: *mask = MPU_GRAIN_MASK; return &mpu.limit[s][r];
    case 8: *mask = MPU_PERM_MASK; return &mpu.perm[s][r];
    default: return NULL;
  }
}

static int mpu_reg_exists(uint32_t off) {
  uint32_t mask;
  int set;
  return off == MPU_REG_STATUS || mpu_reg(off, &mask, &set) != NULL;
}

static uint32_t mpu_reg_read(uint32_t off) {
  uint32_t mask;
  int set;
  if (off == MPU_REG_STATUS) return (uint32_t)mpu.active;
  uint32_t *p = mpu_reg(off, &mask, &set);
  return p ? *p : 0;
}

static void mpu_reg_write(uint32_t off, uint32_t v) {
  uint32_t mask;
  int set;
  uint32_t *p = mpu_reg(off, &mask, &set);
  if (p && set != mpu.active) *p = v & mask;
}

/* host lanes with a partial strobe are refused before they get here, so bytes merge */
static void mpu_host_write_byte(uint32_t off, uint8_t data) {
  uint32_t word = off & ~3u, shift = 8u * (off & 3u);
  uint32_t v = (mpu_reg_read(word) & ~(0xFFu << shift)) | ((uint32_t)data << shift);
  mpu_reg_write(word, v);
}

static int mpu_allows(uint32_t addr, int access) {
  int user = (m.cr[MZM_CR_STATUS] & STATUS_USER) != 0;
  int s = mpu.active;
  uint32_t grain = addr & MPU_GRAIN_MASK;
  for (int r = 15; r >= 0; r--) {
    if (!(mpu.perm[s][r] & MPU_PERM_EN)) continue;
    if (grain < mpu.base[s][r] || grain > mpu.limit[s][r]) continue;
    return (mpu.perm[s][r] >> (access + (user ? MPU_USER_SHIFT : 0))) & 1u;
  }
  return !user;
}

void mzm_mpu_switch(int set) { mpu.active = set & 1; }

int mzm_mpu_active(void) { return mpu.active; }

/* region 0 of both sets covers the whole map with every permission */
static void mpu_reset(void) {
  memset(&mpu, 0, sizeof mpu);
  for (int set = 0; set < 2; set++) {
    mpu.limit[set][0] = MPU_GRAIN_MASK;
    mpu.perm[set][0] = MPU_PERM_MASK;
  }
}

/* DEBUG */
static struct {
  int bkpt_en;
  uint32_t wp_addr[2], wp_mask[2], wp_ctrl[2];
  int bkpt_hit;   /* the last bundle ran BKPT as a debug entry */
  int watch_hit;  /* an access of the last bundle matched a watchpoint */
  int watch_irq;  /* it matched a watchpoint with IRQ set, which raises source 24 instead */
} dbg;

static int dbg_bkpt_nop(void) {
  if (dbg.bkpt_en) dbg.bkpt_hit = 1;
  return dbg.bkpt_en;
}

static void dbg_note_access(uint32_t addr, int store) {
  for (int w = 0; w < 2; w++) {
    uint32_t wanted = store ? 2u : 1u;
    if (!(dbg.wp_ctrl[w] & wanted) || ((addr ^ dbg.wp_addr[w]) & dbg.wp_mask[w]) != 0) continue;
    if (dbg.wp_ctrl[w] & 4u) dbg.watch_irq = 1;
    else dbg.watch_hit = 1;
  }
}

static void dbg_clear(void) {
  dbg.bkpt_hit = 0;
  dbg.watch_hit = 0;
  dbg.watch_irq = 0;
}

void mzm_dbg_set_bkpt(int enable) { dbg.bkpt_en = enable != 0; }

void mzm_dbg_set_watch(int w, unsigned int addr, unsigned int mask, unsigned int ctrl) {
  if (w < 0 || w > 1) return;
  dbg.wp_addr[w] = addr;
  dbg.wp_mask[w] = mask;
  dbg.wp_ctrl[w] = ctrl & 7u;
}

/* a bundle that traps reports no debug event */
int mzm_dbg_events(void) {
  int trapped = m.rec.trap != 0;
  return (dbg.bkpt_hit && !trapped ? 1 : 0) | (dbg.watch_hit && !trapped ? 2 : 0) | (dbg.watch_irq && !trapped ? 4 : 0);
}

/* a debugger write of a register or the PC while the core is halted */
void mzm_dbg_write(int kind, int index, unsigned int value) {
  switch (kind) {
    case 0:
      if (index >= 0 && index < 32) m.r[index] = value;
      break;
    case 1:
      if (index >= 0 && index < 4) m.imm[index] = value & 0xFFFFF000u;
      break;
    case 2:
      if (index >= 0 && index < 64 && cr_exists((unsigned)index) && index != MZM_CR_ILEVEL)
        m.cr[index] = value & cr_write_mask((unsigned)index);
      break;
    default: m.pc = value & ~3u; break;
  }
}

void mzm_dbg_reset(void) { memset(&dbg, 0, sizeof dbg); }

/* a debugger halt ends a WFI wait, and the core resumes after the WFI */
void mzm_dbg_halt(void) { m.waiting = 0; }
