/* Tarvisio-KWS engine and detection reference model */
#include "tvm_eng.h"
#include "tvm_gate_tables.h"

#include <math.h>
#include <stdarg.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

static uint32_t read16(const uint8_t *p) { return (uint32_t)p[0] | ((uint32_t)p[1] << 8); }

static uint32_t read32(const uint8_t *p) { return read16(p) | (read16(p + 2) << 16); }

static uint64_t read64(const uint8_t *p) { return (uint64_t)read32(p) | ((uint64_t)read32(p + 4) << 32); }

static int fail(tvm_eng_model *model, int code, const char *format, ...)
{
  va_list args;
  va_start(args, format);
  vsnprintf(model->error, sizeof model->error, format, args);
  va_end(args);
  return code;
}

/* CRC-32 (IEEE 802.3, reflected) */

uint32_t tvm_eng_crc32(const uint8_t *data, size_t bytes)
{
  uint32_t crc = 0xFFFFFFFFu;
  for (size_t i = 0; i < bytes; i++) {
    crc ^= data[i];
    for (int bit = 0; bit < 8; bit++)
      crc = (crc >> 1) ^ (0xEDB88320u & (0u - (crc & 1u)));
  }
  return crc ^ 0xFFFFFFFFu;
}

int tvm_eng_check_crc(const uint8_t *image, size_t bytes)
{
  if (bytes < TVM_ENG_IMAGE_MIN || bytes > TVM_ENG_IMAGE_MAX || (bytes & 7))
    return TVM_ENG_ERR_LOAD_CRC;
  if (read32(image + bytes - 8) != tvm_eng_crc32(image, bytes - 8))
    return TVM_ENG_ERR_LOAD_CRC;
  return TVM_ENG_OK;
}

/* CSD recode, larger digit first */

int tvm_eng_csd(int weight, int neg[2], int shift[2])
{
  static const signed char table[16][2] = {
      {0, 0},  {1, 0},  {2, 0},  {4, -1}, {4, 0},  {4, 1},   {8, -2},  {8, -1},
      {-8, 0}, {-8, 1}, {-8, 2}, {-4, -1}, {-4, 0}, {-4, 1}, {-2, 0},  {-1, 0}};
  int count = 0;
  for (int k = 0; k < 2; k++) {
    int digit = table[weight & 15][k];
    if (digit == 0)
      continue;
    int magnitude = digit < 0 ? -digit : digit;
    neg[count] = digit < 0;
    shift[count] = magnitude == 1 ? 0 : magnitude == 2 ? 1 : magnitude == 4 ? 2 : 3;
    count++;
  }
  return count;
}

/* Requantization */

int tvm_eng_requant(int64_t acc, int32_t bias, uint32_t mult, int shift, int clamp, int relu6_max)
{
  int64_t value = acc + bias;
  int64_t product = value * (int64_t)mult;
  int64_t result = shift == 0 ? product : (product + ((int64_t)1 << (shift - 1))) >> shift;
  int64_t low = clamp == TVM_ENG_CLAMP_NONE ? -128 : 0;
  int64_t high = clamp == TVM_ENG_CLAMP_RELU6 ? relu6_max : 127;
  if (clamp == TVM_ENG_CLAMP_GATE) {
    low = TVM_ENG_GATE_MIN;
    high = TVM_ENG_GATE_MAX;
  }
  if (result < low)
    result = low;
  if (result > high)
    result = high;
  return (int)result;
}

/* Non-adjacent form of an INT8 weight. Every value from -128 to 127 ends within bit 7. */
int tvm_eng_csd8(int weight, int digit[8])
{
  int n = weight, count = 0;
  for (int k = 0; k < 8; k++) {
    int d = (n & 1) ? 2 - (n & 3) : 0;
    n = (n - d) / 2;
    digit[k] = d;
    count += d != 0;
  }
  return n ? -1 : count;
}

/* Gate stage */

int tvm_eng_gate_index(int value) { return (value + 2) >> 2; }

int tvm_eng_gate_sigmoid(int index)
{
  if (index >= 0)
    return tvm_gate_sigmoid[index < 511 ? index : 511];
  return 256 - tvm_gate_sigmoid[-index < 511 ? -index : 511];
}

int tvm_eng_gate_tanh(int index)
{
  if (index >= 0)
    return tvm_gate_tanh[index < 511 ? index : 511];
  return -tvm_gate_tanh[-index < 511 ? -index : 511];
}

static void count_lookup(tvm_eng_gru_cover *cover, int index)
{
  int address = index < 0 ? -index : index;
  if (!cover)
    return;
  cover->index_zero += address == 0;
  cover->index_top += address >= 511;
}

static int gate_step(int g_r, int g_z, int b, int a, int h, tvm_eng_gru_cover *cover)
{
  int r_index = tvm_eng_gate_index(g_r), z_index = tvm_eng_gate_index(g_z);
  int r = tvm_eng_gate_sigmoid(r_index), z = tvm_eng_gate_sigmoid(z_index);
  int32_t sum = 256 * a + r * b;
  int n_index = (sum + 512) >> 10;
  int n = tvm_eng_gate_tanh(n_index);
  count_lookup(cover, r_index);
  count_lookup(cover, z_index);
  count_lookup(cover, n_index);
  return n + ((z * (h - n) + 128) >> 8);
}

int tvm_eng_gate_step(int g_r, int g_z, int b, int a, int h)
{
  return gate_step(g_r, g_z, b, a, h, NULL);
}

static int gru_step(int in_ch, int units, const int8_t *x, const int8_t *h, const int8_t *weights,
                    const int32_t *bias, const uint32_t *mult, const int *shift, int8_t *h_next,
                    int32_t *gates, tvm_eng_gru_cover *cover)
{
  if (in_ch < 1 || in_ch > TVM_ENG_MAX_CH || units < 1 || units > TVM_ENG_GRU_UNITS_MAX)
    return -1;
  int span = in_ch + units;
  int first[TVM_ENG_GRU_PASSES] = {0, span, 2 * span, 2 * span + units};
  for (int u = 0; u < units; u++) {
    int64_t acc[TVM_ENG_GRU_PASSES] = {0, 0, 0, 0};
    for (int k = 0; k < span; k++) {
      int input = k < in_ch ? x[k] : h[k - in_ch];
      acc[TVM_ENG_GRU_R] += weights[(size_t)(first[0] + k) * units + u] * input;
      acc[TVM_ENG_GRU_Z] += weights[(size_t)(first[1] + k) * units + u] * input;
    }
    for (int k = 0; k < units; k++)
      acc[TVM_ENG_GRU_NH] += weights[(size_t)(first[2] + k) * units + u] * h[k];
    for (int k = 0; k < in_ch; k++)
      acc[TVM_ENG_GRU_NX] += weights[(size_t)(first[3] + k) * units + u] * x[k];

    int value[TVM_ENG_GRU_PASSES];
    for (int pass = 0; pass < TVM_ENG_GRU_PASSES; pass++) {
      int record = pass * units + u;
      value[pass] = tvm_eng_requant(acc[pass], bias[record], mult[record], shift[record],
                                    TVM_ENG_CLAMP_GATE, 0);
      if (cover) {
        cover->gate_low += value[pass] == TVM_ENG_GATE_MIN;
        cover->gate_high += value[pass] == TVM_ENG_GATE_MAX;
      }
      if (gates)
        gates[pass * units + u] = value[pass];
    }
    int out = gate_step(value[0], value[1], value[2], value[3], h[u], cover);
    h_next[u] = (int8_t)out;
    if (cover) {
      cover->out_low += out == -127;
      cover->out_high += out == 127;
    }
  }
  return 0;
}

int tvm_eng_gru_step(int in_ch, int units, const int8_t *x, const int8_t *h, const int8_t *weights,
                     const int32_t *bias, const uint32_t *mult, const int *shift, int8_t *h_next,
                     int32_t *gates)
{
  return gru_step(in_ch, units, x, h, weights, bias, mult, shift, h_next, gates, NULL);
}

int tvm_eng_gru_layer_step(const tvm_eng_model *model, int l, const int8_t *x, const int8_t *h,
                           int8_t *h_next)
{
  if (l < 0 || l >= model->n_layers || l >= model->checked)
    return -1;
  const tvm_eng_layer *layer = &model->layer[l];
  if (layer->kind != TVM_ENG_KIND_GRU || !layer->weights)
    return -1;
  return gru_step(layer->in_ch, layer->out_ch, x, h, layer->weights, layer->bias, layer->mult,
                  layer->shift, h_next, NULL, NULL);
}

/* Layout */

int tvm_eng_plane_words(const tvm_eng_model *model, int ly, int lx)
{
  return (1 << (ly + lx)) * model->sub_words;
}

static int plane_height(const tvm_eng_model *model, int ly) { return model->sub_rows << ly; }

static int plane_width(const tvm_eng_model *model, int lx) { return model->pitch << lx; }

void tvm_eng_plane_to_words(const tvm_eng_model *model, int ly, int lx, const int8_t *plane,
                            uint8_t *words)
{
  int width = plane_width(model, lx);
  int sub_bytes = model->sub_rows * model->pitch;
  int sub_planes = 1 << (ly + lx);
  memset(words, 0, (size_t)sub_planes * model->sub_words * TVM_ENG_WORD_BYTES);
  for (int sp = 0; sp < sub_planes; sp++) {
    int py = sp >> lx, px = sp & ((1 << lx) - 1);
    uint8_t *base = words + (size_t)sp * model->sub_words * TVM_ENG_WORD_BYTES;
    for (int b = 0; b < sub_bytes; b++) {
      int row = b >> model->pitch_log2, col = b & (model->pitch - 1);
      int y = (row << ly) + py, x = (col << lx) + px;
      base[b] = (uint8_t)plane[y * width + x];
    }
  }
}

void tvm_eng_words_to_plane(const tvm_eng_model *model, int ly, int lx, const uint8_t *words,
                            int8_t *plane)
{
  int width = plane_width(model, lx);
  int sub_bytes = model->sub_rows * model->pitch;
  int sub_planes = 1 << (ly + lx);
  for (int sp = 0; sp < sub_planes; sp++) {
    int py = sp >> lx, px = sp & ((1 << lx) - 1);
    const uint8_t *base = words + (size_t)sp * model->sub_words * TVM_ENG_WORD_BYTES;
    for (int b = 0; b < sub_bytes; b++) {
      int row = b >> model->pitch_log2, col = b & (model->pitch - 1);
      plane[((row << ly) + py) * width + (col << lx) + px] = (int8_t)base[b];
    }
  }
}

void tvm_eng_feature_words(const tvm_eng_model *model, const int8_t map[TVM_ENG_BANDS][TVM_ENG_FRAMES],
                           uint8_t *words)
{
  tvm_eng_plane_to_words(model, model->ly0, model->lx0, &map[0][0], words);
}

/* Weight stream decode */

/* A pass that needs an entry past W_BYTES, or would place a weight at or past
   the end of the layer, keeps the weights placed before that entry. Every tile
   pass decodes the same bytes, so the error is a property of the layer. */
static void decode_stream(tvm_eng_model *model, tvm_eng_layer *layer)
{
  int total = layer->out_ch * layer->filter_size;
  uint32_t end = layer->w_offset + layer->w_bytes;
  uint32_t address = layer->w_offset;
  int position = 0;

  layer->stream_error = 0;
  while (position < total) {
    if (address >= end) {
      layer->stream_error = 1;
      break;
    }
    uint8_t entry = model->image[address++];
    int value = entry & 15, run = entry >> 4;
    if (value) {
      position += run;
      if (position >= total) {
        layer->stream_error = 1;
        break;
      }
      layer->weights[position++] = (int8_t)(value >= 8 ? value - 16 : value);
    } else if (run) {
      position += run + 1;
    } else {
      position = (position / layer->filter_size + 1) * layer->filter_size;
    }
  }
  layer->stream_bytes = address - layer->w_offset;
}

/* Decode cycles by the two-step rule. A step is an optional escape, one main entry and,
   behind a weight or a second escape, an optional end of filter. Steps pair up in order, but
   a step with an end of filter, the pass's last step and a step that needs a byte past the
   stream's end each take a cycle of their own. */
static int next_filter(int position, int filter_size)
{
  return (position / filter_size + 1) * filter_size;
}

uint32_t tvm_eng_decode_cycles(const uint8_t *stream, uint32_t bytes, int out_ch, int filter_size)
{
  int total = out_ch * filter_size, position = 0, holding = 0;
  uint32_t index = 0, cycles = 0;

  while (position < total) {
    int end_of_filter = 0, past_end = 0, ended = 0;

    /* optional escape */
    if (index < bytes && (stream[index] & 15) == 0 && (stream[index] >> 4)) {
      position += (stream[index] >> 4) + 1;
      index++;
      ended = position >= total;
    }

    /* main entry, then an end of filter right behind a weight or a second escape */
    if (!ended && index >= bytes) {
      past_end = ended = 1;
    } else if (!ended) {
      uint8_t entry = stream[index++];
      int value = entry & 15, run = entry >> 4;
      if (value) {
        position += run;
        ended = position >= total;
        position++;
      } else if (run) {
        position += run + 1;
      } else {
        position = next_filter(position, filter_size);
        end_of_filter = 1;
      }
      if (!ended && !end_of_filter && position < total && index < bytes && stream[index] == 0) {
        position = next_filter(position, filter_size);
        end_of_filter = 1;
        index++;
      }
      ended |= position >= total;
    }

    if (holding) {
      cycles++;
      holding = 0;
    } else if (end_of_filter || past_end || ended) {
      cycles++;
    } else {
      holding = 1;
    }
    if (ended)
      break;
  }
  return cycles;
}

/* Bytes of one INT8 block: a slot word for a group of at most 32 outputs, else two */
static uint32_t block_bytes(int outputs) { return outputs > 32 ? 64u : 32u; }

/* Size of an INT8 dense area: FC blocks in the order group, element, GRU in the order pass,
   element */
static uint32_t dense8_bytes(const tvm_eng_layer *layer)
{
  int groups = (layer->out_ch + 63) >> 6;
  if (layer->kind == TVM_ENG_KIND_GRU)
    return 3u * (uint32_t)(layer->in_ch + layer->out_ch) * block_bytes(layer->out_ch);
  return 64u * layer->in_ch * (uint32_t)(groups - 1) +
         block_bytes(layer->out_ch - 64 * (groups - 1)) * layer->in_ch;
}

static void decode_dense8(tvm_eng_model *model, tvm_eng_layer *layer)
{
  if (layer->kind == TVM_ENG_KIND_GRU) {
    int units = layer->out_ch, blocks = 3 * (layer->in_ch + units);
    uint32_t size = block_bytes(units);
    for (int k = 0; k < blocks; k++)
      for (int u = 0; u < units; u++)
        layer->weights[(size_t)k * units + u] =
            (int8_t)model->image[layer->w_offset + size * k + u];
    return;
  }
  for (int o = 0; o < layer->out_ch; o++) {
    int group = o >> 6;
    uint32_t size = block_bytes(layer->out_ch - 64 * group);
    uint32_t start = layer->w_offset + 64u * layer->in_ch * group;
    for (int i = 0; i < layer->in_ch; i++)
      layer->weights[o * layer->in_ch + i] = (int8_t)model->image[start + size * i + (o & 63)];
  }
}

static void decode_dense(tvm_eng_model *model, tvm_eng_layer *layer)
{
  if (layer->w8) {
    decode_dense8(model, layer);
    return;
  }
  for (int o = 0; o < layer->out_ch; o++)
    for (int i = 0; i < layer->in_ch; i++) {
      int group = o >> 6, lane = o & 63;
      uint8_t byte = model->image[layer->w_offset + 32u * (group * layer->in_ch + i) + lane / 2];
      int value = (lane & 1) ? byte >> 4 : byte & 15;
      layer->weights[o * layer->in_ch + i] = (int8_t)(value >= 8 ? value - 16 : value);
    }
}

/* Header and descriptor checks */

static int words_of(int bytes) { return (bytes + TVM_ENG_WORD_BYTES - 1) / TVM_ENG_WORD_BYTES; }

/* Streaming rules of one layer's input ring, and of the output word after the last layer.
   The running end of each buffer moves up with every ring. */
static int check_ring(tvm_eng_model *model, tvm_eng_layer *layer, int l, int producer_buf,
                      int end[2])
{
  int kind = layer->kind, depth = layer->ring_depth, buf = layer->ring_buf;
  int rows = model->sub_rows;
  layer->in_step_words = layer->in_vector ? (layer->in_ch + 63) >> 6
                                          : words_of((rows << layer->in_ly) * layer->in_ch);
  layer->out_step_words = layer->out_vector ? (layer->out_ch + 63) >> 6
                                            : words_of((rows << layer->out_ly) * layer->out_ch);
  layer->passes = kind == TVM_ENG_KIND_GRU ? TVM_ENG_GRU_PASSES
                 : layer->out_vector            ? 1
                                                : 1 << layer->out_ly;

  if (kind == TVM_ENG_KIND_CONV || kind == TVM_ENG_KIND_DWCONV || kind == TVM_ENG_KIND_PWCONV ||
      kind == TVM_ENG_KIND_AVGPOOL) {
    if (layer->pad_x != layer->kw - 1)
      return fail(model, TVM_ENG_ERR_MODEL_BAD, "layer %d: PAD_X %d with KW %d", l, layer->pad_x,
                  layer->kw);
    if (depth < layer->kw)
      return fail(model, TVM_ENG_ERR_MODEL_BAD, "layer %d: ring depth %d below KW", l, depth);
  }
  if (kind == TVM_ENG_KIND_TPOOL) {
    if (layer->tpool_n < 1 || layer->tpool_n > TVM_ENG_TPOOL_MAX)
      return fail(model, TVM_ENG_ERR_MODEL_BAD, "layer %d: TPOOL_N %d", l, layer->tpool_n);
    if (depth < layer->tpool_n)
      return fail(model, TVM_ENG_ERR_MODEL_BAD, "layer %d: ring depth %d below N", l, depth);
  }
  if (depth < 1 || depth > TVM_ENG_RING_DEPTH_MAX)
    return fail(model, TVM_ENG_ERR_MODEL_BAD, "layer %d: RING_DEPTH %d", l, depth);
  if (layer->ring_words < layer->in_step_words)
    return fail(model, TVM_ENG_ERR_MODEL_BAD, "layer %d: RING_WORDS %d below the step of %d", l,
                layer->ring_words, layer->in_step_words);
  if (layer->ring_bitmap && kind != TVM_ENG_KIND_CONV && kind != TVM_ENG_KIND_DWCONV &&
      kind != TVM_ENG_KIND_PWCONV)
    return fail(model, TVM_ENG_ERR_MODEL_BAD, "layer %d: RING_BITMAP on kind %d", l, kind);
  if (layer->ring_bitmap && layer->ring_words < layer->in_step_words + 1)
    return fail(model, TVM_ENG_ERR_MODEL_BAD, "layer %d: RING_WORDS %d leaves no bitmap word", l,
                layer->ring_words);
  if (l == 0 && buf)
    return fail(model, TVM_ENG_ERR_MODEL_BAD, "layer 0: ring in buffer 1, out of the copy's reach");
  if (l > 0 && model->layer[l - 1].kind == TVM_ENG_KIND_GRU) {
    /* the GRU reads its state back from this ring */
    if (buf != producer_buf)
      return fail(model, TVM_ENG_ERR_MODEL_BAD, "layer %d: GRU output ring in another buffer", l);
    if (depth < 2)
      return fail(model, TVM_ENG_ERR_MODEL_BAD, "layer %d: GRU output ring of depth %d", l, depth);
  } else if (l > 0 && buf == producer_buf) {
    return fail(model, TVM_ENG_ERR_MODEL_BAD, "layer %d: ring in its producer's buffer", l);
  }
  if (layer->ring_base < end[buf])
    return fail(model, TVM_ENG_ERR_MODEL_BAD, "layer %d: ring at %d below the end %d", l,
                layer->ring_base, end[buf]);
  end[buf] = layer->ring_base + depth * layer->ring_words;
  if (end[buf] > model->foot[buf])
    return fail(model, TVM_ENG_ERR_MODEL_BAD, "layer %d: ring past FOOT%d", l, buf);

  if (layer->last) {
    int out = layer->out_buf;
    if (out == buf)
      return fail(model, TVM_ENG_ERR_MODEL_BAD, "layer %d: output in the input ring's buffer", l);
    if (layer->out_base < end[out])
      return fail(model, TVM_ENG_ERR_MODEL_BAD, "layer %d: output word below the end", l);
    if (layer->out_base + layer->out_step_words > model->foot[out])
      return fail(model, TVM_ENG_ERR_MODEL_BAD, "layer %d: output word past FOOT%d", l, out);
  }
  return TVM_ENG_OK;
}

int tvm_eng_parse(tvm_eng_model *model, const uint8_t *image, size_t bytes)
{
  memset(model, 0, sizeof *model);
  model->stream_layer = -1;
  if (bytes < TVM_ENG_IMAGE_MIN || bytes > TVM_ENG_IMAGE_MAX || (bytes & 7))
    return fail(model, TVM_ENG_ERR_MODEL_BAD, "image size %zu", bytes);
  memcpy(model->image, image, bytes);
  model->bytes = (uint32_t)bytes;

  const uint8_t *header = model->image;
  uint32_t image_bytes = read16(header + 8);
  model->n_layers = header[4];
  model->n_classes = header[5];
  model->ly0 = header[6] & 15;
  model->lx0 = header[6] >> 4;
  model->stream = header[7] & 1;
  model->warmup = (int)read16(header + 10);
  model->foot[0] = (int)read16(header + 12);
  model->foot[1] = (int)read16(header + 14);
  if (read32(header) != TVM_ENG_MAGIC)
    return fail(model, TVM_ENG_ERR_MODEL_BAD, "magic 0x%08x", read32(header));
  if (model->n_layers < 1 || model->n_layers > TVM_ENG_MAX_LAYERS)
    return fail(model, TVM_ENG_ERR_MODEL_BAD, "N_LAYERS %d", model->n_layers);
  if (model->n_classes < 1 || model->n_classes > TVM_ENG_MAX_CLASSES)
    return fail(model, TVM_ENG_ERR_MODEL_BAD, "N_CLASSES %d", model->n_classes);
  if (model->ly0 > 3 || model->lx0 > 3)
    return fail(model, TVM_ENG_ERR_MODEL_BAD, "input level (%d,%d)", model->ly0, model->lx0);
  if (image_bytes != bytes)
    return fail(model, TVM_ENG_ERR_MODEL_BAD, "IMAGE_BYTES %u, image %zu", image_bytes, bytes);
  if (32u * (1 + model->n_layers) > image_bytes - 8)
    return fail(model, TVM_ENG_ERR_MODEL_BAD, "descriptor table past the trailer");
  if (model->foot[0] > TVM_ENG_WORDS || model->foot[1] > TVM_ENG_WORDS)
    return fail(model, TVM_ENG_ERR_MODEL_BAD, "FOOT %d %d", model->foot[0], model->foot[1]);
  if (model->stream && model->lx0)
    return fail(model, TVM_ENG_ERR_MODEL_BAD, "LX0 %d of a streaming model", model->lx0);
  model->header_ok = 1;

  model->sub_rows = TVM_ENG_BANDS >> model->ly0;
  model->pitch = TVM_ENG_FRAMES >> model->lx0;
  model->pitch_log2 = 6 - model->lx0;
  model->sub_words = (model->sub_rows * model->pitch + TVM_ENG_WORD_BYTES - 1) / TVM_ENG_WORD_BYTES;

  int ly = model->ly0, lx = model->lx0, vector = 0, channels = 1;
  int end[2] = {0, 0}, producer_buf = -1;
  uint32_t limit = image_bytes - 8;
  for (int l = 0; l < model->n_layers; l++) {
    tvm_eng_layer *layer = &model->layer[l];
    const uint8_t *d = model->image + 32 * (l + 1);
    model->checked = l;
    uint32_t bits = read32(d);
    layer->kind = bits & 15;
    layer->kh = (bits >> 4) & 7;
    layer->kw = (bits >> 7) & 7;
    layer->sy2 = (bits >> 10) & 1;
    layer->sx2 = (bits >> 11) & 1;
    layer->pad_y = (bits >> 12) & 7;
    layer->pad_x = (bits >> 15) & 7;
    layer->clamp = (bits >> 18) & 3;
    layer->relu6_max = (bits >> 20) & 255;
    layer->w8 = (bits >> 28) & 1;
    layer->in_ch = d[4] + 1;
    layer->out_ch = d[5] + 1;
    layer->w_offset = read16(d + 8);
    layer->w_bytes = read16(d + 10);
    layer->p_offset = read16(d + 12);
    uint64_t ring = read64(d + 16);
    layer->ring_base = (int)(ring & 1023);
    layer->ring_buf = (int)((ring >> 12) & 1);
    layer->ring_bitmap = model->stream ? (int)((ring >> 13) & 1) : 0;
    layer->ring_depth = (int)((ring >> 16) & 127);
    layer->ring_words = (int)((ring >> 24) & 255);
    layer->tpool_n = (int)((ring >> 32) & 127);
    layer->out_base = (int)((ring >> 40) & 1023);
    layer->out_buf = (int)((ring >> 52) & 1);
    layer->in_buf = model->stream ? layer->ring_buf : l & 1;
    layer->last = l == model->n_layers - 1;

    int kind = layer->kind;
    int gru = kind == TVM_ENG_KIND_GRU;
    int vector_out = kind == TVM_ENG_KIND_GAPOOL || kind == TVM_ENG_KIND_FC ||
                     kind == TVM_ENG_KIND_TPOOL || gru;
    layer->records = gru ? TVM_ENG_GRU_PASSES * layer->out_ch : layer->out_ch;
    if (kind > TVM_ENG_KIND_GRU)
      return fail(model, TVM_ENG_ERR_MODEL_BAD, "layer %d: KIND %d", l, kind);
    if ((kind == TVM_ENG_KIND_TPOOL || gru) && !model->stream)
      return fail(model, TVM_ENG_ERR_MODEL_BAD, "layer %d: KIND %d in a full model", l, kind);
    if (layer->kh < 1 || layer->kh > 5 || layer->kw < 1 || layer->kw > 5)
      return fail(model, TVM_ENG_ERR_MODEL_BAD, "layer %d: kernel %dx%d", l, layer->kh, layer->kw);
    if (layer->pad_y > 4 || layer->pad_x > 4)
      return fail(model, TVM_ENG_ERR_MODEL_BAD, "layer %d: padding", l);
    if ((layer->clamp == TVM_ENG_CLAMP_GATE) != gru)
      return fail(model, TVM_ENG_ERR_MODEL_BAD, "layer %d: CLAMP %d on kind %d", l, layer->clamp,
                  kind);
    if (layer->w8 ? kind != TVM_ENG_KIND_FC && !gru : gru)
      return fail(model, TVM_ENG_ERR_MODEL_BAD, "layer %d: W8 %d on kind %d", l, layer->w8, kind);
    if (gru && (layer->out_ch > TVM_ENG_GRU_UNITS_MAX || layer->last))
      return fail(model, TVM_ENG_ERR_MODEL_BAD, "layer %d: GRU of %d units%s", l, layer->out_ch,
                  layer->last ? " as the last layer" : "");
    if (layer->relu6_max > 127)
      return fail(model, TVM_ENG_ERR_MODEL_BAD, "layer %d: RELU6_MAX %d", l, layer->relu6_max);
    if (kind == TVM_ENG_KIND_PWCONV &&
        (layer->kh != 1 || layer->kw != 1 || layer->pad_y || layer->pad_x))
      return fail(model, TVM_ENG_ERR_MODEL_BAD, "layer %d: pointwise kernel", l);
    if ((kind == TVM_ENG_KIND_DWCONV || kind == TVM_ENG_KIND_AVGPOOL ||
         kind == TVM_ENG_KIND_GAPOOL || kind == TVM_ENG_KIND_TPOOL) &&
        layer->in_ch != layer->out_ch)
      return fail(model, TVM_ENG_ERR_MODEL_BAD, "layer %d: IN_CH != OUT_CH", l);
    if (kind == TVM_ENG_KIND_FC || kind == TVM_ENG_KIND_TPOOL || gru) {
      if (!vector || layer->kh != 1 || layer->kw != 1 || layer->sy2 || layer->sx2)
        return fail(model, TVM_ENG_ERR_MODEL_BAD, "layer %d: FC, TPOOL or GRU shape or input", l);
      if (kind != TVM_ENG_KIND_FC && (layer->pad_y || layer->pad_x))
        return fail(model, TVM_ENG_ERR_MODEL_BAD, "layer %d: TPOOL or GRU padding", l);
    } else if (vector) {
      return fail(model, TVM_ENG_ERR_MODEL_BAD, "layer %d: plane layer after a vector", l);
    }
    if (kind == TVM_ENG_KIND_GAPOOL && (layer->sy2 || layer->sx2))
      return fail(model, TVM_ENG_ERR_MODEL_BAD, "layer %d: stride on a pooling or FC layer", l);
    /* a streaming SX2 decimates time and needs no x level */
    if ((layer->sy2 && ly < 1) || (layer->sx2 && lx < 1 && !model->stream))
      return fail(model, TVM_ENG_ERR_MODEL_BAD, "layer %d: stride 2 below level 0", l);
    if (layer->in_ch != channels)
      return fail(model, TVM_ENG_ERR_MODEL_BAD, "layer %d: IN_CH %d, producer has %d", l,
                  layer->in_ch, channels);

    /* levels and sizes */
    layer->in_ly = ly;
    layer->in_lx = lx;
    layer->in_vector = vector;
    if (vector)
      layer->in_plane_words = (layer->in_ch + 63) >> 6;
    else
      layer->in_plane_words = tvm_eng_plane_words(model, ly, lx);
    if (vector_out) {
      layer->out_vector = 1;
      layer->out_ly = ly;
      layer->out_lx = lx;
      layer->out_plane_words = (layer->out_ch + 63) >> 6;
      layer->out_words = layer->out_plane_words;
      layer->tiles = 1;
    } else {
      layer->out_ly = ly - layer->sy2;
      layer->out_lx = model->stream ? 0 : lx - layer->sx2;
      layer->out_plane_words = tvm_eng_plane_words(model, layer->out_ly, layer->out_lx);
      layer->out_words = layer->out_ch * layer->out_plane_words;
      layer->tiles = layer->out_plane_words;
    }
    layer->passes = kind == TVM_ENG_KIND_FC ? 1 : layer->tiles;
    if (model->stream) {
      int status = check_ring(model, layer, l, producer_buf, end);
      if (status)
        return status;
      producer_buf = layer->ring_buf;
    } else {
      int in_words = vector ? layer->in_plane_words : layer->in_ch * layer->in_plane_words;
      if (in_words > model->foot[layer->in_buf])
        return fail(model, TVM_ENG_ERR_MODEL_BAD, "layer %d: input of %d words over FOOT%d", l,
                    in_words, layer->in_buf);
      if (layer->out_words > model->foot[!layer->in_buf])
        return fail(model, TVM_ENG_ERR_MODEL_BAD, "layer %d: output of %d words over FOOT%d", l,
                    layer->out_words, !layer->in_buf);
    }

    /* offsets */
    if ((layer->p_offset & 7) || layer->p_offset + 8u * layer->records > limit)
      return fail(model, TVM_ENG_ERR_MODEL_BAD, "layer %d: P_OFFSET 0x%x", l, layer->p_offset);
    int weighted = kind == TVM_ENG_KIND_CONV || kind == TVM_ENG_KIND_DWCONV ||
                   kind == TVM_ENG_KIND_PWCONV || kind == TVM_ENG_KIND_FC || gru;
    if (weighted && layer->w_offset + layer->w_bytes > limit)
      return fail(model, TVM_ENG_ERR_MODEL_BAD, "layer %d: W_OFFSET 0x%x", l, layer->w_offset);
    if ((kind == TVM_ENG_KIND_FC || gru) &&
        ((layer->w_offset & 31) ||
         layer->w_bytes < (layer->w8 ? dense8_bytes(layer)
                                     : 32u * layer->in_ch * (uint32_t)layer->out_plane_words)))
      return fail(model, TVM_ENG_ERR_MODEL_BAD, "layer %d: dense area", l);

    if (layer->last &&
        ((kind != TVM_ENG_KIND_GAPOOL && kind != TVM_ENG_KIND_FC &&
          (kind != TVM_ENG_KIND_TPOOL || !model->stream)) ||
         layer->out_ch != model->n_classes))
      return fail(model, TVM_ENG_ERR_MODEL_BAD, "last layer must be GAPOOL or FC to N_CLASSES");

    /* parameters */
    for (int c = 0; c < layer->records; c++) {
      uint64_t record = read64(model->image + layer->p_offset + 8 * c);
      int32_t bias = (int32_t)(record & 0xFFFFFFu);
      layer->bias[c] = bias >= 0x800000 ? bias - 0x1000000 : bias;
      layer->mult[c] = (uint32_t)(record >> 24);
      layer->shift[c] = (int)((record >> 56) & 63);
    }

    /* weights */
    int taps = layer->kh * layer->kw;
    if (kind == TVM_ENG_KIND_CONV || kind == TVM_ENG_KIND_PWCONV)
      layer->filter_size = layer->in_ch * taps;
    else if (kind == TVM_ENG_KIND_DWCONV)
      layer->filter_size = taps;
    else if (kind == TVM_ENG_KIND_FC)
      layer->filter_size = layer->in_ch;
    if (gru) {
      size_t blocks = (size_t)3 * (layer->in_ch + layer->out_ch);
      layer->weights = (int8_t *)calloc(blocks * layer->out_ch, 1);
      decode_dense(model, layer);
    } else if (weighted) {
      layer->weights = (int8_t *)calloc((size_t)layer->out_ch * layer->filter_size, 1);
      if (kind == TVM_ENG_KIND_FC) {
        decode_dense(model, layer);
      } else {
        decode_stream(model, layer);
        layer->decode_cycles = tvm_eng_decode_cycles(model->image + layer->w_offset,
                                                     layer->w_bytes, layer->out_ch,
                                                     layer->filter_size);
        if (layer->stream_error && model->stream_layer < 0)
          model->stream_layer = l;
      }
    }

    ly = layer->out_ly;
    lx = layer->out_lx;
    vector = layer->out_vector;
    channels = layer->out_ch;
  }
  model->checked = model->n_layers;
  return TVM_ENG_OK;
}

int tvm_eng_stream_layer(const tvm_eng_model *model) { return model->stream_layer; }

void tvm_eng_free(tvm_eng_model *model)
{
  for (int l = 0; l < TVM_ENG_MAX_LAYERS; l++) {
    free(model->layer[l].weights);
    model->layer[l].weights = NULL;
  }
}

/* Term stream of one pass */

static int is_dead(const uint64_t *dead, int c) { return dead && (dead[c >> 6] >> (c & 63)) & 1; }

static int push_term(tvm_eng_term *list, int count, const tvm_eng_term *term)
{
  if (list)
    list[count] = *term;
  return count + 1;
}

/* A weight whose input channel is dead (depthwise: its filter's channel) gives no term, and a
   filter left without a live weight counts as empty */
static int conv_pass(const tvm_eng_layer *layer, const uint64_t *dead, tvm_eng_term *list)
{
  int count = 0, empty = 0, taps = layer->kh * layer->kw;
  int depthwise = layer->kind == TVM_ENG_KIND_DWCONV;
  for (int oc = 0; oc < layer->out_ch; oc++) {
    const int8_t *filter = layer->weights + (size_t)oc * layer->filter_size;
    int last_position = -1;
    for (int position = 0; position < layer->filter_size; position++)
      if (filter[position] && !is_dead(dead, depthwise ? oc : position / taps))
        last_position = position;
    if (last_position < 0) {
      empty++;
      continue;
    }
    int first = 1;
    for (int position = 0; position <= last_position; position++) {
      if (is_dead(dead, depthwise ? oc : position / taps))
        continue;
      int neg[2], shift[2];
      int digits = tvm_eng_csd(filter[position], neg, shift);
      for (int k = 0; k < digits; k++) {
        tvm_eng_term term;
        memset(&term, 0, sizeof term);
        term.neg = (uint8_t)neg[k];
        term.shift = (uint8_t)shift[k];
        term.first = (uint8_t)first;
        term.last = position == last_position && k == digits - 1;
        term.oc = (uint16_t)oc;
        term.ic = (uint16_t)(depthwise ? oc : position / taps);
        term.tap = (uint16_t)(position % taps);
        term.empty = (uint16_t)(first ? empty : 0);
        count = push_term(list, count, &term);
        first = 0;
      }
    }
    empty = 0;
  }
  tvm_eng_term eop;
  memset(&eop, 0, sizeof eop);
  eop.eop = 1;
  eop.empty = (uint16_t)empty;
  return push_term(list, count, &eop);
}

/* Terms of input element i for output group g: one per CSD digit of its widest lane, at
   least one */
static int element_terms(const tvm_eng_layer *layer, int g, int i)
{
  int digits = 1;
  for (int o = g * 64; o < layer->out_ch && o < g * 64 + 64; o++) {
    int neg[2], shift[2];
    int n = tvm_eng_csd(layer->weights[o * layer->in_ch + i], neg, shift);
    if (n > digits)
      digits = n;
  }
  return digits;
}

/* A group whose every element is dead still runs element 0, so no dense pass is empty */
static int fetched(const tvm_eng_layer *layer, const uint64_t *dead, int i)
{
  for (int k = 0; dead && k < layer->in_ch; k++)
    if (!is_dead(dead, k))
      return !is_dead(dead, i);
  return !dead || i == 0;
}

static int dense_pass(const tvm_eng_layer *layer, const uint64_t *dead, tvm_eng_term *list)
{
  int count = 0, groups = (layer->out_ch + 63) >> 6;
  int low = -1, high = -1;
  for (int i = 0; i < layer->in_ch; i++)
    if (fetched(layer, dead, i)) {
      low = low < 0 ? i : low;
      high = i;
    }

  for (int g = 0; g < groups; g++)
    for (int i = low; i <= high; i++) {
      if (!fetched(layer, dead, i))
        continue;
      tvm_eng_term term[2];
      memset(term, 0, sizeof term);
      int digits = 1;
      for (int lane = 0; lane < 64; lane++) {
        int o = g * 64 + lane;
        if (o >= layer->out_ch)
          break;
        int neg[2], shift[2];
        int n = tvm_eng_csd(layer->weights[o * layer->in_ch + i], neg, shift);
        for (int k = 0; k < n; k++) {
          term[k].lane_nz |= 1ull << lane;
          term[k].lane_neg |= (uint64_t)neg[k] << lane;
          term[k].lane_shift[lane] = (uint8_t)shift[k];
        }
        if (n > digits)
          digits = n;
      }
      for (int k = 0; k < digits; k++) {
        term[k].dense = 1;
        term[k].oc = (uint16_t)g;
        term[k].ic = (uint16_t)i;
        term[k].first = i == low && k == 0;
        term[k].last = i == high && k == digits - 1;
        count = push_term(list, count, &term[k]);
      }
    }
  tvm_eng_term eop;
  memset(&eop, 0, sizeof eop);
  eop.eop = 1;
  return push_term(list, count, &eop);
}

/* INT8 dense passes. Element e of pass p has a mask bit, an input index within x or h, and a
   block of lane weights. An FC pass runs every group over the layer's inputs. A GRU gate pass
   runs its own elements: R and Z read x then h, NH h only and NX x only. */
static int dense8_groups(const tvm_eng_layer *layer)
{
  return layer->kind == TVM_ENG_KIND_GRU ? 1 : (layer->out_ch + 63) >> 6;
}

static int dense8_elements(const tvm_eng_layer *layer, int pass)
{
  int in_ch = layer->in_ch, units = layer->out_ch;
  if (layer->kind != TVM_ENG_KIND_GRU)
    return in_ch;
  return pass == TVM_ENG_GRU_NH ? units : pass == TVM_ENG_GRU_NX ? in_ch : in_ch + units;
}

static int dense8_bit(const tvm_eng_layer *layer, int pass, int e)
{
  return layer->kind == TVM_ENG_KIND_GRU && pass == TVM_ENG_GRU_NH ? layer->in_ch + e : e;
}

static int dense8_weight(const tvm_eng_layer *layer, int pass, int group, int e, int lane)
{
  int in_ch = layer->in_ch, units = layer->out_ch;
  if (layer->kind != TVM_ENG_KIND_GRU) {
    int o = 64 * group + lane;
    return o < layer->out_ch ? layer->weights[o * in_ch + e] : 0;
  }
  static const int first_block[TVM_ENG_GRU_PASSES] = {0, 1, 2, 2};
  int block = first_block[pass] * (in_ch + units) + (pass == TVM_ENG_GRU_NX ? units : 0) + e;
  return lane < units ? layer->weights[(size_t)block * units + lane] : 0;
}

/* Elements fetched under a mask: the live ones, or the first alone when none is */
static int dense8_fetched(const tvm_eng_layer *layer, int pass, const uint64_t *dead, int e)
{
  int elements = dense8_elements(layer, pass);
  for (int k = 0; dead && k < elements; k++)
    if (!is_dead(dead, dense8_bit(layer, pass, k)))
      return !is_dead(dead, dense8_bit(layer, pass, e));
  return !dead || e == 0;
}

static int dense8_count(const tvm_eng_layer *layer, int pass, const uint64_t *dead)
{
  int count = 0;
  for (int e = 0; e < dense8_elements(layer, pass); e++)
    count += dense8_fetched(layer, pass, dead, e);
  return count;
}

static int dense8_pass(const tvm_eng_layer *layer, int pass, const uint64_t *dead,
                       tvm_eng_term *list)
{
  int count = 0, elements = dense8_elements(layer, pass);
  int low = -1, high = -1;
  for (int e = 0; e < elements; e++)
    if (dense8_fetched(layer, pass, dead, e)) {
      low = low < 0 ? e : low;
      high = e;
    }

  for (int g = 0; g < dense8_groups(layer); g++)
    for (int e = low; e <= high; e++) {
      if (!dense8_fetched(layer, pass, dead, e))
        continue;
      int bit = dense8_bit(layer, pass, e);
      int h = layer->kind == TVM_ENG_KIND_GRU && bit >= layer->in_ch;
      tvm_eng_term term[4];
      memset(term, 0, sizeof term);
      for (int lane = 0; lane < TVM_ENG_LANES; lane++) {
        int digit[8];
        tvm_eng_csd8(dense8_weight(layer, pass, g, e, lane), digit);
        for (int bit_index = 0; bit_index < 8; bit_index++) {
          if (!digit[bit_index])
            continue;
          tvm_eng_term *cycle = &term[bit_index >> 1];
          cycle->lane_nz |= 1ull << lane;
          cycle->lane_neg |= (uint64_t)(digit[bit_index] < 0) << lane;
          cycle->lane_shift[lane] = (uint8_t)bit_index;
        }
      }
      for (int k = 0; k < 4; k++) {
        term[k].dense = 1;
        term[k].h = (uint8_t)h;
        term[k].oc = (uint16_t)g;
        term[k].ic = (uint16_t)(h ? bit - layer->in_ch : bit);
        term[k].first = e == low && k == 0;
        term[k].last = e == high && k == 3;
        count = push_term(list, count, &term[k]);
      }
    }
  tvm_eng_term eop;
  memset(&eop, 0, sizeof eop);
  eop.eop = 1;
  return push_term(list, count, &eop);
}

int tvm_eng_pass_terms_at(const tvm_eng_layer *layer, int pass, const uint64_t *dead,
                          tvm_eng_term *list)
{
  if (layer->w8)
    return dense8_pass(layer, layer->kind == TVM_ENG_KIND_GRU ? pass : 0, dead, list);
  if (layer->kind == TVM_ENG_KIND_FC)
    return dense_pass(layer, dead, list);
  return conv_pass(layer, dead, list);
}

int tvm_eng_pass_terms(const tvm_eng_layer *layer, const uint64_t *dead, tvm_eng_term *list)
{
  return tvm_eng_pass_terms_at(layer, 0, dead, list);
}

/* Nonzero weights and their terms per input channel (depthwise: per filter) */
typedef struct {
  uint32_t weights[TVM_ENG_MAX_CH], terms[TVM_ENG_MAX_CH];
} channel_load;

static void layer_load(const tvm_eng_layer *layer, channel_load *load)
{
  int taps = layer->kh * layer->kw;
  memset(load, 0, sizeof *load);
  if (layer->kind == TVM_ENG_KIND_FC)
    return;
  for (int oc = 0; oc < layer->out_ch; oc++)
    for (int position = 0; position < layer->filter_size; position++) {
      int weight = layer->weights[(size_t)oc * layer->filter_size + position];
      int c = layer->kind == TVM_ENG_KIND_DWCONV ? oc : position / taps;
      int neg[2], shift[2];
      if (!weight)
        continue;
      load->weights[c]++;
      load->terms[c] += (uint32_t)tvm_eng_csd(weight, neg, shift);
    }
}

/* Terms of one pass under a mask */
static uint64_t mask_terms(const tvm_eng_layer *layer, const channel_load *load,
                           const uint64_t *dead)
{
  uint64_t terms = 0;
  if (layer->kind != TVM_ENG_KIND_FC) {
    for (int c = 0; c < layer->in_ch; c++)
      if (!is_dead(dead, c))
        terms += load->terms[c];
    return terms;
  }
  for (int g = 0; g < (layer->out_ch + 63) >> 6; g++)
    for (int i = 0; i < layer->in_ch; i++)
      if (fetched(layer, dead, i))
        terms += (uint64_t)element_terms(layer, g, i);
  return terms;
}

/* Terms without skipping, dropped and decoded weights of one pass */
static void count_pass(const tvm_eng_layer *layer, const channel_load *load, const uint64_t *dead,
                       tvm_eng_layer_out *out)
{
  if (layer->kind != TVM_ENG_KIND_FC) {
    for (int c = 0; c < layer->in_ch; c++) {
      out->all_terms += load->terms[c];
      out->decoded += load->weights[c];
      if (is_dead(dead, c))
        out->dropped += load->weights[c];
    }
    return;
  }

  for (int g = 0; g < (layer->out_ch + 63) >> 6; g++) {
    int words = 0;
    for (int i = 0; i < layer->in_ch; i++) {
      out->all_terms += (uint64_t)element_terms(layer, g, i);
      words += fetched(layer, dead, i);
    }
    out->dropped += (uint64_t)(layer->in_ch - words);
    out->decoded += (uint64_t)words;
  }
}

/* Word w of the input planes is zero when its 64 bytes are, tail bytes included */
static void zero_flags(const tvm_eng_model *model, const tvm_eng_layer *layer, const int8_t *input,
                       uint8_t *words, uint8_t *zero)
{
  int plane_words = layer->in_plane_words;
  size_t pixels = (size_t)(model->sub_rows << layer->in_ly) * (size_t)(model->pitch << layer->in_lx);
  for (int c = 0; c < layer->in_ch; c++)
    tvm_eng_plane_to_words(model, layer->in_ly, layer->in_lx, input + c * pixels,
                           words + (size_t)c * plane_words * TVM_ENG_WORD_BYTES);
  for (int w = 0; w < layer->in_ch * plane_words; w++) {
    const uint8_t *word = words + (size_t)w * TVM_ENG_WORD_BYTES;
    int nonzero = 0;
    for (int b = 0; b < TVM_ENG_WORD_BYTES; b++)
      nonzero |= word[b];
    zero[w] = !nonzero;
  }
}

static int floor_div(int value, int divisor)
{
  int quotient = value / divisor;
  return quotient * divisor > value ? quotient - 1 : quotient;
}

/* Dead input channels of the full-mode pass of tile t. The word set holds, for every tap, the
   word pair its 64-byte run touches within one channel's plane. Words outside the plane are
   only read by masked lanes and are left out, and an empty set makes every channel dead. */
static void full_dead(const tvm_eng_model *model, const tvm_eng_layer *layer, const uint8_t *zero,
                      int t, uint64_t *dead)
{
  int sub_words = model->sub_words, plane_words = layer->in_plane_words;
  int sp = t / sub_words, j = t % sub_words;
  int py = sp >> layer->out_lx, px = sp & ((1 << layer->out_lx) - 1);
  int sy = layer->sy2 ? 2 : 1, sx = layer->sx2 ? 2 : 1;
  uint8_t member[TVM_ENG_WORDS] = {0};
  int set[2 * 25], size = 0;

  for (int tap = 0; tap < layer->kh * layer->kw; tap++) {
    int ky = tap / layer->kw, kx = tap % layer->kw;
    int vy = sy * py + ky - layer->pad_y, vx = sx * px + kx - layer->pad_x;
    int shift_y = floor_div(vy, 1 << layer->in_ly), shift_x = floor_div(vx, 1 << layer->in_lx);
    int phase_y = vy - (shift_y << layer->in_ly), phase_x = vx - (shift_x << layer->in_lx);
    int sp_in = (phase_y << layer->in_lx) + phase_x;
    int byte = 64 * (sp_in * sub_words + j) + shift_y * model->pitch + shift_x;
    int w0 = floor_div(byte, 64);
    for (int w = w0; w <= w0 + (byte != 64 * w0); w++)
      if (w >= 0 && w < plane_words && !member[w]) {
        member[w] = 1;
        set[size++] = w;
      }
  }

  memset(dead, 0, sizeof(uint64_t) * TVM_ENG_MASK_WORDS);
  for (int c = 0; c < layer->in_ch; c++) {
    int zero_all = 1;
    for (int k = 0; k < size && zero_all; k++)
      zero_all = zero[c * plane_words + set[k]];
    if (zero_all)
      dead[c >> 6] |= 1ull << (c & 63);
  }
}

static void release_layer(tvm_eng_layer_out *out)
{
  free(out->pass);
  free(out->dead);
  free(out->figure_dead);
  out->pass = NULL;
  out->dead = NULL;
  out->figure_dead = NULL;
  out->ran = 0;
  out->words = 0;
  out->terms = out->live_terms = out->all_terms = out->dropped = out->decoded = 0;
  out->decode_cycles = 0;
  out->pass_terms = 0;
  out->passes = 0;
  memset(&out->gru, 0, sizeof out->gru);
}

/* Passes of a weighted layer: the term stream with every input live, and the masks of the
   passes and of the live-term figure, all live until the caller fills them in */
static void start_passes(const tvm_eng_layer *layer, tvm_eng_layer_out *out, int passes)
{
  out->passes = passes;
  out->pass_terms = tvm_eng_pass_terms(layer, NULL, NULL);
  out->pass = (tvm_eng_term *)calloc((size_t)out->pass_terms, sizeof(tvm_eng_term));
  tvm_eng_pass_terms(layer, NULL, out->pass);
  out->dead = calloc((size_t)passes, sizeof *out->dead);
  out->figure_dead = calloc((size_t)passes, sizeof *out->figure_dead);
}

/* Where a layer skips, its pass masks are the figure's */
static void apply_skip(tvm_eng_layer_out *out, int zero_skip)
{
  if (zero_skip)
    memcpy(out->dead, out->figure_dead, sizeof *out->dead * (size_t)out->passes);
}

static int all_dead(const tvm_eng_layer *layer, const uint64_t *dead)
{
  for (int c = 0; c < layer->in_ch; c++)
    if (!is_dead(dead, c))
      return 0;
  return 1;
}

/* Four term cycles per fetched INT8 element and group, and one state term per GRU step */
static void count_dense8(const tvm_eng_layer *layer, tvm_eng_layer_out *out)
{
  for (int pass = 0; pass < out->passes; pass++) {
    uint64_t groups = (uint64_t)dense8_groups(layer);
    uint64_t elements = (uint64_t)dense8_elements(layer, pass);
    uint64_t fetched = (uint64_t)dense8_count(layer, pass, out->dead[pass]);
    out->terms += 4 * groups * fetched;
    out->live_terms += 4 * groups * (uint64_t)dense8_count(layer, pass, out->figure_dead[pass]);
    out->all_terms += 4 * groups * elements;
    out->dropped += groups * (elements - fetched);
    out->decoded += groups * fetched;
  }
  if (layer->kind == TVM_ENG_KIND_GRU) {
    out->terms++;
    out->live_terms++;
    out->all_terms++;
  }
}

/* A pass whose mask marks every input dead is not decoded, unless it is the layer's first */
static void count_passes(const tvm_eng_layer *layer, tvm_eng_layer_out *out)
{
  channel_load load;
  if (layer->w8) {
    count_dense8(layer, out);
    return;
  }
  layer_load(layer, &load);
  for (int pass = 0; pass < out->passes; pass++) {
    count_pass(layer, &load, out->dead[pass], out);
    if (layer->kind != TVM_ENG_KIND_FC && (pass == 0 || !all_dead(layer, out->dead[pass])))
      out->decode_cycles += layer->decode_cycles;
    out->terms += mask_terms(layer, &load, out->dead[pass]);
    out->live_terms += mask_terms(layer, &load, out->figure_dead[pass]);
  }
}

static void add_counts(tvm_eng_result *result, const tvm_eng_layer_out *out)
{
  result->terms += out->terms;
  result->live_terms += out->live_terms;
  result->all_terms += out->all_terms;
  result->dropped += out->dropped;
  result->decoded += out->decoded;
  result->decode_cycles += out->decode_cycles;
}

/* Inference */

tvm_eng_result *tvm_eng_result_new(void) { return (tvm_eng_result *)calloc(1, sizeof(tvm_eng_result)); }

void tvm_eng_result_free(tvm_eng_result *result)
{
  if (!result)
    return;
  for (int l = 0; l < TVM_ENG_MAX_LAYERS; l++)
    release_layer(&result->layer[l]);
  free(result);
}

static void add_write(tvm_eng_layer_out *out, int word, const uint8_t *data)
{
  out->word[out->words] = (uint16_t)word;
  memcpy(out->data[out->words], data, TVM_ENG_WORD_BYTES);
  out->words++;
}

static int8_t input_pixel(const int8_t *plane, int height, int width, int y, int x)
{
  if (y < 0 || y >= height || x < 0 || x >= width)
    return 0;
  return plane[y * width + x];
}

int tvm_eng_run(const tvm_eng_model *model, const int8_t map[TVM_ENG_BANDS][TVM_ENG_FRAMES],
                tvm_eng_result *result)
{
  size_t plane_max = TVM_ENG_WORDS * TVM_ENG_WORD_BYTES;
  int8_t *input = (int8_t *)calloc(plane_max, 1), *output = (int8_t *)calloc(plane_max, 1);
  uint8_t *words = (uint8_t *)calloc(plane_max, 1);
  uint8_t zero[TVM_ENG_WORDS];
  int height_in = TVM_ENG_BANDS, width_in = TVM_ENG_FRAMES;

  for (int l = 0; l < TVM_ENG_MAX_LAYERS; l++)
    release_layer(&result->layer[l]);
  result->n_layers = model->n_layers;
  result->stream_layer = -1;
  result->n_classes = model->n_classes;
  result->terms = result->live_terms = result->all_terms = 0;
  result->dropped = result->decoded = result->decode_cycles = 0;
  result->stream = 0;
  memset(result->logits, 0, sizeof result->logits);
  memcpy(input, map, TVM_ENG_BANDS * TVM_ENG_FRAMES);

  for (int l = 0; l < model->n_layers; l++) {
    const tvm_eng_layer *layer = &model->layer[l];
    tvm_eng_layer_out *out = &result->layer[l];
    int height_out = plane_height(model, layer->out_ly), width_out = plane_width(model, layer->out_lx);
    int taps = layer->kh * layer->kw;
    out->ran = 1;
    out->buf = !layer->in_buf;
    out->passes = layer->passes;

    switch (layer->kind) {
    case TVM_ENG_KIND_CONV:
    case TVM_ENG_KIND_DWCONV:
    case TVM_ENG_KIND_PWCONV:
    case TVM_ENG_KIND_AVGPOOL: {
      int pool = layer->kind == TVM_ENG_KIND_AVGPOOL;
      int stride_y = layer->sy2 ? 2 : 1, stride_x = layer->sx2 ? 2 : 1;
      if (pool) {
        out->terms = (uint64_t)layer->tiles * layer->out_ch * taps;
        out->live_terms = out->all_terms = out->terms;
      } else {
        start_passes(layer, out, layer->tiles);
        zero_flags(model, layer, input, words, zero);
        for (int t = 0; t < layer->tiles; t++)
          full_dead(model, layer, zero, t, out->figure_dead[t]);
        apply_skip(out, result->zero_skip);
        count_passes(layer, out);
      }

      for (int oc = 0; oc < layer->out_ch; oc++)
        for (int y = 0; y < height_out; y++)
          for (int x = 0; x < width_out; x++) {
            int64_t acc = 0;
            int dense_ic = layer->kind == TVM_ENG_KIND_CONV || layer->kind == TVM_ENG_KIND_PWCONV;
            int first_ic = dense_ic ? 0 : oc, last_ic = dense_ic ? layer->in_ch - 1 : oc;
            for (int ic = first_ic; ic <= last_ic; ic++) {
              const int8_t *plane = input + (size_t)ic * height_in * width_in;
              for (int tap = 0; tap < taps; tap++) {
                int ky = tap / layer->kw, kx = tap % layer->kw;
                int weight = 1;
                if (!pool) {
                  int position = layer->kind == TVM_ENG_KIND_DWCONV ? tap : ic * taps + tap;
                  weight = layer->weights[(size_t)oc * layer->filter_size + position];
                }
                acc += weight * input_pixel(plane, height_in, width_in,
                                            stride_y * y + ky - layer->pad_y,
                                            stride_x * x + kx - layer->pad_x);
              }
            }
            output[(size_t)oc * height_out * width_out + y * width_out + x] =
                (int8_t)tvm_eng_requant(acc, layer->bias[oc], layer->mult[oc], layer->shift[oc],
                                        layer->clamp, layer->relu6_max);
          }

      int plane_words = layer->out_plane_words;
      for (int oc = 0; oc < layer->out_ch; oc++)
        tvm_eng_plane_to_words(model, layer->out_ly, layer->out_lx,
                               output + (size_t)oc * height_out * width_out,
                               words + (size_t)oc * plane_words * TVM_ENG_WORD_BYTES);
      for (int t = 0; t < layer->tiles; t++)
        for (int oc = 0; oc < layer->out_ch; oc++) {
          int word = oc * plane_words + t;
          add_write(out, word, words + (size_t)word * TVM_ENG_WORD_BYTES);
        }
      height_in = height_out;
      width_in = width_out;
      break;
    }

    case TVM_ENG_KIND_GAPOOL: {
      int pixels = height_in * width_in;
      for (int c = 0; c < layer->out_ch; c++) {
        int64_t acc = 0;
        for (int k = 0; k < pixels; k++)
          acc += input[(size_t)c * pixels + k];
        output[c] = (int8_t)tvm_eng_requant(acc, layer->bias[c], layer->mult[c], layer->shift[c],
                                            layer->clamp, layer->relu6_max);
      }
      out->terms = (uint64_t)layer->out_ch * layer->in_plane_words;
      out->live_terms = out->all_terms = out->terms;
      break;
    }

    case TVM_ENG_KIND_FC: {
      for (int o = 0; o < layer->out_ch; o++) {
        int64_t acc = 0;
        for (int i = 0; i < layer->in_ch; i++)
          acc += layer->weights[o * layer->in_ch + i] * input[i];
        output[o] = (int8_t)tvm_eng_requant(acc, layer->bias[o], layer->mult[o], layer->shift[o],
                                            layer->clamp, layer->relu6_max);
      }
      start_passes(layer, out, 1);
      for (int i = 0; i < layer->in_ch; i++)
        if (!input[i])
          out->figure_dead[0][i >> 6] |= 1ull << (i & 63);
      apply_skip(out, result->zero_skip);
      count_passes(layer, out);
      break;
    }
    }

    if (layer->out_vector) {
      for (int w = 0; w < layer->out_words; w++) {
        uint8_t data[TVM_ENG_WORD_BYTES] = {0};
        for (int b = 0; b < 64 && w * 64 + b < layer->out_ch; b++)
          data[b] = (uint8_t)output[w * 64 + b];
        add_write(out, w, data);
      }
    }
    add_counts(result, out);

    int8_t *swap = input;
    input = output;
    output = swap;

    /* the model stops after the layer that failed */
    if (layer->stream_error) {
      result->stream_layer = l;
      result->n_layers = l + 1;
      break;
    }
  }

  result->has_logits = result->decide = result->stream_layer < 0;
  if (result->stream_layer < 0)
    memcpy(result->logits, input, (size_t)model->n_classes);
  free(input);
  free(output);
  free(words);
  return result->stream_layer < 0 ? TVM_ENG_OK : TVM_ENG_ERR_STREAM_BAD;
}

/* Streaming */

static size_t slot_size(const tvm_eng_layer *layer)
{
  return (size_t)layer->ring_words * TVM_ENG_WORD_BYTES;
}

static size_t out_step_size(const tvm_eng_layer *layer)
{
  return (size_t)layer->out_step_words * TVM_ENG_WORD_BYTES;
}

int tvm_eng_stream_init(tvm_eng_stream *stream, const tvm_eng_model *model, int record_max)
{
  memset(stream, 0, sizeof *stream);
  for (int l = 0; l < model->n_layers; l++) {
    const tvm_eng_layer *layer = &model->layer[l];
    stream->slots[l] = (uint8_t *)calloc((size_t)layer->ring_depth * slot_size(layer) + 1, 1);
  }
  stream->record_max = record_max;
  if (record_max) {
    stream->frame = (int8_t *)calloc((size_t)record_max, TVM_ENG_BANDS);
    stream->logits = (int8_t *)calloc((size_t)record_max, TVM_ENG_MAX_CLASSES);
    stream->has_logits = (uint8_t *)calloc((size_t)record_max, 1);
  }
  return TVM_ENG_OK;
}

/* The ring contents stay as they are, because no step from before a restart may be read */
void tvm_eng_stream_restart(tvm_eng_stream *stream)
{
  stream->hops = 0;
  memset(stream->ring, 0, sizeof stream->ring);
  stream->frames = 0;
  memset(stream->produced, 0, sizeof stream->produced);
  stream->overflow = 0;
}

void tvm_eng_stream_free(tvm_eng_stream *stream)
{
  for (int l = 0; l < TVM_ENG_MAX_LAYERS; l++) {
    free(stream->slots[l]);
    free(stream->history[l]);
  }
  free(stream->frame);
  free(stream->logits);
  free(stream->has_logits);
  memset(stream, 0, sizeof *stream);
}

/* Pixel y of channel c in a plane step: segment y mod 2^level, row y >> level */
static int step_pixel(const uint8_t *slot, int rows, int level, int channels, int c, int y)
{
  if (y < 0 || y >= rows << level)
    return 0;
  int segment = y & ((1 << level) - 1), row = y >> level;
  return (int8_t)slot[(size_t)(segment * channels + c) * rows + row];
}

static void put_step_pixel(uint8_t *step, int rows, int level, int channels, int c, int y,
                           int value)
{
  int segment = y & ((1 << level) - 1), row = y >> level;
  step[(size_t)(segment * channels + c) * rows + row] = (uint8_t)value;
}

static void record_step(tvm_eng_stream *stream, int l, const uint8_t *step, size_t bytes)
{
  if (stream->produced[l] >= stream->capacity[l]) {
    int capacity = stream->capacity[l] ? 2 * stream->capacity[l] : 64;
    uint8_t *grown = (uint8_t *)realloc(stream->history[l], (size_t)capacity * bytes);
    if (!grown) {
      stream->overflow = 1;
      return;
    }
    stream->history[l] = grown;
    stream->capacity[l] = capacity;
  }
  memcpy(stream->history[l] + (size_t)stream->produced[l] * bytes, step, bytes);
  stream->produced[l]++;
}

/* State of a GRU: word 0 of the previous slot of its output ring, zero before the start */
static const uint8_t *gru_state(const tvm_eng_model *model, const tvm_eng_stream *stream, int l,
                                const tvm_eng_ring *rings)
{
  static const uint8_t zero[TVM_ENG_WORD_BYTES];
  const tvm_eng_layer *next = &model->layer[l + 1];
  const tvm_eng_ring *ring = &rings[l + 1];
  if (ring->steps == 0)
    return zero;
  int previous = (ring->write + next->ring_depth - 1) % next->ring_depth;
  return stream->slots[l + 1] + (size_t)previous * slot_size(next);
}

/* Output step of one layer from its input ring, in slot layout */
static void stream_layer(const tvm_eng_model *model, const tvm_eng_stream *stream, int l,
                         const tvm_eng_ring *rings, uint8_t *step, tvm_eng_gru_cover *cover)
{
  const tvm_eng_ring *ring = &rings[l];
  const tvm_eng_layer *layer = &model->layer[l];
  int rows = model->sub_rows, depth = layer->ring_depth;
  int newest = (ring->write + depth - 1) % depth;
  const uint8_t *slots = stream->slots[l];
  size_t size = slot_size(layer);
  memset(step, 0, out_step_size(layer));

  switch (layer->kind) {
  case TVM_ENG_KIND_CONV:
  case TVM_ENG_KIND_DWCONV:
  case TVM_ENG_KIND_PWCONV:
  case TVM_ENG_KIND_AVGPOOL: {
    int taps = layer->kh * layer->kw, stride = layer->sy2 ? 2 : 1;
    int dense = layer->kind == TVM_ENG_KIND_CONV || layer->kind == TVM_ENG_KIND_PWCONV;
    int height = rows << layer->out_ly;
    for (int oc = 0; oc < layer->out_ch; oc++)
      for (int y = 0; y < height; y++) {
        int64_t acc = 0;
        for (int ic = dense ? 0 : oc; ic <= (dense ? layer->in_ch - 1 : oc); ic++)
          for (int tap = 0; tap < taps; tap++) {
            int ky = tap / layer->kw, kx = tap % layer->kw;
            int back = layer->kw - 1 - kx;
            if (back >= ring->steps)
              continue;
            const uint8_t *slot = slots + (size_t)((newest - back + depth) % depth) * size;
            int weight = 1;
            if (layer->kind != TVM_ENG_KIND_AVGPOOL) {
              int position = dense ? ic * taps + tap : tap;
              weight = layer->weights[(size_t)oc * layer->filter_size + position];
            }
            acc += weight * step_pixel(slot, rows, layer->in_ly, layer->in_ch, ic,
                                       stride * y + ky - layer->pad_y);
          }
        put_step_pixel(step, rows, layer->out_ly, layer->out_ch, oc, y,
                       tvm_eng_requant(acc, layer->bias[oc], layer->mult[oc], layer->shift[oc],
                                       layer->clamp, layer->relu6_max));
      }
    break;
  }

  case TVM_ENG_KIND_GAPOOL: {
    const uint8_t *slot = slots + (size_t)newest * size;
    for (int c = 0; c < layer->out_ch; c++) {
      int64_t acc = 0;
      for (int y = 0; y < rows << layer->in_ly; y++)
        acc += step_pixel(slot, rows, layer->in_ly, layer->in_ch, c, y);
      step[c] = (uint8_t)tvm_eng_requant(acc, layer->bias[c], layer->mult[c], layer->shift[c],
                                         layer->clamp, layer->relu6_max);
    }
    break;
  }

  case TVM_ENG_KIND_TPOOL:
    for (int c = 0; c < layer->out_ch; c++) {
      int64_t acc = 0;
      for (int back = 0; back < layer->tpool_n && back < ring->steps; back++)
        acc += (int8_t)slots[(size_t)((newest - back + depth) % depth) * size + c];
      step[c] = (uint8_t)tvm_eng_requant(acc, layer->bias[c], layer->mult[c], layer->shift[c],
                                         layer->clamp, layer->relu6_max);
    }
    break;

  case TVM_ENG_KIND_GRU:
    gru_step(layer->in_ch, layer->out_ch, (const int8_t *)(slots + (size_t)newest * size),
             (const int8_t *)gru_state(model, stream, l, rings), layer->weights, layer->bias,
             layer->mult, layer->shift, (int8_t *)step, NULL, cover);
    cover->steps++;
    break;

  case TVM_ENG_KIND_FC: {
    const uint8_t *slot = slots + (size_t)newest * size;
    for (int o = 0; o < layer->out_ch; o++) {
      int64_t acc = 0;
      for (int i = 0; i < layer->in_ch; i++)
        acc += layer->weights[o * layer->in_ch + i] * (int8_t)slot[i];
      step[o] = (uint8_t)tvm_eng_requant(acc, layer->bias[o], layer->mult[o], layer->shift[o],
                                         layer->clamp, layer->relu6_max);
    }
    break;
  }
  }
}

void tvm_eng_step_bitmap(const uint8_t *step, int rows, int level, int channels, uint8_t *word)
{
  memset(word, 0, TVM_ENG_WORD_BYTES);
  for (int c = 0; c < channels && c < TVM_ENG_MAX_CH; c++) {
    int zero = 1;
    for (int segment = 0; segment < 1 << level && zero; segment++) {
      const uint8_t *line = step + (size_t)(segment * channels + c) * rows;
      for (int row = 0; row < rows && zero; row++)
        zero = !line[row];
    }
    word[c >> 3] |= (uint8_t)(zero << (c & 7));
  }
}

/* Skipping mask of a streaming convolution from the bitmap words of its live kernel columns */
static void bitmap_dead(const tvm_eng_stream *stream, const tvm_eng_layer *layer, int l,
                        const tvm_eng_ring *ring, uint64_t *dead)
{
  int depth = layer->ring_depth, newest = (ring->write + depth - 1) % depth;
  int columns = layer->kw < ring->steps ? layer->kw : ring->steps;
  uint8_t bits[TVM_ENG_MAX_CH / 8];
  memset(bits, 0xFF, sizeof bits);
  for (int back = 0; back < columns; back++) {
    const uint8_t *slot = stream->slots[l] + (size_t)((newest - back + depth) % depth) * slot_size(layer);
    for (int b = 0; b < TVM_ENG_MAX_CH / 8; b++)
      bits[b] &= slot[(size_t)layer->in_step_words * TVM_ENG_WORD_BYTES + b];
  }
  for (int c = 0; c < layer->in_ch; c++)
    if ((bits[c >> 3] >> (c & 7)) & 1)
      dead[c >> 6] |= 1ull << (c & 63);
}

/* Inputs of a streaming convolution that the live-term figure counts dead: channel c
   (depthwise: filter c) when every segment line of it is zero in each step that a kernel
   column reads. Columns whose step lies before the stream start read nothing. */
static void ring_dead(const tvm_eng_model *model, const tvm_eng_stream *stream, int l,
                      const tvm_eng_ring *ring, uint64_t *dead)
{
  const tvm_eng_layer *layer = &model->layer[l];
  int rows = model->sub_rows, segments = 1 << layer->in_ly, depth = layer->ring_depth;
  int newest = (ring->write + depth - 1) % depth;
  int columns = layer->kw < ring->steps ? layer->kw : ring->steps;

  for (int c = 0; c < layer->in_ch; c++) {
    int zero = 1;
    for (int back = 0; back < columns && zero; back++) {
      int index = (newest - back + depth) % depth;
      const uint8_t *slot = stream->slots[l] + (size_t)index * slot_size(layer);
      for (int segment = 0; segment < segments && zero; segment++) {
        const uint8_t *line = slot + (size_t)(segment * layer->in_ch + c) * rows;
        for (int row = 0; row < rows && zero; row++)
          zero = !line[row];
      }
    }
    if (zero)
      dead[c >> 6] |= 1ull << (c & 63);
  }
}

/* Term passes and counts of one run of a streaming layer. When skipping, a convolution whose
   ring carries bitmaps masks from them and an FC masks the zero bytes of its newest input
   step. A plan has no ring contents, so it counts every input live. */
static void stream_terms(const tvm_eng_model *model, const tvm_eng_stream *stream, int l,
                         const tvm_eng_ring *rings, int commit, int zero_skip,
                         tvm_eng_layer_out *out)
{
  const tvm_eng_layer *layer = &model->layer[l];
  const tvm_eng_ring *ring = &rings[l];
  int taps = layer->kh * layer->kw;
  switch (layer->kind) {
  case TVM_ENG_KIND_AVGPOOL:
    out->terms = (uint64_t)taps * layer->out_ch * layer->passes;
    break;
  case TVM_ENG_KIND_GAPOOL:
    out->terms = (uint64_t)layer->in_ch << layer->in_ly;
    break;
  case TVM_ENG_KIND_TPOOL:
    out->terms = (uint64_t)layer->tpool_n * ((layer->in_ch + 63) >> 6);
    break;
  case TVM_ENG_KIND_FC:
    start_passes(layer, out, 1);
    if (commit) {
      int newest = (ring->write + layer->ring_depth - 1) % layer->ring_depth;
      const uint8_t *input = stream->slots[l] + (size_t)newest * slot_size(layer);
      for (int i = 0; i < layer->in_ch; i++)
        if (!input[i])
          out->figure_dead[0][i >> 6] |= 1ull << (i & 63);
    }
    apply_skip(out, zero_skip);
    count_passes(layer, out);
    return;
  case TVM_ENG_KIND_GRU:
    /* x_i and h_u are dead in every gate pass when their byte is 0, and every h_u before the
       start. A plan leaves h live too, because it does not know the ring. */
    start_passes(layer, out, layer->passes);
    if (commit) {
      int newest = (ring->write + layer->ring_depth - 1) % layer->ring_depth;
      const uint8_t *input = stream->slots[l] + (size_t)newest * slot_size(layer);
      const uint8_t *state = gru_state(model, stream, l, rings);
      int before_start = rings[l + 1].steps == 0;
      for (int i = 0; i < layer->in_ch; i++)
        if (!input[i])
          out->figure_dead[0][i >> 6] |= 1ull << (i & 63);
      for (int u = 0; u < layer->out_ch; u++) {
        int bit = layer->in_ch + u;
        if (before_start || !state[u])
          out->figure_dead[0][bit >> 6] |= 1ull << (bit & 63);
      }
      for (int pass = 1; pass < out->passes; pass++)
        memcpy(out->figure_dead[pass], out->figure_dead[0], sizeof *out->figure_dead);
    }
    apply_skip(out, zero_skip);
    count_passes(layer, out);
    if (commit) {
      int h_dead = 1;
      for (int u = 0; u < layer->out_ch; u++)
        h_dead &= is_dead(out->dead[0], layer->in_ch + u);
      out->gru.h_all_dead += (uint64_t)h_dead;
    }
    return;
  default:
    start_passes(layer, out, layer->passes);
    if (commit) {
      ring_dead(model, stream, l, ring, out->figure_dead[0]);
      if (zero_skip && layer->ring_bitmap)
        bitmap_dead(stream, layer, l, ring, out->dead[0]);
      for (int pass = 1; pass < out->passes; pass++) {
        memcpy(out->figure_dead[pass], out->figure_dead[0], sizeof *out->figure_dead);
        memcpy(out->dead[pass], out->dead[0], sizeof *out->dead);
      }
    }
    count_passes(layer, out);
    return;
  }
  out->all_terms = out->live_terms = out->terms;
}

static void clear_result(tvm_eng_result *result)
{
  for (int l = 0; l < TVM_ENG_MAX_LAYERS; l++)
    release_layer(&result->layer[l]);
  result->stream = 0;
  result->stream_layer = -1;
  result->terms = result->live_terms = result->all_terms = result->dropped = result->decoded = 0;
  result->decode_cycles = 0;
  result->has_logits = 0;
  result->decide = 0;
  memset(result->logits, 0, sizeof result->logits);
}

/* One hop of a streaming model. Without a frame the hop is only planned: the layers that
   run, their passes, terms and write addresses, with the stream left as it was and every
   input live. */
int tvm_eng_stream_hop(const tvm_eng_model *model, tvm_eng_stream *stream,
                       const int8_t frame[TVM_ENG_BANDS], const int base[2], tvm_eng_result *result)
{
  tvm_eng_ring ring[TVM_ENG_MAX_LAYERS];
  static uint8_t step[256 * TVM_ENG_WORD_BYTES];
  int commit = frame != NULL;
  memcpy(ring, stream->ring, sizeof ring);
  clear_result(result);
  result->stream = 1;
  result->stream_hop = stream->hops;
  result->n_layers = model->n_layers;
  result->n_classes = model->n_classes;

  /* copy of the newest frame, one word */
  const tvm_eng_layer *first = &model->layer[0];
  int rows = model->sub_rows, mask = (1 << model->ly0) - 1;
  result->copy_buf = first->ring_buf;
  result->copy_word = base[first->ring_buf] + first->ring_base + ring[0].write * first->ring_words;
  result->copy_words = 1 + first->ring_bitmap;
  memset(result->copy_data, 0, sizeof result->copy_data);
  memset(result->copy_bitmap, 0, sizeof result->copy_bitmap);
  if (commit) {
    uint8_t *slot = stream->slots[0] + (size_t)ring[0].write * slot_size(first);
    for (int y = 0; y < TVM_ENG_BANDS; y++)
      result->copy_data[(y & mask) * rows + (y >> model->ly0)] = (uint8_t)frame[y];
    tvm_eng_step_bitmap(result->copy_data, TVM_ENG_BANDS, 0, 1, result->copy_bitmap);
    memcpy(slot, result->copy_data, TVM_ENG_WORD_BYTES);
    if (first->ring_bitmap)
      memcpy(slot + TVM_ENG_WORD_BYTES, result->copy_bitmap, TVM_ENG_WORD_BYTES);
  }

  int received = 1;
  for (int l = 0; l < model->n_layers; l++) {
    const tvm_eng_layer *layer = &model->layer[l];
    tvm_eng_layer_out *out = &result->layer[l];
    tvm_eng_ring *state = &ring[l];
    int run = 0;
    if (received) {
      state->write = (state->write + 1) % layer->ring_depth;
      if (state->steps < layer->ring_depth)
        state->steps++;
      run = !(layer->sx2 && state->phase);
      state->phase ^= layer->sx2;
    } else if (layer->kind == TVM_ENG_KIND_FC && layer->last && state->steps > 0) {
      run = 1;
    }
    received = run;
    if (!run)
      continue;

    out->ran = 1;
    size_t bytes = out_step_size(layer);
    if (commit)
      stream_layer(model, stream, l, ring, step, &out->gru);
    else
      memset(step, 0, bytes);
    stream_terms(model, stream, l, ring, commit, result->zero_skip, out);
    add_counts(result, out);

    int buf, word;
    if (layer->last) {
      buf = layer->out_buf;
      word = base[buf] + layer->out_base;
    } else {
      const tvm_eng_layer *next = &model->layer[l + 1];
      buf = next->ring_buf;
      word = base[buf] + next->ring_base + ring[l + 1].write * next->ring_words;
      if (commit)
        memcpy(stream->slots[l + 1] + (size_t)ring[l + 1].write * slot_size(next), step, bytes);
    }
    out->buf = buf;
    for (int k = 0; k < layer->out_step_words; k++)
      add_write(out, word + k, step + (size_t)k * TVM_ENG_WORD_BYTES);
    if (!layer->last && model->layer[l + 1].ring_bitmap) {
      const tvm_eng_layer *next = &model->layer[l + 1];
      uint8_t bitmap[TVM_ENG_WORD_BYTES];
      tvm_eng_step_bitmap(step, model->sub_rows, layer->out_ly, layer->out_ch, bitmap);
      add_write(out, word + layer->out_step_words, bitmap);
      if (commit)
        memcpy(stream->slots[l + 1] + (size_t)ring[l + 1].write * slot_size(next) + bytes, bitmap,
               TVM_ENG_WORD_BYTES);
    }
    if (commit && stream->record_max && stream->frames < stream->record_max)
      record_step(stream, l, step, bytes);

    if (layer->last) {
      memcpy(result->logits, step, (size_t)model->n_classes);
      result->has_logits = 1;
    }
    if (layer->stream_error) {
      result->stream_layer = l;
      result->n_layers = l + 1;
      result->has_logits = 0;
      break;
    }
  }
  result->decide = result->has_logits && result->stream_hop >= (uint32_t)model->warmup;

  if (commit) {
    memcpy(stream->ring, ring, sizeof ring);
    if (stream->record_max && stream->frames < stream->record_max) {
      int n = stream->frames++;
      memcpy(stream->frame + (size_t)n * TVM_ENG_BANDS, frame, TVM_ENG_BANDS);
      memcpy(stream->logits + (size_t)n * TVM_ENG_MAX_CLASSES, result->logits, TVM_ENG_MAX_CLASSES);
      stream->has_logits[n] = (uint8_t)result->has_logits;
    } else {
      stream->overflow = 1;
    }
    if (stream->hops < TVM_ENG_HOPS_MAX)
      stream->hops++;
  }
  return result->stream_layer < 0 ? TVM_ENG_OK : TVM_ENG_ERR_STREAM_BAD;
}

/* Full-mode computation of the causal network over every recorded frame: planes as wide as
   the stream, left padding KW - 1, GAPOOL, TPOOL and an FC that is not the last per step, a
   GRU as a sequential scan over its input steps from h = 0, and a last FC on the newest step
   of its input at every hop. Returns the number of mismatches with the streamed results. */
int tvm_eng_stream_check(const tvm_eng_model *model, const tvm_eng_stream *stream, char *message,
                         size_t size)
{
  int frames = stream->frames, mismatches = 0;
  if (message && size)
    message[0] = 0;
  if (stream->overflow || frames == 0 || model->stream_layer >= 0)
    return 0;

  /* steps of a layer's input after each hop */
  int *count_in = (int *)malloc(sizeof(int) * (size_t)frames);
  int *count_out = (int *)malloc(sizeof(int) * (size_t)frames);
  for (int n = 0; n < frames; n++)
    count_in[n] = n + 1;

  int channels = 1, height = TVM_ENG_BANDS, width = frames;
  int8_t *input = (int8_t *)malloc((size_t)height * width);
  for (int y = 0; y < height; y++)
    for (int x = 0; x < width; x++)
      input[(size_t)y * width + x] = stream->frame[(size_t)x * TVM_ENG_BANDS + y];

  for (int l = 0; l < model->n_layers; l++) {
    const tvm_eng_layer *layer = &model->layer[l];
    int kind = layer->kind, out_height = 1, out_width = width;
    int sx = layer->sx2 ? 2 : 1, sy = layer->sy2 ? 2 : 1;
    int every_hop = kind == TVM_ENG_KIND_FC && layer->last;
    if (every_hop)
      out_width = frames;
    else if (!layer->out_vector)
      out_height = height / sy;
    if (!every_hop)
      out_width = (width + sx - 1) / sx;
    for (int n = 0; n < frames; n++)
      count_out[n] = every_hop ? (count_in[n] > 0 ? n + 1 : 0) : (count_in[n] + sx - 1) / sx;
    int8_t *output = (int8_t *)calloc((size_t)layer->out_ch * out_height * out_width, 1);
    int taps = layer->kh * layer->kw;
    int dense = kind == TVM_ENG_KIND_CONV || kind == TVM_ENG_KIND_PWCONV;

    if (kind == TVM_ENG_KIND_GRU) {
      int8_t x_step[TVM_ENG_MAX_CH], h[TVM_ENG_GRU_UNITS_MAX] = {0}, h_next[TVM_ENG_GRU_UNITS_MAX];
      for (int x = 0; x < out_width; x++) {
        for (int i = 0; i < layer->in_ch; i++)
          x_step[i] = input[(size_t)i * width + x];
        gru_step(layer->in_ch, layer->out_ch, x_step, h, layer->weights, layer->bias, layer->mult,
                 layer->shift, h_next, NULL, NULL);
        for (int u = 0; u < layer->out_ch; u++)
          output[(size_t)u * out_width + x] = h[u] = h_next[u];
      }
    }

    for (int c = 0; c < layer->out_ch && kind != TVM_ENG_KIND_GRU; c++)
      for (int y = 0; y < out_height; y++)
        for (int x = 0; x < out_width; x++) {
          int64_t acc = 0;
          if (kind == TVM_ENG_KIND_GAPOOL) {
            for (int yy = 0; yy < height; yy++)
              acc += input[((size_t)c * height + yy) * width + x];
          } else if (kind == TVM_ENG_KIND_TPOOL) {
            for (int back = 0; back < layer->tpool_n && back <= x; back++)
              acc += input[(size_t)c * width + x - back];
          } else if (kind == TVM_ENG_KIND_FC) {
            int source = every_hop ? count_in[x] - 1 : x;
            if (source < 0)
              continue;
            for (int i = 0; i < layer->in_ch; i++)
              acc += layer->weights[c * layer->in_ch + i] * input[(size_t)i * width + source];
          } else {
            for (int ic = dense ? 0 : c; ic <= (dense ? layer->in_ch - 1 : c); ic++)
              for (int tap = 0; tap < taps; tap++) {
                int ky = tap / layer->kw, kx = tap % layer->kw;
                int yy = sy * y + ky - layer->pad_y, xx = sx * x + kx - (layer->kw - 1);
                if (yy < 0 || yy >= height || xx < 0 || xx >= width)
                  continue;
                int weight = kind == TVM_ENG_KIND_AVGPOOL
                                 ? 1
                                 : layer->weights[(size_t)c * layer->filter_size +
                                                  (dense ? ic * taps + tap : tap)];
                acc += weight * input[((size_t)ic * height + yy) * width + xx];
              }
          }
          output[((size_t)c * out_height + y) * out_width + x] = (int8_t)tvm_eng_requant(
              acc, layer->bias[c], layer->mult[c], layer->shift[c], layer->clamp, layer->relu6_max);
        }

    /* every step the stream produced, in slot layout */
    int produced = count_out[frames - 1];
    if (stream->produced[l] != produced) {
      mismatches++;
      if (message && !message[0])
        snprintf(message, size, "layer %d: %d steps streamed, full mode has %d", l,
                 stream->produced[l], produced);
    }
    size_t bytes = out_step_size(layer);
    uint8_t *expected = (uint8_t *)malloc(bytes);
    for (int j = 0; j < produced && j < stream->produced[l]; j++) {
      memset(expected, 0, bytes);
      for (int c = 0; c < layer->out_ch; c++)
        for (int y = 0; y < out_height; y++) {
          int value = output[((size_t)c * out_height + y) * out_width + j];
          if (layer->out_vector)
            expected[c] = (uint8_t)value;
          else
            put_step_pixel(expected, model->sub_rows, layer->out_ly, layer->out_ch, c, y, value);
        }
      const uint8_t *got = stream->history[l] + (size_t)j * bytes;
      if (memcmp(got, expected, bytes)) {
        mismatches++;
        size_t k = 0;
        while (got[k] == expected[k])
          k++;
        if (message && !message[0])
          snprintf(message, size, "layer %d step %d: byte %zu is %d, full mode has %d", l, j, k,
                   (int8_t)got[k], (int8_t)expected[k]);
      }
    }
    free(expected);

    /* logits of every hop in which the last layer ran */
    if (layer->last)
      for (int n = 0; n < frames; n++) {
        int ran = kind == TVM_ENG_KIND_FC ? count_out[n] > 0
                                          : count_out[n] > (n ? count_out[n - 1] : 0);
        const int8_t *got = stream->logits + (size_t)n * TVM_ENG_MAX_CLASSES;
        int differ = ran != stream->has_logits[n];
        for (int c = 0; ran && c < model->n_classes; c++)
          differ |= got[c] != output[(size_t)c * out_width + count_out[n] - 1];
        if (differ) {
          mismatches++;
          if (message && !message[0])
            snprintf(message, size, "hop %d of the stream: logits differ from full mode", n);
        }
      }

    free(input);
    input = output;
    channels = layer->out_ch;
    height = out_height;
    width = out_width;
    int *swap = count_in;
    count_in = count_out;
    count_out = swap;
  }
  (void)channels;
  free(input);
  free(count_in);
  free(count_out);
  return mismatches;
}

/* Bind footprint check: a pair fits unless one of them streams and a buffer overflows */
int tvm_eng_fits(const tvm_eng_model *first, const tvm_eng_model *second)
{
  if (!first || !second || (!first->stream && !second->stream))
    return 1;
  return first->foot[0] + second->foot[0] <= TVM_ENG_WORDS &&
         first->foot[1] + second->foot[1] <= TVM_ENG_WORDS;
}

/* Detection */

uint32_t tvm_eng_exp(int d)
{
  static uint32_t table[256];
  static int ready;
  if (!ready) {
    for (int k = 0; k < 256; k++)
      table[k] = (uint32_t)floor(32768.0 * exp(-k / 8.0) + 0.5);
    ready = 1;
  }
  return table[d & 255];
}

static uint32_t recip_seed(int index) { return (uint32_t)floor(8388608.0 / (129 + 2 * index) + 0.5); }

/* Reciprocal by seed table and one Newton step, no divider */
void tvm_eng_softmax(const int8_t *logits, int n_classes, uint8_t *posterior)
{
  int maximum = -128;
  for (int c = 0; c < n_classes; c++)
    if (logits[c] > maximum)
      maximum = logits[c];
  uint32_t e[TVM_ENG_MAX_CLASSES], sum = 0;
  for (int c = 0; c < n_classes; c++) {
    e[c] = tvm_eng_exp(maximum - logits[c]);
    sum += e[c];
  }

  int lead = 19;
  while (!((sum >> lead) & 1))
    lead--;
  uint32_t mantissa = sum << (19 - lead);
  uint32_t y0 = recip_seed((int)((mantissa >> 13) & 63));
  uint32_t t = (uint32_t)(((uint64_t)mantissa * y0) >> 19);
  uint32_t error_term = (1u << 17) - t;
  uint32_t y1 = (uint32_t)(((uint64_t)y0 * error_term) >> 16);

  for (int c = 0; c < n_classes; c++) {
    uint64_t q = ((uint64_t)e[c] * y1 + (1ull << (lead + 7))) >> (lead + 8);
    posterior[c] = (uint8_t)(q > 255 ? 255 : q);
  }
}

void tvm_eng_det_reset(tvm_eng_det *det)
{
  memset(det, 0, sizeof *det);
  for (int m = 0; m < TVM_ENG_MODELS; m++)
    for (int c = 0; c < TVM_ENG_MAX_CLASSES; c++)
      det->model[m].on_thr[c] = 255;
}

void tvm_eng_det_clear(tvm_eng_det *det, int model)
{
  tvm_eng_det_model *state = &det->model[model];
  memset(state->on, 0, sizeof state->on);
  memset(state->refr, 0, sizeof state->refr);
  memset(state->history, 0, sizeof state->history);
  state->count = 0;
  state->head = 0;
}

void tvm_eng_det_thresh(tvm_eng_det *det, int model, int cls, int on, int off, int refractory)
{
  det->model[model].on_thr[cls] = (uint8_t)on;
  det->model[model].off_thr[cls] = (uint8_t)off;
  det->model[model].refr_len[cls] = (uint8_t)refractory;
}

int tvm_eng_det_smooth(tvm_eng_det *det, int model, int n_classes, const uint8_t *posterior,
                       uint8_t *smoothed)
{
  tvm_eng_det_model *state = &det->model[model];
  int length = (int)((det->det_cfg >> (4 * model)) & 15) + 1;
  memcpy(state->history[state->head], posterior, (size_t)n_classes);
  state->head = (state->head + 1) & 15;
  if (state->count < 16)
    state->count++;
  int n = state->count < length ? state->count : length;
  for (int c = 0; c < n_classes; c++) {
    unsigned sum = 0;
    for (int k = 1; k <= n; k++)
      sum += state->history[(state->head - k) & 15][c];
    uint32_t average = (65536u + (uint32_t)n - 1) / (uint32_t)n;
    smoothed[c] = (uint8_t)((sum * average) >> 16);
  }
  return n;
}

static void push_event(tvm_eng_det *det, uint32_t hop, int model, int cls, int score)
{
  if (det->fifo_count == TVM_ENG_EVENT_DEPTH) {
    det->overflows++;
    return;
  }
  tvm_eng_event *event = &det->fifo[(det->fifo_head + det->fifo_count) % TVM_ENG_EVENT_DEPTH];
  event->hop = hop;
  event->model = model;
  event->cls = cls;
  event->score = score;
  det->fifo_count++;
}

int tvm_eng_det_hysteresis(tvm_eng_det *det, int model, int n_classes, uint32_t hop,
                           const uint8_t *smoothed)
{
  tvm_eng_det_model *state = &det->model[model];
  int events = 0;
  for (int c = 0; c < n_classes; c++) {
    int s = smoothed[c];
    if (state->refr[c] > 0) {
      state->refr[c]--;
      if (s < state->off_thr[c])
        state->on[c] = 0;
    } else if (!state->on[c] && s >= state->on_thr[c]) {
      state->on[c] = 1;
      push_event(det, hop, model, c, s);
      state->refr[c] = state->refr_len[c];
      events++;
    } else if (state->on[c] && s < state->off_thr[c]) {
      state->on[c] = 0;
    }
  }
  return events;
}

int tvm_eng_det_decide(tvm_eng_det *det, int model, int n_classes, uint32_t hop,
                       const int8_t *logits)
{
  uint8_t posterior[TVM_ENG_MAX_CLASSES], smoothed[TVM_ENG_MAX_CLASSES];
  tvm_eng_softmax(logits, n_classes, posterior);
  tvm_eng_det_smooth(det, model, n_classes, posterior, smoothed);
  return tvm_eng_det_hysteresis(det, model, n_classes, hop, smoothed);
}

int tvm_eng_det_pop(tvm_eng_det *det, tvm_eng_event *event)
{
  if (det->fifo_count == 0)
    return 0;
  *event = det->fifo[det->fifo_head];
  det->fifo_head = (det->fifo_head + 1) % TVM_ENG_EVENT_DEPTH;
  det->fifo_count--;
  return 1;
}
