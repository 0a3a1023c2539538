#include "mz_model.h"

#include <errno.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#define MAX_DUMPS 256
#define MAX_IRQS 256
#define END_TCODE 31u

typedef struct {
  unsigned long addr, len;
} dump_t;

typedef struct {
  unsigned long bundle;
  int source;
} irq_event_t;

static const char *const cr_names[14] = {"status", "epc", "cause", "faddr", "tstatus", "vbase", "ls0",
                                         "le0", "lc0", "ls1", "le1", "lc1", "agbrev", "ilevel"};
static const char *const ag_names[4] = {"base", "len", "strd", "idx"};

static void usage(void) {
  fprintf(stderr,
          "usage: mzsim IMAGE [--max-bundles N] [--dump-dtcm ADDR LEN]... [--stop-on-trap]\n"
          "             [--irq BUNDLE SOURCE]... [--irq-level SOURCE LEVEL]... [--trace]\n");
}

static int parse_number(const char *text, unsigned long *value) {
  char *end;
  errno = 0;
  *value = strtoul(text, &end, 0);
  return errno == 0 && *text && *end == '\0';
}

/* IMAGE LOADING */
static int load_image(const char *path, unsigned int *boot_pc) {
  FILE *f = fopen(path, "r");
  char line[256];
  int number = 0;
  if (!f) {
    fprintf(stderr, "mzsim: cannot open %s\n", path);
    return -1;
  }
  *boot_pc = 0;
  while (fgets(line, sizeof line, f)) {
    char key[32];
    unsigned long a, b;
    char *hash = strchr(line, '#');
    number++;
    if (hash) *hash = '\0';
    if (sscanf(line, " %31s", key) != 1) continue;
    if (!strcmp(key, "boot") && sscanf(line, " boot %lx", &a) == 1) {
      *boot_pc = (unsigned int)a;
    } else if (!strcmp(key, "live") && sscanf(line, " live %lu", &a) == 1 && a < 5) {
      mzm_set_region_state((int)a, MZM_LIVE);
    } else if (!strcmp(key, "sealed") && sscanf(line, " sealed %lu", &a) == 1 && a < 5) {
      mzm_set_region_state((int)a, MZM_SEALED);
    } else if (!strcmp(key, "ways") && sscanf(line, " ways %lu", &a) == 1 && a < 4) {
      mzm_set_itcm_ways((int)a);
    } else if (sscanf(line, " %lx %lx", &a, &b) == 2 && (a & 3u) == 0) {
      for (int i = 0; i < 4; i++) mzm_write8((unsigned int)(a + (unsigned long)i), (unsigned char)(b >> (8 * i)));
    } else {
      fprintf(stderr, "mzsim: %s:%d: bad image line\n", path, number);
      fclose(f);
      return -1;
    }
  }
  fclose(f);
  return 0;
}

/* REPORT */
static void print_trace(unsigned long count) {
  printf("bundle %lu pc 0x%08x len %u next 0x%08x", count, mzm_last(MZM_PC, 0), mzm_last(MZM_LEN, 0),
         mzm_last(MZM_NEXT_PC, 0));
  if (mzm_last(MZM_TRAP, 0)) printf(" trap cause 0x%x faddr 0x%08x", mzm_last(MZM_CAUSE, 0), mzm_last(MZM_FADDR, 0));
  for (int s = 0; s < 3; s++) {
    if (!mzm_last(MZM_RD_WE, s)) continue;
    if (mzm_last(MZM_RD_PAIR, s))
      printf(" r%u:r%u=0x%08x%08x", mzm_last(MZM_RD, s), mzm_last(MZM_RD, s) + 1, mzm_last(MZM_RD_HI, s),
             mzm_last(MZM_RD_LO, s));
    else
      printf(" r%u=0x%08x", mzm_last(MZM_RD, s), mzm_last(MZM_RD_LO, s));
  }
  for (int s = 0; s < 2; s++)
    if (mzm_last(MZM_ST_VALID, s))
      printf(" st%u[0x%08x]=0x%x", 1u << mzm_last(MZM_ST_SIZE, s), mzm_last(MZM_ST_ADDR, s), mzm_last(MZM_ST_LO, s));
  printf("\n");
}

static void print_state(void) {
  printf("pc 0x%08x\n", mzm_get_pc());
  for (int r = 0; r < 32; r++) printf("r%d 0x%08x\n", r, mzm_get_reg(r));
  for (int k = 0; k < 4; k++) printf("i%d 0x%08x\n", k, mzm_get_imm(k));
  for (int cr = 0; cr < 14; cr++) printf("%s 0x%08x\n", cr_names[cr], mzm_get_cr(cr));
  for (int g = 0; g < 8; g++)
    for (int f = 0; f < 4; f++) printf("ag%d.%s 0x%08x\n", g, ag_names[f], mzm_get_cr(32 + 4 * g + f));
}

static void print_memory(const dump_t *d) {
  for (unsigned long a = d->addr & ~3ul; a < d->addr + d->len; a += 4) {
    unsigned int word = 0;
    for (int i = 3; i >= 0; i--) word = (word << 8) | mzm_read8((unsigned int)(a + (unsigned long)i));
    printf("mem 0x%08lx 0x%08x\n", a, word);
  }
}

int main(int argc, char **argv) {
  const char *image = NULL;
  unsigned long max_bundles = 1000000;
  dump_t dumps[MAX_DUMPS];
  irq_event_t irqs[MAX_IRQS];
  int dump_count = 0, irq_count = 0, stop_on_trap = 0, trace = 0;

  for (int i = 1; i < argc; i++) {
    unsigned long x, y;
    if (!strcmp(argv[i], "--max-bundles") && i + 1 < argc && parse_number(argv[i + 1], &x)) {
      max_bundles = x;
      i++;
    } else if (!strcmp(argv[i], "--dump-dtcm") && i + 2 < argc && dump_count < MAX_DUMPS &&
               parse_number(argv[i + 1], &x) && parse_number(argv[i + 2], &y)) {
      dumps[dump_count].addr = x;
      dumps[dump_count].len = y;
      dump_count++;
      i += 2;
    } else if (!strcmp(argv[i], "--irq") && i + 2 < argc && irq_count < MAX_IRQS && parse_number(argv[i + 1], &x) &&
               parse_number(argv[i + 2], &y) && y < 64) {
      irqs[irq_count].bundle = x;
      irqs[irq_count].source = (int)y;
      irq_count++;
      i += 2;
    } else if (!strcmp(argv[i], "--irq-level") && i + 2 < argc && parse_number(argv[i + 1], &x) &&
               parse_number(argv[i + 2], &y) && x < 64) {
      mzm_set_irq_level((int)x, (int)y);
      i += 2;
    } else if (!strcmp(argv[i], "--stop-on-trap")) {
      stop_on_trap = 1;
    } else if (!strcmp(argv[i], "--trace")) {
      trace = 1;
    } else if (argv[i][0] != '-' && !image) {
      image = argv[i];
    } else {
      usage();
      return 2;
    }
  }
  if (!image) {
    usage();
    return 2;
  }

  unsigned int boot_pc;
  if (load_image(image, &boot_pc)) return 2;
  mzm_reset(boot_pc);

  /* run */
  unsigned long count = 0;
  int result = 1;
  const char *reason = "limit";
  while (count < max_bundles) {
    for (int e = 0; e < irq_count; e++) {
      if (irqs[e].bundle == count || (mzm_waiting() && irqs[e].bundle > count)) {
        if (mzm_waiting()) count = irqs[e].bundle;
        irqs[e].bundle = (unsigned long)-1;
        mzm_irq(irqs[e].source);
      }
    }
    int status = mzm_step();
    if (status == MZM_STEP_WAIT) {
      reason = "wfi";
      break;
    }
    if (status < 0) {
      reason = "model-error";
      result = 3;
      break;
    }
    count++;
    if (trace) print_trace(count);
    if (status == MZM_STEP_TRAP) {
      unsigned int cause = mzm_last(MZM_CAUSE, 0);
      if ((cause & 31u) == MZM_CAUSE_TRAP && ((cause >> 8) & 31u) == END_TCODE) {
        reason = "end";
        result = 0;
        break;
      }
      if (stop_on_trap) {
        reason = "trap";
        result = 0;
        break;
      }
    }
  }

  printf("stop %s\n", reason);
  printf("bundles %lu\n", count);
  print_state();
  for (int d = 0; d < dump_count; d++) print_memory(&dumps[d]);
  return result;
}
