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
          else if (!layer->ring_bitmap)
            conv_masked += mask_bit(out->dead[pass], c);
      fc_masks += out->ran && layer->kind == TVM_ENG_KIND_FC;
      if (out->ran && out->pass)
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

    /* hop 0 runs every layer, and odd hops after a decimating first layer run only the first
       FC layer and the vector layers behind it */
    int first_fc = model->n_layers;
    for (int l = model->n_layers - 1; l >= 0; l--)
      if (model->layer[l].kind == TVM_ENG_KIND_FC)
        first_fc = l;
    for (int l = 0; l < model->n_layers; l++) {
      CHECK(stream_hop || result->layer[l].ran, "%s hop %d: layer %d idle at the stream start",
            path, hop, l);
      CHECK(!(model->layer[0].sx2 && (stream_hop & 1)) || result->layer[l].ran == (l >= first_fc),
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
     more frames in front, by a whole number of decimation periods, gives the same ones */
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
    if (hop < model->warmup || !result->has_logits)
      continue;
    compared++;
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
                  const svBitVecVal *lane_shift);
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
      int count = tvm_eng_pass_terms(&block.model[m]->layer[l], out->dead[pass], list);
      for (int k = 0; k < count; k++) {
        const tvm_eng_term *t = &list[k];
        svBitVecVal nz[2] = {(svBitVecVal)t->lane_nz, (svBitVecVal)(t->lane_nz >> 32)};
        svBitVecVal neg[2] = {(svBitVecVal)t->lane_neg, (svBitVecVal)(t->lane_neg >> 32)};
        svBitVecVal shift[4] = {0};
        for (int lane = 0; lane < TVM_ENG_LANES; lane++)
          shift[lane / 16] |= (svBitVecVal)t->lane_shift[lane] << (2 * (lane % 16));
        tvm_dpi_term(t->eop, t->neg, t->shift, t->first, t->last, t->oc, t->ic, t->tap, t->empty,
                     t->dense, nz, neg, shift);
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
