/* Forestay-FRC reference model, setup and memory image */
#include <stdarg.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "fst_model_int.h"

fst_model_t fst_m;

/* Memory image in 64 KB pages, allocated on first write */
#define PAGE_BITS 16
#define PAGE_COUNT (1u << (32 - PAGE_BITS))
#define PAGE_WORDS (1u << (PAGE_BITS - 2))

static uint32_t *pages[PAGE_COUNT];

void fst_mem_clear(void) {
  unsigned i;
  for (i = 0; i < PAGE_COUNT; i++) {
    free(pages[i]);
    pages[i] = NULL;
  }
}

uint32_t fst_mem_word(uint32_t addr) {
  const uint32_t *page = pages[addr >> PAGE_BITS];
  if (!page) return 0;
  return page[(addr & ((1u << PAGE_BITS) - 1)) >> 2];
}

void fst_model_mem_write_word(unsigned int addr, unsigned int data) {
  uint32_t **page = &pages[addr >> PAGE_BITS];
  if (!*page) {
    *page = calloc(PAGE_WORDS, sizeof(uint32_t));
    if (!*page) {
      fprintf(stderr, "fst_model: out of memory\n");
      exit(1);
    }
  }
  (*page)[(addr & ((1u << PAGE_BITS) - 1)) >> 2] = data;
}

void fst_model_mem_write_line(unsigned int addr, const unsigned int *line16) {
  unsigned i;
  for (i = 0; i < 16; i++) fst_model_mem_write_word((addr & ~3u) + 4u * i, line16[i]);
}

unsigned int fst_model_mem_read_word(unsigned int addr) { return fst_mem_word(addr & ~3u); }

/* Messages and address lists */
void fst_msg(const char *fmt, ...) {
  va_list args;
  va_start(args, fmt);
  vsnprintf(fst_m.msg, sizeof fst_m.msg, fmt, args);
  va_end(args);
}

const char *fst_model_last_error(void) { return fst_m.msg; }

void fst_addr_add(fst_addr_list_t *list, uint32_t addr) {
  if (fst_addr_has(list, addr)) return;
  if (list->count == list->cap) {
    size_t cap = list->cap ? 2 * list->cap : 16;
    uint32_t *grown = realloc(list->addr, cap * sizeof(uint32_t));
    if (!grown) {
      fprintf(stderr, "fst_model: out of memory\n");
      exit(1);
    }
    list->addr = grown;
    list->cap = cap;
  }
  list->addr[list->count++] = addr;
}

int fst_addr_has(const fst_addr_list_t *list, uint32_t addr) {
  size_t i;
  for (i = 0; i < list->count; i++)
    if (list->addr[i] == addr) return 1;
  return 0;
}

void fst_addr_free(fst_addr_list_t *list) {
  free(list->addr);
  memset(list, 0, sizeof *list);
}

/* Setup and reset */
void fst_model_init(int cadence_en, int bidir_en, int cmf_en, int max_width, int max_height) {
  fst_model_reset();
  fst_m.cadence_en = cadence_en != 0;
  fst_m.bidir_en = bidir_en != 0;
  fst_m.cmf_en = cmf_en != 0;
  fst_m.max_width = max_width;
  fst_m.max_height = max_height;
  fst_m.strict = 0;
  fst_addr_free(&fst_m.tile_bad);
  fst_regs_reset();
}

void fst_model_reset(void) {
  /* build options and persistent memory errors survive a reset */
  if (fst_m.max_width == 0) {
    fst_m.cadence_en = 1;
    fst_m.bidir_en = 1;
    fst_m.cmf_en = 1;
    fst_m.max_width = 3840;
    fst_m.max_height = 2160;
  }
  fst_sched_reset();
  fst_me_reset();
  fst_regs_reset();
  fst_m.msg[0] = '\0';
}
