// tv_act unit test: random reads, writes and stalls against a memory model
#include <cstdint>
#include <cstdio>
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
constexpr int kTagWords = 10;  // 290 bits

struct Word {
  uint8_t b[kBytes];
};

struct Expected {
  uint8_t data[kBytes];
  uint32_t tag[kTagWords];
  int advances;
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
  std::deque<Expected> pending;
  Request req;
  long errors = 0;
  size_t resets_in_flight = 0;
  long reads = 0, writes = 0, copies = 0, blocked = 0, stalls = 0, bcasts = 0, edges = 0;
  long late_reads = 0;
  bool accepted_last = false;

  top->clk = 0;
  top->rst_n = 0;
  top->loop_rd_valid = 0;
  top->col_stall = 0;
  top->post_wr_valid = 0;
  top->sched_copy_wr_valid = 0;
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
      if (cycle == kResetAt) resets_in_flight = pending.size();
      pending.clear();
      req.valid = false;
      accepted_last = false;
      top->eval();
      if (top->act_out_valid) ++errors;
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
    Word wr_data;
    for (auto &b : wr_data.b) b = rng();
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
      for (auto &t : req.tag) t = rng();
      req.tag[kTagWords - 1] &= 0x3;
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
    if (stall && accepted_last) ++late_reads;
    accepted_last = req.valid && top->act_rd_ready;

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
      pending.push_back(e);
      req.valid = false;
      ++reads;
      if (req.bcast) ++bcasts;
    }
    if (head_due && !stall) pending.pop_front();

    // Writes land at the edge
    if (post_wr || copy_wr) {
      mem[wr_buf][clamp_word(wr_word)] = wr_data;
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
  }
  top->final();

  printf("reads %ld (broadcast %ld), post writes %ld, copy writes %ld, reads held by a write %ld, "
         "stall cycles %ld, left in flight %zu\n",
         reads, bcasts, writes, copies, blocked, stalls, pending.size());
  printf("reads stalled in the cycle after their RAM read %ld\n", late_reads);
  printf("reads dropped by the reset %zu\n", resets_in_flight);
  if (reads < 20000 || blocked < 1000 || stalls < 5000 || copies < 1000 || late_reads < 1000 ||
      resets_in_flight == 0) {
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
