/* DPI side of the front-end testbench: case files, tvm_fe and the feature scoreboard */

#include <stdint.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "svdpi.h"
#include "tv_regs.h"
#include "tvm_fe.h"

/* Verilator compiles this file as C++ */
#ifdef __cplusplus
extern "C" {
#endif

#define MAX_PARAMS 64
#define MAX_FRAMES 1024
#define MAX_EPOCHS 8
#define MAX_REPORTS 20

struct param {
  char key[64];
  long value;
};

struct expected_frame {
  int epoch;
  uint32_t hop;
  int8_t model[TVM_FE_CHANNELS][TVM_FE_BANDS];
  int8_t seen_value[TVM_FE_CHANNELS][TVM_FE_BANDS];
  uint8_t seen[TVM_FE_CHANNELS][TVM_FE_BANDS];
  tvm_fe_detail detail;
};

static struct param params[MAX_PARAMS];
static int param_count;
static uint32_t *pcm;
static int pcm_count;
static uint32_t table[TVM_FE_TAB_DEPTH];
static int table_length;
static uint32_t random_state = 1;

static tvm_fe *model;
static struct expected_frame frames[MAX_FRAMES];
static int frame_count;
static int epoch;
static int epoch_first_sample[MAX_EPOCHS];
static int samples_in;
static uint32_t frames_since_reset;
static int window_next;
static int window_index;
static int bin_next;
static int errors;
static int reports;
static int window_errors;
static int feature_errors;
static int bin_errors;

long fe_dpi_param_value(const char *key, long fallback);

static void report(const char *text)
{
  errors++;
  if (reports++ < MAX_REPORTS)
    printf("ERROR: %s\n", text);
}

/* Case files */

static char *next_data_line(char *line, int size, FILE *file)
{
  while (fgets(line, size, file)) {
    char *start = line + strspn(line, " \t");
    if (*start == '#' || *start == '/' || *start == '\n' || *start == '\0')
      continue;
    return start;
  }
  return NULL;
}

static int read_words(const char *path, uint32_t *words, int capacity)
{
  FILE *file = fopen(path, "r");
  char line[256];
  char *text;
  int count = 0;

  if (!file)
    return -1;
  while ((text = next_data_line(line, sizeof line, file)) && count < capacity)
    words[count++] = (uint32_t)strtoul(text, NULL, 16);
  fclose(file);
  return count;
}

int fe_dpi_open(const char *path)
{
  char name[1024];
  char line[256];
  char table_name[256] = "";
  char *text;
  char *slash;
  FILE *file;

  snprintf(name, sizeof name, "%s.cfg", path);
  file = fopen(name, "r");
  if (!file) {
    printf("ERROR: cannot open %s\n", name);
    return 1;
  }
  param_count = 0;
  while ((text = next_data_line(line, sizeof line, file))) {
    char key[64];
    char value[256];
    if (sscanf(text, "%63s %255s", key, value) != 2)
      continue;
    if (strcmp(key, "mel_table") == 0) {
      snprintf(table_name, sizeof table_name, "%s", value);
    } else if (param_count < MAX_PARAMS) {
      snprintf(params[param_count].key, sizeof params[param_count].key, "%s", key);
      params[param_count].value = strtol(value, NULL, 0);
      param_count++;
    }
  }
  fclose(file);

  pcm_count = (int)fe_dpi_param_value("samples", 0);
  pcm = (uint32_t *)calloc((size_t)pcm_count + 1, sizeof *pcm);
  snprintf(name, sizeof name, "%s.hex", path);
  if (read_words(name, pcm, pcm_count) != pcm_count) {
    printf("ERROR: %s holds fewer than %d samples\n", name, pcm_count);
    return 1;
  }

  snprintf(name, sizeof name, "%s", path);
  slash = strrchr(name, '/');
  if (slash)
    slash[1] = '\0';
  else
    name[0] = '\0';
  strncat(name, table_name, sizeof name - strlen(name) - 1);
  table_length = read_words(name, table, TVM_FE_TAB_DEPTH);
  if (table_length <= 0) {
    printf("ERROR: cannot read mel table %s\n", name);
    return 1;
  }

  random_state = (uint32_t)fe_dpi_param_value("seed", 1) | 1u;
  model = tvm_fe_new();
  return 0;
}

long fe_dpi_param_value(const char *key, long fallback)
{
  for (int i = 0; i < param_count; i++)
    if (strcmp(params[i].key, key) == 0)
      return params[i].value;
  return fallback;
}

int fe_dpi_param(const char *key, int fallback)
{
  return (int)fe_dpi_param_value(key, fallback);
}

unsigned fe_dpi_pcm(int index)
{
  return index >= 0 && index < pcm_count ? pcm[index] : 0;
}

int fe_dpi_table_length(void)
{
  return table_length;
}

unsigned fe_dpi_table(int index)
{
  return index >= 0 && index < table_length ? table[index] : 0;
}

int fe_dpi_random(int range)
{
  random_state ^= random_state << 13;
  random_state ^= random_state >> 17;
  random_state ^= random_state << 5;
  return range > 0 ? (int)(random_state % (uint32_t)range) : 0;
}

int fe_dpi_header_offset(const char *name)
{
  static const struct {
    const char *name;
    unsigned offset;
  } offsets[] = {
      {"CTRL", TV_REG_CTRL},
      {"PREEMPH", TV_REG_PREEMPH},
      {"HOP", TV_REG_HOP},
      {"MEL_FLOOR", TV_REG_MEL_FLOOR},
      {"MEL_CTRL", TV_REG_MEL_CTRL},
      {"MEL_SCALE", TV_REG_MEL_SCALE},
      {"MEL_TAB_ADDR", TV_REG_MEL_TAB_ADDR},
      {"MEL_TAB_DATA", TV_REG_MEL_TAB_DATA},
  };
  for (size_t i = 0; i < sizeof offsets / sizeof offsets[0]; i++)
    if (strcmp(offsets[i].name, name) == 0)
      return (int)offsets[i].offset;
  return -1;
}

/* Model side */

void fe_dpi_reset(void)
{
  /* Frames the block had not written yet are lost with the reset */
  int kept = 0;
  for (int i = 0; i < frame_count; i++) {
    int complete = 1;
    for (int c = 0; c < TVM_FE_CHANNELS; c++)
      for (int b = 0; b < TVM_FE_BANDS; b++)
        complete &= frames[i].seen[c][b];
    if (complete || frames[i].epoch != epoch)
      frames[kept++] = frames[i];
  }
  frame_count = kept;
  window_next = bin_next = frame_count;
  window_index = 0;

  if (model) {
    if (samples_in > 0 || frames_since_reset > 0) {
      if (epoch + 1 < MAX_EPOCHS)
        epoch++;
      epoch_first_sample[epoch] = samples_in;
    }
    tvm_fe_reset(model);
  }
  frames_since_reset = 0;
}

void fe_dpi_reg_write(unsigned addr, unsigned data)
{
  tvm_fe_write_reg(model, addr, data);
}

unsigned fe_dpi_reg_read(unsigned addr)
{
  return tvm_fe_read_reg(model, addr);
}

void fe_dpi_sample(unsigned tdata)
{
  tvm_fe_frame frame;

  samples_in++;
  if (!tvm_fe_push(model, (int16_t)(tdata & 0xFFFFu), (int16_t)(tdata >> 16), &frame))
    return;
  frames_since_reset++;
  if (frame_count == MAX_FRAMES) {
    report("scoreboard full");
    return;
  }
  struct expected_frame *slot = &frames[frame_count++];
  memset(slot, 0, sizeof *slot);
  slot->epoch = epoch;
  slot->hop = frame.hop;
  memcpy(slot->model, frame.feature, sizeof slot->model);
  slot->detail = *tvm_fe_last_detail(model);
}

/* Window samples on their way into tv_fft */
void fe_dpi_window(int first, int re, int im, int exponent0, int exponent1)
{
  char text[200];

  if (first) {
    if (window_index != 0 && window_index != TVM_FE_WINDOW)
      report("window readout restarted before sample 511");
    window_index = 0;
  }
  if (window_index == TVM_FE_WINDOW) {
    report("window sample past 511");
    return;
  }
  if (window_next >= frame_count) {
    report("window readout of a frame the model has not completed");
    return;
  }
  const tvm_fe_detail *detail = &frames[window_next].detail;
  int i = window_index++;
  if (re != detail->window_re[i] || im != detail->window_im[i] ||
      exponent0 != detail->exponent[0] || exponent1 != detail->exponent[1]) {
    window_errors++;
    snprintf(text, sizeof text,
             "hop %u window sample %d: model %d%+dj exp %d/%d, block %d%+dj exp %d/%d",
             frames[window_next].hop, i, detail->window_re[i], detail->window_im[i],
             detail->exponent[0], detail->exponent[1], re, im, exponent0, exponent1);
    report(text);
  }
  if (window_index == TVM_FE_WINDOW)
    window_next++;
}

/* Split bins on their way into tv_mel */
void fe_dpi_bin(int k, int re0, int im0, int re1, int im1, int exponent0, int exponent1)
{
  char text[240];

  if (bin_next >= frame_count) {
    report("bin of a frame the model has not completed");
    return;
  }
  const tvm_fe_detail *detail = &frames[bin_next].detail;
  if (k < 0 || k >= TVM_FE_BINS) {
    report("bin index out of range");
    return;
  }
  if (re0 != detail->bin_re[0][k] || im0 != detail->bin_im[0][k] || re1 != detail->bin_re[1][k] ||
      im1 != detail->bin_im[1][k] || exponent0 != detail->exponent[0] ||
      exponent1 != detail->exponent[1]) {
    bin_errors++;
    snprintf(text, sizeof text,
             "hop %u bin %d: model %d%+dj %d%+dj exp %d/%d, block %d%+dj %d%+dj exp %d/%d",
             frames[bin_next].hop, k, detail->bin_re[0][k], detail->bin_im[0][k],
             detail->bin_re[1][k], detail->bin_im[1][k], detail->exponent[0],
             detail->exponent[1], re0, im0, re1, im1, exponent0, exponent1);
    report(text);
  }
  if (k == TVM_FE_BINS - 1)
    bin_next++;
}

void fe_dpi_feature(int chan, int band, unsigned hop, int value)
{
  char text[200];

  if (chan < 0 || chan >= TVM_FE_CHANNELS || band < 0 || band >= TVM_FE_BANDS) {
    snprintf(text, sizeof text, "feature write to channel %d band %d", chan, band);
    report(text);
    return;
  }
  for (int i = frame_count - 1; i >= 0; i--) {
    struct expected_frame *frame = &frames[i];
    if (frame->epoch != epoch || frame->hop != hop)
      continue;
    if (frame->seen[chan][band]) {
      snprintf(text, sizeof text, "hop %u channel %d band %d written twice", hop, chan, band);
      report(text);
    }
    frame->seen[chan][band] = 1;
    frame->seen_value[chan][band] = (int8_t)value;
    if (frame->model[chan][band] != value) {
      feature_errors++;
      snprintf(text, sizeof text, "hop %u channel %d band %d: model %d, block %d", hop, chan,
               band, frame->model[chan][band], value);
      report(text);
    }
    return;
  }
  snprintf(text, sizeof text, "hop %u channel %d band %d written (%d) before the model has it",
           hop, chan, band, value);
  report(text);
}

int fe_dpi_pending(void)
{
  int missing = 0;
  for (int i = 0; i < frame_count; i++)
    if (frames[i].epoch == epoch)
      for (int c = 0; c < TVM_FE_CHANNELS; c++)
        for (int b = 0; b < TVM_FE_BANDS; b++)
          missing += !frames[i].seen[c][b];
  return missing;
}

unsigned fe_dpi_frames(void)
{
  return frames_since_reset;
}

int fe_dpi_finish(const char *dump_path)
{
  if (fe_dpi_pending() > 0) {
    printf("ERROR: %d feature bytes of the model's frames never written\n", fe_dpi_pending());
    errors++;
  }

  if (dump_path && dump_path[0]) {
    FILE *dump = fopen(dump_path, "w");
    if (!dump) {
      report("cannot write the feature dump");
    } else {
      int last_epoch = -1;
      for (int i = 0; i < frame_count; i++) {
        const struct expected_frame *frame = &frames[i];
        if (frame->epoch != last_epoch) {
          last_epoch = frame->epoch;
          fprintf(dump, "epoch %d %d\n", last_epoch, epoch_first_sample[last_epoch]);
        }
        fprintf(dump, "%u", frame->hop);
        for (int c = 0; c < TVM_FE_CHANNELS; c++)
          for (int b = 0; b < TVM_FE_BANDS; b++)
            fprintf(dump, " %d", frame->seen_value[c][b]);
        fprintf(dump, "\n");
      }
      fclose(dump);
    }
  }

  if (reports > MAX_REPORTS)
    printf("%d further errors not shown\n", reports - MAX_REPORTS);
  for (int i = 0; i < frame_count; i++) {
    int wrong = 0, worst = 0;
    for (int c = 0; c < TVM_FE_CHANNELS; c++)
      for (int b = 0; b < TVM_FE_BANDS; b++) {
        int difference = abs(frames[i].seen_value[c][b] - frames[i].model[c][b]);
        if (frames[i].seen[c][b] && difference) {
          wrong++;
          worst = difference > worst ? difference : worst;
        }
      }
    if (wrong)
      printf("epoch %d hop %u: %d of 80 features differ, by up to %d\n", frames[i].epoch,
             frames[i].hop, wrong, worst);
  }
  printf("frames %d, wrong window samples %d, wrong bins %d, wrong features %d\n", frame_count,
         window_errors, bin_errors, feature_errors);
  tvm_fe_free(model);
  model = NULL;
  return errors;
}

#ifdef __cplusplus
}
#endif
