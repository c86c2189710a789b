// tv_col with tv_post: term streams in, words, pulses and logits out, checked
// against a reference computed here from dense weights and activations
#include <array>
#include <bitset>
#include <cmath>
#include <cstdint>
#include <cstdio>
#include <cstring>
#include <algorithm>
#include <deque>
#include <memory>
#include <random>
#include <string>
#include <vector>

#include "Vtb_colpost.h"
#include "tvm_eng.h"
#include "verilated.h"

namespace {

constexpr int kLanes = 64;
constexpr int kImageBytes = 32768;
constexpr int kTagWords = 12;

enum Kind {
  kConv = 0,
  kDwconv = 1,
  kPwconv = 2,
  kAvgpool = 3,
  kGapool = 4,
  kFc = 5,
  kTpool = 6,
  kGru = 7
};
enum Clamp { kNone = 0, kRelu = 1, kRelu6 = 2, kGate = 3 };

// GRU passes in engine order, as carried in the tile field
enum GruPass { kPassState = 0, kPassR = 1, kPassZ = 2, kPassNh = 3, kPassNx = 4 };

// Gate values of a directed GRU unit: saturation, the table index edges,
// symmetric pairs, the h - n extremes, or anything in range
enum GateCase {
  kGateRandom,
  kGateSaturate,
  kGateIndexZero,
  kGateIndexTop,
  kGateIndexClamp,
  kGateSymmetric,
  kGateMixHigh,
  kGateMixLow,
  kGateCases
};

// Non-adjacent form of an INT8 weight, written here from its definition:
// digit k of bit k in {-1, 0, +1}, no two adjacent ones
std::array<int, 8> naf8(int w) {
  std::array<int, 8> d{};
  int n = w;
  for (int k = 0; k < 8; ++k) {
    if (n & 1) {
      d[k] = (n & 3) == 1 ? 1 : -1;
      n -= d[k];
    }
    n /= 2;
  }
  if (n != 0) {
    fprintf(stderr, "weight %d needs more than 8 digits\n", w);
    std::abort();
  }
  return d;
}

struct Record {
  int32_t bias;
  uint32_t mult;
  int shift;
};

struct Item {
  bool eop = false;
  bool neg = false;
  int shift = 0;
  bool first = false;
  bool last = false;
  int oc = 0;
  int tile = 0;
  int empty = 0;
  bool dense = false;
  uint64_t lane_nz = 0;
  uint64_t lane_neg = 0;
  uint8_t lane_shift[kLanes] = {};
  int8_t act[kLanes] = {};
  int layer = 0;
};

struct Write {
  int buf;
  int word;
  std::array<uint8_t, kLanes> data;
};

struct Logit {
  int cls;
  int8_t value;
  bool last;
};

// Sub-plane geometry: rows, log2 of the pitch in bytes, words per sub-plane
struct SubPlane {
  int rows = 1;
  int pitch_log2 = 6;
  int words = 1;
};

struct Layer {
  std::string name;
  int kind = kConv;
  int clamp = kNone;
  int relu6 = 0;
  int out_ch = 1;
  int p_offset = 0;
  int in_buf = 0;
  int plane_words = 1;
  SubPlane sub;
  bool vector = false;
  bool last = false;
  bool stream = false;
  int base = 0;  // output base word
  bool fast = false;  // no bubbles, slot port always granted, column busy measured
  bool no_stall = false;
  bool barrier = false;
  bool late_config = false;  // handed over only after the previous layer is done
  bool bitmap = false;  // the output ring carries a bitmap word after the step
  bool lines = false;  // streaming plane layer, which sets the step's zero bits
  bool check_passes = false;  // every pass after the first takes out_ch + 1 cycles
  double min_busy = 0;  // column-busy target of a fast layer, in percent
  long max_tail = 0;  // cycles allowed from a fast layer's last term to its layer_done
  long max_span = 0;  // cycles allowed from a fast layer's first term to its last write
  bool slow_port = false;  // slot port granted rarely while the layer drains
  std::bitset<256> step_zero;
  std::vector<Record> rec;
  std::vector<Item> items;
  std::vector<Write> writes;
  std::vector<int> pass_ends;  // writes of this layer done at each tile_done
  std::vector<Logit> logits;
  long terms = 0;
};

// CSD recode of an INT4 weight, larger magnitude first: (negative, shift)
std::vector<std::pair<bool, int>> csd(int w) {
  switch (w) {
    case 0: return {};
    case 1: return {{false, 0}};
    case 2: return {{false, 1}};
    case 3: return {{false, 2}, {true, 0}};
    case 4: return {{false, 2}};
    case 5: return {{false, 2}, {false, 0}};
    case 6: return {{false, 3}, {true, 1}};
    case 7: return {{false, 3}, {true, 0}};
    case -1: return {{true, 0}};
    case -2: return {{true, 1}};
    case -3: return {{true, 2}, {false, 0}};
    case -4: return {{true, 2}};
    case -5: return {{true, 2}, {true, 0}};
    case -6: return {{true, 3}, {false, 1}};
    case -7: return {{true, 3}, {false, 0}};
    case -8: return {{true, 3}};
  }
  fprintf(stderr, "bad weight %d\n", w);
  std::abort();
}

int8_t requant(int64_t acc, const Record &r, int clamp, int relu6) {
  const __int128 v = acc + r.bias;
  const __int128 p = v * static_cast<__int128>(r.mult);
  __int128 q = r.shift == 0 ? p : (p + (static_cast<__int128>(1) << (r.shift - 1))) >> r.shift;
  __int128 lo = -128, hi = 127;
  if (clamp == kRelu) lo = 0;
  if (clamp == kRelu6) {
    lo = 0;
    hi = relu6;
  }
  if (q < lo) q = lo;
  if (q > hi) q = hi;
  return static_cast<int8_t>(static_cast<uint8_t>(static_cast<int64_t>(q)));
}

class Bench {
 public:
  explicit Bench(uint64_t seed) : rng_(seed) { image_.assign(kImageBytes, 0); }

  int rand_int(int lo, int hi) { return lo + static_cast<int>(rng_() % (hi - lo + 1)); }
  bool chance(int percent) { return rand_int(0, 99) < percent; }

  int8_t rand_act() {
    int pick = rand_int(0, 99);
    if (pick < 5) return -128;
    if (pick < 10) return 127;
    if (pick < 20) return 0;
    return static_cast<int8_t>(rng_());
  }

  int rand_weight(int sparsity) {
    if (chance(sparsity)) return 0;
    int pick = rand_int(0, 99);
    if (pick < 10) return -8;
    int w;
    do w = rand_int(-8, 7);
    while (w == 0);
    return w;
  }

  void put_record(const Layer &l, int c) {
    const Record &r = l.rec[c];
    uint64_t word = (static_cast<uint64_t>(r.bias) & 0xffffff) |
                    (static_cast<uint64_t>(r.mult) << 24) |
                    (static_cast<uint64_t>(r.shift) << 56) | ((rng_() & 3ULL) << 62);
    for (int b = 0; b < 8; ++b) image_[l.p_offset + 8 * c + b] = (word >> (8 * b)) & 0xff;
  }

  // Records with a few corner channels
  void make_records(Layer &l, int shift_base) {
    l.rec.resize(l.out_ch);
    for (int c = 0; c < l.out_ch; ++c) {
      Record r;
      r.bias = rand_int(-4096, 4096);
      r.mult = static_cast<uint32_t>(rand_int(1 << 29, 0x7fffffff));
      r.shift = std::max(1, std::min(56, shift_base + rand_int(-3, 3)));
      switch (c % 11) {
        case 3: r.shift = 0; r.mult = rand_int(0, 3); break;
        case 5: r.shift = 63; r.bias = rand_int(-(1 << 23), (1 << 23) - 1); break;
        case 6: r.mult = 0xffffffffu; r.shift = shift_base + 2; break;
        case 7: r.bias = -(1 << 23); r.mult = rand_int(1, 1 << 20); r.shift = rand_int(20, 30); break;
        case 8: r.bias = (1 << 23) - 1; break;
        case 9: r.shift = rand_int(56, 58); r.mult = 0xffffffffu; break;
        case 10: r.bias = rand_int(-300000, -100000); break;
        default: break;
      }
      l.rec[c] = r;
      put_record(l, c);
    }
  }

  int alloc_records(int out_ch) {
    // 8-byte aligned, often not 32-byte aligned
    int offset = next_record_ + 8 * rand_int(0, 3);
    next_record_ = offset + 8 * out_ch + 32;
    if (next_record_ > kImageBytes) std::abort();
    return offset;
  }

  // Output base of the next layer built, and for a streaming layer its line
  // length R0
  void next_layer(int base, bool stream = false, int line_bytes = 0) {
    next_base_ = base;
    next_stream_ = stream;
    next_line_bytes_ = line_bytes;
  }

  // Zero lines of the next plane layer: the bitmap flag, tiles (segments)
  // whose inputs are all zero, and channels with a zero bias or multiplier
  void zero_lines(bool bitmap, std::vector<int> tiles, std::vector<int> bias,
                  std::vector<int> mult) {
    zero_ = ZeroLines{bitmap, std::move(tiles), std::move(bias), std::move(mult)};
  }

  void check_passes(int layer) { layers_.at(layer).check_passes = true; }
  void make_fast(int layer) {
    layers_.at(layer).fast = true;
    layers_.at(layer).barrier = true;
  }
  void min_busy(int layer, double percent) { layers_.at(layer).min_busy = percent; }
  void max_tail(int layer, long cycles) { layers_.at(layer).max_tail = cycles; }
  void max_span(int layer, long cycles) { layers_.at(layer).max_span = cycles; }
  void slow_port(int layer) { layers_.at(layer).slow_port = true; }
  int layer_count() const { return static_cast<int>(layers_.size()); }

  // Takes the settings of next_layer for a new layer
  int take_settings(Layer &l) {
    l.base = next_base_;
    l.stream = next_stream_;
    int line_bytes = next_line_bytes_;
    next_base_ = 0;
    next_stream_ = false;
    next_line_bytes_ = 0;
    return line_bytes;
  }

  void add_item(Layer &l, Item it) {
    it.layer = static_cast<int>(layers_.size());
    if (!it.eop) ++l.terms;
    if (!it.dense) {
      // Lane digits are ignored outside dense mode
      it.lane_nz = rng_();
      it.lane_neg = rng_();
      for (auto &s : it.lane_shift) s = rng_() & 3;
    }
    l.items.push_back(it);
  }

  // Standard, depthwise, pointwise or pooling layer writing planes. With
  // exact_bias the pruned channels get MULT 1 and SHIFT 0, so their words
  // must carry the bias itself and an accumulator off by one shows.
  void plane_layer(const std::string &name, int kind, int out_ch, int tiles, int filter,
                   int sparsity, int clamp, const std::vector<int> &pruned, bool fast,
                   int terms_per_weight, SubPlane sub = SubPlane(), bool exact_bias = false) {
    Layer l;
    l.name = name;
    l.kind = kind;
    l.clamp = clamp;
    l.relu6 = rand_int(20, 127);
    l.out_ch = out_ch;
    l.plane_words = tiles;
    l.in_buf = layers_.size() & 1;
    l.fast = fast;
    l.barrier = fast;
    l.no_stall = fast && terms_per_weight == 2;
    l.sub = sub;
    const int line_bytes = take_settings(l);
    if (l.stream) l.sub = SubPlane{line_bytes, 6, line_bytes};
    l.p_offset = alloc_records(out_ch);
    make_records(l, 30);
    if (exact_bias) {
      for (int oc : pruned) {
        int bias = rand_int(1, 120);
        l.rec[oc] = {chance(50) ? -bias : bias, 1, 0};
        put_record(l, oc);
      }
    }
    // Zero lines: a zero bias makes a zero accumulator requantize to 0, and
    // a zero multiplier makes every result 0
    l.bitmap = zero_.bitmap;
    for (int oc : zero_.bias) {
      l.rec[oc].bias = 0;
      put_record(l, oc);
    }
    for (int oc : zero_.mult) {
      l.rec[oc].mult = 0;
      put_record(l, oc);
    }
    const std::vector<int> zero_tiles = zero_.tiles;
    zero_ = ZeroLines();

    std::vector<std::vector<int>> w(out_ch, std::vector<int>(filter));
    for (int oc = 0; oc < out_ch; ++oc) {
      for (int k = 0; k < filter; ++k) {
        if (kind == kAvgpool) {
          w[oc][k] = 1;
        } else if (terms_per_weight == 2) {
          static const int two[] = {3, 5, 6, 7, -3, -5, -6, -7};
          w[oc][k] = k == oc % filter ? two[rand_int(0, 7)] : 0;
        } else if (terms_per_weight == 1) {
          static const int one[] = {1, 2, 4, -1, -2, -4, -8};
          w[oc][k] = chance(sparsity) ? 0 : one[rand_int(0, 6)];
        } else {
          w[oc][k] = rand_weight(sparsity);
        }
      }
    }
    for (int oc : pruned) std::fill(w[oc].begin(), w[oc].end(), 0);

    const int out_buf = 1 - l.in_buf;
    // A streaming layer's slot: line (t, oc) at byte (t * out_ch + oc) * R0
    std::vector<uint8_t> slot;
    size_t slot_words_written = 0;
    std::vector<bool> line_zero;
    for (int t = 0; t < tiles; ++t) {
      std::vector<std::array<int8_t, kLanes>> act(filter);
      const bool silent = std::find(zero_tiles.begin(), zero_tiles.end(), t) != zero_tiles.end();
      for (auto &a : act)
        for (auto &v : a) v = silent ? 0 : rand_act();
      int pending_empty = 0;
      std::vector<std::array<int64_t, kLanes>> acc(out_ch);
      for (int oc = 0; oc < out_ch; ++oc) {
        acc[oc].fill(0);
        std::vector<Item> terms;
        for (int k = 0; k < filter; ++k) {
          for (auto d : csd(w[oc][k])) {
            Item it;
            it.neg = d.first;
            it.shift = d.second;
            it.oc = oc;
            it.tile = t;
            std::memcpy(it.act, act[k].data(), kLanes);
            terms.push_back(it);
          }
          for (int lane = 0; lane < kLanes; ++lane) acc[oc][lane] += w[oc][k] * act[k][lane];
        }
        if (terms.empty()) {
          ++pending_empty;
          continue;
        }
        terms.front().first = true;
        terms.front().empty = pending_empty;
        terms.back().last = true;
        pending_empty = 0;
        for (auto &it : terms) {
          if (!it.first) it.empty = rand_int(0, 511);  // only meaningful on a first term
          add_item(l, it);
        }
      }
      Item eop;
      eop.eop = true;
      eop.tile = t;
      eop.empty = pending_empty;
      add_item(l, eop);
      if (l.stream) {
        // Whole words are written as soon as they are full, the last
        // partial one after the last pass with its tail bytes 0. A channel
        // is zero in the step when every one of its lines is.
        if (t == 0) line_zero.assign(out_ch, true);
        for (int oc = 0; oc < out_ch; ++oc) {
          for (int lane = 0; lane < line_bytes; ++lane) {
            int8_t v = requant(acc[oc][lane], l.rec[oc], l.clamp, l.relu6);
            slot.push_back(v);
            if (v != 0) line_zero[oc] = false;
          }
        }
        size_t words = t == tiles - 1 ? (slot.size() + 63) / 64 : slot.size() / 64;
        for (; slot_words_written < words; ++slot_words_written) {
          Write wr{out_buf, l.base + static_cast<int>(slot_words_written), {}};
          for (int b = 0; b < kLanes; ++b) {
            size_t at = 64 * slot_words_written + b;
            wr.data[b] = at < slot.size() ? slot[at] : 0;
          }
          l.writes.push_back(wr);
        }
        if (t == tiles - 1) {
          l.lines = true;
          for (int oc = 0; oc < out_ch; ++oc) l.step_zero[oc] = line_zero[oc];
          if (l.bitmap) {
            Write wr{out_buf, l.base + static_cast<int>(slot_words_written), {}};
            for (int oc = 0; oc < out_ch; ++oc)
              if (line_zero[oc]) wr.data[oc >> 3] |= 1 << (oc & 7);
            l.writes.push_back(wr);
          }
        }
        l.pass_ends.push_back(static_cast<int>(l.writes.size()));
        continue;
      }
      // The last word of a sub-plane keeps only its used bytes
      int keep = kLanes;
      if (t % sub.words == sub.words - 1) keep = (sub.rows << sub.pitch_log2) - 64 * (sub.words - 1);
      for (int oc = 0; oc < out_ch; ++oc) {
        Write wr{out_buf, l.base + oc * tiles + t, {}};
        for (int lane = 0; lane < kLanes; ++lane)
          wr.data[lane] = lane < keep ? requant(acc[oc][lane], l.rec[oc], l.clamp, l.relu6) : 0;
        l.writes.push_back(wr);
      }
      l.pass_ends.push_back(static_cast<int>(l.writes.size()));
    }
    layers_.push_back(l);
  }

  // Global average pooling: one +1 term per plane word, one bank per channel
  void gap_layer(const std::string &name, int out_ch, int plane_words, int tail_lanes,
                 bool last) {
    Layer l;
    l.name = name;
    l.kind = kGapool;
    l.clamp = rand_int(0, 2);
    l.relu6 = rand_int(20, 127);
    l.out_ch = out_ch;
    l.plane_words = (out_ch + 63) / 64;
    l.vector = true;
    l.last = last;
    l.in_buf = layers_.size() & 1;
    if (take_settings(l) > 0) l.sub = SubPlane{tail_lanes, 6, tail_lanes};
    l.p_offset = alloc_records(out_ch);
    make_records(l, 36);

    std::vector<int8_t> out(out_ch);
    for (int c = 0; c < out_ch; ++c) {
      int64_t sum = 0;
      for (int t = 0; t < plane_words; ++t) {
        Item it;
        it.first = t == 0;
        it.last = t == plane_words - 1;
        it.oc = c;
        it.tile = 0;
        for (int lane = 0; lane < kLanes; ++lane) {
          bool tail = (l.stream || t == plane_words - 1) && lane >= tail_lanes;
          it.act[lane] = tail ? 0 : rand_act();
          sum += it.act[lane];
        }
        add_item(l, it);
      }
      out[c] = requant(sum, l.rec[c], l.clamp, l.relu6);
    }
    Item eop;
    eop.eop = true;
    add_item(l, eop);
    pack_vector(l, out);
    layers_.push_back(l);
  }

  // Fully connected layer in dense mode with a broadcast input
  void fc_layer(const std::string &name, int out_ch, int in_ch, int sparsity, int clamp,
                bool last) {
    Layer l;
    l.name = name;
    l.kind = kFc;
    l.clamp = clamp;
    l.relu6 = rand_int(20, 127);
    l.out_ch = out_ch;
    l.plane_words = (out_ch + 63) / 64;
    l.vector = true;
    l.last = last;
    l.in_buf = layers_.size() & 1;
    take_settings(l);
    l.p_offset = alloc_records(out_ch);
    make_records(l, 30);

    std::vector<int8_t> x(in_ch);
    for (auto &v : x) v = rand_act();
    std::vector<std::vector<int>> w(out_ch, std::vector<int>(in_ch));
    for (auto &row : w)
      for (auto &v : row) v = rand_weight(sparsity);
    std::vector<int8_t> out(out_ch);
    for (int o = 0; o < out_ch; ++o) {
      int64_t acc = 0;
      for (int i = 0; i < in_ch; ++i) acc += w[o][i] * x[i];
      out[o] = requant(acc, l.rec[o], l.clamp, l.relu6);
    }

    const int groups = (out_ch + 63) / 64;
    for (int g = 0; g < groups; ++g) {
      std::vector<Item> terms;
      for (int i = 0; i < in_ch; ++i) {
        std::vector<std::pair<bool, int>> digits[kLanes];
        bool two = false;
        for (int lane = 0; lane < kLanes; ++lane) {
          int o = 64 * g + lane;
          if (o < out_ch) digits[lane] = csd(w[o][i]);
          two |= digits[lane].size() == 2;
        }
        for (int n = 0; n < (two ? 2 : 1); ++n) {
          Item it;
          it.dense = true;
          it.oc = g;
          it.neg = rng_() & 1;
          it.shift = rng_() & 3;
          for (int lane = 0; lane < kLanes; ++lane) {
            it.act[lane] = x[i];
            if (digits[lane].size() > static_cast<size_t>(n)) {
              it.lane_nz |= 1ULL << lane;
              if (digits[lane][n].first) it.lane_neg |= 1ULL << lane;
              it.lane_shift[lane] = digits[lane][n].second;
            } else {
              it.lane_shift[lane] = rng_() & 3;
              if (rng_() & 1) it.lane_neg |= 1ULL << lane;
            }
          }
          terms.push_back(it);
        }
      }
      terms.front().first = true;
      terms.back().last = true;
      for (auto &it : terms) add_item(l, it);
    }
    Item eop;
    eop.eop = true;
    add_item(l, eop);
    pack_vector(l, out);
    layers_.push_back(l);
  }

  // Time pooling: group g sums N vector steps, lane l holding channel
  // 64 g + l, with one synthetic +1 term per step
  void tpool_layer(const std::string &name, int channels, int steps, int clamp, bool last) {
    Layer l;
    l.name = name;
    l.kind = kTpool;
    l.clamp = clamp;
    l.relu6 = rand_int(20, 127);
    l.out_ch = channels;
    l.plane_words = (channels + 63) / 64;
    l.vector = true;
    l.last = last;
    l.in_buf = layers_.size() & 1;
    take_settings(l);
    l.stream = true;
    l.p_offset = alloc_records(channels);
    make_records(l, 33);

    std::vector<int64_t> sum(64 * l.plane_words, 0);
    for (int g = 0; g < l.plane_words; ++g) {
      for (int n = 0; n < steps; ++n) {
        Item it;
        it.first = n == 0;
        it.last = n == steps - 1;
        it.oc = g;
        for (int lane = 0; lane < kLanes; ++lane) {
          int c = 64 * g + lane;
          it.act[lane] = c < channels ? rand_act() : 0;
          sum[c] += it.act[lane];
        }
        add_item(l, it);
      }
    }
    Item eop;
    eop.eop = true;
    add_item(l, eop);
    std::vector<int8_t> out(channels);
    for (int c = 0; c < channels; ++c) out[c] = requant(sum[c], l.rec[c], l.clamp, l.relu6);
    pack_vector(l, out);
    layers_.push_back(l);
  }

  void pack_vector(Layer &l, const std::vector<int8_t> &out) {
    const int out_buf = 1 - l.in_buf;
    for (int g = 0; g < (l.out_ch + 63) / 64; ++g) {
      Write wr{out_buf, l.base + g, {}};
      for (int lane = 0; lane < kLanes; ++lane) {
        int c = 64 * g + lane;
        wr.data[lane] = c < l.out_ch ? static_cast<uint8_t>(out[c]) : 0;
      }
      l.writes.push_back(wr);
    }
    l.pass_ends.push_back(static_cast<int>(l.writes.size()));
    if (l.last)
      for (int c = 0; c < l.out_ch; ++c) l.logits.push_back({c, out[c], c == l.out_ch - 1});
  }

  // Four term cycles of one INT8 element: cycle k carries every lane's digit
  // of bit pair k
  void add_element8(std::vector<Item> &terms, int group, int tile, int8_t input,
                    const std::vector<int> &weights, int lanes_live) {
    for (int k = 0; k < 4; ++k) {
      Item it;
      it.dense = true;
      it.oc = group;
      it.tile = tile;
      it.neg = rng_() & 1;
      it.shift = rng_() & 3;
      for (int lane = 0; lane < kLanes; ++lane) {
        it.act[lane] = lane < lanes_live ? input : 0;
        it.lane_shift[lane] = rng_() & 7;
        if (rng_() & 1) it.lane_neg |= 1ULL << lane;
        if (lane >= static_cast<int>(weights.size())) continue;
        const auto d = naf8(weights[lane]);
        if (d[2 * k] != 0 && d[2 * k + 1] != 0) std::abort();
        const int bit = d[2 * k] != 0 ? 2 * k : (d[2 * k + 1] != 0 ? 2 * k + 1 : -1);
        it.lane_neg &= ~(1ULL << lane);
        if (bit < 0) {
          it.lane_shift[lane] = rng_() & 7;
          continue;
        }
        it.lane_nz |= 1ULL << lane;
        it.lane_shift[lane] = bit;
        if (d[bit] < 0) it.lane_neg |= 1ULL << lane;
      }
      terms.push_back(it);
    }
  }

  int8_t rand_weight8() {
    int pick = rand_int(0, 99);
    if (pick < 8) return -128;
    if (pick < 16) return 127;
    if (pick < 30) return 0;
    return static_cast<int8_t>(rng_());
  }

  // Fully connected layer with INT8 dense weights: four cycles per element,
  // dead (zero) elements skipped as tv_wdec does
  void fc8_layer(const std::string &name, int out_ch, int in_ch, int clamp, bool last, bool skip) {
    Layer l;
    l.name = name;
    l.kind = kFc;
    l.clamp = clamp;
    l.relu6 = rand_int(20, 127);
    l.out_ch = out_ch;
    l.plane_words = (out_ch + 63) / 64;
    l.vector = true;
    l.last = last;
    l.in_buf = layers_.size() & 1;
    take_settings(l);
    l.p_offset = alloc_records(out_ch);
    make_records(l, 26);

    std::vector<int8_t> x(in_ch);
    for (auto &v : x) v = chance(30) ? 0 : rand_act();
    std::vector<std::vector<int>> w(out_ch, std::vector<int>(in_ch));
    for (auto &row : w)
      for (auto &v : row) v = rand_weight8();
    std::vector<int8_t> out(out_ch);
    for (int o = 0; o < out_ch; ++o) {
      int64_t acc = 0;
      for (int i = 0; i < in_ch; ++i) acc += w[o][i] * x[i];
      out[o] = requant(acc, l.rec[o], l.clamp, l.relu6);
    }
    for (int g = 0; g < (out_ch + 63) / 64; ++g) {
      std::vector<Item> terms;
      std::vector<int> live;
      for (int i = 0; i < in_ch; ++i)
        if (!skip || x[i] != 0) live.push_back(i);
      if (live.empty()) live.push_back(0);
      for (int i : live) {
        std::vector<int> lane_w;
        for (int lane = 0; lane < kLanes && 64 * g + lane < out_ch; ++lane)
          lane_w.push_back(w[64 * g + lane][i]);
        add_element8(terms, g, 0, x[i], lane_w, kLanes);
      }
      terms.front().first = true;
      terms.back().last = true;
      for (auto &it : terms) add_item(l, it);
    }
    Item eop;
    eop.eop = true;
    add_item(l, eop);
    pack_vector(l, out);
    layers_.push_back(l);
  }

  // One GRU step of I inputs and H units. With live off the state slot lies
  // before the stream start, so the state bank and every h element read
  // zero. With directed set, each unit takes a gate case and its records
  // place the gate values exactly (MULT 1, SHIFT 0), except the saturating
  // case, which uses a large multiplier. The expected h' word comes from the
  // C model's GRU step on the same weights, inputs and records.
  void gru_layer(const std::string &name, int in_ch, int units, bool live, bool directed,
                 bool skip, bool fast = false, int x_zero = 20) {
    Layer l;
    l.name = name;
    l.kind = kGru;
    l.clamp = kGate;
    l.relu6 = rand_int(0, 127);
    l.out_ch = units;
    l.plane_words = 1;
    l.vector = true;
    l.in_buf = rand_int(0, 1);
    l.fast = fast;
    l.barrier = fast;
    take_settings(l);
    l.stream = true;
    l.p_offset = alloc_records(4 * units);

    const int span = in_ch + units;
    std::vector<int8_t> x(in_ch), h(units, 0);
    for (auto &v : x) v = chance(x_zero) ? 0 : rand_act();
    if (live)
      for (auto &v : h) v = chance(10) ? 0 : static_cast<int8_t>(rand_int(-127, 127));

    // Weights in image order: R and Z over x then h, NH over h, NX over x
    const int blocks = 2 * span + units + in_ch;
    const int first[4] = {0, span, 2 * span, 2 * span + units};
    std::vector<int8_t> w(static_cast<size_t>(blocks) * units);
    for (auto &v : w) v = directed ? static_cast<int8_t>(rand_int(-20, 20)) : rand_weight8();

    // Accumulators of each pass
    auto input = [&](int pass, int k) -> int {
      if (pass == 3) return in_ch > 0 && k < in_ch ? x[k] : 0;
      if (pass == 2) return h[k];
      return k < in_ch ? x[k] : h[k - in_ch];
    };
    const int elements[4] = {span, span, units, in_ch};
    std::vector<std::array<int64_t, 4>> acc(units);
    for (int u = 0; u < units; ++u) {
      for (int pass = 0; pass < 4; ++pass) {
        int64_t sum = 0;
        for (int k = 0; k < elements[pass]; ++k)
          sum += w[static_cast<size_t>(first[pass] + k) * units + u] * input(pass, k);
        acc[u][pass] = sum;
      }
    }

    // Records, and the gate values that directed units must reach
    l.rec.resize(4 * units);
    std::vector<std::array<int, 4>> target(units);
    std::vector<bool> exact(units, directed);
    bool pair_next = false;
    for (int u = 0; u < units; ++u) {
      // The unit after a symmetric one takes its negated values and state
      if (pair_next) {
        for (int pass = 0; pass < 4; ++pass) target[u][pass] = -target[u - 1][pass];
        if (live) h[u] = static_cast<int8_t>(-h[u - 1]);
        pair_next = false;
        continue;
      }
      const int pick = directed ? u % kGateCases : kGateRandom;
      std::array<int, 4> t{};
      for (auto &v : t) v = rand_int(-2048, 2047);
      switch (pick) {
        case kGateSaturate:
          for (int pass = 0; pass < 4; ++pass) t[pass] = (u + pass) & 1 ? 2047 : -2048;
          break;
        case kGateIndexZero:
          t[0] = rand_int(-2, 1);
          t[1] = rand_int(-2, 1);
          t[2] = 0;
          t[3] = rand_int(-2, 1);
          break;
        case kGateIndexTop:
          t[0] = rand_int(2042, 2045);
          t[1] = rand_int(-2046, -2043);
          t[2] = 0;
          t[3] = chance(50) ? 2042 : -2045;
          break;
        case kGateIndexClamp:
          t[0] = chance(50) ? 2046 : 2047;
          t[1] = chance(50) ? -2048 : -2047;
          t[2] = chance(50) ? 0 : 2047;
          t[3] = chance(50) ? 2047 : -2048;
          break;
        case kGateSymmetric:
          for (auto &v : t) v = rand_int(-2047, 2047);
          pair_next = true;
          break;
        case kGateMixHigh:
          if (live) h[u] = 127;
          t[2] = 0;
          t[3] = -2048;
          break;
        case kGateMixLow:
          if (live) h[u] = -127;
          t[2] = 0;
          t[3] = 2047;
          break;
        default:
          break;
      }
      target[u] = t;
    }
    // h changed for the mix cases, so the accumulators are recomputed
    for (int u = 0; u < units; ++u) {
      for (int pass = 0; pass < 4; ++pass) {
        int64_t sum = 0;
        for (int k = 0; k < elements[pass]; ++k)
          sum += w[static_cast<size_t>(first[pass] + k) * units + u] * input(pass, k);
        acc[u][pass] = sum;
      }
    }
    for (int u = 0; u < units; ++u) {
      for (int pass = 0; pass < 4; ++pass) {
        Record r;
        const bool saturate = directed && u % kGateCases == kGateSaturate;
        if (saturate) {
          // Large sum of the right sign times a large multiplier
          const int64_t v = target[u][pass] > 0 ? 1000000 : -1000000;
          r = {static_cast<int32_t>(v - acc[u][pass]), 0xfffff000u - static_cast<uint32_t>(rand_int(0, 4095)),
               rand_int(0, 12)};
        } else if (directed) {
          r = {static_cast<int32_t>(target[u][pass] - acc[u][pass]), 1, 0};
        } else {
          // Scaled so that the gate values spread over the whole range
          const int64_t range = std::max<int64_t>(1, 40 * 128 * 8 * static_cast<int64_t>(std::sqrt(elements[pass] + 1.0)));
          r.shift = rand_int(16, 24);
          r.mult = static_cast<uint32_t>(std::min<int64_t>(0xffffffffLL, (3000LL << r.shift) / range * rand_int(50, 150) / 100));
          r.bias = rand_int(-20000, 20000);
        }
        l.rec[pass * units + u] = r;
      }
    }
    for (int c = 0; c < 4 * units; ++c) put_record(l, c);

    // Reference: the C model's GRU step
    std::vector<int32_t> bias(4 * units), gates(4 * units);
    std::vector<uint32_t> mult(4 * units);
    std::vector<int> shift(4 * units);
    for (int c = 0; c < 4 * units; ++c) {
      bias[c] = l.rec[c].bias;
      mult[c] = l.rec[c].mult;
      shift[c] = l.rec[c].shift;
    }
    std::vector<int8_t> h_next(units);
    if (tvm_eng_gru_step(in_ch, units, x.data(), h.data(), w.data(), bias.data(), mult.data(),
                         shift.data(), h_next.data(), gates.data()) != 0) {
      fprintf(stderr, "%s: C model refused the step\n", name.c_str());
      std::abort();
    }
    for (int u = 0; u < units; ++u) {
      for (int pass = 0; pass < 4; ++pass) {
        const int g = gates[pass * units + u];
        gate_values_.push_back(g);
        if (exact[u] && g != target[u][pass]) {
          fprintf(stderr, "%s: unit %d pass %d reaches gate %d, not %d\n", name.c_str(), u, pass,
                  g, target[u][pass]);
          std::abort();
        }
      }
      h_values_.push_back(h_next[u]);
    }

    // State pass: one +1 term, lane u holding h_u
    Item state;
    state.first = true;
    state.last = true;
    state.tile = kPassState;
    for (int u = 0; u < units; ++u) state.act[u] = h[u];
    add_item(l, state);
    Item eop;
    eop.eop = true;
    eop.tile = kPassState;
    add_item(l, eop);

    // Gate passes, dead elements skipped, an all-dead pass running its first
    for (int pass = 0; pass < 4; ++pass) {
      std::vector<Item> terms;
      std::vector<int> run;
      for (int k = 0; k < elements[pass]; ++k)
        if (!skip || input(pass, k) != 0) run.push_back(k);
      if (run.empty()) run.push_back(0);
      for (int k : run) {
        std::vector<int> lane_w(units);
        for (int u = 0; u < units; ++u)
          lane_w[u] = w[static_cast<size_t>(first[pass] + k) * units + u];
        add_element8(terms, 0, kPassR + pass, static_cast<int8_t>(input(pass, k)), lane_w,
                     units);
      }
      terms.front().first = true;
      terms.back().last = true;
      for (auto &it : terms) add_item(l, it);
      Item mark;
      mark.eop = true;
      mark.tile = kPassR + pass;
      add_item(l, mark);
    }

    // One h' word into the GRU's own buffer
    Write wr{l.in_buf, l.base, {}};
    for (int u = 0; u < units; ++u) wr.data[u] = static_cast<uint8_t>(h_next[u]);
    l.writes.push_back(wr);
    l.pass_ends.push_back(1);
    layers_.push_back(l);
  }

  // Gate values and h' of every GRU step built, for the coverage summary
  void gru_summary() const {
    auto count = [&](auto pred) {
      long n = 0;
      for (int g : gate_values_) n += pred(g);
      return n;
    };
    long h_low = 0, h_high = 0;
    for (int v : h_values_) {
      h_low += v == -127;
      h_high += v == 127;
    }
    printf("gate values %zu: -2048 %ld, 2047 %ld, index 0 %ld; h' %zu: -127 %ld, 127 %ld\n",
           gate_values_.size(), count([](int g) { return g == -2048; }),
           count([](int g) { return g == 2047; }), count([](int g) { return (g + 2) >> 2 == 0; }),
           h_values_.size(), h_low, h_high);
  }

  void late_configs(const std::vector<int> &which) {
    for (int i : which) layers_.at(i).late_config = true;
  }

  // Runs the layers from a reset. With stop_after set, the run is cut off
  // at that cycle without any check, to leave traffic in flight.
  int run(Vtb_colpost *top, long stop_after = -1);

 private:
  void drive_item(Vtb_colpost *top, const Item &it);

  std::mt19937_64 rng_;
  std::vector<uint8_t> image_;
  int next_record_ = 1024;
  int next_base_ = 0;
  bool next_stream_ = false;
  int next_line_bytes_ = 0;
  struct ZeroLines {
    bool bitmap = false;
    std::vector<int> tiles;
    std::vector<int> bias;
    std::vector<int> mult;
  };
  ZeroLines zero_;
  std::vector<Layer> layers_;
  std::vector<int> gate_values_;
  std::vector<int> h_values_;
};

void Bench::drive_item(Vtb_colpost *top, const Item &it) {
  uint32_t tag[kTagWords] = {};
  auto set = [&](int bit, uint64_t value, int width) {
    for (int i = 0; i < width; ++i)
      if ((value >> i) & 1) tag[(bit + i) / 32] |= 1u << ((bit + i) % 32);
  };
  set(0, it.eop, 1);
  set(1, it.neg, 1);
  set(2, it.shift, 2);
  set(4, it.first, 1);
  set(5, it.last, 1);
  set(6, it.oc, 8);
  set(14, it.tile, 10);
  set(24, it.empty, 9);
  set(33, it.dense, 1);
  set(34, it.lane_nz, 64);
  set(98, it.lane_neg, 64);
  for (int lane = 0; lane < kLanes; ++lane) set(162 + 3 * lane, it.lane_shift[lane], 3);
  for (int i = 0; i < kTagWords; ++i) top->act_out_tag[i] = tag[i];
  for (int i = 0; i < 16; ++i) {
    uint32_t v = 0;
    for (int b = 0; b < 4; ++b) v |= static_cast<uint32_t>(static_cast<uint8_t>(it.act[4 * i + b])) << (8 * b);
    top->act_out_data[i] = v;
  }
}

int Bench::run(Vtb_colpost *top, long stop_after) {

  // Flatten the expected streams
  std::vector<const Item *> items;
  std::vector<Write> writes;
  std::vector<int> tile_done_at;
  std::vector<int> layer_done_at;
  std::vector<Logit> logits;
  std::vector<int> layer_first_write;
  for (auto &l : layers_) {
    layer_first_write.push_back(static_cast<int>(writes.size()));
    for (auto &it : l.items) items.push_back(&it);
    for (int e : l.pass_ends) tile_done_at.push_back(static_cast<int>(writes.size()) + e);
    writes.insert(writes.end(), l.writes.begin(), l.writes.end());
    layer_done_at.push_back(static_cast<int>(writes.size()));
    logits.insert(logits.end(), l.logits.begin(), l.logits.end());
  }

  size_t next_item = 0, next_cfg = 0, seen_writes = 0, seen_tiles = 0, seen_layers = 0,
         seen_logits = 0, write_layer = 0;
  std::bitset<256> step_zero;
  bool presenting = false;
  long errors = 0;
  auto report = [&](long cycle, const std::string &what) {
    if (errors < 12) printf("cycle %ld: %s\n", cycle, what.c_str());
    ++errors;
  };

  // Slot port: read data two cycles after the grant
  int slot_pipe[3] = {-1, -1, -1};

  // Utilization of the fast layers
  struct Window {
    long first = -1, last = -1, retire = 0, stall = 0, last_term = -1, done = -1, last_write = -1;
    std::vector<long> tile_done;
  };
  std::vector<Window> window(layers_.size());

  top->clk = 0;
  top->rst_n = 0;
  top->act_out_valid = 0;
  top->sched_lcfg_valid = 0;
  top->dma_slot_gnt = 0;
  top->dma_slot_rvalid = 0;
  top->eval();
  for (int i = 0; i < 3; ++i) {
    top->clk = 1;
    top->eval();
    top->clk = 0;
    top->eval();
  }
  top->rst_n = 1;

  long cycle = 0;
  long idle = 0;
  long config_after = 0;
  bool config_gap = false;
  int config_hold = 0;
  const long kTimeout = 400000;
  for (; cycle < kTimeout; ++cycle) {
    if (stop_after >= 0 && cycle == stop_after) {
      printf("reset after %ld cycles with %zu of %zu writes done\n", cycle, seen_writes,
             writes.size());
      return 0;
    }
    const Layer *cur = next_item < items.size() ? &layers_[items[next_item]->layer] : nullptr;
    const bool fast = cur && cur->fast;

    // Layer configs, as early as tv_post takes them or after the previous
    // layer is done. Like tv_sched, a taken config may stay on the bus for a
    // few cycles (waiting for tv_loop), then the valid drops for a cycle.
    const Layer *offer = nullptr;
    if (config_hold > 0) {
      offer = &layers_[next_cfg - 1];
    } else if (config_gap) {
      offer = nullptr;
    } else if (next_cfg < layers_.size() && layers_[next_cfg].late_config &&
               (seen_layers < next_cfg || cycle < config_after)) {
      if (seen_layers < next_cfg) config_after = cycle + rand_int(10, 80);
    } else if (next_cfg < layers_.size()) {
      offer = &layers_[next_cfg];
    }
    top->sched_lcfg_valid = offer != nullptr;
    if (offer) {
      top->sched_lcfg_kind = offer->kind;
      top->sched_lcfg_clamp = offer->clamp;
      top->sched_lcfg_relu6_max = offer->relu6;
      top->sched_lcfg_out_ch = offer->out_ch;
      top->sched_lcfg_p_offset = offer->p_offset;
      top->sched_lcfg_in_buf = offer->in_buf;
      top->sched_lcfg_out_plane_words = offer->plane_words;
      top->sched_lcfg_sub_rows = offer->sub.rows;
      top->sched_lcfg_pitch_log2 = offer->sub.pitch_log2;
      top->sched_lcfg_sub_words = offer->sub.words;
      top->sched_lcfg_out_vector = offer->vector;
      top->sched_lcfg_last = offer->last;
      top->sched_lcfg_stream = offer->stream;
      top->sched_lcfg_out_base = offer->base;
      top->sched_lcfg_out_bitmap = offer->bitmap;
    }

    // Terms as tv_act would present them
    if (!presenting && next_item < items.size()) {
      const Item *it = items[next_item];
      bool blocked = false;
      if (layers_[it->layer].barrier && static_cast<int>(seen_writes) < layer_first_write[it->layer])
        blocked = true;
      if (!blocked && (fast || chance(80))) {
        presenting = true;
        drive_item(top, *it);
      }
    }
    top->act_out_valid = presenting;

    // Slot read data
    if (slot_pipe[0] >= 0) {
      top->dma_slot_rvalid = 1;
      for (int i = 0; i < 8; ++i) {
        uint32_t v = 0;
        for (int b = 0; b < 4; ++b) v |= static_cast<uint32_t>(image_[32 * slot_pipe[0] + 4 * i + b]) << (8 * b);
        top->dma_slot_rdata[i] = v;
      }
    } else {
      top->dma_slot_rvalid = 0;
      for (int i = 0; i < 8; ++i) top->dma_slot_rdata[i] = rng_();
    }
    top->dma_slot_gnt = 0;
    top->eval();
    // The slot port is also granted at once while a fast layer drains, so
    // that the cycles after its last term are measured without waits
    const bool draining_fast = seen_layers < layers_.size() && layers_[seen_layers].fast;
    const bool draining_slow = seen_layers < layers_.size() && layers_[seen_layers].slow_port;
    const bool grant =
        top->post_slot_req && (fast || draining_fast || chance(draining_slow ? 10 : 60));
    top->dma_slot_gnt = grant;
    top->eval();

    // Column side
    const bool stall = top->col_stall;
    if (presenting) {
      const Item *it = items[next_item];
      Window &win = window[it->layer];
      if (layers_[it->layer].fast) {
        if (win.first < 0) win.first = cycle;
        win.last = cycle;
        if (stall) ++win.stall;
        if (top->col_retire) ++win.retire;
      }
      if (top->col_retire) win.last_term = cycle;
      if (!stall) {
        if (top->col_retire != !it->eop) report(cycle, "col_retire wrong");
        presenting = false;
        ++next_item;
      }
    } else if (top->col_retire) {
      report(cycle, "col_retire without a term");
    }
    // Config bookkeeping
    if (config_hold > 0) {
      if (top->post_lcfg_ready) report(cycle, "config taken twice");
      if (--config_hold == 0) config_gap = true;
    } else if (config_gap) {
      config_gap = false;
    } else if (top->sched_lcfg_valid && top->post_lcfg_ready) {
      ++next_cfg;
      config_hold = rand_int(0, 3);
      config_gap = config_hold == 0;
    }

    // Writes
    if (top->post_wr_valid) {
      if (seen_writes >= writes.size()) {
        report(cycle, "unexpected write");
      } else {
        const Write &e = writes[seen_writes];
        bool ok = top->post_wr_buf == e.buf && top->post_wr_word == e.word;
        int bad_lane = -1;
        for (int lane = 0; lane < kLanes; ++lane) {
          uint8_t got = (top->post_wr_data[lane / 4] >> (8 * (lane % 4))) & 0xff;
          if (got != e.data[lane] && bad_lane < 0) bad_lane = lane;
        }
        if (!ok || bad_lane >= 0) {
          char msg[256];
          uint8_t got = bad_lane >= 0 ? (top->post_wr_data[bad_lane / 4] >> (8 * (bad_lane % 4))) & 0xff : 0;
          snprintf(msg, sizeof msg,
                   "write %zu: buf %d word %d, expected buf %d word %d; first bad lane %d got %d "
                   "expected %d",
                   seen_writes, top->post_wr_buf, top->post_wr_word, e.buf, e.word, bad_lane,
                   static_cast<int8_t>(got), bad_lane >= 0 ? static_cast<int8_t>(e.data[bad_lane]) : 0);
          report(cycle, msg);
        }
      }
      while (write_layer + 1 < layer_first_write.size() &&
             seen_writes >= static_cast<size_t>(layer_first_write[write_layer + 1]))
        ++write_layer;
      window[write_layer].last_write = cycle;
      ++seen_writes;
    }
    if (top->post_tile_done) {
      if (seen_tiles >= tile_done_at.size() || tile_done_at[seen_tiles] != static_cast<int>(seen_writes))
        report(cycle, "post_tile_done out of place");
      ++seen_tiles;
    }
    if (top->post_tile_done && seen_layers < layers_.size())
      window[seen_layers].tile_done.push_back(cycle);
    if (top->post_layer_done) {
      if (seen_layers >= layer_done_at.size() || layer_done_at[seen_layers] != static_cast<int>(seen_writes))
        report(cycle, "post_layer_done out of place");
      if (seen_layers < layers_.size()) window[seen_layers].done = cycle;
      // Zero bits of the newest streaming step, held through later layers
      if (seen_layers < layers_.size() && layers_[seen_layers].lines)
        step_zero = layers_[seen_layers].step_zero;
      std::bitset<256> got;
      for (int c = 0; c < 256; ++c) got[c] = (top->post_step_zero[c / 32] >> (c % 32)) & 1;
      if (got != step_zero) {
        std::string msg = "post_step_zero at the end of layer " + std::to_string(seen_layers);
        report(cycle, msg);
      }
      ++seen_layers;
    }
    if (top->post_logit_valid) {
      if (seen_logits >= logits.size()) {
        report(cycle, "unexpected logit");
      } else {
        const Logit &e = logits[seen_logits];
        if (top->post_logit_class != e.cls || static_cast<int8_t>(top->post_logit_value) != e.value ||
            top->post_logit_last != e.last) {
          char msg[128];
          snprintf(msg, sizeof msg, "logit %zu: class %d value %d last %d, expected %d %d %d",
                   seen_logits, top->post_logit_class, static_cast<int8_t>(top->post_logit_value),
                   top->post_logit_last, e.cls, e.value, e.last);
          report(cycle, msg);
        }
      }
      ++seen_logits;
    }

    // Slot pipeline
    slot_pipe[0] = slot_pipe[1];
    slot_pipe[1] = grant ? top->post_slot_addr : -1;

    top->clk = 1;
    top->eval();
    top->clk = 0;
    top->eval();

    const bool done = next_item == items.size() && seen_writes >= writes.size() &&
                      seen_layers >= layer_done_at.size();
    if (done && ++idle > 40) break;
  }

  // Summary
  printf("%-22s %6s %6s %7s %7s %7s %5s\n", "layer", "out_ch", "terms", "writes", "stalls", "busy",
         "tail");
  for (size_t i = 0; i < layers_.size(); ++i) {
    const Layer &l = layers_[i];
    char busy[32] = "-";
    if (l.fast && window[i].first >= 0) {
      long cycles = window[i].last - window[i].first + 1;
      snprintf(busy, sizeof busy, "%.1f%%", 100.0 * window[i].retire / cycles);
    }
    // Tail: cycles from the layer's last term to its post_layer_done
    char tail[16] = "-";
    if (l.fast && window[i].last_term >= 0 && window[i].done >= 0)
      snprintf(tail, sizeof tail, "%ld", window[i].done - window[i].last_term);
    printf("%-22s %6d %6ld %7zu %7ld %7s %5s\n", l.name.c_str(), l.out_ch, l.terms,
           l.writes.size(), l.fast ? window[i].stall : -1L, busy, tail);
    const auto &done = window[i].tile_done;
    if (l.check_passes || (l.fast && l.kind == kDwconv)) {
      std::string passes;
      for (size_t p = 1; p < done.size(); ++p) passes += " " + std::to_string(done[p] - done[p - 1]);
      printf("%-22s cycles between post_tile_done:%s\n", l.name.c_str(), passes.c_str());
    }
    if (l.check_passes) {
      // A pass of bias-only tile-channels after the layer's first: one drain
      // cycle per channel and one for the marker
      if (done.size() != static_cast<size_t>(l.plane_words))
        report(cycle, l.name + ": tile_done count");
      for (size_t p = 1; p < done.size(); ++p)
        if (done[p] - done[p - 1] != l.out_ch + 1)
          report(cycle, l.name + ": pass " + std::to_string(p) + " took " +
                            std::to_string(done[p] - done[p - 1]) + " cycles, expected " +
                            std::to_string(l.out_ch + 1));
    }
    if (l.min_busy > 0 && window[i].first >= 0) {
      long cycles = window[i].last - window[i].first + 1;
      if (100.0 * window[i].retire < l.min_busy * cycles)
        report(cycle, l.name + ": column busy below " + std::to_string(l.min_busy) + "%");
    }
    if (l.max_span > 0) {
      long span = window[i].last_write - window[i].first;
      printf("%-22s first term to last write: %ld cycles\n", l.name.c_str(), span);
      if (window[i].first < 0 || window[i].last_write < 0 || span > l.max_span)
        report(cycle, l.name + ": last write more than " + std::to_string(l.max_span) +
                          " cycles after the first term");
    }
    if (l.max_tail > 0 && (window[i].done < 0 || window[i].done - window[i].last_term > l.max_tail))
      report(cycle, l.name + ": layer_done more than " + std::to_string(l.max_tail) +
                        " cycles after the last term");
    if (l.no_stall) {
      if (window[i].stall != 0) report(cycle, l.name + ": column stalled in a two-term stream");
      long eops = l.plane_words;
      if (window[i].retire != l.terms ||
          window[i].last - window[i].first + 1 != l.terms + eops)
        report(cycle, l.name + ": column not busy on every term cycle");
    }
  }
  if (cycle >= kTimeout) report(cycle, "timeout");
  if (seen_writes != writes.size())
    report(cycle, "writes seen " + std::to_string(seen_writes) + " of " + std::to_string(writes.size()));
  if (seen_tiles != tile_done_at.size()) report(cycle, "tile_done count");
  if (seen_layers != layer_done_at.size()) report(cycle, "layer_done count");
  if (seen_logits != logits.size()) report(cycle, "logit count");
  printf("%zu writes, %zu logits, %ld cycles\n", seen_writes, seen_logits, cycle);
  if (errors) {
    printf("FAIL colpost_unit: %ld errors\n", errors);
    return 1;
  }
  printf("PASS colpost_unit\n");
  return 0;
}

}  // namespace

int main(int argc, char **argv) {
  Verilated::commandArgs(argc, argv);
  auto context = std::make_unique<VerilatedContext>();
  auto top = std::make_unique<Vtb_colpost>(context.get());

  // Traffic cut off by a reset, with banks, staging entries and slot reads in
  // flight, known bias bytes and the zero bits of a streaming step. The
  // first layer end of the checked run expects those bits cleared.
  Bench cut(0x7265736574ULL);
  cut.next_layer(10, true, 20);
  cut.zero_lines(true, {}, {}, {2, 7});
  cut.plane_layer("cut stream bitmap", kPwconv, 12, 2, 4, 50, kRelu, {0, 5}, false, 0);
  cut.plane_layer("cut conv", kConv, 24, 4, 9, 50, kRelu, {3, 23}, false, 0);
  cut.gap_layer("cut gapool", 30, 5, 40, false);
  cut.run(top.get(), 300);

  Bench bench(0x636f6c706f7374ULL);

  // Standard convolution with pruned first, middle and last filters
  bench.plane_layer("conv pruned ends", kConv, 20, 3, 18, 70, kNone, {0, 7, 19}, false, 0);
  // Every pass a lone end-of-pass token
  bench.plane_layer("conv all pruned", kPwconv, 5, 2, 8, 100, kRelu, {}, false, 0);
  bench.plane_layer("pruned, many tiles", kPwconv, 8, 40, 4, 100, kNone, {}, false, 0);
  // Single-term filters outrun the drain
  bench.plane_layer("one-term filters", kConv, 64, 3, 1, 0, kNone, {}, false, 1);
  bench.plane_layer("one-term, pruned", kConv, 40, 4, 2, 60, kRelu, {39}, false, 1);
  bench.plane_layer("avgpool 3x3", kAvgpool, 8, 2, 9, 0, kRelu6, {}, false, 0);
  bench.plane_layer("dwconv dense", kDwconv, 16, 5, 9, 20, kRelu, {}, false, 0);
  // A partial vector word right after a plane layer
  bench.gap_layer("gapool 20 ch", 20, 3, 50, false);
  // Two terms per filter, back to back
  bench.plane_layer("two-term stream", kPwconv, 64, 4, 4, 0, kNone, {}, true, 2);
  bench.plane_layer("conv 80% sparse", kConv, 33, 3, 25, 80, kRelu6, {32}, false, 0);
  bench.plane_layer("two-term wide", kConv, 200, 2, 3, 0, kRelu, {}, true, 2);
  // First layer of the reference model at 80% sparsity, column busy reported
  for (int draw = 1; draw <= 4; ++draw)
    bench.plane_layer("L0 80% sparse, draw " + std::to_string(draw), kConv, 64, 10, 9, 80, kRelu,
                      {}, true, 0);
  // Sub-planes ending inside a word: level (2, 2) gives 10 rows of 16 bytes,
  // three words with 32 tail bytes, and 13 rows of 8 bytes leave 40. Pruned
  // first, middle and last filters write their bias exactly.
  bench.plane_layer("tail 32, pruned", kConv, 10, 12, 9, 60, kNone, {0, 4, 9}, false, 0,
                    SubPlane{10, 4, 3}, true);
  bench.plane_layer("tail 40", kDwconv, 6, 8, 9, 20, kNone, {2, 5}, false, 0,
                    SubPlane{13, 3, 2}, true);
  bench.gap_layer("gapool 70 ch", 70, 5, 20, false);
  bench.fc_layer("fc 100 out", 100, 70, 50, kNone, false);
  bench.fc_layer("fc 130 out", 130, 20, 30, kRelu, false);
  bench.fc_layer("fc logits", 12, 40, 40, kNone, true);
  bench.gap_layer("gapool logits", 10, 40, 64, true);
  // Output bases in full mode
  bench.next_layer(100);
  bench.plane_layer("conv base 100", kConv, 10, 3, 9, 50, kRelu, {4}, false, 0);
  bench.next_layer(700);
  bench.gap_layer("gapool base 700", 70, 3, 40, false);
  bench.next_layer(5);
  bench.fc_layer("fc base 5", 100, 30, 50, kNone, false);
  // Streaming lines of R0 bytes packed into the output slot: lines that
  // straddle two words, pruned first and last filters, tail zeroing, and
  // steps that end exactly on a word
  bench.next_layer(17, true, 40);
  bench.plane_layer("stream R0 40", kDwconv, 7, 1, 3, 30, kRelu, {2, 6}, false, 0);
  bench.next_layer(300, true, 20);
  bench.plane_layer("stream R0 20, 2 seg", kPwconv, 13, 2, 6, 40, kNone, {0, 12}, false, 0);
  bench.next_layer(40, true, 10);
  bench.plane_layer("stream R0 10, 4 seg", kConv, 9, 4, 9, 60, kRelu6, {3}, false, 0);
  bench.next_layer(600, true, 5);
  bench.plane_layer("stream R0 5, 8 seg", kConv, 25, 8, 9, 50, kNone, {0, 24}, false, 0);
  bench.next_layer(0, true, 40);
  bench.plane_layer("stream R0 40 exact", kPwconv, 8, 1, 4, 30, kNone, {}, false, 0);
  bench.next_layer(763, true, 20);
  bench.plane_layer("stream R0 20 exact", kConv, 16, 1, 3, 30, kRelu, {15}, false, 0);
  bench.next_layer(420, true, 20);
  bench.plane_layer("stream all pruned", kPwconv, 5, 2, 8, 100, kNone, {}, false, 0, SubPlane(),
                    true);
  bench.next_layer(64, true, 40);
  bench.plane_layer("stream avgpool", kAvgpool, 6, 1, 3, 0, kRelu6, {}, false, 0);
  bench.next_layer(128, true, 20);
  bench.plane_layer("stream two-term", kPwconv, 64, 2, 4, 0, kNone, {}, true, 2);
  // Streaming vector steps
  bench.next_layer(200, true, 20);
  bench.gap_layer("stream gapool 70 ch", 70, 2, 20, false);
  bench.next_layer(210, true);
  bench.tpool_layer("tpool 100 ch, N 32", 100, 32, kRelu, false);
  bench.next_layer(220, true);
  bench.tpool_layer("tpool 256 ch, N 3", 256, 3, kNone, false);
  bench.next_layer(250, true);
  bench.fc_layer("stream fc logits", 12, 64, 40, kNone, true);
  bench.next_layer(251, true);
  bench.tpool_layer("tpool logits", 10, 5, kNone, true);
  // Bias-only tile-channels drained from the byte store: depthwise at 80%
  // sparsity with every other channel dead, and passes of pruned filters
  // only, whose cycles are checked
  std::vector<int> odd;
  for (int c = 1; c < 64; c += 2) odd.push_back(c);
  for (int draw = 1; draw <= 4; ++draw) {
    bench.plane_layer("dw half dead, draw " + std::to_string(draw), kDwconv, 64, 10, 9, 80, kRelu,
                      odd, true, 0);
    bench.min_busy(bench.layer_count() - 1, 70.0);
  }
  bench.plane_layer("drain all pruned", kPwconv, 16, 6, 4, 100, kNone, {}, true, 0);
  bench.check_passes(bench.layer_count() - 1);
  bench.plane_layer("drain one channel", kConv, 1, 8, 9, 100, kRelu, {}, true, 0);
  bench.check_passes(bench.layer_count() - 1);
  bench.plane_layer("drain tail 32", kConv, 10, 12, 4, 100, kNone, {}, false, 0,
                    SubPlane{10, 4, 3}, true);
  // Streaming steps with bitmap words: zero and nonzero lines, channels zero
  // in some segments only, drained lines, a step that ends on a word, all
  // 256 channels, and a full-mode layer right behind a bitmap word
  bench.next_layer(330, true, 20);
  bench.zero_lines(true, {0}, {1, 2, 7}, {3});
  bench.plane_layer("stream bitmap R0 20", kPwconv, 13, 2, 6, 40, kRelu, {0, 7, 12}, false, 0,
                    SubPlane(), true);
  bench.next_layer(500, true, 40);
  bench.zero_lines(true, {}, {1}, {4});
  bench.plane_layer("stream bitmap R0 40", kDwconv, 7, 1, 3, 30, kNone, {1, 6}, false, 0);
  bench.next_layer(50, true, 10);
  bench.zero_lines(true, {1, 2}, {0, 5}, {8});
  bench.plane_layer("stream bitmap R0 10", kConv, 9, 4, 9, 60, kRelu6, {3, 5}, false, 0);
  bench.next_layer(600, true, 5);
  bench.zero_lines(true, {0, 3, 5, 6, 7}, {0, 1, 2, 3, 10, 20}, {24});
  bench.plane_layer("stream bitmap R0 5", kConv, 25, 8, 9, 50, kRelu, {0, 1, 24}, false, 0);
  bench.next_layer(100, true, 40);
  bench.zero_lines(true, {}, {2}, {5});
  bench.plane_layer("stream bitmap exact", kPwconv, 8, 1, 4, 30, kNone, {2}, false, 0);
  bench.next_layer(200, true, 5);
  bench.zero_lines(true, {}, {0, 9}, {7, 128, 254, 255});
  bench.plane_layer("stream bitmap 256 ch", kPwconv, 256, 1, 2, 60, kRelu, {9, 200, 255}, false,
                    0);
  bench.plane_layer("conv after bitmap", kConv, 6, 3, 9, 50, kRelu, {0, 5}, false, 0);
  bench.next_layer(700, true, 20);
  bench.zero_lines(false, {1}, {0, 3}, {5});
  bench.plane_layer("stream zero, no bitmap", kPwconv, 10, 2, 4, 40, kRelu, {0, 9}, false, 0);
  bench.next_layer(0, true, 20);
  bench.zero_lines(true, {}, {}, {});
  bench.plane_layer("stream dw half dead", kDwconv, 64, 2, 9, 80, kRelu, odd, true, 0);
  // Global pooling of one-term channels, one bank per cycle from the column
  bench.gap_layer("gapool one-term", 64, 1, 64, false);
  bench.make_fast(bench.layer_count() - 1);
  bench.min_busy(bench.layer_count() - 1, 95.0);
  bench.next_layer(300, true, 20);
  bench.gap_layer("stream gapool one-term", 200, 1, 20, false);
  bench.make_fast(bench.layer_count() - 1);
  bench.min_busy(bench.layer_count() - 1, 95.0);
  // The same with the slot port granted rarely, so that the records fall
  // behind and the sum queue fills
  bench.gap_layer("gapool one-term, slow port", 130, 1, 64, false);
  bench.slow_port(bench.layer_count() - 1);
  // Full groups drained four lanes per job: the bank reaches the head two
  // cycles after the last term, then 16 jobs with a wait for the next slot
  // word in every fourth (the records start off a word boundary), one cycle
  // of the marker behind the last job's wait, and the marker's 5-cycle
  // latency (2 + 16 + 5 + 1 + 5 = 29)
  bench.next_layer(310, true);
  bench.tpool_layer("tpool 64 ch, N 32, fast", 64, 32, kRelu, false);
  bench.make_fast(bench.layer_count() - 1);
  bench.max_tail(bench.layer_count() - 1, 29);
  bench.fc_layer("fc 64 out, fast", 64, 40, 50, kNone, false);
  bench.make_fast(bench.layer_count() - 1);
  bench.max_tail(bench.layer_count() - 1, 29);
  bench.late_configs({1, 5, 15, 17, 19, 21, 23, 26, 28, 31, 35, 38, 45, 47, 49, 51, 54});
  int status = bench.run(top.get());

  // INT8 dense layers and GRU steps, from a reset and with an image of
  // their own, because a GRU takes four records per unit
  Bench gru(0x67727573746570ULL);
  // INT8 dense fully connected layers: four digit cycles per element with
  // 3-bit lane shifts, dead elements skipped in the second
  gru.fc8_layer("fc8 130 out", 130, 40, kRelu, false, false);
  gru.next_layer(9, true);
  gru.fc8_layer("fc8 logits, skip", 12, 64, kNone, true, true);
  // GRU steps: directed gate values at the table edges, the first step of a
  // stream, sizes whose record blocks straddle slot words, and random steps
  gru.next_layer(300, true);
  gru.gru_layer("gru edges I64 H64", 64, 64, true, true, false);
  gru.next_layer(12, true);
  gru.gru_layer("gru edges I10 H20 skip", 10, 20, true, true, true);
  gru.next_layer(767, true);
  gru.gru_layer("gru pre-start I32 H16", 32, 16, false, true, true);
  gru.next_layer(40, true);
  gru.gru_layer("gru edges I3 H5", 3, 5, true, true, false);
  gru.next_layer(41, true);
  gru.gru_layer("gru edges I7 H63 skip", 7, 63, true, true, true);
  gru.next_layer(0, true);
  gru.gru_layer("gru I1 H1", 1, 1, true, false, false);
  gru.next_layer(100, true);
  gru.gru_layer("gru I256 H64 skip", 256, 64, true, false, true);
  gru.next_layer(101, true);
  gru.gru_layer("gru ref I64 H64", 64, 64, true, false, false, true);
  gru.min_busy(gru.layer_count() - 1, 95.0);
  gru.next_layer(102, true);
  gru.gru_layer("gru restart, x sparse", 64, 64, false, false, true, true, 95);
  gru.next_layer(103, true);
  gru.fc_layer("stream fc after gru", 12, 64, 40, kNone, true);
  for (int draw = 1; draw <= 8; ++draw) {
    gru.next_layer(200 + draw, true);
    gru.gru_layer("gru random, draw " + std::to_string(draw), gru.rand_int(1, 100),
                    gru.rand_int(1, 64), draw % 3 != 0, draw % 2 == 0, draw % 4 != 1);
  }
  // INT8 fully connected layer with a full last group, against the
  // interface's 4 x elements x groups + 60 cycles
  gru.fc8_layer("fc8 192 out, fast", 192, 16, kRelu, false, false);
  gru.make_fast(gru.layer_count() - 1);
  gru.max_span(gru.layer_count() - 1, 4 * 16 * 3 + 60);
  gru.late_configs({2, 6, 9});
  status |= gru.run(top.get());
  gru.gru_summary();
  top->final();
  return status;
}
