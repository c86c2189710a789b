// tv_wdec unit testbench: packs random layers, runs passes, checks terms
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <deque>
#include <random>
#include <string>
#include <vector>

#include "Vtv_wdec.h"
#include "verilated.h"

namespace {

enum Kind { CONV = 0, DWCONV = 1, PWCONV = 2, FC = 5 };

struct Term {
  bool eop = false, neg = false, first = false, last = false, dense = false;
  int shift = 0, oc = 0, ic = 0, tap = 0, empty = 0;
  uint64_t lane_nz = 0, lane_neg = 0;
  uint64_t lane_shift[2] = {0, 0};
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
  int w_offset;               // byte offset in the slot
  std::vector<int> weights;   // dense, [oc][ic][tap] or [oc][tap] or FC [o][i]
  std::vector<uint8_t> bytes;
  int filter_size() const { return kind == DWCONV ? taps : taps * in_ch; }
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

// Reference terms straight from the dense weights
std::vector<Term> expect_sparse(const Layer& L) {
  std::vector<Term> t;
  int fsize = L.filter_size();
  int empty = 0;
  for (int oc = 0; oc < L.out_ch; oc++) {
    std::vector<Term> f;
    for (int j = 0; j < fsize; j++) {
      int w = L.weights[(size_t)oc * fsize + j];
      if (!w) continue;
      Digit d[2];
      csd(w, d);
      for (int k = 0; k < 2; k++) {
        if (!d[k].nz) continue;
        Term x;
        x.neg = d[k].neg;
        x.shift = d[k].shift;
        x.oc = oc;
        x.ic = L.kind == DWCONV ? oc : j / L.taps;
        x.tap = j % L.taps;
        f.push_back(x);
      }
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

std::vector<Term> expect_dense(const Layer& L) {
  std::vector<Term> t;
  int groups = (L.out_ch + 63) / 64;
  for (int g = 0; g < groups; g++) {
    for (int i = 0; i < L.in_ch; i++) {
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
          a[k].lane_shift[l / 32] |= (uint64_t)d[k].shift << (2 * (l % 32));
        }
      }
      for (int k = 0; k < (two ? 2 : 1); k++) {
        a[k].dense = true;
        a[k].oc = g;
        a[k].ic = i;
        a[k].first = (i == 0 && k == 0);
        a[k].last = (i == L.in_ch - 1) && (k == (two ? 1 : 0));
        t.push_back(a[k]);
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
  snprintf(b, sizeof b, "eop=%d neg=%d sh=%d first=%d last=%d oc=%d ic=%d tap=%d empty=%d dense=%d nz=%016llx",
           x.eop, x.neg, x.shift, x.first, x.last, x.oc, x.ic, x.tap, x.empty, x.dense,
           (unsigned long long)x.lane_nz);
  return b;
}

bool same(const Term& a, const Term& b) {
  if (a.eop != b.eop) return false;
  if (a.eop) return a.empty == b.empty;
  if (a.first != b.first || a.last != b.last || a.oc != b.oc || a.ic != b.ic || a.dense != b.dense)
    return false;
  if (a.dense)
    return a.lane_nz == b.lane_nz && a.lane_neg == b.lane_neg &&
           a.lane_shift[0] == b.lane_shift[0] && a.lane_shift[1] == b.lane_shift[1];
  if (a.neg != b.neg || a.shift != b.shift || a.tap != b.tap) return false;
  return !a.first || a.empty == b.empty;
}

struct Pass {
  int layer;
};

struct Bench {
  Vtv_wdec* dut;
  uint8_t slot[32768];
  std::vector<Layer> layers;
  std::deque<Pass> pending;       // not yet offered
  std::deque<int> open;           // accepted, awaiting their terms
  std::vector<Term> expect_cur;
  size_t expect_pos = 0;
  int current = -1;
  long cycle = 0, terms = 0, errors = 0;
  double ready_p = 1.0, grant_p = 1.0;
  bool flight[3] = {false, false, false};
  int flight_addr[3] = {0, 0, 0};
  long first_term_cycle = -1, last_term_cycle = -1;

  void place(Layer& L, int offset) {
    L.w_offset = offset;
    if (L.kind == FC) {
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
      printf("layer %s does not fit in the slot\n", L.name.c_str());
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

  void reset() {
    dut->rst_n = 0;
    dut->clk = 0;
    dut->loop_pass_valid = 0;
    dut->loop_term_ready = 0;
    dut->dma_slot_gnt = 0;
    dut->dma_slot_rvalid = 0;
    dut->eval();
    for (int k = 0; k < 4; k++) tick();
    dut->rst_n = 1;
    dut->eval();
  }

  Term sample() {
    Term x;
    x.eop = dut->wdec_term_eop;
    x.neg = dut->wdec_term_neg;
    x.shift = dut->wdec_term_shift;
    x.first = dut->wdec_term_first;
    x.last = dut->wdec_term_last;
    x.oc = dut->wdec_term_oc;
    x.ic = dut->wdec_term_ic;
    x.tap = dut->wdec_term_tap;
    x.empty = dut->wdec_term_empty;
    x.dense = dut->wdec_term_dense;
    x.lane_nz = dut->wdec_term_lane_nz;
    x.lane_neg = dut->wdec_term_lane_neg;
    x.lane_shift[0] = (uint64_t)dut->wdec_term_lane_shift[0] | ((uint64_t)dut->wdec_term_lane_shift[1] << 32);
    x.lane_shift[1] = (uint64_t)dut->wdec_term_lane_shift[2] | ((uint64_t)dut->wdec_term_lane_shift[3] << 32);
    return x;
  }

  void check_term(const Term& got) {
    if (current < 0) {
      if (open.empty()) {
        printf("cycle %ld: term with no pass open: %s\n", cycle, show(got).c_str());
        errors++;
        return;
      }
      current = open.front();
      open.pop_front();
      const Layer& L = layers[current];
      expect_cur = L.kind == FC ? expect_dense(L) : expect_sparse(L);
      expect_pos = 0;
    }
    const Term& exp = expect_cur[expect_pos];
    if (!same(got, exp)) {
      if (errors < 10)
        printf("cycle %ld layer %s term %zu\n  expected %s\n  got      %s\n", cycle,
               layers[current].name.c_str(), expect_pos, show(exp).c_str(), show(got).c_str());
      errors++;
    }
    expect_pos++;
    if (got.eop || expect_pos >= expect_cur.size()) {
      if (!got.eop || expect_pos != expect_cur.size()) {
        printf("layer %s: pass length mismatch (%zu of %zu)\n", layers[current].name.c_str(), expect_pos,
               expect_cur.size());
        errors++;
      }
      current = -1;
    }
  }

  // One clock cycle of the environment around the decoder
  void step() {
    // Pass request
    if (!pending.empty()) {
      const Layer& L = layers[pending.front().layer];
      dut->loop_pass_valid = 1;
      dut->loop_pass_kind = L.kind;
      dut->loop_pass_w_offset = L.w_offset;
      dut->loop_pass_taps = L.kind == FC ? 1 : L.taps;
      dut->loop_pass_in_ch = L.in_ch;
      dut->loop_pass_out_ch = L.out_ch;
    } else {
      dut->loop_pass_valid = 0;
    }
    dut->loop_term_ready = chance(ready_p);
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

    if (dut->loop_pass_valid && dut->wdec_pass_ready) {
      open.push_back(pending.front().layer);
      pending.pop_front();
    }
    if (dut->wdec_term_valid && dut->loop_term_ready) {
      Term got = sample();
      if (first_term_cycle < 0) first_term_cycle = cycle;
      last_term_cycle = cycle;
      terms++;
      check_term(got);
    }
    flight[2] = flight[1];
    flight_addr[2] = flight_addr[1];
    flight[1] = dut->dma_slot_gnt;
    flight_addr[1] = dut->wdec_slot_addr;
    tick();
  }

  bool run(long limit) {
    long start = cycle;
    while ((!pending.empty() || !open.empty() || current >= 0) && cycle - start < limit) step();
    for (int k = 0; k < 20; k++) step();
    if (!pending.empty() || !open.empty() || current >= 0) {
      printf("timeout: %zu passes pending, %zu open\n", pending.size(), open.size());
      errors++;
      return false;
    }
    if (dut->wdec_term_valid) {
      printf("term valid after the last pass\n");
      errors++;
    }
    return true;
  }
};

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
    for (int k = 0; k < 6; k++) b.pending.push_back({rnd(0, (int)b.layers.size() - 1)});
    for (int k = 0; k < 150; k++) b.step();
    b.pending.clear();
    b.open.clear();
    b.current = -1;
    for (auto& f : b.flight) f = false;
    b.reset();
    long errors_before = b.errors;
    for (int k = 0; k < 4; k++) b.pending.push_back({rnd(0, (int)b.layers.size() - 1)});
    b.run(400000);
    printf("phase %-24s %s\n", "reset in mid-traffic", b.errors == errors_before ? "ok" : "errors");
  }
  const Phase phases[] = {{"random ready and grant", 0.7, 0.6}, {"slow grant", 1.0, 0.25}, {"full rate", 1.0, 1.0}};
  printf("%-34s %8s %8s %8s\n", "layer (passes x3)", "terms", "cycles", "bubbles");
  for (const Phase& ph : phases) {
    b.ready_p = ph.ready;
    b.grant_p = ph.grant;
    long errors_before = b.errors;
    for (size_t li = 0; li < b.layers.size(); li++) {
      long t0 = b.terms;
      b.first_term_cycle = -1;
      for (int k = 0; k < 3; k++) b.pending.push_back({(int)li});
      b.run(400000);
      if (ph.ready == 1.0 && ph.grant == 1.0) {
        long n = b.terms - t0;
        long c = b.last_term_cycle - b.first_term_cycle + 1;
        printf("%-34s %8ld %8ld %8ld\n", b.layers[li].name.c_str(), n, c, c - n);
      }
    }
    // Back to back passes over mixed layers
    for (int k = 0; k < 40; k++) b.pending.push_back({rnd(0, (int)b.layers.size() - 1)});
    b.run(2000000);
    printf("phase %-24s %s\n", ph.name, b.errors == errors_before ? "ok" : "errors");
    if (b.errors != errors_before) fails++;
  }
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
