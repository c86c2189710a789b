/* Self-test of the engine model against the packer's NumPy reference */
#include <math.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>
#include <zlib.h>

#include "tvm_eng.h"

static int failures;
static int zero_skip = 1;

#define CHECK(condition, ...)                                                                      \
  do {                                                                                             \
    if (!(condition)) {                                                                            \
      failures++;                                                                                  \
      printf("FAIL ");                                                                             \
      printf(__VA_ARGS__);                                                                         \
      printf("\n");                                                                                \
    }                                                                                              \
  } while (0)

static uint8_t *read_file(const char *path, size_t *bytes)
{
  FILE *file = fopen(path, "rb");
  if (!file)
    return NULL;
  fseek(file, 0, SEEK_END);
  long size = ftell(file);
  fseek(file, 0, SEEK_SET);
  uint8_t *data = malloc((size_t)size + 1);
  *bytes = fread(data, 1, (size_t)size, file);
  fclose(file);
  return data;
}

static void test_crc(void)
{
  const uint8_t check[] = "123456789";
  CHECK(tvm_eng_crc32(check, 9) == 0xCBF43926u, "CRC-32 check value");
  uint8_t data[4096];
  srand(5);
  for (size_t i = 0; i < sizeof data; i++)
    data[i] = (uint8_t)rand();
  for (size_t length = 0; length < sizeof data; length = length * 3 + 1)
    CHECK(tvm_eng_crc32(data, length) == (uint32_t)crc32(0L, data, (uInt)length),
          "CRC-32 against zlib, %zu bytes", length);
}

static void test_csd(void)
{
  /* expansion as listed, larger digit first */
  static const int expected[16][4] = {
      {0, 0, 0, 0}, {1, 1, 0, 0}, {1, 2, 0, 0}, {2, 4, -1, 0}, {1, 4, 0, 0}, {2, 4, 1, 0},
      {2, 8, -2, 0}, {2, 8, -1, 0}, {1, -8, 0, 0}, {2, -8, 1, 0}, {2, -8, 2, 0}, {2, -4, -1, 0},
      {1, -4, 0, 0}, {2, -4, 1, 0}, {1, -2, 0, 0}, {1, -1, 0, 0}};
  for (int code = 0; code < 16; code++) {
    int weight = code >= 8 ? code - 16 : code;
    int neg[2], shift[2];
    int count = tvm_eng_csd(weight, neg, shift);
    CHECK(count == expected[code][0], "CSD term count of %d", weight);
    int sum = 0;
    for (int k = 0; k < count; k++) {
      int digit = (neg[k] ? -1 : 1) << shift[k];
      CHECK(digit == expected[code][1 + k], "CSD digit %d of %d", k, weight);
      sum += digit;
    }
    CHECK(sum == weight, "CSD sum of %d", weight);
  }
}

static void test_requant(void)
{
  struct {
    int64_t acc;
    int32_t bias;
    uint32_t mult;
    int shift, clamp, relu6_max, expected;
  } cases[] = {
      {5, 0, 1, 1, 0, 0, 3},           /* 2.5 rounds up */
      {-5, 0, 1, 1, 0, 0, -2},         /* -2.5 rounds up to -2 */
      {-3, 0, 1, 1, 0, 0, -1},         /* -1.5 -> -1 */
      {3, 0, 1, 1, 0, 0, 2},           /* 1.5 -> 2 */
      {-7, 0, 1, 2, 0, 0, -2},         /* -1.75 -> -2 */
      {1000, 24, 1, 0, 0, 0, 127},     /* saturate high */
      {-1000, 0, 1, 0, 0, 0, -128},    /* saturate low */
      {-9, 0, 1, 0, 1, 0, 0},          /* ReLU */
      {90, 0, 1, 0, 2, 64, 64},        /* ReLU6 at RELU6_MAX */
      {400, 0, 0x80000000u, 33, 0, 0, 100},
      {8388607, -8388608, 0xFFFFFFFFu, 63, 0, 0, 0},
      {-8388608, 0, 0xFFFFFFFFu, 63, 0, 0, 0},
      {100, -4, 3, 2, 0, 0, 72},
      {5000, 0, 1, 0, 3, 0, 2047},     /* GATE saturates to 12 bits */
      {-5000, 0, 1, 0, 3, 0, -2048},
      {-2048, 0, 1, 0, 3, 0, -2048},
      {-300, 44, 1, 1, 3, 0, -128},    /* no INT8 or ReLU clamp under GATE */
  };
  for (size_t k = 0; k < sizeof cases / sizeof cases[0]; k++) {
    int got = tvm_eng_requant(cases[k].acc, cases[k].bias, cases[k].mult, cases[k].shift,
                              cases[k].clamp, cases[k].relu6_max);
    CHECK(got == cases[k].expected, "requant case %zu: %d, want %d", k, got, cases[k].expected);
  }
}

static void test_softmax(void)
{
  int8_t pair[2] = {17, 17};
  uint8_t posterior[16];
  tvm_eng_softmax(pair, 2, posterior);
  CHECK(posterior[0] == 128 && posterior[1] == 128, "softmax of two equal logits: %d %d",
        posterior[0], posterior[1]);
  int8_t single[1] = {-100};
  tvm_eng_softmax(single, 1, posterior);
  CHECK(posterior[0] == 255, "softmax of one class: %d", posterior[0]);
  CHECK(tvm_eng_exp(0) == 32768 && tvm_eng_exp(88) == 1 && tvm_eng_exp(89) == 0, "EXP_TAB ends");

  /* within one step of 256 e / S */
  srand(9);
  int worst = 0;
  for (int trial = 0; trial < 20000; trial++) {
    int n = 1 + rand() % 16;
    int8_t logits[16];
    for (int c = 0; c < n; c++)
      logits[c] = (int8_t)(rand() % (trial & 1 ? 256 : 40) - (trial & 1 ? 128 : 20));
    tvm_eng_softmax(logits, n, posterior);
    int maximum = -128;
    double sum = 0;
    for (int c = 0; c < n; c++)
      maximum = logits[c] > maximum ? logits[c] : maximum;
    for (int c = 0; c < n; c++)
      sum += tvm_eng_exp(maximum - logits[c]);
    for (int c = 0; c < n; c++) {
      double ideal = 256.0 * tvm_eng_exp(maximum - logits[c]) / sum;
      if (ideal > 255)
        ideal = 255;
      int distance = abs((int)posterior[c] - (int)floor(ideal + 0.5));
      worst = distance > worst ? distance : worst;
    }
  }
  CHECK(worst <= 1, "softmax differs from 256 e / S by %d", worst);
}

static void test_refractory(void)
{
  tvm_eng_det det;
  tvm_eng_det_reset(&det);
  tvm_eng_det_thresh(&det, 0, 3, 180, 120, 20);
  int first_event = -1, second_event = -1;
  for (uint32_t hop = 100; hop <= 130; hop++) {
    uint8_t smoothed[4] = {0, 0, 0, 150};
    if (hop == 100 || hop >= 112)
      smoothed[3] = 200;
    if (hop == 106)
      smoothed[3] = 100;
    if (tvm_eng_det_hysteresis(&det, 0, 4, hop, smoothed)) {
      if (first_event < 0)
        first_event = (int)hop;
      else if (second_event < 0)
        second_event = (int)hop;
    }
  }
  CHECK(first_event == 100 && second_event == 121, "refractory: events at %d and %d, want 100, 121",
        first_event, second_event);

  tvm_eng_event event;
  CHECK(tvm_eng_det_pop(&det, &event) && event.hop == 100 && event.cls == 3 && event.score == 200,
        "first event contents");
  CHECK(tvm_eng_det_pop(&det, &event) && event.hop == 121, "second event contents");
  CHECK(!tvm_eng_det_pop(&det, &event), "FIFO empty");

  /* 17 events into a 16-deep FIFO */
  tvm_eng_det_reset(&det);
  for (int c = 0; c < 16; c++)
    tvm_eng_det_thresh(&det, 1, c, 10, 5, 0);
  uint8_t high[16], low[16];
  memset(high, 200, sizeof high);
  memset(low, 0, sizeof low);
  tvm_eng_det_hysteresis(&det, 1, 16, 1, high);
  tvm_eng_det_hysteresis(&det, 1, 16, 2, low);
  tvm_eng_det_hysteresis(&det, 1, 1, 3, high);
  CHECK(det.fifo_count == 16 && det.overflows == 1, "event FIFO overflow");

  /* smoothing over the hops available */
  tvm_eng_det_reset(&det);
  det.det_cfg = 3u << 4;
  uint8_t smoothed[1];
  const uint8_t posteriors[6] = {10, 20, 31, 40, 255, 0};
  const uint8_t expected[6] = {10, 15, 20, 25, 86, 81};
  for (int k = 0; k < 6; k++) {
    tvm_eng_det_smooth(&det, 1, 1, &posteriors[k], smoothed);
    CHECK(smoothed[0] == expected[k], "smoothing step %d: %d, want %d", k, smoothed[0], expected[k]);
  }
}

/* A three-layer image with hand-written streams: PW 1 to 2, CONV 3x3 2 to 2, GAPOOL */
static int stream_image(uint8_t *image, const uint8_t *stream, int bytes)
{
  const int size = 192, params = 136;
  memset(image, 0, (size_t)size);
  image[0] = 0x54, image[1] = 0x56, image[2] = 0x57, image[3] = 0x4B;
  image[4] = 3, image[5] = 2, image[6] = 0x11, image[8] = (uint8_t)size;
  image[12] = image[14] = 80; /* FOOT0 and FOOT1: two planes of 40 words */
  static const uint32_t bits[3] = {2 | 1 << 4 | 1 << 7, 0 | 3 << 4 | 3 << 7 | 1 << 12 | 1 << 15,
                                   4 | 1 << 4 | 1 << 7};
  static const int in_ch[3] = {1, 2, 2};
  static const uint16_t w_offset[3] = {128, 130, 0}, w_bytes[3] = {2, 0, 0};
  for (int l = 0; l < 3; l++) {
    uint8_t *d = image + 32 * (l + 1);
    for (int k = 0; k < 4; k++)
      d[k] = (uint8_t)(bits[l] >> (8 * k));
    d[4] = (uint8_t)(in_ch[l] - 1);
    d[5] = 1;
    uint16_t p_offset = (uint16_t)(params + 16 * l), length = l == 1 ? (uint16_t)bytes : w_bytes[l];
    d[8] = (uint8_t)w_offset[l], d[9] = (uint8_t)(w_offset[l] >> 8);
    d[10] = (uint8_t)length, d[11] = (uint8_t)(length >> 8);
    d[12] = (uint8_t)p_offset, d[13] = (uint8_t)(p_offset >> 8);
    image[p_offset + 3] = image[p_offset + 11] = 1; /* MULT 1, BIAS 0, SHIFT 0 */
  }
  image[128] = 0x01, image[129] = 0x01;
  memcpy(image + 130, stream, (size_t)bytes);
  uint32_t crc = tvm_eng_crc32(image, (size_t)size - 8);
  for (int k = 0; k < 4; k++)
    image[size - 8 + k] = (uint8_t)(crc >> (8 * k));
  return size;
}

/* The stream error examples of the specification, and passes that end past T without one */
static void test_stream_errors(void)
{
  static const struct {
    const char *name;
    uint8_t stream[6];
    int bytes, error;
    int terms;           /* terms of the pass before its end-of-pass token */
    int eop_empty;
    int position[2], weight[2];
  } cases[] = {
      {"needs a fourth entry", {0x05, 0xF0, 0xF3}, 3, 1, 4, 0, {0, 32}, {5, 3}},
      {"weight at T", {0x05, 0xF0, 0xF0, 0x33}, 4, 1, 2, 1, {0, -1}, {5, 0}},
      {"W_BYTES of 0", {0x05}, 0, 1, 0, 2, {-1, -1}, {0, 0}},
      {"escape past T", {0x05, 0xF0, 0xF0, 0xF0, 0x11}, 5, 0, 2, 1, {0, -1}, {5, 0}},
      {"end of filter at T", {0x05, 0x00, 0x00, 0x11}, 4, 0, 2, 1, {0, -1}, {5, 0}},
  };
  uint8_t image[192];
  int8_t zero[40][64] = {{0}};
  tvm_eng_model *model = malloc(sizeof *model);
  for (size_t k = 0; k < sizeof cases / sizeof cases[0]; k++) {
    int size = stream_image(image, cases[k].stream, cases[k].bytes);
    CHECK(tvm_eng_check_crc(image, (size_t)size) == 0, "%s: CRC", cases[k].name);
    int status = tvm_eng_parse(model, image, (size_t)size);
    CHECK(status == 0, "%s: parse %d (%s)", cases[k].name, status, model->error);
    if (status)
      continue;
    CHECK(model->stream_layer == (cases[k].error ? 1 : -1), "%s: stream error in layer %d",
          cases[k].name, model->stream_layer);

    /* weights placed before the failing entry, and nothing else */
    int8_t want[36] = {0};
    for (int j = 0; j < 2; j++)
      if (cases[k].position[j] >= 0)
        want[cases[k].position[j]] = (int8_t)cases[k].weight[j];
    CHECK(memcmp(model->layer[1].weights, want, sizeof want) == 0, "%s: decoded weights",
          cases[k].name);

    tvm_eng_result *result = tvm_eng_result_new();
    status = tvm_eng_run(model, zero, result);
    CHECK(status == (cases[k].error ? TVM_ENG_ERR_STREAM_BAD : TVM_ENG_OK), "%s: run status %d",
          cases[k].name, status);
    CHECK(result->n_layers == (cases[k].error ? 2 : 3), "%s: %d layers run", cases[k].name,
          result->n_layers);
    const tvm_eng_layer_out *out = &result->layer[1];
    CHECK(out->pass_terms == cases[k].terms + 1 && out->pass[cases[k].terms].eop &&
              out->pass[cases[k].terms].empty == cases[k].eop_empty,
          "%s: %d pass entries, end-of-pass empty %d", cases[k].name, out->pass_terms,
          out->pass_terms ? out->pass[out->pass_terms - 1].empty : -1);
    CHECK(out->words == 2 * 40, "%s: %d writes of the failing layer", cases[k].name, out->words);
    if (k == 0 && out->pass_terms == 5) {
      /* 5 = +4 +1 in filter 0 at tap 0, 3 = +4 -1 in filter 1, input channel 1, tap 5 */
      const tvm_eng_term *t = out->pass;
      CHECK(t[0].first && !t[0].last && t[0].oc == 0 && t[0].ic == 0 && t[0].tap == 0 &&
                t[0].shift == 2 && !t[0].neg && t[1].last && t[1].shift == 0 && !t[1].neg,
            "first example: terms of the weight 5");
      CHECK(t[2].first && t[2].oc == 1 && t[2].ic == 1 && t[2].tap == 5 && t[2].shift == 2 &&
                !t[2].neg && t[3].last && t[3].shift == 0 && t[3].neg && t[2].empty == 0,
            "first example: terms of the weight 3");
    }
    tvm_eng_result_free(result);
    tvm_eng_free(model);
  }
  free(model);
}

/* Decode cycles of hand-made streams, counted by hand */
static void test_decode_cycles(void)
{
  static const struct {
    const char *name;
    uint8_t bytes[12];
    uint32_t length;
    int out_ch, filter_size;
    uint32_t cycles;
  } cases[] = {
      {"an end of filter in every step", {0x01, 0x00, 0x00, 0x21, 0x00, 0x00}, 6, 4, 9, 4},
      {"two weights and an end of filter", {0x01, 0x02, 0x00}, 3, 1, 9, 1},
      {"three weights and an end of filter", {0x01, 0x02, 0x03, 0x00}, 4, 1, 9, 2},
      {"two filters of two weights", {0x01, 0x02, 0x00, 0x13, 0x04, 0x00}, 6, 2, 9, 2},
      {"four weights filling the layer", {0x01, 0x01, 0x01, 0x01}, 4, 1, 4, 2},
      {"five weights filling the layer", {0x01, 0x01, 0x01, 0x01, 0x01}, 5, 1, 5, 3},
      {"escape, weight and end of filter in one step", {0xF0, 0x23, 0x00}, 3, 1, 25, 1},
      {"two escapes and a weight", {0xF0, 0xF0, 0xF0, 0x01, 0x00}, 5, 1, 64, 1},
      {"escape then end of filter", {0x01, 0xF0, 0x00, 0x05}, 4, 2, 20, 2},
      {"escape that ends the pass", {0x01, 0xF0, 0x05}, 3, 1, 10, 1},
      {"weight past the end of the layer", {0x01, 0xF1}, 2, 1, 4, 1},
      {"stream that runs out", {0x01}, 1, 1, 9, 1},
      {"escape at the last byte", {0x01, 0x01, 0xF0}, 3, 4, 9, 2},
      {"no byte at all", {0}, 0, 2, 9, 1},
      {"specification error example", {0x05, 0xF0, 0xF3}, 3, 2, 18, 2},
      {"weight then end of filter at a filter start", {0x81, 0x00, 0x01}, 3, 3, 9, 2},
  };
  for (size_t k = 0; k < sizeof cases / sizeof cases[0]; k++) {
    uint32_t cycles = tvm_eng_decode_cycles(cases[k].bytes, cases[k].length, cases[k].out_ch,
                                            cases[k].filter_size);
    CHECK(cycles == cases[k].cycles, "decode cycles of %s: %u, want %u", cases[k].name, cycles,
          cases[k].cycles);
  }
}

/* Skipping against a second, per-lane reading of the mask rule */

static struct {
  long passes, channel_passes, masked, truly_dead, unsafe, missed, differ;
} skip_stats;

static int mask_bit(const uint64_t *dead, int c) { return (int)((dead[c >> 6] >> (c & 63)) & 1); }

/* Buffer words of a layer's output as the producer wrote them */
static uint8_t *written_words(const tvm_eng_layer_out *producer)
{
  uint8_t *words = calloc((size_t)TVM_ENG_WORDS * TVM_ENG_WORD_BYTES, 1);
  for (int k = 0; k < producer->words; k++)
    memcpy(words + (size_t)producer->word[k] * TVM_ENG_WORD_BYTES, producer->data[k],
           TVM_ENG_WORD_BYTES);
  return words;
}

/* Input planes of layer l, one full-resolution plane per channel */
static int8_t *layer_planes(const tvm_eng_model *model, const tvm_eng_result *result, int l,
                            const int8_t map[40][64])
{
  const tvm_eng_layer *layer = &model->layer[l];
  size_t pixels = (size_t)(model->sub_rows << layer->in_ly) * (size_t)(model->pitch << layer->in_lx);
  int8_t *planes = calloc(pixels * (size_t)layer->in_ch, 1);
  if (l == 0) {
    memcpy(planes, map, 40 * 64);
    return planes;
  }
  uint8_t *words = written_words(&result->layer[l - 1]);
  for (int c = 0; c < layer->in_ch; c++)
    tvm_eng_words_to_plane(model, layer->in_ly, layer->in_lx,
                           words + (size_t)c * layer->in_plane_words * TVM_ENG_WORD_BYTES,
                           planes + c * pixels);
  free(words);
  return planes;
}

/* A channel is truly dead for the pass of tile t when every pixel that an unmasked lane reads
   for it, over every tap, is zero. Lanes and taps are followed in full-plane coordinates. */
static void truly_dead(const tvm_eng_model *model, const tvm_eng_layer *layer,
                       const int8_t *planes, int t, uint8_t *dead)
{
  int rows = model->sub_rows, pitch = model->pitch, sub_words = model->sub_words;
  int height = rows << layer->in_ly, width = pitch << layer->in_lx;
  size_t pixels = (size_t)height * width;
  int sp = t / sub_words, j = t % sub_words;
  int py = sp >> layer->out_lx, px = sp & ((1 << layer->out_lx) - 1);
  int sy = layer->sy2 ? 2 : 1, sx = layer->sx2 ? 2 : 1;
  memset(dead, 1, (size_t)layer->in_ch);

  for (int lane = 0; lane < TVM_ENG_LANES; lane++) {
    int b = 64 * j + lane;
    if (b >= rows * pitch)
      continue;
    int y_out = ((b / pitch) << layer->out_ly) + py, x_out = ((b % pitch) << layer->out_lx) + px;
    for (int tap = 0; tap < layer->kh * layer->kw; tap++) {
      int y = sy * y_out + tap / layer->kw - layer->pad_y;
      int x = sx * x_out + tap % layer->kw - layer->pad_x;
      if (y < 0 || y >= height || x < 0 || x >= width)
        continue;
      for (int c = 0; c < layer->in_ch; c++)
        if (dead[c] && planes[c * pixels + (size_t)y * width + x])
          dead[c] = 0;
    }
  }
}

/* One pass's terms rebuilt into weights: those of live channels, none of dead ones. Dense
   passes also need first and last on the lowest and highest element fetched. */
static int pass_matches(const tvm_eng_layer *layer, const uint64_t *dead, tvm_eng_term *list,
                        uint64_t *terms)
{
  int count = tvm_eng_pass_terms(layer, dead, list), taps = layer->kh * layer->kw;
  int dense = layer->kind == TVM_ENG_KIND_FC, depthwise = layer->kind == TVM_ENG_KIND_DWCONV;
  size_t size = (size_t)layer->out_ch * layer->filter_size;
  int64_t *rebuilt = calloc(size, sizeof(int64_t));
  int filters = 0, open = 0, good = list[count - 1].eop;
  int lowest = -1, highest = -1, any_live = 0;
  for (int i = 0; i < layer->in_ch; i++)
    any_live |= !mask_bit(dead, i);

  for (int k = 0; k < count - 1; k++) {
    const tvm_eng_term *term = &list[k];
    good &= !term->eop && term->dense == dense && (!term->first || !open);
    open = (open || term->first) && !term->last;
    if (dense) {
      lowest = term->first ? term->ic : lowest;
      highest = term->last ? term->ic : highest;
      for (int lane = 0; lane < 64 && term->oc * 64 + lane < layer->out_ch; lane++)
        if ((term->lane_nz >> lane) & 1)
          rebuilt[(size_t)(term->oc * 64 + lane) * layer->in_ch + term->ic] +=
              (((term->lane_neg >> lane) & 1) ? -1 : 1) * (1 << term->lane_shift[lane]);
      continue;
    }
    filters += term->first ? term->empty + 1 : 0;
    rebuilt[(size_t)term->oc * layer->filter_size + (depthwise ? term->tap : term->ic * taps + term->tap)] +=
        (term->neg ? -1 : 1) * (1 << term->shift);
  }
  good &= !open && (dense || filters + list[count - 1].empty == layer->out_ch);
  if (dense)
    good &= any_live ? lowest >= 0 && !mask_bit(dead, lowest) && !mask_bit(dead, highest)
                     : lowest == 0 && highest == 0;

  for (size_t k = 0; k < size; k++) {
    int o = (int)(k / layer->filter_size), position = (int)(k % layer->filter_size);
    int c = dense ? position : depthwise ? o : position / taps;
    int live = !mask_bit(dead, c) || (dense && !any_live && c == 0);
    good &= rebuilt[k] == (live ? layer->weights[k] : 0);
  }
  free(rebuilt);
  *terms += (uint64_t)(count - 1);
  return good;
}

/* Weights a pass drops, from the dense weights */
static uint64_t pass_dropped(const tvm_eng_layer *layer, const uint64_t *dead)
{
  uint64_t dropped = 0;
  int taps = layer->kh * layer->kw;
  if (layer->kind == TVM_ENG_KIND_FC) {
    int live = 0;
    for (int i = 0; i < layer->in_ch; i++)
      live += !mask_bit(dead, i);
    return (uint64_t)((layer->out_ch + 63) / 64) * (uint64_t)(layer->in_ch - (live ? live : 1));
  }
  for (int k = 0; k < layer->out_ch * layer->filter_size; k++) {
    int o = k / layer->filter_size, position = k % layer->filter_size;
    int c = layer->kind == TVM_ENG_KIND_DWCONV ? o : position / taps;
    dropped += layer->weights[k] && mask_bit(dead, c);
  }
  return dropped;
}

/* The pass counts and term streams of one layer under its masks */
static void check_passes(const char *path, int l, const tvm_eng_layer *layer,
                         const tvm_eng_layer_out *out)
{
  tvm_eng_term *list = malloc(sizeof *list * (size_t)out->pass_terms);
  uint64_t terms = 0, dropped = 0;
  int bad = -1;
  for (int pass = 0; pass < out->passes; pass++) {
    if (!pass_matches(layer, out->dead[pass], list, &terms) && bad < 0)
      bad = pass;
    dropped += pass_dropped(layer, out->dead[pass]);
  }
  CHECK(bad < 0, "%s layer %d pass %d: terms do not rebuild the live weights", path, l, bad);
  CHECK(terms == out->terms && dropped == out->dropped, "%s layer %d: %llu terms and %llu dropped, "
        "want %llu and %llu", path, l, (unsigned long long)out->terms,
        (unsigned long long)out->dropped, (unsigned long long)terms, (unsigned long long)dropped);
  free(list);
}

/* Decode cycles of a layer with skipping on and off: every pass decodes the same stream, and
   only a later pass whose mask marks every input dead is left undecoded */
static long undecoded_passes;

static void check_decode_cycles(const char *path, int l, const tvm_eng_layer *layer,
                                const tvm_eng_layer_out *on, const tvm_eng_layer_out *off)
{
  if (layer->kind == TVM_ENG_KIND_FC) {
    CHECK(on->decode_cycles == 0 && off->decode_cycles == 0, "%s layer %d: dense decode cycles",
          path, l);
    return;
  }
  uint64_t want = 0;
  for (int pass = 0; pass < on->passes; pass++) {
    int live = 0;
    for (int c = 0; c < layer->in_ch; c++)
      live += !mask_bit(on->dead[pass], c);
    if (pass > 0 && !live)
      undecoded_passes++;
    else
      want += layer->decode_cycles;
  }
  CHECK(on->decode_cycles == want && off->decode_cycles == (uint64_t)off->passes * layer->decode_cycles,
        "%s layer %d: %llu and %llu decode cycles with skipping on and off, want %llu and %llu",
        path, l, (unsigned long long)on->decode_cycles, (unsigned long long)off->decode_cycles,
        (unsigned long long)want, (unsigned long long)off->passes * layer->decode_cycles);
}

static int same_writes(const tvm_eng_result *a, const tvm_eng_result *b)
{
  int same = a->n_layers == b->n_layers && a->has_logits == b->has_logits &&
             !memcmp(a->logits, b->logits, sizeof a->logits);
  for (int l = 0; same && l < a->n_layers; l++) {
    const tvm_eng_layer_out *x = &a->layer[l], *y = &b->layer[l];
    same = x->ran == y->ran && x->words == y->words &&
           !memcmp(x->word, y->word, sizeof(uint16_t) * (size_t)x->words) &&
           !memcmp(x->data, y->data, (size_t)TVM_ENG_WORD_BYTES * (size_t)x->words);
  }
  return same;
}

/* A full-mode run with skipping against the same run without it */
static void check_skipping(const char *path, const tvm_eng_model *model, const int8_t map[40][64],
                           const tvm_eng_result *plain, const tvm_eng_result *skipped)
{
  CHECK(same_writes(plain, skipped), "%s: results change with skipping", path);
  CHECK(plain->dropped == 0 && plain->terms == plain->all_terms &&
            skipped->all_terms == plain->terms && skipped->terms <= plain->terms,
        "%s: %llu of %llu terms live with skipping off, %llu dropped", path,
        (unsigned long long)plain->terms, (unsigned long long)plain->all_terms,
        (unsigned long long)plain->dropped);
  CHECK(plain->live_terms == skipped->terms && skipped->live_terms == skipped->terms,
        "%s: live terms %llu with skipping off and %llu with it on, %llu retired with it on", path,
        (unsigned long long)plain->live_terms, (unsigned long long)skipped->live_terms,
        (unsigned long long)skipped->terms);

  long masked = 0, missed = 0, unsafe = 0, channel_passes = 0;
  for (int l = 0; l < skipped->n_layers; l++) {
    const tvm_eng_layer *layer = &model->layer[l];
    const tvm_eng_layer_out *out = &skipped->layer[l], *off = &plain->layer[l];
    if (!out->pass)
      continue;
    int live_off = 1;
    for (int pass = 0; pass < off->passes; pass++)
      for (int c = 0; c < layer->in_ch; c++)
        live_off &= !mask_bit(off->dead[pass], c);
    CHECK(live_off, "%s layer %d: a dead input with skipping off", path, l);
    check_passes(path, l, layer, out);
    check_passes(path, l, layer, off);
    check_decode_cycles(path, l, layer, out, off);

    if (layer->kind == TVM_ENG_KIND_FC) {
      uint8_t *words = written_words(&skipped->layer[l - 1]);
      int same = 1;
      for (int i = 0; i < layer->in_ch; i++)
        same &= mask_bit(out->dead[0], i) == (words[i] == 0);
      CHECK(same, "%s layer %d: FC mask is not the zero bytes of its input", path, l);
      free(words);
      continue;
    }

    int8_t *planes = layer_planes(model, skipped, l, map);
    uint8_t dead[TVM_ENG_MAX_CH];
    for (int t = 0; t < out->passes; t++) {
      truly_dead(model, layer, planes, t, dead);
      int differ = 0;
      for (int c = 0; c < layer->in_ch; c++) {
        int by_rule = mask_bit(out->dead[t], c);
        masked += by_rule;
        skip_stats.truly_dead += dead[c];
        unsafe += by_rule && !dead[c];
        missed += dead[c] && !by_rule;
        differ |= by_rule != dead[c];
      }
      skip_stats.differ += differ;
      skip_stats.passes++;
      channel_passes += layer->in_ch;
    }
    free(planes);
  }
  CHECK(unsafe == 0, "%s: %ld masked channels of a pass read a nonzero byte", path, unsafe);
  skip_stats.channel_passes += channel_passes;
  skip_stats.masked += masked;
  skip_stats.unsafe += unsafe;
  skip_stats.missed += missed;
  printf("%s: %llu of %llu weights dropped, %llu of %llu terms live, %llu decode cycles (%llu "
         "without skipping), %ld of %ld channel passes masked, %ld truly dead ones not\n",
         path, (unsigned long long)skipped->dropped, (unsigned long long)skipped->decoded,
         (unsigned long long)skipped->terms, (unsigned long long)skipped->all_terms,
         (unsigned long long)skipped->decode_cycles, (unsigned long long)plain->decode_cycles,
         masked, channel_passes, missed);
}

/* Compare every layer's writes with the packer's NumPy reference */
static void test_image(const char *image_path, const char *features_path, const char *expect_path)
{
  size_t image_bytes, feature_bytes, expect_bytes;
  uint8_t *image = read_file(image_path, &image_bytes);
  uint8_t *features = read_file(features_path, &feature_bytes);
  uint8_t *expect = read_file(expect_path, &expect_bytes);
  if (!image || !features || !expect || feature_bytes != 40 * 64) {
    CHECK(0, "missing input for %s", image_path);
    return;
  }

  CHECK(tvm_eng_check_crc(image, image_bytes) == 0, "%s: CRC", image_path);
  tvm_eng_model *model = malloc(sizeof *model);
  int status = tvm_eng_parse(model, image, image_bytes);
  CHECK(status == 0, "%s: parse: %s", image_path, model->error);
  if (status) {
    free(model);
    return;
  }

  int8_t map[40][64];
  memcpy(map, features, sizeof map);
  tvm_eng_result *result = tvm_eng_result_new(), *skipped = tvm_eng_result_new();
  skipped->zero_skip = 1;
  status = tvm_eng_run(model, map, result);
  CHECK(tvm_eng_run(model, map, skipped) == status, "%s: run status with skipping", image_path);
  check_skipping(image_path, model, map, result, skipped);
  int stopped = model->stream_layer >= 0;
  CHECK(status == (stopped ? TVM_ENG_ERR_STREAM_BAD : TVM_ENG_OK), "%s: run status %d", image_path,
        status);
  CHECK(result->stream_layer == model->stream_layer &&
            result->n_layers == (stopped ? model->stream_layer + 1 : model->n_layers),
        "%s: %d layers run, stream error in layer %d", image_path, result->n_layers,
        result->stream_layer);

  /* the reference lists the layers that run, and logits only when the model ran to its end */
  const uint8_t *p = expect;
  uint32_t layers;
  memcpy(&layers, p, 4);
  p += 4;
  CHECK((int)layers == result->n_layers, "%s: layer count %u, want %d", image_path, layers,
        result->n_layers);
  for (uint32_t l = 0; l < layers && l < (uint32_t)result->n_layers; l++) {
    uint32_t count;
    memcpy(&count, p, 4);
    p += 4;
    const tvm_eng_layer_out *out = &result->layer[l];
    CHECK((int)count == out->words, "%s layer %u: %d writes, want %u", image_path, l, out->words,
          count);
    int mismatches = 0;
    for (uint32_t k = 0; k < count; k++, p += 68) {
      uint32_t word;
      memcpy(&word, p, 4);
      if ((int)k >= out->words || out->word[k] != word || memcmp(out->data[k], p + 4, 64))
        mismatches++;
    }
    CHECK(mismatches == 0, "%s layer %u: %d words differ", image_path, l, mismatches);
    CHECK(out->buf == (int)((l + 1) & 1), "%s layer %u: buffer", image_path, l);
  }
  if (stopped)
    CHECK(p == expect + expect_bytes, "%s: logits after a stream error", image_path);
  else
    CHECK(memcmp(result->logits, p, (size_t)model->n_classes) == 0, "%s: logits", image_path);

  /* term stream against the dense weights */
  for (int l = 0; l < result->n_layers; l++) {
    const tvm_eng_layer *layer = &model->layer[l];
    const tvm_eng_layer_out *out = &result->layer[l];
    if (!out->pass || layer->kind == TVM_ENG_KIND_FC)
      continue;
    int64_t *rebuilt = calloc((size_t)layer->out_ch * layer->filter_size, sizeof(int64_t));
    int filters_seen = 0;
    for (int k = 0; k < out->pass_terms; k++) {
      const tvm_eng_term *term = &out->pass[k];
      if (term->first || term->eop)
        filters_seen += term->empty + !term->eop;
      if (term->eop)
        break;
      int position = layer->kind == TVM_ENG_KIND_DWCONV
                         ? term->tap
                         : term->ic * layer->kh * layer->kw + term->tap;
      rebuilt[(size_t)term->oc * layer->filter_size + position] +=
          (term->neg ? -1 : 1) * (1 << term->shift);
    }
    int same = filters_seen == layer->out_ch;
    for (int k = 0; k < layer->out_ch * layer->filter_size; k++)
      same &= rebuilt[k] == layer->weights[k];
    CHECK(same, "%s layer %d: term stream differs from the dense weights", image_path, l);
    free(rebuilt);
  }

  /* image checks */
  uint8_t *broken = malloc(image_bytes);
  memcpy(broken, image, image_bytes);
  broken[image_bytes / 2] ^= 0x10;
  CHECK(tvm_eng_check_crc(broken, image_bytes) == TVM_ENG_ERR_LOAD_CRC, "%s: CRC flip", image_path);
  memcpy(broken, image, image_bytes);
  broken[0] ^= 1;
  CHECK(tvm_eng_parse(model, broken, image_bytes) == TVM_ENG_ERR_MODEL_BAD, "%s: magic", image_path);
  memcpy(broken, image, image_bytes);
  broken[32 * model->n_layers] = (broken[32 * model->n_layers] & 0xF0) | 6;
  tvm_eng_model *second = malloc(sizeof *second);
  CHECK(tvm_eng_parse(second, broken, image_bytes) == TVM_ENG_ERR_MODEL_BAD, "%s: KIND 6",
        image_path);
  tvm_eng_free(second);

  /* RELU6_MAX of layer 0 at the top of its range and one past it */
  for (int limit = 127; limit <= 128; limit++) {
    memcpy(broken, image, image_bytes);
    broken[34] = (uint8_t)((broken[34] & 0x0F) | (limit & 15) << 4);
    broken[35] = (uint8_t)((broken[35] & 0xF0) | limit >> 4);
    int want = limit > 127 ? TVM_ENG_ERR_MODEL_BAD : TVM_ENG_OK;
    CHECK(tvm_eng_parse(second, broken, image_bytes) == want, "%s: RELU6_MAX %d", image_path,
          limit);
    tvm_eng_free(second);
  }
  free(second);
  free(broken);

  tvm_eng_result_free(skipped);
  tvm_eng_result_free(result);
  tvm_eng_free(model);
  free(model);
  free(image);
  free(features);
  free(expect);
}

static tvm_eng_model *load_model(const char *path)
{
  size_t bytes;
  uint8_t *image = read_file(path, &bytes);
  if (!image) {
    CHECK(0, "missing image %s", path);
    return NULL;
  }
  tvm_eng_model *model = malloc(sizeof *model);
  int status = tvm_eng_parse(model, image, bytes);
  free(image);
  CHECK(status == 0, "%s: parse: %s", path, model->error);
  if (status) {
    tvm_eng_free(model);
    free(model);
    return NULL;
  }
  return model;
}

static int same_plan(const tvm_eng_result *plan, const tvm_eng_result *run)
{
  int same = plan->n_layers == run->n_layers && plan->copy_word == run->copy_word &&
             plan->copy_buf == run->copy_buf && plan->terms == run->terms &&
             plan->has_logits == run->has_logits && plan->decide == run->decide;
  for (int l = 0; same && l < run->n_layers; l++) {
    const tvm_eng_layer_out *a = &plan->layer[l], *b = &run->layer[l];
    same = a->ran == b->ran && a->buf == b->buf && a->words == b->words && a->passes == b->passes &&
           a->pass_terms == b->pass_terms && !memcmp(a->word, b->word, sizeof(uint16_t) * a->words);
  }
  return same;
}

/* Input steps of a streaming layer since the stream start, the last KW of them kept */
typedef struct {
  uint8_t *steps;
  int received, bytes;
} input_steps;

static void keep_step(input_steps *input, int kw, const uint8_t *data, int bytes)
{
  if (!input->steps) {
    input->bytes = bytes;
    input->steps = calloc((size_t)kw, (size_t)bytes);
  }
  memcpy(input->steps + (size_t)(input->received % kw) * input->bytes, data, (size_t)bytes);
  input->received++;
}

/* Live terms of one run of a streaming convolution, recounted from the dense weights and the
   steps its producer wrote. Input channel c (depthwise: filter c) is dead when all of its
   segment lines are zero in the newest KW steps, or in fewer at the stream start. */
static uint64_t recount_live(const tvm_eng_model *model, const tvm_eng_layer *layer,
                             const input_steps *input, uint64_t *all, uint8_t *dead)
{
  int rows = model->sub_rows, segments = 1 << layer->in_ly, taps = layer->kh * layer->kw;
  for (int c = 0; c < layer->in_ch; c++) {
    dead[c] = 1;
    for (int back = 0; back < layer->kw && back < input->received; back++) {
      const uint8_t *step =
          input->steps + (size_t)((input->received - 1 - back) % layer->kw) * input->bytes;
      for (int k = 0; k < segments * rows; k++)
        dead[c] &= step[(size_t)((k / rows) * layer->in_ch + c) * rows + k % rows] == 0;
    }
  }

  uint64_t live = 0;
  *all = 0;
  for (int oc = 0; oc < layer->out_ch; oc++)
    for (int position = 0; position < layer->filter_size; position++) {
      int neg[2], shift[2], weight = layer->weights[(size_t)oc * layer->filter_size + position];
      int digits = tvm_eng_csd(weight, neg, shift);
      int c = layer->kind == TVM_ENG_KIND_DWCONV ? oc : position / taps;
      *all += (uint64_t)digits;
      live += dead[c] ? 0 : (uint64_t)digits;
    }
  *all <<= layer->out_ly;
  return live << layer->out_ly;
}

/* A channel is truly dead for the streaming pass of output segment sg when every byte that an
   unmasked lane reads from it, over the taps of the live kernel columns, is zero */
static void stream_truly_dead(const tvm_eng_model *model, const tvm_eng_layer *layer,
                              const input_steps *input, int sg, uint8_t *dead)
{
  int rows = model->sub_rows, level = layer->in_ly;
  memset(dead, 1, (size_t)layer->in_ch);
  for (int tap = 0; tap < layer->kh * layer->kw; tap++) {
    int back = layer->kw - 1 - tap % layer->kw;
    if (back >= input->received)
      continue;
    const uint8_t *step = input->steps + (size_t)((input->received - 1 - back) % layer->kw) * input->bytes;
    int v = (layer->sy2 ? 2 : 1) * sg + tap / layer->kw - layer->pad_y;
    int shift = v >= 0 ? v >> level : -((-v + (1 << level) - 1) >> level);
    int segment = v - shift * (1 << level);
    for (int lane = 0; lane < rows; lane++) {
      int row = lane + shift;
      if (row < 0 || row >= rows)
        continue;
      for (int c = 0; c < layer->in_ch; c++)
        if (step[(size_t)(segment * layer->in_ch + c) * rows + row])
          dead[c] = 0;
    }
  }
}

/* Bitmap word of a written step, bit by bit from its bytes */
static int bitmap_matches(const uint8_t *step, const uint8_t *word, int rows, int level, int channels)
{
  uint8_t want[TVM_ENG_WORD_BYTES] = {0};
  for (int c = 0; c < channels; c++)
    want[c >> 3] |= (uint8_t)(1 << (c & 7));
  for (int b = 0; b < (rows << level) * channels; b++)
    if (step[b]) {
      int c = (b / rows) % channels;
      want[c >> 3] &= (uint8_t)~(1 << (c & 7));
    }
  return !memcmp(want, word, sizeof want);
}

static int streaming_conv(const tvm_eng_layer *layer)
{
  return layer->kind == TVM_ENG_KIND_CONV || layer->kind == TVM_ENG_KIND_DWCONV ||
         layer->kind == TVM_ENG_KIND_PWCONV;
}

static void check_stream_gru(const char *path, int hop, const tvm_eng_layer *layer,
                             const tvm_eng_layer_out *on, const tvm_eng_layer_out *off,
                             const int8_t *x, int8_t *h, int start);

/* A streaming image over a stream of frames with a restart, against the model's own
   full-mode computation of the causal network and the packer's logits of every hop. With
   dead set, the image has dead channels that the live terms of its convolutions must show. */
static void test_stream(const char *path, const char *frames_path, const char *expect_path,
                        int restart, int dead)
{
  size_t frame_bytes, expect_bytes;
  uint8_t *frames = read_file(frames_path, &frame_bytes);
  uint8_t *expect = read_file(expect_path, &expect_bytes);
  int hops = (int)(frame_bytes / TVM_ENG_BANDS);
  tvm_eng_model *model = load_model(path);
  size_t record = 1 + TVM_ENG_MAX_CLASSES;
  if (!model || !frames || !expect || expect_bytes != (size_t)hops * record) {
    CHECK(0, "missing input for %s", path);
    return;
  }
  CHECK(model->stream, "%s: not a streaming image", path);
  tvm_eng_stream stream, skipping;
  tvm_eng_stream_init(&stream, model, hops);
  tvm_eng_stream_init(&skipping, model, 0);
  tvm_eng_result *plan = tvm_eng_result_new(), *result = tvm_eng_result_new();
  tvm_eng_result *skipped = tvm_eng_result_new();
  skipped->zero_skip = 1;
  const int base[2] = {0, TVM_ENG_WORDS - model->foot[1]};
  int decisions = 0, first_decision = -1, logits = 0, packer_differs = 0;
  int skip_differs = 0, fc_masks = 0, fc_differs = 0, conv_masked = 0, live_differs = 0;
  int mask_differs = 0, bitmap_differs = 0, cycle_differs = 0;
  long unsafe = 0, masked = 0, truly = 0;
  uint64_t dropped = 0, conv_live = 0, conv_all = 0;
  uint8_t vector[TVM_ENG_MAX_LAYERS][TVM_ENG_MAX_CH] = {{0}};
  input_steps inputs[TVM_ENG_MAX_LAYERS] = {{0}};
  int8_t state[TVM_ENG_MAX_LAYERS][TVM_ENG_GRU_UNITS_MAX] = {{0}};
  int gru_steps[TVM_ENG_MAX_LAYERS] = {0};

  for (int hop = 0; hop < hops; hop++) {
    if (hop == restart) {
      char message[200];
      int mismatches = tvm_eng_stream_check(model, &stream, message, sizeof message);
      CHECK(mismatches == 0, "%s: %d mismatches with full mode before the restart (%s)", path,
            mismatches, message);
      tvm_eng_stream_restart(&stream);
      tvm_eng_stream_restart(&skipping);
      for (int l = 0; l < model->n_layers; l++)
        inputs[l].received = 0;
      memset(gru_steps, 0, sizeof gru_steps);
    }
    const int8_t *frame = (const int8_t *)frames + (size_t)hop * TVM_ENG_BANDS;
    int stream_hop = hop < restart ? hop : hop - restart;

    tvm_eng_stream_hop(model, &stream, NULL, base, plan);
    int status = tvm_eng_stream_hop(model, &stream, frame, base, result);
    CHECK(status == 0 && (int)result->stream_hop == stream_hop, "%s hop %d: status %d, stream hop %u",
          path, hop, status, result->stream_hop);
    CHECK(same_plan(plan, result), "%s hop %d: the plan differs from the run", path, hop);

    /* Skipping keeps every result. A convolution masks by the bitmaps of its ring, or not at
       all without them, and an FC masks the zero bytes of the newest vector step its producer
       wrote. */
    tvm_eng_stream_hop(model, &skipping, frame, base, skipped);
    skip_differs += !same_writes(result, skipped) || skipped->all_terms != result->terms ||
                    result->dropped != 0;
    dropped += skipped->dropped;
    for (int l = 0; l < skipped->n_layers; l++) {
      const tvm_eng_layer *layer = &model->layer[l];
      const tvm_eng_layer_out *out = &skipped->layer[l];
      for (int pass = 0; pass < out->passes && out->pass; pass++)
        for (int c = 0; c < layer->in_ch; c++)
          if (layer->kind == TVM_ENG_KIND_FC)
            fc_differs += mask_bit(out->dead[0], c) != (vector[l][c] == 0);
          else if (!layer->ring_bitmap && layer->kind != TVM_ENG_KIND_GRU)
            conv_masked += mask_bit(out->dead[pass], c);
      fc_masks += out->ran && layer->kind == TVM_ENG_KIND_FC;
      if (out->ran && layer->kind == TVM_ENG_KIND_GRU)
        check_stream_gru(path, hop, layer, out, &result->layer[l], (const int8_t *)vector[l],
                         state[l], gru_steps[l]++ == 0);
      else if (out->ran && out->pass)
        check_passes(path, l, layer, out);
      if (out->ran && layer->out_vector && !layer->last)
        memcpy(vector[l + 1], out->data[0], (size_t)out->words * TVM_ENG_WORD_BYTES);
    }

    /* Live terms, the same with skipping on and off. They are the terms retired with skipping
       everywhere but in the convolutions, which are recounted. */
    live_differs += result->live_terms != skipped->live_terms;
    for (int l = 0; l < result->n_layers; l++) {
      const tvm_eng_layer *layer = &model->layer[l];
      const tvm_eng_layer_out *out = &result->layer[l];
      if (l == 0)
        keep_step(&inputs[0], layer->kw, result->copy_data, TVM_ENG_WORD_BYTES);
      else if (result->layer[l - 1].ran)
        keep_step(&inputs[l], layer->kw, result->layer[l - 1].data[0],
                  layer->in_step_words * TVM_ENG_WORD_BYTES);
      if (!out->ran)
        continue;
      if (!streaming_conv(layer)) {
        live_differs += out->live_terms != skipped->layer[l].terms;
        continue;
      }
      const tvm_eng_layer_out *on = &skipped->layer[l];
      uint8_t dead[TVM_ENG_MAX_CH], lanes[TVM_ENG_MAX_CH];
      uint64_t all, live = recount_live(model, layer, &inputs[l], &all, dead);
      live_differs += out->live_terms != live || on->live_terms != live ||
                      out->all_terms != all || out->terms != all ||
                      on->terms != (layer->ring_bitmap ? live : all);
      conv_live += live;
      conv_all += all;

      /* the mask against the rule read from the data, and each masked channel against the
         bytes its lanes read */
      uint64_t cycles = 0;
      for (int pass = 0; pass < on->passes; pass++) {
        int live_inputs = 0;
        stream_truly_dead(model, layer, &inputs[l], pass, lanes);
        for (int c = 0; c < layer->in_ch; c++) {
          int bit = mask_bit(on->dead[pass], c);
          mask_differs += layer->ring_bitmap && bit != dead[c];
          unsafe += bit && !lanes[c];
          masked += bit;
          truly += lanes[c];
          live_inputs += !bit;
        }
        cycles += pass == 0 || live_inputs ? layer->decode_cycles : 0;
        undecoded_passes += pass > 0 && !live_inputs;
      }
      cycle_differs += on->decode_cycles != cycles ||
                       out->decode_cycles != (uint64_t)out->passes * layer->decode_cycles;
    }

    /* every write lands in its ring or output word, inside the region */
    for (int l = 0; l < result->n_layers; l++) {
      const tvm_eng_layer *layer = &model->layer[l];
      const tvm_eng_layer_out *out = &result->layer[l];
      if (!out->ran)
        continue;
      int buf = layer->last ? layer->out_buf : model->layer[l + 1].ring_buf;
      int low = base[buf] + (layer->last ? layer->out_base : model->layer[l + 1].ring_base);
      int high = layer->last ? low + layer->out_step_words
                             : low + model->layer[l + 1].ring_depth * model->layer[l + 1].ring_words;
      int bitmap = !layer->last && model->layer[l + 1].ring_bitmap;
      int inside = out->words == layer->out_step_words + bitmap && out->buf == buf;
      for (int k = 0; k < out->words; k++)
        inside &= out->word[k] >= low && out->word[k] < high && out->word[k] >= base[buf] &&
                  out->word[k] < base[buf] + model->foot[buf] &&
                  out->word[k] == out->word[0] + k;
      CHECK(inside, "%s hop %d layer %d: writes outside the ring", path, hop, l);
      if (bitmap && inside)
        bitmap_differs += !bitmap_matches(out->data[0], out->data[layer->out_step_words],
                                          model->sub_rows, layer->out_ly, layer->out_ch);
    }
    int silent = 1;
    for (int y = 0; y < TVM_ENG_BANDS; y++)
      silent &= frame[y] == 0;
    uint8_t copy_bitmap[TVM_ENG_WORD_BYTES] = {(uint8_t)silent};
    bitmap_differs += result->copy_words != 1 + model->layer[0].ring_bitmap ||
                      memcmp(result->copy_bitmap, copy_bitmap, sizeof copy_bitmap) != 0;
    int copied = result->copy_data[40] == 0 && result->copy_data[63] == 0;
    for (int y = 0; y < TVM_ENG_BANDS; y++) {
      int byte = (y & ((1 << model->ly0) - 1)) * model->sub_rows + (y >> model->ly0);
      copied &= (int8_t)result->copy_data[byte] == frame[y];
    }
    CHECK(copied, "%s hop %d: copy word", path, hop);

    const uint8_t *packer = expect + (size_t)hop * record;
    packer_differs += packer[0] != result->has_logits ||
                      (result->has_logits &&
                       memcmp(packer + 1, result->logits, (size_t)model->n_classes));

    /* hop 0 runs every layer, and odd hops after a decimating first layer run only a last FC
       layer, because every other layer waits for a new input step */
    for (int l = 0; l < model->n_layers; l++) {
      int every_hop = model->layer[l].last && model->layer[l].kind == TVM_ENG_KIND_FC;
      CHECK(stream_hop || result->layer[l].ran, "%s hop %d: layer %d idle at the stream start",
            path, hop, l);
      CHECK(!(model->layer[0].sx2 && (stream_hop & 1)) || result->layer[l].ran == every_hop,
            "%s hop %d: layer %d %s on an odd step of layer 0", path, hop, l,
            result->layer[l].ran ? "runs" : "is idle");
    }

    logits += result->has_logits;
    if (result->decide) {
      decisions++;
      if (first_decision < 0 || stream_hop < first_decision)
        first_decision = stream_hop;
    }
    CHECK(!result->decide || stream_hop >= model->warmup, "%s hop %d: decision in warm-up", path,
          hop);
  }
  char message[200];
  int mismatches = tvm_eng_stream_check(model, &stream, message, sizeof message);
  CHECK(mismatches == 0, "%s: %d mismatches with full mode (%s)", path, mismatches, message);
  CHECK(packer_differs == 0, "%s: logits of %d hops differ from the packer's", path,
        packer_differs);
  CHECK(skip_differs == 0 && conv_masked == 0 && fc_differs == 0 && mask_differs == 0,
        "%s: with skipping, %d hops differ, %d inputs of convolutions without bitmaps, %d of "
        "convolutions with bitmaps and %d FC elements masked wrongly",
        path, skip_differs, conv_masked, mask_differs, fc_differs);
  CHECK(unsafe == 0, "%s: %ld masked channels of a streaming pass read a nonzero byte", path,
        unsafe);
  CHECK(bitmap_differs == 0, "%s: %d bitmap words or copies differ from their steps", path,
        bitmap_differs);
  CHECK(cycle_differs == 0, "%s: decode cycles of %d streaming runs differ", path, cycle_differs);
  CHECK(!dead || !model->layer[1].ring_bitmap || masked > 0,
        "%s: no channel masked in a network with dead channels and bitmaps", path);
  CHECK(live_differs == 0, "%s: live terms differ from the recount in %d places", path,
        live_differs);
  CHECK(dead ? conv_live < conv_all : conv_live <= conv_all,
        "%s: %llu live terms of %llu in the convolutions", path, (unsigned long long)conv_live,
        (unsigned long long)conv_all);
  int fc_last = model->layer[model->n_layers - 1].kind == TVM_ENG_KIND_FC;
  CHECK(hops - restart <= model->warmup ||
            (decisions > 0 && (fc_last ? first_decision == model->warmup
                                       : first_decision >= model->warmup)),
        "%s: %d decisions over %d hops, first at stream hop %d, warm-up %d", path, decisions, hops,
        first_decision, model->warmup);

  /* From WARMUP on, the logits do not depend on the frames before the start: a stream with
     more frames in front, by a whole number of decimation periods, gives the same ones. A GRU
     reaches back to the start through its state, so in a network with one the input step of
     the newest h' must be the same instead. */
  int gru = -1;
  for (int l = model->n_layers - 1; l > 0; l--)
    if (model->layer[l].kind == TVM_ENG_KIND_GRU)
      gru = l;
  uint8_t gru_input[2][TVM_ENG_WORD_BYTES];
  memset(gru_input, 0, sizeof gru_input);
  int period = 1;
  for (int l = 0; l < model->n_layers; l++)
    period <<= model->layer[l].sx2;
  int prefix = 4 * period;
  tvm_eng_stream plain, longer;
  tvm_eng_stream_init(&plain, model, 0);
  tvm_eng_stream_init(&longer, model, 0);
  int8_t extra[TVM_ENG_BANDS];
  srand((unsigned)hops);
  for (int hop = 0; hop < prefix; hop++) {
    for (int y = 0; y < TVM_ENG_BANDS; y++)
      extra[y] = (int8_t)(rand() % 256 - 128);
    tvm_eng_stream_hop(model, &longer, extra, base, plan);
  }
  int compared = 0, depends = 0;
  for (int hop = 0; hop < hops; hop++) {
    const int8_t *frame = (const int8_t *)frames + (size_t)hop * TVM_ENG_BANDS;
    tvm_eng_stream_hop(model, &plain, frame, base, result);
    tvm_eng_stream_hop(model, &longer, frame, base, plan);
    if (gru > 0 && result->layer[gru - 1].ran)
      memcpy(gru_input[0], result->layer[gru - 1].data[0], TVM_ENG_WORD_BYTES);
    if (gru > 0 && plan->layer[gru - 1].ran)
      memcpy(gru_input[1], plan->layer[gru - 1].data[0], TVM_ENG_WORD_BYTES);
    if (hop < model->warmup || !result->has_logits)
      continue;
    compared++;
    if (gru > 0)
      depends += memcmp(gru_input[0], gru_input[1], TVM_ENG_WORD_BYTES) != 0;
    else
      depends += memcmp(result->logits, plan->logits, (size_t)model->n_classes) != 0;
  }
  CHECK(depends == 0, "%s: %d of %d hops after warm-up depend on frames before the start", path,
        depends, compared);
  tvm_eng_stream_free(&plain);
  tvm_eng_stream_free(&longer);

  /* the check sees a changed step */
  for (int l = 0; l < model->n_layers; l++)
    if (stream.produced[l] > 1) {
      stream.history[l][(size_t)TVM_ENG_WORD_BYTES * model->layer[l].out_step_words] ^= 1;
      CHECK(tvm_eng_stream_check(model, &stream, message, sizeof message) > 0,
            "%s: a changed step of layer %d goes unseen", path, l);
      break;
    }
  printf("%s: %d hops, restart at %d, warm-up %d, %d logits, %d decisions, %d FC masks, %llu "
         "weights dropped, %llu of %llu convolution terms live, %ld channel passes masked, %ld "
         "truly dead\n",
         path, hops, restart, model->warmup, logits, decisions, fc_masks,
         (unsigned long long)dropped, (unsigned long long)conv_live, (unsigned long long)conv_all,
         masked, truly);
  for (int l = 0; l < model->n_layers; l++)
    free(inputs[l].steps);

  tvm_eng_stream_free(&skipping);
  tvm_eng_result_free(skipped);
  tvm_eng_result_free(plan);
  tvm_eng_result_free(result);
  tvm_eng_stream_free(&stream);
  tvm_eng_free(model);
  free(model);
  free(frames);
  free(expect);
}

/* Terms of the first hop of a stream, in which every layer runs, against the packer's count */
static void test_stream_terms(const char *path, long long want)
{
  tvm_eng_model *model = load_model(path);
  if (!model)
    return;
  tvm_eng_stream stream;
  tvm_eng_stream_init(&stream, model, 0);
  tvm_eng_result *plan = tvm_eng_result_new();
  const int base[2] = {0, 0};
  tvm_eng_stream_hop(model, &stream, NULL, base, plan);
  CHECK((long long)plan->terms == want, "%s: %llu terms in the first hop, want %lld", path,
        (unsigned long long)plan->terms, want);

  /* the hop count saturates, and decisions go on */
  int8_t frame[TVM_ENG_BANDS] = {0};
  stream.hops = TVM_ENG_HOPS_MAX - 1;
  for (int hop = 0; hop < 3; hop++)
    tvm_eng_stream_hop(model, &stream, frame, base, plan);
  CHECK(stream.hops == TVM_ENG_HOPS_MAX && plan->stream_hop == TVM_ENG_HOPS_MAX &&
            (plan->decide || !plan->has_logits),
        "%s: hop count %u after saturation", path, stream.hops);
  tvm_eng_result_free(plan);
  tvm_eng_stream_free(&stream);
  tvm_eng_free(model);
  free(model);
}

/* Decode cycles of one pass of every layer against the packer's own walk, a comma-separated
   list with 0 for the layers that have no weight stream */
static void test_cycles(const char *path, const char *list)
{
  tvm_eng_model *model = load_model(path);
  if (!model)
    return;
  const char *next = list;
  int layers = 0, differ = 0;
  while (*next && layers < model->n_layers) {
    char *end;
    long want = strtol(next, &end, 10);
    differ += end == next || (long)model->layer[layers].decode_cycles != want;
    layers++;
    next = *end == ',' ? end + 1 : end;
  }
  CHECK(!differ && layers == model->n_layers && !*next,
        "%s: decode cycles per layer differ from the packer's %s", path, list);
  tvm_eng_free(model);
  free(model);
}

/* Footprint of a streaming image, and bitmap words on exactly the rings of its convolutions */
static void test_foot(const char *path, int foot0, int foot1)
{
  tvm_eng_model *model = load_model(path);
  if (!model)
    return;
  int rings = 1;
  for (int l = 0; l < model->n_layers; l++) {
    const tvm_eng_layer *layer = &model->layer[l];
    rings &= layer->ring_words == layer->in_step_words + layer->ring_bitmap &&
             (!layer->ring_bitmap || streaming_conv(layer));
  }
  CHECK(model->foot[0] == foot0 && model->foot[1] == foot1 && rings,
        "%s: footprint %d and %d, want %d and %d, rings %s", path, model->foot[0], model->foot[1],
        foot0, foot1, rings ? "sized to their steps" : "not sized to their steps");
  tvm_eng_free(model);
  free(model);
}

/* Bind footprint check of two images */
static void test_fits(const char *first_path, const char *second_path, int want)
{
  tvm_eng_model *first = load_model(first_path), *second = load_model(second_path);
  if (first && second)
    CHECK(tvm_eng_fits(first, second) == want && tvm_eng_fits(second, first) == want,
          "%s beside %s: fit %d, want %d", first_path, second_path, tvm_eng_fits(first, second),
          want);
  tvm_eng_model *models[2] = {first, second};
  for (int k = 0; k < 2; k++)
    if (models[k]) {
      tvm_eng_free(models[k]);
      free(models[k]);
    }
}

/* INT8 dense terms */

/* Non-adjacent form by the 3n trick, as an independent check of the recode */
static int naf_digit(int weight, int bit)
{
  int magnitude = weight < 0 ? -weight : weight;
  int plus = ((3 * magnitude) >> 1) & ~(magnitude >> 1);
  int minus = (magnitude >> 1) & ~((3 * magnitude) >> 1);
  int digit = ((plus >> bit) & 1) - ((minus >> bit) & 1);
  return weight < 0 ? -digit : digit;
}

static void test_csd8(void)
{
  for (int weight = -128; weight < 128; weight++) {
    int digit[8], sum = 0, nonzero = 0;
    int count = tvm_eng_csd8(weight, digit);
    for (int k = 0; k < 8; k++) {
      sum += digit[k] * (1 << k);
      nonzero += digit[k] != 0;
      CHECK(digit[k] == naf_digit(weight, k), "INT8 CSD of %d: digit %d is %d, want %d", weight,
            k, digit[k], naf_digit(weight, k));
      CHECK(k == 0 || !digit[k] || !digit[k - 1], "INT8 CSD of %d: adjacent digits at %d", weight,
            k);
    }
    CHECK(sum == weight && count == nonzero, "INT8 CSD of %d sums to %d", weight, sum);
  }

  /* every INT8 value in one pass: element i, lane l holds l + 64 i - 128 */
  tvm_eng_layer layer;
  memset(&layer, 0, sizeof layer);
  layer.kind = TVM_ENG_KIND_FC;
  layer.w8 = 1;
  layer.in_ch = 4;
  layer.out_ch = 64;
  layer.weights = malloc(256);
  for (int o = 0; o < 64; o++)
    for (int i = 0; i < 4; i++)
      layer.weights[o * 4 + i] = (int8_t)(o + 64 * i - 128);
  tvm_eng_term list[20];
  int count = tvm_eng_pass_terms(&layer, NULL, list);
  CHECK(count == 17 && list[16].eop && list[16].empty == 0, "INT8 pass of 4 elements: %d entries",
        count);
  int rebuilt[4][64] = {{0}};
  for (int k = 0; k < 16 && k < count; k++) {
    const tvm_eng_term *t = &list[k];
    int cycle = k & 3, element = k >> 2;
    CHECK(t->dense && !t->eop && !t->h && t->oc == 0 && t->ic == element,
          "INT8 term %d: dense %d oc %d ic %d", k, t->dense, t->oc, t->ic);
    CHECK(t->first == (k == 0) && t->last == (k == 15), "INT8 term %d: first %d last %d", k,
          t->first, t->last);
    for (int lane = 0; lane < 64; lane++) {
      if (!((t->lane_nz >> lane) & 1))
        continue;
      int shift = t->lane_shift[lane];
      CHECK(shift >> 1 == cycle, "INT8 term %d lane %d: shift %d in cycle %d", k, lane, shift,
            cycle);
      rebuilt[element][lane] += (((t->lane_neg >> lane) & 1) ? -1 : 1) * (1 << shift);
    }
  }
  for (int i = 0; i < 4; i++)
    for (int lane = 0; lane < 64; lane++)
      CHECK(rebuilt[i][lane] == lane + 64 * i - 128, "INT8 value %d rebuilt as %d",
            lane + 64 * i - 128, rebuilt[i][lane]);

  /* the digits of the specification's example lanes */
  static const struct {
    int weight, digit[4];
  } example[] = {{9, {1, 8, 0, 0}}, {-128, {0, 0, 0, -128}}, {107, {-1, -4, -16, 128}}};
  for (int e = 0; e < 3; e++) {
    layer.weights[0] = (int8_t)example[e].weight;
    tvm_eng_pass_terms(&layer, NULL, list);
    for (int cycle = 0; cycle < 4; cycle++) {
      const tvm_eng_term *t = &list[cycle];
      int value = (t->lane_nz & 1) ? ((t->lane_neg & 1) ? -1 : 1) * (1 << t->lane_shift[0]) : 0;
      CHECK(value == example[e].digit[cycle], "INT8 weight %d cycle %d: %d, want %d",
            example[e].weight, cycle, value, example[e].digit[cycle]);
    }
  }

  /* skipping: elements 0 and 3 dead, then all dead */
  uint64_t dead[TVM_ENG_MASK_WORDS] = {0x9};
  count = tvm_eng_pass_terms(&layer, dead, list);
  CHECK(count == 9 && list[0].ic == 1 && list[0].first && list[7].ic == 2 && list[7].last,
        "INT8 pass with elements 0 and 3 dead: %d entries", count);
  dead[0] = 0xF;
  count = tvm_eng_pass_terms(&layer, dead, list);
  CHECK(count == 5 && list[0].ic == 0 && list[0].first && list[3].last,
        "INT8 pass with every element dead: %d entries", count);
  free(layer.weights);
}

/* Gate stage */

static double sigmoid(double v) { return 1.0 / (1.0 + exp(-v)); }

static void test_gate(void)
{
  for (int k = 0; k < 512; k++) {
    int ts = (int)floor(256.0 * sigmoid(k / 64.0) + 0.5);
    int tt = (int)floor(128.0 * tanh(k / 64.0) + 0.5);
    ts = ts > 255 ? 255 : ts;
    tt = tt > 127 ? 127 : tt;
    CHECK(tvm_eng_gate_sigmoid(k) == ts && tvm_eng_gate_tanh(k) == tt,
          "gate tables at %d: %d %d, want %d %d", k, tvm_eng_gate_sigmoid(k), tvm_eng_gate_tanh(k),
          ts, tt);
    CHECK(tvm_eng_gate_sigmoid(-k) == 256 - ts && tvm_eng_gate_tanh(-k) == -tt,
          "gate tables at %d", -k);
  }
  CHECK(tvm_eng_gate_sigmoid(328) == 254 && tvm_eng_gate_sigmoid(329) == 255 &&
            tvm_eng_gate_tanh(164) == 126 && tvm_eng_gate_tanh(165) == 127,
        "gate table saturation points");
  CHECK(tvm_eng_gate_index(-2048) == -512 && tvm_eng_gate_index(2047) == 512 &&
            tvm_eng_gate_index(-3) == -1 && tvm_eng_gate_index(-2) == 0 &&
            tvm_eng_gate_index(1) == 0 && tvm_eng_gate_index(2) == 1,
        "gate table index rounding");
  CHECK(tvm_eng_gate_sigmoid(512) == 255 && tvm_eng_gate_sigmoid(-512) == 1 &&
            tvm_eng_gate_tanh(1022) == 127 && tvm_eng_gate_tanh(-1023) == -127,
        "gate tables past index 511");
  CHECK(tvm_eng_gate_step(256, -512, 384, -100, 50) == 75, "gate step of the example: %d, want 75",
        tvm_eng_gate_step(256, -512, 384, -100, 50));

  /* Table edges against float: indices 0 and past 511 for r, z and n, with h at its ends and
     |b| up to 1.0. At least 99% must lie within 2/128, the target of a whole step. None may be
     off by 3/128, because r and z are off by at most 1/256 and the tanh input by its rounding
     to 1/64, which adds up to about 2 LSB at the steepest point. */
  static const int gates[] = {-2048, -2047, -2046, -2045, -2044, -3,   -2,
                              -1,    0,     1,     2,     2043,  2044, 2047};
  static const int biases[] = {-256, -100, 0, 100, 255};
  static const int states[] = {-127, -64, -1, 0, 1, 64, 127};
  int cases = 0, worst_case = 0, within = 0;
  double worst = 0.0;
  for (size_t ir = 0; ir < sizeof gates / sizeof *gates; ir++)
    for (size_t iz = 0; iz < sizeof gates / sizeof *gates; iz++)
      for (size_t ia = 0; ia < sizeof gates / sizeof *gates; ia++)
        for (size_t ib = 0; ib < sizeof biases / sizeof *biases; ib++)
          for (size_t ih = 0; ih < sizeof states / sizeof *states; ih++) {
            int g_r = gates[ir], g_z = gates[iz], a = gates[ia], b = biases[ib], h = states[ih];
            int got = tvm_eng_gate_step(g_r, g_z, b, a, h);
            double r = sigmoid(g_r / 256.0), z = sigmoid(g_z / 256.0);
            double n = tanh(a / 256.0 + r * b / 256.0);
            double want = 128.0 * (n + z * (h / 128.0 - n));
            double error = fabs(got - want);
            CHECK(got >= -127 && got <= 127, "gate step (%d, %d, %d, %d, %d) gives %d", g_r, g_z,
                  b, a, h, got);
            if (error > worst) {
              worst = error;
              worst_case = cases;
            }
            CHECK(error < 3.0, "gate step (%d, %d, %d, %d, %d): %d, float %.3f", g_r, g_z, b, a,
                  h, got, want);
            within += error <= 2.0;
            cases++;
          }
  CHECK(within >= 0.99 * cases, "gate step: %d of %d cases within 2 LSB", within, cases);
  printf("gate step: %d cases at the table edges, %d within 2 LSB, worst %.3f LSB (case %d)\n",
         cases, within, worst, worst_case);
}

/* A small streaming GRU network built from the specification: CONV 3x3 with SY2 and SX2,
   GAPOOL, an optional INT8 FC in front, the GRU and an INT8 FC to the classes. Unit 1 has
   no weight and no bias, so its state stays 0 and its h element is always dead. */
typedef struct {
  int channels, front, inputs, units, classes;
  int gru, last;                  /* layer indices */
  int8_t *gru_weights;            /* [block][unit] */
  int32_t bias[4 * 64];
  uint32_t mult[4 * 64];
  int shift[4 * 64];
} gru_net;

enum {
  BAD_NONE,
  BAD_FULL,
  BAD_UNITS,
  BAD_W8,
  BAD_CLAMP,
  BAD_KERNEL,
  BAD_STRIDE,
  BAD_PAD,
  BAD_LAST,
  BAD_DEPTH,
  BAD_BUFFER,
  BAD_OFFSET,
  BAD_BYTES,
  BAD_RECORDS,
  BAD_FC_GATE,
  BAD_CONV_W8,
  BAD_FC8_BYTES,
  BAD_COUNT
};

static const char *bad_names[BAD_COUNT] = {
    "none",     "full model", "H of 65", "W8 of 0",      "CLAMP 1",    "3x3 kernel",
    "SY2",      "PAD_Y 1",    "GRU last", "output ring R 1", "output ring buffer",
    "W_OFFSET 16", "W_BYTES short", "records past the trailer", "GATE on an FC", "W8 on a CONV",
    "INT8 FC W_BYTES short"};

static void put16(uint8_t *p, uint32_t value)
{
  p[0] = (uint8_t)value;
  p[1] = (uint8_t)(value >> 8);
}

static void put_record(uint8_t *image, uint32_t offset, int32_t bias, uint32_t mult, int shift)
{
  uint64_t record = ((uint64_t)(uint32_t)bias & 0xFFFFFFu) | (uint64_t)mult << 24 |
                    (uint64_t)shift << 56;
  for (int k = 0; k < 8; k++)
    image[offset + k] = (uint8_t)(record >> (8 * k));
}

typedef struct {
  int kind, kh, kw, sy2, sx2, pad_y, pad_x, clamp, w8, in_ch, out_ch;
  uint32_t w_offset, w_bytes, p_offset;
  int ring_base, ring_buf, depth, words, out_base, out_buf;
} test_desc;

static void put_desc(uint8_t *image, int l, const test_desc *d)
{
  uint8_t *p = image + 32 * (l + 1);
  uint32_t bits = (uint32_t)d->kind | (uint32_t)d->kh << 4 | (uint32_t)d->kw << 7 |
                  (uint32_t)d->sy2 << 10 | (uint32_t)d->sx2 << 11 | (uint32_t)d->pad_y << 12 |
                  (uint32_t)d->pad_x << 15 | (uint32_t)d->clamp << 18 | (uint32_t)d->w8 << 28;
  memset(p, 0, 32);
  for (int k = 0; k < 4; k++)
    p[k] = (uint8_t)(bits >> (8 * k));
  p[4] = (uint8_t)(d->in_ch - 1);
  p[5] = (uint8_t)(d->out_ch - 1);
  put16(p + 8, d->w_offset);
  put16(p + 10, d->w_bytes);
  put16(p + 12, d->p_offset);
  put16(p + 16, (uint32_t)d->ring_base | (uint32_t)d->ring_buf << 12);
  p[18] = (uint8_t)d->depth;
  p[19] = (uint8_t)d->words;
  put16(p + 21, (uint32_t)d->out_base | (uint32_t)d->out_buf << 12);
}

static int random_int(int low, int high) { return low + rand() % (high - low + 1); }

/* Returns the image size. FC blocks have E = 32 below 33 outputs, which every FC here has. */
static int gru_image(uint8_t *image, gru_net *net, int bad)
{
  int c0 = net->channels, units = net->units, inputs = net->front ? net->inputs : c0;
  int layers = 4 + net->front, gru = 2 + net->front, last = gru + 1;
  int span = inputs + units, block = units > 32 ? 64 : 32;
  uint32_t at = 32u * (1 + (uint32_t)layers);
  test_desc d[6];
  memset(image, 0, TVM_ENG_IMAGE_MAX);
  memset(d, 0, sizeof d);
  net->inputs = inputs;
  net->gru = gru;
  net->last = last;

  /* layer 0: CONV 3x3, SY2 and SX2, ReLU, one dense INT4 entry per weight */
  d[0] = (test_desc){0, 3, 3, 1, 1, 1, 2, 1, 0, 1, c0, at, (uint32_t)(9 * c0), 0, 0, 0, 3, 1, 0, 0};
  for (int k = 0; k < 9 * c0; k++)
    image[at + k] = (uint8_t)(random_int(1, 15) & 15);
  at = (at + 9u * c0 + 31) & ~31u;

  /* layer 1: GAPOOL of 20 rows, ReLU */
  int gap_words = (c0 * 20 + 63) / 64;
  d[1] = (test_desc){4, 1, 1, 0, 0, 0, 0, 1, 0, c0, c0, 0, 0, 0, 0, 1, 1, gap_words, 0, 0};

  /* front FC, INT8, ReLU */
  int8_t front[64][64];
  if (net->front) {
    d[2] = (test_desc){5, 1, 1, 0, 0, 0, 0, 1, 1, c0, inputs, at, 32u * c0, 0, 3, 0, 1, 1, 0, 0};
    for (int o = 0; o < inputs; o++)
      for (int i = 0; i < c0; i++) {
        front[o][i] = (int8_t)random_int(-128, 127);
        image[at + 32 * i + o] = (uint8_t)front[o][i];
      }
    at += 32u * c0;
  }

  /* GRU: input ring in the buffer that the producer does not use, output ring right after it */
  int gru_buf = net->front ? 1 : 0, gru_base = net->front ? gap_words : 3;
  d[gru] = (test_desc){7, 1, 1, 0, 0, 0, 0, 3, 1, inputs, units, at,
                       (uint32_t)(3 * span * block), 0, gru_base, gru_buf, 1, 1, 0, 0};
  net->gru_weights = realloc(net->gru_weights, (size_t)3 * span * units);
  for (int k = 0; k < 3 * span; k++)
    for (int u = 0; u < units; u++) {
      int8_t w = u == 1 ? 0 : (int8_t)random_int(-128, 127);
      net->gru_weights[(size_t)k * units + u] = w;
      image[at + (uint32_t)(block * k + u)] = (uint8_t)w;
    }
  at += (uint32_t)(3 * span * block);

  /* last FC, INT8, no clamp, output word in the other buffer */
  d[last] = (test_desc){5, 1, 1, 0, 0, 0, 0, 0, 1, units, net->classes, at, 32u * units, 0,
                        gru_base + 1, gru_buf, 2, 1, 0, !gru_buf};
  int8_t head[16][64];
  for (int o = 0; o < net->classes; o++)
    for (int u = 0; u < units; u++) {
      head[o][u] = (int8_t)random_int(-128, 127);
      image[at + 32 * u + o] = (uint8_t)head[o][u];
    }
  at += 32u * units;
  int end[2] = {3, gap_words};
  end[gru_buf] = gru_base + 3;
  if (net->front)
    end[0] = 4;
  d[last].out_base = end[!gru_buf];
  end[!gru_buf]++;

  /* records */
  for (int l = 0; l < layers; l++) {
    int records = l == gru ? 4 * units : d[l].out_ch;
    d[l].p_offset = at;
    for (int c = 0; c < records; c++) {
      int32_t bias = 0;
      uint32_t mult = 1;
      int shift = 0;
      if (l == 0) {
        bias = random_int(-40, 40);
        mult = 3;
        shift = 3;
      } else if (l == 1) {
        bias = c == 2 ? -100000 : 0;    /* channel 2 stays 0, a dead x element */
        mult = 3277;
        shift = 16;
      } else if (l == gru) {
        int u = c % units;
        bias = u == 1 ? 0 : random_int(-20000, 20000);
        mult = u == 1 ? 1 : (uint32_t)random_int(300, 3000);
        shift = 16;
        if (c / units == 0 && u == 3)
          mult = 200000;                /* r of unit 3 saturates often */
        net->bias[c] = bias;
        net->mult[c] = mult;
        net->shift[c] = shift;
      } else {
        bias = random_int(-3000, 3000);
        mult = 300;
        shift = 16;
      }
      put_record(image, at + 8u * c, bias, mult, shift);
    }
    at += 8u * records;
  }
  int size = (int)((at + 8 + 7) & ~7u);

  switch (bad) {
  case BAD_UNITS: d[gru].out_ch = 65; d[last].in_ch = 65; break;
  case BAD_W8: d[gru].w8 = 0; break;
  case BAD_CLAMP: d[gru].clamp = 1; break;
  case BAD_KERNEL: d[gru].kh = d[gru].kw = 3; break;
  case BAD_STRIDE: d[gru].sy2 = 1; break;
  case BAD_PAD: d[gru].pad_y = 1; break;
  case BAD_DEPTH: d[last].depth = 1; break;
  case BAD_BUFFER:
    d[last].ring_buf = !gru_buf;
    d[last].ring_base = end[!gru_buf];
    d[last].out_buf = gru_buf;
    d[last].out_base = end[gru_buf] + 2;
    break;
  case BAD_OFFSET: d[gru].w_offset += 16; break;
  case BAD_BYTES: d[gru].w_bytes--; break;
  case BAD_RECORDS: d[gru].p_offset = (uint32_t)size - 8 - 8u * (4 * units - 1); break;
  case BAD_FC_GATE: d[last].clamp = 3; break;
  case BAD_CONV_W8: d[0].w8 = 1; break;
  case BAD_FC8_BYTES: d[last].w_bytes--; break;
  default: break;
  }
  int n_layers = bad == BAD_LAST ? gru + 1 : layers;
  for (int l = 0; l < n_layers; l++)
    put_desc(image, l, &d[l]);

  image[0] = 0x54, image[1] = 0x56, image[2] = 0x57, image[3] = 0x4B;
  image[4] = (uint8_t)n_layers;
  image[5] = (uint8_t)(bad == BAD_LAST ? units : net->classes);
  image[6] = bad == BAD_FULL ? 0x11 : 0x01;
  image[7] = bad != BAD_FULL;
  put16(image + 8, (uint32_t)size);
  put16(image + 10, 2);
  put16(image + 12, bad == BAD_FULL ? 768u : (uint32_t)end[0] + (bad == BAD_BUFFER ? 8 : 0));
  put16(image + 14, bad == BAD_FULL ? 768u : (uint32_t)end[1] + (bad == BAD_BUFFER ? 8 : 0));
  uint32_t crc = tvm_eng_crc32(image, (size_t)size - 8);
  for (int k = 0; k < 4; k++)
    image[size - 8 + k] = (uint8_t)(crc >> (8 * k));
  return size;
}

/* The GRU step written out from the specification, apart from the model's own */
static int spec_requant(int64_t acc, int32_t bias, uint32_t mult, int shift, int low, int high)
{
  int64_t p = (acc + bias) * (int64_t)mult;
  int64_t r = shift ? (p + ((int64_t)1 << (shift - 1))) >> shift : p;
  return (int)(r < low ? low : r > high ? high : r);
}

static int table_sigmoid(int i)
{
  int k = i < 0 ? -i : i, value = (int)floor(256.0 * sigmoid((k > 511 ? 511 : k) / 64.0) + 0.5);
  value = value > 255 ? 255 : value;
  return i < 0 ? 256 - value : value;
}

static int table_tanh(int i)
{
  int k = i < 0 ? -i : i, value = (int)floor(128.0 * tanh((k > 511 ? 511 : k) / 64.0) + 0.5);
  value = value > 127 ? 127 : value;
  return i < 0 ? -value : value;
}

static void spec_gru(const gru_net *net, const int8_t *x, const int8_t *h, int8_t *out)
{
  int inputs = net->inputs, units = net->units, span = inputs + units;
  for (int u = 0; u < units; u++) {
    int64_t acc[4] = {0, 0, 0, 0};
    for (int e = 0; e < span; e++) {
      int v = e < inputs ? x[e] : h[e - inputs];
      acc[0] += net->gru_weights[(size_t)e * units + u] * v;
      acc[1] += net->gru_weights[(size_t)(span + e) * units + u] * v;
    }
    for (int e = 0; e < units; e++)
      acc[2] += net->gru_weights[(size_t)(2 * span + e) * units + u] * h[e];
    for (int e = 0; e < inputs; e++)
      acc[3] += net->gru_weights[(size_t)(2 * span + units + e) * units + u] * x[e];
    int g[4];
    for (int k = 0; k < 4; k++)
      g[k] = spec_requant(acc[k], net->bias[k * units + u], net->mult[k * units + u],
                          net->shift[k * units + u], -2048, 2047);
    int r = table_sigmoid((g[0] + 2) >> 2), z = table_sigmoid((g[1] + 2) >> 2);
    int n = table_tanh((256 * g[3] + r * g[2] + 512) >> 10);
    out[u] = (int8_t)(n + ((z * (h[u] - n) + 128) >> 8));
  }
}

/* Passes of one GRU step against the dense weights, with the expected skipping */
static void check_gru_passes(const char *name, int hop, const gru_net *net,
                             const tvm_eng_layer *layer, const tvm_eng_layer_out *out,
                             const int8_t *x, const int8_t *h, int start, int skip)
{
  int inputs = net->inputs, units = net->units, span = inputs + units;
  static const int first_block[4] = {0, 1, 2, 2};
  uint64_t terms = 1, dropped = 0, all_terms = 1, live_terms = 1;
  tvm_eng_term *list = malloc(sizeof *list * (size_t)(4 * span + 1));
  CHECK(out->passes == 4, "%s hop %d: GRU has %d wdec passes", name, hop, out->passes);
  for (int pass = 0; pass < 4 && pass < out->passes; pass++) {
    int elements = pass < 2 ? span : pass == 2 ? units : inputs;
    int live[320], any = 0, figure_any = 0, fetched = 0, figure = 0;
    for (int e = 0; e < elements; e++) {
      int reads_h = pass == 2 || (pass < 2 && e >= inputs);
      int index = pass == 2 ? e : reads_h ? e - inputs : e;
      int value = reads_h ? (start ? 0 : h[index]) : x[index];
      live[e] = value != 0;
      any |= live[e];
    }
    figure_any = any;
    for (int e = 0; e < elements; e++) {
      fetched += !skip || (any ? live[e] : e == 0);
      figure += figure_any ? live[e] : e == 0;
    }
    terms += 4u * (uint64_t)fetched;
    all_terms += 4u * (uint64_t)elements;
    live_terms += 4u * (uint64_t)figure;
    dropped += (uint64_t)(elements - fetched);

    int count = tvm_eng_pass_terms_at(layer, pass, out->dead[pass], list);
    CHECK(count == 4 * fetched + 1 && list[count - 1].eop && list[count - 1].empty == 0,
          "%s hop %d pass %d: %d entries, want %d", name, hop, pass, count, 4 * fetched + 1);
    int k = 0;
    for (int e = 0; e < elements && k + 4 < count; e++) {
      if (skip && (any ? !live[e] : e != 0))
        continue;
      int reads_h = pass == 2 || (pass < 2 && e >= inputs);
      int index = pass == 2 ? e : reads_h ? e - inputs : e;
      int blockno = first_block[pass] * span + (pass == 3 ? units : 0) + e;
      int rebuilt[64] = {0};
      for (int cycle = 0; cycle < 4; cycle++, k++) {
        const tvm_eng_term *t = &list[k];
        CHECK(t->dense && t->oc == 0 && t->ic == index && t->h == reads_h,
              "%s hop %d pass %d term %d: ic %d h %d, want ic %d h %d", name, hop, pass, k, t->ic,
              t->h, index, reads_h);
        CHECK(t->first == (k == 0) && t->last == (k == count - 2),
              "%s hop %d pass %d term %d: first %d last %d", name, hop, pass, k, t->first, t->last);
        CHECK(units == 64 || !(t->lane_nz >> units),
              "%s hop %d pass %d: lanes from H up carry digits", name, hop, pass);
        for (int lane = 0; lane < units; lane++)
          if ((t->lane_nz >> lane) & 1) {
            CHECK(t->lane_shift[lane] >> 1 == cycle, "%s: shift %d in cycle %d", name,
                  t->lane_shift[lane], cycle);
            rebuilt[lane] += (((t->lane_neg >> lane) & 1) ? -1 : 1) * (1 << t->lane_shift[lane]);
          }
      }
      for (int lane = 0; lane < units; lane++)
        CHECK(rebuilt[lane] == net->gru_weights[(size_t)blockno * units + lane],
              "%s hop %d pass %d element %d lane %d: weight %d, want %d", name, hop, pass, e,
              lane, rebuilt[lane], net->gru_weights[(size_t)blockno * units + lane]);
    }
  }
  free(list);
  CHECK(out->terms == terms && out->all_terms == all_terms && out->live_terms == live_terms &&
            out->dropped == dropped,
        "%s hop %d: GRU terms %llu live %llu all %llu dropped %llu, want %llu %llu %llu %llu", name,
        hop, (unsigned long long)out->terms, (unsigned long long)out->live_terms,
        (unsigned long long)out->all_terms, (unsigned long long)out->dropped,
        (unsigned long long)terms, (unsigned long long)live_terms, (unsigned long long)all_terms,
        (unsigned long long)dropped);
}

static void test_gru_network(const char *name, int channels, int front, int inputs, int units,
                             int classes, int hops, int restart, unsigned seed)
{
  static uint8_t image[TVM_ENG_IMAGE_MAX];
  gru_net net;
  memset(&net, 0, sizeof net);
  net.channels = channels;
  net.front = front;
  net.inputs = inputs;
  net.units = units;
  net.classes = classes;
  srand(seed);
  int size = gru_image(image, &net, BAD_NONE);
  tvm_eng_model *model = malloc(sizeof *model);
  int status = tvm_eng_parse(model, image, (size_t)size);
  CHECK(status == TVM_ENG_OK, "%s: image refused (%s)", name, model->error);
  if (status) {
    free(model);
    free(net.gru_weights);
    return;
  }

  /* skipping on and off side by side */
  tvm_eng_stream stream[2];
  tvm_eng_result *result[2] = {tvm_eng_result_new(), tvm_eng_result_new()};
  int base[2] = {0, 0};
  for (int k = 0; k < 2; k++) {
    tvm_eng_stream_init(&stream[k], model, hops);
    result[k]->zero_skip = !k;
  }
  int8_t h[64] = {0}, h_next[64];
  int steps = 0, checks = 0, start_dead = 0, gru_runs = 0;
  tvm_eng_gru_cover cover;
  memset(&cover, 0, sizeof cover);
  for (int hop = 0; hop < hops; hop++) {
    if (hop == restart) {
      char message[200];
      int mismatches = tvm_eng_stream_check(model, &stream[0], message, sizeof message);
      CHECK(mismatches == 0, "%s before the restart: %d mismatches with the scan (%s)", name,
            mismatches, message);
      checks++;
      for (int k = 0; k < 2; k++)
        tvm_eng_stream_restart(&stream[k]);
      memset(h, 0, sizeof h);
      steps = 0;
    }
    int8_t frame[TVM_ENG_BANDS];
    for (int y = 0; y < TVM_ENG_BANDS; y++)
      frame[y] = (int8_t)(hop % 16 >= 11 ? 0 : random_int(-128, 127));
    for (int k = 0; k < 2; k++)
      tvm_eng_stream_hop(model, &stream[k], frame, base, result[k]);
    int stream_hop = (int)result[0]->stream_hop;

    const tvm_eng_layer_out *out = &result[0]->layer[net.gru];
    const tvm_eng_layer_out *producer = &result[0]->layer[net.gru - 1];
    CHECK(out->ran == producer->ran && out->ran == !(stream_hop & 1),
          "%s hop %d: GRU ran %d, its producer %d", name, hop, out->ran, producer->ran);
    CHECK(result[0]->layer[net.last].ran && result[0]->has_logits, "%s hop %d: no logits", name,
          hop);
    if (front)
      CHECK(result[0]->layer[2].ran == !(stream_hop & 1), "%s hop %d: front FC ran %d", name, hop,
            result[0]->layer[2].ran);
    for (int l = 0; l < model->n_layers; l++) {
      const tvm_eng_layer_out *on = &result[0]->layer[l], *off = &result[1]->layer[l];
      int same = on->ran == off->ran && on->words == off->words;
      for (int w = 0; same && w < on->words; w++)
        same = on->word[w] == off->word[w] && !memcmp(on->data[w], off->data[w], 64);
      CHECK(same, "%s hop %d layer %d: writes differ with skipping off", name, hop, l);
    }
    CHECK(!memcmp(result[0]->logits, result[1]->logits, sizeof result[0]->logits),
          "%s hop %d: logits differ with skipping off", name, hop);
    if (!out->ran)
      continue;

    const int8_t *x = (const int8_t *)producer->data[0];
    spec_gru(&net, x, h, h_next);
    const tvm_eng_layer *next = &model->layer[net.last];
    int want_word = next->ring_base + (steps % next->ring_depth) * next->ring_words;
    CHECK(out->words == 1 && out->word[0] == want_word && out->buf == next->ring_buf,
          "%s hop %d: GRU wrote %d words to buffer %d word %d, want one to %d word %d", name, hop,
          out->words, out->buf, out->words ? out->word[0] : -1, next->ring_buf, want_word);
    int same = 1;
    for (int b = 0; b < 64; b++)
      same &= out->data[0][b] == (b < units ? (uint8_t)h_next[b] : 0);
    CHECK(same, "%s hop %d: h' differs from the specification's step", name, hop);
    for (int k = 0; k < 2; k++)
      check_gru_passes(name, hop, &net, &model->layer[net.gru], &result[k]->layer[net.gru], x, h,
                       steps == 0, !k);
    if (steps == 0) {
      int all = 1;
      for (int u = 0; u < units; u++)
        all &= (int)((out->dead[0][(inputs + u) >> 6] >> ((inputs + u) & 63)) & 1);
      start_dead += all;
    }
    cover.gate_low += out->gru.gate_low;
    cover.gate_high += out->gru.gate_high;
    cover.index_zero += out->gru.index_zero;
    cover.index_top += out->gru.index_top;
    cover.out_low += out->gru.out_low;
    cover.out_high += out->gru.out_high;
    memcpy(h, h_next, sizeof h);
    steps++;
    gru_runs++;
  }

  /* the scan against the stream, and once more with one h' byte changed, which it must see */
  char message[200];
  int mismatches = tvm_eng_stream_check(model, &stream[0], message, sizeof message);
  CHECK(mismatches == 0, "%s: %d mismatches with the scan (%s)", name, mismatches, message);
  CHECK(stream[0].produced[net.gru] > 1, "%s: only %d GRU steps recorded", name,
        stream[0].produced[net.gru]);
  if (stream[0].produced[net.gru] > 1) {
    stream[0].history[net.gru][64 + 0] ^= 1;
    CHECK(tvm_eng_stream_check(model, &stream[0], message, sizeof message) > 0,
          "%s: the scan misses a changed h' byte", name);
    stream[0].history[net.gru][64 + 0] ^= 1;
  }
  checks++;
  CHECK(start_dead == 2, "%s: h all dead in %d first steps, want 2", name, start_dead);
  printf("%s: %d hops, restart at %d, %d GRU steps, %d scan checks, cover: %llu gate values at "
         "-2048, %llu at 2047, %llu index 0, %llu index 511, %llu h' at -127, %llu at 127\n",
         name, hops, restart, gru_runs, checks, (unsigned long long)cover.gate_low,
         (unsigned long long)cover.gate_high, (unsigned long long)cover.index_zero,
         (unsigned long long)cover.index_top, (unsigned long long)cover.out_low,
         (unsigned long long)cover.out_high);
  for (int k = 0; k < 2; k++) {
    tvm_eng_stream_free(&stream[k]);
    tvm_eng_result_free(result[k]);
  }
  tvm_eng_free(model);
  free(model);
  free(net.gru_weights);
}

static void test_gru_rules(void)
{
  static uint8_t image[TVM_ENG_IMAGE_MAX];
  tvm_eng_model *model = malloc(sizeof *model);
  for (int bad = 0; bad < BAD_COUNT; bad++) {
    gru_net net;
    memset(&net, 0, sizeof net);
    net.channels = 8;
    net.front = bad == BAD_CONV_W8 ? 0 : 1;
    net.inputs = 20;
    net.units = bad == BAD_LAST ? 12 : 40;
    net.classes = 12;
    srand(7);
    int size = gru_image(image, &net, bad);
    int status = tvm_eng_parse(model, image, (size_t)size);
    int at_last = bad == BAD_DEPTH || bad == BAD_BUFFER || bad == BAD_FC_GATE ||
                  bad == BAD_FC8_BYTES;
    int layer = bad == BAD_CONV_W8 ? 0 : at_last ? net.last : bad ? net.gru : model->n_layers;
    CHECK(status == (bad ? TVM_ENG_ERR_MODEL_BAD : TVM_ENG_OK) && model->checked == layer,
          "GRU rule %s: status %d at layer %d, want layer %d (%s)", bad_names[bad], status,
          model->checked, layer, model->error);
    tvm_eng_free(model);
    free(net.gru_weights);
  }
  free(model);
}

/* A full-recompute model with INT8 FC layers of three groups: PWCONV, GAPOOL, FC 8 to 130,
   FC 130 to 12 */
static void test_fc8_full(void)
{
  static uint8_t image[TVM_ENG_IMAGE_MAX];
  static const int sizes[3] = {8, 130, 12};
  int8_t weights[2][130][130];
  memset(image, 0, sizeof image);
  srand(11);
  test_desc d[4];
  memset(d, 0, sizeof d);
  uint32_t at = 160;
  d[0] = (test_desc){2, 1, 1, 0, 0, 0, 0, 1, 0, 1, 8, at, 8, 0, 0, 0, 0, 0, 0, 0};
  for (int k = 0; k < 8; k++)
    image[at + k] = (uint8_t)random_int(1, 7);
  at += 32;
  d[1] = (test_desc){4, 1, 1, 0, 0, 0, 0, 1, 0, 8, 8, 0, 0, 0, 0, 0, 0, 0, 0, 0};
  for (int f = 0; f < 2; f++) {
    int in = sizes[f], out = sizes[f + 1], groups = (out + 63) / 64;
    uint32_t bytes = 64u * in * (groups - 1) + (out - 64 * (groups - 1) > 32 ? 64u : 32u) * in;
    d[2 + f] =
        (test_desc){5, 1, 1, 0, 0, 0, 0, f ? 0 : 1, 1, in, out, at, bytes, 0, 0, 0, 0, 0, 0, 0};
    for (int o = 0; o < out; o++)
      for (int i = 0; i < in; i++) {
        int g = o / 64, block = out - 64 * g > 32 ? 64 : 32;
        weights[f][o][i] = (int8_t)random_int(-128, 127);
        if (i % 5 == 3 && f == 0)
          weights[f][o][i] = 0;
        image[at + 64u * in * g + (uint32_t)(block * i) + (o & 63)] = (uint8_t)weights[f][o][i];
      }
    at += bytes;
  }
  int32_t bias[4][130];
  for (int l = 0; l < 4; l++) {
    d[l].p_offset = at;
    for (int c = 0; c < d[l].out_ch; c++) {
      bias[l][c] = l < 2 ? 0 : random_int(-5000, 5000);
      uint32_t mult = l == 0 ? 1 : l == 1 ? 1 : 700;
      int shift = l == 0 ? 0 : l == 1 ? 11 : 16;
      if (l == 1 && c == 5)
        bias[l][c] = -1000000;          /* a dead FC element */
      put_record(image, at + 8u * c, bias[l][c], mult, shift);
    }
    at += 8u * d[l].out_ch;
    put_desc(image, l, &d[l]);
  }
  int size = (int)((at + 8 + 7) & ~7u);
  image[0] = 0x54, image[1] = 0x56, image[2] = 0x57, image[3] = 0x4B;
  image[4] = 4, image[5] = 12, image[6] = 0x11;
  put16(image + 8, (uint32_t)size);
  put16(image + 12, 64);
  put16(image + 14, 320);
  uint32_t crc = tvm_eng_crc32(image, (size_t)size - 8);
  for (int k = 0; k < 4; k++)
    image[size - 8 + k] = (uint8_t)(crc >> (8 * k));

  tvm_eng_model *model = malloc(sizeof *model);
  int status = tvm_eng_parse(model, image, (size_t)size);
  CHECK(status == TVM_ENG_OK, "INT8 FC model refused (%s)", model->error);
  if (status) {
    free(model);
    return;
  }
  int8_t map[TVM_ENG_BANDS][TVM_ENG_FRAMES];
  for (int y = 0; y < TVM_ENG_BANDS; y++)
    for (int x = 0; x < TVM_ENG_FRAMES; x++)
      map[y][x] = (int8_t)random_int(-20, 60);
  tvm_eng_result *result = tvm_eng_result_new();
  result->zero_skip = 1;
  tvm_eng_run(model, map, result);

  /* the FC outputs from the GAPOOL vector, and the figures of the two passes */
  int8_t vector[3][130];
  for (int c = 0; c < 8; c++)
    vector[0][c] = (int8_t)result->layer[1].data[0][c];
  for (int f = 0; f < 2; f++) {
    int in = sizes[f], out = sizes[f + 1], groups = (out + 63) / 64, live = 0;
    for (int o = 0; o < out; o++) {
      int64_t acc = 0;
      for (int i = 0; i < in; i++)
        acc += weights[f][o][i] * vector[f][i];
      vector[f + 1][o] = (int8_t)spec_requant(acc, bias[2 + f][o], 700, 16, f ? -128 : 0, 127);
    }
    for (int i = 0; i < in; i++)
      live += vector[f][i] != 0;
    int fetched = live ? live : 1;
    const tvm_eng_layer_out *out_layer = &result->layer[2 + f];
    int same = out_layer->words == groups;
    for (int o = 0; same && o < out; o++)
      same = (int8_t)out_layer->data[o >> 6][o & 63] == vector[f + 1][o];
    CHECK(same, "INT8 FC layer %d differs from the specification", 2 + f);
    CHECK(out_layer->terms == 4u * (uint64_t)groups * fetched &&
              out_layer->all_terms == 4u * (uint64_t)groups * in &&
              out_layer->dropped == (uint64_t)groups * (in - fetched),
          "INT8 FC layer %d: terms %llu all %llu dropped %llu", 2 + f,
          (unsigned long long)out_layer->terms, (unsigned long long)out_layer->all_terms,
          (unsigned long long)out_layer->dropped);
    tvm_eng_term *list = malloc(sizeof *list * (size_t)(4 * groups * in + 1));
    int count = tvm_eng_pass_terms(&model->layer[2 + f], out_layer->dead[0], list);
    int rebuilt_ok = count == 4 * groups * fetched + 1;
    for (int k = 0; rebuilt_ok && k + 1 < count; k += 4) {
      int g = list[k].oc, i = list[k].ic;
      for (int lane = 0; lane < 64; lane++) {
        int value = 0;
        for (int cycle = 0; cycle < 4; cycle++)
          if ((list[k + cycle].lane_nz >> lane) & 1)
            value += (((list[k + cycle].lane_neg >> lane) & 1) ? -1 : 1) *
                     (1 << list[k + cycle].lane_shift[lane]);
        int o = 64 * g + lane;
        rebuilt_ok &= value == (o < out ? weights[f][o][i] : 0);
      }
    }
    CHECK(rebuilt_ok, "INT8 FC layer %d: term stream does not rebuild the weights", 2 + f);
    free(list);
  }
  CHECK(!memcmp(result->logits, vector[2], 12), "INT8 FC model: logits differ");
  printf("INT8 FC model: %llu terms, %llu dropped\n", (unsigned long long)result->terms,
         (unsigned long long)result->dropped);
  tvm_eng_result_free(result);
  tvm_eng_free(model);
  free(model);
}

/* A GRU step of a packed image: h' against the specification's step, and both passes sets
   against the masks that the data gives */
static void check_stream_gru(const char *path, int hop, const tvm_eng_layer *layer,
                             const tvm_eng_layer_out *on, const tvm_eng_layer_out *off,
                             const int8_t *x, int8_t *h, int start)
{
  gru_net net;
  int8_t h_next[TVM_ENG_GRU_UNITS_MAX];
  memset(&net, 0, sizeof net);
  net.inputs = layer->in_ch;
  net.units = layer->out_ch;
  net.gru_weights = layer->weights;
  memcpy(net.bias, layer->bias, sizeof(int32_t) * (size_t)layer->records);
  memcpy(net.mult, layer->mult, sizeof(uint32_t) * (size_t)layer->records);
  memcpy(net.shift, layer->shift, sizeof(int) * (size_t)layer->records);
  if (start)
    memset(h, 0, TVM_ENG_GRU_UNITS_MAX);
  spec_gru(&net, x, h, h_next);
  int same = on->words == 1;
  for (int b = 0; same && b < 64; b++)
    same = on->data[0][b] == (b < net.units ? (uint8_t)h_next[b] : 0);
  CHECK(same, "%s hop %d: h' differs from the specification's step", path, hop);
  check_gru_passes(path, hop, &net, layer, on, x, h, start, 1);
  check_gru_passes(path, hop, &net, layer, off, x, h, start, 0);
  memcpy(h, h_next, (size_t)net.units);
}

#ifdef TVM_DPI_TEST
#include <fcntl.h>
#include <unistd.h>

#include "svdpi.h"

int tvm_dpi_image_load(int id, const char *path);
void tvm_dpi_reset(void);
void tvm_dpi_bind(int model, int image, int chan, int at_hop);
void tvm_dpi_thresh(int model, int cls, int on, int off, int refractory);
void tvm_dpi_feature(int chan, int band, int hop, int value);
int tvm_dpi_hop_start(int hop);
void tvm_dpi_check_bound(int rtl_bound);
void tvm_dpi_copy_word(int word, const svBitVecVal *data);
void tvm_dpi_post_write(int buf, int word, const svBitVecVal *data, long long cycle);
void tvm_dpi_term(int eop, int neg, int shift, int first, int last, int oc, int ic, int tap,
                  int empty, int dense, const svBitVecVal *lane_nz, const svBitVecVal *lane_neg,
                  const svBitVecVal *lane_shift, int h);
void tvm_dpi_retire(long long cycle);
void tvm_dpi_logit(int cls, int value, int last);
void tvm_dpi_det_start(int model, int nclass, int hop);
void tvm_dpi_event_arrival(int stored);
void tvm_dpi_event_pop_pulse(void);
void tvm_dpi_det_done(int pushes, int drops, long long cycle);
void tvm_dpi_hop_end(int stream_pulses);
int tvm_dpi_errors(void);
void tvm_dpi_set_zero_skip(int on);
long long tvm_dpi_hop_terms(void);
long long tvm_dpi_hop_live_terms(void);
long long tvm_dpi_hop_all_terms(void);
long long tvm_dpi_hop_dropped(void);
long long tvm_dpi_hop_decode_cycles(void);
int tvm_dpi_bind_refusals(void);
int tvm_dpi_stream_checks(void);
int tvm_dpi_warm_decisions(void);

/* The block as the testbench sees it, played from the engine model */
static struct {
  tvm_eng_model *model[3];
  tvm_eng_stream stream;
  tvm_eng_det det;
  int8_t frames[2][512][TVM_ENG_BANDS];
  long long cycle;
  int corrupt;
  int zero_skip;
  long long dropped;
} block;

static void to_bits(const uint8_t *bytes, svBitVecVal *bits, int count)
{
  memset(bits, 0, sizeof(svBitVecVal) * (size_t)((count + 3) / 4));
  for (int b = 0; b < count; b++)
    bits[b / 4] |= (svBitVecVal)bytes[b] << (8 * (b % 4));
}

static void play_layers(int m, const tvm_eng_result *result, const int base[2])
{
  svBitVecVal bits[16];
  for (int l = 0; l < result->n_layers; l++) {
    const tvm_eng_layer_out *out = &result->layer[l];
    tvm_eng_term *list = out->pass ? malloc(sizeof *list * (size_t)out->pass_terms) : NULL;
    for (int pass = 0; pass < out->passes && out->pass; pass++) {
      int count = tvm_eng_pass_terms_at(&block.model[m]->layer[l], pass, out->dead[pass], list);
      for (int k = 0; k < count; k++) {
        const tvm_eng_term *t = &list[k];
        svBitVecVal nz[2] = {(svBitVecVal)t->lane_nz, (svBitVecVal)(t->lane_nz >> 32)};
        svBitVecVal neg[2] = {(svBitVecVal)t->lane_neg, (svBitVecVal)(t->lane_neg >> 32)};
        svBitVecVal shift[6] = {0};
        for (int lane = 0; lane < TVM_ENG_LANES; lane++) {
          uint64_t bits = (uint64_t)t->lane_shift[lane] << (3 * lane % 32);
          shift[3 * lane / 32] |= (svBitVecVal)bits;
          if (3 * lane / 32 + 1 < 6)
            shift[3 * lane / 32 + 1] |= (svBitVecVal)(bits >> 32);
        }
        tvm_dpi_term(t->eop, t->neg, t->shift, t->first, t->last, t->oc, t->ic, t->tap, t->empty,
                     t->dense, nz, neg, shift, t->h);
      }
    }
    free(list);
    for (uint64_t k = 0; k < out->terms; k++)
      tvm_dpi_retire(block.cycle++);
    for (int k = 0; k < out->words; k++) {
      uint8_t data[TVM_ENG_WORD_BYTES];
      memcpy(data, out->data[k], sizeof data);
      if (block.corrupt && m == 0) {
        data[5] ^= 4;
        block.corrupt = 0;
      }
      to_bits(data, bits, TVM_ENG_WORD_BYTES);
      tvm_dpi_post_write(out->buf, out->word[k] + (result->stream ? 0 : base[out->buf]), bits,
                         block.cycle++);
    }
  }
  if (!result->has_logits)
    return;
  for (int c = 0; c < result->n_classes; c++)
    tvm_dpi_logit(c, result->logits[c], c == result->n_classes - 1);
}

static void play_decision(int m, const tvm_eng_result *result, uint32_t hop)
{
  if (!result->has_logits)
    return;
  tvm_dpi_det_start(m, result->n_classes, (int)hop);
  int events = 0;
  if (result->decide)
    events = tvm_eng_det_decide(&block.det, m, result->n_classes, hop, result->logits);
  for (int k = 0; k < events; k++)
    tvm_dpi_event_arrival(1);
  tvm_dpi_det_done(events, 0, block.cycle++);
  tvm_eng_event event;
  for (int k = 0; k < events; k++) {
    tvm_dpi_event_pop_pulse();
    tvm_eng_det_pop(&block.det, &event);
  }
}

/* One hop: a streaming model at position 0 on channel 0, a full model at position 1 on
   channel 1 placed above the rings */
static void play_hop(uint32_t hop, int restart)
{
  svBitVecVal bits[16];
  for (int chan = 0; chan < 2; chan++)
    for (int band = 0; band < TVM_ENG_BANDS; band++) {
      block.frames[chan][hop % 512][band] = (int8_t)(rand() % 256 - 128);
      tvm_dpi_feature(chan, band, (int)hop, block.frames[chan][hop % 512][band]);
    }
  CHECK(tvm_dpi_hop_start((int)hop) == 3, "hop %u: both models bound", hop);
  tvm_dpi_check_bound(3);
  if (restart) {
    tvm_eng_stream_restart(&block.stream);
    tvm_eng_det_clear(&block.det, 0);
  }

  const tvm_eng_model *first = block.model[0], *second = block.model[1];
  int stream_base[2] = {0, 0}, full_base[2] = {first->foot[0], first->foot[1]};
  tvm_eng_result *result = tvm_eng_result_new();
  result->zero_skip = block.zero_skip;
  tvm_eng_stream_hop(first, &block.stream, block.frames[0][hop % 512], stream_base, result);
  to_bits(result->copy_data, bits, TVM_ENG_WORD_BYTES);
  tvm_dpi_copy_word(result->copy_word, bits);
  if (result->copy_words > 1) {
    to_bits(result->copy_bitmap, bits, TVM_ENG_WORD_BYTES);
    tvm_dpi_copy_word(result->copy_word + 1, bits);
  }
  play_layers(0, result, stream_base);
  play_decision(0, result, hop);
  long long terms = (long long)result->terms, all_terms = (long long)result->all_terms;
  long long dropped = (long long)result->dropped, cycles = (long long)result->decode_cycles;
  long long live = (long long)result->live_terms;

  int8_t map[TVM_ENG_BANDS][TVM_ENG_FRAMES] = {{0}};
  for (int x = 0; x < TVM_ENG_FRAMES; x++)
    for (int band = 0; band < TVM_ENG_BANDS && (int)hop - 63 + x >= 0; band++)
      map[band][x] = block.frames[1][(hop - 63 + x) % 512][band];
  uint8_t words[TVM_ENG_WORDS * TVM_ENG_WORD_BYTES];
  tvm_eng_feature_words(second, map, words);
  int copy_words = tvm_eng_plane_words(second, second->ly0, second->lx0);
  for (int w = 0; w < copy_words; w++) {
    to_bits(words + (size_t)w * TVM_ENG_WORD_BYTES, bits, TVM_ENG_WORD_BYTES);
    tvm_dpi_copy_word(full_base[0] + w, bits);
  }
  tvm_eng_run(second, map, result);
  play_layers(1, result, full_base);
  play_decision(1, result, hop);
  tvm_dpi_hop_end(0);
  terms += (long long)result->terms;
  all_terms += (long long)result->all_terms;
  dropped += (long long)result->dropped;
  cycles += (long long)result->decode_cycles;
  live += (long long)result->live_terms;
  CHECK(tvm_dpi_hop_live_terms() == live, "hop %u: DPI live terms %lld, want %lld", hop,
        tvm_dpi_hop_live_terms(), live);
  CHECK(block.zero_skip != zero_skip ||
            (tvm_dpi_hop_terms() == terms && tvm_dpi_hop_all_terms() == all_terms &&
             tvm_dpi_hop_dropped() == dropped && tvm_dpi_hop_decode_cycles() == cycles),
        "hop %u: DPI counts %lld %lld %lld %lld, want %lld %lld %lld %lld", hop,
        tvm_dpi_hop_terms(), tvm_dpi_hop_all_terms(), tvm_dpi_hop_dropped(),
        tvm_dpi_hop_decode_cycles(), terms, all_terms, dropped, cycles);
  block.dropped += dropped;
  tvm_eng_result_free(result);
}

/* A streaming image that fails its layer checks: it copies the newest frame into layer 0's
   ring when layer 0 passes, and runs nothing else */
static void test_dpi_bad(const char *path, int copies)
{
  size_t bytes;
  uint8_t *image = read_file(path, &bytes);
  tvm_eng_model *model = malloc(sizeof *model);
  int status = image ? tvm_eng_parse(model, image, bytes) : -1;
  CHECK(status == TVM_ENG_ERR_MODEL_BAD && model->header_ok && (model->checked > 0) == copies,
        "%s: status %d, %d layers checked", path, status, model->checked);
  tvm_dpi_reset();
  tvm_dpi_image_load(0, path);
  tvm_dpi_bind(0, 0, 0, 0);
  int errors = tvm_dpi_errors();
  for (int hop = 0; hop < 3; hop++) {
    int8_t frame[TVM_ENG_BANDS];
    for (int band = 0; band < TVM_ENG_BANDS; band++) {
      frame[band] = (int8_t)(band * 3 - hop);
      tvm_dpi_feature(0, band, hop, frame[band]);
    }
    tvm_dpi_hop_start(hop);
    if (copies) {
      const tvm_eng_layer *first = &model->layer[0];
      uint8_t word[TVM_ENG_WORD_BYTES] = {0};
      svBitVecVal bits[16];
      for (int y = 0; y < TVM_ENG_BANDS; y++)
        word[(y & ((1 << model->ly0) - 1)) * model->sub_rows + (y >> model->ly0)] =
            (uint8_t)frame[y];
      to_bits(word, bits, TVM_ENG_WORD_BYTES);
      tvm_dpi_copy_word(first->ring_base, bits);
      if (first->ring_bitmap) {
        uint8_t bitmap[TVM_ENG_WORD_BYTES] = {0};
        to_bits(bitmap, bits, TVM_ENG_WORD_BYTES);
        tvm_dpi_copy_word(first->ring_base + 1, bits);
      }
    }
    tvm_dpi_hop_end(0);
  }
  CHECK(tvm_dpi_errors() == errors, "%s: %d model errors", path, tvm_dpi_errors() - errors);
  tvm_eng_free(model);
  free(model);
  free(image);
}

/* The DPI layer against a scripted run: a second bind of position 1 (refused or not), an
   overrun, and warm-up twice */
static void test_dpi(const char *stream_path, const char *full_path, const char *second_path,
                     int refused)
{
  block.model[0] = load_model(stream_path);
  block.model[1] = load_model(full_path);
  block.model[2] = load_model(second_path);
  if (!block.model[0] || !block.model[1] || !block.model[2])
    return;
  CHECK(tvm_eng_fits(block.model[0], block.model[2]) == !refused, "DPI: %s beside %s",
        second_path, stream_path);
  tvm_eng_stream_init(&block.stream, block.model[0], 0);
  tvm_eng_det_reset(&block.det);
  tvm_dpi_reset();
  tvm_dpi_set_zero_skip(zero_skip);
  block.zero_skip = zero_skip;
  tvm_dpi_image_load(0, stream_path);
  tvm_dpi_image_load(1, full_path);
  tvm_dpi_image_load(2, second_path);
  for (int m = 0; m < 2; m++)
    for (int c = 0; c < block.model[m]->n_classes; c++) {
      tvm_dpi_thresh(m, c, 60, 30, 4);
      tvm_eng_det_thresh(&block.det, m, c, 60, 30, 4);
    }
  tvm_dpi_bind(0, 0, 0, 0);
  tvm_dpi_bind(1, 1, 1, 0);
  srand(77);

  int warmup = block.model[0]->warmup, overrun = warmup + 21, end = overrun + warmup + 40;
  int warm_logits = 0;
  for (int hop = 0; hop < warmup; hop++)
    warm_logits += block.model[0]->layer[block.model[0]->n_layers - 1].kind == TVM_ENG_KIND_FC ||
                   !(hop & 1) || !block.model[0]->layer[0].sx2;
  for (int hop = 0; hop < end; hop++) {
    if (hop == 10)
      tvm_dpi_bind(1, 2, 1, 12);
    if (hop == 12 && !refused) {
      tvm_eng_model *swap = block.model[1];
      block.model[1] = block.model[2];
      block.model[2] = swap;
      tvm_eng_det_clear(&block.det, 1);
    }
    if (hop == overrun)
      continue;
    play_hop((uint32_t)hop, hop == overrun + 1);
  }
  CHECK(tvm_dpi_errors() == 0, "DPI: %d errors on a correct block", tvm_dpi_errors());
  CHECK(tvm_dpi_bind_refusals() == refused, "DPI: %d binds refused, want %d",
        tvm_dpi_bind_refusals(), refused);
  CHECK(tvm_dpi_warm_decisions() == 2 * warm_logits, "DPI: %d warm-up decisions, want %d",
        tvm_dpi_warm_decisions(), 2 * warm_logits);
  CHECK(tvm_dpi_stream_checks() > 0, "DPI: no full-mode check of the stream");

  /* One wrong byte in the streaming model's next write, which an odd hop may not have. The
     model's report of it is an expected one, so it goes to /dev/null. */
  fflush(stdout);
  int saved = dup(1), null = open("/dev/null", O_WRONLY);
  dup2(null, 1);
  block.corrupt = 1;
  play_hop((uint32_t)end, 0);
  play_hop((uint32_t)end + 1, 0);
  int corrupt_errors = tvm_dpi_errors();
  long long dropped = block.dropped;

  /* a block that skips when the model does not, or the other way round, is caught as soon as
     a hop drops a weight */
  long long skipped = 0;
  block.zero_skip = !zero_skip;
  for (int hop = end + 2; !skipped && hop < end + 34; hop++) {
    long long before = block.dropped;
    play_hop((uint32_t)hop, 0);
    skipped = zero_skip ? tvm_dpi_hop_dropped() : block.dropped - before;
  }
  fflush(stdout);
  dup2(saved, 1);
  close(null);
  close(saved);
  CHECK(corrupt_errors == 1, "DPI: %d errors after one wrong byte", corrupt_errors);
  CHECK(skipped > 0 && tvm_dpi_errors() > corrupt_errors,
        "DPI: %d errors from a block with skipping %s", tvm_dpi_errors() - corrupt_errors,
        zero_skip ? "off" : "on");
  CHECK(zero_skip || dropped == 0, "DPI: %lld weights dropped with skipping off", dropped);
  printf("DPI: %d hops, warm-up %d, %d full-mode checks, skipping %s, %lld weights dropped\n", end,
         warmup, tvm_dpi_stream_checks(), zero_skip ? "on" : "off", dropped);

  tvm_eng_stream_free(&block.stream);
  for (int m = 0; m < 3; m++) {
    tvm_eng_free(block.model[m]);
    free(block.model[m]);
  }
  memset(&block, 0, sizeof block);
}
#endif

int main(int argc, char **argv)
{
  test_crc();
  test_csd();
  test_requant();
  test_softmax();
  test_refractory();
  test_stream_errors();
  test_decode_cycles();
  test_csd8();
  test_gate();
  test_fc8_full();
  test_gru_rules();
  test_gru_network("GRU 8 to 12", 8, 0, 8, 12, 10, 150, 63, 21);
  test_gru_network("FC and GRU 8 to 20 to 40", 8, 1, 20, 40, 12, 120, 41, 22);
  test_gru_network("GRU 16 to 64", 16, 0, 16, 64, 16, 90, 37, 23);
  int k = 1;
  while (k < argc) {
    if (!strcmp(argv[k], "--zero-skip") && k + 1 < argc) {
      zero_skip = atoi(argv[k + 1]);
      k += 2;
    } else if ((!strcmp(argv[k], "--stream") || !strcmp(argv[k], "--stream-dead")) &&
               k + 4 < argc) {
      test_stream(argv[k + 1], argv[k + 2], argv[k + 3], atoi(argv[k + 4]),
                  !strcmp(argv[k], "--stream-dead"));
      k += 5;
#ifdef TVM_DPI_TEST
    } else if (!strcmp(argv[k], "--dpi-bad") && k + 2 < argc) {
      test_dpi_bad(argv[k + 1], atoi(argv[k + 2]));
      k += 3;
    } else if (!strcmp(argv[k], "--dpi") && k + 4 < argc) {
      test_dpi(argv[k + 1], argv[k + 2], argv[k + 3], atoi(argv[k + 4]));
      k += 5;
#endif
    } else if (!strcmp(argv[k], "--terms") && k + 2 < argc) {
      test_stream_terms(argv[k + 1], atoll(argv[k + 2]));
      k += 3;
    } else if (!strcmp(argv[k], "--cycles") && k + 2 < argc) {
      test_cycles(argv[k + 1], argv[k + 2]);
      k += 3;
    } else if (!strcmp(argv[k], "--foot") && k + 3 < argc) {
      test_foot(argv[k + 1], atoi(argv[k + 2]), atoi(argv[k + 3]));
      k += 4;
    } else if (!strcmp(argv[k], "--fits") && k + 3 < argc) {
      test_fits(argv[k + 1], argv[k + 2], atoi(argv[k + 3]));
      k += 4;
    } else if (k + 2 < argc) {
      test_image(argv[k], argv[k + 1], argv[k + 2]);
      k += 3;
    } else {
      CHECK(0, "stray argument %s", argv[k]);
      k++;
    }
  }
  if (skip_stats.passes)
    printf("mask rule: %ld passes, %ld of %ld channel passes masked, %ld truly dead, %ld of them "
           "not masked, %ld passes differ, %ld masked channels read a nonzero byte\n",
           skip_stats.passes, skip_stats.masked, skip_stats.channel_passes, skip_stats.truly_dead,
           skip_stats.missed, skip_stats.differ, skip_stats.unsafe);
  printf("decode: %ld passes left undecoded\n", undecoded_passes);
  printf("tvm_eng self-test: %d failures\n", failures);
  return failures ? 1 : 0;
}
