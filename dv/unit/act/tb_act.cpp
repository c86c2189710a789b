// tv_act unit test: reads, writes, zero flags and stalls against a memory model
#include <cstdint>
#include <cstdio>
#include <cstring>
#include <deque>
#include <memory>
#include <random>
#include <vector>

#include "Vtv_act.h"
#include "verilated.h"

namespace {

// Words per buffer, the WORDS parameter of the build
#ifndef TV_ACT_TEST_WORDS
#define TV_ACT_TEST_WORDS 768
#endif
constexpr int kWords = TV_ACT_TEST_WORDS;
constexpr int kBytes = 64;
constexpr int kLatency = 4;
constexpr int kZeroLatency = 3;
constexpr int kWindow = 64;
constexpr int kTagWords = 12;  // 354 bits

struct Word {
  uint8_t b[kBytes];
};

struct Expected {
  uint8_t data[kBytes];
  uint32_t tag[kTagWords];
  int advances;
  int buf;
  bool late;  // stalled in the cycle after its RAM read
};

struct ZeroRead {
  bool valid = false;
  int buf = 0;
  int word = 0;
};

struct ZeroResult {
  uint64_t zero;
  uint8_t bits[32];
  long due;
};

struct Request {
  bool valid = false;
  int buf = 0;
  int word = 0;
  int offset = 0;
  uint64_t mask = 0;
  bool bcast = false;
  uint32_t tag[kTagWords] = {};
};

template <typename W>
void put_bytes(W &wide, const uint8_t *bytes) {
  for (int i = 0; i < kBytes / 4; ++i) {
    wide[i] = bytes[4 * i] | (bytes[4 * i + 1] << 8) | (bytes[4 * i + 2] << 16) |
              (static_cast<uint32_t>(bytes[4 * i + 3]) << 24);
  }
}

template <typename W>
uint8_t get_byte(const W &wide, int i) {
  return (wide[i / 4] >> (8 * (i % 4))) & 0xff;
}

// Word address as the buffer sees it: w+1 wraps at 1024, anything above the
// last word lands in the last row of its bank
int clamp_word(int w) { return w > kWords - 1 ? kWords - 2 + (w & 1) : w; }

bool all_zero(const Word &w) {
  for (uint8_t b : w.b)
    if (b) return false;
  return true;
}

struct WriteShapes {
  long zero = 0, single = 0;
};

// Mostly words that are all zero or have one nonzero byte, since those are
// the words the flags and byte-zero reads must tell apart
Word make_word(std::mt19937_64 &rng, WriteShapes &shapes) {
  Word w{};
  const int shape = rng() % 100;
  if (shape < 30) {
    ++shapes.zero;
  } else if (shape < 55) {
    w.b[rng() % kBytes] = 1 + rng() % 255;
    ++shapes.single;
  } else if (shape < 75) {
    for (auto &b : w.b) b = (rng() % 4 == 0) ? rng() : 0;
  } else {
    for (auto &b : w.b) b = rng();
  }
  return w;
}

}  // namespace

int main(int argc, char **argv) {
  auto context = std::make_unique<VerilatedContext>();
  context->commandArgs(argc, argv);
  auto top = std::make_unique<Vtv_act>(context.get());
  std::mt19937_64 rng(0x7461637431ULL);
  auto chance = [&](int percent) { return static_cast<int>(rng() % 100) < percent; };

  std::vector<Word> mem[2];
  mem[0].resize(kWords);
  mem[1].resize(kWords);
  std::vector<bool> flags[2];
  flags[0].assign(kWords, false);
  flags[1].assign(kWords, false);
  std::deque<Expected> pending;
  std::deque<ZeroResult> zero_pending;
  Request req;
  ZeroRead zreq;
  WriteShapes shapes;
  long errors = 0;
  size_t resets_in_flight = 0;
  long reads = 0, writes = 0, copies = 0, blocked = 0, stalls = 0, bcasts = 0, edges = 0;
  long late_reads = 0;
  bool accepted_last = false;
  long windows = 0, windows_past_end = 0, window_flags_set = 0;
  long zero_reads = 0, zero_reads_high = 0, zero_bytes_seen = 0, zero_over_held = 0;
  long zero_dropped = 0;

  top->clk = 0;
  top->rst_n = 0;
  top->loop_rd_valid = 0;
  top->col_stall = 0;
  top->post_wr_valid = 0;
  top->sched_copy_wr_valid = 0;
  top->loop_zb_valid = 0;
  top->eval();
  for (int i = 0; i < 4; ++i) {
    top->clk = 1;
    top->eval();
    top->clk = 0;
    top->eval();
  }
  top->rst_n = 1;
  top->eval();

  const long kFillCycles = 2 * kWords;
  const long kCycles = kFillCycles + 60000;
  for (long cycle = 0; cycle < kCycles; ++cycle) {
    const bool filling = cycle < kFillCycles;

    // Reset in mid-traffic; the buffers keep their contents
    const long kResetAt = kFillCycles + 30000;
    if (cycle >= kResetAt && cycle < kResetAt + 3) {
      top->rst_n = 0;
      top->loop_rd_valid = 0;
      top->post_wr_valid = 0;
      top->sched_copy_wr_valid = 0;
      top->col_stall = 0;
      top->loop_zb_valid = 0;
      if (cycle == kResetAt) {
        resets_in_flight = pending.size();
        zero_dropped = zero_pending.size();
      }
      pending.clear();
      zero_pending.clear();
      req.valid = false;
      zreq.valid = false;
      accepted_last = false;
      flags[0].assign(kWords, false);
      flags[1].assign(kWords, false);
      top->eval();
      if (top->act_out_valid || top->act_zb_valid || top->act_zf_flags) ++errors;
      top->clk = 1;
      top->eval();
      top->clk = 0;
      top->eval();
      continue;
    }
    top->rst_n = 1;
    const int stall_percent = (cycle / 5000) % 3 == 0 ? 0 : 25;

    // Writes: fill both buffers first, then random traffic
    bool post_wr = false, copy_wr = false;
    int wr_buf = 0, wr_word = 0;
    const Word wr_data = make_word(rng, shapes);
    if (filling) {
      post_wr = true;
      wr_buf = cycle / kWords;
      wr_word = cycle % kWords;
    } else if (chance(8)) {
      copy_wr = true;
      wr_buf = 0;
      wr_word = rng() % kWords;
    } else if (chance(30)) {
      post_wr = true;
      wr_buf = rng() & 1;
      wr_word = rng() % kWords;
    }
    top->post_wr_valid = post_wr;
    top->post_wr_buf = post_wr ? wr_buf : (rng() & 1);
    top->post_wr_word = wr_word;
    top->sched_copy_wr_valid = copy_wr;
    top->sched_copy_wr_word = wr_word;
    // The idle write port carries different data, so a wrong select shows
    Word other = wr_data;
    for (auto &b : other.b) b ^= 0x5a;
    put_bytes(top->post_wr_data, copy_wr ? other.b : wr_data.b);
    put_bytes(top->sched_copy_wr_data, copy_wr ? wr_data.b : other.b);

    // Reads hold their fields until taken
    if (!filling && !req.valid && chance(75)) {
      req.valid = true;
      req.buf = rng() & 1;
      int pick = rng() % 100;
      if (pick < 3) {
        req.word = 1023;  // one word before the plane
      } else if (pick < 6) {
        req.word = kWords - 1;
      } else if (pick < 8) {
        req.word = kWords + rng() % (1024 - kWords);
      } else {
        req.word = rng() % kWords;
      }
      req.offset = rng() % 64;
      req.bcast = chance(10);
      req.mask = chance(50) ? 0 : (rng() & rng());
      // Words 10 and 11 come from the others, so the random sequence and
      // with it the stimulus stay as they were with a 290-bit tag
      for (int i = 0; i < 10; ++i) req.tag[i] = rng();
      req.tag[10] = req.tag[0] ^ req.tag[7];
      req.tag[11] = (req.tag[3] ^ req.tag[9]) & 0x3;
    }
    top->loop_rd_valid = req.valid;
    top->loop_rd_buf = req.buf;
    top->loop_rd_word = req.word & 1023;
    top->loop_rd_offset = req.offset;
    top->loop_rd_mask = req.mask;
    top->loop_rd_bcast = req.bcast;
    for (int i = 0; i < kTagWords; ++i) top->loop_rd_tag[i] = req.tag[i];
    const bool stall = !filling && chance(stall_percent);
    top->col_stall = stall;

    // Byte-zero reads hold their fields until taken
    if (!filling && !zreq.valid && chance(45)) {
      zreq.valid = true;
      zreq.buf = rng() & 1;
      int pick = rng() % 100;
      if (pick < 5) {
        zreq.word = kWords - 1;
      } else if (pick < 10) {
        zreq.word = kWords + rng() % (1024 - kWords);
      } else {
        zreq.word = rng() % kWords;
      }
    }
    top->loop_zb_valid = zreq.valid;
    top->loop_zb_buf = zreq.valid ? zreq.buf : (rng() & 1);
    top->loop_zb_word = zreq.valid ? zreq.word : (rng() & 1023);

    // Flag window, anywhere, but often at or past the last word
    const int window_buf = rng() & 1;
    int window_word;
    const int window_pick = rng() % 100;
    if (window_pick < 20) {
      window_word = kWords - kWindow + rng() % kWindow;
    } else if (window_pick < 30) {
      window_word = kWords + rng() % (1024 - kWords);
    } else if (window_pick < 35) {
      window_word = kWords - 1;
    } else {
      window_word = rng() % 1024;
    }
    top->loop_zf_buf = window_buf;
    top->loop_zf_word = window_word;
    top->eval();

    // Ready rule
    const bool write_same = (post_wr || copy_wr) && (wr_buf == req.buf);
    const bool ready_expected = !stall && !write_same;
    if (top->act_rd_ready != ready_expected) {
      if (errors < 10)
        printf("cycle %ld: act_rd_ready %d, expected %d\n", cycle, top->act_rd_ready,
               ready_expected);
      ++errors;
    }
    if (req.valid && write_same && !stall) ++blocked;
    if (stall) ++stalls;

    // A stall right after an accept keeps the read in stage 1 past its RAM cycle
    if (stall && accepted_last) {
      ++late_reads;
      pending.back().late = true;
    }
    accepted_last = req.valid && top->act_rd_ready;

    // Byte-zero ready and result
    const bool term_taken = req.valid && top->act_rd_ready;
    const bool write_zero_buf =
        (post_wr || copy_wr) && (wr_buf == static_cast<int>(top->loop_zb_buf));
    const bool zero_ready_expected = !term_taken && !write_zero_buf;
    if (top->act_zb_ready != zero_ready_expected) {
      if (errors < 10)
        printf("cycle %ld: act_zb_ready %d, expected %d\n", cycle, top->act_zb_ready,
               zero_ready_expected);
      ++errors;
    }
    const bool zero_due = !zero_pending.empty() && zero_pending.front().due == cycle;
    if (top->act_zb_valid != zero_due) {
      if (errors < 10)
        printf("cycle %ld: act_zb_valid %d, expected %d\n", cycle, top->act_zb_valid, zero_due);
      ++errors;
    }
    if (zero_due) {
      if (top->act_zb_valid && top->act_zb_zero != zero_pending.front().zero) {
        if (errors < 10)
          printf("cycle %ld: act_zb_zero %016llx, expected %016llx\n", cycle,
                 static_cast<unsigned long long>(top->act_zb_zero),
                 static_cast<unsigned long long>(zero_pending.front().zero));
        ++errors;
      }
      // Bitmap bits: bytes 0 to 31 of the word as stored
      uint8_t bits[32];
      for (int i = 0; i < 32; ++i) bits[i] = static_cast<uint8_t>(top->act_zb_bits[i / 4] >> (8 * (i % 4)));
      if (top->act_zb_valid && memcmp(bits, zero_pending.front().bits, 32) != 0) {
        if (errors < 10) printf("cycle %ld: act_zb_bits differ from the word read\n", cycle);
        ++errors;
      }
      zero_pending.pop_front();
    }
    if (zreq.valid && top->act_zb_ready) {
      const Word &w = mem[zreq.buf][clamp_word(zreq.word)];
      uint64_t zero = 0;
      for (int i = 0; i < kBytes; ++i)
        if (w.b[i] == 0) zero |= 1ULL << i;
      ZeroResult result{zero, {}, cycle + kZeroLatency};
      memcpy(result.bits, w.b, 32);
      zero_pending.push_back(result);
      for (const auto &e : pending)
        if (e.late && e.advances == 1 && e.buf == zreq.buf) {
          ++zero_over_held;
          break;
        }
      zero_bytes_seen += __builtin_popcountll(zero);
      if (zreq.word > kWords - 1) ++zero_reads_high;
      ++zero_reads;
      zreq.valid = false;
    }

    // Flag window as the flags stand before this edge
    uint64_t window_expected = 0;
    for (int k = 0; k < kWindow; ++k) {
      const int w = window_word + k;
      if (w <= kWords - 1 && flags[window_buf][w]) window_expected |= 1ULL << k;
    }
    if (window_word + kWindow - 1 > kWords - 1) ++windows_past_end;
    window_flags_set += __builtin_popcountll(window_expected);
    ++windows;

    // Output check
    const bool head_due = !pending.empty() && pending.front().advances == kLatency;
    if (top->act_out_valid != head_due) {
      if (errors < 10)
        printf("cycle %ld: act_out_valid %d, expected %d\n", cycle, top->act_out_valid,
               head_due);
      ++errors;
    }
    if (head_due && top->act_out_valid) {
      const Expected &e = pending.front();
      bool data_ok = true, tag_ok = true;
      for (int i = 0; i < kBytes; ++i) data_ok &= get_byte(top->act_out_data, i) == e.data[i];
      for (int i = 0; i < kTagWords; ++i) tag_ok &= top->act_out_tag[i] == e.tag[i];
      if (!data_ok || !tag_ok) {
        if (errors < 10) {
          printf("cycle %ld: read %ld data %s tag %s\n", cycle, reads, data_ok ? "ok" : "BAD",
                 tag_ok ? "ok" : "BAD");
          for (int i = 0; i < kBytes; ++i)
            if (get_byte(top->act_out_data, i) != e.data[i])
              printf("  lane %d: %02x expected %02x\n", i, get_byte(top->act_out_data, i),
                     e.data[i]);
        }
        ++errors;
      }
    }

    // Accept: the data comes from the buffer as it is before this edge
    if (req.valid && top->act_rd_ready) {
      Expected e;
      const Word &lo = mem[req.buf][clamp_word(req.word)];
      const Word &hi = mem[req.buf][clamp_word((req.word + 1) & 1023)];
      uint8_t pair[2 * kBytes];
      for (int i = 0; i < kBytes; ++i) {
        pair[i] = lo.b[i];
        pair[kBytes + i] = hi.b[i];
      }
      for (int i = 0; i < kBytes; ++i) {
        uint8_t v = req.bcast ? pair[req.offset] : pair[req.offset + i];
        e.data[i] = ((req.mask >> i) & 1) ? 0 : v;
      }
      for (int i = 0; i < kTagWords; ++i) e.tag[i] = req.tag[i];
      e.advances = 0;
      e.buf = req.buf;
      e.late = false;
      pending.push_back(e);
      req.valid = false;
      ++reads;
      if (req.bcast) ++bcasts;
    }
    if (head_due && !stall) pending.pop_front();

    // Writes land at the edge
    if (post_wr || copy_wr) {
      mem[wr_buf][clamp_word(wr_word)] = wr_data;
      flags[wr_buf][clamp_word(wr_word)] = all_zero(wr_data);
      if (copy_wr) ++copies;
      else ++writes;
    }
    if (!stall) {
      for (auto &e : pending) ++e.advances;
      ++edges;
    }

    top->clk = 1;
    top->eval();
    top->clk = 0;
    top->eval();

    if (top->act_zf_flags != window_expected) {
      if (errors < 10)
        printf("cycle %ld: window of buffer %d word %d is %016llx, expected %016llx\n", cycle,
               window_buf, window_word, static_cast<unsigned long long>(top->act_zf_flags),
               static_cast<unsigned long long>(window_expected));
      ++errors;
    }
  }
  top->final();

  printf("reads %ld (broadcast %ld), post writes %ld, copy writes %ld, reads held by a write %ld, "
         "stall cycles %ld, left in flight %zu\n",
         reads, bcasts, writes, copies, blocked, stalls, pending.size());
  printf("reads stalled in the cycle after their RAM read %ld\n", late_reads);
  printf("reads dropped by the reset %zu\n", resets_in_flight);
  printf("zero words written %ld, single-byte words %ld\n", shapes.zero, shapes.single);
  printf("flag windows %ld (past the last word %ld), flags seen set %ld\n", windows,
         windows_past_end, window_flags_set);
  printf("byte-zero reads %ld (above the last word %ld, over a held read %ld, dropped by the "
         "reset %ld), zero bytes seen %ld\n",
         zero_reads, zero_reads_high, zero_over_held, zero_dropped, zero_bytes_seen);
  if (reads < 20000 || blocked < 1000 || stalls < 5000 || copies < 1000 || late_reads < 1000 ||
      resets_in_flight == 0 || shapes.zero < 5000 || shapes.single < 5000 ||
      windows_past_end < 10000 || window_flags_set < 100000 || zero_reads < 10000 ||
      zero_reads_high < 200 || zero_over_held < 1000 || zero_dropped == 0 ||
      zero_bytes_seen < 100000) {
    printf("FAIL act_unit: stimulus too thin\n");
    return 1;
  }
  if (errors) {
    printf("FAIL act_unit: %ld mismatches\n", errors);
    return 1;
  }
  printf("PASS act_unit\n");
  return 0;
}
