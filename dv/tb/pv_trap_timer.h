#pragma once

#include <cstdint>
#include <deque>
#include <vector>

namespace pv {

// Translation responses and read beats as the ports show them, kept so that
// a trap report can be timed from the responses of its own access. Neither
// port carries an instruction id, so a response is matched to the trapping
// access by page or beat address, among requests sent after that access was
// accepted.
class TrapTimer {
 public:
  explicit TrapTimer(unsigned beat_bytes) : beat_bytes_(beat_bytes) {}

  void reset() {
    translations_.clear();
    requests_.clear();
  }

  // MMU PORT
  void on_translation_request(uint64_t cycle, uint64_t vpn) { translations_.push_back({vpn, cycle}); }

  void on_translation_response(uint64_t cycle, bool fault) {
    if (translations_.empty()) return;
    const Translation request = translations_.front();
    translations_.pop_front();
    if (fault) keep(faults_, {request.vpn, request.cycle, cycle, true});
  }

  // MEMORY PORT
  // Responses come in request order. Writes of the TCM port share that order
  // and are queued only to keep it.
  void on_request(uint64_t cycle, uint64_t address, unsigned beats, bool write) {
    const uint64_t first = address & ~uint64_t(beat_bytes_ - 1);
    for (unsigned beat = 0; beat < beats; ++beat) requests_.push_back({first + beat * beat_bytes_, cycle, write});
  }

  void on_response(uint64_t cycle, bool error) {
    if (requests_.empty()) return;
    const Request request = requests_.front();
    requests_.pop_front();
    if (!request.write) keep(beats_, {request.address, request.cycle, cycle, error});
  }

  // QUERIES
  // Each takes the first match after `since`, so a later access to the same
  // page or beat can only make the measure stricter, never looser.
  bool first_fault(uint64_t vpn, uint64_t since, uint64_t &cycle) const {
    for (const Response &fault : faults_)
      if (fault.request_cycle >= since && fault.address == vpn) {
        cycle = fault.response_cycle;
        return true;
      }
    return false;
  }

  // The first error beat that holds the byte. Only the bits of `mask` are
  // compared, so that a virtual address can be matched by its page offset.
  bool first_error(uint64_t byte, uint64_t mask, uint64_t since, uint64_t &cycle) const {
    const uint64_t wanted = byte & mask & ~uint64_t(beat_bytes_ - 1);
    for (const Response &beat : beats_)
      if (beat.request_cycle >= since && beat.error && (beat.address & mask) == wanted) {
        cycle = beat.response_cycle;
        return true;
      }
    return false;
  }

  // The beats that hold the given bytes, matched in their order against the
  // returned beats. Returns the cycle of the last one, or false when some
  // byte was never seen.
  bool last_beat(const std::vector<uint64_t> &bytes, uint64_t since, uint64_t &cycle) const {
    std::vector<uint64_t> wanted;
    for (const uint64_t byte : bytes) {
      const uint64_t beat = byte & ~uint64_t(beat_bytes_ - 1);
      if (wanted.empty() || wanted.back() != beat) wanted.push_back(beat);
    }
    size_t next = 0;
    for (const Response &beat : beats_) {
      if (next == wanted.size()) break;
      if (beat.request_cycle < since || beat.address != wanted[next]) continue;
      cycle = beat.response_cycle;
      ++next;
    }
    return next == wanted.size();
  }

 private:
  struct Translation {
    uint64_t vpn;
    uint64_t cycle;
  };
  struct Request {
    uint64_t address;
    uint64_t cycle;
    bool write;
  };
  struct Response {
    uint64_t address;  // VPN of a translation, beat address of a read
    uint64_t request_cycle;
    uint64_t response_cycle;
    bool error;
  };

  // Sixteen accesses in flight read far fewer beats than this.
  static constexpr size_t HISTORY = 1 << 16;

  unsigned beat_bytes_;
  std::deque<Translation> translations_;
  std::deque<Request> requests_;
  std::deque<Response> faults_;
  std::deque<Response> beats_;

  static void keep(std::deque<Response> &history, const Response &response) {
    history.push_back(response);
    if (history.size() > HISTORY) history.pop_front();
  }
};

}  // namespace pv
