// tv_loop unit testbench: random layer geometries against full-plane and ring slot references
#include <algorithm>
#include <bitset>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <deque>
#include <random>
#include <string>
#include <vector>

#include "Vtv_loop.h"
#include "verilated.h"

namespace {

enum Kind { CONV = 0, DWCONV = 1, PWCONV = 2, AVGPOOL = 3, GAPOOL = 4, FC = 5, TPOOL = 6, GRU = 7 };
const int KINDS = 8;
const char* kind_name[] = {"conv", "dw", "pw", "avgpool", "gapool", "fc", "tpool", "gru"};

// GRU passes as the tag's tile field numbers them
enum GruPass { STATE = 0, PASS_R = 1, PASS_Z = 2, PASS_NH = 3, PASS_NX = 4 };

std::mt19937_64 rng(2026);
int rnd(int lo, int hi) { return std::uniform_int_distribution<int>(lo, hi)(rng); }
bool chance(double p) { return std::uniform_real_distribution<double>(0, 1)(rng) < p; }

// Stream sizes and error flags draw from their own generator, so the layer
// sequence of the main generator stays as it was
std::mt19937_64 stream_rng(77);
bool stream_chance() { return stream_rng() & 1; }

// Plane bases and streaming layers draw from a third generator for the same reason
std::mt19937_64 ring_rng(4242);
int ring_rnd(int lo, int hi) { return std::uniform_int_distribution<int>(lo, hi)(ring_rng); }
bool ring_chance(double p) { return std::uniform_real_distribution<double>(0, 1)(ring_rng) < p; }

// Ring bitmaps of streaming convolutions draw from a fourth one
std::mt19937_64 bitmap_rng(8086);
int bitmap_rnd(int lo, int hi) { return std::uniform_int_distribution<int>(lo, hi)(bitmap_rng); }
bool bitmap_chance(double p) { return std::uniform_real_distribution<double>(0, 1)(bitmap_rng) < p; }

// GRU and INT8 dense layers, and the noise on their config and term fields
// in every other layer, draw from a fifth one
std::mt19937_64 gru_rng(1999);
int gru_rnd(int lo, int hi) { return std::uniform_int_distribution<int>(lo, hi)(gru_rng); }
bool gru_chance(double p) { return std::uniform_real_distribution<double>(0, 1)(gru_rng) < p; }

struct Layer {
  Kind kind;
  int ly0, lx0;            // model input level, sets the sub-plane geometry
  int in_ly, in_lx, out_ly, out_lx;
  int kh, kw, sy2, sx2, pad_y, pad_x;
  int in_ch, out_ch, w_offset, w_bytes, in_buf;
  int rows, pitch, pitch_log2, sub_bytes, sub_words, in_pw, out_pw;
  bool in_vector;
  // Streaming fields, and the plane base of a full-mode layer
  bool stream = false;
  int in_base = 0;
  int tap_base[5] = {0, 0, 0, 0, 0};
  int tap_live = 0;
  int ring_base = 0, ring_slot = 0, ring_depth = 0, ring_words = 0, ring_steps = 0, ring_top = 0, tpool_n = 0;
  // Ring bitmap words: the slot word W_step, whether this is layer 0, the
  // bitmap of each kernel column's step with junk from IN_CH up, and the
  // copy's bit for layer 0
  bool in_bitmap = false, first = false, copy_zero = false;
  int step_words = 0;
  std::bitset<256> bitmap[5];
  int taps() const { return kh * kw; }
  bool conv() const { return kind == CONV || kind == DWCONV || kind == PWCONV; }
  bool stream_err = false;  // flag of the check pulse of a convolution
  // Input of a skipping test: a zero flag per channel word of a plane, or a
  // zero byte per element of a vector, and how it was drawn
  int zero_mode = 0;
  std::vector<uint8_t> zero;
  // INT8 dense weights, and a GRU's state word with its zero bytes
  bool w8 = false, h_live = false;
  int h_base = 0;
  std::vector<uint8_t> h_zero;
  int passes() const { return conv() ? out_pw : kind == FC ? 1 : kind == GRU ? 4 : 0; }
};

struct Item {
  // What the reference expects for one read, and the noise that the model
  // of tv_wdec puts on the check flag while the item is on offer
  int layer;
  bool eop = false, err = false, neg = false, first = false, last = false, dense = false;
  bool state = false, h = false;  // GRU state term, and an h element
  int shift = 0, oc = 0, ic = 0, tap = 0, empty = 0, tile = 0, word = 0;
  uint64_t lane_nz = 0, lane_neg = 0, lane_shift[3] = {0, 0, 0};
};

// Random 3-bit lane shifts from two random words: the low two bits of lane l
// are bits 2l+1:2l of the pair, the top bit is bit l of their XOR
void set_lane_shifts(Item& it, uint64_t low, uint64_t high) {
  for (int k = 0; k < 3; k++) it.lane_shift[k] = 0;
  for (int l = 0; l < 64; l++) {
    uint64_t pair = l < 32 ? low >> (2 * l) : high >> (2 * (l - 32));
    uint64_t value = (pair & 3) | (((low ^ high) >> l) & 1) << 2;
    int bit = 3 * l;
    it.lane_shift[bit / 64] |= value << (bit % 64);
    if (bit % 64 > 61) it.lane_shift[bit / 64 + 1] |= value >> (64 - bit % 64);
  }
}

Layer random_layer() {
  Layer L{};
  for (;;) {
    L.kind = (Kind)rnd(0, 5);
    L.ly0 = rnd(0, 3);
    L.lx0 = rnd(0, 3);
    if (L.ly0 + L.lx0 > 3 && chance(0.7)) continue;
    L.rows = 40 >> L.ly0;
    L.pitch_log2 = 6 - L.lx0;
    L.pitch = 1 << L.pitch_log2;
    L.sub_bytes = L.rows * L.pitch;
    L.sub_words = (L.sub_bytes + 63) / 64;
    L.in_ly = rnd(0, L.ly0);
    L.in_lx = rnd(0, L.lx0);
    L.kh = rnd(1, 5);
    L.kw = rnd(1, 5);
    L.pad_y = rnd(0, 4);
    L.pad_x = rnd(0, 4);
    L.sy2 = L.in_ly > 0 && chance(0.4);
    L.sx2 = L.in_lx > 0 && chance(0.4);
    if (L.kind == PWCONV) L.kh = L.kw = 1, L.pad_y = L.pad_x = 0;
    if (L.kind == GAPOOL || L.kind == FC) L.kh = L.kw = 1, L.pad_y = L.pad_x = 0, L.sy2 = L.sx2 = 0;
    L.out_ly = L.in_ly - L.sy2;
    L.out_lx = L.in_lx - L.sx2;
    L.in_pw = (1 << (L.in_ly + L.in_lx)) * L.sub_words;
    L.out_pw = (1 << (L.out_ly + L.out_lx)) * L.sub_words;
    L.in_vector = L.kind == FC;
    int max_in = 768 / L.in_pw, max_out = 768 / L.out_pw;
    if (L.kind == FC) {
      L.in_ch = rnd(1, 256);
      L.out_ch = rnd(1, 256);
      L.in_pw = (L.in_ch + 63) / 64;
      L.out_pw = (L.out_ch + 63) / 64;
    } else if (L.kind == GAPOOL) {
      if (max_in < 1) continue;
      L.in_ch = L.out_ch = rnd(1, std::min(max_in, 256));
      L.out_pw = (L.out_ch + 63) / 64;
    } else {
      if (max_in < 1 || max_out < 1) continue;
      L.in_ch = rnd(1, std::min(max_in, 256));
      L.out_ch = rnd(1, std::min(max_out, 256));
      if (L.kind == DWCONV || L.kind == AVGPOOL) L.in_ch = L.out_ch = std::min(L.in_ch, L.out_ch);
    }
    L.w_offset = rnd(32, 30000);
    L.w_bytes = (int)(stream_rng() % 65536);
    L.in_buf = rnd(0, 1);
    L.in_base = ring_chance(0.3) ? 0 : ring_rnd(0, 767);
    return L;
  }
}

// Bitmaps of a streaming convolution. A channel is zero in a step with a
// probability drawn per layer, so some layers have no dead channel and some
// have every channel dead.
void draw_bitmaps(Layer& L) {
  static const double zero_p[] = {0.0, 0.5, 0.9, 1.0};
  L.in_bitmap = L.conv() && bitmap_chance(0.6);
  L.first = bitmap_chance(0.2);
  L.copy_zero = bitmap_chance(0.5);
  L.step_words = bitmap_rnd(0, 255);
  double p = zero_p[bitmap_rnd(0, 3)];
  for (int k = 0; k < 5; k++)
    for (int c = 0; c < 256; c++) L.bitmap[k][c] = c >= L.in_ch ? bitmap_chance(0.5) : bitmap_chance(p);
}

// A layer of a streaming model. The x axis is time, so the x level is 0 and
// PAD_X is KW - 1. A plane step at level ly holds 2^ly segment lines of R0
// bytes per channel, and every kernel column reads its own ring slot.
Layer random_stream_layer() {
  Layer L{};
  static const Kind kinds[] = {CONV, DWCONV, PWCONV, AVGPOOL, GAPOOL, TPOOL, FC};
  L.stream = true;
  L.kind = kinds[ring_rnd(0, 6)];
  L.ly0 = ring_rnd(0, 3);
  L.lx0 = 0;
  L.rows = 40 >> L.ly0;
  L.pitch_log2 = 6;
  L.pitch = 64;
  L.sub_bytes = L.rows * 64;
  L.sub_words = L.rows;
  L.in_ly = ring_rnd(0, L.ly0);
  L.in_lx = L.out_lx = 0;
  L.kh = ring_rnd(1, 5);
  L.kw = ring_rnd(1, 5);
  L.pad_y = ring_rnd(0, 4);
  L.sy2 = L.in_ly > 0 && ring_chance(0.4);
  L.sx2 = ring_chance(0.3);
  if (L.kind == PWCONV) L.kh = L.kw = 1, L.pad_y = 0;
  if (L.kind == GAPOOL || L.kind == FC || L.kind == TPOOL) L.kh = L.kw = 1, L.pad_y = 0, L.sy2 = L.sx2 = 0;
  // GAPOOL ignores its kernel fields, so it sometimes gets odd ones
  if (L.kind == GAPOOL && ring_chance(0.3)) L.kh = ring_rnd(1, 5), L.kw = ring_rnd(1, 5), L.pad_y = ring_rnd(0, 4);
  L.pad_x = L.kw - 1;
  L.out_ly = L.in_ly - L.sy2;
  L.in_pw = 1 << L.in_ly;
  L.out_pw = 1 << L.out_ly;
  L.in_vector = L.kind == FC || L.kind == TPOOL;
  // A step must fit in a slot of at most 255 words
  int max_ch = std::min(256, 255 * 64 / (L.in_pw * L.rows));
  L.in_ch = ring_rnd(1, max_ch);
  L.out_ch = ring_rnd(1, 256);
  if (L.kind == DWCONV || L.kind == AVGPOOL || L.kind == GAPOOL || L.kind == TPOOL) L.out_ch = L.in_ch;
  if (L.kind == TPOOL || L.kind == FC) L.in_ch = ring_rnd(1, 256);
  if (L.kind == TPOOL) L.out_ch = L.in_ch;
  if (L.kind == GAPOOL || L.kind == TPOOL || L.kind == FC) L.out_pw = (L.out_ch + 63) / 64;
  if (L.kind == TPOOL || L.kind == FC) L.in_pw = (L.in_ch + 63) / 64;
  L.w_offset = ring_rnd(32, 30000);
  L.w_bytes = (int)(stream_rng() % 65536);
  L.in_buf = ring_rnd(0, 1);
  for (int k = 0; k < 5; k++) L.tap_base[k] = ring_rnd(0, 767);
  L.tap_live = ring_rnd(0, 31);
  // The tap reading the newest step is live whenever the layer runs
  if (ring_chance(0.7)) L.tap_live |= 1 << (L.kw - 1);
  // Input ring: R slots of Ws words from ring_base, newest step in ring_slot
  L.ring_depth = ring_rnd(1, 64);
  L.ring_words = ring_rnd(L.kind == TPOOL ? L.in_pw : 1, 255);
  L.ring_base = ring_rnd(0, 767);
  L.ring_slot = ring_rnd(0, L.ring_depth - 1);
  L.ring_steps = ring_chance(0.5) ? L.ring_depth : ring_rnd(0, L.ring_depth);
  L.ring_top = (L.ring_base + (L.ring_depth - 1) * L.ring_words) % 1024;
  L.in_base = (L.ring_base + L.ring_slot * L.ring_words) % 1024;
  if (L.kind == TPOOL) L.tpool_n = ring_rnd(1, L.ring_depth);
  draw_bitmaps(L);
  return L;
}

// A GRU layer of a streaming model: I inputs from the newest vector step, H
// units, and its state in word h_base, which holds a step of the current
// stream when h_live is set. Its ring and kernel fields carry noise, which
// tv_loop must ignore.
Layer random_gru_layer() {
  Layer L{};
  L.stream = true;
  L.kind = GRU;
  L.ly0 = gru_rnd(0, 3);
  L.rows = 40 >> L.ly0;
  L.pitch_log2 = 6;
  L.pitch = 64;
  L.sub_bytes = L.rows * 64;
  L.sub_words = L.rows;
  L.kh = L.kw = 1;
  L.in_vector = true;
  L.in_ch = gru_chance(0.2) ? (gru_chance(0.5) ? 1 : 256) : gru_rnd(1, 256);
  L.out_ch = gru_chance(0.3) ? (gru_chance(0.5) ? 32 : 64) : gru_rnd(1, 64);
  if (gru_chance(0.1)) L.out_ch = gru_chance(0.5) ? 1 : 33;
  L.in_pw = (L.in_ch + 63) / 64;
  L.out_pw = 1;
  L.w_offset = 32 * gru_rnd(1, 1000);
  L.w_bytes = gru_rnd(0, 65535);
  L.in_buf = gru_rnd(0, 1);
  L.in_base = gru_rnd(0, 767);
  L.h_base = gru_rnd(0, 767);
  L.h_live = gru_chance(0.6);
  L.w8 = true;
  for (int k = 0; k < 5; k++) L.tap_base[k] = gru_rnd(0, 767);
  L.tap_live = gru_rnd(0, 31);
  L.ring_depth = gru_rnd(2, 64);
  L.ring_words = gru_rnd(1, 255);
  L.ring_slot = gru_rnd(0, L.ring_depth - 1);
  L.ring_steps = gru_rnd(0, L.ring_depth);
  L.ring_top = gru_rnd(0, 767);
  L.tpool_n = gru_rnd(1, 64);
  L.in_bitmap = gru_chance(0.5);
  L.step_words = gru_rnd(0, 255);
  return L;
}

// A fully connected layer with INT8 dense weights, in a full-recompute or a
// streaming model
Layer random_w8_fc() {
  Layer L{};
  L.kind = FC;
  L.stream = gru_chance(0.5);
  L.ly0 = gru_rnd(0, 3);
  L.lx0 = L.stream ? 0 : gru_rnd(0, 3 - L.ly0);
  L.rows = 40 >> L.ly0;
  L.pitch_log2 = 6 - L.lx0;
  L.pitch = 1 << L.pitch_log2;
  L.sub_bytes = L.rows * L.pitch;
  L.sub_words = (L.sub_bytes + 63) / 64;
  L.kh = L.kw = 1;
  L.in_vector = true;
  L.in_ch = gru_rnd(1, 256);
  L.out_ch = gru_rnd(1, 256);
  L.in_pw = (L.in_ch + 63) / 64;
  L.out_pw = (L.out_ch + 63) / 64;
  L.w_offset = 32 * gru_rnd(1, 1000);
  L.w_bytes = gru_rnd(0, 65535);
  L.in_buf = gru_rnd(0, 1);
  L.in_base = gru_rnd(0, 767);
  L.w8 = true;
  return L;
}

int floor_div(int a, int b) { return a >= 0 ? a / b : -((-a + b - 1) / b); }
int mod_pos(int a, int b) { return ((a % b) + b) % b; }

// Streaming: byte address in the buffer of the input row a lane needs, or -1
// for zero. A tap reads row l + shift of its segment line in the slot of its
// kernel column, a TPOOL term reads channel 64 g + l of the vector step i
// slots back, and steps before the stream start read as zero.
long stream_lane(const Layer& L, const Item& it, int lane) {
  int r0 = L.rows;
  if (L.kind == TPOOL) {
    int g = it.oc, i = it.tap;
    if (i >= L.ring_steps || 64 * g + lane >= L.in_ch) return -1;
    int slot = mod_pos(L.ring_slot - i, L.ring_depth);
    return (long)((L.ring_base + slot * L.ring_words + g) % 1024) * 64 + lane;
  }
  if (lane >= r0) return -1;
  if (L.kind == GAPOOL) return (long)L.in_base * 64 + ((long)it.word * L.in_ch + it.oc) * r0 + lane;
  int ky = it.tap / L.kw, kx = it.tap % L.kw;
  if (!((L.tap_live >> kx) & 1)) return -1;
  int v = (L.sy2 ? 2 : 1) * it.tile + ky - L.pad_y;
  int seg = mod_pos(v, 1 << L.in_ly), shift = floor_div(v, 1 << L.in_ly);
  int row = lane + shift;
  if (row < 0 || row >= r0) return -1;
  int ch = (L.kind == DWCONV || L.kind == AVGPOOL) ? it.oc : it.ic;
  return (long)L.tap_base[kx] * 64 + ((long)seg * L.in_ch + ch) * r0 + row;
}

// Byte address of the input pixel a lane needs, or -1 for zero
long reference_lane(const Layer& L, const Item& it, int lane) {
  if (L.stream) return stream_lane(L, it, lane);
  if (L.kind == FC) return (long)it.ic;  // broadcast byte, checked apart
  long base = (long)L.in_base * 64;
  if (L.kind == GAPOOL) {
    int j = it.word % L.sub_words;
    if (64 * j + lane >= L.sub_bytes) return -1;
    return base + ((long)it.oc * L.in_pw + it.word) * 64 + lane;
  }
  int sp_out = it.tile / L.sub_words, j = it.tile % L.sub_words;
  int py = sp_out >> L.out_lx, px = sp_out & ((1 << L.out_lx) - 1);
  int b = 64 * j + lane;
  if (b >= L.sub_bytes) return -1;
  int row = b / L.pitch, col = b % L.pitch;
  int y = row * (1 << L.out_ly) + py, x = col * (1 << L.out_lx) + px;
  int ky = it.tap / L.kw, kx = it.tap % L.kw;
  int yi = (L.sy2 ? 2 : 1) * y + ky - L.pad_y;
  int xi = (L.sx2 ? 2 : 1) * x + kx - L.pad_x;
  if (yi < 0 || xi < 0 || yi >= (L.rows << L.in_ly) || xi >= (L.pitch << L.in_lx)) return -1;
  int pyi = yi & ((1 << L.in_ly) - 1), pxi = xi & ((1 << L.in_lx) - 1);
  int ri = yi >> L.in_ly, ci = xi >> L.in_lx;
  int sp = (pyi << L.in_lx) + pxi;
  int ch = (L.kind == DWCONV || L.kind == AVGPOOL) ? it.oc : it.ic;
  return base + ((long)ch * L.in_pw + (long)sp * L.sub_words) * 64 + (long)ri * L.pitch + ci;
}

void put_bits(uint32_t* w, const std::bitset<256>& v) {
  for (int k = 0; k < 8; k++) {
    w[k] = 0;
    for (int j = 0; j < 32; j++) w[k] |= (uint32_t)v[32 * k + j] << j;
  }
}

uint64_t bits(const uint32_t* w, int lsb, int width) {
  uint64_t v = 0;
  for (int k = 0; k < width; k++) v |= (uint64_t)((w[(lsb + k) / 32] >> ((lsb + k) % 32)) & 1) << k;
  return v;
}

// Words of a channel's input plane that a pass reads, by the word-set rule
// of the pass mask. We find the input pixel of lane 0 of every tap in
// full-plane coordinates, place it in the polyphase layout, and take the
// words of all 64 bytes of the run from there, masked lanes included. Words
// outside the plane are left out.
std::vector<uint8_t> word_set(const Layer& L, int t) {
  std::vector<uint8_t> set(L.in_pw, 0);
  int sp_out = t / L.sub_words, j = t % L.sub_words;
  int py = sp_out >> L.out_lx, px = sp_out & ((1 << L.out_lx) - 1);
  int y = (64 * j / L.pitch) * (1 << L.out_ly) + py, x = px;
  for (int tap = 0; tap < L.taps(); tap++) {
    int ky = tap / L.kw, kx = tap % L.kw;
    int yi = (L.sy2 ? 2 : 1) * y + ky - L.pad_y, xi = (L.sx2 ? 2 : 1) * x + kx - L.pad_x;
    int sp = (mod_pos(yi, 1 << L.in_ly) << L.in_lx) + mod_pos(xi, 1 << L.in_lx);
    int b = 64 * sp * L.sub_words + floor_div(yi, 1 << L.in_ly) * L.pitch + floor_div(xi, 1 << L.in_lx);
    for (int lane = 0; lane < 64; lane++) {
      int w = floor_div(b + lane, 64);
      if (w >= 0 && w < L.in_pw) set[w] = 1;
    }
  }
  return set;
}

struct Bench {
  Vtv_loop* dut;
  std::vector<Layer> layers;
  size_t next_cfg = 0;
  // Passes in the order tv_loop must request them, with their terms
  struct Pass {
    int layer, tile;
    std::vector<Item> terms;
    // Skipping: the pass's word set and its expected mask
    std::vector<uint8_t> words;
    std::bitset<256> dead;
    std::bitset<64> dead_h;
    // A late pass keeps its end-of-pass token until three cycles after its
    // final mask, the least that tv_wdec takes
    bool mask_owed = false;
    long eop_from = 0;
  };
  std::deque<Pass> pass_plan;
  std::deque<Pass> pass_open;
  size_t term_pos = 0;
  std::deque<Item> expect;
  long cycle = 0, reads = 0, errors = 0, stall_cycles = 0, wm_holds = 0;
  double stall_p = 0.1, ready_p = 0.85, term_p = 0.9;
  int wm_tiles = 0;
  bool wm_all = false;
  int producer_layer = -1;
  int pulses = 0;
  // Stream reports: layers reported so far, the cycle of the last one, and
  // for each layer its check pulse, its first end token, its first item and
  // its last token taken from the model of tv_wdec
  int stream_reports = 0;
  long last_report = -1;
  bool sched_order = false;
  std::vector<long> first_eop_cycle, check_cycle, first_take_cycle, last_take_cycle;
  std::vector<int> tokens_taken;
  long reports_ahead = 0, reports_held = 0;

  // Check pulses of the first passes of convolutions, in pass order, from a
  // generator of their own so that the other draws stay as they were
  std::mt19937_64 check_rng{6502};
  struct Check {
    int layer;
    long due;
  };
  std::deque<Check> checks;
  long check_last = -1, checks_sent = 0, checks_earliest = 0, checks_long = 0;
  bool held_valid = false;
  uint64_t held_mask = 0;
  int held_word = 0, held_offset = 0;
  bool was_stalled = false;

  // Zero-skipping. With skip set, the testbench stands in for tv_sched's
  // builder watermark and tv_act's flag window and byte-zero ports.
  bool skip = false, nothing_dead = false;
  std::mt19937_64 mask_rng{5150};
  int mb_pulses = 0, mb_taken = 0, mb_producer = -1, mb_tiles = 0, zb_group = 0;
  bool mb_all = false;
  uint64_t zf_next = 0;
  struct ZeroAnswer {
    long due;
    uint64_t zero;
    std::bitset<256> bits;
  };
  std::deque<ZeroAnswer> zb_due;
  // Streaming masks: the first cycle with the builder barrier open, the
  // last bitmap answer, and whether the layer's first request was taken
  long mb_open = -1, bitmap_last = -1;
  bool stream_first_taken = false;
  // The first request of a streaming mask goes out late, in the cycle after
  // the builder's pulse, and owes its masks on the late port. The model of
  // tv_wdec takes late masks for up to two such passes, oldest first.
  long mb_pulse_cycle = -1, late_requests = 0, late_before_barrier = 0, late_partials = 0;
  int pass_hold = 0;
  long late_after_barrier = 0;
  struct Owed {
    Pass pass;
    long take;
    bool partial_seen;
  };
  std::deque<Owed> owed;

  // Early requests. While the builder owes the final mask of a layer whose
  // requests are all taken, the next layer's first request goes out at once
  // when it is late anyway, and holds until taken. The final mask waits
  // while it is on offer. early_wait is the layer of a request on offer in
  // that way, early_taken the layer whose request went before the builder
  // began it, and early_last_on the last cycle one was on offer.
  int early_wait = -1, early_taken = -1;
  long early_rise = -1, early_last_on = -1;
  long early_requests = 0, early_held = 0, two_owed = 0;

  // Requests, configs and reports of a layer two slots behind the head
  long configs_slot2 = 0, requests_slot2 = 0, requests_behind_pool = 0, reports_slot2 = 0;

  // Pass records of the model of tv_wdec
  size_t records = 2;
  long stream_masks = 0, stream_masks_dead = 0, stream_masks_live = 0, stream_masks_all = 0, stream_first = 0,
       stream_no_live = 0, stream_newest_off = 0, bitmap_reads = 0, stream_waits = 0, stream_wait_sum = 0,
       stream_late_reads = 0, plain_stream = 0;
  long masks = 0, masks_live = 0, masks_all_dead = 0, masks_empty_set = 0, masks_top_word = 0, vector_all_dead = 0;
  long flag_reads = 0, flag_waits = 0, zb_reads = 0;
  bool zb_refused = false;
  long gru_rise_checks = 0;
  long gru_masks = 0, gru_masks_x_dead = 0, gru_masks_h_dead = 0, gru_masks_h_all = 0, gru_zb_reads = 0;
  // Builder time of the masks whose request was taken as soon as it rose
  long mask_gaps = 0, mask_gap_over = 0, rise_cycle = -1, prev_rise = -1;
  double mask_gap_sum = 0, mask_bound_sum = 0;
  bool valid_before = false, prev_prompt = false;
  // Config gaps of the full-rate batch, replayed when it runs with skipping on
  bool log_gaps = false, replay_gaps = false;
  std::vector<int> gap_log;
  size_t gap_pos = 0;

  bool mask_chance(double p) { return std::uniform_real_distribution<double>(0, 1)(mask_rng) < p; }
  bool masked(const Layer& L) const {
    return skip && ((L.conv() && (!L.stream || L.in_bitmap)) || L.kind == FC || L.kind == GRU);
  }
  bool stream_masked(const Layer& L) const { return masked(L) && L.stream && L.conv(); }

  // Older live kernel columns, in the order their bitmap words are read
  static std::vector<int> bitmap_columns(const Layer& L) {
    std::vector<int> list;
    for (int kx = 0; kx + 1 < L.kw; kx++)
      if ((L.tap_live >> kx) & 1) list.push_back(kx);
    return list;
  }

  // Newest step's bits as their writer gives them
  static std::bitset<256> newest_bits(const Layer& L) {
    std::bitset<256> v;
    if (L.first) {
      v[0] = L.copy_zero;
    } else {
      v = L.bitmap[L.kw - 1];
    }
    return v;
  }

  void start_batch() {
    mb_pulses = mb_taken = zb_group = 0;
    mb_producer = -1;
    rise_cycle = prev_rise = -1;
    valid_before = prev_prompt = false;
    zb_due.clear();
    mb_open = bitmap_last = -1;
    stream_first_taken = false;
    owed.clear();
    early_wait = early_taken = -1;
    early_rise = early_last_on = -1;
    offer_held = false;
  }

  // Zero flags of a plane input, or zero bytes of a vector with its tail
  // bytes past IN_CH at zero as tv_post writes them
  void draw_zero_map(Layer& L) {
    if (nothing_dead) L.zero_mode = 0;
    bool vector = L.kind == FC || L.kind == GRU;
    int n = vector ? (L.in_ch + 63) / 64 * 64 : L.in_ch * L.in_pw;
    L.zero.assign(n, 0);
    double word_p = L.zero_mode == 2 ? 0.5 : 0.85;
    for (int k = 0; k < n; k++) {
      bool z = L.zero_mode == 1 || (L.zero_mode >= 2 && mask_chance(word_p));
      if (vector && k >= L.in_ch) z = true;
      L.zero[k] = z;
    }
    if (L.zero_mode == 2 && !vector)
      for (int c = 0; c < L.in_ch; c++)
        if (mask_chance(0.4)) std::fill(L.zero.begin() + c * L.in_pw, L.zero.begin() + (c + 1) * L.in_pw, 1);
    // The state word holds H bytes, and tv_post zeroes the bytes past H
    L.h_zero.assign(64, 0);
    if (L.kind != GRU) return;
    for (int u = 0; u < 64; u++)
      L.h_zero[u] = u >= L.out_ch || L.zero_mode == 1 || (L.zero_mode >= 2 && mask_chance(word_p));
  }

  void plan_mask(const Layer& L, Pass& p) {
    if (L.stream && L.conv()) {
      // Dead when zero in every live column's step, so with no live column
      // every channel is dead
      for (int c = 0; c < L.in_ch; c++) {
        bool dead = true;
        for (int kx = 0; kx < L.kw; kx++) {
          if (!((L.tap_live >> kx) & 1)) continue;
          bool zero = kx == L.kw - 1 ? newest_bits(L)[c] : L.bitmap[kx][c];
          if (!zero) dead = false;
        }
        p.dead[c] = dead;
      }
      return;
    }
    if (L.kind == FC) {
      for (int i = 0; i < L.in_ch; i++) p.dead[i] = L.zero[i];
      return;
    }
    if (L.kind == GRU) {
      // x elements in R, Z and NX, h elements in R, Z and NH, and every h
      // element dead before the stream start
      if (p.tile != PASS_NH)
        for (int i = 0; i < L.in_ch; i++) p.dead[i] = L.zero[i];
      if (p.tile != PASS_NX)
        for (int u = 0; u < L.out_ch; u++) p.dead_h[u] = !L.h_live || L.h_zero[u];
      return;
    }
    p.words = word_set(L, p.tile);
    for (int c = 0; c < L.in_ch; c++) {
      bool dead = true;
      for (int w = 0; w < L.in_pw; w++)
        if (p.words[w] && !L.zero[c * L.in_pw + w]) dead = false;
      p.dead[c] = dead;
    }
  }

  // The builder watermark follows the layer of the last loop_mb_layer_next,
  // from the cycle after it, and rises slowly. Vector and streaming inputs
  // get a full barrier.
  void drive_builder() {
    dut->sched_zero_skip = 1;
    int layer = mb_pulses - 1;
    if (layer != mb_producer) {
      mb_producer = layer;
      mb_tiles = 0;
      mb_all = false;
      mb_open = bitmap_last = -1;
      stream_first_taken = false;
    }
    if (full_rate) {
      mb_all = true;
    } else if (layer >= 0 && !mb_all) {
      const Layer& L = layers[layer];
      if (L.stream || L.in_vector) {
        if (mask_chance(0.05)) mb_all = true;
      } else {
        if (mb_tiles < L.in_pw && mask_chance(0.1)) mb_tiles++;
        if (mb_tiles == L.in_pw && mask_chance(0.1)) mb_all = true;
      }
    }
    if (layer >= 0 && mb_all && mb_open < 0) mb_open = cycle;
    dut->sched_mb_wm_tiles = mb_tiles;
    dut->sched_mb_wm_all = mb_all;
    dut->act_zf_flags = zf_next;
    dut->act_zb_valid = 0;
    dut->act_zb_zero = mask_rng();
    std::bitset<256> bits;
    for (int k = 0; k < 256; k++) bits[k] = mask_rng() & 1;
    if (!zb_due.empty() && zb_due.front().due == cycle) {
      dut->act_zb_valid = 1;
      dut->act_zb_zero = zb_due.front().zero;
      bits = zb_due.front().bits;
      zb_due.pop_front();
    }
    put_bits(dut->act_zb_bits.data(), bits);
    // The newest step's bits are exact from the barrier until tv_post
    // starts the layer's own output, after its first request
    std::bitset<256> newest;
    for (int k = 0; k < 256; k++) newest[k] = mask_rng() & 1;
    bool copy_zero = mask_rng() & 1;
    if (layer >= 0 && mb_all && !stream_first_taken && stream_masked(layers[layer])) {
      newest = layers[layer].first ? std::bitset<256>(mask_rng()) : layers[layer].bitmap[layers[layer].kw - 1];
      copy_zero = layers[layer].copy_zero;
    }
    put_bits(dut->post_step_zero.data(), newest);
    dut->sched_copy_zero = copy_zero;
    dut->act_zb_ready = 1;
  }

  // Input plane of the builder's layer that holds a word, as channel and
  // word of the plane, or false
  bool plane_word(int buf, int word, int& c, int& w) const {
    int layer = mb_pulses - 1;
    if (layer < 0 || word > 767) return false;
    const Layer& L = layers[layer];
    if (!masked(L) || L.kind == FC || L.kind == GRU || stream_masked(L) || buf != L.in_buf) return false;
    int rel = (word - L.in_base + 1024) % 1024;
    if (rel >= L.in_ch * L.in_pw) return false;
    c = rel / L.in_pw;
    w = rel % L.in_pw;
    return true;
  }

  // A word of the plane holds its final flag once the watermark has passed
  // it. Before that it holds a stale one, which mostly claims zero.
  bool flag_of(int buf, int word) {
    if (word > 767 || nothing_dead) return false;
    int c, w;
    if (plane_word(buf, word, c, w)) {
      const Layer& L = layers[mb_pulses - 1];
      if (mb_all || w < mb_tiles) return L.zero[c * L.in_pw + w];
      return mask_chance(0.8);
    }
    return mask_chance(0.5);
  }

  uint64_t window_flags(int buf, int word) {
    uint64_t v = 0;
    for (int k = 0; k < 64; k++)
      if (flag_of(buf, word + k)) v |= 1ull << k;
    return v;
  }

  // Flag window reads, byte-zero reads and layer pulses of the builder
  void check_builder() {
    char msg[200];
    int layer = mb_pulses - 1;
    const Layer* L = layer >= 0 && layer < (int)layers.size() ? &layers[layer] : nullptr;
    bool conv_mask = L && masked(*L) && L->kind != FC && !stream_masked(*L);
    int word = dut->loop_zf_word;
    if (word != 1023) {
      // The pass being built follows the one on offer
      size_t pos = dut->loop_pass_valid ? 1 : 0;
      const Pass* p = pass_plan.size() > pos ? &pass_plan[pos] : nullptr;
      if (!conv_mask || !p || p->layer != layer) {
        snprintf(msg, sizeof msg, "flag window read at word %d with no mask of layer %d being built", word, layer);
        fail(msg);
      } else {
        flag_reads++;
        int high = -1;
        for (int k = 0; k < 64; k++) {
          int c, w;
          if (!plane_word(dut->loop_zf_buf, word + k, c, w) || !p->words[w]) continue;
          high = std::max(high, w);
          if (!mb_all && w >= mb_tiles) {
            snprintf(msg, sizeof msg, "layer %d tile %d: flag of word %d read with the builder watermark at %d",
                     layer, p->tile, w, mb_tiles);
            fail(msg);
          }
        }
        if (high >= 0 && !mb_all && high == mb_tiles - 1) flag_waits++;
      }
    }
    if (dut->loop_zb_valid && dut->act_zb_ready && L && stream_masked(*L)) {
      // Bitmap words of the older live columns, in rising column order, and
      // allowed before the barrier
      std::vector<int> list = bitmap_columns(*L);
      if (zb_group >= (int)list.size()) {
        snprintf(msg, sizeof msg, "layer %d (%s, KW %d, live %x): bitmap read %d with %zu older live columns", layer,
                 kind_name[L->kind], L->kw, L->tap_live, zb_group, list.size());
        fail(msg);
      } else {
        int kx = list[zb_group];
        int want = (L->tap_base[kx] + L->step_words) % 1024;
        if ((int)dut->loop_zb_word != want || dut->loop_zb_buf != L->in_buf) {
          snprintf(msg, sizeof msg, "layer %d: bitmap read of column %d at buffer %d word %d, expected %d word %d",
                   layer, kx, dut->loop_zb_buf, dut->loop_zb_word, L->in_buf, want);
          fail(msg);
        }
        zb_due.push_back({cycle + 3, mask_rng(), L->bitmap[kx]});
        bitmap_last = cycle + 3;
        if (!mb_all) stream_late_reads++;
      }
      bitmap_reads++;
      zb_group++;
    } else if (dut->loop_zb_valid && dut->act_zb_ready) {
      zb_reads++;
      if (!L || !masked(*L) || (L->kind != FC && L->kind != GRU)) {
        fail("byte-zero read outside a masked FC or GRU layer");
      } else if (L->kind == GRU) {
        // The x words of the input step, then the state word when it holds
        // a step of the stream
        int n = L->in_pw + L->h_live;
        bool h = zb_group == L->in_pw;
        int want = h ? L->h_base : (L->in_base + zb_group) % 1024;
        if (!mb_all) fail("GRU byte-zero read before the producer finished");
        if (zb_group >= n) {
          snprintf(msg, sizeof msg, "GRU layer %d: byte-zero read %d of %d", layer, zb_group, n);
          fail(msg);
        } else if ((int)dut->loop_zb_word != want || dut->loop_zb_buf != L->in_buf) {
          snprintf(msg, sizeof msg, "GRU layer %d: byte-zero read %d at buffer %d word %d, expected %d word %d",
                   layer, zb_group, dut->loop_zb_buf, dut->loop_zb_word, L->in_buf, want);
          fail(msg);
        }
        uint64_t zero = 0;
        for (int j = 0; j < 64; j++) {
          int k = 64 * zb_group + j;
          if (h ? L->h_zero[j] : (k < (int)L->zero.size() && L->zero[k])) zero |= 1ull << j;
        }
        zb_due.push_back({cycle + 3, zero, std::bitset<256>(mask_rng())});
        gru_zb_reads++;
        zb_group++;
      } else {
        int want = (L->in_base + zb_group) % 1024;
        if (!mb_all) fail("byte-zero read before the producer finished");
        if ((int)dut->loop_zb_word != want || dut->loop_zb_buf != L->in_buf) {
          snprintf(msg, sizeof msg, "byte-zero read %d of layer %d at buffer %d word %d, expected %d word %d",
                   zb_group, layer, dut->loop_zb_buf, dut->loop_zb_word, L->in_buf, want);
          fail(msg);
        }
        uint64_t zero = 0;
        for (int j = 0; j < 64; j++)
          if (64 * zb_group + j < (int)L->zero.size() && L->zero[64 * zb_group + j]) zero |= 1ull << j;
        zb_due.push_back({cycle + 3, zero, std::bitset<256>(mask_rng())});
        zb_group++;
      }
    }
    if (dut->loop_zb_valid && !dut->act_zb_ready) zb_refused = true;
    if (dut->loop_mb_layer_next) {
      int k = mb_pulses++;
      mb_pulse_cycle = cycle;
      for (const Owed& o : owed)
        if (o.pass.layer < k) {
          snprintf(msg, sizeof msg, "builder began layer %d with a late mask of layer %d owed", k, o.pass.layer);
          fail(msg);
        }
      mb_taken = early_taken == k ? 1 : 0;
      zb_group = 0;
      zb_refused = false;
      if (k >= (int)next_cfg) {
        snprintf(msg, sizeof msg, "loop_mb_layer_next %d with %zu layers accepted", k, next_cfg);
        fail(msg);
      }
      if (!pass_plan.empty() && pass_plan.front().layer < k) {
        snprintf(msg, sizeof msg, "builder began layer %d before the last request of layer %d", k,
                 pass_plan.front().layer);
        fail(msg);
      }
    }
  }

  // Every request carries its mask, and belongs to the builder's layer or
  // is the early request of the layer after it
  void check_mask(const Pass& p, bool early_due) {
    const Layer& L = layers[p.layer];
    char msg[200];
    bool early = p.layer == mb_pulses;
    if (early && !early_due) {
      snprintf(msg, sizeof msg, "request of layer %d before the builder began it, with no early request due",
               p.layer);
      fail(msg);
    } else if (!early && p.layer != mb_pulses - 1) {
      snprintf(msg, sizeof msg, "request of layer %d while the builder is on layer %d", p.layer, mb_pulses - 1);
      fail(msg);
    }
    if (!early) mb_taken++;
    if (dut->loop_pass_first != (p.tile == (L.kind == GRU ? PASS_R : 0))) {
      snprintf(msg, sizeof msg, "layer %d (%s) tile %d: loop_pass_first %d", p.layer, kind_name[L.kind], p.tile,
               dut->loop_pass_first);
      fail(msg);
    }
    std::bitset<256> got, want = masked(L) ? p.dead : std::bitset<256>();
    bool late = stream_masked(L) && p.tile == 0;
    if (dut->loop_pass_late != late) {
      snprintf(msg, sizeof msg, "layer %d (%s) tile %d: loop_pass_late %d", p.layer, kind_name[L.kind], p.tile,
               dut->loop_pass_late);
      fail(msg);
    }
    if (late) {
      // Every channel may be dead until the late mask comes
      want.reset();
      for (int c = 0; c < L.in_ch; c++) want[c] = true;
    }
    for (int k = 0; k < 256; k++) got[k] = (dut->loop_pass_dead[k / 32] >> (k % 32)) & 1;
    if (got != want) {
      int k = 0;
      while (got[k] == want[k]) k++;
      snprintf(msg, sizeof msg, "layer %d (%s) tile %d: channel %d dead %d, expected %d (%zu of %d dead)", p.layer,
               kind_name[L.kind], p.tile, k, (int)got[k], (int)want[k], want.count(), L.in_ch);
      fail(msg);
    }
    std::bitset<64> got_h, want_h = masked(L) ? p.dead_h : std::bitset<64>();
    for (int k = 0; k < 64; k++) got_h[k] = (dut->loop_pass_dead_h >> k) & 1;
    if (got_h != want_h) {
      snprintf(msg, sizeof msg, "layer %d (%s) pass %d: dead h elements %016llx, expected %016llx", p.layer,
               kind_name[L.kind], p.tile, (unsigned long long)got_h.to_ullong(),
               (unsigned long long)want_h.to_ullong());
      fail(msg);
    }
    if (skip && L.stream && L.conv() && !L.in_bitmap) plain_stream++;
    if (!masked(L)) return;
    if (L.kind == GRU) {
      gru_masks++;
      if (want.any()) gru_masks_x_dead++;
      if (want_h.any()) gru_masks_h_dead++;
      if (p.tile != PASS_NX && (int)want_h.count() == L.out_ch) gru_masks_h_all++;
      if (p.tile == PASS_R && zb_group != L.in_pw + L.h_live) {
        snprintf(msg, sizeof msg, "GRU layer %d: %d byte-zero reads before its first request, expected %d", p.layer,
                 zb_group, L.in_pw + L.h_live);
        fail(msg);
      }
      // With every byte-zero read taken at once, R rises ceil(I / 64) +
      // h_live + 5 cycles after the barrier opens
      if (p.tile == PASS_R && !zb_refused) {
        long due = mb_open + L.in_pw + L.h_live + 5;
        if (mb_open < 0 || rise_cycle != due) {
          snprintf(msg, sizeof msg, "GRU layer %d: R request rose at cycle %ld, expected %ld", p.layer, rise_cycle,
                   due);
          fail(msg);
        }
        gru_rise_checks++;
      }
      return;
    }
    if (late) {
      // An early request rises as soon as it is due, and one still on offer
      // when the builder begins its layer carries on as that layer's first
      long rise_due = early_wait == p.layer ? early_rise : mb_pulse_cycle + 1;
      if (rise_cycle != rise_due) {
        snprintf(msg, sizeof msg, "layer %d: late request rose at cycle %ld, expected %ld (builder pulse %ld)",
                 p.layer, rise_cycle, rise_due, mb_pulse_cycle);
        fail(msg);
      }
      if (early) {
        early_requests++;
        early_taken = p.layer;
        if (!owed.empty()) two_owed++;
      } else {
        late_requests++;
        if (!mb_all) late_before_barrier++;
        if (mb_all && mb_open >= 0 && mb_open + 1 < cycle) late_after_barrier++;
      }
      if (early_wait == p.layer) early_wait = -1;
      if (owed.size() == 2) fail("late request taken with two passes owing late masks");
      owed.push_back({p, cycle, false});
      return;
    }
    if (stream_masked(L)) {
      check_stream_mask(L, p, want);
      return;
    }
    masks++;
    if (want.none()) masks_live++;
    if ((int)want.count() == L.in_ch) (L.kind == FC ? vector_all_dead : masks_all_dead)++;
    if (L.kind == FC) return;
    if (std::find(p.words.begin(), p.words.end(), 1) == p.words.end()) masks_empty_set++;
    if (L.in_pw == 64 && p.words[63]) masks_top_word++;
    // Builder time of this mask, when the request before was taken as soon
    // as it rose and freed the offer at once
    if (full_rate && p.tile > 0 && prev_prompt) {
      long gap = rise_cycle - prev_rise;
      long bound = L.taps() + (long)L.in_ch + 8;
      mask_gaps++;
      mask_gap_sum += gap;
      mask_bound_sum += bound;
      if (gap > bound) mask_gap_over++;
    }
    prev_prompt = cycle == rise_cycle;
    prev_rise = rise_cycle;
  }

  // Late masks go to the oldest pass that owes one, which must be the first
  // pass of the builder's layer. The final mask comes in the cycle the
  // barrier opens or the cycle after the last bitmap answer, whichever is
  // later, and never before the cycle after its request was taken.
  void check_late_mask() {
    char msg[200];
    if (owed.empty()) {
      fail("late mask with none owed");
      return;
    }
    Owed& o = owed.front();
    const Layer& L = layers[o.pass.layer];
    if (o.pass.layer != mb_pulses - 1) {
      snprintf(msg, sizeof msg, "late mask for layer %d while the builder is on layer %d", o.pass.layer,
               mb_pulses - 1);
      fail(msg);
    }
    std::bitset<256> got;
    for (int k = 0; k < 256; k++) got[k] = (dut->loop_mask_dead[k / 32] >> (k % 32)) & 1;
    std::vector<int> older = bitmap_columns(L);
    long reads_back = std::max(bitmap_last + 1, o.take + 1);
    bool partial_due = !older.empty() && (mb_open < 0 || reads_back < mb_open);
    if (!dut->loop_mask_final) {
      // The AND of the older live columns, once, as soon as their bitmaps are
      // back and the request was taken, while the barrier is still shut
      std::bitset<256> want;
      for (int c = 0; c < L.in_ch; c++) {
        want[c] = true;
        for (int kx : older) want[c] = want[c] && L.bitmap[kx][c];
      }
      if (got != want || !partial_due || o.partial_seen || cycle != reads_back) {
        snprintf(msg, sizeof msg, "layer %d: partial late mask at cycle %ld (reads back %ld, barrier %ld, %s), "
                 "%zu channels in doubt, expected %zu", o.pass.layer, cycle, reads_back, mb_open,
                 o.partial_seen ? "again" : "first", got.count(), want.count());
        fail(msg);
      }
      o.partial_seen = true;
      late_partials++;
      return;
    }
    if (partial_due && !o.partial_seen) {
      snprintf(msg, sizeof msg, "layer %d: final late mask with no partial one before it", o.pass.layer);
      fail(msg);
    }
    if (got != o.pass.dead) {
      int k = 0;
      while (got[k] == o.pass.dead[k]) k++;
      snprintf(msg, sizeof msg, "layer %d (%s): late mask has channel %d dead %d, expected %d (%zu of %d dead)",
               o.pass.layer, kind_name[L.kind], k, (int)got[k], (int)o.pass.dead[k], o.pass.dead.count(), L.in_ch);
      fail(msg);
    }
    long ready = std::max(std::max(mb_open, bitmap_last + 1), o.take + 1);
    long due = std::max(ready, early_last_on + 1);
    if (mb_open < 0 || cycle != due) {
      snprintf(msg, sizeof msg, "layer %d: late mask at cycle %ld, expected %ld (barrier %ld, last answer %ld, "
               "request taken %ld)", o.pass.layer, cycle, due, mb_open, bitmap_last, o.take);
      fail(msg);
    }
    for (Pass& q : pass_open)
      if (q.mask_owed) {
        if (q.layer != o.pass.layer) fail("late pass of the model of tv_wdec out of order");
        q.mask_owed = false;
        q.eop_from = std::max(q.eop_from, cycle + 3);
        break;
      }
    Pass p = o.pass;
    owed.pop_front();
    if (due > ready) early_held++;
    check_stream_mask(L, p, p.dead);
  }

  // A streaming mask is built once, and the first pass takes it on the late
  // port
  void check_stream_mask(const Layer& L, const Pass& p, const std::bitset<256>& want) {
    char msg[200];
    stream_masks++;
    if (want.any()) stream_masks_dead++;
    if (want.none()) stream_masks_live++;
    if ((int)want.count() == L.in_ch) stream_masks_all++;
    if (p.tile > 0) return;
    stream_first_taken = true;
    if (L.first) stream_first++;
    if (!(L.tap_live & ((1 << L.kw) - 1))) stream_no_live++;
    if (!((L.tap_live >> (L.kw - 1)) & 1)) stream_newest_off++;
    int reads_want = (int)bitmap_columns(L).size();
    if (zb_group != reads_want) {
      snprintf(msg, sizeof msg, "layer %d: %d bitmap reads for %d older live columns", p.layer, zb_group, reads_want);
      fail(msg);
    }
    stream_waits++;
    stream_wait_sum += cycle - mb_open;
  }

  // Request fields. A GRU gate pass starts at its own block of the dense
  // area and counts x elements and h elements apart.
  void check_pass_fields(const Layer& L, const Pass& p) {
    int in_ch = L.in_ch, h_ch = 0;
    long offset = L.w_offset;
    bool w8 = L.kind == FC && L.w8;
    if (L.kind == GRU) {
      int e = L.out_ch > 32 ? 64 : 32, n = L.in_ch + L.out_ch;
      w8 = true;
      h_ch = p.tile == PASS_NX ? 0 : L.out_ch;
      if (p.tile == PASS_NH) in_ch = 0;
      if (p.tile == PASS_Z) offset += e * n;
      if (p.tile == PASS_NH) offset += 2 * e * n;
      if (p.tile == PASS_NX) offset += e * (2 * n + L.out_ch);
      gru_requests[p.tile - PASS_R]++;
    }
    offset &= 0xffff;
    if (dut->loop_pass_kind != L.kind || dut->loop_pass_w_offset != offset || dut->loop_pass_w_bytes != L.w_bytes ||
        dut->loop_pass_taps != L.taps() || dut->loop_pass_in_ch != in_ch || dut->loop_pass_out_ch != L.out_ch ||
        dut->loop_pass_w8 != w8 || dut->loop_pass_h_ch != h_ch) {
      char msg[300];
      snprintf(msg, sizeof msg,
               "layer %d (%s) pass %d request: kind %d offset %d in %d out %d h %d w8 %d, expected %d %ld %d %d %d %d",
               p.layer, kind_name[L.kind], p.tile, dut->loop_pass_kind, dut->loop_pass_w_offset,
               dut->loop_pass_in_ch, dut->loop_pass_out_ch, dut->loop_pass_h_ch, dut->loop_pass_w8, L.kind, offset,
               in_ch, L.out_ch, h_ch, w8);
      fail(msg);
    }
    if (L.kind == FC && L.w8) w8_requests++;
  }
  long gru_requests[4] = {0, 0, 0, 0}, w8_requests = 0;

  void fail(const char* what) {
    if (errors < 12) printf("cycle %ld: %s\n", cycle, what);
    errors++;
  }

  // Signature of every transfer on the config, pass, term and read ports,
  // cycle by cycle from the start of the traced runs
  uint64_t trace = 14695981039346656037ull;
  bool tracing = false;
  long trace_start = 0;
  void mix(uint64_t v) {
    for (int k = 0; k < 8; k++) trace = (trace ^ ((v >> (8 * k)) & 0xff)) * 1099511628211ull;
  }
  void trace_ports() {
    if (!tracing) return;
    mix(cycle - trace_start);
    mix((dut->sched_lcfg_valid && dut->loop_lcfg_ready) | dut->loop_term_ready << 1 | dut->loop_layer_next << 2 |
        dut->loop_pass_valid << 5 | dut->loop_rd_valid << 6);
    if (dut->loop_pass_valid)
      mix((uint64_t)dut->loop_pass_kind | (uint64_t)dut->loop_pass_w_offset << 4 |
          (uint64_t)dut->loop_pass_w_bytes << 20 | (uint64_t)dut->loop_pass_taps << 36 |
          (uint64_t)dut->loop_pass_in_ch << 41 | (uint64_t)dut->loop_pass_out_ch << 50);
    if (dut->loop_rd_valid) {
      mix(dut->loop_rd_buf | dut->loop_rd_word << 1 | dut->loop_rd_offset << 11 | dut->loop_rd_bcast << 17);
      mix(dut->loop_rd_mask);
      // The tag in its release 1.1 layout, 2-bit lane shifts from bit 162,
      // so that the signature below still holds
      uint32_t old_tag[10] = {};
      for (int b = 0; b < 162; b++) old_tag[b / 32] |= (uint32_t)bits(dut->loop_rd_tag.data(), b, 1) << (b % 32);
      for (int l = 0; l < 64; l++)
        for (int b = 0; b < 2; b++)
          old_tag[(162 + 2 * l + b) / 32] |=
              (uint32_t)bits(dut->loop_rd_tag.data(), 162 + 3 * l + b, 1) << ((162 + 2 * l + b) % 32);
      for (int k = 0; k < 10; k++) mix(old_tag[k]);
    }
  }

  void tick() {
    dut->clk = 1;
    dut->eval();
    dut->clk = 0;
    dut->eval();
    cycle++;
  }

  void build() {
    first_eop_cycle.assign(layers.size(), -1);
    check_cycle.assign(layers.size(), -1);
    first_take_cycle.assign(layers.size(), -1);
    last_take_cycle.assign(layers.size(), -1);
    tokens_taken.assign(layers.size(), 0);
    last_report = -1;
    first_read.assign(layers.size(), -1);
    gate_read.assign(layers.size(), -1);
    last_read.assign(layers.size(), -1);
    read_count.assign(layers.size(), 0);
    for (size_t li = 0; li < layers.size(); li++) {
      Layer& L = layers[li];
      L.stream_err = L.conv() && stream_chance();
      if (masked(L) && !stream_masked(L)) draw_zero_map(L);
      if (L.kind == GRU) {
        // The state term and its end token come from tv_loop itself, then
        // the four gate passes from tv_wdec, four term cycles per element
        Item st;
        st.layer = (int)li;
        st.state = st.first = st.last = true;
        st.tile = STATE;
        expect.push_back(st);
        Item se;
        se.layer = (int)li;
        se.eop = true;
        se.tile = STATE;
        expect.push_back(se);
        for (int k = PASS_R; k <= PASS_NX; k++) {
          Pass p{(int)li, k, {}};
          int n = rnd(1, 3);
          for (int e = 0; e < n; e++) {
            bool h = k == PASS_NH || (k != PASS_NX && chance(0.4));
            int ic = h ? rnd(0, L.out_ch - 1) : rnd(0, L.in_ch - 1);
            for (int c = 0; c < 4; c++) {
              Item it;
              it.layer = (int)li;
              it.tile = k;
              it.dense = true;
              it.h = h;
              it.ic = ic;
              it.first = e == 0 && c == 0;
              it.last = e == n - 1 && c == 3;
              it.empty = rnd(0, 300);
              it.err = stream_chance();
              it.lane_nz = rng();
              it.lane_neg = rng();
              uint64_t low = rng();
              uint64_t high = rng();
              set_lane_shifts(it, low, high);
              p.terms.push_back(it);
            }
          }
          Item e;
          e.layer = (int)li;
          e.eop = true;
          e.tile = k;
          e.empty = rnd(0, 256);
          e.err = stream_chance();
          p.terms.push_back(e);
          for (auto& it : p.terms) expect.push_back(it);
          if (masked(L)) plan_mask(L, p);
          pass_plan.push_back(p);
        }
        continue;
      }
      if (L.conv() || L.kind == FC) {
        for (int t = 0; t < L.passes(); t++) {
          Pass p{(int)li, t, {}};
          int n = rnd(0, 6);
          for (int k = 0; k < n; k++) {
            Item it;
            it.layer = (int)li;
            it.tile = L.kind == FC ? 0 : t;
            it.neg = chance(0.5);
            it.shift = rnd(0, 3);
            it.first = chance(0.3);
            it.last = chance(0.3);
            it.empty = rnd(0, 300);
            it.err = stream_chance();
            if (L.kind == FC) {
              it.dense = true;
              it.oc = rnd(0, (L.out_ch - 1) / 64);
              it.ic = rnd(0, L.in_ch - 1);
              it.lane_nz = rng();
              it.lane_neg = rng();
              uint64_t low = rng();
              uint64_t high = rng();
              set_lane_shifts(it, low, high);
              it.neg = false;
              it.shift = 0;
            } else {
              it.oc = rnd(0, L.out_ch - 1);
              it.ic = L.kind == DWCONV ? it.oc : rnd(0, L.in_ch - 1);
              it.tap = rnd(0, L.taps() - 1);
            }
            p.terms.push_back(it);
          }
          Item e;
          e.layer = (int)li;
          e.eop = true;
          e.tile = L.kind == FC ? 0 : t;
          e.empty = rnd(0, 256);
          // Only noise on the check flag, drawn as before so that the later
          // draws of stream_rng stay the same
          e.err = t == 0 ? L.stream_err : L.kind != FC && stream_chance();
          p.terms.push_back(e);
          for (auto& it : p.terms) expect.push_back(it);
          if (masked(L)) plan_mask(L, p);
          pass_plan.push_back(p);
        }
      } else if (L.kind == AVGPOOL) {
        for (int t = 0; t < L.out_pw; t++) {
          for (int c = 0; c < L.out_ch; c++)
            for (int k = 0; k < L.taps(); k++) {
              Item it;
              it.layer = (int)li;
              it.tile = t;
              it.oc = it.ic = c;
              it.tap = k;
              it.first = k == 0;
              it.last = k == L.taps() - 1;
              expect.push_back(it);
            }
          Item e;
          e.layer = (int)li;
          e.eop = true;
          e.tile = t;
          expect.push_back(e);
        }
      } else if (L.kind == TPOOL) {
        for (int g = 0; g < L.in_pw; g++)
          for (int i = 0; i < L.tpool_n; i++) {
            Item it;
            it.layer = (int)li;
            it.oc = g;
            it.tap = i;
            it.first = i == 0;
            it.last = i == L.tpool_n - 1;
            expect.push_back(it);
          }
        Item e;
        e.layer = (int)li;
        e.eop = true;
        expect.push_back(e);
      } else {
        for (int c = 0; c < L.out_ch; c++)
          for (int w = 0; w < L.in_pw; w++) {
            Item it;
            it.layer = (int)li;
            it.oc = it.ic = c;
            it.word = w;
            it.first = w == 0;
            it.last = w == L.in_pw - 1;
            expect.push_back(it);
          }
        Item e;
        e.layer = (int)li;
        e.eop = true;
        expect.push_back(e);
      }
    }
  }

  // Read cycles of each layer, for the gap checks of GRU and INT8 layers
  std::vector<long> first_read, gate_read, last_read;
  std::vector<int> read_count;
  long gru_reads = 0, gru_h_reads = 0, gru_h_masked = 0, gru_state_masked = 0;

  int lcfg_gap = 0;

  // Configs held back until the layer before has reached the read port, so
  // that the layer two before has finished and tv_loop holds at most two
  bool two_held = false;
  // Configs handed again in the cycle after the bus has dropped
  bool quick_configs = false;

  // The config bus drops for a cycle or more after every transfer
  void drive_lcfg() {
    if (lcfg_gap > 0) {
      lcfg_gap--;
      dut->sched_lcfg_valid = 0;
      return;
    }
    if (next_cfg >= layers.size() || (sched_order && stream_reports < (int)next_cfg) ||
        (two_held && pulses < (int)next_cfg)) {
      dut->sched_lcfg_valid = 0;
      return;
    }
    const Layer& L = layers[next_cfg];
    dut->sched_lcfg_valid = 1;
    dut->sched_lcfg_kind = L.kind;
    dut->sched_lcfg_kh = L.kh;
    dut->sched_lcfg_kw = L.kw;
    dut->sched_lcfg_sy2 = L.sy2;
    dut->sched_lcfg_sx2 = L.sx2;
    dut->sched_lcfg_pad_y = L.pad_y;
    dut->sched_lcfg_pad_x = L.pad_x;
    dut->sched_lcfg_in_ch = L.in_ch;
    dut->sched_lcfg_out_ch = L.out_ch;
    dut->sched_lcfg_w_offset = L.w_offset;
    dut->sched_lcfg_w_bytes = L.w_bytes;
    dut->sched_lcfg_in_buf = L.in_buf;
    dut->sched_lcfg_in_ly = L.in_ly;
    dut->sched_lcfg_in_lx = L.in_lx;
    dut->sched_lcfg_out_ly = L.out_ly;
    dut->sched_lcfg_out_lx = L.out_lx;
    dut->sched_lcfg_sub_rows = L.rows;
    dut->sched_lcfg_pitch_log2 = L.pitch_log2;
    dut->sched_lcfg_sub_words = L.sub_words;
    dut->sched_lcfg_in_plane_words = L.in_pw;
    dut->sched_lcfg_out_plane_words = L.out_pw;
    dut->sched_lcfg_in_vector = L.in_vector;
    dut->sched_lcfg_stream = L.stream;
    dut->sched_lcfg_in_base = L.in_base;
    uint64_t bases = 0;
    for (int k = 0; k < 5; k++) bases |= (uint64_t)L.tap_base[k] << (10 * k);
    dut->sched_lcfg_tap_base = bases;
    dut->sched_lcfg_tap_live = L.tap_live;
    dut->sched_lcfg_ring_slot = L.ring_slot;
    dut->sched_lcfg_ring_depth = L.ring_depth;
    dut->sched_lcfg_ring_words = L.ring_words;
    dut->sched_lcfg_ring_steps = L.ring_steps;
    dut->sched_lcfg_ring_top = L.ring_top;
    dut->sched_lcfg_tpool_n = L.tpool_n;
    dut->sched_lcfg_in_bitmap = L.in_bitmap;
    dut->sched_lcfg_step_words = L.step_words;
    dut->sched_lcfg_first = L.first;
    // Layers other than GRU and INT8 FC get noise on the new fields
    bool own = L.kind == GRU || L.kind == FC;
    dut->sched_lcfg_w8 = own ? L.w8 : gru_chance(0.5);
    dut->sched_lcfg_h_base = L.kind == GRU ? L.h_base : gru_rnd(0, 1023);
    dut->sched_lcfg_h_live = L.kind == GRU ? L.h_live : gru_chance(0.5);
  }

  void drive_term() {
    dut->wdec_term_valid = 0;
    if (pass_open.empty() || !chance(term_p)) return;
    const Item& it = pass_open.front().terms[term_pos];
    if (it.eop && (pass_open.front().mask_owed || cycle < pass_open.front().eop_from)) return;
    dut->wdec_term_valid = 1;
    dut->wdec_term_eop = it.eop;
    dut->wdec_check_err = it.err;
    dut->wdec_term_neg = it.neg;
    dut->wdec_term_shift = it.shift;
    dut->wdec_term_first = it.first;
    dut->wdec_term_last = it.last;
    dut->wdec_term_oc = it.oc;
    dut->wdec_term_ic = it.ic;
    dut->wdec_term_tap = it.tap;
    dut->wdec_term_empty = it.empty;
    dut->wdec_term_dense = it.dense;
    dut->wdec_term_h = layers[pass_open.front().layer].kind == GRU ? it.h : gru_chance(0.5);
    dut->wdec_term_lane_nz = it.lane_nz;
    dut->wdec_term_lane_neg = it.lane_neg;
    for (int k = 0; k < 6; k++) dut->wdec_term_lane_shift[k] = (uint32_t)(it.lane_shift[k / 2] >> (32 * (k % 2)));
  }

  // The check of a convolution's first pass comes in the cycle after the
  // request is taken or a few cycles later, now and then much later, and
  // never two in one cycle. The pass's end token then waits until three
  // cycles after the check.
  void plan_check(Pass& p) {
    int r = check_rng() % 10;
    long delay = r < 3 ? 1 : r < 9 ? 2 + (long)(check_rng() % 8) : 20 + (long)(check_rng() % 60);
    long due = std::max(cycle + delay, check_last + 1);
    if (due == cycle + 1) checks_earliest++;
    if (due >= cycle + 20) checks_long++;
    check_last = due;
    checks.push_back({p.layer, due});
    p.eop_from = std::max(p.eop_from, due + 3);
  }

  // Outside a pulse the flag keeps the noise of the item on offer
  void drive_check() {
    dut->wdec_check_valid = 0;
    if (checks.empty() || checks.front().due != cycle) return;
    int layer = checks.front().layer;
    checks.pop_front();
    dut->wdec_check_valid = 1;
    dut->wdec_check_err = layers[layer].stream_err;
    check_cycle[layer] = cycle;
    checks_sent++;
  }

  // Producer progress seen by the read side
  bool full_rate = false;

  void drive_watermark() {
    if (full_rate) {
      dut->sched_rd_wm_tiles = 0;
      dut->sched_rd_wm_all = 1;
      wm_all = true;
      wm_tiles = 0;
      return;
    }
    // The watermark follows the layer of the last loop_layer_next, as in tv_sched
    int layer = pulses - 1;
    if (layer != producer_layer) {
      producer_layer = layer;
      wm_tiles = 0;
      wm_all = false;
    }
    if (layer >= 0 && !wm_all && layers[layer].stream) {
      // Streaming layers run behind a full barrier
      if (chance(0.02)) wm_all = true;
    } else if (layer >= 0 && !wm_all) {
      const Layer& L = layers[layer];
      if (chance(0.08)) wm_tiles++;
      if (wm_tiles >= L.in_pw) wm_tiles = L.in_pw;
      if (wm_tiles >= L.in_pw && chance(0.05)) wm_all = true;
      if (L.in_vector && chance(0.02)) wm_all = true;
    }
    dut->sched_rd_wm_tiles = wm_tiles;
    dut->sched_rd_wm_all = wm_all;
  }

  void check_read() {
    if (expect.empty()) {
      fail("read with nothing expected");
      return;
    }
    Item it = expect.front();
    expect.pop_front();
    const Layer& L = layers[it.layer];
    if (first_read[it.layer] < 0) first_read[it.layer] = cycle;
    if (L.kind == GRU && it.tile == PASS_R && gate_read[it.layer] < 0) gate_read[it.layer] = cycle;
    last_read[it.layer] = cycle;
    read_count[it.layer]++;
    const uint32_t* tag = dut->loop_rd_tag.data();
    char msg[300];
    auto bad = [&](const char* field, long got, long want) {
      snprintf(msg, sizeof msg, "layer %d (%s) tile %d oc %d ic %d tap %d word %d: %s is %ld, expected %ld",
               it.layer, kind_name[L.kind], it.tile, it.oc, it.ic, it.tap, it.word, field, got, want);
      fail(msg);
    };
    if (it.layer != pulses - 1) bad("layer after the last loop_layer_next", pulses - 1, it.layer);
    // A layer without a stream reports when it starts, before its first read
    int reports_due = L.conv() ? it.layer : it.layer + 1;
    if (stream_reports < reports_due) bad("stream reports before this read", stream_reports, reports_due);
    if ((int)bits(tag, 0, 1) != it.eop) bad("tag eop", bits(tag, 0, 1), it.eop);
    if ((int)bits(tag, 14, 10) != it.tile) bad("tag tile", bits(tag, 14, 10), it.tile);
    if (it.eop) {
      if ((int)bits(tag, 24, 9) != it.empty) bad("tag empty", bits(tag, 24, 9), it.empty);
      if (dut->loop_rd_mask != ~0ull) bad("eop mask", 0, -1);
      return;
    }
    if ((int)bits(tag, 1, 1) != it.neg) bad("tag neg", bits(tag, 1, 1), it.neg);
    if ((int)bits(tag, 2, 2) != it.shift) bad("tag shift", bits(tag, 2, 2), it.shift);
    if ((int)bits(tag, 4, 1) != it.first) bad("tag first", bits(tag, 4, 1), it.first);
    if ((int)bits(tag, 5, 1) != it.last) bad("tag last", bits(tag, 5, 1), it.last);
    if ((int)bits(tag, 6, 8) != it.oc) bad("tag oc", bits(tag, 6, 8), it.oc);
    if ((int)bits(tag, 33, 1) != it.dense) bad("tag dense", bits(tag, 33, 1), it.dense);
    if (it.dense) {
      if (bits(tag, 34, 64) != it.lane_nz || bits(tag, 98, 64) != it.lane_neg ||
          bits(tag, 162, 64) != it.lane_shift[0] || bits(tag, 226, 64) != it.lane_shift[1] ||
          bits(tag, 290, 64) != it.lane_shift[2])
        bad("tag lanes", 0, 1);
    } else if (it.first && (int)bits(tag, 24, 9) != it.empty) {
      bad("tag empty", bits(tag, 24, 9), it.empty);
    }
    if (dut->loop_rd_buf != L.in_buf) bad("buffer", dut->loop_rd_buf, L.in_buf);
    // Words count modulo 1024, so byte addresses compare modulo 2^16
    long word = dut->loop_rd_word;
    long byte = word * 64 + dut->loop_rd_offset;
    if (L.kind == GRU) {
      // Lanes are units, so lanes from H up are masked, and the state word
      // reads as zero before the stream start
      uint64_t above = L.out_ch == 64 ? 0 : ~0ull << L.out_ch;
      bool h = it.state || it.h;
      long want_word = h ? L.h_base : (L.in_base + it.ic / 64) % 1024;
      long want_offset = it.state ? 0 : h ? it.ic : it.ic % 64;
      uint64_t want_mask = h && !L.h_live ? ~0ull : above;
      if (word != want_word) bad("gru word", word, want_word);
      if (dut->loop_rd_offset != want_offset) bad("gru offset", dut->loop_rd_offset, want_offset);
      if (dut->loop_rd_bcast != !it.state) bad("gru bcast", dut->loop_rd_bcast, !it.state);
      if (dut->loop_rd_mask != want_mask) bad("gru mask", 0, 1);
      if (!wm_all) bad("gru read before the producer finished", 0, 1);
      gru_reads++;
      if (it.h) gru_h_reads++;
      if (it.h && !L.h_live) gru_h_masked++;
      if (it.state && !L.h_live) gru_state_masked++;
      return;
    }
    if (L.kind == FC) {
      long want = ((long)L.in_base * 64 + it.ic) & 0xffff;
      if (!dut->loop_rd_bcast || dut->loop_rd_mask != 0) bad("fc bcast/mask", dut->loop_rd_bcast, 1);
      if (byte != want) bad("fc byte", byte, want);
      if (!wm_all) bad("fc read before the producer finished", 0, 1);
      return;
    }
    if (dut->loop_rd_bcast) bad("bcast", 1, 0);
    bool any = false;
    for (int lane = 0; lane < 64; lane++) {
      long want = reference_lane(L, it, lane);
      if (want >= 0) want &= 0xffff;
      bool masked = (dut->loop_rd_mask >> lane) & 1;
      long got = masked ? -1 : (byte + lane) & 0xffff;
      if (got != want) {
        char lane_name[16];
        snprintf(lane_name, sizeof lane_name, "lane %d", lane);
        bad(lane_name, got, want);
        break;
      }
      if (!masked) any = true;
    }
    if (L.stream) {
      if (!wm_all) bad("streaming read before the producer finished", 0, 1);
      return;
    }
    // Both words of the pair must be below the watermark, counted from the plane base
    long rel = (word - L.in_base) & 1023;
    if (rel >= 768) rel -= 1024;
    int ch = (L.kind == CONV || L.kind == PWCONV) ? it.ic : it.oc;
    long need_rel = rel + 1 - (long)ch * L.in_pw;
    if (any && !wm_all && need_rel >= wm_tiles) bad("read above the watermark", need_rel, wm_tiles);
  }

  // One report per layer in layer order, and none in the cycle of the one
  // before. A convolution reports with its check's flag in the cycle after
  // the check or in the cycle after the report before, whichever is later,
  // and so never later than the cycle after its first end token. The other
  // kinds report a clean stream once they lead the term stream, an FC layer
  // in the cycle after its first term or token is taken.
  void check_stream_report() {
    if (!dut->loop_stream_done) return;
    char msg[200];
    int k = stream_reports++;
    if (k >= (int)next_cfg) {
      snprintf(msg, sizeof msg, "stream report %d with %zu layers accepted", k, next_cfg);
      fail(msg);
      return;
    }
    const Layer& L = layers[k];
    bool want = L.conv() && L.stream_err;
    if (dut->loop_stream_err != want) {
      snprintf(msg, sizeof msg, "layer %d (%s) stream err %d, expected %d", k, kind_name[L.kind],
               dut->loop_stream_err, want);
      fail(msg);
    }
    if (L.conv()) {
      long due = std::max(check_cycle[k], last_report) + 1;
      if (check_cycle[k] < 0 || cycle != due) {
        snprintf(msg, sizeof msg, "layer %d (%s) stream report at cycle %ld, expected %ld (check at %ld, report "
                 "before at %ld)", k, kind_name[L.kind], cycle, due, check_cycle[k], last_report);
        fail(msg);
      }
      if (first_eop_cycle[k] >= 0 && first_eop_cycle[k] < cycle - 1) {
        snprintf(msg, sizeof msg, "layer %d (%s) stream report at cycle %ld, first end token taken at %ld", k,
                 kind_name[L.kind], cycle, first_eop_cycle[k]);
        fail(msg);
      }
      if (check_cycle[k] >= 0 && cycle > check_cycle[k] + 1) reports_held++;
      // An earlier layer still has a term or token to take, or the layer two
      // before it still leads the term stream
      if ((!pass_open.empty() && pass_open.front().layer < k) || (!pass_plan.empty() && pass_plan.front().layer < k))
        reports_ahead++;
      if (unfinished(k - 2)) reports_slot2++;
    } else if (k > 0 && layers[k - 1].passes() > 0 &&
               (last_take_cycle[k - 1] < 0 || cycle < last_take_cycle[k - 1] + 2)) {
      snprintf(msg, sizeof msg, "layer %d (%s) stream report at cycle %ld, last token of layer %d taken at %ld", k,
               kind_name[L.kind], cycle, k - 1, last_take_cycle[k - 1]);
      fail(msg);
    }
    if (L.kind == FC && first_take_cycle[k] != cycle - 1) {
      snprintf(msg, sizeof msg, "layer %d (fc) stream report at cycle %ld, first item taken at %ld", k, cycle,
               first_take_cycle[k]);
      fail(msg);
    }
    if ((L.kind == FC || L.kind == GRU) && first_eop_cycle[k] >= 0 && first_eop_cycle[k] < cycle - 1) {
      snprintf(msg, sizeof msg, "layer %d (%s) stream report after its end token", k, kind_name[L.kind]);
      fail(msg);
    }
    last_report = cycle;
  }

  // Skipping off: the builder must ignore whatever its inputs carry
  std::mt19937_64 noise_rng{99};
  void drive_noise() {
    dut->sched_zero_skip = 0;
    dut->sched_mb_wm_tiles = noise_rng() & 1023;
    dut->sched_mb_wm_all = noise_rng() & 1;
    dut->act_zf_flags = noise_rng();
    dut->act_zb_ready = noise_rng() & 1;
    dut->act_zb_valid = noise_rng() & 1;
    dut->act_zb_zero = noise_rng();
    std::bitset<256> noise;
    for (int k = 0; k < 256; k++) noise[k] = noise_rng() & 1;
    put_bits(dut->act_zb_bits.data(), noise);
    put_bits(dut->post_step_zero.data(), ~noise);
    dut->sched_copy_zero = noise_rng() & 1;
  }

  // Whether layer j has certainly not finished. A layer with passes finishes
  // with its last EOP, and a pooling layer has not finished while more of
  // its reads are owed than the address pipeline holds (four stages and the
  // output register).
  bool unfinished(int j) const {
    if (j < 0) return false;
    const Layer& L = layers[j];
    if (L.passes() > 0) return tokens_taken[j] < L.passes();
    int n = 0;
    for (const Item& it : expect) {
      if (it.layer > j) break;
      if (it.layer == j && ++n > 5) return true;
    }
    return false;
  }

  // The early request of the layer after the builder's is due when the
  // builder's first request owes its final mask, every request of that layer
  // was taken, and the next layer is accepted and late anyway. Once due it
  // stays on offer until taken.
  bool check_early() {
    int b = mb_pulses - 1, n = mb_pulses;
    bool held = early_wait == n && !dut->loop_mb_layer_next;
    bool due = held || (skip && b >= 0 && !owed.empty() && owed.front().pass.layer == b &&
                        (pass_plan.empty() || pass_plan.front().layer > b) && n < (int)next_cfg &&
                        early_taken != n && stream_masked(layers[n]) && !dut->loop_mb_layer_next);
    if (!due) return false;
    early_last_on = cycle;
    if (early_wait != n) {
      early_wait = n;
      early_rise = cycle;
    }
    const Layer& L = layers[n];
    if (!dut->loop_pass_valid || !dut->loop_pass_late || !dut->loop_pass_first || dut->loop_pass_kind != L.kind ||
        dut->loop_pass_in_ch != L.in_ch || dut->loop_pass_w_offset != L.w_offset) {
      char msg[200];
      snprintf(msg, sizeof msg, "early request of layer %d (%s) due since cycle %ld is not on offer (valid %d late %d "
               "first %d kind %d)", n, kind_name[L.kind], early_rise, dut->loop_pass_valid, dut->loop_pass_late,
               dut->loop_pass_first, dut->loop_pass_kind);
      fail(msg);
    }
    return true;
  }

  // A pass request holds with all of its fields until it is taken
  bool offer_held = false;
  uint64_t offer_sum = 0;
  uint64_t offer_fields() const {
    uint64_t v = 14695981039346656037ull;
    auto add = [&](uint64_t x) { v = (v ^ x) * 1099511628211ull; };
    add((uint64_t)dut->loop_pass_kind | (uint64_t)dut->loop_pass_w_offset << 4 |
        (uint64_t)dut->loop_pass_w_bytes << 20 | (uint64_t)dut->loop_pass_taps << 36 |
        (uint64_t)dut->loop_pass_in_ch << 41 | (uint64_t)dut->loop_pass_out_ch << 50);
    add((uint64_t)dut->loop_pass_first | (uint64_t)dut->loop_pass_late << 1 | (uint64_t)dut->loop_pass_w8 << 2 |
        (uint64_t)dut->loop_pass_h_ch << 3);
    add(dut->loop_pass_dead_h);
    for (int k = 0; k < 8; k++) add(dut->loop_pass_dead[k]);
    return v;
  }
  void check_offer_hold() {
    if (offer_held && (!dut->loop_pass_valid || offer_fields() != offer_sum))
      fail("pass request dropped or changed before it was taken");
    offer_held = dut->loop_pass_valid && !dut->wdec_pass_ready;
    if (offer_held) offer_sum = offer_fields();
  }

  void step() {
    if (skip) {
      drive_builder();
    } else {
      drive_noise();
    }
    drive_lcfg();
    drive_term();
    drive_check();
    drive_watermark();
    bool stall = chance(stall_p);
    dut->col_stall = stall;
    dut->act_rd_ready = !stall && chance(ready_p);
    // Now and then tv_wdec holds its queue slot for a while, so that late
    // requests are also taken after the barrier has opened
    if (skip && !full_rate && pass_hold == 0 && mask_chance(0.01)) pass_hold = rnd(10, 40);
    if (pass_hold > 0) pass_hold--;
    dut->wdec_pass_ready = pass_open.size() < records && (full_rate || chance(0.8)) && pass_hold == 0;
    dut->eval();
    if (skip) {
      // A term read or a write to the vector's buffer takes the bank cycle
      bool write = mask_rng() % 5 == 0;
      dut->act_zb_ready = !(dut->loop_rd_valid && dut->act_rd_ready) && !write;
      dut->eval();
    }
    bool early_due = check_early();
    check_offer_hold();
    check_builder();
    if (dut->loop_mask_valid) check_late_mask();

    if (stall) {
      stall_cycles++;
      if (dut->loop_term_ready) fail("term taken during col_stall");
      if (was_stalled && held_valid && !dut->loop_rd_valid) fail("read valid dropped during col_stall");
      if (was_stalled && held_valid &&
          (held_mask != dut->loop_rd_mask || held_word != dut->loop_rd_word || held_offset != dut->loop_rd_offset))
        fail("read changed during col_stall");
    }
    was_stalled = stall;
    held_valid = dut->loop_rd_valid;
    held_mask = dut->loop_rd_mask;
    held_word = dut->loop_rd_word;
    held_offset = dut->loop_rd_offset;

    int config_taken = -1;
    if (dut->sched_lcfg_valid && dut->loop_lcfg_ready) {
      config_taken = (int)next_cfg++;
      lcfg_gap = quick_configs ? 1 : rnd(1, 3);
      if (replay_gaps) {
        lcfg_gap = gap_log[gap_pos++ % gap_log.size()];
      } else if (log_gaps) {
        gap_log.push_back(lcfg_gap);
      }
    }
    if (dut->loop_pass_valid && !valid_before) rise_cycle = cycle;
    valid_before = dut->loop_pass_valid && !dut->wdec_pass_ready;
    if (dut->loop_pass_valid && dut->wdec_pass_ready) {
      if (pass_plan.empty()) {
        fail("unexpected pass request");
      } else {
        Pass p = pass_plan.front();
        pass_plan.pop_front();
        const Layer& L = layers[p.layer];
        if (L.conv() && unfinished(p.layer - 2)) {
          requests_slot2++;
          Kind head = layers[p.layer - 2].kind;
          if (head == AVGPOOL || head == GAPOOL || head == TPOOL) requests_behind_pool++;
        }
        check_mask(p, early_due);
        check_pass_fields(L, p);
        p.mask_owed = dut->loop_pass_late;
        if (L.conv() && p.tile == 0) plan_check(p);
        pass_open.push_back(p);
      }
    }
    check_stream_report();
    trace_ports();
    if (dut->wdec_term_valid && dut->loop_term_ready) {
      const Pass& p = pass_open.front();
      const Item& it = p.terms[term_pos];
      if (first_take_cycle[p.layer] < 0) first_take_cycle[p.layer] = cycle;
      if (it.eop && tokens_taken[p.layer]++ == 0) first_eop_cycle[p.layer] = cycle;
      if (it.eop && tokens_taken[p.layer] == layers[p.layer].passes()) last_take_cycle[p.layer] = cycle;
      if (++term_pos == pass_open.front().terms.size()) {
        pass_open.pop_front();
        term_pos = 0;
      }
    }
    if (dut->loop_rd_valid == 0 && dut->act_rd_ready && !stall) wm_holds++;
    if (dut->loop_rd_valid && dut->act_rd_ready) {
      reads++;
      check_read();
    }
    if (config_taken >= 0 && unfinished(config_taken - 2)) configs_slot2++;
    // The next read on the port must be the first of the new layer
    if (dut->loop_layer_next) {
      pulses++;
      if (expect.empty() || expect.front().layer != pulses - 1) fail("loop_layer_next out of step with the reads");
    }
    if (skip) zf_next = window_flags(dut->loop_zf_buf, dut->loop_zf_word);
    tick();
  }
};

// Layer chains of streaming models, from a generator of their own. A chain
// is a head that keeps the term stream busy for a while, mostly a pooling
// layer, and then two to four convolutions with bitmap words, most of them
// with one output segment, so that a layer's only request still owes its
// final mask when the next layer is due.
std::mt19937_64 chain_rng(2718);
int chain_rnd(int lo, int hi) { return std::uniform_int_distribution<int>(lo, hi)(chain_rng); }
bool chain_chance(double p) { return std::uniform_real_distribution<double>(0, 1)(chain_rng) < p; }

Layer chain_layer(Kind kind, bool one_segment) {
  static const double zero_p[] = {0.0, 0.5, 0.9, 1.0};
  Layer L{};
  L.stream = true;
  L.kind = kind;
  L.ly0 = chain_rnd(0, 3);
  L.rows = 40 >> L.ly0;
  L.pitch_log2 = 6;
  L.pitch = 64;
  L.sub_bytes = L.rows * 64;
  L.sub_words = L.rows;
  L.kh = chain_rnd(1, 5);
  L.kw = chain_rnd(1, 5);
  L.pad_y = chain_rnd(0, 4);
  if (one_segment) {
    L.in_ly = L.ly0 > 0 && chain_chance(0.4) ? 1 : 0;
    L.sy2 = L.in_ly;
  } else {
    L.in_ly = chain_rnd(0, L.ly0);
    L.sy2 = L.in_ly > 0 && chain_chance(0.4);
  }
  L.sx2 = chain_chance(0.3);
  if (kind == PWCONV) L.kh = L.kw = 1, L.pad_y = 0;
  if (kind == GAPOOL || kind == TPOOL) L.kh = L.kw = 1, L.pad_y = 0, L.sy2 = L.sx2 = 0;
  L.pad_x = L.kw - 1;
  L.out_ly = L.in_ly - L.sy2;
  L.in_pw = 1 << L.in_ly;
  L.out_pw = 1 << L.out_ly;
  L.in_vector = kind == TPOOL;
  int max_ch = std::min(256, 255 * 64 / (L.in_pw * L.rows));
  L.in_ch = kind == GAPOOL ? chain_rnd(max_ch / 2 + 1, max_ch) : chain_rnd(1, max_ch);
  L.out_ch = chain_rnd(1, 256);
  if (kind == DWCONV || kind == AVGPOOL || kind == GAPOOL) L.out_ch = L.in_ch;
  if (kind == TPOOL) L.in_ch = L.out_ch = chain_rnd(65, 256), L.in_pw = (L.in_ch + 63) / 64;
  if (kind == GAPOOL || kind == TPOOL) L.out_pw = (L.out_ch + 63) / 64;
  L.w_offset = chain_rnd(32, 30000);
  L.w_bytes = chain_rnd(0, 65535);
  L.in_buf = chain_rnd(0, 1);
  for (int k = 0; k < 5; k++) L.tap_base[k] = chain_rnd(0, 767);
  L.tap_live = chain_rnd(0, 31);
  if (chain_chance(0.7)) L.tap_live |= 1 << (L.kw - 1);
  L.ring_depth = chain_rnd(1, 64);
  L.ring_words = chain_rnd(kind == TPOOL ? L.in_pw : 1, 255);
  L.ring_base = chain_rnd(0, 767);
  L.ring_slot = chain_rnd(0, L.ring_depth - 1);
  L.ring_steps = chain_chance(0.5) ? L.ring_depth : chain_rnd(0, L.ring_depth);
  L.ring_top = (L.ring_base + (L.ring_depth - 1) * L.ring_words) % 1024;
  L.in_base = (L.ring_base + L.ring_slot * L.ring_words) % 1024;
  if (kind == TPOOL) L.tpool_n = chain_rnd(L.ring_depth / 2 + 1, L.ring_depth);
  L.in_bitmap = L.conv() && chain_chance(0.9);
  L.first = chain_chance(0.1);
  L.copy_zero = chain_chance(0.5);
  L.step_words = chain_rnd(0, 255);
  double p = zero_p[chain_rnd(0, 3)];
  for (int k = 0; k < 5; k++)
    for (int c = 0; c < 256; c++) L.bitmap[k][c] = chain_chance(c >= L.in_ch ? 0.5 : p);
  return L;
}

std::vector<Layer> layer_chains(int count) {
  static const Kind convs[] = {CONV, DWCONV, PWCONV};
  static const Kind heads[] = {GAPOOL, GAPOOL, AVGPOOL, TPOOL};
  std::vector<Layer> list;
  for (int k = 0; k < count; k++) {
    if (chain_chance(0.8)) {
      list.push_back(chain_layer(heads[chain_rnd(0, 3)], false));
    } else {
      list.push_back(chain_layer(convs[chain_rnd(0, 2)], false));
    }
    int n = chain_rnd(2, 4);
    for (int j = 0; j < n; j++) list.push_back(chain_layer(convs[chain_rnd(0, 2)], chain_chance(0.85)));
  }
  return list;
}

// Streaming convolutions with bitmap words: layer 0 with the copy's bit set
// and clear, five live columns on 256 channels, a pointwise layer that reads
// no bitmap, no live column, the newest column not live, and an older column
// before the stream start
std::vector<Layer> stream_corners() {
  auto make = [](Kind kind, int ly0, int in_ly, int kh, int kw, int sy2, int ch, int live, bool first,
                 double zero_p) {
    Layer L{};
    L.stream = true;
    L.kind = kind;
    L.ly0 = ly0;
    L.rows = 40 >> ly0;
    L.pitch_log2 = 6;
    L.pitch = 64;
    L.sub_bytes = L.rows * 64;
    L.sub_words = L.rows;
    L.in_ly = in_ly;
    L.out_ly = in_ly - sy2;
    L.kh = kh;
    L.kw = kw;
    L.sy2 = sy2;
    L.sx2 = sy2;
    L.pad_y = kh / 2;
    L.pad_x = kw - 1;
    L.in_ch = L.out_ch = ch;
    if (kind == CONV) L.out_ch = 64;
    L.in_pw = 1 << in_ly;
    L.out_pw = 1 << L.out_ly;
    L.w_offset = 4000;
    L.w_bytes = 300;
    L.in_buf = ch & 1;
    for (int k = 0; k < 5; k++) L.tap_base[k] = 150 * k + 21;
    L.tap_live = live;
    L.in_base = L.tap_base[kw - 1];
    L.in_bitmap = true;
    L.first = first;
    L.copy_zero = true;
    L.step_words = (L.in_pw * ch * L.rows + 63) / 64;
    for (int k = 0; k < 5; k++)
      for (int c = 0; c < 256; c++) L.bitmap[k][c] = c >= ch ? bitmap_chance(0.5) : bitmap_chance(zero_p);
    return L;
  };
  std::vector<Layer> list;
  list.push_back(make(CONV, 1, 1, 3, 3, 1, 1, 0x7, true, 1.0));
  list.push_back(make(CONV, 1, 1, 3, 3, 1, 1, 0x6, true, 1.0));
  list.back().copy_zero = false;
  list.push_back(make(DWCONV, 0, 0, 5, 5, 0, 256, 0x1f, false, 0.9));
  list.push_back(make(PWCONV, 2, 1, 1, 1, 0, 64, 0x1, false, 0.5));
  list.push_back(make(CONV, 2, 2, 3, 3, 1, 8, 0x0, false, 0.0));
  list.push_back(make(DWCONV, 1, 1, 3, 4, 0, 64, 0x5, false, 0.7));
  list.push_back(make(DWCONV, 3, 3, 3, 2, 1, 32, 0x2, false, 0.8));
  return list;
}

}  // namespace

int main(int argc, char** argv) {
  Verilated::commandArgs(argc, argv);
  Bench b;
  b.dut = new Vtv_loop;
  b.dut->rst_n = 0;
  b.dut->clk = 0;
  b.dut->eval();
  for (int k = 0; k < 4; k++) b.tick();
  b.dut->rst_n = 1;

  // Reset in mid-traffic first, then the real run from a fresh reset
  auto reset_in_traffic = [&](std::vector<Layer> batch) {
    b.layers = batch;
    b.start_batch();
    b.build();
    for (int k = 0; k < 400; k++) b.step();
    b.layers.clear();
    b.pass_plan.clear();
    b.pass_open.clear();
    b.expect.clear();
    b.term_pos = 0;
    b.next_cfg = 0;
    b.lcfg_gap = 0;
    b.producer_layer = -1;
    b.pulses = 0;
    b.stream_reports = 0;
    b.checks.clear();
    b.dut->rst_n = 0;
    b.dut->sched_lcfg_valid = 0;
    b.dut->wdec_term_valid = 0;
    b.dut->wdec_check_valid = 0;
    b.dut->eval();
    for (int k = 0; k < 3; k++) b.tick();
    b.dut->rst_n = 1;
    b.was_stalled = false;
    b.start_batch();
    b.zf_next = 0;
  };
  {
    std::vector<Layer> batch;
    for (int k = 0; k < 8; k++) batch.push_back(random_layer());
    reset_in_traffic(batch);
  }

  // Streaming layers go between the full-mode ones at random places, so both
  // modes follow each other in the layer queue
  auto add_streaming = [](std::vector<Layer>& list, int n) {
    for (int k = 0; k < n; k++) {
      Layer L = random_stream_layer();
      list.insert(list.begin() + ring_rnd(0, (int)list.size()), L);
    }
  };

  // Two layers held, skipping off. With the config of layer k handed only
  // after loop_layer_next of layer k - 1, tv_loop never holds a third layer,
  // and every transfer on the config, pass, term and read ports must fall in
  // the same cycle as with the RTL that held one layer ahead. The expected
  // signature is the one that the RTL of commit 953e239 gives under this
  // testbench. The RTL of commit 870a70b, which matched release 1.1 and has
  // no check pulse, gives the same with the check flag on its wdec_term_err
  // and the pulse left out. With three layers held the port timing changed
  // on purpose and no earlier RTL can give it, so the other runs have no
  // signature and rest on the reference checks alone. The run starts from
  // its own seeds, so that the runs before it do not move its stimulus.
  {
    rng.seed(1101);
    stream_rng.seed(1102);
    ring_rng.seed(1103);
    bitmap_rng.seed(1106);
    gru_rng.seed(1107);
    b.check_rng.seed(1104);
    b.noise_rng.seed(1105);
    b.wm_tiles = 0;
    b.wm_all = false;
    b.two_held = true;
    b.tracing = true;
    b.trace_start = b.cycle;
    long traced = 0;
    for (int full = 0; full < 2; full++) {
      b.full_rate = full;
      b.stall_p = full ? 0.0 : 0.1;
      b.ready_p = full ? 1.0 : 0.85;
      b.term_p = full ? 1.0 : 0.9;
      std::vector<Layer> batch;
      for (int k = 0; k < (full ? 30 : 100); k++) batch.push_back(random_layer());
      add_streaming(batch, full ? 20 : 100);
      b.layers = batch;
      b.next_cfg = 0;
      b.pulses = 0;
      b.stream_reports = 0;
      b.producer_layer = -1;
      b.start_batch();
      b.build();
      long cycle0 = b.cycle;
      while ((!b.expect.empty() || b.next_cfg < b.layers.size()) && b.cycle - cycle0 < 1000000) b.step();
      for (int k = 0; k < 20; k++) b.step();
      if (!b.expect.empty() || b.pulses != (int)batch.size() || b.stream_reports != (int)batch.size()) {
        printf("two-held run did not finish: %zu reads outstanding\n", b.expect.size());
        b.errors++;
      }
      traced += (long)batch.size();
    }
    b.two_held = false;
    b.tracing = false;
    b.layers.clear();
    b.next_cfg = 0;
    b.pulses = 0;
    b.stream_reports = 0;
    b.producer_layer = -1;
    b.start_batch();
    b.full_rate = false;
    b.stall_p = 0.1;
    b.ready_p = 0.85;
    b.term_p = 0.9;
    printf("two layers held: %ld layers in %ld cycles, port trace %016llx\n", traced, b.cycle - b.trace_start,
           (unsigned long long)b.trace);
    if (b.trace != 0x51cf66127d955d18ull) {
      printf("port trace differs from the RTL that held one layer ahead\n");
      b.errors++;
    }
  }

  int count = 300;
  for (int k = 0; k < count; k++) b.layers.push_back(random_layer());
  add_streaming(b.layers, 300);
  // Directed corners up front: 5x5 pad 4 stride 2 on both axes, tail lanes, one-row sub-planes
  auto directed = [&](Kind kind, int ly0, int lx0, int in_ly, int in_lx, int kh, int kw, int sy2, int sx2,
                      int pad_y, int pad_x, int in_ch, int out_ch) {
    Layer L{};
    L.kind = kind;
    L.ly0 = ly0;
    L.lx0 = lx0;
    L.rows = 40 >> ly0;
    L.pitch_log2 = 6 - lx0;
    L.pitch = 1 << L.pitch_log2;
    L.sub_bytes = L.rows * L.pitch;
    L.sub_words = (L.sub_bytes + 63) / 64;
    L.in_ly = in_ly;
    L.in_lx = in_lx;
    L.out_ly = in_ly - sy2;
    L.out_lx = in_lx - sx2;
    L.kh = kh;
    L.kw = kw;
    L.sy2 = sy2;
    L.sx2 = sx2;
    L.pad_y = pad_y;
    L.pad_x = pad_x;
    L.in_ch = in_ch;
    L.out_ch = out_ch;
    L.in_pw = (1 << (in_ly + in_lx)) * L.sub_words;
    L.out_pw = (1 << (L.out_ly + L.out_lx)) * L.sub_words;
    if (kind == GAPOOL) L.out_pw = (out_ch + 63) / 64;
    L.w_offset = 1000;
    L.in_buf = 1;
    b.layers.insert(b.layers.begin(), L);
  };
  directed(CONV, 1, 2, 1, 2, 5, 5, 1, 1, 4, 4, 3, 4);
  directed(DWCONV, 3, 0, 3, 0, 3, 3, 1, 0, 1, 1, 4, 4);
  directed(CONV, 3, 3, 3, 3, 5, 3, 1, 1, 2, 1, 2, 3);
  directed(AVGPOOL, 3, 3, 2, 2, 3, 3, 0, 1, 1, 1, 2, 2);
  directed(GAPOOL, 3, 3, 3, 3, 1, 1, 0, 0, 0, 0, 3, 3);
  directed(CONV, 0, 0, 0, 0, 3, 3, 0, 0, 1, 1, 1, 2);

  // Streaming corners: five-row lines with a 5x5 stride-2 kernel, forty-row
  // lines at 256 channels, a TPOOL that wraps the ring with most steps before
  // the start, and the smallest TPOOL ring
  auto directed_stream = [&](Kind kind, int ly0, int in_ly, int kh, int kw, int sy2, int pad_y, int ch, int live) {
    Layer L{};
    L.stream = true;
    L.kind = kind;
    L.ly0 = ly0;
    L.rows = 40 >> ly0;
    L.pitch_log2 = 6;
    L.pitch = 64;
    L.sub_bytes = L.rows * 64;
    L.sub_words = L.rows;
    L.in_ly = in_ly;
    L.out_ly = in_ly - sy2;
    L.kh = kh;
    L.kw = kw;
    L.sy2 = sy2;
    L.pad_y = pad_y;
    L.pad_x = kw - 1;
    L.in_ch = L.out_ch = ch;
    L.in_vector = kind == TPOOL || kind == FC;
    L.in_pw = L.in_vector ? (ch + 63) / 64 : 1 << in_ly;
    L.out_pw = (kind == GAPOOL || L.in_vector) ? (ch + 63) / 64 : 1 << L.out_ly;
    L.w_offset = 2000;
    L.w_bytes = 100;
    for (int k = 0; k < 5; k++) L.tap_base[k] = 100 * k + 37;
    L.tap_live = live;
    L.in_buf = 0;
    L.in_base = 700;
    b.layers.insert(b.layers.begin(), L);
    return &b.layers.front();
  };
  directed_stream(CONV, 3, 3, 5, 5, 1, 4, 7, 0x1e);
  directed_stream(DWCONV, 0, 0, 3, 3, 0, 1, 256, 0x6);
  directed_stream(AVGPOOL, 2, 2, 3, 2, 1, 1, 5, 0x3);
  directed_stream(GAPOOL, 3, 3, 1, 1, 0, 0, 256, 0);
  directed_stream(FC, 1, 0, 1, 1, 0, 0, 200, 0);
  {
    Layer* L = directed_stream(TPOOL, 1, 0, 1, 1, 0, 0, 200, 0);
    L->ring_depth = 64;
    L->ring_words = 4;
    L->ring_base = 600;
    L->ring_slot = 3;
    L->ring_steps = 10;
    L->tpool_n = 64;
    L->ring_top = (600 + 63 * 4) % 1024;
    L->in_base = 600 + 3 * 4;
  }
  {
    Layer* L = directed_stream(TPOOL, 1, 0, 1, 1, 0, 0, 256, 0);
    L->ring_depth = 1;
    L->ring_words = 4;
    L->ring_base = 764;
    L->ring_steps = 1;
    L->tpool_n = 1;
    L->ring_top = 764;
    L->in_base = 764;
  }
  b.build();

  long limit = 3000000;
  std::vector<Layer> full_batch;
  std::mt19937_64 full_rng, full_stream_rng;
  while ((!b.expect.empty() || b.next_cfg < b.layers.size()) && b.cycle < limit) b.step();
  for (int k = 0; k < 20; k++) b.step();
  if (!b.expect.empty()) {
    printf("timeout with %zu reads outstanding\n", b.expect.size());
    b.errors++;
  }
  if (b.pulses != (int)b.layers.size()) {
    printf("%d loop_layer_next pulses for %zu layers\n", b.pulses, b.layers.size());
    b.errors++;
  }
  if (b.stream_reports != (int)b.layers.size()) {
    printf("%d stream reports for %zu layers\n", b.stream_reports, b.layers.size());
    b.errors++;
  }
  auto check_builder_pulses = [&](const char* run) {
    if (b.mb_pulses != (int)b.layers.size()) {
      printf("%d loop_mb_layer_next pulses for %zu layers in the %s run\n", b.mb_pulses, b.layers.size(), run);
      b.errors++;
    }
  };
  check_builder_pulses("main");
  // Full rate: no stall, act always ready, producer finished, terms back to back
  {
    b.stall_p = 0.0;
    b.ready_p = 1.0;
    b.term_p = 1.0;
    b.full_rate = true;
    size_t first = b.layers.size();
    for (int k = 0; k < 30; k++) b.layers.push_back(random_layer());
    std::vector<Layer> batch(b.layers.begin() + first, b.layers.end());
    add_streaming(batch, 20);
    b.layers.resize(first);
    std::vector<Layer> all = b.layers;
    all.insert(all.end(), batch.begin(), batch.end());
    b.layers = batch;
    b.next_cfg = 0;
    b.pulses = 0;
    b.stream_reports = 0;
    b.start_batch();
    full_batch = batch;
    full_rng = rng;
    full_stream_rng = stream_rng;
    b.log_gaps = true;
    b.build();
    long reads0 = b.reads, cycle0 = b.cycle;
    while ((!b.expect.empty() || b.next_cfg < b.layers.size()) && b.cycle < limit) b.step();
    long n = b.reads - reads0, c = b.cycle - cycle0;
    b.log_gaps = false;
    printf("full rate: %ld reads in %ld cycles (%.3f reads per cycle)\n", n, c, (double)n / c);
    check_builder_pulses("full-rate");
    if (b.pulses != (int)batch.size()) {
      printf("%d loop_layer_next pulses for %zu layers at full rate\n", b.pulses, batch.size());
      b.errors++;
    }
    if (b.stream_reports != (int)batch.size()) {
      printf("%d stream reports for %zu layers at full rate\n", b.stream_reports, batch.size());
      b.errors++;
    }
    b.layers = all;
  }
  // Scheduler order: the next config only after the stream report of the one
  // before, so a report that waited for a later layer would hang here
  {
    b.stall_p = 0.1;
    b.ready_p = 0.85;
    b.term_p = 0.9;
    b.full_rate = false;
    b.sched_order = true;
    std::vector<Layer> all = b.layers;
    std::vector<Layer> batch;
    for (int k = 0; k < 80; k++) batch.push_back(random_layer());
    add_streaming(batch, 40);
    b.layers = batch;
    b.next_cfg = 0;
    b.pulses = 0;
    b.stream_reports = 0;
    b.producer_layer = -1;
    b.start_batch();
    b.build();
    long cycle0 = b.cycle;
    while ((!b.expect.empty() || b.next_cfg < b.layers.size()) && b.cycle - cycle0 < limit) b.step();
    for (int k = 0; k < 20; k++) b.step();
    int reported[KINDS][2] = {{0}};
    for (auto& L : b.layers) reported[L.kind][L.conv() && L.stream_err]++;
    printf("scheduler order: %d stream reports for %zu layers in %ld cycles", b.stream_reports, batch.size(),
           b.cycle - cycle0);
    for (int k = 0; k < KINDS; k++) printf(", %s %d+%d", kind_name[k], reported[k][0], reported[k][1]);
    printf(" (clean+err)\n");
    if (!b.expect.empty() || b.stream_reports != (int)batch.size() || b.pulses != (int)batch.size()) {
      printf("scheduler order did not finish\n");
      b.errors++;
    }
    check_builder_pulses("scheduler order");
    b.sched_order = false;
    all.insert(all.end(), batch.begin(), batch.end());
    b.layers = all;
  }
  int by_kind[2][KINDS] = {{0}};
  for (auto& L : b.layers) by_kind[L.stream][L.kind]++;
  for (int mode = 0; mode < 2; mode++) {
    printf("%s layers:", mode ? "streaming" : "full-mode");
    for (int k = 0; k < KINDS; k++) printf(" %s %d", kind_name[k], by_kind[mode][k]);
    printf("\n");
  }
  printf("%zu layers, %ld reads, %ld stall cycles, %ld cycles\n", b.layers.size(), b.reads, b.stall_cycles, b.cycle);

  // Skipping on. Planes and vectors lie inside their buffer, as tv_sched
  // places them, because a flag window does not wrap.
  b.skip = true;
  b.stall_p = 0.1;
  b.ready_p = 0.85;
  b.term_p = 0.9;
  auto mask_layer = [&](Layer L) {
    static const int modes[] = {0, 1, 2, 2, 3, 3};
    if (L.kind == FC || L.kind == GRU) {
      L.in_base = b.mask_rng() % (769 - (L.in_ch + 63) / 64);
    } else if (!L.stream) {
      L.in_base = b.mask_rng() % (769 - L.in_ch * L.in_pw);
    }
    L.zero_mode = modes[b.mask_rng() % 6];
    return L;
  };
  auto run_batch = [&](const std::vector<Layer>& batch, const char* run) {
    b.layers = batch;
    b.next_cfg = 0;
    b.pulses = 0;
    b.stream_reports = 0;
    b.producer_layer = -1;
    b.start_batch();
    b.build();
    long cycle0 = b.cycle;
    while ((!b.expect.empty() || b.next_cfg < b.layers.size()) && b.cycle - cycle0 < limit) b.step();
    for (int k = 0; k < 20; k++) b.step();
    if (!b.expect.empty() || b.pulses != (int)batch.size() || b.stream_reports != (int)batch.size()) {
      printf("%s run did not finish: %zu reads outstanding\n", run, b.expect.size());
      b.errors++;
    }
    check_builder_pulses(run);
    return b.cycle - cycle0;
  };
  {
    std::vector<Layer> batch;
    for (int k = 0; k < 8; k++) batch.push_back(mask_layer(random_layer()));
    reset_in_traffic(batch);
  }

  // Directed corners: planes of one and two tiles, stride 2 at level (1, 1),
  // 64-word planes whose last runs spill past word 63, taps wholly in the
  // padding, and maps with every word zero or none
  auto plane = [](Kind kind, int ly0, int lx0, int in_ly, int in_lx, int kh, int kw, int sy2, int sx2, int pad_y,
                  int pad_x, int in_ch, int out_ch, int mode) {
    Layer L{};
    L.kind = kind;
    L.ly0 = ly0;
    L.lx0 = lx0;
    L.rows = 40 >> ly0;
    L.pitch_log2 = 6 - lx0;
    L.pitch = 1 << L.pitch_log2;
    L.sub_bytes = L.rows * L.pitch;
    L.sub_words = (L.sub_bytes + 63) / 64;
    L.in_ly = in_ly;
    L.in_lx = in_lx;
    L.out_ly = in_ly - sy2;
    L.out_lx = in_lx - sx2;
    L.kh = kh;
    L.kw = kw;
    L.sy2 = sy2;
    L.sx2 = sx2;
    L.pad_y = pad_y;
    L.pad_x = pad_x;
    L.in_ch = in_ch;
    L.out_ch = out_ch;
    L.in_pw = (1 << (in_ly + in_lx)) * L.sub_words;
    L.out_pw = (1 << (L.out_ly + L.out_lx)) * L.sub_words;
    if (kind == FC) {
      L.in_vector = true;
      L.in_pw = (in_ch + 63) / 64;
      L.out_pw = (out_ch + 63) / 64;
    }
    L.w_offset = 3000;
    L.w_bytes = 200;
    L.in_buf = in_ch & 1;
    L.zero_mode = mode;
    return L;
  };
  std::vector<Layer> corners = {
      plane(CONV, 3, 3, 0, 0, 3, 3, 0, 0, 1, 1, 5, 3, 2),
      plane(DWCONV, 3, 2, 0, 0, 3, 3, 0, 0, 1, 1, 7, 7, 3),
      plane(CONV, 1, 1, 1, 1, 3, 3, 1, 1, 1, 1, 8, 16, 2),
      plane(DWCONV, 1, 1, 1, 1, 5, 5, 1, 1, 4, 4, 6, 6, 3),
      plane(CONV, 3, 2, 3, 2, 1, 5, 0, 0, 0, 0, 4, 4, 2),
      plane(DWCONV, 2, 3, 2, 3, 3, 5, 0, 1, 1, 2, 5, 5, 3),
      plane(CONV, 0, 0, 0, 0, 1, 1, 0, 0, 4, 4, 3, 2, 3),
      plane(CONV, 3, 3, 3, 3, 1, 1, 1, 1, 4, 4, 2, 2, 2),
      plane(DWCONV, 2, 1, 2, 1, 3, 3, 0, 0, 1, 1, 9, 9, 1),
      plane(PWCONV, 1, 1, 1, 1, 1, 1, 0, 0, 0, 0, 19, 7, 0),
      plane(FC, 0, 0, 0, 0, 1, 1, 0, 0, 0, 0, 256, 12, 1),
      plane(FC, 0, 0, 0, 0, 1, 1, 0, 0, 0, 0, 65, 70, 3),
      plane(FC, 0, 0, 0, 0, 1, 1, 0, 0, 0, 0, 1, 1, 2),
      plane(FC, 0, 0, 0, 0, 1, 1, 0, 0, 0, 0, 200, 12, 0),
  };
  {
    std::vector<Layer> batch;
    for (auto& L : corners) {
      Layer M = mask_layer(L);
      M.zero_mode = L.zero_mode;
      batch.push_back(M);
    }
    for (int k = 0; k < 200; k++) batch.push_back(mask_layer(random_layer()));
    std::vector<Layer> streams;
    add_streaming(streams, 80);
    for (auto& L : stream_corners()) streams.push_back(L);
    while (streams.size() < 160) {
      Layer L = random_stream_layer();
      if (!L.conv()) continue;
      L.in_bitmap = true;
      streams.push_back(L);
    }
    for (auto& L : streams) batch.insert(batch.begin() + corners.size() + ring_rnd(0, 200), mask_layer(L));
    int stream_layers = 0, bitmap_layers = 0;
    for (auto& L : batch) {
      stream_layers += L.stream;
      bitmap_layers += L.stream && L.conv() && L.in_bitmap;
    }
    long cycles = run_batch(batch, "skipping");
    long partial = b.masks - b.masks_live - b.masks_all_dead - b.vector_all_dead;
    printf("skipping: %zu layers in %ld cycles, %ld masks (%ld with no dead input, %ld with every input dead, %ld "
           "partly dead, %ld FC masks all dead), %ld empty word sets, %ld sets with word 63 of a 64-word plane\n",
           batch.size(), cycles, b.masks, b.masks_live, b.masks_all_dead, partial, b.vector_all_dead,
           b.masks_empty_set, b.masks_top_word);
    printf("skipping: %ld flag window reads, %ld at the builder watermark, %ld byte-zero reads\n", b.flag_reads,
           b.flag_waits, b.zb_reads);
    printf("skipping: %d streaming layers, %d convolutions with bitmap words\n", stream_layers, bitmap_layers);
    printf("skipping: %ld streaming masks (%ld with a dead channel, %ld with none, %ld all dead), %ld of layer 0, "
           "%ld with no live column, %ld with the newest column not live, %ld passes of streaming convolutions without bitmaps\n",
           b.stream_masks, b.stream_masks_dead, b.stream_masks_live, b.stream_masks_all, b.stream_first,
           b.stream_no_live, b.stream_newest_off, b.plain_stream);
    printf("skipping: %ld bitmap reads, %ld before the barrier, %ld late requests, %ld taken before the barrier "
           "and %ld after it, %ld partial late masks, final late mask %.1f cycles after the barrier on average\n",
           b.bitmap_reads, b.stream_late_reads, b.late_requests, b.late_before_barrier, b.late_after_barrier,
           b.late_partials,
           (double)b.stream_wait_sum / std::max(1L, b.stream_waits));
    if (!b.masks_live || !b.masks_all_dead || !partial || !b.vector_all_dead || !b.masks_empty_set ||
        !b.masks_top_word || !b.flag_waits || !b.zb_reads || !b.stream_masks_dead || !b.stream_masks_live ||
        !b.stream_masks_all || !b.stream_first || !b.stream_no_live || !b.stream_newest_off || !b.plain_stream ||
        !b.bitmap_reads || !b.stream_late_reads || !b.late_before_barrier || !b.late_after_barrier ||
        !b.late_partials) {
      printf("skipping run missed a corner\n");
      b.errors++;
    }
  }

  // The full-rate batch again with skipping on and nothing dead, with the
  // same terms and config gaps
  {
    b.stall_p = 0.0;
    b.ready_p = 1.0;
    b.term_p = 1.0;
    b.full_rate = true;
    b.nothing_dead = true;
    b.replay_gaps = true;
    b.gap_pos = 0;
    rng = full_rng;
    stream_rng = full_stream_rng;
    long reads0 = b.reads;
    long c = run_batch(full_batch, "full-rate skipping");
    long n = b.reads - reads0;
    printf("full rate, skipping on: %ld reads in %ld cycles (%.3f reads per cycle)\n", n, c, (double)n / c);
    printf("full rate, skipping on: %ld masks built in %.1f cycles on average, against %.1f allowed\n", b.mask_gaps,
           b.mask_gap_sum / std::max(1L, b.mask_gaps), b.mask_bound_sum / std::max(1L, b.mask_gaps));
    if (!b.mask_gaps || b.mask_gap_over) {
      printf("%ld masks took longer than KH * KW + IN_CH + 8 cycles\n", b.mask_gap_over);
      b.errors++;
    }
  }

  // Layer chains with skipping on, configs handed at once and four pass
  // records in the model of tv_wdec, so that tv_loop often holds three
  // layers and sends early requests
  {
    b.stall_p = 0.1;
    b.ready_p = 0.85;
    b.term_p = 0.9;
    b.full_rate = false;
    b.nothing_dead = false;
    b.replay_gaps = false;
    b.quick_configs = true;
    b.records = 4;
    std::vector<Layer> batch = layer_chains(120);
    long early0 = b.early_requests, late0 = b.late_requests;
    long cycles = run_batch(batch, "chain");
    int one_segment = 0;
    for (auto& L : batch) one_segment += L.conv() && L.in_bitmap && L.out_pw == 1;
    printf("chains: %zu layers in %ld cycles, %d one-segment convolutions with bitmap words, %ld late requests at "
           "the builder's begin and %ld early\n", batch.size(), cycles, one_segment, b.late_requests - late0,
           b.early_requests - early0);
    b.quick_configs = false;
    b.records = 2;
  }

  // GRU and INT8 dense layers among random layers of every other kind,
  // with skipping off and on, at random and at full rate
  {
    auto gru_batch = [&](bool masks) {
      std::vector<Layer> batch;
      for (int k = 0; k < 40; k++) batch.push_back(random_layer());
      add_streaming(batch, 20);
      for (int k = 0; k < 60; k++) {
        Layer L = gru_chance(0.7) ? random_gru_layer() : random_w8_fc();
        batch.insert(batch.begin() + gru_rnd(0, (int)batch.size()), L);
      }
      if (masks)
        for (auto& L : batch) L = mask_layer(L);
      return batch;
    };
    auto timing = [&](bool full) {
      b.full_rate = full;
      b.stall_p = full ? 0.0 : 0.1;
      b.ready_p = full ? 1.0 : 0.85;
      b.term_p = full ? 1.0 : 0.9;
    };
    // At full rate the reads of an INT8 FC layer, and those of a GRU layer
    // from its first R term on, follow each other with no gap
    auto gaps = [&](const char* run, bool from_gate) {
      int layers = 0, gapped = 0;
      long worst = 0;
      for (size_t k = 0; k < b.layers.size(); k++) {
        const Layer& L = b.layers[k];
        if (L.kind != GRU && !(L.kind == FC && L.w8)) continue;
        long start = L.kind == GRU && from_gate ? b.gate_read[k] : b.first_read[k];
        long reads = b.read_count[k] - (L.kind == GRU && from_gate ? 2 : 0);
        long extra = b.last_read[k] - start + 1 - reads;
        layers++;
        worst = std::max(worst, extra);
        if (extra != 0) gapped++;
      }
      printf("%s: %d GRU and INT8 FC layers, %d with a gap in their reads (worst %ld cycles)\n", run, layers, gapped,
             worst);
      if (gapped || !layers) b.errors++;
    };
    b.nothing_dead = false;
    b.replay_gaps = false;
    b.skip = false;
    timing(false);
    run_batch(gru_batch(false), "gru, skipping off");
    timing(true);
    run_batch(gru_batch(false), "gru full rate, skipping off");
    gaps("gru full rate, skipping off", false);
    b.skip = true;
    timing(false);
    run_batch(gru_batch(true), "gru, skipping on");
    timing(true);
    run_batch(gru_batch(true), "gru full rate, skipping on");
    gaps("gru full rate, skipping on", true);
    printf("gru: %ld/%ld/%ld/%ld requests R/Z/NH/NX, %ld INT8 FC requests, %ld GRU reads, %ld h reads, %ld of them "
           "before the stream start, %ld state reads before the start\n",
           b.gru_requests[0], b.gru_requests[1], b.gru_requests[2], b.gru_requests[3], b.w8_requests, b.gru_reads,
           b.gru_h_reads, b.gru_h_masked, b.gru_state_masked);
    printf("gru: %ld masked requests, %ld with a dead x element, %ld with a dead h element, %ld with every h "
           "element dead, %ld byte-zero reads\n",
           b.gru_masks, b.gru_masks_x_dead, b.gru_masks_h_dead, b.gru_masks_h_all, b.gru_zb_reads);
    printf("gru: %ld R requests timed against the barrier\n", b.gru_rise_checks);
    if (!b.gru_requests[0] || b.gru_requests[0] != b.gru_requests[3] || !b.w8_requests || !b.gru_h_masked ||
        !b.gru_state_masked || !b.gru_masks_x_dead || !b.gru_masks_h_dead || !b.gru_masks_h_all ||
        !b.gru_zb_reads || !b.gru_rise_checks) {
      printf("gru runs missed a corner\n");
      b.errors++;
    }
  }
  printf("stream reports: %ld checks, %ld in the cycle after the take, %ld 20 cycles or more after it, %ld reports "
         "of the layer ahead, %ld held back behind the layer before, %ld from two layers behind the head\n",
         b.checks_sent, b.checks_earliest, b.checks_long, b.reports_ahead, b.reports_held, b.reports_slot2);
  if (!b.checks_earliest || !b.checks_long || !b.reports_ahead || !b.reports_held || !b.reports_slot2) {
    printf("stream reports missed a corner\n");
    b.errors++;
  }
  printf("three layers: %ld configs and %ld convolution requests taken two layers behind the head, %ld of the "
         "requests behind a pooling head, %ld early requests, %ld of them taken while the layer before owed its "
         "final mask, and %ld final masks held back while an early request was on offer\n",
         b.configs_slot2, b.requests_slot2, b.requests_behind_pool, b.early_requests, b.two_owed, b.early_held);
  if (!b.configs_slot2 || !b.requests_slot2 || !b.requests_behind_pool || !b.early_requests || !b.two_owed ||
      !b.early_held) {
    printf("three-layer runs missed a corner\n");
    b.errors++;
  }
  b.dut->final();
  delete b.dut;
  if (b.errors) {
    printf("%ld errors\nFAIL loop\n", b.errors);
    return 1;
  }
  printf("PASS loop\n");
  return 0;
}
