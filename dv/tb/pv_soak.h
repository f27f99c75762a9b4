#pragma once

#include <cstdint>
#include <algorithm>
#include <functional>
#include <set>
#include <string>
#include <utility>
#include <vector>

#include "pv_refmodel.h"
#include "pv_tb_util.h"

namespace pv {

// Error log CSRs and record fields
constexpr uint32_t CSR_PVERRINF = 0x8C0;
constexpr uint32_t CSR_PVERRADR = 0x8C1;
constexpr uint32_t CSR_PVERRPOP = 0x8C2;
constexpr uint32_t CSR_PVERROVF = 0x8C3;

enum ErrKind : unsigned {
  ERR_CORRECTED = 0,
  ERR_UNCORRECTABLE = 1,
  ERR_STORE_DROPPED = 2,
  ERR_WRITE_RESPONSE = 3,
  ERR_SCRUB_CORRECTED = 4,
  ERR_SCRUB_UNCORRECTABLE = 5,
};

// Register-file bit flips in every physical copy, and the error log records
// that must account for them.
class Soak {
 public:
#ifdef PV_BUILD_E
  static constexpr unsigned LANES = 2;
  static constexpr unsigned DATA_BITS = 32;
  static constexpr unsigned CODEWORD_BITS = 40;
#else
  static constexpr unsigned LANES = 4;
  static constexpr unsigned DATA_BITS = 64;
  static constexpr unsigned CODEWORD_BITS = 73;
#endif
  static constexpr unsigned BANKS = 2;
  static constexpr unsigned COPIES = 5;  // read ports 0 to 2, merge copy 3, v0 copy 4
  static constexpr unsigned MERGE_COPY = 3;
  static constexpr unsigned V0_COPY = 4;
  static constexpr unsigned WORD_BYTES = DATA_BITS / 8;  // one lane word
  static constexpr unsigned REG_WORDS = 8;               // lane words of one register in both builds
  static constexpr unsigned REG_ROWS = REG_WORDS / LANES / BANKS;  // rows of one register in each bank
  static constexpr unsigned ROWS = 32 * REG_ROWS;
  static constexpr unsigned POISON_BIT = DATA_BITS;

  static constexpr uint64_t V0_QUIET_CYCLES = 16;  // v0 copies are compared this long after a v0 write

  // The v0 copy of a bank holds the rows of v0 in that bank, one word per
  // lane. The interface specification does not say so, so check_v0_copies()
  // holds every run to it.
  static unsigned v0_address(unsigned row, unsigned lane) { return row * LANES + lane; }

  // A register-file word seen over a stretch of cycles
  enum WordState : unsigned { WORD_CLEAN = 0, WORD_POISONED = 1, WORD_MIXED = 2 };

  Soak(Random &random, Report &report, const uint64_t &cycle) : random_(random), report_(report), cycle_(cycle) {}

  // Flips one bit of one word of one copy; returns false when the copy cannot be reached.
  std::function<bool(unsigned bank, unsigned copy, unsigned lane, unsigned address, unsigned bit)> flip_bit;
  // Reads one stored bit of any copy; -1 when it cannot be reached.
  std::function<int(unsigned bank, unsigned copy, unsigned lane, unsigned address, unsigned bit)> peek_bit;
  // Lane word k of v0 as the write monitor saw it; false while it is poisoned.
  std::function<bool(unsigned word, uint64_t &data)> v0_word;

  uint64_t interval = 0;      // cycles between flips, 0 when off
  unsigned double_every = 0;  // every n-th flip is a double-bit error
  int only_copy = -1;         // flips in one copy only, for directed runs
  uint64_t singles = 0, doubles = 0, corrected = 0, uncorrectable = 0, dropped = 0, overwritten = 0, rewritten = 0;
  uint64_t v0_copy_matches = 0;  // words of the v0 copies found to hold their v0 word
  uint64_t lost = 0;             // error log records lost to a full log

  bool directed = false;      // only the flips placed by poison_word, with every soak check on

  bool enabled() const { return interval != 0 || directed; }

  // A double-bit flip of one register word in every copy that holds it, so
  // that whichever copy a reader uses sees an uncorrectable word
  void flip_word(unsigned reg, unsigned word) {
    const unsigned copies = reg == 0 ? COPIES : V0_COPY;
    for (unsigned copy = 0; copy < copies; ++copy) {
      Flip flip{};
      flip.bank = (word / LANES) % BANKS;
      flip.lane = word % LANES;
      flip.copy = copy;
      flip.row = copy == V0_COPY ? 0 : reg;
      flip.is_double = true;
      flip.cycle = cycle_;
      flip.bits[0] = 5;
      flip.bits[1] = 40;
      const unsigned address = copy == V0_COPY ? flip.lane : flip.row;
      bool done = flip_bit(flip.bank, copy, flip.lane, address, flip.bits[0]) &&
                  flip_bit(flip.bank, copy, flip.lane, address, flip.bits[1]);
      for (unsigned i = 0; i < 2; ++i) {
        flip.flipped[i] = peek_bit(flip.bank, copy, flip.lane, address, flip.bits[i]);
        done = done && flip.flipped[i] >= 0;
      }
      if (!done) {
        report_.error(cycle_, "cannot reach copy " + std::to_string(copy) + " of v" + std::to_string(reg) + " word " +
                                  std::to_string(word) + " to flip it");
        return;
      }
      ++doubles;
      ++count_;
      flips_.push_back(flip);
    }
  }

  void reset() {
    std::fill(poison_until_, poison_until_ + 32, 0);
    v0_written_ = 0;
    v0_copy_matches = 0;
    v0_copy_failed_ = false;
    for (auto &history : v0_history_) history.clear();
    for (auto &history : word_history_) history.clear();
    poison_writes_.clear();
    drop_records_.clear();
    record_fatal_.clear();
    overflow_reads_.assign(1, 0);
    overflow_read_value_ = 0;
    losses_.clear();
    flips_.clear();
    count_ = 0;
  }

  void tick(bool inject_flips) {
    if (!enabled() || cycle_ == 0) return;
    if (cycle_ % 64 == 0) {
      look_for_rewrites();
      check_v0_copies();
    }
    sample_v0();
    if (inject_flips && interval && cycle_ % interval == 0) inject();
  }

  // A double-bit error in one lane word of every read-port copy and of the
  // merge copy, so that whichever port reads the word meets it
  void poison_word(unsigned reg, unsigned word) {
    Flip flip{};
    const unsigned group = reg * (REG_WORDS / LANES) + word / LANES;
    flip.bank = group % BANKS;
    flip.row = group / BANKS;
    flip.lane = word % LANES;
    for (unsigned copy = 0; copy <= MERGE_COPY; ++copy) {
      flip.copy = copy;
      place(flip, 1, 2);
    }
  }

  bool open() const {
    for (const auto &flip : flips_)
      if (!flip.resolved) return true;
    return false;
  }

  // A register write replaces lane words of every copy. The merge copy is
  // read for a partial write, so only a whole-word write hides its error. A
  // partial write also keeps the poison that an uncorrectable write-back put
  // into every copy, so a double counts as gone only after a whole-word
  // write or once its bits and the poison bit read back clean.
  void on_write(unsigned group, unsigned touched, unsigned whole) {
    const unsigned bank = group % BANKS;
    const unsigned row = group / BANKS;
    for (auto &flip : flips_) {
      if (flip.clean || flip.bank != bank || flip.row != row) continue;
      const bool replaced = (whole >> flip.lane) & 1;
      if (!((touched >> flip.lane) & 1) || (flip.copy == MERGE_COPY && !replaced)) continue;
      flip.touched = true;
      if (!flip.resolved) ++overwritten;
      flip.resolved = true;
      if (!replaced && flip.is_double) continue;
      flip.clean = true;
      flip.clean_cycle = cycle_;
    }
  }

  // Poison seen on the write monitor, per register and per word
  void on_fresh_poison() { poison_writes_.push_back({cycle_, ANY_REG}); }

  void on_word_poison(unsigned reg, unsigned word, bool poisoned) {
    if (reg >= 32 || word >= REG_WORDS) return;
    auto &history = word_history_[reg * REG_WORDS + word];
    if (history.empty() ? poisoned : history.back().second != poisoned) history.push_back({cycle_, poisoned});
  }

  void on_poison(unsigned reg, bool poisoned) {
    if (reg >= 32) return;
    if (reg == 0) v0_written_ = cycle_;
    if (poisoned) poison_until_[reg] = ~0ull;
    else if (poison_until_[reg] == ~0ull) poison_until_[reg] = cycle_;
  }

  // A register could have fed poison since the given cycle, through an
  // architectural write or a double-bit flip in one of its copies.
  bool may_be_poisoned(unsigned reg, uint64_t since) const {
    if (reg >= 32) return false;
    if (poison_until_[reg] >= since && poison_until_[reg] != 0) return true;
    for (const auto &flip : flips_)
      if (flip.is_double && flip.row / REG_ROWS == reg && (!flip.clean || flip.clean_cycle >= since)) return true;
    return false;
  }

  // Poison of v0 word k as the mask ports see it from the given cycle up to
  // now. The v0 copy holds the poison bit of every write and ECC write-back,
  // and a word with two of the flips injected into it still present is
  // uncorrectable.
  WordState v0_state(unsigned word, uint64_t since) const {
    return word < REG_WORDS ? state_over(v0_history_[word], since) : WORD_CLEAN;
  }

  // Marks the double flips behind a poisoned v0 word as met by a mask read,
  // which must log them.
  void on_v0_read(unsigned word, uint64_t since) {
    for (auto &flip : flips_)
      if (flip.copy == V0_COPY && flip.is_double && holds(flip, 0, word) && (!flip.clean || flip.clean_cycle >= since))
        flip.read_by_mask = true;
  }

  // A data word of a store between two cycles: poisoned by the writes the
  // monitor saw all the while, or possibly poisoned in the copy the store
  // reads, which the harness cannot tell.
  WordState data_state(unsigned reg, unsigned word, uint64_t since, uint64_t until = ~0ull) const {
    if (reg >= 32 || word >= REG_WORDS) return WORD_CLEAN;
    const WordState written = state_over(word_history_[reg * REG_WORDS + word], since, until);
    if (written != WORD_CLEAN) return written;
    for (const auto &flip : flips_)
      if (flip.is_double && holds(flip, reg, word) && flip.cycle <= until && (!flip.clean || flip.clean_cycle >= since))
        return WORD_MIXED;
    return WORD_CLEAN;
  }

  // A double-bit flip placed in a data word after one cycle and up to
  // another, in a copy that can reach a store's data read. The write-merge
  // copy reaches it through the write-back of a partial write to the row.
  bool flipped(unsigned reg, unsigned word, uint64_t after, uint64_t until) const {
    return std::any_of(flips_.begin(), flips_.end(), [&](const Flip &flip) {
      return flip.is_double && flip.copy != V0_COPY && holds(flip, reg, word) && flip.cycle > after &&
             flip.cycle <= until;
    });
  }

  // A drop record of the tag read since a cycle, or a record lost since then
  bool drop_logged(unsigned tag, uint64_t since) const {
    for (const auto &record : drop_records_)
      if (record.tag == tag && record.cycle >= since) return true;
    return std::any_of(losses_.begin(), losses_.end(), [&](const Loss &loss) { return loss.cycle >= since; });
  }

  // One record from the log: pverrinf and pverradr
  void on_record(uint64_t info, uint64_t address) {
    const unsigned kind = info & 7;
    record_fatal_.push_back(kind == ERR_UNCORRECTABLE || kind == ERR_SCRUB_UNCORRECTABLE);
    if (kind == ERR_STORE_DROPPED) {
      poison_writes_.push_back({cycle_, unsigned((info >> 3) & 31)});
      drop_records_.push_back({cycle_, unsigned((info >> 24) & 31)});
      ++dropped;
      return;
    }
    if (kind == ERR_WRITE_RESPONSE) return;
    if (kind > ERR_SCRUB_UNCORRECTABLE) {
      report_.error(cycle_, "error log record of unknown kind " + std::to_string(kind));
      return;
    }
    const unsigned reg = (info >> 3) & 31;
    const unsigned word = (info >> 8) & 15;
    const unsigned lane = (info >> 12) & 3;
    const unsigned copy = unsigned(address);
    const bool fatal = kind == ERR_UNCORRECTABLE || kind == ERR_SCRUB_UNCORRECTABLE;
    (fatal ? uncorrectable : corrected)++;
    const std::string where = "v" + std::to_string(reg) + " word " + std::to_string(word) + " lane " +
                              std::to_string(lane) + " copy " + std::to_string(copy);
    if (copy >= COPIES || ((info >> 14) & 3) != (copy < MERGE_COPY ? copy : MERGE_COPY)) {
      report_.error(cycle_, "error log copy fields disagree for " + where);
      return;
    }

    // A word is flipped again once its last flip is repaired, which can be
    // before the record of that flip is read. A flip overwritten before any
    // read has no record at all. The record therefore goes to the oldest
    // flip of its word not yet logged, one of its own kind first, and one
    // still present ahead of one already repaired.
    const auto rank = [fatal](const Flip &flip) {
      return (flip.logged ? 0 : 4) + (flip.is_double == fatal ? 2 : 0) + (flip.resolved ? 0 : 1);
    };
    Flip *match = nullptr;
    for (auto &flip : flips_) {
      if (!holds(flip, reg, word * LANES + lane) || flip.copy != copy) continue;
      if (!match || rank(flip) > rank(*match)) match = &flip;
    }
    if (!match) {
      report_.error(cycle_, "error log record (kind " + std::to_string(kind) + ") for " + where +
                                ", where no bit was flipped");
      return;
    }
    if (match->is_double != fatal)
      report_.error(cycle_, std::string(match->is_double ? "double" : "single") + "-bit flip of bit " +
                                std::to_string(match->bits[0]) + " at cycle " + std::to_string(match->cycle) + " in " +
                                where + " logged as kind " + std::to_string(kind));
    match->resolved = true;
    match->logged = true;
  }

  // pverrovf as read at the end of a drain, or as returned by the write that
  // clears it. A record lost between the read and the clear shows only in
  // the second value.
  void on_log_overflow(uint64_t value, bool clear) {
    if (!clear) {
      overflow_reads_.push_back(record_fatal_.size());
      overflow_read_value_ = value;
      if (value) losses_.push_back({cycle_, value, overflow_reads_.size() - 2});
    } else if (value > overflow_read_value_) {
      losses_.push_back({cycle_, value - overflow_read_value_, overflow_reads_.size() - 1});
    }
  }

  // Every flip must be logged or overwritten by the end of the run, and a
  // double that was written back as poison must be logged. Only mask reads
  // and the scrubber read the v0 copy, so a double there that a masked
  // access met while it was poisoned all along must be logged. A double in
  // another copy that was overwritten without a record of its own
  // word and copy must not have fed poison. Poison counts as fed when a
  // poisoned register write, or a drop record that names the register of the
  // flip, comes between the flip and two intervals after the overwrite, and
  // no other source explains it: a logged double, a poisoned register word
  // or a poisoned v0 word within two intervals (at least 4,000 cycles) before
  // it. A drop is logged late, which the two intervals cover. Drops of other
  // registers are left out, because poison that an older uncorrectable error
  // left in a register keeps its stores dropping.
  void finish() {
    check_log_losses();
    std::vector<int> explained(poison_writes_.size(), -1);
    for (const auto &flip : flips_) {
      if (flip.read_by_mask && !flip.logged)
        report_.error(cycle_, "double-bit flip at cycle " + std::to_string(flip.cycle) + " in the v0 copy of bank " +
                                  std::to_string(flip.bank) + " lane " + std::to_string(flip.lane) +
                                  " governed a masked access but was never logged");
      if (flip.found && !flip.logged)
        report_.error(cycle_, "double-bit flip at cycle " + std::to_string(flip.cycle) + " in bank " +
                                  std::to_string(flip.bank) + " copy " + std::to_string(flip.copy) + " lane " +
                                  std::to_string(flip.lane) + " row " + std::to_string(flip.row) +
                                  " was written back as poison by cycle " + std::to_string(flip.found_cycle) +
                                  ", but no record of its word and copy came");
      else if (flip.resolved && flip.is_double && !flip.logged && flip.copy != V0_COPY) {
        const uint64_t end = (flip.clean ? flip.clean_cycle : cycle_) + 2 * interval;
        for (size_t i = 0; i < poison_writes_.size(); ++i) {
          const PoisonEvent &event = poison_writes_[i];
          if (event.cycle < flip.cycle || event.cycle > end) continue;
          if (event.reg != ANY_REG && event.reg != flip.row / REG_ROWS) continue;
          if (explained[i] < 0) explained[i] = explains(event);
          if (explained[i]) continue;
          report_.error(cycle_, "double-bit flip at cycle " + std::to_string(flip.cycle) + " in bank " +
                                    std::to_string(flip.bank) + " copy " + std::to_string(flip.copy) + " lane " +
                                    std::to_string(flip.lane) + " row " + std::to_string(flip.row) + " fed the " +
                                    (event.reg == ANY_REG ? std::string("poisoned register write")
                                                          : "drop record of v" + std::to_string(event.reg)) +
                                    " at cycle " + std::to_string(event.cycle) +
                                    ", which no logged error explains, but no record of its word and copy came");
          break;
        }
      }
      if (flip.resolved) continue;
      report_.error(cycle_, std::string(flip.is_double ? "double" : "single") + "-bit flip at cycle " +
                                std::to_string(flip.cycle) + " in bank " + std::to_string(flip.bank) + " copy " +
                                std::to_string(flip.copy) + " lane " + std::to_string(flip.lane) + " row " +
                                std::to_string(flip.row) + " was never logged nor overwritten");
    }
  }

 private:
  struct Flip {
    unsigned bank, copy, lane, row;
    bool is_double;
    uint64_t cycle;
    unsigned bits[2];
    int flipped[2];         // bit values just after the flip
    bool resolved = false;  // logged, overwritten or rewritten
    bool logged = false;
    bool clean = false;     // known to hold no flipped bit, so it may be flipped again
    uint64_t clean_cycle = 0;
    bool read_by_mask = false;
    bool touched = false;  // a register write has replaced some of its bytes
    bool found = false;    // written back as a poisoned codeword, so the unit has read it
    uint64_t found_cycle = 0;
  };
  using History = std::vector<std::pair<uint64_t, bool>>;  // cycles where the poison of a word changed

  Random &random_;
  Report &report_;
  const uint64_t &cycle_;
  std::vector<Flip> flips_;
  unsigned count_ = 0;
  uint64_t poison_until_[32] = {};  // all ones while poisoned
  struct PoisonEvent {
    uint64_t cycle;
    unsigned reg;  // register of a store drop, ANY_REG for a poisoned register write
  };
  static constexpr unsigned ANY_REG = 32;
  std::vector<PoisonEvent> poison_writes_;  // poisoned register writes and store drops
  struct DropRecord {
    uint64_t cycle;
    unsigned tag;
  };
  std::vector<DropRecord> drop_records_;
  std::vector<bool> record_fatal_;           // every record read, in order: uncorrectable or not
  struct Loss {
    uint64_t cycle, count;
    size_t first_read;  // the pverrovf read after which the records were lost
  };
  std::vector<size_t> overflow_reads_{0};  // records read before each pverrovf read
  uint64_t overflow_read_value_ = 0;
  std::vector<Loss> losses_;
  History v0_history_[REG_WORDS];
  uint64_t v0_written_ = 0;
  bool v0_copy_failed_ = false;
  History word_history_[32 * REG_WORDS];

  static WordState state_over(const History &history, uint64_t since, uint64_t until = ~0ull) {
    bool at_start = false;
    for (const auto &change : history) {
      if (change.first <= since) at_start = change.second;
      else if (change.first <= until) return WORD_MIXED;
    }
    return at_start ? WORD_POISONED : WORD_CLEAN;
  }

  // Register and lane word of a flip
  static unsigned reg_of(const Flip &flip) { return flip.row / REG_ROWS; }
  static unsigned word_of(const Flip &flip) {
    const unsigned group = flip.row * BANKS + flip.bank;
    return (group % (REG_WORDS / LANES)) * LANES + flip.lane;
  }

  // Only a read that meets an uncorrectable word writes it back to every copy
  // as a poisoned codeword. The poison bit of a double therefore shows that
  // the unit found it, unless a poisoned register write reached the word or
  // another double of the same word in another copy was written back over it.
  bool written_back_poisoned(const Flip &flip) const {
    if (!flip.is_double || flip.logged || flip.found) return false;
    if (flip.bits[0] == POISON_BIT || flip.bits[1] == POISON_BIT) return false;
    if (peek_bit(flip.bank, flip.copy, flip.lane, address_of(flip), POISON_BIT) != 1) return false;
    if (state_over(word_history_[reg_of(flip) * REG_WORDS + word_of(flip)], flip.cycle) != WORD_CLEAN) return false;
    for (const auto &other : flips_)
      if (&other != &flip && other.is_double && !other.clean && other.bank == flip.bank && other.row == flip.row &&
          other.lane == flip.lane)
        return false;
    return true;
  }

  uint64_t lookback() const { return 2 * std::max<uint64_t>(interval, 2000); }

  // Poison that a logged double, a poisoned register word or a poisoned v0
  // word could have fed into the event
  bool explains(const PoisonEvent &event) const {
    const uint64_t since = event.cycle > lookback() ? event.cycle - lookback() : 0;
    const uint64_t until = event.cycle - 1;
    for (const auto &history : word_history_)
      if (state_over(history, since, until) != WORD_CLEAN) return true;
    for (const auto &history : v0_history_)
      if (state_over(history, since, until) != WORD_CLEAN) return true;
    for (const auto &flip : flips_)
      if (flip.is_double && flip.logged && flip.cycle <= event.cycle &&
          (!flip.clean || flip.clean_cycle + lookback() >= event.cycle))
        return true;
    return false;
  }

  // The log is read head first, and a record other than an uncorrectable one
  // is taken only while three places are free. An uncorrectable record is
  // lost only while eight records wait, and those are read after the loss,
  // one after another, the last two of them uncorrectable. Losses whose
  // reads hold no such run are of other kinds. Otherwise an uncorrectable
  // record may be among them, which the log allows, and the run cannot show
  // that every double-bit error was logged.
  void check_log_losses() {
    for (const auto &loss : losses_) {
      lost += loss.count;
      const size_t start = overflow_reads_[loss.first_read];
      const size_t end =
          loss.first_read + 2 < overflow_reads_.size() ? overflow_reads_[loss.first_read + 2] : record_fatal_.size();
      bool full = false;
      for (size_t i = start + 7; i < end && !full; ++i) full = record_fatal_[i] && record_fatal_[i - 1];
      std::printf("INFO cycle %llu: %llu error log records lost to a full log%s\n", (unsigned long long)loss.cycle,
                  (unsigned long long)loss.count, full ? "" : ", none of them uncorrectable");
      if (full)
        report_.error(cycle_, std::to_string(loss.count) + " error log records lost at cycle " +
                                  std::to_string(loss.cycle) +
                                  " while the log may have held eight records, so an uncorrectable one may be "
                                  "among them");
    }
  }

  // Lane word k of a register lies in group k / LANES of it, and the group
  // in the bank and row that the register-file numbering gives.
  static bool holds(const Flip &flip, unsigned reg, unsigned word) {
    const unsigned group = reg * (REG_WORDS / LANES) + word / LANES;
    return flip.bank == group % BANKS && flip.row == group / BANKS && flip.lane == word % LANES;
  }

  static unsigned address_of(const Flip &flip) {
    return flip.copy == V0_COPY ? v0_address(flip.row, flip.lane) : flip.row;
  }

  // Once v0 has been quiet for a while, every word of the v0 copies that
  // holds no flip and no poison must equal the v0 word the soak places there.
  void check_v0_copies() {
    if (!v0_word || v0_copy_failed_ || cycle_ < v0_written_ + V0_QUIET_CYCLES) return;
    for (unsigned word = 0; word < REG_WORDS; ++word) {
      const unsigned group = word / LANES;
      const unsigned bank = group % BANKS;
      const unsigned address = v0_address(group / BANKS, word % LANES);
      uint64_t data = 0;
      if (!v0_word(word, data) || peek_bit(bank, V0_COPY, 0, address, POISON_BIT) != 0) continue;
      const bool flipped = std::any_of(flips_.begin(), flips_.end(), [&](const Flip &flip) {
        return !flip.clean && flip.copy == V0_COPY && holds(flip, 0, word);
      });
      if (flipped) continue;
      uint64_t stored = 0;
      for (unsigned bit = 0; bit < DATA_BITS; ++bit)
        stored |= uint64_t(peek_bit(bank, V0_COPY, 0, address, bit) == 1) << bit;
      if (stored == data) {
        ++v0_copy_matches;
        continue;
      }
      report_.error(cycle_, "word " + std::to_string(address) + " of the v0 copy of bank " + std::to_string(bank) +
                                " holds " + hex(stored) + ", where v0 word " + std::to_string(word) + " is " + hex(data));
      v0_copy_failed_ = true;
      return;
    }
  }

  bool v0_poisoned(unsigned word) const {
    const unsigned group = word / LANES;
    const unsigned bank = group % BANKS;
    const unsigned lane = word % LANES;
    const unsigned address = v0_address(group / BANKS, lane);
    std::set<unsigned> flipped;
    for (const auto &flip : flips_) {
      if (flip.clean || flip.touched || flip.copy != V0_COPY || !holds(flip, 0, word)) continue;
      for (unsigned i = 0; i < 2; ++i)
        if (peek_bit(bank, V0_COPY, lane, address, flip.bits[i]) == flip.flipped[i]) flipped.insert(flip.bits[i]);
    }
    const bool poison_bit =
        (peek_bit(bank, V0_COPY, lane, address, POISON_BIT) == 1) != (flipped.count(POISON_BIT) != 0);
    return flipped.size() >= 2 || poison_bit;
  }

  void sample_v0() {
    for (unsigned word = 0; word < REG_WORDS; ++word) {
      const bool poisoned = v0_poisoned(word);
      auto &history = v0_history_[word];
      if (history.empty() ? poisoned : history.back().second != poisoned) history.push_back({cycle_, poisoned});
    }
  }

  // A word is flipped again only once its earlier flip is resolved, so that
  // every double-bit error is one the harness made on purpose. A double
  // always includes a data bit, so a poisoned element that escaped to memory
  // would carry wrong data.
  void inject() {
    Flip flip{};
    for (unsigned attempt = 0; attempt < 16; ++attempt) {
      flip.bank = random_.range(0, BANKS - 1);
      flip.copy = only_copy >= 0 ? unsigned(only_copy) : random_.range(0, COPIES - 1);
      flip.lane = random_.range(0, LANES - 1);
      flip.row = flip.copy != V0_COPY ? random_.range(0, ROWS - 1) : REG_ROWS > 1 ? random_.range(0, REG_ROWS - 1) : 0;
      if (!busy(flip)) break;
      if (attempt == 15) return;
    }
    ++count_;
    flip.is_double = double_every && count_ % double_every == 0;
    const unsigned first = random_.range(0, flip.is_double ? DATA_BITS - 1 : CODEWORD_BITS - 1);
    unsigned second = random_.range(0, CODEWORD_BITS - 2);
    if (second >= first) ++second;
    place(flip, first, flip.is_double ? second : first);
  }

  // Flips the chosen bits of one word, once or twice
  void place(Flip flip, unsigned first, unsigned second) {
    flip.is_double = first != second;
    flip.cycle = cycle_;
    const unsigned address = address_of(flip);
    flip.bits[0] = first;
    flip.bits[1] = second;
    bool done = flip_bit(flip.bank, flip.copy, flip.lane, address, first);
    if (flip.is_double) done = done && flip_bit(flip.bank, flip.copy, flip.lane, address, second);
    for (unsigned i = 0; i < 2; ++i) {
      flip.flipped[i] = peek_bit(flip.bank, flip.copy, flip.lane, address, flip.bits[i]);
      done = done && flip.flipped[i] >= 0;
    }
    if (!done) {
      report_.error(cycle_, "cannot reach register-file copy " + std::to_string(flip.copy) + " of bank " +
                                std::to_string(flip.bank) + " to flip a bit");
      interval = 0;
      return;
    }
    (flip.is_double ? doubles : singles)++;
    flips_.push_back(flip);
  }

  // Words of a register that holds poison are left alone, because a flip in
  // a poisoned word has no single or double meaning of its own.
  bool busy(const Flip &candidate) const {
    if (poison_until_[candidate.row / REG_ROWS] == ~0ull) return true;
    for (const auto &flip : flips_)
      if (!flip.clean && flip.bank == candidate.bank && flip.copy == candidate.copy && flip.lane == candidate.lane &&
          flip.row == candidate.row)
        return true;
    return false;
  }

  // An ECC or scrub write-back, or a write to another lane of the row,
  // rewrites a word without a register write to it, so a copy whose flipped
  // bits changed back is clean.
  void look_for_rewrites() {
    for (auto &flip : flips_) {
      if (flip.clean) continue;
      const unsigned address = address_of(flip);
      if (written_back_poisoned(flip)) {
        flip.found = true;
        flip.found_cycle = cycle_;
      }
      bool changed = !flip.is_double || peek_bit(flip.bank, flip.copy, flip.lane, address, POISON_BIT) == 0;
      for (unsigned i = 0; i < 2; ++i)
        changed = changed && peek_bit(flip.bank, flip.copy, flip.lane, address, flip.bits[i]) != flip.flipped[i];
      if (!changed) continue;
      if (!flip.resolved) ++rewritten;
      flip.resolved = true;
      flip.clean = true;
      flip.clean_cycle = cycle_;
    }
  }
};

}  // namespace pv
