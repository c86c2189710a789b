// tv_loop unit testbench: random layer geometries against full-plane and ring slot references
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

enum Kind { CONV = 0, DWCONV = 1, PWCONV = 2, AVGPOOL = 3, GAPOOL = 4, FC = 5, TPOOL = 6 };
const int KINDS = 7;
const char* kind_name[] = {"conv", "dw", "pw", "avgpool", "gapool", "fc", "tpool"};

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
  int taps() const { return kh * kw; }
  bool conv() const { return kind == CONV || kind == DWCONV || kind == PWCONV; }
  bool stream_err = false;  // error flag of the first pass's end token
  int passes() const { return conv() ? out_pw : kind == FC ? 1 : 0; }
};

struct Item {
  // What the reference expects for one read
  int layer;
  bool eop = false, err = false, neg = false, first = false, last = false, dense = false;
  int shift = 0, oc = 0, ic = 0, tap = 0, empty = 0, tile = 0, word = 0;
  uint64_t lane_nz = 0, lane_neg = 0, lane_shift[2] = {0, 0};
};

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

uint64_t bits(const uint32_t* w, int lsb, int width) {
  uint64_t v = 0;
  for (int k = 0; k < width; k++) v |= (uint64_t)((w[(lsb + k) / 32] >> ((lsb + k) % 32)) & 1) << k;
  return v;
}

struct Bench {
  Vtv_loop* dut;
  std::vector<Layer> layers;
  size_t next_cfg = 0;
  // Passes in the order tv_loop must request them, with their terms
  struct Pass {
    int layer, tile;
    std::vector<Item> terms;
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
  // Stream reports: layers reported so far, and when each layer's first end
  // token was taken
  int stream_reports = 0;
  bool sched_order = false;
  std::vector<long> first_eop_cycle;
  std::vector<int> tokens_taken;
  bool held_valid = false;
  uint64_t held_mask = 0;
  int held_word = 0, held_offset = 0;
  bool was_stalled = false;

  void fail(const char* what) {
    if (errors < 12) printf("cycle %ld: %s\n", cycle, what);
    errors++;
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
    tokens_taken.assign(layers.size(), 0);
    for (size_t li = 0; li < layers.size(); li++) {
      Layer& L = layers[li];
      L.stream_err = L.conv() && stream_chance();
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
            it.err = stream_chance();  // meaningless on a term, must be ignored
            if (L.kind == FC) {
              it.dense = true;
              it.oc = rnd(0, (L.out_ch - 1) / 64);
              it.ic = rnd(0, L.in_ch - 1);
              it.lane_nz = rng();
              it.lane_neg = rng();
              it.lane_shift[0] = rng();
              it.lane_shift[1] = rng();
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
          // Every pass of a stream fails alike in tv_wdec, but only the first
          // one may count, so later passes carry a random flag here
          e.err = t == 0 ? L.stream_err : L.kind != FC && stream_chance();
          p.terms.push_back(e);
          for (auto& it : p.terms) expect.push_back(it);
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

  int lcfg_gap = 0;

  // The config bus drops for a cycle or more after every transfer
  void drive_lcfg() {
    if (lcfg_gap > 0) {
      lcfg_gap--;
      dut->sched_lcfg_valid = 0;
      return;
    }
    if (next_cfg >= layers.size() || (sched_order && stream_reports < (int)next_cfg)) {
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
  }

  void drive_term() {
    dut->wdec_term_valid = 0;
    if (pass_open.empty() || !chance(term_p)) return;
    const Item& it = pass_open.front().terms[term_pos];
    dut->wdec_term_valid = 1;
    dut->wdec_term_eop = it.eop;
    dut->wdec_term_err = it.err;
    dut->wdec_term_neg = it.neg;
    dut->wdec_term_shift = it.shift;
    dut->wdec_term_first = it.first;
    dut->wdec_term_last = it.last;
    dut->wdec_term_oc = it.oc;
    dut->wdec_term_ic = it.ic;
    dut->wdec_term_tap = it.tap;
    dut->wdec_term_empty = it.empty;
    dut->wdec_term_dense = it.dense;
    dut->wdec_term_lane_nz = it.lane_nz;
    dut->wdec_term_lane_neg = it.lane_neg;
    for (int k = 0; k < 4; k++) dut->wdec_term_lane_shift[k] = (uint32_t)(it.lane_shift[k / 2] >> (32 * (k % 2)));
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
          bits(tag, 162, 64) != it.lane_shift[0] || bits(tag, 226, 64) != it.lane_shift[1])
        bad("tag lanes", 0, 1);
    } else if (it.first && (int)bits(tag, 24, 9) != it.empty) {
      bad("tag empty", bits(tag, 24, 9), it.empty);
    }
    if (dut->loop_rd_buf != L.in_buf) bad("buffer", dut->loop_rd_buf, L.in_buf);
    // Words count modulo 1024, so byte addresses compare modulo 2^16
    long word = dut->loop_rd_word;
    long byte = word * 64 + dut->loop_rd_offset;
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

  // One report per layer in layer order. A convolution reports in the cycle
  // after its first end token is taken, with that token's flag. The other
  // kinds report a clean stream, an FC layer no later than that cycle.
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
    if (L.conv() && first_eop_cycle[k] != cycle - 1) {
      snprintf(msg, sizeof msg, "layer %d (%s) stream report at cycle %ld, first end token taken at %ld", k,
               kind_name[L.kind], cycle, first_eop_cycle[k]);
      fail(msg);
    }
    if (L.kind == FC && first_eop_cycle[k] >= 0 && first_eop_cycle[k] < cycle - 1) {
      snprintf(msg, sizeof msg, "layer %d (fc) stream report after its end token", k);
      fail(msg);
    }
  }

  void step() {
    drive_lcfg();
    drive_term();
    drive_watermark();
    bool stall = chance(stall_p);
    dut->col_stall = stall;
    dut->act_rd_ready = !stall && chance(ready_p);
    dut->wdec_pass_ready = pass_open.size() < 2 && (full_rate || chance(0.8));
    dut->eval();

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

    if (dut->sched_lcfg_valid && dut->loop_lcfg_ready) {
      next_cfg++;
      lcfg_gap = rnd(1, 3);
    }
    if (dut->loop_pass_valid && dut->wdec_pass_ready) {
      if (pass_plan.empty()) {
        fail("unexpected pass request");
      } else {
        Pass p = pass_plan.front();
        pass_plan.pop_front();
        const Layer& L = layers[p.layer];
        if (dut->loop_pass_kind != L.kind || dut->loop_pass_w_offset != L.w_offset ||
            dut->loop_pass_w_bytes != L.w_bytes ||
            dut->loop_pass_taps != L.taps() || dut->loop_pass_in_ch != L.in_ch ||
            dut->loop_pass_out_ch != L.out_ch)
          fail("pass request fields");
        pass_open.push_back(p);
      }
    }
    check_stream_report();
    if (dut->wdec_term_valid && dut->loop_term_ready) {
      const Pass& p = pass_open.front();
      if (p.terms[term_pos].eop && tokens_taken[p.layer]++ == 0) first_eop_cycle[p.layer] = cycle;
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
    // The next read on the port must be the first of the new layer
    if (dut->loop_layer_next) {
      pulses++;
      if (expect.empty() || expect.front().layer != pulses - 1) fail("loop_layer_next out of step with the reads");
    }
    tick();
  }
};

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
  {
    for (int k = 0; k < 8; k++) b.layers.push_back(random_layer());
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
    b.dut->rst_n = 0;
    b.dut->sched_lcfg_valid = 0;
    b.dut->wdec_term_valid = 0;
    b.dut->eval();
    for (int k = 0; k < 3; k++) b.tick();
    b.dut->rst_n = 1;
    b.was_stalled = false;
  }

  // Streaming layers go between the full-mode ones at random places, so both
  // modes follow each other in the layer queue
  auto add_streaming = [](std::vector<Layer>& list, int n) {
    for (int k = 0; k < n; k++) {
      Layer L = random_stream_layer();
      list.insert(list.begin() + ring_rnd(0, (int)list.size()), L);
    }
  };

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
    b.build();
    long reads0 = b.reads, cycle0 = b.cycle;
    while ((!b.expect.empty() || b.next_cfg < b.layers.size()) && b.cycle < limit) b.step();
    long n = b.reads - reads0, c = b.cycle - cycle0;
    printf("full rate: %ld reads in %ld cycles (%.3f reads per cycle)\n", n, c, (double)n / c);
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
  b.dut->final();
  delete b.dut;
  if (b.errors) {
    printf("%ld errors\nFAIL loop\n", b.errors);
    return 1;
  }
  printf("PASS loop\n");
  return 0;
}
