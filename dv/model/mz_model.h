#ifndef MZ_MODEL_H
#define MZ_MODEL_H

#ifdef __cplusplus
extern "C" {
#endif

/* RECORD FIELDS */
enum mzm_field {
  MZM_PC = 0,
  MZM_LEN = 1,
  MZM_NEXT_PC = 2,
  MZM_TRAP = 3,
  MZM_CAUSE = 4,
  MZM_FADDR = 5,
  MZM_RD_WE = 6,
  MZM_RD_PAIR = 7,
  MZM_RD = 8,
  MZM_RD_LO = 9,
  MZM_RD_HI = 10,
  MZM_IMM_WE = 11,
  MZM_IMM_IDX = 12,
  MZM_IMM_DATA = 13,
  MZM_ST_VALID = 14,
  MZM_ST_ADDR = 15,
  MZM_ST_SIZE = 16,
  MZM_ST_LO = 17,
  MZM_ST_HI = 18,
  MZM_AG_WE = 19,
  MZM_AG_IDX = 20,
  MZM_AG_VAL = 21,
  MZM_CR_WE = 22,
  MZM_CR_IDX = 23,
  MZM_CR_DATA = 24,
  MZM_LOOP_WE = 25,
  MZM_LOOP_START = 26,
  MZM_LOOP_END = 27,
  MZM_LOOP_COUNT = 28,
  MZM_WORD = 29,
  MZM_FIELD_COUNT = 30
};

/* STEP RESULTS */
enum mzm_status {
  MZM_STEP_OK = 0,
  MZM_STEP_TRAP = 1,
  MZM_STEP_WAIT = 2,
  MZM_ERR_NO_MEMORY = -1,  /* DRAM backing store could not grow */
  MZM_ERR_IRQ_STACK = -2,  /* interrupt entry past the stack depth */
  MZM_ERR_IRQ_SOURCE = -4  /* mzm_irq with a source outside 0 to 63 */
};

/* INTERRUPT ENTRY CHECKS */
enum mzm_irq_check {
  MZM_IRQ_LEGAL = 0,
  MZM_IRQ_BAD_SOURCE = 1,
  MZM_IRQ_NOT_PENDING = 2,
  MZM_IRQ_NOT_ENABLED = 3,
  MZM_IRQ_MASKED = 4,     /* STATUS.IE clear */
  MZM_IRQ_AT_LEVEL = 5,   /* priority not above the running level */
  MZM_IRQ_STACK_FULL = 6
};

/* REGION STATES */
enum mzm_region_state { MZM_LOADING = 0, MZM_SEALED = 1, MZM_LIVE = 2 };

/* TRAP CODES */
enum mzm_cause {
  MZM_CAUSE_ILLEGAL = 1,
  MZM_CAUSE_FETCH_REGION = 2,
  MZM_CAUSE_FETCH_UNMAPPED = 3,
  MZM_CAUSE_FETCH_MPU = 4,
  MZM_CAUSE_FETCH_BUS = 5,
  MZM_CAUSE_LOAD_MISALIGNED = 6,
  MZM_CAUSE_STORE_MISALIGNED = 7,
  MZM_CAUSE_LOAD_UNMAPPED = 8,
  MZM_CAUSE_STORE_UNMAPPED = 9,
  MZM_CAUSE_LOAD_MPU = 10,
  MZM_CAUSE_STORE_MPU = 11,
  MZM_CAUSE_LOAD_BUS = 12,
  MZM_CAUSE_PRIVILEGE = 13,
  MZM_CAUSE_TRAP = 14,
  MZM_CAUSE_BREAKPOINT = 15
};

/* CONTROL REGISTER NUMBERS */
enum mzm_cr {
  MZM_CR_STATUS = 0,
  MZM_CR_EPC = 1,
  MZM_CR_CAUSE = 2,
  MZM_CR_FADDR = 3,
  MZM_CR_TSTATUS = 4,
  MZM_CR_VBASE = 5,
  MZM_CR_LS0 = 6,
  MZM_CR_LE0 = 7,
  MZM_CR_LC0 = 8,
  MZM_CR_LS1 = 9,
  MZM_CR_LE1 = 10,
  MZM_CR_LC1 = 11,
  MZM_CR_AGBREV = 12,
  MZM_CR_ILEVEL = 13,
  MZM_CR_AG_BASE = 32 /* AGg.BASE, LEN, STRD and IDX at 32 + 4g + 0..3 */
};

/* BINDING DPI API */
void mzm_reset(unsigned int boot_pc);
void mzm_write8(unsigned int addr, unsigned char data);
unsigned char mzm_read8(unsigned int addr);
void mzm_set_region_state(int region, int state);
int mzm_step(void);
unsigned int mzm_last(int field, int index);
unsigned int mzm_get_reg(int r);
unsigned int mzm_get_imm(int k);
unsigned int mzm_get_cr(int cr);
unsigned int mzm_get_pc(void);
void mzm_irq(int source);

/* EXTRA CONTROLS */
void mzm_clear_memory(void);                   /* system reset of every memory and the mailbox */
void mzm_set_itcm_ways(int ways);              /* converted I-cache ways, 0 to 3 */
void mzm_set_irq_level(int source, int level); /* running priority that entry of source sets */
int mzm_waiting(void);                         /* 1 while a WFI waits */
int mzm_irq_depth(void);                       /* interrupt levels on the stack */

/* CACHE AND DMA CONTROLS */
unsigned int mzm_loose_bits(int r);            /* bits of register r that the last bundle loaded either way */
void mzm_set_reg(int r, unsigned int value);   /* takes such a value from the design */
void mzm_bus_error(int kind, unsigned int addr); /* next step fails fetch (0) or a DRAM load (1) there, -1 disarms */
void mzm_sync_word(unsigned int addr);          /* a DTCM word the AP writes while the core polls it */
void mzm_sync_note(void);                       /* a system-port write reached the model */
int mzm_open_byte(unsigned int addr, unsigned char alt); /* a failed fill may have left alt there, -1 no room */
int mzm_open_alt(unsigned int addr);            /* that value, or -1 */
int mzm_choice_count(int r);                    /* legal values of the last load into r, -1 undecided */
unsigned int mzm_choice_value(int r, int k, int half); /* value k, bits 31:0 or 63:32 */
unsigned int mzm_choice_status(int r);          /* offset of the status register that load read, 0 for none */
void mzm_take_load(int r, unsigned int lo, unsigned int hi); /* the value the design loaded */

/* STATUS REGISTERS */
enum { MZM_DMA_IDLE, MZM_DMA_RUN, MZM_DMA_ENDING };  /* ENDING may end at any time */
enum { MZM_DMA_CORE_START = 1, MZM_DMA_OVERLAY = 2 }; /* who started a run */
enum { MZM_DMA_END_DONE = 1, MZM_DMA_END_ABORTED = 2, MZM_DMA_END_ERROR = 4 }; /* ERROR << (ERR - 1) */
void mzm_dcache_error(int writeback, unsigned int line); /* a D-cache fill or write-back failed there */
void mzm_dma_state(int n, int started, int phase, unsigned int ends, unsigned int frame, unsigned int bytes,
                   unsigned int bytes_limit, unsigned int count, unsigned int desc); /* channel n as the DMA model has it */
void mzm_dma_short(int n, unsigned int bytes, unsigned int desc, int irq); /* the run may end one descriptor short */

/* INTERRUPT CONTROLLER */
void mzm_set_irq_lines(unsigned int lines);  /* irq_i, sources 32 to 63 */
void mzm_set_irq_recent(unsigned int lines); /* lines that fell within the sampling delay */
unsigned int mzm_irq_pending(int half);      /* pending sources 31:0 or 63:32 */
int mzm_irq_legal(int source);               /* an mzm_irq_check value */
int mzm_irq_best(void);                      /* the source entry must take, or -1 */
void mzm_irq_settle(void);                   /* core stores into the block have drained */
int mzm_irq_unsettled(void);                 /* such stores may still be in the store buffer */
void mzm_core_reset(void);                   /* core reset of the unit state */

/* EDGE SOURCES */
void mzm_irq_edges(unsigned int inputs);        /* trace_o.irq.inputs, bit n for source 16 + n */
void mzm_irq_edges_unsure(unsigned int bits);   /* edges that may have met a core reset, bit n for 16 + n */
unsigned int mzm_irq_unsure(void);              /* pending bits 31:16 that the model cannot decide */

/* MPU */
void mzm_mpu_switch(int set); /* the set MPU_COMMIT made active */
int mzm_mpu_active(void);

/* DEBUG */
void mzm_dbg_set_bkpt(int enable);                             /* DCTRL.BKPT_EN */
void mzm_dbg_set_watch(int w, unsigned int addr, unsigned int mask, unsigned int ctrl);
int mzm_dbg_events(void); /* bit 0 BKPT entered debug, bit 1 watchpoint halt, bit 2 watchpoint with IRQ */
void mzm_dbg_write(int kind, int index, unsigned int value);   /* 0 data, 1 immediate, 2 control register, 3 PC */
void mzm_dbg_reset(void);
void mzm_dbg_halt(void);                                       /* a halt taken, which ends a WFI wait */

#ifdef __cplusplus
}
#endif

#endif
