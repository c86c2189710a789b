// tv_wdec unit testbench: packs random layers, runs passes, checks terms
#include <algorithm>
#include <bitset>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <deque>
#include <random>
#include <string>
#include <vector>

#include "Vtv_wdec.h"
#include "Vtv_wdec___024root.h"
#include "verilated.h"

namespace {

enum Kind { CONV = 0, DWCONV = 1, PWCONV = 2, FC = 5, GRU = 7 };

// Step queue entries, one bank's entries, and the level up to which the
// decoder still issues
const int STEP_QUEUE_SPACE = 1024;
const int STEP_QUEUE_BANK = 512;
const int STEP_QUEUE_LIMIT = STEP_QUEUE_SPACE - 5;

// Pass records of the drop stage
const int DROP_RECORDS = 4;

// Dead input channels of a pass (depthwise: filters, FC: input elements)
using Mask = std::bitset<256>;
// Dead h elements of an INT8 gate pass
using MaskH = std::bitset<64>;

struct Term {
  bool eop = false, err = false, neg = false, first = false, last = false, dense = false, h = false;
  int shift = 0, oc = 0, ic = 0, tap = 0, empty = 0;
  uint64_t lane_nz = 0, lane_neg = 0;
  uint64_t lane_shift[3] = {0, 0, 0};  // lane l in bits 3l+2:3l
};

struct Digit {
  bool nz, neg;
  int shift;
};

// CSD digits of an INT4 weight, larger magnitude first
void csd(int w, Digit d[2]) {
  d[0] = {false, false, 0};
  d[1] = {false, false, 0};
  if (w == 0) return;
  int mag = w < 0 ? -w : w;
  bool neg = w < 0;
  switch (mag) {
    case 1: d[0] = {true, neg, 0}; break;
    case 2: d[0] = {true, neg, 1}; break;
    case 3: d[0] = {true, neg, 2}; d[1] = {true, !neg, 0}; break;
    case 4: d[0] = {true, neg, 2}; break;
    case 5: d[0] = {true, neg, 2}; d[1] = {true, neg, 0}; break;
    case 6: d[0] = {true, neg, 3}; d[1] = {true, !neg, 1}; break;
    case 7: d[0] = {true, neg, 3}; d[1] = {true, !neg, 0}; break;
    case 8: d[0] = {true, neg, 3}; break;
  }
  // Self-check of the table against the value
  int sum = 0;
  for (int k = 0; k < 2; k++)
    if (d[k].nz) sum += (d[k].neg ? -1 : 1) * (1 << d[k].shift);
  if (sum != w) {
    printf("csd table error for %d\n", w);
    exit(2);
  }
}

struct Layer {
  std::string name;
  Kind kind;
  int taps, in_ch, out_ch;
  bool w8 = false;            // INT8 dense: FC, or one GRU gate pass over x then h
  int h_ch = 0;               // h elements of an INT8 pass
  int w_offset;               // byte offset in the slot
  int w_bytes = -1;           // W_BYTES of the request, the stream length when negative
  std::vector<int> weights;   // dense, [oc][ic][tap] or [oc][tap] or FC [o][i]
  std::vector<uint8_t> bytes;
  int filter_size() const { return kind == DWCONV ? taps : taps * in_ch; }
  // INT8 blocks: group g, element e (x then h) at 64 n g + E_g e
  int elements() const { return in_ch + h_ch; }
  int groups() const { return (out_ch + 63) / 64; }
  int block_bytes(int g) const { return g < groups() - 1 || out_ch - 64 * g > 32 ? 64 : 32; }
  int block_offset(int g, int e) const { return 64 * elements() * g + block_bytes(g) * e; }
  int area8() const { return 64 * elements() * (groups() - 1) + block_bytes(groups() - 1) * elements(); }
  int request_bytes() const {
    if (w_bytes >= 0) return w_bytes;
    if (w8) return area8();
    return kind == FC ? (out_ch + 63) / 64 * in_ch * 32 : (int)bytes.size();
  }
};

std::mt19937_64 rng(12345);
int rnd(int lo, int hi) { return std::uniform_int_distribution<int>(lo, hi)(rng); }
bool chance(double p) { return std::uniform_real_distribution<double>(0, 1)(rng) < p; }

int random_weight() {
  int w;
  do w = rnd(-8, 7); while (w == 0);
  return w;
}

// Chunks of 2..16 that add up to n (n >= 2)
std::vector<int> escape_chunks(int n, bool random_split) {
  std::vector<int> out;
  while (n > 0) {
    int c = std::min(16, n);
    if (random_split && c > 2) c = rnd(2, c);
    if (n - c == 1) c = (c > 2) ? c - 1 : c + 1;
    out.push_back(c);
    n -= c;
  }
  return out;
}

struct PackStyle {
  double cross = 0.0;    // carry a zero tail into the next filter
  double split = 0.0;    // use escapes for short gaps too
};

// Stream packer written from the image format rules
std::vector<uint8_t> pack(const Layer& L, const PackStyle& st) {
  std::vector<uint8_t> out;
  int fsize = L.filter_size();
  long gap = 0;  // zeros not yet encoded
  auto put_escapes = [&](long n) {
    for (int c : escape_chunks((int)n, chance(st.split))) out.push_back((uint8_t)((c - 1) << 4));
  };
  for (int f = 0; f < L.out_ch; f++) {
    for (int j = 0; j < fsize; j++) {
      int w = L.weights[(size_t)f * fsize + j];
      if (w == 0) {
        gap++;
        continue;
      }
      int run = (int)std::min<long>(gap, 15);
      if (gap > 15 || (gap >= 2 && chance(st.split))) {
        run = rnd(0, (int)std::min<long>(15, gap - 2));
        put_escapes(gap - run);
      }
      out.push_back((uint8_t)((run << 4) | (w & 15)));
      gap = 0;
    }
    if (gap == 0) continue;
    long here = std::min<long>(gap, fsize);
    long before = gap - here;
    bool last_filter = f == L.out_ch - 1;
    bool carry = chance(st.cross) && !last_filter;
    if (last_filter && gap >= 2 && chance(st.cross)) {
      put_escapes(gap);  // escapes that land exactly on the pass end
      gap = 0;
      continue;
    }
    if (before == 1) carry = !last_filter;
    if (carry) continue;
    if (before == 1) {
      put_escapes(gap);  // cannot split a single zero off, so run to the end
      gap = 0;
      continue;
    }
    if (before > 0) put_escapes(before);
    out.push_back(0x00);
    gap = 0;
  }
  return out;
}

// The CSD terms of weight w at filter offset j of output channel oc
void append_weight_terms(const Layer& L, int oc, long j, int w, std::vector<Term>& out) {
  Digit d[2];
  csd(w, d);
  for (int k = 0; k < 2; k++) {
    if (!d[k].nz) continue;
    Term x;
    x.neg = d[k].neg;
    x.shift = d[k].shift;
    x.oc = oc;
    x.ic = L.kind == DWCONV ? oc : (int)(j / L.taps);
    x.tap = (int)(j % L.taps);
    out.push_back(x);
  }
}

// Input channel that decides whether the weight at filter offset j is dropped
int mask_channel(const Layer& L, int oc, long j) { return L.kind == DWCONV ? oc : (int)(j / L.taps); }

// Reference terms straight from the dense weights
std::vector<Term> expect_sparse(const Layer& L, const Mask& dead = Mask(), long* dropped = nullptr) {
  std::vector<Term> t;
  int fsize = L.filter_size();
  int empty = 0;
  if (dropped) *dropped = 0;
  for (int oc = 0; oc < L.out_ch; oc++) {
    std::vector<Term> f;
    for (int j = 0; j < fsize; j++) {
      int w = L.weights[(size_t)oc * fsize + j];
      if (w && dead[mask_channel(L, oc, j)]) {
        if (dropped) ++*dropped;
        continue;
      }
      if (w) append_weight_terms(L, oc, j, w, f);
    }
    if (f.empty()) {
      empty++;
      continue;
    }
    f.front().first = true;
    f.front().empty = empty;
    f.back().last = true;
    empty = 0;
    t.insert(t.end(), f.begin(), f.end());
  }
  Term e;
  e.eop = true;
  e.empty = empty;
  t.push_back(e);
  return t;
}

// Reference terms from the stream bytes, by the position rules of the image
// format, including where the stream runs out or overshoots the last filter.
// Weights of dead channels are dropped after the walk, so the walk and the
// failing entry do not depend on the mask.
struct Placed {
  long pos;
  int value;
};

std::vector<Term> expect_stream(const Layer& L, const uint8_t* slot, bool* err_out = nullptr,
                                std::vector<Placed>* placed_out = nullptr, const Mask& dead = Mask(),
                                long* dropped = nullptr) {
  long fsize = L.filter_size(), total = fsize * L.out_ch, p = 0;
  long nbytes = L.request_bytes();
  bool err = false;
  std::vector<Placed> placed;
  for (long k = 0; p < total; k++) {
    if (k >= nbytes) {
      err = true;
      break;
    }
    uint8_t e = slot[L.w_offset + k];
    int run = e >> 4, value = e & 15;
    if (value) {
      if (p + run >= total) {
        err = true;
        break;
      }
      placed.push_back({p + run, value >= 8 ? value - 16 : value});
      p += run + 1;
    } else if (run) {
      p += run + 1;
    } else {
      p = (p / fsize + 1) * fsize;
    }
  }
  std::vector<Term> t;
  int last_oc = -1;
  if (dropped) *dropped = 0;
  for (size_t n = 0; n < placed.size(); n++) {
    int oc = (int)(placed[n].pos / fsize);
    if (dead[mask_channel(L, oc, placed[n].pos % fsize)]) {
      if (dropped) ++*dropped;
      continue;
    }
    size_t before = t.size();
    append_weight_terms(L, oc, placed[n].pos % fsize, placed[n].value, t);
    if (oc != last_oc) {
      if (before > 0) t[before - 1].last = true;
      t[before].first = true;
      t[before].empty = oc - last_oc - 1;
      last_oc = oc;
    }
  }
  if (!t.empty()) t.back().last = true;
  Term e;
  e.eop = true;
  e.err = err;
  e.empty = L.out_ch - last_oc - 1;
  t.push_back(e);
  if (err_out) *err_out = err;
  if (placed_out) *placed_out = placed;
  return t;
}

// Steps of the reference walk, for the decode cycles of the two-step rule. A
// step is an optional escape, one main entry and an end-of-filter right
// behind a main entry that is a weight or a second escape.
struct Step {
  long start = 0;  // byte index of its first entry
  bool end_of_filter = false;
  bool past_end = false;  // its main entry lies at or past W_BYTES
};

struct StepWalk {
  std::vector<Step> steps;
  std::vector<Placed> placed;
  bool err = false;
};

StepWalk walk_steps(const Layer& L, const uint8_t* slot) {
  long fsize = L.filter_size(), total = fsize * L.out_ch, p = 0, k = 0;
  long nbytes = L.request_bytes();
  StepWalk w;
  auto next_filter = [&] { p = (p / fsize + 1) * fsize; };
  while (p < total) {
    Step s;
    s.start = k;
    w.steps.push_back(s);
    Step& step = w.steps.back();
    if (k >= nbytes) {
      step.past_end = true;
      w.err = true;
      break;
    }
    uint8_t e = slot[L.w_offset + k++];
    bool escaped = (e & 15) == 0 && (e >> 4) != 0;
    if (escaped) {
      p += (e >> 4) + 1;
      if (k >= nbytes) step.past_end = true;
      if (p >= total) break;
      if (step.past_end) {
        w.err = true;
        break;
      }
      e = slot[L.w_offset + k++];
    }
    int run = e >> 4, value = e & 15;
    if (value) {
      if (p + run >= total) {
        w.err = true;
        break;
      }
      w.placed.push_back({p + run, value >= 8 ? value - 16 : value});
      p += run + 1;
    } else if (run) {
      p += run + 1;
    } else {
      next_filter();
      step.end_of_filter = true;
    }
    if (p < total && !step.end_of_filter && k < nbytes && slot[L.w_offset + k] == 0) {
      k++;
      next_filter();
      step.end_of_filter = true;
    }
  }
  return w;
}

// Pairs and lone steps, each one cycle
long decode_cycles(const std::vector<Step>& steps) {
  long cycles = 0;
  for (size_t n = 0; n < steps.size(); cycles++) {
    bool alone = steps[n].end_of_filter || steps[n].past_end || n + 1 == steps.size();
    n += alone ? 1 : 2;
  }
  return cycles;
}

// The step that ends or fails the pass starts its cycle rather than being
// the second of a pair
bool last_step_leads(const std::vector<Step>& steps) {
  size_t n = 0, lead = 0;
  while (n < steps.size()) {
    lead = n;
    bool alone = steps[n].end_of_filter || steps[n].past_end || n + 1 == steps.size();
    n += alone ? 1 : 2;
  }
  return lead + 1 == steps.size();
}

// Elements a dense pass runs in each group: the live ones, or element 0
std::vector<int> dense_elements(const Layer& L, const Mask& dead) {
  std::vector<int> run;
  for (int i = 0; i < L.in_ch; i++)
    if (!dead[i]) run.push_back(i);
  if (run.empty()) run.push_back(0);
  return run;
}

std::vector<Term> expect_dense(const Layer& L, const Mask& dead = Mask(), long* dropped = nullptr) {
  std::vector<Term> t;
  int groups = (L.out_ch + 63) / 64;
  std::vector<int> run = dense_elements(L, dead);
  if (dropped) *dropped = (long)groups * (L.in_ch - (long)run.size());
  for (int g = 0; g < groups; g++) {
    for (size_t n = 0; n < run.size(); n++) {
      int i = run[n];
      Term a[2];
      bool two = false;
      for (int l = 0; l < 64; l++) {
        int o = g * 64 + l;
        int w = o < L.out_ch ? L.weights[(size_t)o * L.in_ch + i] : 0;
        Digit d[2];
        csd(w, d);
        for (int k = 0; k < 2; k++) {
          if (!d[k].nz) continue;
          if (k) two = true;
          a[k].lane_nz |= 1ull << l;
          if (d[k].neg) a[k].lane_neg |= 1ull << l;
          a[k].lane_shift[3 * l / 64] |= (uint64_t)d[k].shift << (3 * l % 64);
          if (3 * l % 64 > 61) a[k].lane_shift[3 * l / 64 + 1] |= (uint64_t)d[k].shift >> (64 - 3 * l % 64);
        }
      }
      for (int k = 0; k < (two ? 2 : 1); k++) {
        a[k].dense = true;
        a[k].oc = g;
        a[k].ic = i;
        a[k].first = (n == 0 && k == 0);
        a[k].last = (n == run.size() - 1) && (k == (two ? 1 : 0));
        t.push_back(a[k]);
      }
    }
  }
  Term e;
  e.eop = true;
  t.push_back(e);
  return t;
}

// Non-adjacent form of an INT8 weight, digit k of 2^k in {-1, 0, +1},
// by the textbook digit-by-digit recurrence
void naf8(int w, int digit[8]) {
  for (int k = 0; k < 8; k++) digit[k] = 0;
  int n = w, k = 0;
  while (n != 0) {
    if (k >= 8) {
      printf("naf of %d needs more than eight digits\n", w);
      exit(2);
    }
    if (n & 1) {
      int d = 2 - (((n % 4) + 4) % 4);
      digit[k] = d;
      n -= d;
    }
    n /= 2;
    k++;
  }
  int sum = 0;
  for (k = 0; k < 8; k++) {
    sum += digit[k] * (1 << k);
    if (k && digit[k] && digit[k - 1]) {
      printf("naf of %d has adjacent digits\n", w);
      exit(2);
    }
  }
  if (sum != w) {
    printf("naf of %d sums to %d\n", w, sum);
    exit(2);
  }
}

// Elements an INT8 pass runs in each group: live x, then live h, or the
// pass's first element when none is live. Pairs of (is h, index).
std::vector<std::pair<bool, int>> dense8_elements(const Layer& L, const Mask& dead, const MaskH& dead_h) {
  std::vector<std::pair<bool, int>> run;
  for (int i = 0; i < L.in_ch; i++)
    if (!dead[i]) run.push_back({false, i});
  for (int u = 0; u < L.h_ch; u++)
    if (!dead_h[u]) run.push_back({true, u});
  if (run.empty()) run.push_back({L.in_ch == 0, 0});
  return run;
}

int weight8(const Layer& L, int o, int e) { return o < L.out_ch ? L.weights[(size_t)o * L.elements() + e] : 0; }

std::vector<Term> expect_dense8(const Layer& L, const Mask& dead, const MaskH& dead_h, long* dropped = nullptr) {
  std::vector<Term> t;
  auto run = dense8_elements(L, dead, dead_h);
  if (dropped) *dropped = (long)L.groups() * (L.elements() - (long)run.size());
  for (int g = 0; g < L.groups(); g++) {
    for (size_t n = 0; n < run.size(); n++) {
      int e = run[n].first ? L.in_ch + run[n].second : run[n].second;
      int digits[64][8];
      for (int l = 0; l < 64; l++) naf8(weight8(L, 64 * g + l, e), digits[l]);
      for (int k = 0; k < 4; k++) {
        Term a;
        a.dense = true;
        a.oc = g;
        a.ic = run[n].second;
        a.h = run[n].first;
        a.first = n == 0 && k == 0;
        a.last = n + 1 == run.size() && k == 3;
        for (int l = 0; l < 64; l++) {
          int at = digits[l][2 * k] ? 2 * k : digits[l][2 * k + 1] ? 2 * k + 1 : -1;
          if (at < 0) continue;
          a.lane_nz |= 1ull << l;
          if (digits[l][at] < 0) a.lane_neg |= 1ull << l;
          a.lane_shift[3 * l / 64] |= (uint64_t)at << (3 * l % 64);
          if (3 * l % 64 > 61) a.lane_shift[3 * l / 64 + 1] |= (uint64_t)at >> (64 - 3 * l % 64);
        }
        t.push_back(a);
      }
    }
  }
  Term e;
  e.eop = true;
  t.push_back(e);
  return t;
}

void fill(Layer& L, double sparsity) {
  int n = L.kind == FC ? L.out_ch * L.in_ch : L.out_ch * L.filter_size();
  L.weights.assign(n, 0);
  for (int k = 0; k < n; k++)
    if (!chance(sparsity)) L.weights[k] = random_weight();
}

void prune_filter(Layer& L, int oc) {
  int fs = L.filter_size();
  for (int j = 0; j < fs; j++) L.weights[(size_t)oc * fs + j] = 0;
}

std::string show(const Term& x) {
  char b[200];
  snprintf(b, sizeof b,
           "eop=%d err=%d neg=%d sh=%d first=%d last=%d oc=%d ic=%d h=%d tap=%d empty=%d dense=%d nz=%016llx "
           "neg=%016llx",
           x.eop, x.err, x.neg, x.shift, x.first, x.last, x.oc, x.ic, x.h, x.tap, x.empty, x.dense,
           (unsigned long long)x.lane_nz, (unsigned long long)x.lane_neg);
  return b;
}

bool same(const Term& a, const Term& b) {
  if (a.eop != b.eop) return false;
  if (a.eop) return a.empty == b.empty && a.err == b.err;
  if (a.first != b.first || a.last != b.last || a.oc != b.oc || a.ic != b.ic || a.dense != b.dense)
    return false;
  if (a.h != b.h) return false;
  if (a.dense)
    return a.lane_nz == b.lane_nz && a.lane_neg == b.lane_neg &&
           a.lane_shift[0] == b.lane_shift[0] && a.lane_shift[1] == b.lane_shift[1] &&
           a.lane_shift[2] == b.lane_shift[2];
  if (a.neg != b.neg || a.shift != b.shift || a.tap != b.tap) return false;
  return !a.first || a.empty == b.empty;
}

bool same_terms(const std::vector<Term>& a, const std::vector<Term>& b) {
  if (a.size() != b.size()) return false;
  for (size_t k = 0; k < a.size(); k++)
    if (!same(a[k], b[k]) || a[k].empty != b[k].empty) return false;
  return true;
}

struct Pass {
  int layer;
  Mask dead;
  bool first;
  MaskH dead_h;
  bool late = false;
  Mask maybe;  // the request's mask of a late pass, every bit of dead and more
};

// What an accepted pass must produce
struct Expect {
  int layer;
  Mask dead;
  MaskH dead_h;
  std::vector<Term> terms;
  long dropped;
  long decoded;  // nonzero weights the walk places, or dense words fetched
  bool first = false;
  bool all_dead = false;   // every input channel of a sparse pass dead
  bool undecoded = false;  // all dead and not the first pass of its layer
  bool late = false;       // its mask came after the request
  long rule_cycles = 0;    // decode cycles of the two-step rule, 0 for dense
  long accepted = 0;
  long serial = 0;         // order of acceptance
  bool check = false;      // owes a stream check, as a decoded sparse first pass
  bool settled = true;     // terms and count known, which for a late pass waits for its final mask
};

// One pass as it was run at full rate
struct PassTiming {
  int layer;
  bool all_dead, undecoded;
  bool queued;  // accepted before the previous pass ended
  long terms, rule_cycles, cycles;
};

struct Bench {
  Vtv_wdec* dut;
  uint8_t slot[32768];
  std::vector<Layer> layers;
  std::deque<Pass> pending;       // not yet offered
  std::deque<Expect> open;        // accepted, awaiting their terms
  std::deque<Expect> unreported;  // accepted, awaiting their drop report
  // Late masks still owed, oldest first, with the cycle they are due and
  // whether the mask is final
  struct LateMask {
    long due;
    Mask dead;
    bool final;
  };
  std::deque<LateMask> late_owed;
  // Late passes taken whose final mask has not been sent, oldest first. A
  // late request is shown only while at most one pass owes, as tv_loop does.
  std::deque<long> owing;
  bool offered = false;
  // Terms of the running late pass taken before its final mask
  std::vector<Term> unsettled;
  double late_p = 0.0;
  int late_delay = 40;
  // Final masks from late_final_min to late_final_max cycles after the take
  // when the minimum is set
  int late_final_min = 0, late_final_max = 0;
  // Stream checks still owed, oldest first, with the error flag of their
  // pass's end-of-pass token
  struct Check {
    long serial;
    bool err;
  };
  std::deque<Check> checks_owed;
  long accepted_count = 0, checks = 0;
  int queue_level_max = 0;
  // Corners, counted once per stretch in which they hold
  long late_behind_late = 0, records_full = 0, records_two_owing = 0, masks_behind_head = 0;
  long queue_past_bank = 0, queue_at_limit = 0;
  bool was_full = false, was_two_owing = false, was_past_bank = false, was_at_limit = false;
  long late_sent = 0;
  bool after_late = false;
  Expect cur;
  size_t expect_pos = 0;
  bool running = false;
  long cycle = 0, terms = 0, errors = 0;
  long eops = 0, eops_before = 0, reports = 0, dropped = 0, decoded = 0;
  double ready_p = 1.0, grant_p = 1.0;
  bool flight[3] = {false, false, false};
  int flight_addr[3] = {0, 0, 0};
  long first_term_cycle = -1, last_term_cycle = -1;
  long grants = 0;
  int last_queued = -1;
  long last_eop_cycle = -1;
  int last_eop_layer = 0;
  std::vector<PassTiming> timings;
  long row_over[5] = {0, 0, 0, 0, 0}, row_margin[5] = {1000000, 1000000, 1000000, 1000000, 1000000};

  // Long stretches of loop_term_ready low, to fill the weight FIFO
  bool stretches = false;
  bool stretch_ready = true;
  long stretch_left = 0;
  std::mt19937_64 stretch_rng{99};

  // A layer's run starts at its first pass, which tv_loop marks
  void push(int layer, const Mask& dead = Mask(), bool first = false, const MaskH& dead_h = MaskH()) {
    Pass p{layer, dead, first || layer != last_queued, dead_h};
    const Layer& L = layers[layer];
    if (p.first && L.kind != FC && !L.w8 && chance(late_p)) {
      // As tv_loop sends it, or with only some of the live channels in doubt
      p.late = true;
      bool every = chance(0.5);
      for (int c = 0; c < L.in_ch; c++) p.maybe[c] = dead[c] || every || chance(0.5);
    }
    pending.push_back(p);
    last_queued = layer;
  }

  Expect expect(const Pass& p) const {
    const Layer& L = layers[p.layer];
    Expect e{p.layer, p.dead, p.dead_h, {}, 0, 0};
    e.first = p.first;
    e.late = p.late;
    if (L.w8) {
      e.terms = expect_dense8(L, p.dead, p.dead_h, &e.dropped);
      e.decoded = (long)L.groups() * L.elements() - e.dropped;
      return e;
    }
    if (L.kind == FC) {
      e.terms = expect_dense(L, p.dead, &e.dropped);
      e.decoded = (long)(L.out_ch + 63) / 64 * L.in_ch - e.dropped;
      return e;
    }
    std::vector<Placed> placed;
    bool err = false;
    e.terms = expect_stream(L, slot, &err, &placed, p.dead, &e.dropped);
    e.decoded = (long)placed.size();

    // The step walk must agree with the entry walk before its cycles count
    StepWalk w = walk_steps(L, slot);
    bool agree = w.err == err && w.placed.size() == placed.size();
    for (size_t n = 0; agree && n < placed.size(); n++)
      agree = w.placed[n].pos == placed[n].pos && w.placed[n].value == placed[n].value;
    if (!agree) {
      printf("layer %s: step walk disagrees with the entry walk\n", L.name.c_str());
      exit(2);
    }

    bool all_dead = true;
    for (int c = 0; c < L.in_ch; c++) all_dead = all_dead && p.dead[c];
    e.all_dead = all_dead;
    e.undecoded = all_dead && !p.first;
    e.check = p.first && !e.undecoded;
    e.rule_cycles = e.undecoded ? 0 : decode_cycles(w.steps);
    return e;
  }

  // A granted word must belong to the stream of the running or a queued
  // pass, and a dense pass reads only the words of the elements it runs
  bool in_stream(int layer, const Mask& dead, const MaskH& dead_h, int word) const {
    const Layer& L = layers[layer];
    int n = L.request_bytes();
    if (n <= 0 || word < L.w_offset / 32 || word > (L.w_offset + n - 1) / 32) return false;
    if (L.w8) {
      int rel = word - L.w_offset / 32, g = rel / (2 * L.elements());
      if (g >= L.groups()) return false;
      int e = rel % (2 * L.elements()) / (L.block_bytes(g) / 32);
      if (e >= L.elements()) return false;
      std::pair<bool, int> elem = {e >= L.in_ch, e >= L.in_ch ? e - L.in_ch : e};
      auto run = dense8_elements(L, dead, dead_h);
      return std::find(run.begin(), run.end(), elem) != run.end();
    }
    if (L.kind != FC) return true;
    int rel = word - L.w_offset / 32, group = rel / L.in_ch, i = rel % L.in_ch;
    if (group >= (L.out_ch + 63) / 64) return false;
    std::vector<int> run = dense_elements(L, dead);
    return std::find(run.begin(), run.end(), i) != run.end();
  }

  void check_grant(int word) {
    grants++;
    bool ok = running && in_stream(cur.layer, cur.dead, cur.dead_h, word);
    for (const Expect& e : open) ok = ok || in_stream(e.layer, e.dead, e.dead_h, word);
    if (!ok) {
      if (errors < 10) printf("cycle %ld: slot word %d read outside every open stream\n", cycle, word);
      errors++;
    }
  }

  void place(Layer& L, int offset) {
    L.w_offset = offset;
    if (L.w8) {
      L.bytes.assign(L.area8(), 0);
      for (int g = 0; g < L.groups(); g++)
        for (int e = 0; e < L.elements(); e++)
          for (int l = 0; l < L.block_bytes(g); l++)
            L.bytes[L.block_offset(g, e) + l] = (uint8_t)weight8(L, 64 * g + l, e);
    } else if (L.kind == FC) {
      int groups = (L.out_ch + 63) / 64;
      L.bytes.assign((size_t)groups * L.in_ch * 32, 0);
      for (int g = 0; g < groups; g++)
        for (int i = 0; i < L.in_ch; i++)
          for (int l = 0; l < 64; l++) {
            int o = g * 64 + l;
            int w = o < L.out_ch ? L.weights[(size_t)o * L.in_ch + i] : 0;
            L.bytes[(size_t)(g * L.in_ch + i) * 32 + l / 2] |= (uint8_t)((w & 15) << (4 * (l & 1)));
          }
    }
    if (offset + L.bytes.size() > sizeof slot) {
      printf("layer %s does not fit in the slot at %d\n", L.name.c_str(), offset);
      exit(2);
    }
    for (size_t k = 0; k < L.bytes.size(); k++) slot[offset + k] = L.bytes[k];
  }

  void tick() {
    dut->clk = 1;
    dut->eval();
    dut->clk = 0;
    dut->eval();
    cycle++;
  }

  void set_mask(const Mask& dead) {
    for (int k = 0; k < 8; k++) {
      uint32_t v = 0;
      for (int b = 0; b < 32; b++)
        if (dead[32 * k + b]) v |= 1u << b;
      dut->loop_mask_dead[k] = v;
    }
  }

  void set_dead(const Mask& dead) {
    for (int k = 0; k < 8; k++) {
      uint32_t v = 0;
      for (int b = 0; b < 32; b++)
        if (dead[32 * k + b]) v |= 1u << b;
      dut->loop_pass_dead[k] = v;
    }
  }

  void reset() {
    dut->rst_n = 0;
    dut->clk = 0;
    dut->loop_pass_valid = 0;
    dut->loop_pass_first = 0;
    dut->loop_pass_w8 = 0;
    dut->loop_pass_h_ch = 0;
    dut->loop_pass_dead_h = 0;
    dut->loop_pass_late = 0;
    dut->loop_mask_valid = 0;
    dut->loop_mask_final = 0;
    set_mask(Mask());
    set_dead(Mask());
    dut->loop_term_ready = 0;
    dut->dma_slot_gnt = 0;
    dut->dma_slot_rvalid = 0;
    dut->eval();
    for (int k = 0; k < 4; k++) tick();
    dut->rst_n = 1;
    dut->eval();
  }

  // Drops bookkeeping of passes that a reset has cut off
  void forget() {
    pending.clear();
    open.clear();
    unreported.clear();
    late_owed.clear();
    owing.clear();
    offered = false;
    unsettled.clear();
    checks_owed.clear();
    after_late = false;
    running = false;
    last_queued = -1;
    last_eop_cycle = -1;
    eops = eops_before = reports = 0;
    for (auto& f : flight) f = false;
  }

  Term sample() {
    Term x;
    x.eop = dut->wdec_term_eop;
    x.err = dut->wdec_term_err;
    x.neg = dut->wdec_term_neg;
    x.shift = dut->wdec_term_shift;
    x.first = dut->wdec_term_first;
    x.last = dut->wdec_term_last;
    x.oc = dut->wdec_term_oc;
    x.ic = dut->wdec_term_ic;
    x.tap = dut->wdec_term_tap;
    x.empty = dut->wdec_term_empty;
    x.dense = dut->wdec_term_dense;
    x.h = dut->wdec_term_h;
    x.lane_nz = dut->wdec_term_lane_nz;
    x.lane_neg = dut->wdec_term_lane_neg;
    for (int k = 0; k < 3; k++)
      x.lane_shift[k] = (uint64_t)dut->wdec_term_lane_shift[2 * k] |
                        ((uint64_t)dut->wdec_term_lane_shift[2 * k + 1] << 32);
    return x;
  }

  void check_term(const Term& got) {
    if (!running) {
      if (open.empty()) {
        printf("cycle %ld: term with no pass open: %s\n", cycle, show(got).c_str());
        errors++;
        return;
      }
      cur = open.front();
      open.pop_front();
      running = true;
      expect_pos = 0;
    }
    if (!cur.settled) {
      // Kept until the final mask says what the pass must send
      if (got.eop) {
        printf("cycle %ld layer %s: end-of-pass taken before the final mask\n", cycle, layers[cur.layer].name.c_str());
        errors++;
        unsettled.clear();
        running = false;
        return;
      }
      unsettled.push_back(got);
      expect_pos++;
      return;
    }
    compare_term(got, expect_pos);
    expect_pos++;
    if (got.eop && !checks_owed.empty() && checks_owed.front().serial <= cur.serial) {
      if (errors < 10)
        printf("cycle %ld layer %s: end-of-pass taken before the stream check of its first pass\n", cycle,
               layers[cur.layer].name.c_str());
      errors++;
      while (!checks_owed.empty() && checks_owed.front().serial <= cur.serial) checks_owed.pop_front();
    }
    if (got.eop) {
      // A late mask may hold a pass and the restart of the one behind it
      if (full_rate() && !cur.late && !after_late) time_pass();
      after_late = cur.late;
      last_eop_cycle = cycle;
      last_eop_layer = cur.layer;
    }
    if (got.eop || expect_pos >= cur.terms.size()) {
      if (!got.eop || expect_pos != cur.terms.size()) {
        printf("layer %s: pass length mismatch (%zu of %zu)\n", layers[cur.layer].name.c_str(), expect_pos,
               cur.terms.size());
        errors++;
      }
      running = false;
    }
  }

  void compare_term(const Term& got, size_t pos) {
    if (pos >= cur.terms.size()) {
      if (errors < 10)
        printf("cycle %ld layer %s: term %zu past the pass's %zu terms\n", cycle, layers[cur.layer].name.c_str(), pos,
               cur.terms.size());
      errors++;
      return;
    }
    const Term& exp = cur.terms[pos];
    if (!same(got, exp)) {
      if (errors < 10)
        printf("cycle %ld layer %s (%zu dead) term %zu\n  expected %s\n  got      %s\n", cycle,
               layers[cur.layer].name.c_str(), cur.dead.count(), pos, show(exp).c_str(), show(got).c_str());
      errors++;
    }
  }

  // A late mask belongs to the oldest pass that still owes one, and the
  // final one decides the pass's terms and drop count
  void route_mask(const Mask& mask, bool final) {
    if (owing.empty()) {
      printf("cycle %ld: late mask sent with no pass owing one\n", cycle);
      exit(2);
    }
    if (!final) return;
    long serial = owing.front();
    owing.pop_front();
    auto settle = [&](Expect& e) {
      if (e.serial != serial || e.settled) return false;
      Pass q{e.layer, mask, e.first, e.dead_h};
      Expect f = expect(q);
      e.dead = mask;
      e.terms = f.terms;
      e.dropped = f.dropped;
      e.all_dead = f.all_dead;
      e.settled = true;
      return true;
    };
    for (Expect& e : open) settle(e);
    for (Expect& e : unreported) settle(e);
    if (running && settle(cur)) {
      for (size_t k = 0; k < unsettled.size(); k++) compare_term(unsettled[k], k);
      unsettled.clear();
    }
  }

  bool full_rate() const { return ready_p == 1.0 && grant_p == 1.0 && !stretches; }

  // Pass time at full rate, from the previous pass's EOP, or from the request
  // when the decoder was idle, to this pass's EOP
  void time_pass() {
    long from = std::max(last_eop_cycle, cur.accepted), cycles = cycle - from;
    long terms = (long)cur.terms.size(), ideal = std::max(terms, cur.rule_cycles);
    bool queued = cur.accepted < last_eop_cycle, dense = layers[cur.layer].kind == FC,
         w8 = layers[cur.layer].w8;
    const char* name = layers[cur.layer].name.c_str();
    timings.push_back({cur.layer, cur.all_dead, cur.undecoded, queued, terms, cur.rule_cycles, cycles});

    // A pass started on an idle decoder cannot beat the two-step rule,
    // which also shows that a first pass with every channel dead was decoded
    if (!queued && cycles < cur.rule_cycles) {
      printf("cycle %ld layer %s (%zu dead): pass took %ld cycles, the two-step rule needs %ld\n", cycle, name,
             cur.dead.count(), cycles, cur.rule_cycles);
      errors++;
    }

    // Pass time bounds. The count starts at the previous EOP, or later when
    // the request came too late to fetch its head words behind that pass.
    long start = std::max(last_eop_cycle, cur.accepted + (cur.undecoded ? 3 : 7)), spent = cycle - start;
    bool after_dense = last_eop_cycle >= 0 && (layers[last_eop_layer].kind == FC || layers[last_eop_layer].w8);
    long bound;
    int row;
    if (cur.undecoded) {
      row = 2;
      bound = 5;
    } else if (w8) {
      // Four cycles per element run, and the EOP
      row = 4;
      bound = terms + 2;
    } else if (dense) {
      row = 3;
      bound = terms + 2;
    } else {
      row = cur.dead.none() ? 0 : 1;
      bound = (row == 0 ? ideal : terms + cur.rule_cycles) + 6 + (after_dense ? 2 : 0);
    }
    row_margin[row] = std::min(row_margin[row], bound - spent);
    if (spent > bound) {
      if (row_over[row]++ < 3)
        printf("cycle %ld layer %s (%zu dead): pass took %ld cycles, at most %ld allowed (terms %ld, decode %ld), "
               "request taken %ld cycles before the EOP of %s\n",
               cycle, name, cur.dead.count(), spent, bound, terms, cur.rule_cycles, last_eop_cycle - cur.accepted,
               layers[last_eop_layer].name.c_str());
      errors++;
    }
  }

  // Drop reports come in pass order, at the latest in the cycle after the
  // pass's end-of-pass token is taken
  void check_report() {
    if (dut->wdec_drop_valid) {
      reports++;
      if (unreported.empty()) {
        printf("cycle %ld: drop report with no pass accepted\n", cycle);
        errors++;
      } else {
        const Expect& e = unreported.front();
        if (!e.settled) {
          printf("cycle %ld layer %s: drop report before the final mask\n", cycle, layers[e.layer].name.c_str());
          errors++;
        } else if ((long)dut->wdec_drop_count != e.dropped) {
          if (errors < 10)
            printf("cycle %ld layer %s (%zu dead): %d weights dropped, expected %ld\n", cycle,
                   layers[e.layer].name.c_str(), e.dead.count(), (int)dut->wdec_drop_count, e.dropped);
          errors++;
        }
        dropped += e.dropped;
        decoded += e.decoded;
        unreported.pop_front();
      }
    }
    if (reports < eops_before) {
      printf("cycle %ld: the drop report of pass %ld is late\n", cycle, reports);
      errors++;
      reports = eops_before;
    }
  }

  // Stream checks: one per decoded sparse first pass, in pass order, with
  // the error flag of that pass's end-of-pass token
  void check_stream() {
    if (dut->wdec_check_err && !dut->wdec_check_valid) {
      printf("cycle %ld: stream check error flag without a check\n", cycle);
      errors++;
    }
    if (!dut->wdec_check_valid) return;
    checks++;
    if (checks_owed.empty()) {
      if (errors < 10) printf("cycle %ld: stream check with no decoded first pass owed one\n", cycle);
      errors++;
      return;
    }
    if ((bool)dut->wdec_check_err != checks_owed.front().err) {
      if (errors < 10)
        printf("cycle %ld: stream check of pass %ld has error flag %d, its end-of-pass %d\n", cycle,
               checks_owed.front().serial, (int)dut->wdec_check_err, (int)checks_owed.front().err);
      errors++;
    }
    checks_owed.pop_front();
  }

  // One clock cycle of the environment around the decoder
  void step() {
    // Pass request. A late one waits while two passes owe their final mask.
    if (!pending.empty() && !(pending.front().late && !offered && owing.size() >= 2)) {
      offered = true;
      const Layer& L = layers[pending.front().layer];
      dut->loop_pass_valid = 1;
      dut->loop_pass_kind = L.kind;
      dut->loop_pass_w_offset = L.w_offset;
      dut->loop_pass_w_bytes = L.request_bytes();
      dut->loop_pass_taps = L.kind == FC || L.kind == GRU ? 1 : L.taps;
      dut->loop_pass_in_ch = L.in_ch;
      dut->loop_pass_out_ch = L.out_ch;
      dut->loop_pass_w8 = L.w8;
      dut->loop_pass_h_ch = L.h_ch;
      dut->loop_pass_dead_h = pending.front().dead_h.to_ullong();
      set_dead(pending.front().late ? pending.front().maybe : pending.front().dead);
      dut->loop_pass_first = pending.front().first;
      dut->loop_pass_late = pending.front().late;
    } else {
      dut->loop_pass_valid = 0;
      dut->loop_pass_late = 0;
    }
    // Late masks in order, never in the cycle of their own request
    dut->loop_mask_valid = !late_owed.empty() && late_owed.front().due <= cycle;
    dut->loop_mask_final = chance(0.5);
    if (dut->loop_mask_valid) {
      route_mask(late_owed.front().dead, late_owed.front().final);
      set_mask(late_owed.front().dead);
      dut->loop_mask_final = late_owed.front().final;
      late_sent += late_owed.front().final;
      late_owed.pop_front();
    } else {
      set_mask(Mask().set());
    }

    if (stretches) {
      if (stretch_left == 0) {
        stretch_ready = !stretch_ready;
        long shortest = stretch_ready ? 1 : 20, longest = stretch_ready ? 40 : 300;
        stretch_left = std::uniform_int_distribution<long>(shortest, longest)(stretch_rng);
      }
      stretch_left--;
      dut->loop_term_ready = stretch_ready;
    } else {
      dut->loop_term_ready = chance(ready_p);
    }
    // Slot read data two cycles after the grant
    dut->dma_slot_rvalid = flight[2];
    if (flight[2]) {
      for (int k = 0; k < 8; k++) {
        uint32_t v = 0;
        for (int b = 0; b < 4; b++) v |= (uint32_t)slot[flight_addr[2] * 32 + k * 4 + b] << (8 * b);
        dut->dma_slot_rdata[k] = v;
      }
    }
    dut->dma_slot_gnt = 0;
    dut->eval();
    dut->dma_slot_gnt = dut->wdec_slot_req && chance(grant_p);
    dut->eval();
    if (dut->dma_slot_gnt) check_grant(dut->wdec_slot_addr);

    if (dut->loop_pass_valid && dut->wdec_pass_ready) {
      // A late pass is known only by its request's mask until the final
      // mask comes
      Pass shown = pending.front();
      if (shown.late) shown.dead = shown.maybe;
      Expect e = expect(shown);
      e.settled = !shown.late;
      e.accepted = cycle;
      e.serial = accepted_count++;
      offered = false;
      if (shown.late) {
        if (!owing.empty()) late_behind_late++;
        owing.push_back(e.serial);
      }
      if (e.check) checks_owed.push_back({e.serial, e.terms.back().err});
      if (pending.front().late) {
        // Sometimes a mask that clears only some of the live channels first
        const Pass& p = pending.front();
        long due = cycle + 1 + rnd(0, late_delay);
        long final_due = cycle + rnd(late_final_min, late_final_max);
        if (late_final_min > 0) due = cycle + 1 + rnd(0, (int)(final_due - cycle - 1));
        if (!late_owed.empty()) due = std::max(due, late_owed.back().due);
        bool partial_first = chance(0.5);
        if (partial_first) {
          Mask partial = p.maybe;
          for (int c = 0; c < 256; c++)
            if (partial[c] && !p.dead[c] && chance(0.5)) partial[c] = false;
          late_owed.push_back({due, partial, false});
          due += rnd(0, late_delay);
        }
        if (late_final_min > 0) due = std::max(final_due, late_owed.empty() ? 0 : late_owed.back().due);
        late_owed.push_back({due, p.dead, true});
      }
      open.push_back(e);
      unreported.push_back(e);
      pending.pop_front();
    }
    check_report();
    eops_before = eops;
    if (dut->wdec_term_valid && dut->loop_term_ready) {
      Term got = sample();
      if (first_term_cycle < 0) first_term_cycle = cycle;
      last_term_cycle = cycle;
      terms++;
      if (got.eop) eops++;
      check_term(got);
    }
    check_stream();
    count_corners();
    flight[2] = flight[1];
    flight_addr[2] = flight_addr[1];
    flight[1] = dut->dma_slot_gnt;
    flight_addr[1] = dut->wdec_slot_addr;
    tick();
  }

  // Step queue level and drop-stage records, read for the corner counts only
  void count_corners() {
    auto* root = dut->rootp;
    int level = root->tv_wdec__DOT__queue_level;
    int held = root->tv_wdec__DOT__u_drop__DOT__rec_count;
    int head = root->tv_wdec__DOT__u_drop__DOT__rec_head;
    int late_bits = root->tv_wdec__DOT__u_drop__DOT__rec_late;
    int owing_records = 0;
    for (int k = 0; k < held; k++) owing_records += late_bits >> ((head + k) % DROP_RECORDS) & 1;
    queue_level_max = std::max(queue_level_max, level);
    auto stretch = [](bool now, bool& was, long& count) {
      if (now && !was) count++;
      was = now;
    };
    stretch(held == DROP_RECORDS, was_full, records_full);
    stretch(owing_records >= 2, was_two_owing, records_two_owing);
    stretch(level > STEP_QUEUE_BANK, was_past_bank, queue_past_bank);
    stretch(level >= STEP_QUEUE_LIMIT, was_at_limit, queue_at_limit);
    if (root->tv_wdec__DOT__u_drop__DOT__mask_to_record && root->tv_wdec__DOT__u_drop__DOT__owed_index != head)
      masks_behind_head++;
  }

  bool busy() const { return !pending.empty() || !open.empty() || running; }

  // A decoder that stops making progress ends the test at once, so a hang
  // costs seconds and not the whole cycle budget of every later pass
  bool run(long limit) {
    long start = cycle, last_terms = terms, last_progress = cycle;
    while (busy() && cycle - start < limit) {
      step();
      if (terms != last_terms) {
        last_terms = terms;
        last_progress = cycle;
      }
      if (cycle - last_progress > 20000) {
        printf("cycle %ld: no term for 20000 cycles, %zu passes pending, %zu open\n", cycle, pending.size(),
               open.size());
        printf("FAIL wdec\n");
        exit(1);
      }
    }
    for (int k = 0; k < 20; k++) step();
    if (busy()) {
      printf("timeout: %zu passes pending, %zu open\n", pending.size(), open.size());
      errors++;
      return false;
    }
    if (dut->wdec_term_valid) {
      printf("term valid after the last pass\n");
      errors++;
    }
    if (!unreported.empty()) {
      printf("%zu passes ended without a drop report\n", unreported.size());
      errors++;
      unreported.clear();
    }
    if (!checks_owed.empty()) {
      printf("%zu decoded first passes ended without a stream check\n", checks_owed.size());
      errors++;
      checks_owed.clear();
    }
    return true;
  }
};

// Dead masks of a layer. Masks only name channels below IN_CH, which for a
// depthwise layer are its filters and for FC its input elements.
std::mt19937_64 mask_rng(2024);
int mask_rnd(int lo, int hi) { return std::uniform_int_distribution<int>(lo, hi)(mask_rng); }

// None dead, all dead, one dead, 25%, exactly 50% and 90% dead at random, only the
// last live, only the first and the last live, only the first dead, only the
// last dead
const int MASK_HALF = 4;

std::vector<Mask> mask_cases(const Layer& L) {
  int n = L.in_ch;
  std::vector<Mask> c;
  Mask all, one, last_live, ends_live, first_dead, last_dead;
  for (int i = 0; i < n; i++) all.set(i);
  one.set(mask_rnd(0, n - 1));
  last_live = all;
  last_live.reset(n - 1);
  ends_live = last_live;
  ends_live.reset(0);
  first_dead.set(0);
  last_dead.set(n - 1);
  c.push_back(Mask());
  c.push_back(all);
  c.push_back(one);
  for (int percent : {25, 50, 90}) {
    Mask m;
    for (int i = 0; i < n; i++)
      if (mask_rnd(0, 99) < percent) m.set(i);
    c.push_back(m);
  }
  // The half-dead mask of the cycle table has exactly n / 2 dead channels
  std::vector<int> order(n);
  for (int i = 0; i < n; i++) order[i] = i;
  std::shuffle(order.begin(), order.end(), mask_rng);
  c[MASK_HALF].reset();
  for (int i = 0; i < n / 2; i++) c[MASK_HALF].set(order[i]);
  c.push_back(last_live);
  c.push_back(ends_live);
  c.push_back(first_dead);
  c.push_back(last_dead);
  return c;
}

Layer make(const std::string& name, Kind kind, int taps, int in_ch, int out_ch, double sparsity) {
  Layer L;
  L.name = name;
  L.kind = kind;
  L.taps = taps;
  L.in_ch = in_ch;
  L.out_ch = out_ch;
  fill(L, sparsity);
  return L;
}

}  // namespace

int main(int argc, char** argv) {
  Verilated::commandArgs(argc, argv);
  Bench b;
  b.dut = new Vtv_wdec;
  for (auto& v : b.slot) v = (uint8_t)rnd(0, 255);

  // Layer set
  PackStyle plain, mixed{0.5, 0.3};
  std::vector<std::pair<Layer, PackStyle>> set;
  const double sparsities[] = {0.3, 0.5, 0.8, 1.0};
  for (double s : sparsities) {
    char n[64];
    snprintf(n, sizeof n, "conv3x3 8>16 %.0f%%", s * 100);
    set.push_back({make(n, CONV, 9, 8, 16, s), plain});
    snprintf(n, sizeof n, "conv3x3 8>16 %.0f%% crossed", s * 100);
    set.push_back({make(n, CONV, 9, 8, 16, s), mixed});
    snprintf(n, sizeof n, "dw3x3 64 %.0f%%", s * 100);
    set.push_back({make(n, DWCONV, 9, 64, 64, s), mixed});
    snprintf(n, sizeof n, "pw 64>64 %.0f%%", s * 100);
    set.push_back({make(n, PWCONV, 1, 64, 64, s), mixed});
  }
  set.push_back({make("conv1x1 3>40 small radix", CONV, 1, 3, 40, 0.6), mixed});
  set.push_back({make("dw1x1 96 radix one", DWCONV, 1, 96, 96, 0.7), mixed});
  set.push_back({make("conv5x5 1>64 first layer", CONV, 25, 1, 64, 0.8), mixed});
  {
    Layer L = make("conv3x3 all -8", CONV, 9, 4, 8, 0.0);
    for (auto& w : L.weights) w = -8;
    set.push_back({L, plain});
  }
  {
    Layer L = make("conv3x3 pruned ends", CONV, 9, 4, 12, 0.5);
    prune_filter(L, 0);
    prune_filter(L, 5);
    prune_filter(L, 6);
    prune_filter(L, 11);
    set.push_back({L, plain});
    Layer M = L;
    M.name = "conv3x3 pruned ends crossed";
    set.push_back({M, PackStyle{1.0, 0.5}});
  }
  {
    Layer L = make("conv5x5 256>4 long runs", CONV, 25, 256, 4, 0.93);
    prune_filter(L, 1);
    prune_filter(L, 3);
    set.push_back({L, mixed});
    Layer M = L;
    M.name = "conv5x5 256>4 plain packing";
    set.push_back({M, plain});
  }
  {
    Layer L = make("dw3x3 last weight at end", DWCONV, 9, 16, 16, 0.5);
    L.weights.back() = 3;
    set.push_back({L, plain});
  }
  set.push_back({make("fc 64>12", FC, 1, 64, 12, 0.5), plain});
  set.push_back({make("fc 48>130", FC, 1, 48, 130, 0.3), plain});
  set.push_back({make("fc 24>256 sparse", FC, 1, 24, 256, 0.9), plain});

  // Streams at scattered byte offsets, dense areas 32-byte aligned
  int offset = 40;
  for (auto& [L, st] : set) {
    if (L.kind != FC) L.bytes = pack(L, st);
    if (L.kind == FC) offset = (offset + 31) & ~31;
    size_t need = L.kind == FC ? (size_t)((L.out_ch + 63) / 64) * L.in_ch * 32 : L.bytes.size();
    b.place(L, offset);
    if (L.kind != FC && !same_terms(expect_stream(L, b.slot), expect_sparse(L))) {
      printf("layer %s: stream reference disagrees with the dense weights\n", L.name.c_str());
      return 2;
    }
    b.layers.push_back(L);
    offset += (int)need + rnd(1, 70);
  }
  printf("slot image uses %d bytes\n", offset);

  b.reset();
  int fails = 0;
  struct Phase {
    const char* name;
    double ready, grant;
  };
  // Reset in mid-traffic, then a pass request in the first cycle after reset
  {
    b.ready_p = 0.8;
    b.grant_p = 0.7;
    for (int k = 0; k < 6; k++) b.push(rnd(0, (int)b.layers.size() - 1));
    for (int k = 0; k < 150; k++) b.step();
    b.forget();
    b.reset();
    long errors_before = b.errors;
    for (int k = 0; k < 4; k++) b.push(rnd(0, (int)b.layers.size() - 1));
    b.run(400000);
    printf("phase %-24s %s\n", "reset in mid-traffic", b.errors == errors_before ? "ok" : "errors");
  }
  const Phase phases[] = {{"random ready and grant", 0.7, 0.6}, {"slow grant", 1.0, 0.25}, {"full rate", 1.0, 1.0}};

  // Three passes of one layer, and at full rate one table row. The last
  // column is the worst of the later two passes over max(terms, decode).
  auto run_three = [&](int li, const Mask& dead, long limit) {
    long t0 = b.terms;
    size_t from = b.timings.size();
    b.first_term_cycle = -1;
    for (int k = 0; k < 3; k++) b.push(li, dead);
    b.run(limit);
    if (b.ready_p != 1.0 || b.grant_p != 1.0) return false;
    long terms = b.terms - t0, rule = 0, worst = 0;
    for (size_t n = from; n < b.timings.size(); n++) {
      const PassTiming& t = b.timings[n];
      rule += t.rule_cycles;
      if (n > from) worst = std::max(worst, t.cycles - std::max(t.terms, t.rule_cycles));
    }
    long cycles = b.last_term_cycle - b.first_term_cycle + 1;
    printf("%-40s %7ld %7ld %7ld %6ld %6ld", b.layers[li].name.c_str(), terms, rule, cycles,
           cycles - std::max(terms, rule), worst);
    return true;
  };
  auto table_head = [](const char* what, const char* more) {
    printf("%-40s %7s %7s %7s %6s %6s%s\n", what, "terms", "decode", "cycles", "over", "pass", more);
  };

  table_head("layer (passes x3)", "");
  for (const Phase& ph : phases) {
    b.ready_p = ph.ready;
    b.grant_p = ph.grant;
    long errors_before = b.errors;
    for (size_t li = 0; li < b.layers.size(); li++)
      if (run_three((int)li, Mask(), 400000)) printf("\n");
    // Back to back passes over mixed layers
    for (int k = 0; k < 40; k++) b.push(rnd(0, (int)b.layers.size() - 1));
    b.run(2000000);
    printf("phase %-24s %s\n", ph.name, b.errors == errors_before ? "ok" : "errors");
    if (b.errors != errors_before) fails++;
  }
  // Stream ends: truncated streams, weights at or past the last filter, empty
  // streams and good streams with bytes after their end, each checked against
  // the reference walk of the bytes within W_BYTES
  const size_t layer_set = b.layers.size();
  int place_at = offset;
  auto add = [&](Layer L, bool want_err, int spacing = 40) {
    if (place_at + (int)L.bytes.size() + 64 > (int)sizeof b.slot) {
      printf("case %s does not fit in the slot\n", L.name.c_str());
      exit(2);
    }
    b.place(L, place_at);
    place_at += (int)L.bytes.size() + rnd(1, spacing);
    bool err = false;
    expect_stream(L, b.slot, &err);
    if (err != want_err) {
      printf("case %s: the reference gives err=%d, the case was built for %d\n", L.name.c_str(), err, want_err);
      exit(2);
    }
    b.layers.push_back(L);
  };
  // Entry walk of a good stream: position before each entry
  auto walk = [&](const Layer& L, std::vector<long>& before) {
    long fsize = L.filter_size(), p = 0;
    before.clear();
    for (size_t k = 0; k < L.bytes.size(); k++) {
      before.push_back(p);
      int run = L.bytes[k] >> 4, value = L.bytes[k] & 15;
      if (value) p += run + 1;
      else if (run) p += run + 1;
      else p = (p / fsize + 1) * fsize;
    }
    before.push_back(p);
  };
  // Weight entry at exactly T (or past it by extra) after the stream's last
  // entry that does not end the pass
  auto to_end = [&](Layer L, int extra) {
    std::vector<long> before;
    walk(L, before);
    long total = (long)L.filter_size() * L.out_ch;
    size_t cut = 0;
    while (cut < L.bytes.size() && before[cut + 1] < total) cut++;
    L.bytes.resize(cut);
    long gap = total - before[cut];
    int run = (int)std::min<long>(gap, 15);
    if (gap > 15 && gap - run < 2) run = 13;
    if (gap > run)
      for (int c : escape_chunks((int)(gap - run), true)) L.bytes.push_back((uint8_t)((c - 1) << 4));
    run = std::min(15, run + extra);
    L.bytes.push_back((uint8_t)((run << 4) | (random_weight() & 15)));
    return L;
  };
  // The cases below are drawn from seeds of their own, so that the slot
  // layout and the tables stay put when the decoder's timing changes
  std::mt19937_64 saved_rng = rng;
  rng.seed(4141);
  {
    size_t first_case = b.layers.size();
    PackStyle split{0.3, 1.0};
    const struct {
      const char* name;
      Kind kind;
      int taps, in_ch, out_ch;
    } shapes[] = {{"conv3x3 4>6", CONV, 9, 4, 6}, {"dw3x3 8", DWCONV, 9, 8, 8}, {"pw 16>8", PWCONV, 1, 16, 8},
                  {"conv1x1 3>5", CONV, 1, 3, 5}, {"dw1x1 12", DWCONV, 1, 12, 12}, {"conv5x5 2>3", CONV, 25, 2, 3}};
    for (const auto& sh : shapes) {
      std::string n = sh.name;
      Layer G = make(n, sh.kind, sh.taps, sh.in_ch, sh.out_ch, 0.6);
      for (int j = 1; j <= std::min(20, G.filter_size()); j++) G.weights[G.weights.size() - j] = 0;
      G.bytes = pack(G, split);
      std::vector<long> before;
      walk(G, before);
      long total = (long)G.filter_size() * G.out_ch;
      long last_start = total - G.filter_size();

      Layer L = G;
      L.name = n + " one byte short";
      L.w_bytes = (int)G.bytes.size() - 1;
      add(L, true);

      // Cut right after an escape that a weight follows
      for (size_t k = 0; k + 1 < G.bytes.size(); k++) {
        if ((G.bytes[k] & 15) == 0 && (G.bytes[k] >> 4) && (G.bytes[k + 1] & 15)) {
          L = G;
          L.name = n + " escape without its weight";
          L.w_bytes = (int)k + 1;
          add(L, true);
          break;
        }
      }

      // Cut at an entry inside the last filter
      for (size_t k = G.bytes.size(); k-- > 0;) {
        if (before[k] >= last_start && before[k] < total && (G.bytes[k] & 15)) {
          L = G;
          L.name = n + " end inside the last filter";
          L.w_bytes = (int)k;
          add(L, true);
          break;
        }
      }

      L = to_end(G, 0);
      L.name = n + " weight at T";
      add(L, true);
      L = to_end(G, 3);
      L.name = n + " weight past T";
      add(L, true);

      L = G;
      L.name = n + " no bytes";
      L.w_bytes = 0;
      add(L, true);

      L = G;
      L.name = n + " trailing bytes";
      L.w_bytes = (int)G.bytes.size() + rnd(1, 40);
      add(L, false);

      // Escapes that land on or past T, then a weight and an end of filter
      // that belong to no pass
      Layer E = G;
      size_t cut = 0;
      while (cut < G.bytes.size() && before[cut + 1] < total) cut++;
      E.bytes.assign(G.bytes.begin(), G.bytes.begin() + cut);
      long gap = total - before[cut];
      while (gap > 16) {
        E.bytes.push_back(0xF0);
        gap -= 16;
      }
      E.bytes.push_back(gap >= 2 ? (uint8_t)((gap - 1) << 4) : 0x10);
      E.bytes.push_back(0x13);
      E.bytes.push_back(0x00);
      E.w_bytes = (int)E.bytes.size();
      E.name = n + " escape to the end, junk after";
      add(E, false);
      E.bytes.resize(E.bytes.size() - 3);
      E.bytes.push_back(0xF0);
      E.bytes.push_back(0x25);
      E.w_bytes = (int)E.bytes.size();
      E.name = n + " escape past the end, junk after";
      add(E, false);
    }
    // The two streams of the specification's example, 3x3 from 2 to 2 channels
    {
      Layer L = make("spec example, stream runs out", CONV, 9, 2, 2, 1.0);
      L.bytes = {0x05, 0xF0, 0xF3};
      add(L, true);
      L.name = "spec example, weight at T";
      L.bytes = {0x05, 0xF0, 0xF0, 0x33};
      add(L, true);
    }
    // Streams that end on a word boundary, inside one word, and across two
    {
      Layer L = make("conv3x3 2>3 word end", CONV, 9, 2, 3, 0.5);
      L.bytes = pack(L, plain);
      place_at = ((place_at + 31) & ~31) + 64 - (int)L.bytes.size();
      add(L, false);
      Layer M = L;
      M.name = "conv3x3 2>3 word end, short";
      M.w_bytes = (int)L.bytes.size() - 1;
      place_at = ((place_at + 31) & ~31) + 64 - (int)L.bytes.size();
      add(M, true);
      Layer S = make("pw 3>2 tiny", PWCONV, 1, 3, 2, 0.3);
      S.bytes = pack(S, plain);
      place_at = ((place_at + 31) & ~31) + 3;
      add(S, false);
      S.name = "pw 3>2 across two words";
      place_at = ((place_at + 31) & ~31) + 32 - (int)S.bytes.size() / 2;
      add(S, false);
      S.name = "pw 3>2 across two words, short";
      S.w_bytes = (int)S.bytes.size() - 2;
      place_at = ((place_at + 31) & ~31) + 32 - (int)S.bytes.size() / 2;
      add(S, true);
    }
    rng = saved_rng;
    table_head("stream end case (passes x3)", "    err");
    for (const Phase& ph : phases) {
      b.ready_p = ph.ready;
      b.grant_p = ph.grant;
      long errors_before = b.errors;
      for (size_t li = first_case; li < b.layers.size(); li++) {
        if (!run_three((int)li, Mask(), 400000)) continue;
        bool err = false;
        expect_stream(b.layers[li], b.slot, &err);
        printf(" %6d\n", err);
      }
      // Back to back over good and failing streams and the first layer set
      for (int k = 0; k < 60; k++) b.push(rnd(0, (int)b.layers.size() - 1));
      b.run(2000000);
      printf("phase %-24s %s\n", (std::string("stream ends, ") + ph.name).c_str(),
             b.errors == errors_before ? "ok" : "errors");
      if (b.errors != errors_before) fails++;
    }
  }


  // Pair cases
  const size_t pair_cases = b.layers.size();
  {
    saved_rng = rng;
    rng.seed(4242);
    size_t first_case = pair_cases;
    auto escape = [](int n) { return (uint8_t)((n - 1) << 4); };
    auto weight = [](int run, int value) { return (uint8_t)((run << 4) | (value & 15)); };
    const uint8_t end_of_filter = 0x00;

    // Pairs across tap, channel and filter boundaries
    std::vector<std::pair<Layer, PackStyle>> boundary;
    boundary.push_back({make("pairs across taps, conv3x3 3>4 dense", CONV, 9, 3, 4, 0.0), plain});
    boundary.push_back({make("pairs across channels, pw 7>5 dense", PWCONV, 1, 7, 5, 0.0), plain});
    boundary.push_back({make("pairs across filters, dw3x3 15 dense", DWCONV, 9, 15, 15, 0.0), plain});
    boundary.push_back({make("pairs across filters, conv1x1 1>150", CONV, 1, 1, 150, 0.6), PackStyle{1.0, 0.5}});
    boundary.push_back({make("long gaps, dw1x1 200", DWCONV, 1, 200, 200, 0.9), PackStyle{1.0, 1.0}});
    boundary.push_back({make("escapes everywhere, conv3x3 4>6", CONV, 9, 4, 6, 0.7), PackStyle{0.5, 1.0}});
    for (auto& [L, st] : boundary) {
      L.bytes = pack(L, st);
      add(L, false, 8);
    }

    // Decode cycles of a hand-made stream, counted by hand
    auto hand_cycles = [&](long cycles) {
      long walked = decode_cycles(walk_steps(b.layers.back(), b.slot).steps);
      if (walked != cycles) {
        printf("case %s: the step walk gives %ld decode cycles, not %ld\n", b.layers.back().name.c_str(), walked,
               cycles);
        exit(2);
      }
    };

    // Hand-made streams on a 3x3 convolution from 2 to 4 channels (T = 72).
    // Steps: escape and weight, weight and end of filter, two escapes and an
    // end of filter, escape and end of filter, then the pass ends on a
    // weight, with bytes after it that would fail.
    Layer H = make("escape pairs, last step second", CONV, 9, 2, 4, 1.0);
    H.bytes = {escape(2), weight(1, 3), weight(2, 5), end_of_filter, escape(4), escape(5), end_of_filter,
               escape(3), end_of_filter, weight(0, -1), escape(16), weight(0, 6), weight(15, 7), end_of_filter};
    add(H, false, 8);
    hand_cycles(4);
    H.name = "escape pairs, last step leads";
    H.bytes = {escape(2), weight(1, 3), weight(2, 5), end_of_filter, escape(4), escape(5), end_of_filter,
               escape(3), end_of_filter, escape(16), weight(1, 6), weight(2, 7), end_of_filter};
    add(H, false, 8);
    hand_cycles(4);
    // Escape and end of filter as second steps, and a lone end of filter at
    // a filter start that skips the last filter and ends the pass
    H.name = "escape pairs, end of filter second";
    H.bytes = {weight(0, 1), escape(4),    end_of_filter, weight(0, 2),  escape(4),     escape(5),
               end_of_filter, escape(3),   weight(3, 5),  weight(7, -4), end_of_filter, end_of_filter};
    add(H, false, 8);
    hand_cycles(4);

    // Every step holds an end of filter: one weight per filter, a lone end
    // of filter, or a weight on the last tap whose end of filter then skips
    // the whole next filter
    {
      Layer L = make("end of filter in every step, dw3x3 48", DWCONV, 9, 48, 48, 1.0);
      for (int f = 0; f < L.out_ch; f++) {
        int pick = rnd(0, 9);
        if (pick < 2) {
          L.bytes.push_back(end_of_filter);
        } else if (pick == 2 && f + 1 < L.out_ch) {
          L.bytes.push_back(weight(8, random_weight()));
          L.bytes.push_back(end_of_filter);
          f++;
        } else {
          L.bytes.push_back(weight(rnd(0, 7), random_weight()));
          L.bytes.push_back(end_of_filter);
        }
      }
      add(L, false, 8);
      L = make("end of filter in every step, conv3x3 4>24", CONV, 9, 4, 24, 1.0);
      for (int f = 0; f < L.out_ch; f++) {
        switch (rnd(0, 4)) {
          case 0: L.bytes.push_back(weight(rnd(0, 15), random_weight())); break;
          case 1: {
            int n = rnd(2, 16);
            L.bytes.push_back(escape(n));
            L.bytes.push_back(weight(rnd(0, std::min(15, 34 - n)), random_weight()));
            break;
          }
          case 2: break;
          case 3: L.bytes.push_back(escape(rnd(2, 16))); break;
          case 4:
            L.bytes.push_back(escape(rnd(2, 16)));
            L.bytes.push_back(escape(rnd(2, 16)));
            break;
        }
        L.bytes.push_back(end_of_filter);
      }
      add(L, false, 8);
      for (size_t li = b.layers.size() - 2; li < b.layers.size(); li++)
        for (const Step& step : walk_steps(b.layers[li], b.slot).steps)
          if (!step.end_of_filter) {
            printf("case %s has a step without an end of filter\n", b.layers[li].name.c_str());
            exit(2);
          }
    }

    // A last step that fails, ends the pass or needs a byte past the stream's
    // end, once leading its cycle and once as the second of a pair, with
    // bytes behind it that a pair would take
    const struct {
      const char* name;
      Kind kind;
      int taps, in_ch, out_ch;
    } shapes[] = {{"conv3x3 2>3", CONV, 9, 2, 3}, {"dw3x3 8", DWCONV, 9, 8, 8}, {"pw 8>5", PWCONV, 1, 8, 5}};
    enum End { ENDS, FAILS, ESCAPE_AT_END, STEP_SHORT };
    const char* end_names[] = {"ends the pass, bytes after", "weight at or past T, bytes after", "escape at the end",
                               "one step short"};
    for (const auto& sh : shapes) {
      for (int end = ENDS; end <= STEP_SHORT; end++) {
        for (bool lead : {true, false}) {
          bool found = false;
          for (int attempt = 0; attempt < 400 && !found; attempt++) {
            Layer G = make(sh.name, sh.kind, sh.taps, sh.in_ch, sh.out_ch, 0.6);
            G.weights.back() = random_weight();
            G.bytes = pack(G, PackStyle{0.3, 0.5});
            Layer L = G;
            if (end == ENDS) {
              L.bytes.insert(L.bytes.end(), {weight(15, 3), weight(2, 1), end_of_filter});
            } else if (end == FAILS) {
              L = to_end(G, 3);
              L.bytes.insert(L.bytes.end(), {weight(1, 1), end_of_filter});
            } else {
              L.w_bytes = rnd(1, (int)G.bytes.size() - 1);
            }
            L.w_offset = 0;
            std::vector<uint8_t> image(L.bytes.begin(), L.bytes.end());
            image.resize(image.size() + 8, 0);
            StepWalk w = walk_steps(L, image.data());
            const Step& last = w.steps.back();
            bool empty_step = last.past_end && last.start >= L.request_bytes();
            bool shape_ok = end == ENDS    ? !w.err
                            : end == FAILS ? w.err && !last.past_end
                            : end == ESCAPE_AT_END ? last.past_end && !empty_step && w.err
                                                   : empty_step;
            if (!shape_ok || last_step_leads(w.steps) != lead) continue;
            L.name = std::string(sh.name) + " " + end_names[end] + (lead ? ", leads" : ", second");
            add(L, end != ENDS, 8);
            found = true;
          }
          if (!found) {
            printf("no stream found for %s %s\n", sh.name, end_names[end]);
            exit(2);
          }
        }
      }
    }
    rng = saved_rng;

    table_head("pair case (passes x3)", "    err");
    for (const Phase& ph : phases) {
      b.ready_p = ph.ready;
      b.grant_p = ph.grant;
      long errors_before = b.errors;
      for (size_t li = first_case; li < b.layers.size(); li++) {
        if (!run_three((int)li, Mask(), 400000)) continue;
        bool err = false;
        expect_stream(b.layers[li], b.slot, &err);
        printf(" %6d\n", err);
      }
      for (int k = 0; k < 40; k++) b.push(rnd((int)first_case, (int)b.layers.size() - 1));
      b.run(2000000);
      printf("phase %-24s %s\n", (std::string("pairs, ") + ph.name).c_str(),
             b.errors == errors_before ? "ok" : "errors");
      if (b.errors != errors_before) fails++;
    }
  }

  // Dead masks over both sets, each layer with every mask of its own list,
  // then back to back over random layers and masks. Masks are drawn from
  // their own generator, so the runs above keep their random sequence. Small
  // dense layers are added here, where a pass has one or two words to fetch.
  {
    const struct {
      const char* name;
      int in_ch, out_ch;
    } small_fc[] = {{"fc 1>64 one word", 1, 64}, {"fc 2>40 two words", 2, 40}, {"fc 8>100 two groups", 8, 100}};
    for (const auto& f : small_fc) {
      Layer L = make(f.name, FC, 1, f.in_ch, f.out_ch, 0.3);
      place_at = (place_at + 31) & ~31;
      b.place(L, place_at);
      place_at += (int)L.bytes.size();
      b.layers.push_back(L);
    }
    printf("slot image uses %d bytes with every case\n", place_at);
    std::vector<std::vector<Mask>> cases;
    for (const Layer& L : b.layers) cases.push_back(mask_cases(L));
    // The stream walk and the dense weights must agree on every mask
    for (size_t li = 0; li < layer_set; li++) {
      const Layer& L = b.layers[li];
      if (L.kind == FC) continue;
      for (const Mask& dead : cases[li]) {
        long from_stream = 0, from_weights = 0;
        std::vector<Term> t = expect_stream(L, b.slot, nullptr, nullptr, dead, &from_stream);
        if (!same_terms(t, expect_sparse(L, dead, &from_weights)) || from_stream != from_weights) {
          printf("layer %s (%zu dead): stream reference disagrees with the dense weights\n", L.name.c_str(),
                 dead.count());
          return 2;
        }
      }
    }
    const Phase mask_phases[] = {{"dead masks, random ready and grant", 0.7, 0.6},
                                 {"dead masks, slow grant", 1.0, 0.25},
                                 {"dead masks, full rate", 1.0, 1.0}};
    table_head("layer, half dead (passes x3)", " decoded dropped");
    for (const Phase& ph : mask_phases) {
      b.ready_p = ph.ready;
      b.grant_p = ph.grant;
      long errors_before = b.errors;
      for (size_t li = 0; li < b.layers.size(); li++) {
        for (const Mask& dead : cases[li]) b.push((int)li, dead);
        b.run(400000);
        if (li >= layer_set) continue;
        long d0 = b.dropped, w0 = b.decoded;
        if (run_three((int)li, cases[li][MASK_HALF], 400000))
          printf(" %7ld %7ld\n", b.decoded - w0, b.dropped - d0);
      }
      for (int k = 0; k < 80; k++) {
        int li = rnd(0, (int)b.layers.size() - 1);
        b.push(li, cases[li][mask_rnd(0, (int)cases[li].size() - 1)]);
      }
      b.run(4000000);
      printf("phase %-34s %s\n", ph.name, b.errors == errors_before ? "ok" : "errors");
      if (b.errors != errors_before) fails++;
    }

    // Late masks: the first pass of a layer goes out with every channel, or
    // some of them, marked as possibly dead, and its mask follows 1 to 200
    // cycles after the take. Terms, tags and drop counts must be those of the
    // final mask.
    const Phase late_phases[] = {{"late masks, random ready and grant", 0.7, 0.6},
                                 {"late masks, slow grant", 1.0, 0.25},
                                 {"late masks, full rate", 1.0, 1.0}};
    b.late_p = 1.0;
    for (const Phase& ph : late_phases) {
      b.ready_p = ph.ready;
      b.grant_p = ph.grant;
      long errors_before = b.errors, sent_before = b.late_sent;
      for (int delay : {0, 8, 40, 200}) {
        b.late_delay = delay;
        for (size_t li = 0; li < b.layers.size(); li++) {
          if (b.layers[li].kind == FC) continue;
          const Mask& dead = cases[li][mask_rnd(0, (int)cases[li].size() - 1)];
          b.push((int)li, dead, true);
          if (mask_rnd(0, 1)) b.push((int)li, dead);
        }
        b.run(4000000);
      }
      printf("phase %-34s %s, %ld late masks\n", ph.name, b.errors == errors_before ? "ok" : "errors",
             b.late_sent - sent_before);
      if (b.errors != errors_before || b.late_sent == sent_before) fails++;
    }

    // Final masks 1,300 to 1,800 cycles after the take, with passes queued
    // behind. The decoder runs ahead of the waiting pass until the step
    // queue passes one bank and reaches its limit.
    {
      const Phase long_phases[] = {{"long late masks, random ready and grant", 0.7, 0.6},
                                   {"long late masks, full rate", 1.0, 1.0}};
      std::vector<int> big;
      for (const char* name : {"pw 64>64 30%", "conv5x5 256>4 long runs", "pw 64>64 50%", "dw3x3 64 30%",
                               "conv3x3 8>16 30% crossed"})
        for (size_t li = 0; li < b.layers.size(); li++)
          if (b.layers[li].name == name) big.push_back((int)li);
      if (big.size() != 5) {
        printf("long late masks: a layer is missing\n");
        exit(2);
      }
      b.late_final_min = 1300;
      b.late_final_max = 1800;
      for (const Phase& ph : long_phases) {
        b.ready_p = ph.ready;
        b.grant_p = ph.grant;
        b.queue_level_max = 0;
        long errors_before = b.errors, sent_before = b.late_sent, past_before = b.queue_past_bank,
             limit_before = b.queue_at_limit;
        for (int round = 0; round < 2; round++) {
          for (int li : big) {
            const std::vector<Mask>& c = cases[li];
            b.push(li, c[mask_rnd(0, (int)c.size() - 1)], true);
            b.push(li, c[mask_rnd(0, (int)c.size() - 1)]);
            b.push(li, c[MASK_HALF]);
          }
        }
        b.run(4000000);
        long past = b.queue_past_bank - past_before, at_limit = b.queue_at_limit - limit_before;
        bool full = past > 0 && at_limit > 0;
        printf("phase %-34s %s, %ld late masks, %ld times past %d steps, %ld at the issue limit, largest step "
               "queue level %d\n",
               ph.name, b.errors == errors_before && full ? "ok" : "errors", b.late_sent - sent_before, past,
               STEP_QUEUE_BANK, at_limit, b.queue_level_max);
        if (!full) printf("the step queue did not pass %d steps and reach its limit of %d\n", STEP_QUEUE_BANK,
                          STEP_QUEUE_LIMIT);
        if (b.errors != errors_before || b.late_sent == sent_before || !full) fails++;
      }
      b.late_final_min = b.late_final_max = 0;
    }

    // Small layers whose late first pass waits 300 to 700 cycles for its
    // final mask. Behind it the decoder restarts on three more passes of the
    // layer until every record is held, or on one more pass and the next
    // layer's late first pass, which tv_loop sends while the first still
    // owes its mask.
    {
      const Phase record_phases[] = {{"four records, random ready and grant", 0.7, 0.6},
                                     {"four records, full rate", 1.0, 1.0}};
      std::vector<int> small;
      for (const char* name : {"dw3x3 64 80%", "conv3x3 8>16 80%", "conv1x1 3>40 small radix", "dw1x1 96 radix one",
                               "conv3x3 pruned ends", "dw3x3 last weight at end"})
        for (size_t li = 0; li < b.layers.size(); li++)
          if (b.layers[li].name == name) small.push_back((int)li);
      if (small.size() != 6) {
        printf("four records: a layer is missing\n");
        exit(2);
      }
      b.late_final_min = 300;
      b.late_final_max = 700;
      for (const Phase& ph : record_phases) {
        b.ready_p = ph.ready;
        b.grant_p = ph.grant;
        long errors_before = b.errors, full_before = b.records_full, two_before = b.records_two_owing,
             behind_before = b.masks_behind_head, late_before = b.late_behind_late;
        for (int li : small) {
          const std::vector<Mask>& c = cases[li];
          b.push(li, c[mask_rnd(0, (int)c.size() - 1)], true);
          b.push(li, c[MASK_HALF]);
          b.push(li, c[mask_rnd(0, (int)c.size() - 1)]);
          b.push(li, Mask());
        }
        for (int li : small) {
          const std::vector<Mask>& c = cases[li];
          b.push(li, c[mask_rnd(0, (int)c.size() - 1)], true);
          b.push(li, c[MASK_HALF]);
        }
        b.run(4000000);
        long full = b.records_full - full_before, two = b.records_two_owing - two_before,
             behind = b.masks_behind_head - behind_before, late = b.late_behind_late - late_before;
        bool reached = full > 0 && two > 0 && behind > 0 && late > 0;
        printf("phase %-34s %s, %ld times %d records held, %ld times two owing, %ld masks behind the head, %ld late "
               "requests taken while a pass owed\n",
               ph.name, b.errors == errors_before && reached ? "ok" : "errors", full, DROP_RECORDS, two, behind, late);
        if (b.errors != errors_before || !reached) fails++;
      }
      b.late_final_min = b.late_final_max = 0;
    }
    b.late_p = 0.0;

    // Wholly dead passes: the first pass of a layer is decoded whatever its
    // mask, a later one is answered at once with the token of a full decode
    // and fetches no slot word
    auto find = [&](const char* name) {
      for (size_t li = 0; li < b.layers.size(); li++)
        if (b.layers[li].name == name) return (int)li;
      printf("no layer named %s\n", name);
      exit(2);
    };
    const char* dead_names[] = {"pw 64>64 30%",
                                "dw3x3 64 50%",
                                "conv3x3 8>16 80% crossed",
                                "conv3x3 8>16 100%",
                                "conv5x5 256>4 long runs",
                                "conv3x3 4>6 weight past T",
                                "dw3x3 8 one byte short",
                                "pw 16>8 no bytes",
                                "spec example, stream runs out",
                                "escape pairs, last step leads",
                                "conv3x3 2>3 weight at or past T, bytes after, second",
                                "fc 48>130"};
    std::vector<int> dead_layers;
    for (const char* name : dead_names) dead_layers.push_back(find(name));
    auto all_of = [&](int li) {
      Mask m;
      for (int c = 0; c < b.layers[li].in_ch; c++) m.set(c);
      return m;
    };
    // Columns: the first pass of the layer with every channel dead, then the
    // worst undecoded pass from its request on an idle decoder, and behind
    // another pass from that pass's end of pass
    printf("%-40s %7s %7s %7s %6s %6s %6s\n", "dead passes, first pass all dead", "terms", "decode", "cycles",
           "alone", "behind", "err");
    for (const Phase& ph : mask_phases) {
      b.ready_p = ph.ready;
      b.grant_p = ph.grant;
      long errors_before = b.errors;
      for (int li : dead_layers) {
        const Mask all = all_of(li);
        size_t from = b.timings.size();
        b.push(li, Mask(), true);
        b.push(li, all);
        b.push(li, all);
        b.push(li, cases[li][MASK_HALF]);
        b.push(li, all);
        b.push(li, all, true);
        b.push(li, all);
        b.push(li, all);
        b.run(400000);

        // A first pass with every channel dead, alone, must fetch its stream
        long before_first = b.grants;
        b.push(li, all, true);
        b.run(400000);
        if (b.layers[li].request_bytes() > 0 && b.grants == before_first) {
          printf("layer %s: first pass with every channel dead fetched no slot word\n", b.layers[li].name.c_str());
          b.errors++;
        }

        // Later dead passes alone, after the first pass has finished
        long grants_before = b.grants;
        for (int k = 0; k < 4; k++) b.push(li, all);
        b.run(400000);
        if (b.layers[li].kind != FC && b.grants != grants_before) {
          printf("layer %s: undecoded dead passes fetched %ld slot words\n", b.layers[li].name.c_str(),
                 b.grants - grants_before);
          b.errors++;
        }
        if (ph.ready != 1.0 || ph.grant != 1.0) continue;
        long alone = 0, behind = 0;
        const PassTiming* first_dead = nullptr;
        for (size_t n = from; n < b.timings.size(); n++) {
          const PassTiming& t = b.timings[n];
          if (t.undecoded) {
            long& worst = t.queued ? behind : alone;
            worst = std::max(worst, t.cycles);
          }
          if (t.all_dead && !t.undecoded && !first_dead) first_dead = &t;
        }
        bool err = false;
        if (b.layers[li].kind != FC) expect_stream(b.layers[li], b.slot, &err);
        if (first_dead)
          printf("%-40s %7ld %7ld %7ld %6ld %6ld %6d\n", b.layers[li].name.c_str(), first_dead->terms,
                 first_dead->rule_cycles, first_dead->cycles, alone, behind, err);
        else
          printf("%-40s %7s %7s %7s %6ld %6ld %6d\n", b.layers[li].name.c_str(), "-", "-", "-", alone, behind, err);
      }

      // Layers that alternate, so the flag and the count of a later dead
      // pass must come from its own layer's first pass
      for (size_t n = 0; n + 1 < dead_layers.size(); n++) {
        int one = dead_layers[n], other = dead_layers[n + 1];
        b.push(one, cases[one][MASK_HALF], true);
        b.push(one, all_of(one));
        b.push(other, all_of(other), true);
        b.push(other, all_of(other));
        b.push(one, all_of(one), true);
        b.push(one, all_of(one));
      }
      b.run(2000000);
      printf("phase %-34s %s\n", (std::string("dead passes, ") + (ph.name + 12)).c_str(),
             b.errors == errors_before ? "ok" : "errors");
      if (b.errors != errors_before) fails++;
    }

    // Reset with dead passes queued behind a failing layer, then a request
    // in the first cycle after reset. The first pass after reset is decoded
    // and later dead passes take its flag, never one from before the reset.
    {
      long errors_before = b.errors;
      b.ready_p = 0.8;
      b.grant_p = 0.7;
      int failing = find("conv3x3 4>6 weight past T"), good = find("pw 16>8 trailing bytes");
      for (int cut : {3, 15, 40, 90}) {
        b.push(failing, Mask(), true);
        for (int k = 0; k < 4; k++) b.push(failing, all_of(failing));
        for (int k = 0; k < cut; k++) b.step();
        b.forget();
        b.reset();
        b.push(good, all_of(good), true);
        for (int k = 0; k < 3; k++) b.push(good, all_of(good));
        b.push(failing, all_of(failing), true);
        b.push(failing, all_of(failing));
        b.run(400000);
      }
      printf("phase %-34s %s\n", "reset among dead passes", b.errors == errors_before ? "ok" : "errors");
      if (b.errors != errors_before) fails++;
    }

    // Long stretches of loop_term_ready low fill the weight FIFO while pairs
    // keep coming
    {
      long errors_before = b.errors;
      b.stretches = true;
      b.ready_p = 1.0;
      b.grant_p = 1.0;
      std::vector<int> busy = {find("pw 64>64 30%"), find("conv3x3 all -8"), find("dw3x3 64 30%"),
                               find("conv1x1 3>40 small radix")};
      for (size_t li = pair_cases; li < pair_cases + 16; li++) busy.push_back((int)li);
      for (int li : busy) {
        b.push(li, Mask(), true);
        b.push(li, cases[li][MASK_HALF]);
        b.push(li, cases[li][2]);
      }
      b.run(4000000);
      b.grant_p = 0.6;
      for (int k = 0; k < 30; k++) {
        int li = busy[mask_rnd(0, (int)busy.size() - 1)];
        b.push(li, cases[li][mask_rnd(0, (int)cases[li].size() - 1)]);
      }
      b.run(4000000);
      b.stretches = false;
      printf("phase %-34s %s\n", "full weight FIFO", b.errors == errors_before ? "ok" : "errors");
      if (b.errors != errors_before) fails++;
    }
  }
  // Random byte streams on small layers: weights, escapes and ends of filter
  // in any order, streams cut anywhere, masks of every kind. They are written
  // over the slot from its start, so this section runs last.
  {
    std::mt19937_64 fuzz_rng(777);
    auto draw = [&](int lo, int hi) { return std::uniform_int_distribution<int>(lo, hi)(fuzz_rng); };
    const Kind kinds[] = {CONV, DWCONV, PWCONV};
    const int tap_counts[] = {1, 2, 3, 9, 25};
    size_t first_case = b.layers.size();
    int at = 0;
    for (int n = 0; n < 500; n++) {
      Layer L;
      L.kind = kinds[draw(0, 2)];
      L.taps = L.kind == PWCONV ? 1 : tap_counts[draw(0, 4)];
      L.in_ch = draw(1, L.kind == DWCONV ? 12 : 6);
      L.out_ch = L.kind == DWCONV ? L.in_ch : draw(1, 8);
      int length = draw(0, 40);
      for (int k = 0; k < length; k++) {
        int pick = draw(0, 99);
        if (pick < 15) L.bytes.push_back(0x00);
        else if (pick < 40) L.bytes.push_back((uint8_t)(draw(1, 15) << 4));
        else L.bytes.push_back((uint8_t)((draw(0, 15) << 4) | draw(1, 15)));
      }
      if (draw(0, 2) == 0) L.w_bytes = draw(0, length);
      L.name = "random stream " + std::to_string(n);
      at += draw(0, 40);
      b.place(L, at);
      at += (int)L.bytes.size();
      b.layers.push_back(L);
    }
    const Phase fuzz_phases[] = {{"random streams, random ready and grant", 0.7, 0.6},
                                 {"random streams, full rate", 1.0, 1.0}};
    for (const Phase& ph : fuzz_phases) {
      b.ready_p = ph.ready;
      b.grant_p = ph.grant;
      long errors_before = b.errors;
      size_t from = b.timings.size();
      for (size_t li = first_case; li < b.layers.size(); li++) {
        const Layer& L = b.layers[li];
        Mask all, some;
        for (int c = 0; c < L.in_ch; c++) {
          all.set(c);
          if (draw(0, 1)) some.set(c);
        }
        bool dead_first = draw(0, 3) == 0;
        b.push((int)li, dead_first ? all : Mask(), true);
        b.push((int)li, some);
        b.push((int)li, all);
        b.push((int)li, Mask());
      }
      b.run(2000000);
      long worst = 0, undecoded = 0;
      for (size_t n = from; n < b.timings.size(); n++) {
        const PassTiming& t = b.timings[n];
        if (t.undecoded) undecoded = std::max(undecoded, t.cycles);
        else if (t.queued) worst = std::max(worst, t.cycles - std::max(t.terms, t.rule_cycles));
      }
      if (ph.ready == 1.0 && ph.grant == 1.0)
        printf("random streams at full rate: worst pass %ld cycles over max(terms, decode), undecoded dead pass %ld\n",
               worst, undecoded);
      printf("phase %-34s %s\n", ph.name, b.errors == errors_before ? "ok" : "errors");
      if (b.errors != errors_before) fails++;
    }
  }
  // INT8 dense passes, fully connected and GRU gate passes. Every earlier
  // section has finished, so the slot is written afresh from its start.
  {
    std::mt19937_64 w8_rng(8088);
    auto draw = [&](int lo, int hi) { return std::uniform_int_distribution<int>(lo, hi)(w8_rng); };
    auto make8 = [&](const std::string& name, Kind kind, int in_ch, int h_ch, int out_ch, double zeros) {
      Layer L;
      L.name = name;
      L.kind = kind;
      L.taps = 1;
      L.in_ch = in_ch;
      L.h_ch = h_ch;
      L.out_ch = out_ch;
      L.w8 = true;
      L.weights.assign((size_t)out_ch * L.elements(), 0);
      for (auto& w : L.weights)
        if (draw(0, 99) >= zeros * 100) w = draw(-128, 127);
      return L;
    };
    int at = 0;
    auto put = [&](Layer L) {
      at = (at + 31) & ~31;
      if (at + L.request_bytes() > (int)sizeof b.slot) {
        printf("case %s does not fit in the slot\n", L.name.c_str());
        exit(2);
      }
      b.place(L, at);
      at += (int)L.bytes.size();
      b.layers.push_back(L);
      return (int)b.layers.size() - 1;
    };
    auto x_masks = [&](const Layer& L) {
      std::vector<Mask> c;
      c.push_back(Mask());
      if (L.in_ch == 0) return c;
      Mask all, half, one_live;
      for (int i = 0; i < L.in_ch; i++) {
        all.set(i);
        if (draw(0, 1)) half.set(i);
      }
      one_live = all;
      one_live.reset(draw(0, L.in_ch - 1));
      c.push_back(all);
      c.push_back(half);
      c.push_back(one_live);
      return c;
    };
    auto h_masks = [&](const Layer& L) {
      std::vector<MaskH> c;
      c.push_back(MaskH());
      if (L.h_ch == 0) return c;
      MaskH all, half, last;
      for (int u = 0; u < L.h_ch; u++) {
        all.set(u);
        if (draw(0, 1)) half.set(u);
      }
      last.set(L.h_ch - 1);
      c.push_back(all);
      c.push_back(half);
      c.push_back(last);
      return c;
    };
    auto every_mask = [&](int li) {
      const Layer& L = b.layers[li];
      for (const Mask& dx : x_masks(L))
        for (const MaskH& dh : h_masks(L)) b.push(li, dx, true, dh);
    };
    const Phase w8_phases[] = {{"INT8, random ready and grant", 0.7, 0.6},
                               {"INT8, slow grant", 1.0, 0.25},
                               {"INT8, full rate", 1.0, 1.0}};

    // Every INT8 value in every lane, with blocks of two words and of one
    {
      Layer A = make8("w8 every value 256>64", FC, 256, 0, 64, 0.0);
      for (int o = 0; o < 64; o++)
        for (int i = 0; i < 256; i++) A.weights[(size_t)o * 256 + i] = (int8_t)(uint8_t)(i + 37 * o);
      Layer B = make8("w8 every value 256>32", FC, 256, 0, 32, 0.0);
      for (int o = 0; o < 32; o++)
        for (int i = 0; i < 256; i++) B.weights[(size_t)o * 256 + i] = (int8_t)(uint8_t)(i * 3 + 101 * o);
      int first = put(A), second = put(B);
      for (int li : {first, second}) {
        const Layer& L = b.layers[li];
        std::vector<std::bitset<256>> seen(L.out_ch);
        for (int o = 0; o < L.out_ch; o++)
          for (int i = 0; i < 256; i++) seen[o].set((uint8_t)L.weights[(size_t)o * 256 + i]);
        for (int o = 0; o < L.out_ch; o++)
          if (!seen[o].all()) {
            printf("case %s misses a value in lane %d\n", L.name.c_str(), o);
            exit(2);
          }
      }
      for (const Phase& ph : w8_phases) {
        b.ready_p = ph.ready;
        b.grant_p = ph.grant;
        long errors_before = b.errors;
        b.push(first);
        b.push(second);
        b.push(first);
        b.run(400000);
        printf("phase %-34s %s\n", (std::string("every value, ") + (ph.name + 6)).c_str(),
               b.errors == errors_before ? "ok" : "errors");
        if (b.errors != errors_before) fails++;
      }
    }

    // Fully connected layers of one to four groups and GRU gate passes of
    // both block sizes, beside INT4 and sparse passes
    at = 0;
    std::vector<int> w8_layers;
    const struct {
      const char* name;
      int in_ch, out_ch;
    } fc8[] = {{"w8 fc 40>12", 40, 12},   {"w8 fc 24>32", 24, 32},   {"w8 fc 20>33", 20, 33},
               {"w8 fc 16>64", 16, 64},   {"w8 fc 12>130", 12, 130}, {"w8 fc 8>200", 8, 200},
               {"w8 fc 3>256", 3, 256}};
    for (const auto& f : fc8) w8_layers.push_back(put(make8(f.name, FC, f.in_ch, 0, f.out_ch, 0.1)));
    const struct {
      const char* name;
      int in_ch, h_ch, out_ch;
    } gru8[] = {{"gru R 16+40", 16, 40, 40}, {"gru NH 40", 0, 40, 40},
                {"gru NX 16>40", 16, 0, 40}, {"gru R 10+24", 10, 24, 24}, {"gru NH 24", 0, 24, 24},
                {"gru NX 10>24", 10, 0, 24}, {"gru R 5+1", 5, 1, 1},      {"gru NH 1", 0, 1, 1},
                {"gru Z 3+64", 3, 64, 64}};
    for (const auto& g : gru8) w8_layers.push_back(put(make8(g.name, GRU, g.in_ch, g.h_ch, g.out_ch, 0.1)));
    std::vector<int> mixed_layers = w8_layers;
    for (const char* name : {"fc 64>12", "pw 64>64 50%", "dw3x3 64 80%"}) {
      int li = -1;
      for (size_t k = 0; k < b.layers.size(); k++)
        if (b.layers[k].name == name) li = (int)k;
      if (li < 0) {
        printf("no layer named %s\n", name);
        exit(2);
      }
      Layer L = b.layers[li];
      L.name = std::string(name) + " again";
      mixed_layers.push_back(put(L));
    }
    printf("slot image uses %d bytes in the INT8 section\n", at);

    table_head("INT8 layer (passes x3)", "");
    for (const Phase& ph : w8_phases) {
      b.ready_p = ph.ready;
      b.grant_p = ph.grant;
      long errors_before = b.errors;
      for (int li : w8_layers) {
        every_mask(li);
        b.run(400000);
        if (run_three(li, Mask(), 400000)) printf("\n");
      }
      for (int k = 0; k < 80; k++) {
        int li = mixed_layers[draw(0, (int)mixed_layers.size() - 1)];
        const Layer& L = b.layers[li];
        if (!L.w8) {
          b.push(li);
          continue;
        }
        auto xs = x_masks(L);
        auto hs = h_masks(L);
        b.push(li, xs[draw(0, (int)xs.size() - 1)], true, hs[draw(0, (int)hs.size() - 1)]);
      }
      b.run(4000000);
      printf("phase %-34s %s\n", ph.name, b.errors == errors_before ? "ok" : "errors");
      if (b.errors != errors_before) fails++;
    }

    // Backpressure on the term port, long stretches and short gaps
    {
      long errors_before = b.errors;
      b.stretches = true;
      b.ready_p = 1.0;
      b.grant_p = 0.6;
      for (int k = 0; k < 40; k++) {
        int li = mixed_layers[draw(0, (int)mixed_layers.size() - 1)];
        const Layer& L = b.layers[li];
        auto xs = x_masks(L);
        auto hs = h_masks(L);
        b.push(li, L.w8 ? xs[draw(0, (int)xs.size() - 1)] : Mask(), true, hs[draw(0, (int)hs.size() - 1)]);
      }
      b.run(4000000);
      b.stretches = false;
      printf("phase %-34s %s\n", "INT8, long stalls", b.errors == errors_before ? "ok" : "errors");
      if (b.errors != errors_before) fails++;
    }

    // Reset with INT8 passes in flight, then an INT8 request right after it
    {
      long errors_before = b.errors;
      b.ready_p = 0.8;
      b.grant_p = 0.7;
      for (int cut : {2, 9, 33, 120}) {
        for (int k = 0; k < 3; k++) b.push(w8_layers[draw(0, (int)w8_layers.size() - 1)]);
        for (int k = 0; k < cut; k++) b.step();
        b.forget();
        b.reset();
        b.push(w8_layers[draw(0, (int)w8_layers.size() - 1)]);
        b.push(mixed_layers.back());
        b.run(400000);
      }
      printf("phase %-34s %s\n", "INT8, reset in mid-pass", b.errors == errors_before ? "ok" : "errors");
      if (b.errors != errors_before) fails++;
    }

    // A GRU step of the reference size, I = H = 64, its four gate passes
    // back to back at full rate: cycles from the first term to the last EOP
    at = 0;
    {
      int r = put(make8("gru R 64+64", GRU, 64, 64, 64, 0.0));
      int z = put(make8("gru Z 64+64", GRU, 64, 64, 64, 0.0));
      int nh = put(make8("gru NH 64", GRU, 0, 64, 64, 0.0));
      int nx = put(make8("gru NX 64>64", GRU, 64, 0, 64, 0.0));
      long errors_before = b.errors;
      b.ready_p = 1.0;
      b.grant_p = 1.0;
      Mask half;
      for (int i = 0; i < 64; i++)
        if (draw(0, 1)) half.set(i);
      for (int dead = 0; dead < 2; dead++) {
        Mask dx = dead ? half : Mask();
        long elements = 6 * 64 - (long)dx.count() * 3;
        b.first_term_cycle = -1;
        b.push(r, dx, true);
        b.push(z, dx, true);
        b.push(nh, Mask(), true);
        b.push(nx, dx, true);
        b.run(400000);
        long cycles = b.last_term_cycle - b.first_term_cycle + 1, bound = 4 * elements + 4 * 3;
        printf("GRU step 64+64, %2zu x dead: %ld elements, %ld cycles first term to last EOP, bound %ld\n",
               dx.count(), elements, cycles, bound);
        if (cycles > bound) {
          printf("GRU step took %ld cycles, more than %ld\n", cycles, bound);
          b.errors++;
        }
      }
      printf("phase %-34s %s\n", "INT8, GRU step 64+64", b.errors == errors_before ? "ok" : "errors");
      if (b.errors != errors_before) fails++;
    }
  }
  printf("%ld slot words granted, %ld weights and words dropped, %ld stream checks\n", b.grants, b.dropped,
         b.checks);
  printf("%ld late requests taken while a pass owed, %ld times %d records held, %ld times two owing, %ld masks "
         "behind the head, step queue %ld times past %d steps and %ld times at %d\n",
         b.late_behind_late, b.records_full, DROP_RECORDS, b.records_two_owing, b.masks_behind_head, b.queue_past_bank,
         STEP_QUEUE_BANK, b.queue_at_limit, STEP_QUEUE_LIMIT);
  const char* rows[5] = {"sparse, no dead channel", "sparse, channels dead", "undecoded dead", "dense",
                         "INT8 dense"};
  for (int r = 0; r < 5; r++)
    printf("pass time at full rate, %-24s %ld passes over their row, smallest margin %ld cycles\n", rows[r],
           b.row_over[r], b.row_margin[r]);

  b.dut->final();
  delete b.dut;
  printf("%ld terms checked, %ld errors\n", b.terms, b.errors);
  if (b.errors || fails) {
    printf("FAIL wdec\n");
    return 1;
  }
  printf("PASS wdec\n");
  return 0;
}
