/* Self-test of the engine model against the packer's NumPy reference */
#include <math.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>
#include <zlib.h>

#include "tvm_eng.h"

static int failures;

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
  tvm_eng_result *result = tvm_eng_result_new();
  status = tvm_eng_run(model, map, result);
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

  tvm_eng_result_free(result);
  tvm_eng_free(model);
  free(model);
  free(image);
  free(features);
  free(expect);
}

int main(int argc, char **argv)
{
  test_crc();
  test_csd();
  test_requant();
  test_softmax();
  test_refractory();
  test_stream_errors();
  for (int k = 1; k + 2 < argc; k += 3)
    test_image(argv[k], argv[k + 1], argv[k + 2]);
  printf("tvm_eng self-test: %d failures\n", failures);
  return failures ? 1 : 0;
}
