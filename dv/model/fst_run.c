/* Runs a generated sequence through the reference model and reports luma PSNR */
#include <math.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "fst_model.h"

#define MAX_FRAMES 1024
#define FRAME_STRIDE_ALIGN 64u
#define BUFFER_BASE 0x01000000u
#define WS_BASE 0x80000000u
#define NUM_SLOTS 5
#define SLOT_SIZE 0x280000u
#define BSTAT_OFFSET 0x200000u
#define FWD_OFFSET 0x228000u
#define BWD_OFFSET 0x248000u
#define PAIR_OFFSET 0x268000u
#define FIELD_VALID 0x2u

typedef struct {
  int width;
  int height;
  int frames120;
  int ticks;
  int count;
  int index[MAX_FRAMES];
  unsigned int period;
} sequence_t;

static int load_sequence(const char *dir, int rate, sequence_t *seq) {
  char path[1024];
  char line[4096];
  FILE *file;
  memset(seq, 0, sizeof *seq);
  snprintf(path, sizeof path, "%s/sequence.txt", dir);
  file = fopen(path, "r");
  if (!file) {
    fprintf(stderr, "cannot open %s\n", path);
    return 0;
  }
  while (fgets(line, sizeof line, file)) {
    int value;
    unsigned int period;
    if (sscanf(line, "width %d", &value) == 1) seq->width = value;
    if (sscanf(line, "height %d", &value) == 1) seq->height = value;
    if (sscanf(line, "frames120 %d", &value) == 1) seq->frames120 = value;
    if (sscanf(line, "ticks_per_frame %d", &value) == 1) seq->ticks = value;
    if (sscanf(line, "rate %d period %u frames", &value, &period) == 2 && value == rate) {
      char *cursor = strstr(line, "frames") + 6;
      char *end;
      seq->period = period;
      for (;;) {
        long index = strtol(cursor, &end, 10);
        if (end == cursor || seq->count == MAX_FRAMES) break;
        seq->index[seq->count++] = (int)index;
        cursor = end;
      }
    }
  }
  fclose(file);
  return seq->width > 0 && seq->height > 0 && seq->count > 1 && seq->ticks > 0;
}

static unsigned int *load_frame(const char *dir, int index, int pixels) {
  char path[1024];
  FILE *file;
  unsigned int *words = malloc((size_t)pixels * sizeof *words);
  unsigned char *bytes = malloc((size_t)pixels * 4u);
  int k;
  snprintf(path, sizeof path, "%s/f120_%03d.raw", dir, index);
  file = fopen(path, "rb");
  if (!file || !words || !bytes || fread(bytes, 4, (size_t)pixels, file) != (size_t)pixels) {
    fprintf(stderr, "cannot read %s\n", path);
    exit(1);
  }
  fclose(file);
  for (k = 0; k < pixels; k++)
    words[k] = (unsigned int)bytes[4 * k] | ((unsigned int)bytes[4 * k + 1] << 8) |
               ((unsigned int)bytes[4 * k + 2] << 16) | ((unsigned int)bytes[4 * k + 3] << 24);
  free(bytes);
  return words;
}

static unsigned int round_up64(unsigned int bytes) { return (bytes + 63u) & ~63u; }

static unsigned int slot_base(int index) {
  return WS_BASE + (unsigned int)(index % NUM_SLOTS) * SLOT_SIZE;
}

static unsigned int read_reg(unsigned int addr) {
  unsigned int data;
  unsigned int mask;
  fst_model_reg_read(addr, &data, &mask);
  return data;
}

/* Luma plane and block statistics of a frame into its slot of the memory image */
static void place_frame(int index, const sequence_t *seq) {
  unsigned int luma_bytes = round_up64((unsigned int)seq->width / 2u) * (unsigned int)seq->height / 2u;
  unsigned int bstat_bytes =
      round_up64((unsigned int)seq->width / 8u) * (((unsigned int)seq->height + 15u) / 16u);
  unsigned int offset;
  unsigned int line[16];
  for (offset = 0; offset < luma_bytes; offset += 64u) {
    if (fst_model_expected_line(index, offset, line) != 0) {
      fprintf(stderr, "frame %d: no luma line at 0x%06x\n", index, offset);
      exit(1);
    }
    fst_model_mem_write_line(slot_base(index) + offset, line);
  }
  for (offset = 0; offset < bstat_bytes; offset += 64u) {
    if (fst_model_expected_line(index, BSTAT_OFFSET + offset, line) != 0) {
      fprintf(stderr, "frame %d: no statistics line at 0x%06x\n", index, offset);
      exit(1);
    }
    fst_model_mem_write_line(slot_base(index) + BSTAT_OFFSET + offset, line);
  }
}

/* Estimates the pair that ends with frame index and writes its fields into the frame's slot,
 * as the block does, so the planner reads them at the output frame start */
static void estimate_pair(int index, const sequence_t *seq) {
  unsigned int range = read_reg(0x088);
  int cols = seq->width / 16;
  int rows = (seq->height + 15) / 16;
  unsigned int field_pitch = round_up64(4u * (unsigned int)cols);
  unsigned int slot = slot_base(index);
  unsigned int before = slot_base(index - 1);
  int field;
  int bx;
  int by;
  int k;

  if (index == 1) place_frame(0, seq);
  place_frame(index, seq);
  if (fst_model_me_pair(before, slot, (int)round_up64((unsigned int)seq->width / 2u),
                        slot + BSTAT_OFFSET, (int)round_up64(2u * (unsigned int)cols), index > 1,
                        before + FWD_OFFSET, before + BWD_OFFSET, (int)field_pitch, seq->width,
                        seq->height, (int)(range & 0x7Fu), (int)((range >> 16) & 0x3Fu),
                        (int)read_reg(0x08C), 1, 0) != 0) {
    fprintf(stderr, "pair %d: estimation refused\n", index);
    exit(1);
  }
  for (field = 0; field < 2; field++)
    for (by = 0; by < rows; by++)
      for (bx = 0; bx < cols; bx++)
        fst_model_mem_write_word(slot + (field ? BWD_OFFSET : FWD_OFFSET) +
                                     (unsigned int)by * field_pitch + 4u * (unsigned int)bx,
                                 fst_model_me_record(field, bx, by));
  for (k = 0; k < 16; k++)
    fst_model_mem_write_word(slot + PAIR_OFFSET + 4u * (unsigned int)k, fst_model_me_pair_word(k));
  fst_model_pair_field(index, slot, FIELD_VALID);
}

static void write_reg(unsigned int addr, unsigned int data) {
  if (fst_model_reg_write(addr, data, 0xF, -1) != 0) {
    fprintf(stderr, "register write 0x%03x rejected: %s\n", addr, fst_model_last_error());
    exit(1);
  }
}

/* Workspace lines of one frame and its output frames, for an independent check */
static void dump_frame(const char *dump, int index, const sequence_t *seq) {
  static const struct {
    const char *name;
    unsigned int offset;
  } regions[] = {{"luma", 0x000000u}, {"bstat", 0x200000u}, {"smap", 0x220000u},
                 {"frec", 0x224000u}};
  unsigned int luma_pitch = ((unsigned int)seq->width / 2u + 63u) & ~63u;
  unsigned int bstat_pitch = ((unsigned int)seq->width / 8u + 63u) & ~63u;
  unsigned int block_rows = ((unsigned int)seq->height + 15u) / 16u;
  unsigned int sizes[4];
  int region;
  sizes[0] = luma_pitch * (unsigned int)seq->height / 2u;
  sizes[1] = bstat_pitch * block_rows;
  sizes[2] = 64u * block_rows;
  sizes[3] = 128u;
  for (region = 0; region < 4; region++) {
    char path[1024];
    FILE *file;
    unsigned int offset;
    snprintf(path, sizeof path, "%s/in%03d_%s.bin", dump, index, regions[region].name);
    file = fopen(path, "wb");
    if (!file) {
      fprintf(stderr, "cannot write %s\n", path);
      exit(1);
    }
    for (offset = 0; offset < sizes[region]; offset += 64u) {
      unsigned int line[16];
      if (fst_model_expected_line(index, regions[region].offset + offset, line) != 0) {
        fprintf(stderr, "no expected line at 0x%06x\n", regions[region].offset + offset);
        exit(1);
      }
      fwrite(line, 4, 16, file);
    }
    fclose(file);
  }
}

static void dump_output(const char *dump, unsigned int number, const sequence_t *seq,
                        unsigned int seq_a, unsigned int seq_b, unsigned int phase,
                        unsigned int flags) {
  char path[1024];
  FILE *file;
  int y;
  int x;
  snprintf(path, sizeof path, "%s/out%03u.raw", dump, number);
  file = fopen(path, "wb");
  if (!file) {
    fprintf(stderr, "cannot write %s\n", path);
    exit(1);
  }
  for (y = 0; y < seq->height; y++)
    for (x = 0; x < seq->width; x++) {
      unsigned int pix = (unsigned int)fst_model_out_pixel(number, x, y);
      fwrite(&pix, 4, 1, file);
    }
  fclose(file);
  snprintf(path, sizeof path, "%s/records.txt", dump);
  file = fopen(path, number == 0 ? "w" : "a");
  if (file) {
    fprintf(file, "%u %u %u %u %u\n", number, seq_a, seq_b, phase, flags);
    fclose(file);
  }
}

int main(int argc, char **argv) {
  sequence_t seq;
  const char *dir;
  const char *dump = NULL;
  int rate;
  unsigned int mode = 0;
  unsigned int stride;
  int pixels;
  int posted = 0;
  int shown = 0;
  int good = 0;
  double sum = 0.0;
  unsigned int number;
  int estimated = 0;

  if (argc < 3) {
    fprintf(stderr, "usage: %s SEQUENCE_DIR RATE [MODE_POLICY [DUMP_DIR]]\n", argv[0]);
    return 2;
  }
  dir = argv[1];
  rate = atoi(argv[2]);
  if (argc > 3) mode = (unsigned int)atoi(argv[3]);
  if (argc > 4) dump = argv[4];
  if (!load_sequence(dir, rate, &seq)) {
    fprintf(stderr, "%s: no usable %d Hz sequence\n", dir, rate);
    return 2;
  }
  pixels = seq.width * seq.height;
  stride = ((unsigned int)seq.width * 4u + FRAME_STRIDE_ALIGN - 1u) & ~(FRAME_STRIDE_ALIGN - 1u);

  fst_model_init(1, 1, 1, 3840, 2160);
  fst_model_strict_timing(1);
  write_reg(0x024, WS_BASE);
  write_reg(0x080, (unsigned int)seq.width | ((unsigned int)seq.height << 16));
  write_reg(0x084, seq.period);
  write_reg(0x0C4, (128u << 8) | (mode & 7u));
  write_reg(0x008, 1);

  /* every input frame in its own buffer, posted up front */
  for (posted = 0; posted < seq.count; posted++) {
    unsigned int base = BUFFER_BASE + (unsigned int)posted * stride * (unsigned int)seq.height;
    unsigned int *words = load_frame(dir, seq.index[posted], pixels);
    unsigned long long pts = (unsigned long long)seq.index[posted] * (unsigned long long)seq.ticks;
    int y;
    int x;
    base = (base + 63u) & ~63u;
    for (y = 0; y < seq.height; y++)
      for (x = 0; x < seq.width; x++)
        fst_model_mem_write_word(base + (unsigned int)y * stride + 4u * (unsigned int)x,
                                 words[y * seq.width + x]);
    free(words);
    fst_model_queue_level(0);
    write_reg(0x040, base);
    write_reg(0x044, stride);
    write_reg(0x048, (unsigned int)pts);
    write_reg(0x04C, (unsigned int)(pts >> 32));
    write_reg(0x050, 0);
  }

  if (dump) {
    int index;
    for (index = 0; index < seq.count; index++) dump_frame(dump, index, &seq);
  }

  /* output frames up to the last input frame */
  for (number = 0; number < 16u * (unsigned int)seq.frames120 + 16u; number++) {
    unsigned int seq_a;
    unsigned int seq_b;
    unsigned int phase;
    unsigned int flags;
    unsigned int size;
    int a;
    double time;
    int truth;
    unsigned int *true_frame;
    double error = 0.0;
    double psnr;
    int y;
    int x;

    /* pairs up to two past the current A, so whichever pair this frame shows has fields */
    while (estimated < seq.count && estimated <= fst_model_out_a_index() + 2) {
      if (estimated > 0) estimate_pair(estimated, &seq);
      estimated++;
    }
    fst_model_out_start(0xC0, &seq_a, &seq_b, &phase, &flags, &size);
    if (dump) dump_output(dump, number, &seq, seq_a, seq_b, phase, flags);
    a = fst_model_out_a_index();
    if (a >= seq.count - 1) break;
    if (flags & 1u) continue;

    time = seq.index[a] + (seq.index[a + 1] - seq.index[a]) * (phase / 65536.0);
    truth = (int)floor(time + 0.5);
    if (fabs(time - truth) > 1e-3 || phase == 0) continue;
    true_frame = load_frame(dir, truth, pixels);
    for (y = 0; y < seq.height; y++) {
      for (x = 0; x < seq.width; x++) {
        int out = fst_model_out_pixel(number, x, y);
        double diff = (double)fst_model_luma10((unsigned int)out) -
                      (double)fst_model_luma10(true_frame[y * seq.width + x]);
        error += diff * diff;
      }
    }
    free(true_frame);
    error /= pixels;
    psnr = error > 0.0 ? 10.0 * log10(1023.0 * 1023.0 / error) : 99.0;
    printf("output %u: frames %d-%d phase %5u truth %3d luma PSNR %6.2f dB\n", number, a, a + 1,
           phase, truth, psnr);
    sum += psnr;
    shown++;
    if (psnr >= 32.0) good++;
  }
  if (shown == 0) {
    printf("no interpolated frame\n");
    return 1;
  }
  printf("%d interpolated frames, mean %.2f dB, %d at or above 32 dB\n", shown, sum / shown, good);
  return 0;
}
