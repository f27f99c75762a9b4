#pragma once

#include <cstdint>
#include <cstring>
#include <deque>
#include <functional>
#include <string>
#include <vector>

#include "pv_refmodel.h"
#include "pv_tb_util.h"

namespace pv {

// Register writes of each retired instruction against the groups the model
// changed. A write can land before the retirement response (loads) or after
// it (arithmetic), so each group keeps the writes seen since its last match
// and looks for the model's values among them in program order. Values of
// squashed instructions, and the undo restores that remove them, are skipped.
// In the bit-flip soak a poisoned lane word matches any data. The contents at
// the last match hold the lane words from before a retired value, so a value
// that changes a lane word poisoned there is taken only from a later write.
class RetireCheck {
 public:
  RetireCheck(unsigned vlenb, unsigned group_bytes, unsigned lane_bytes)
      : group_bytes_(group_bytes),
        lane_bytes_(lane_bytes),
        groups_per_reg_(vlenb / group_bytes),
        groups_(32 * (vlenb / group_bytes)) {
    reset();
  }

  uint64_t checked = 0;        // group values matched
  uint64_t owner = 0;          // retirement that the next expected values belong to
  uint64_t limit = 10000;      // cycles a retired value may wait for its write
  bool poison_matches = false;  // a poisoned lane word matches any data (bit-flip soak)
  const uint64_t *clock = nullptr;  // cycle of the monitor writes

  void reset() {
    for (auto &group : groups_) {
      group.base.assign(group_bytes_, 0);
      group.base_poison = 0;
      group.seen.clear();
      group.wanted.clear();
    }
    watches_.clear();
    open_.clear();
  }

  // MONITOR SIDE
  void observe(unsigned index, const uint8_t *data, unsigned poison) {
    if (index >= groups_.size()) return;
    Group &group = groups_[index];
    Value value;
    value.bytes.assign(data, data + group_bytes_);
    value.poison = poison;
    group.seen.push_back(std::move(value));
    // A group rewritten many times with nothing retired against it (undo
    // restores of a register no retired instruction touches) is trimmed.
    if (group.seen.size() > 512 && group.wanted.empty()) group.seen.pop_front();
    match(index);
  }

  // REWRITE WATCH
  // A watch follows the values of a group owed at its start, which are all
  // older than the store that takes it. It keeps the cycle at which the last
  // of them was taken and whether one lane word was poisoned after it. Its
  // number is -1 when nothing is owed.
  int watch(unsigned index, unsigned lane) {
    if (index >= groups_.size() || groups_[index].wanted.empty()) return -1;
    Watch watch;
    watch.index = index;
    watch.lane = lane;
    watch.owed = groups_[index].wanted.size();
    watches_.push_back(watch);
    open_.push_back(watches_.size() - 1);
    return int(watches_.size() - 1);
  }

  bool rewritten_clean(int number, uint64_t &cycle) const {
    if (number < 0 || size_t(number) >= watches_.size() || watches_[size_t(number)].owed) return false;
    cycle = watches_[size_t(number)].cycle;
    return !watches_[size_t(number)].poisoned;
  }

  // MODEL SIDE
  void expect(const std::vector<uint8_t> &before, const std::vector<uint8_t> &after, const std::string &where,
              uint64_t cycle) {
    for (unsigned index = 0; index < groups_.size(); ++index) {
      const size_t offset = size_t(index) * group_bytes_;
      if (offset + group_bytes_ > after.size()) break;
      if (std::memcmp(&before[offset], &after[offset], group_bytes_) == 0) continue;
      Wanted wanted;
      wanted.bytes.assign(after.begin() + offset, after.begin() + offset + group_bytes_);
      for (unsigned lane = 0; lane < group_bytes_ / lane_bytes_; ++lane)
        if (std::memcmp(&before[offset + lane * lane_bytes_], &after[offset + lane * lane_bytes_], lane_bytes_) != 0)
          wanted.changed |= 1u << lane;
      wanted.where = where;
      wanted.cycle = cycle;
      wanted.owner = owner;
      groups_[index].wanted.push_back(std::move(wanted));
      match(index);
    }
  }

  // The first group value of one retirement not yet seen on the monitor
  std::string owed(uint64_t retirement) const {
    for (unsigned index = 0; index < groups_.size(); ++index)
      for (const auto &wanted : groups_[index].wanted)
        if (wanted.owner == retirement)
          return "v" + std::to_string(index / groups_per_reg_) + " group " + std::to_string(index % groups_per_reg_);
    return "";
  }

  // Values still unwritten long after their retirement
  void poll(uint64_t cycle, Report &report) {
    for (unsigned index = 0; index < groups_.size(); ++index) {
      Group &group = groups_[index];
      if (group.wanted.empty() || cycle - group.wanted.front().cycle <= limit) continue;
      mismatch(index, group, cycle, report, "not written within " + std::to_string(limit) + " cycles of retirement");
      group.wanted.pop_front();
      taken(index, ~0u);
      match(index);
    }
  }

  // With the unit idle every retired value must have been written. The
  // current contents become the new starting point.
  void settle(const std::vector<uint8_t> &shadow, const std::vector<uint8_t> &shadow_poison, uint64_t cycle,
              Report &report) {
    for (unsigned index = 0; index < groups_.size(); ++index) {
      Group &group = groups_[index];
      if (!group.wanted.empty()) mismatch(index, group, cycle, report, "never written with the model's value");
      const size_t offset = size_t(index) * group_bytes_;
      group.base.assign(shadow.begin() + offset, shadow.begin() + offset + group_bytes_);
      group.base_poison = 0;
      for (unsigned lane = 0; lane < group_bytes_ / lane_bytes_; ++lane)
        group.base_poison |= unsigned(shadow_poison[offset / lane_bytes_ + lane] != 0) << lane;
      group.seen.clear();
      while (!group.wanted.empty()) {
        group.wanted.pop_front();
        taken(index, group.base_poison);
      }
    }
  }

 private:
  struct Value {
    std::vector<uint8_t> bytes;
    unsigned poison = 0;
  };
  struct Wanted {
    std::vector<uint8_t> bytes;
    std::string where;
    uint64_t cycle = 0;
    uint64_t owner = 0;
    unsigned changed = 0;  // lane words that differ from the model's value before
  };
  struct Group {
    std::vector<uint8_t> base;  // contents at the last match
    unsigned base_poison = 0;
    std::deque<Value> seen;     // writes since the last match
    std::deque<Wanted> wanted;  // model values not yet matched, in program order
  };
  struct Watch {
    unsigned index = 0, lane = 0;
    size_t owed = 0;
    uint64_t cycle = 0;
    bool poisoned = false;
  };

  unsigned group_bytes_;
  unsigned lane_bytes_;
  unsigned groups_per_reg_;
  std::vector<Group> groups_;
  std::vector<Watch> watches_;
  std::vector<size_t> open_;

  // A value of the group was taken, leaving the lane words poisoned as given
  void taken(unsigned index, unsigned poison) {
    for (size_t i = 0; i < open_.size();) {
      Watch &watch = watches_[open_[i]];
      if (watch.index != index || --watch.owed) {
        ++i;
        continue;
      }
      watch.cycle = clock ? *clock : 0;
      watch.poisoned = (poison >> watch.lane) & 1;
      open_.erase(open_.begin() + long(i));
    }
  }

  bool same(unsigned group, const std::vector<uint8_t> &data, unsigned poison, const std::vector<uint8_t> &expected,
            unsigned changed = 0) const {
    for (unsigned lane = 0; lane < group_bytes_ / lane_bytes_; ++lane) {
      if ((poison >> lane) & 1) {
        if (poison_matches && !((changed >> lane) & 1)) continue;
        return false;
      }
      uint64_t got = 0, wanted = 0;
      std::memcpy(&got, &data[lane * lane_bytes_], lane_bytes_);
      std::memcpy(&wanted, &expected[lane * lane_bytes_], lane_bytes_);
      if (got != wanted) return false;
    }
    return true;
  }

  void match(unsigned index) {
    Group &group = groups_[index];
    while (!group.wanted.empty()) {
      const Wanted &wanted = group.wanted.front();
      if (same(index, group.base, group.base_poison, wanted.bytes, wanted.changed)) {
        group.wanted.pop_front();
        taken(index, group.base_poison);
        ++checked;
        continue;
      }
      size_t found = 0;
      while (found < group.seen.size() &&
             !same(index, group.seen[found].bytes, group.seen[found].poison, wanted.bytes))
        ++found;
      if (found == group.seen.size()) return;
      group.base = group.seen[found].bytes;
      group.base_poison = group.seen[found].poison;
      group.seen.erase(group.seen.begin(), group.seen.begin() + found + 1);
      group.wanted.pop_front();
      taken(index, group.base_poison);
      ++checked;
    }
  }

  void mismatch(unsigned index, const Group &group, uint64_t cycle, Report &report, const std::string &what) {
    const Wanted &wanted = group.wanted.front();
    const std::vector<uint8_t> &last = group.seen.empty() ? group.base : group.seen.back().bytes;
    for (unsigned lane = 0; lane < group_bytes_ / lane_bytes_; ++lane) {
      uint64_t got = 0, expected = 0;
      std::memcpy(&got, &last[lane * lane_bytes_], lane_bytes_);
      std::memcpy(&expected, &wanted.bytes[lane * lane_bytes_], lane_bytes_);
      if (got == expected) continue;
      report.error(cycle, "v" + std::to_string(index / groups_per_reg_) + " group " +
                              std::to_string(index % groups_per_reg_) + " lane " + std::to_string(lane) + " " + what +
                              " after " + wanted.where + " (retired at cycle " + std::to_string(wanted.cycle) +
                              "): last write " + hex(got) + ", model " + hex(expected));
      return;
    }
    report.error(cycle, "v" + std::to_string(index / groups_per_reg_) + " group " +
                            std::to_string(index % groups_per_reg_) + " " + what + " after " + wanted.where +
                            " (poisoned lane word)");
  }
};

}  // namespace pv
