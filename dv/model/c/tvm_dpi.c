/* DPI-C glue between the top-level testbench and the engine model */
#include <stdarg.h>
#include <stddef.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "svdpi.h"
#include "tv_regs.h"
#include "tvm_eng.h"
#ifdef TVM_DPI_FE
#include "tvm_fe.h"
#endif

#ifdef __cplusplus
extern "C" {
#endif

#define IMAGES 16
#define RUNS_PER_HOP 2
#define HOPS_KEPT 4096
#define REPORT_LIMIT 20
#define STREAM_RECORD 1024

typedef struct {
  uint8_t *bytes;
  size_t size;
  char path[256];
  tvm_eng_model *model;
  int status;
} image_entry;

typedef struct {
  int image;   /* -1 when unbound */
  int chan;
} binding;

typedef struct {
  int model, image, chan, aborted;
  int stream_bad;             /* stops after the layer with a stream error */
  int stream;                 /* streaming model: one copy word, its own stream state */
  int base[2];                /* first word of the model's region in each buffer */
  int zero_skip;
  uint32_t hop;
  const tvm_eng_model *eng;
  tvm_eng_result *result;
  tvm_eng_result *dry;        /* term passes, computed before the copy arrives */

  int copy_words, copy_expected;
  uint8_t copy[TVM_ENG_WORDS][TVM_ENG_WORD_BYTES];
  int computed;

  int write_layer, write_index;
  int term_layer, term_pass, term_index;
  tvm_eng_term *list;         /* terms of the pass under check, from its mask */
  int list_count, list_capacity, list_layer, list_pass;
  int logit_index;
  int8_t rtl_logits[TVM_ENG_MAX_CLASSES];
  int decided;

  uint64_t retired;
  int retire_layer;
  uint64_t layer_retired[TVM_ENG_MAX_LAYERS];
  long long first_retire[TVM_ENG_MAX_LAYERS], last_retire[TVM_ENG_MAX_LAYERS];
  long long last_write[TVM_ENG_MAX_LAYERS];
  long long first_cycle, last_cycle;
} model_run;

static image_entry images[IMAGES];
static binding bound[TVM_ENG_MODELS], pending[TVM_ENG_MODELS];
static int pending_valid[TVM_ENG_MODELS];
static uint32_t pending_hop[TVM_ENG_MODELS];
static tvm_eng_det det;

static model_run runs[RUNS_PER_HOP];
static int run_count, copy_run, write_run, term_run, logit_run, retire_run;
static uint32_t current_hop;
static int hop_active, bound_mask;
static int zero_skip = 1;
static int det_model = -1, det_expected_events;

static int layer_done(model_run *run);

/* A run is finished with its writes once they are all in. A streaming hop can owe none. */
static int writes_done(model_run *run)
{
  return run->computed && (run->aborted || layer_done(run));
}

/* Stream state per model position, restarted as the block restarts it */
static tvm_eng_stream streams[TVM_ENG_MODELS];
static int stream_live[TVM_ENG_MODELS], restart_due[TVM_ENG_MODELS];
static long long last_hop = -1;
static int bind_refusals, stream_checks, warm_decisions;

/* Event FIFO, kept in cycle order from the block's arrival and pop pulses. An
   arrival is stored as a placeholder and gets its event when the decision ends. */
typedef struct {
  int resolved, decision, index;
  tvm_eng_event event;
} fifo_entry;

static fifo_entry fifo[TVM_ENG_EVENT_DEPTH];
static int fifo_head, fifo_count, fifo_dropped;
static int decision_seq, decision_arrivals;

static int8_t ring[2][HOPS_KEPT][TVM_ENG_BANDS];
static uint8_t ring_written[2][HOPS_KEPT];

static int errors, feature_errors, aborted_runs, stream_runs, stream_overlaps;
static int fe_check;

/* Cover counts */
static struct {
  long lone_eop, empty_first, empty_eop, minus8, dense_two_digit, passes, terms, writes, copies;
  long dead_passes, all_dead_passes, dense_all_dead, undecoded_passes;
  long gru_passes[TVM_ENG_GRU_PASSES], fc8_passes;
  tvm_eng_gru_cover gru;
} cover;
static int reported;
static int runs_checked;
static FILE *dump, *scores;
static int off_transitions, refractory_holds;

static void error(const char *format, ...)
{
  errors++;
  if (reported++ >= REPORT_LIMIT)
    return;
  va_list args;
  va_start(args, format);
  printf("ERROR model: ");
  vprintf(format, args);
  printf("\n");
  va_end(args);
}

static void bits_to_bytes(const svBitVecVal *data, uint8_t *bytes, int count)
{
  for (int b = 0; b < count; b++)
    bytes[b] = (uint8_t)(data[b / 4] >> (8 * (b % 4)));
}

/* Images */

int tvm_dpi_image_load(int id, const char *path)
{
  if (id < 0 || id >= IMAGES)
    return -1;
  FILE *file = fopen(path, "rb");
  if (!file) {
    error("cannot open image %s", path);
    return -1;
  }
  image_entry *entry = &images[id];
  free(entry->bytes);
  entry->bytes = (uint8_t *)malloc(TVM_ENG_IMAGE_MAX + 8);
  entry->size = fread(entry->bytes, 1, TVM_ENG_IMAGE_MAX + 8, file);
  fclose(file);
  snprintf(entry->path, sizeof entry->path, "%s", path);
  if (!entry->model)
    entry->model = (tvm_eng_model *)malloc(sizeof(tvm_eng_model));
  else
    tvm_eng_free(entry->model);
  entry->status = tvm_eng_parse(entry->model, entry->bytes, entry->size);
  if (tvm_eng_check_crc(entry->bytes, entry->size) || entry->status)
    printf("NOTE model: image %s does not pass the checks (%s)\n", path, entry->model->error);
  return (int)entry->size;
}

/* First layer of an image whose weight stream fails, -1 for none */
int tvm_dpi_image_stream_layer(int id)
{
  if (id < 0 || id >= IMAGES || !images[id].model || images[id].status)
    return -1;
  return images[id].model->stream_layer;
}

int tvm_dpi_image_byte(int id, int index)
{
  if (id < 0 || id >= IMAGES || !images[id].bytes || index < 0 || (size_t)index >= images[id].size)
    return 0;
  return images[id].bytes[index];
}

/* The model's verdict on an image: 0, or the error code its checks give */
int tvm_dpi_image_status(int id)
{
  if (id < 0 || id >= IMAGES || !images[id].bytes)
    return -1;
  return images[id].status;
}

/* Flip one bit of a loaded image in memory only, for CRC tests */
void tvm_dpi_image_corrupt(int id, int index)
{
  if (id >= 0 && id < IMAGES && images[id].bytes && (size_t)index < images[id].size)
    images[id].bytes[index] ^= 0x40;
}

/* Descriptors, built with the register header's helpers */

static void put_desc(tv_desc_t desc, svBitVecVal *words)
{
  for (int k = 0; k < 4; k++)
    words[k] = desc.word[k];
}

void tvm_dpi_desc_load(int slot, int src, int bytes, int irq, svBitVecVal *words)
{
  put_desc(tv_desc_load((unsigned)slot, (uint32_t)src, (uint32_t)bytes, irq), words);
}

void tvm_dpi_desc_bind(int model, int slot, int chan, int replace, int at_hop, int irq,
                       svBitVecVal *words)
{
  put_desc(tv_desc_bind((unsigned)model, (unsigned)slot, (unsigned)chan, replace,
                        (uint32_t)at_hop, irq),
           words);
}

void tvm_dpi_desc_thresh(int model, int cls, int on, int off, int refractory, int irq,
                         svBitVecVal *words)
{
  put_desc(tv_desc_thresh((unsigned)model, (unsigned)cls, (unsigned)on, (unsigned)off,
                          (unsigned)refractory, irq),
           words);
}

/* Control mirror */

void tvm_dpi_reset(void)
{
  for (int m = 0; m < TVM_ENG_MODELS; m++) {
    bound[m].image = -1;
    pending_valid[m] = 0;
  }
  tvm_eng_det_reset(&det);
  for (int r = 0; r < RUNS_PER_HOP; r++) {
    tvm_eng_result_free(runs[r].result);
    tvm_eng_result_free(runs[r].dry);
    free(runs[r].list);
    runs[r].result = runs[r].dry = NULL;
    runs[r].list = NULL;
  }
  run_count = copy_run = write_run = term_run = logit_run = retire_run = 0;
  hop_active = 0;
  zero_skip = 1;
  det_model = -1;
  fifo_head = fifo_count = fifo_dropped = 0;
  memset(ring_written, 0, sizeof ring_written);
  for (int m = 0; m < TVM_ENG_MODELS; m++) {
    if (stream_live[m])
      tvm_eng_stream_free(&streams[m]);
    stream_live[m] = restart_due[m] = 0;
  }
  last_hop = -1;
}

static const tvm_eng_model *bound_model(int m)
{
  return bound[m].image < 0 ? NULL : images[bound[m].image].model;
}

static int streaming(int m)
{
  const tvm_eng_model *model = bound_model(m);
  return model && model->stream;
}

/* A fresh stream for whatever position m is now bound to */
static void start_stream(int m)
{
  if (stream_live[m])
    tvm_eng_stream_free(&streams[m]);
  stream_live[m] = streaming(m) && bound_model(m)->header_ok;
  if (stream_live[m])
    tvm_eng_stream_init(&streams[m], bound_model(m), STREAM_RECORD);
}

/* Region bases: streaming rings of position 0 from word 0, of position 1 down from the top,
   and full planes above position 0's rings */
static void region_bases(int m, int base[2])
{
  const tvm_eng_model *model = bound_model(m);
  for (int b = 0; b < 2; b++) {
    if (model->stream)
      base[b] = m == 0 ? 0 : TVM_ENG_WORDS - model->foot[b];
    else
      base[b] = m == 1 && streaming(0) ? bound_model(0)->foot[b] : 0;
  }
}

void tvm_dpi_bind(int model, int image, int chan, int at_hop)
{
  pending[model].image = image;
  pending[model].chan = chan;
  pending_hop[model] = (uint32_t)at_hop;
  pending_valid[model] = 1;
}

void tvm_dpi_thresh(int model, int cls, int on, int off, int refractory)
{
  tvm_eng_det_thresh(&det, model, cls, on, off, refractory);
}

void tvm_dpi_det_cfg(int value) { det.det_cfg = (uint32_t)value; }

/* CTRL.ZERO_SKIP as last written. Like the block, a run samples it at its hop start, and a
   reset sets it again. */
void tvm_dpi_set_zero_skip(int on) { zero_skip = on != 0; }

/* Feature rings, from the feature write observation point */

void tvm_dpi_feature(int chan, int band, int hop, int value)
{
  if (band < 0 || band >= TVM_ENG_BANDS) {
    error("feature write to band %d", band);
    return;
  }
  ring[chan & 1][hop % HOPS_KEPT][band] = (int8_t)value;
  ring_written[chan & 1][hop % HOPS_KEPT] = 1;
}

static void ring_map(int chan, uint32_t hop, int8_t map[TVM_ENG_BANDS][TVM_ENG_FRAMES])
{
  memset(map, 0, TVM_ENG_BANDS * TVM_ENG_FRAMES);
  for (int x = 0; x < TVM_ENG_FRAMES; x++) {
    int64_t frame = (int64_t)hop - (TVM_ENG_FRAMES - 1) + x;
    if (frame < 0 || !ring_written[chan][frame % HOPS_KEPT])
      continue;
    for (int band = 0; band < TVM_ENG_BANDS; band++)
      map[band][x] = ring[chan][frame % HOPS_KEPT][band];
  }
}

/* Front-end model, when it is built in */

#ifdef TVM_DPI_FE
static tvm_fe *fe;
static int8_t fe_ring[2][HOPS_KEPT][TVM_ENG_BANDS];
static uint8_t fe_written[2][HOPS_KEPT];

static void fe_ring_map(int chan, uint32_t hop, int8_t map[TVM_ENG_BANDS][TVM_ENG_FRAMES])
{
  memset(map, 0, TVM_ENG_BANDS * TVM_ENG_FRAMES);
  for (int x = 0; x < TVM_ENG_FRAMES; x++) {
    int64_t frame = (int64_t)hop - (TVM_ENG_FRAMES - 1) + x;
    if (frame < 0 || !fe_written[chan][frame % HOPS_KEPT])
      continue;
    for (int band = 0; band < TVM_ENG_BANDS; band++)
      map[band][x] = fe_ring[chan][frame % HOPS_KEPT][band];
  }
}
#endif

void tvm_dpi_fe_check(int on) { fe_check = on; }

int tvm_dpi_fe_present(void)
{
#ifdef TVM_DPI_FE
  return 1;
#else
  return 0;
#endif
}

void tvm_dpi_fe_reset(void)
{
#ifdef TVM_DPI_FE
  if (!fe)
    fe = tvm_fe_new();
  tvm_fe_reset(fe);
  memset(fe_written, 0, sizeof fe_written);
#endif
}

void tvm_dpi_fe_reg(int offset, int value)
{
#ifdef TVM_DPI_FE
  if (!fe)
    tvm_dpi_fe_reset();
  tvm_fe_write_reg(fe, (uint32_t)offset, (uint32_t)value);
#else
  (void)offset;
  (void)value;
#endif
}

void tvm_dpi_pcm(int ch0, int ch1)
{
#ifdef TVM_DPI_FE
  tvm_fe_frame frame;
  if (!fe)
    tvm_dpi_fe_reset();
  if (tvm_fe_push(fe, (int16_t)ch0, (int16_t)ch1, &frame))
    for (int c = 0; c < 2; c++) {
      memcpy(fe_ring[c][frame.hop % HOPS_KEPT], frame.feature[c], TVM_ENG_BANDS);
      fe_written[c][frame.hop % HOPS_KEPT] = 1;
    }
#else
  (void)ch0;
  (void)ch1;
#endif
}

/* Hop start: apply due binds and queue the runs */

int tvm_dpi_hop_start(int hop)
{
  while (write_run < run_count && (runs[write_run].aborted || writes_done(&runs[write_run])))
    write_run++;
  if (run_count && write_run < run_count)
    error("hop %d starts while hop %u still has %d unchecked runs", hop, current_hop,
          run_count - write_run);
  current_hop = (uint32_t)hop;

  /* A skipped frame was an overrun, and every bound stream restarts. So does a stream that
     stopped on MODEL_BAD or STREAM_BAD in the previous hop. */
  int overrun = last_hop >= 0 && (long long)(uint32_t)hop > last_hop + 1;
  last_hop = (uint32_t)hop;
  for (int m = 0; m < TVM_ENG_MODELS; m++) {
    if (streaming(m) && (overrun || restart_due[m])) {
      if (stream_live[m])
        tvm_eng_stream_restart(&streams[m]);
      tvm_eng_det_clear(&det, m);
    }
    restart_due[m] = 0;
  }

  /* due binds, model 0 first, each against the other position's binding at that point */
  for (int m = 0; m < TVM_ENG_MODELS; m++)
    if (pending_valid[m] && (uint32_t)hop >= pending_hop[m]) {
      pending_valid[m] = 0;
      if (pending[m].image >= 0 && bound[1 - m].image >= 0 &&
          !tvm_eng_fits(images[pending[m].image].model, bound_model(1 - m))) {
        bind_refusals++;
        continue;
      }
      bound[m] = pending[m];
      tvm_eng_det_clear(&det, m);
      start_stream(m);
    }

  for (int r = 0; r < RUNS_PER_HOP; r++) {
    tvm_eng_result_free(runs[r].result);
    tvm_eng_result_free(runs[r].dry);
    free(runs[r].list);
  }
  memset(runs, 0, sizeof runs);
  run_count = copy_run = write_run = term_run = logit_run = retire_run = 0;
  bound_mask = 0;
  for (int m = 0; m < TVM_ENG_MODELS; m++) {
    if (bound[m].image < 0)
      continue;
    bound_mask |= 1 << m;
    image_entry *entry = &images[bound[m].image];
    if (!entry->model->header_ok) {
      aborted_runs++;
      continue;
    }
    model_run *run = &runs[run_count++];
    run->model = m;
    run->image = bound[m].image;
    run->chan = bound[m].chan;
    run->hop = (uint32_t)hop;
    run->eng = entry->model;
    run->copy_expected = tvm_eng_plane_words(entry->model, entry->model->ly0, entry->model->lx0);
    run->dry = tvm_eng_result_new();
    run->zero_skip = run->dry->zero_skip = zero_skip;
    run->list_layer = -1;
    run->aborted = entry->status != TVM_ENG_OK;
    aborted_runs += run->aborted;
    run->stream = entry->model->stream;
    region_bases(m, run->base);
    if (run->stream) {
      /* the copy waits for layer 0's check, so a model that fails there copies nothing */
      run->copy_expected = entry->model->checked > 0 ? 1 + entry->model->layer[0].ring_bitmap : 0;
      run->computed = !run->copy_expected;
      if (!run->aborted)
        tvm_eng_stream_hop(entry->model, &streams[m], NULL, run->base, run->dry);
      run->stream_bad = !run->aborted && run->dry->stream_layer >= 0;
      restart_due[m] = run->aborted || run->stream_bad;
    } else {
      /* The masks of layer 0 are due before the copy is complete, so the plan runs on the
         frames already in the feature rings, which the copy must match. */
      run->stream_bad = !run->aborted && entry->model->stream_layer >= 0;
      int8_t map[TVM_ENG_BANDS][TVM_ENG_FRAMES];
      ring_map(run->chan, run->hop, map);
      if (!run->aborted)
        tvm_eng_run(entry->model, map, run->dry);
    }
    stream_runs += run->stream_bad;
    run->first_cycle = -1;
  }
  hop_active = 1;
  return bound_mask;
}

/* A model whose header fails is still bound, it only runs nothing */
void tvm_dpi_check_bound(int rtl_bound)
{
  if (bound_mask != rtl_bound)
    error("hop %u: block has models 0x%x bound, want 0x%x", current_hop, rtl_bound, bound_mask);
}

/* Feature copy into buffer 0 */

static void stream_copy_word(model_run *run, int word, const svBitVecVal *data)
{
  uint8_t bytes[TVM_ENG_WORD_BYTES];
  int8_t frame[TVM_ENG_BANDS];
  bits_to_bytes(data, bytes, TVM_ENG_WORD_BYTES);
  uint32_t slot = run->hop % HOPS_KEPT;
  for (int band = 0; band < TVM_ENG_BANDS; band++)
    frame[band] = ring_written[run->chan][slot] ? ring[run->chan][slot][band] : 0;
  int index = run->copy_words++;
  run->computed = 1;

  if (index == 0) {
#ifdef TVM_DPI_FE
    if (fe_check && memcmp(frame, fe_ring[run->chan][slot], TVM_ENG_BANDS)) {
      feature_errors++;
      error("hop %u model %d: the newest frame differs from the front-end model", run->hop,
            run->model);
    }
#endif
    if (!run->aborted) {
      run->result = tvm_eng_result_new();
      run->result->zero_skip = run->zero_skip;
      tvm_eng_stream_hop(run->eng, &streams[run->model], frame, run->base, run->result);
      if (dump) {
        fprintf(dump, "%u %d %s %u ", run->hop, run->model, images[run->image].path,
                run->result->stream_hop);
        for (int band = 0; band < TVM_ENG_BANDS; band++)
          fprintf(dump, "%02x", (uint8_t)frame[band]);
        if (!run->result->has_logits)
          fprintf(dump, " -");
        for (int c = 0; run->result->has_logits && c < run->result->n_classes; c++)
          fprintf(dump, "%c%d", c ? ',' : ' ', run->result->logits[c]);
        fprintf(dump, "\n");
      }
    }
  }

  /* A model whose later layer fails its checks still copies into layer 0's ring. Its stream
     restarts at the next hop, so only the copy itself is checked. */
  int want_word;
  uint8_t want[2][TVM_ENG_WORD_BYTES];
  memset(want, 0, sizeof want);
  if (run->aborted) {
    const tvm_eng_layer *first = &run->eng->layer[0];
    int rows = run->eng->sub_rows, mask = (1 << run->eng->ly0) - 1;
    want_word = run->base[first->ring_buf] + first->ring_base +
                streams[run->model].ring[0].write * first->ring_words;
    for (int y = 0; y < TVM_ENG_BANDS; y++)
      want[0][(y & mask) * rows + (y >> run->eng->ly0)] = (uint8_t)frame[y];
    tvm_eng_step_bitmap(want[0], TVM_ENG_BANDS, 0, 1, want[1]);
  } else {
    want_word = run->result->copy_word;
    memcpy(want[0], run->result->copy_data, TVM_ENG_WORD_BYTES);
    memcpy(want[1], run->result->copy_bitmap, TVM_ENG_WORD_BYTES);
  }
  if (word != want_word + index)
    error("hop %u model %d: copy to word %d, want %d", run->hop, run->model, word,
          want_word + index);
  if (memcmp(bytes, want[index], TVM_ENG_WORD_BYTES)) {
    int k = 0;
    while (bytes[k] == want[index][k])
      k++;
    error("hop %u model %d: copy %s byte %d is 0x%02x, want 0x%02x", run->hop, run->model,
          index ? "bitmap" : "step", k, bytes[k], want[index][k]);
  }
  if (run->copy_words < run->copy_expected)
    return;
  cover.copies++;
  copy_run++;
  if (run->aborted)
    return;

  /* the stream against the model's own full-mode run of the causal network, at every hop
     early in a stream and every 32 hops after that */
  tvm_eng_stream *stream = &streams[run->model];
  if (stream->frames <= 32 || stream->frames % 32 == 0) {
    char message[200];
    int mismatches = tvm_eng_stream_check(run->eng, stream, message, sizeof message);
    stream_checks++;
    if (mismatches)
      error("hop %u model %d: stream differs from full mode in %d places (%s)", run->hop,
            run->model, mismatches, message);
  }
}

void tvm_dpi_copy_word(int word, const svBitVecVal *data)
{
  while (copy_run < run_count && runs[copy_run].copy_expected == 0)
    copy_run++;
  if (copy_run >= run_count) {
    error("copy write to word %d with no model due", word);
    return;
  }
  model_run *run = &runs[copy_run];
  while (write_run < copy_run && writes_done(&runs[write_run]))
    write_run++;
  if (run->copy_words == 0 && write_run < copy_run)
    error("hop %u model %d: copy starts while model %d still has layer %d write %d to come",
          run->hop, run->model, runs[write_run].model, runs[write_run].write_layer,
          runs[write_run].write_index);
  if (run->stream) {
    stream_copy_word(run, word, data);
    return;
  }
  word -= run->base[0];
  if (word < 0 || word >= run->copy_expected) {
    error("model %d: copy write to word %d of %d", run->model, word, run->copy_expected);
    return;
  }
  bits_to_bytes(data, run->copy[word], TVM_ENG_WORD_BYTES);
  if (++run->copy_words < run->copy_expected)
    return;

  int8_t map[TVM_ENG_BANDS][TVM_ENG_FRAMES], expected[TVM_ENG_BANDS][TVM_ENG_FRAMES];
  tvm_eng_words_to_plane(run->eng, run->eng->ly0, run->eng->lx0, &run->copy[0][0], &map[0][0]);
  ring_map(run->chan, run->hop, expected);
  int differ = 0;
  for (int band = 0; band < TVM_ENG_BANDS; band++)
    for (int x = 0; x < TVM_ENG_FRAMES; x++)
      differ += map[band][x] != expected[band][x];
  if (differ)
    error("hop %u model %d: %d copied feature bytes differ from the ring writes (e.g. band 0 "
          "frame 63: %d, want %d)",
          run->hop, run->model, differ, map[0][63], expected[0][63]);

  /* sub-plane tails */
  const uint8_t *copied = &run->copy[0][0];
  int sub_bytes = run->eng->sub_rows * run->eng->pitch;
  int sub_span = run->eng->sub_words * TVM_ENG_WORD_BYTES;
  int tail = 0;
  for (int sp = 0; sp < run->copy_expected / run->eng->sub_words; sp++)
    for (int b = sub_bytes; b < sub_span; b++)
      tail += copied[sp * sub_span + b] != 0;
  if (tail)
    error("hop %u model %d: %d copied tail bytes are not 0", run->hop, run->model, tail);

#ifdef TVM_DPI_FE
  if (fe_check)
    fe_ring_map(run->chan, run->hop, expected);
  else
    memcpy(expected, map, sizeof expected);
  differ = 0;
  for (int band = 0; band < TVM_ENG_BANDS; band++)
    for (int x = 0; x < TVM_ENG_FRAMES; x++)
      differ += map[band][x] != expected[band][x];
  if (differ) {
    feature_errors++;
    error("hop %u model %d: %d copied feature bytes differ from the front-end model (band 0 "
          "frame 63: %d, want %d)",
          run->hop, run->model, differ, map[0][63], expected[0][63]);
  }
#endif

  run->computed = 1;
  cover.copies++;
  if (run->aborted) {
    copy_run++;
    return;
  }
  run->result = tvm_eng_result_new();
  run->result->zero_skip = run->zero_skip;
  tvm_eng_run(run->eng, map, run->result);
  if (dump && !run->stream_bad) {
    fprintf(dump, "%u %d %s ", run->hop, run->model, images[run->image].path);
    for (int band = 0; band < TVM_ENG_BANDS; band++)
      for (int x = 0; x < TVM_ENG_FRAMES; x++)
        fprintf(dump, "%02x", (uint8_t)map[band][x]);
    fprintf(dump, " ");
    for (int c = 0; c < run->result->n_classes; c++)
      fprintf(dump, "%d%s", run->result->logits[c], c + 1 < run->result->n_classes ? "," : "\n");
  }
  copy_run++;
}

/* Layer outputs */

/* A run that stops at a stream error owes the writes up to its failing layer only */
static int layer_done(model_run *run)
{
  while (run->write_layer < run->result->n_layers &&
         run->write_index >= run->result->layer[run->write_layer].words) {
    run->write_layer++;
    run->write_index = 0;
  }
  return run->write_layer >= run->result->n_layers;
}

void tvm_dpi_post_write(int buf, int word, const svBitVecVal *data, long long cycle)
{
  while (write_run < run_count && (runs[write_run].aborted || writes_done(&runs[write_run])))
    write_run++;
  if (write_run >= run_count) {
    error("post write buf %d word %d with no model run owing one", buf, word);
    return;
  }
  if (!runs[write_run].computed) {
    error("post write buf %d word %d before its model's copy completed", buf, word);
    return;
  }
  model_run *run = &runs[write_run];
  /* layers of a streaming hop that did not run owe no writes */
  layer_done(run);
  const tvm_eng_layer_out *out = &run->result->layer[run->write_layer];
  uint8_t bytes[TVM_ENG_WORD_BYTES];
  bits_to_bytes(data, bytes, TVM_ENG_WORD_BYTES);
  int k = run->write_index;

  if (buf != out->buf)
    error("hop %u model %d layer %d: write %d to buffer %d, want %d", run->hop, run->model,
          run->write_layer, k, buf, out->buf);
  int want = out->word[k] + (run->stream ? 0 : run->base[out->buf]);
  if (word != want) {
    error("hop %u model %d layer %d: write %d to word %d, want word %d", run->hop, run->model,
          run->write_layer, k, word, want);
  } else if (memcmp(bytes, out->data[k], TVM_ENG_WORD_BYTES)) {
    int lane = 0;
    while (bytes[lane] == out->data[k][lane])
      lane++;
    error("hop %u model %d layer %d word %d: lane %d is %d, want %d", run->hop, run->model,
          run->write_layer, word, lane, (int8_t)bytes[lane], (int8_t)out->data[k][lane]);
  }
  run->last_write[run->write_layer] = cycle;
  run->write_index++;
  cover.writes++;
  if (layer_done(run)) {
    runs_checked++;
    write_run++;
  }
}

/* Term stream, checked against the pass of the current layer */

/* The run's own result once the copy is in, else the plan. Streaming layers take their masks
   from the ring, and none of them starts before the copy. */
static const tvm_eng_result *plan_of(const model_run *run)
{
  return run->result ? run->result : run->dry;
}

static const tvm_eng_layer_out *next_pass_layer(model_run *run)
{
  if (run->aborted)
    return NULL;
  while (run->term_layer < run->dry->n_layers) {
    const tvm_eng_layer_out *out = &run->dry->layer[run->term_layer];
    if (out->pass && run->term_pass < out->passes)
      return out;
    run->term_layer++;
    run->term_pass = 0;
    run->term_index = 0;
  }
  return NULL;
}

/* Terms of the pass under check, built from the pass's mask when its first entry arrives */
static void build_pass(model_run *run, const tvm_eng_layer_out *out)
{
  if (run->list_layer == run->term_layer && run->list_pass == run->term_pass)
    return;
  const tvm_eng_layer *layer = &run->eng->layer[run->term_layer];
  const tvm_eng_layer_out *masks = &plan_of(run)->layer[run->term_layer];
  const uint64_t *dead = masks->dead ? masks->dead[run->term_pass] : NULL;
  if (run->list_capacity < out->pass_terms) {
    free(run->list);
    run->list = (tvm_eng_term *)malloc(sizeof(tvm_eng_term) * (size_t)out->pass_terms);
    run->list_capacity = out->pass_terms;
  }
  run->list_count = tvm_eng_pass_terms_at(layer, run->term_pass, dead, run->list);
  run->list_layer = run->term_layer;
  run->list_pass = run->term_pass;

  int gru = layer->kind == TVM_ENG_KIND_GRU;
  int inputs = gru ? layer->in_ch + layer->out_ch : layer->in_ch;
  int dead_inputs = 0;
  for (int c = 0; dead && c < inputs; c++)
    dead_inputs += (int)((dead[c >> 6] >> (c & 63)) & 1);
  cover.dead_passes += dead_inputs > 0;
  cover.all_dead_passes += dead_inputs == inputs;
  cover.undecoded_passes += dead_inputs == inputs && run->term_pass > 0 &&
                            layer->kind != TVM_ENG_KIND_FC && !gru;
  cover.dense_all_dead += dead_inputs == inputs && (layer->kind == TVM_ENG_KIND_FC || gru);
  if (gru)
    cover.gru_passes[run->term_pass]++;
  cover.fc8_passes += layer->kind == TVM_ENG_KIND_FC && layer->w8;
}

/* 3-bit lane shift of a dense term, lane l in bits 3l+2:3l */
static int lane_shift_of(const svBitVecVal *shifts, int lane)
{
  int bit = 3 * lane;
  uint64_t pair = (uint64_t)shifts[bit / 32];
  if (bit / 32 + 1 < 6)
    pair |= (uint64_t)shifts[bit / 32 + 1] << 32;
  return (int)((pair >> (bit % 32)) & 7);
}

/* h flags a dense element of h rather than x */
void tvm_dpi_term(int eop, int neg, int shift, int first, int last, int oc, int ic, int tap,
                  int empty, int dense, const svBitVecVal *lane_nz, const svBitVecVal *lane_neg,
                  const svBitVecVal *lane_shift, int h)
{
  while (term_run < run_count && !next_pass_layer(&runs[term_run]))
    term_run++;
  if (term_run >= run_count) {
    error("term with no pass due (eop %d oc %d)", eop, oc);
    return;
  }
  model_run *run = &runs[term_run];
  const tvm_eng_layer_out *out = next_pass_layer(run);
  build_pass(run, out);
  const tvm_eng_term *t = &run->list[run->term_index];
  int bad = eop != t->eop;
  if (!bad && !eop) {
    bad |= first != t->first || last != t->last || oc != t->oc || dense != t->dense;
    bad |= ic != t->ic;
    if (dense)
      bad |= h != t->h;
    if (t->first)
      bad |= empty != t->empty;
    if (dense) {
      uint64_t nz = (uint64_t)lane_nz[0] | ((uint64_t)lane_nz[1] << 32);
      uint64_t ng = (uint64_t)lane_neg[0] | ((uint64_t)lane_neg[1] << 32);
      bad |= nz != t->lane_nz || (ng & nz) != t->lane_neg;
      for (int lane = 0; lane < TVM_ENG_LANES; lane++)
        if ((nz >> lane) & 1)
          bad |= lane_shift_of(lane_shift, lane) != t->lane_shift[lane];
    } else {
      bad |= neg != t->neg || shift != t->shift || tap != t->tap;
    }
  } else if (!bad) {
    bad |= empty != t->empty;
  }
  cover.terms++;
  if (eop) {
    cover.passes++;
    cover.empty_eop += empty > 0;
    cover.lone_eop += run->term_index == 0;
  } else {
    cover.empty_first += first && empty > 0;
    cover.minus8 += !dense && neg && shift == 3;
    if (dense && run->term_index > 0) {
      const tvm_eng_term *previous = &run->list[run->term_index - 1];
      cover.dense_two_digit += !previous->eop && previous->ic == t->ic && previous->oc == t->oc;
    }
  }
  if (bad)
    error("hop %u model %d layer %d pass %d term %d: got eop %d neg %d shift %d first %d last %d "
          "oc %d ic %d h %d tap %d empty %d, want eop %d neg %d shift %d first %d last %d oc %d "
          "ic %d h %d tap %d empty %d",
          run->hop, run->model, run->term_layer, run->term_pass, run->term_index, eop, neg, shift,
          first, last, oc, ic, h, tap, empty, t->eop, t->neg, t->shift, t->first, t->last, t->oc,
          t->ic, t->h, t->tap, t->empty);
  if (++run->term_index >= run->list_count) {
    run->term_index = 0;
    run->term_pass++;
  }
}

/* Column retire, attributed to layers in order */

void tvm_dpi_retire(long long cycle)
{
  while (retire_run < run_count && runs[retire_run].retired >= plan_of(&runs[retire_run])->terms)
    retire_run++;
  if (retire_run >= run_count) {
    error("column retired a term with none due (cycle %lld)", cycle);
    return;
  }
  model_run *run = &runs[retire_run];
  while (run->layer_retired[run->retire_layer] >= plan_of(run)->layer[run->retire_layer].terms)
    run->retire_layer++;
  int l = run->retire_layer;
  if (run->layer_retired[l] == 0)
    run->first_retire[l] = cycle;
  run->last_retire[l] = cycle;
  run->layer_retired[l]++;
  run->retired++;
}

/* Logits and decisions */

void tvm_dpi_logit(int cls, int value, int last)
{
  while (logit_run < run_count &&
         (runs[logit_run].aborted || runs[logit_run].stream_bad ||
          !runs[logit_run].dry->has_logits ||
          runs[logit_run].logit_index >= runs[logit_run].eng->n_classes))
    logit_run++;
  if (logit_run >= run_count || !runs[logit_run].computed) {
    error("logit %d with no model due", cls);
    return;
  }
  model_run *run = &runs[logit_run];
  int k = run->logit_index++;
  run->rtl_logits[k] = (int8_t)value;
  if (cls != k || (int8_t)value != run->result->logits[k] || last != (k == run->eng->n_classes - 1))
    error("hop %u model %d: logit %d class %d value %d last %d, want class %d value %d last %d",
          run->hop, run->model, k, cls, (int8_t)value, last, k, run->result->logits[k],
          k == run->eng->n_classes - 1);
}

void tvm_dpi_det_start(int model, int nclass, int hop)
{
  int found = -1, stopped = 0;
  for (int r = 0; r < run_count; r++)
    if (runs[r].model == model && !runs[r].aborted) {
      if (runs[r].stream_bad)
        stopped = 1;
      else if (runs[r].dry->has_logits)
        found = r;
    }
  if (found < 0) {
    if (stopped)
      error("det start for model %d, which stopped at a stream error", model);
    else
      error("det start for model %d, which is not running", model);
    det_model = -1;
    return;
  }
  if (nclass != runs[found].eng->n_classes || (uint32_t)hop != runs[found].hop)
    error("det start model %d: %d classes hop %d, want %d classes hop %u", model, nclass, hop,
          runs[found].eng->n_classes, runs[found].hop);
  det_model = found;
  decision_seq++;
  decision_arrivals = 0;
}

/* An event the block stored (stored = 1) or dropped at the full FIFO */
void tvm_dpi_event_arrival(int stored)
{
  int room = fifo_count < TVM_ENG_EVENT_DEPTH;
  if (det_model < 0)
    error("event %s outside a decision", stored ? "stored" : "dropped");
  else if (stored != room)
    error("hop %u model %d: event %d of the decision %s with %d in the FIFO", runs[det_model].hop,
          runs[det_model].model, decision_arrivals, stored ? "stored" : "dropped", fifo_count);
  if (room) {
    fifo_entry *entry = &fifo[(fifo_head + fifo_count) % TVM_ENG_EVENT_DEPTH];
    entry->resolved = 0;
    entry->decision = decision_seq;
    entry->index = decision_arrivals;
    fifo_count++;
  } else {
    fifo_dropped++;
  }
  decision_arrivals++;
}

/* A pop that reached tv_det, after the arrivals reported in its cycle */
void tvm_dpi_event_pop_pulse(void)
{
  if (fifo_count == 0) {
    error("pop reached tv_det with the FIFO empty");
    return;
  }
  fifo_head = (fifo_head + 1) % TVM_ENG_EVENT_DEPTH;
  fifo_count--;
}

/* Called at det_done with the events the block stored and dropped for this decision */
void tvm_dpi_det_done(int pushes, int drops, long long cycle)
{
  if (det_model < 0) {
    error("det done without a start");
    return;
  }
  model_run *run = &runs[det_model];
  if (!run->computed) {
    error("det done for model %d before its copy", run->model);
    return;
  }
  if (!run->result->decide) {
    /* warm-up: the detector takes the logits and decides nothing */
    if (pushes + drops || decision_arrivals)
      error("hop %u model %d: %d events in warm-up hop %u of the stream", run->hop, run->model,
            pushes + drops, run->result->stream_hop);
    warm_decisions++;
    run->decided = 1;
    run->last_cycle = cycle;
    det_model = -1;
    return;
  }
  int n = run->eng->n_classes;
  uint8_t posterior[TVM_ENG_MAX_CLASSES], smoothed[TVM_ENG_MAX_CLASSES];
  tvm_eng_det_model before = det.model[run->model];
  tvm_eng_softmax(run->result->logits, n, posterior);
  tvm_eng_det_smooth(&det, run->model, n, posterior, smoothed);

  /* The engine model's own FIFO only collects this decision's events in class order */
  det.fifo_head = det.fifo_count = 0;
  int events = tvm_eng_det_hysteresis(&det, run->model, n, run->hop, smoothed);
  const tvm_eng_det_model *after = &det.model[run->model];
  for (int c = 0; c < n; c++) {
    off_transitions += before.on[c] && !after->on[c];
    refractory_holds += before.refr[c] > 0 && !before.on[c] && smoothed[c] >= before.on_thr[c];
  }
  if (scores) {
    fprintf(scores, "%u %d %u", run->hop, run->model, run->result->stream_hop);
    for (int c = 0; c < n; c++)
      fprintf(scores, " %d", smoothed[c]);
    fprintf(scores, "\n");
  }
  if (pushes + drops != events || decision_arrivals != events) {
    error("hop %u model %d: %d events stored and %d dropped, want %d in all", run->hop,
          run->model, pushes, drops, events);
    for (int c = 0; c < n; c++)
      printf("  class %2d: logit %4d posterior %3d smoothed %3d on %d refr %3d ON %3d OFF %3d\n", c,
             run->result->logits[c], posterior[c], smoothed[c], before.on[c], before.refr[c],
             before.on_thr[c], before.off_thr[c]);
  }
  for (int k = 0; k < fifo_count; k++) {
    fifo_entry *entry = &fifo[(fifo_head + k) % TVM_ENG_EVENT_DEPTH];
    if (entry->resolved || entry->decision != decision_seq)
      continue;
    if (entry->index < events) {
      entry->event = det.fifo[entry->index];
      entry->resolved = 1;
    }
  }
  det.fifo_count = 0;
  run->decided = 1;
  run->last_cycle = cycle;
  det_expected_events += events;
  det_model = -1;
}

/* At the end of a hop, every model that ran must have delivered all of its work, and a
   model that stopped at a stream error must have raised STREAM_BAD once */
void tvm_dpi_hop_end(int stream_pulses)
{
  int stream_due = 0;
  while (write_run < run_count && writes_done(&runs[write_run]))
    write_run++;
  for (int r = 0; r < run_count; r++) {
    model_run *run = &runs[r];
    if (!run->computed || run->copy_words < run->copy_expected) {
      error("hop %u model %d: hop ended after %d of %d copy words", run->hop, run->model,
            run->copy_words, run->copy_expected);
      continue;
    }
    if (run->aborted)
      continue;
    for (int l = 0; run->result && l < run->result->n_layers; l++) {
      const tvm_eng_gru_cover *gru = &run->result->layer[l].gru;
      cover.gru.steps += gru->steps;
      cover.gru.h_all_dead += gru->h_all_dead;
      cover.gru.gate_low += gru->gate_low;
      cover.gru.gate_high += gru->gate_high;
      cover.gru.index_zero += gru->index_zero;
      cover.gru.index_top += gru->index_top;
      cover.gru.out_low += gru->out_low;
      cover.gru.out_high += gru->out_high;
    }
    if (!layer_done(run))
      error("hop %u model %d: hop ended at layer %d write %d", run->hop, run->model,
            run->write_layer, run->write_index);
    if (next_pass_layer(run))
      error("hop %u model %d: hop ended at layer %d pass %d term %d", run->hop, run->model,
            run->term_layer, run->term_pass, run->term_index);
    if (run->retired != plan_of(run)->terms)
      error("hop %u model %d: column retired %llu terms, want %llu", run->hop, run->model,
            (unsigned long long)run->retired, (unsigned long long)plan_of(run)->terms);
    if (run->stream_bad) {
      int failed = run->result->stream_layer;
      stream_due++;
      if (run->decided)
        error("hop %u model %d: decision after the stream error in layer %d", run->hop,
              run->model, failed);
      if (failed > 0 && run->layer_retired[failed] > 0 &&
          run->first_retire[failed] < run->last_write[failed - 1])
        stream_overlaps++;
      continue;
    }
    int want_logits = run->result->has_logits ? run->eng->n_classes : 0;
    if (run->logit_index != want_logits)
      error("hop %u model %d: %d logits, want %d", run->hop, run->model, run->logit_index,
            want_logits);
    if (run->decided != run->result->has_logits)
      error("hop %u model %d: %s detection decision", run->hop, run->model,
            run->decided ? "a" : "no");
  }
  if (det_model >= 0)
    error("hop %u: a decision is still open at the end of the hop", current_hop);
  if (stream_pulses != stream_due)
    error("hop %u: %d STREAM_BAD pulses, want %d", current_hop, stream_pulses, stream_due);
  hop_active = 0;
}

/* Head of the FIFO: 1 when there is one, -1 when its decision has not ended */
int tvm_dpi_event_peek(int *hop, int *info)
{
  *hop = 0;
  *info = 0;
  if (fifo_count == 0)
    return 0;
  const fifo_entry *entry = &fifo[fifo_head];
  if (!entry->resolved)
    return -1;
  *hop = (int)entry->event.hop;
  *info = entry->event.score | entry->event.cls << 8 | entry->event.model << 12 | (int)(1u << 31);
  return 1;
}

int tvm_dpi_event_count(void) { return fifo_count; }

int tvm_dpi_event_overflows(void) { return fifo_dropped; }

/* Status and reports */

int tvm_dpi_errors(void) { return errors; }

void tvm_dpi_error(const char *message) { error("%s", message); }

int tvm_dpi_runs_checked(void) { return runs_checked; }

int tvm_dpi_runs_open(void)
{
  while (write_run < run_count && writes_done(&runs[write_run]))
    write_run++;
  return run_count - write_run;
}

int tvm_dpi_feature_errors(void) { return feature_errors; }

int tvm_dpi_aborted_runs(void) { return aborted_runs; }

int tvm_dpi_stream_runs(void) { return stream_runs; }

/* Stream errors whose layer retired a term before the previous layer's last write */
int tvm_dpi_stream_overlaps(void) { return stream_overlaps; }

/* Counts of the last hop over both models: terms the column retires (PERF_COL_BUSY), live
   terms of the performance figure, terms with skipping off, weights dropped, and decode cycles
   of the sparse passes. The live terms do not depend on CTRL.ZERO_SKIP. */
static long long hop_sum(size_t field)
{
  long long sum = 0;
  for (int r = 0; r < run_count; r++)
    sum += (long long)*(const uint64_t *)((const char *)plan_of(&runs[r]) + field);
  return sum;
}

long long tvm_dpi_hop_terms(void) { return hop_sum(offsetof(tvm_eng_result, terms)); }
long long tvm_dpi_hop_live_terms(void) { return hop_sum(offsetof(tvm_eng_result, live_terms)); }
long long tvm_dpi_hop_all_terms(void) { return hop_sum(offsetof(tvm_eng_result, all_terms)); }
long long tvm_dpi_hop_dropped(void) { return hop_sum(offsetof(tvm_eng_result, dropped)); }
long long tvm_dpi_hop_decode_cycles(void)
{
  return hop_sum(offsetof(tvm_eng_result, decode_cycles));
}

/* Per-layer busy figures of the last hop, on the terms the column retires; returns the
   number of layers under target. A layer that retires no term has no busy figure. */
int tvm_dpi_busy_report(int enforce)
{
  static const char *names[] = {"conv",   "dwconv", "pwconv", "avgpool",
                                "gapool", "fc",     "tpool",  "gru"};
  int missed = 0;
  for (int r = 0; r < run_count; r++) {
    const model_run *run = &runs[r];
    const tvm_eng_result *plan = plan_of(run);
    if (run->aborted)
      continue;
    printf("hop %u model %d: %llu terms, %llu live, %llu without skipping, %llu weights dropped, "
           "%llu decode cycles\n",
           run->hop, run->model, (unsigned long long)plan->terms,
           (unsigned long long)plan->live_terms, (unsigned long long)plan->all_terms,
           (unsigned long long)plan->dropped, (unsigned long long)plan->decode_cycles);
    printf("  layer kind     terms     live   decode   window   busy  target\n");
    for (int l = 0; l < plan->n_layers; l++) {
      int kind = run->eng->layer[l].kind;
      if (!plan->layer[l].ran)
        continue;
      uint64_t terms = run->layer_retired[l];
      long long window = terms ? run->last_retire[l] - run->first_retire[l] + 1 : 0;
      double busy = window ? 100.0 * (double)terms / (double)window : 0.0;
      double target = kind == TVM_ENG_KIND_DWCONV ? 70.0
                      : kind == TVM_ENG_KIND_CONV || kind == TVM_ENG_KIND_PWCONV ? 92.0
                                                                                : 0.0;
      int miss = target > 0 && terms && busy < target;
      printf("  %5d %-7s %7llu %8llu %8llu %8lld %5.1f%% %5.0f%%%s\n", l, names[kind],
             (unsigned long long)terms, (unsigned long long)plan->layer[l].live_terms,
             (unsigned long long)plan->layer[l].decode_cycles, window, busy, target,
             miss ? "  MISSED" : target > 0 && !terms ? "  no term" : "");
      missed += miss;
    }
  }
  return enforce ? missed : 0;
}

void tvm_dpi_cover_report(void)
{
  printf("cover: %ld copies, %ld writes, %ld terms, %ld passes, %ld lone EOP, %ld EOP with empty, "
         "%ld first terms with empty, %ld -8 digits, %ld second dense digits, %ld passes with a "
         "dead input, %ld with every input dead, %ld of them dense, %ld undecoded\n",
         cover.copies, cover.writes, cover.terms, cover.passes, cover.lone_eop, cover.empty_eop,
         cover.empty_first, cover.minus8, cover.dense_two_digit, cover.dead_passes,
         cover.all_dead_passes, cover.dense_all_dead, cover.undecoded_passes);

  /* one line per point, read by the coverage report */
  const struct {
    const char *name;
    long long count;
  } points[] = {
      {"m_gru_state_pass", (long long)cover.gru.steps},
      {"m_gru_r_pass", cover.gru_passes[TVM_ENG_GRU_R]},
      {"m_gru_z_pass", cover.gru_passes[TVM_ENG_GRU_Z]},
      {"m_gru_nh_pass", cover.gru_passes[TVM_ENG_GRU_NH]},
      {"m_gru_nx_pass", cover.gru_passes[TVM_ENG_GRU_NX]},
      {"m_fc8_pass", cover.fc8_passes},
      {"m_gate_sat_low", (long long)cover.gru.gate_low},
      {"m_gate_sat_high", (long long)cover.gru.gate_high},
      {"m_gate_index_0", (long long)cover.gru.index_zero},
      {"m_gate_index_511", (long long)cover.gru.index_top},
      {"m_gru_h_all_dead", (long long)cover.gru.h_all_dead},
      {"m_gru_out_min", (long long)cover.gru.out_low},
      {"m_gru_out_max", (long long)cover.gru.out_high},
  };
  for (size_t k = 0; k < sizeof points / sizeof points[0]; k++)
    printf("model cover: %s %lld\n", points[k].name, points[k].count);
}

void tvm_dpi_dump_open(const char *path)
{
  if (dump)
    fclose(dump);
  dump = fopen(path, "w");
}

void tvm_dpi_dump_close(void)
{
  if (dump)
    fclose(dump);
  dump = NULL;
}

/* Smoothed scores of every decision: hop, model, hop of the stream, one score per class */
void tvm_dpi_scores_open(const char *path)
{
  if (scores)
    fclose(scores);
  scores = fopen(path, "w");
  if (!scores)
    error("cannot write %s", path);
}

void tvm_dpi_scores_close(void)
{
  if (scores)
    fclose(scores);
  scores = NULL;
}

/* Classes that turned off, and decisions in which a class that is off reached ON while its
   refractory count held it back */
int tvm_dpi_off_transitions(void) { return off_transitions; }

int tvm_dpi_refractory_holds(void) { return refractory_holds; }

/* Binds dropped because the pair did not fit in the buffers */
int tvm_dpi_bind_refusals(void) { return bind_refusals; }

/* Full-mode checks of a stream run so far */
int tvm_dpi_stream_checks(void) { return stream_checks; }

/* Warm-up hops that reached the detector and made no decision */
int tvm_dpi_warm_decisions(void) { return warm_decisions; }

#ifdef __cplusplus
}
#endif
