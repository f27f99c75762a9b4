#pragma once

#include <cstdint>
#include <deque>
#include <functional>
#include <set>
#include <vector>

#include "pv_hart.h"
#include "pv_tb_util.h"

namespace pv {

constexpr unsigned BEAT_BYTES = 32;
constexpr unsigned MAX_BURSTS = 16;

// AXI4 slave with one ID: in-order data and responses, random latency and
// backpressure, SLVERR or DECERR on chosen read beats and random write responses.
template <class Top>
class AxiSlave {
 public:
  AxiSlave(Top &top, Knobs &knobs, Random &random, Report &report, const uint64_t &cycle)
      : memory(RAM_SIZE, 0), top_(top), knobs_(knobs), random_(random), report_(report), cycle_(cycle) {}

  std::vector<uint8_t> memory;
  std::set<uint64_t> bad_beats;  // beat addresses whose reads answer SLVERR or DECERR
  std::function<void(uint64_t pa, uint8_t value)> on_write_byte;
  uint64_t read_beats = 0;
  uint64_t read_errors = 0;  // beats answered SLVERR or DECERR
  uint64_t read_beats_requested = 0;  // beats of accepted AR bursts
  uint64_t first_read_cycle = 0;  // first and last R beat, for channel use
  uint64_t last_read_cycle = 0;
  uint64_t write_beats = 0;
  uint64_t last_write_cycle = 0;  // last W beat, for the chained store target
  uint64_t timed_low = 0;         // only W beats in [timed_low, timed_high) set last_write_cycle
  uint64_t timed_high = ~uint64_t(0);
  uint64_t write_errors = 0;
  uint64_t read_bursts = 0;     // AR accepted
  uint64_t write_bursts = 0;    // AW accepted
  uint64_t timed_read_bursts = 0;   // AR and AW of bursts in [timed_low, timed_high)
  uint64_t timed_write_bursts = 0;
  uint64_t write_responses = 0;  // B taken

  void reset() {
    write_errors = 0;
    write_responses = write_bursts;
    reads_.clear();
    writes_.clear();
    responses_.clear();
    r_offered_ = b_offered_ = false;
    ar_held_ = aw_held_ = w_held_ = false;
  }

  bool idle() const { return reads_.empty() && writes_.empty() && responses_.empty(); }
  bool writes_idle() const { return writes_.empty() && responses_.empty(); }

  void drive() {
    top_.m_axi_arready_i = random_.chance(knobs_.axi_ready);
    top_.m_axi_awready_i = random_.chance(knobs_.axi_ready);
    // W is taken only behind its AW.
    top_.m_axi_wready_i = !writes_.empty() && random_.chance(knobs_.axi_ready);

    // READ DATA
    if (!r_offered_ && !reads_.empty() && reads_.front().ready_cycle <= cycle_ && random_.chance(knobs_.r_valid)) {
      r_offered_ = true;
      fill_read_beat();
    }
    top_.m_axi_rvalid_i = r_offered_;
    top_.m_axi_rid_i = 0;
    if (r_offered_) {
      for (unsigned w = 0; w < BEAT_BYTES / 4; ++w) top_.m_axi_rdata_i[w] = r_data_[w];
      top_.m_axi_rresp_i = r_resp_;
      top_.m_axi_rlast_i = reads_.front().beats_sent + 1 == reads_.front().beats;
    } else {
      top_.m_axi_rresp_i = 0;
      top_.m_axi_rlast_i = 0;
    }

    // WRITE RESPONSE
    if (!b_offered_ && !responses_.empty() && responses_.front().ready_cycle <= cycle_ &&
        random_.chance(knobs_.b_valid))
      b_offered_ = true;
    top_.m_axi_bvalid_i = b_offered_;
    top_.m_axi_bid_i = 0;
    top_.m_axi_bresp_i = b_offered_ ? responses_.front().resp : 0;
  }

  // Called after eval with inputs applied, before the rising edge.
  void sample() {
    check_stable();

    if (top_.m_axi_arvalid_o && top_.m_axi_arid_o != 0) report_.error(cycle_, "ARID is not 0");
    if (top_.m_axi_awvalid_o && top_.m_axi_awid_o != 0) report_.error(cycle_, "AWID is not 0");
    if (top_.m_axi_arvalid_o && top_.m_axi_arready_i) accept_read();
    if (top_.m_axi_awvalid_o && top_.m_axi_awready_i) accept_write_address();
    if (top_.m_axi_wvalid_o && top_.m_axi_wready_i) accept_write_beat();

    if (r_offered_ && top_.m_axi_rready_o) {
      ++read_beats;
      if (r_resp_) ++read_errors;
      if (!first_read_cycle) first_read_cycle = cycle_;
      last_read_cycle = cycle_;
      Burst &burst = reads_.front();
      ++burst.beats_sent;
      r_offered_ = false;
      if (burst.beats_sent == burst.beats) reads_.pop_front();
    }
    if (b_offered_ && top_.m_axi_bready_o) {
      b_offered_ = false;
      responses_.pop_front();
      ++write_responses;
    }
  }

 private:
  struct Burst {
    uint64_t address;
    unsigned beats;
    unsigned beats_sent = 0;
    unsigned beats_received = 0;
    uint64_t ready_cycle = 0;
  };
  struct Response {
    unsigned resp;
    uint64_t ready_cycle;
  };

  Top &top_;
  Knobs &knobs_;
  Random &random_;
  Report &report_;
  const uint64_t &cycle_;

  std::deque<Burst> reads_;
  std::deque<Burst> writes_;
  std::deque<Response> responses_;
  bool r_offered_ = false;
  bool b_offered_ = false;
  uint32_t r_data_[BEAT_BYTES / 4] = {};
  unsigned r_resp_ = 0;
  uint64_t last_read_ready_ = 0;
  uint64_t last_write_ready_ = 0;

  // Held requests, for the stability check
  bool ar_held_ = false, aw_held_ = false, w_held_ = false;
  uint64_t ar_address_ = 0, aw_address_ = 0;
  unsigned ar_len_ = 0, aw_len_ = 0;
  uint32_t w_strobe_ = 0;
  uint32_t w_data_[BEAT_BYTES / 4] = {};

  static bool in_ram(uint64_t pa) { return pa >= RAM_BASE && pa < RAM_BASE + RAM_SIZE; }

  void fill_read_beat() {
    const Burst &burst = reads_.front();
    const uint64_t address = burst.address + uint64_t(burst.beats_sent) * BEAT_BYTES;
    r_resp_ = 0;
    // Chosen bad beats answer SLVERR or DECERR by address, so both reach every form.
    if (!in_ram(address)) r_resp_ = 3;
    else if (bad_beats.count(address)) r_resp_ = (address >> 5) & 1 ? 3 : 2;
    for (unsigned w = 0; w < BEAT_BYTES / 4; ++w) {
      uint32_t word = 0;
      if (in_ram(address))
        for (unsigned b = 0; b < 4; ++b) word |= uint32_t(memory[address - RAM_BASE + 4 * w + b]) << (8 * b);
      else
        word = uint32_t(random_.next());
      r_data_[w] = word;
    }
  }

  void check_burst(const char *channel, uint64_t address, unsigned len, unsigned size, unsigned burst_type) {
    if (len > 3) report_.error(cycle_, std::string(channel) + " burst longer than 4 beats");
    if (size != 5) report_.error(cycle_, std::string(channel) + " size is not 32 bytes");
    if (burst_type != 1) report_.error(cycle_, std::string(channel) + " burst is not INCR");
    if (address % BEAT_BYTES) report_.error(cycle_, std::string(channel) + " address not beat aligned " + hex(address));
    if ((address >> 12) != ((address + (len + 1) * BEAT_BYTES - 1) >> 12))
      report_.error(cycle_, std::string(channel) + " burst crosses 4 KiB at " + hex(address));
  }

  void accept_read() {
    const uint64_t address = top_.m_axi_araddr_o;
    const unsigned len = top_.m_axi_arlen_o;
    check_burst("AR", address, len, top_.m_axi_arsize_o, top_.m_axi_arburst_o);
    if (reads_.size() >= MAX_BURSTS) report_.error(cycle_, "more than 16 read bursts outstanding");
    ++read_bursts;
    if (address >= timed_low && address < timed_high) ++timed_read_bursts;
    Burst burst;
    burst.address = address & ~uint64_t(BEAT_BYTES - 1);
    burst.beats = (len & 3) + 1;
    read_beats_requested += burst.beats;
    const uint64_t ready = cycle_ + random_.range(knobs_.read_latency_min, knobs_.read_latency_max);
    burst.ready_cycle = last_read_ready_ = std::max(ready, last_read_ready_);
    reads_.push_back(burst);
  }

  void accept_write_address() {
    const uint64_t address = top_.m_axi_awaddr_o;
    const unsigned len = top_.m_axi_awlen_o;
    check_burst("AW", address, len, top_.m_axi_awsize_o, top_.m_axi_awburst_o);
    unsigned outstanding = unsigned(writes_.size() + responses_.size());
    if (outstanding >= MAX_BURSTS) report_.error(cycle_, "more than 16 write bursts outstanding");
    Burst burst;
    burst.address = address & ~uint64_t(BEAT_BYTES - 1);
    burst.beats = (len & 3) + 1;
    writes_.push_back(burst);
    ++write_bursts;
    if (address >= timed_low && address < timed_high) ++timed_write_bursts;
  }

  void accept_write_beat() {
    Burst *burst = nullptr;
    for (auto &candidate : writes_)
      if (candidate.beats_received < candidate.beats) {
        burst = &candidate;
        break;
      }
    if (!burst) {
      report_.error(cycle_, "W beat without a write address");
      return;
    }
    const uint64_t address = burst->address + uint64_t(burst->beats_received) * BEAT_BYTES;
    const uint32_t strobe = top_.m_axi_wstrb_o;
    ++write_beats;
    if (address >= timed_low && address < timed_high) last_write_cycle = cycle_;
    for (unsigned b = 0; b < BEAT_BYTES; ++b) {
      if (!((strobe >> b) & 1)) continue;
      const uint8_t value = uint8_t(top_.m_axi_wdata_o[b / 4] >> (8 * (b % 4)));
      if (in_ram(address + b)) memory[address + b - RAM_BASE] = value;
      if (on_write_byte) on_write_byte(address + b, value);
    }
    ++burst->beats_received;
    const bool last = burst->beats_received == burst->beats;
    if (bool(top_.m_axi_wlast_o) != last) report_.error(cycle_, "WLAST does not match the burst length");
    if (last) {
      unsigned resp = in_ram(address) ? 0 : 3;
      if (resp == 0 && random_.chance(knobs_.write_error)) {
        resp = 2;
        ++write_errors;
      }
      const uint64_t ready = cycle_ + random_.range(knobs_.write_latency_min, knobs_.write_latency_max);
      last_write_ready_ = std::max(ready, last_write_ready_);
      responses_.push_back({resp, last_write_ready_});
      writes_.erase(writes_.begin() + (burst - &writes_.front()));
    }
  }

  // A request offered and not taken must stay offered and unchanged.
  void check_stable() {
    if (ar_held_ && (!top_.m_axi_arvalid_o || top_.m_axi_araddr_o != ar_address_ || top_.m_axi_arlen_o != ar_len_))
      report_.error(cycle_, "AR changed or dropped before ARREADY");
    if (aw_held_ && (!top_.m_axi_awvalid_o || top_.m_axi_awaddr_o != aw_address_ || top_.m_axi_awlen_o != aw_len_))
      report_.error(cycle_, "AW changed or dropped before AWREADY");
    if (w_held_) {
      bool same = top_.m_axi_wvalid_o && top_.m_axi_wstrb_o == w_strobe_;
      for (unsigned w = 0; w < BEAT_BYTES / 4 && same; ++w) same = top_.m_axi_wdata_o[w] == w_data_[w];
      if (!same) report_.error(cycle_, "W changed or dropped before WREADY");
    }
    ar_held_ = top_.m_axi_arvalid_o && !top_.m_axi_arready_i;
    ar_address_ = top_.m_axi_araddr_o;
    ar_len_ = top_.m_axi_arlen_o;
    aw_held_ = top_.m_axi_awvalid_o && !top_.m_axi_awready_i;
    aw_address_ = top_.m_axi_awaddr_o;
    aw_len_ = top_.m_axi_awlen_o;
    w_held_ = top_.m_axi_wvalid_o && !top_.m_axi_wready_i;
    w_strobe_ = top_.m_axi_wstrb_o;
    for (unsigned w = 0; w < BEAT_BYTES / 4; ++w) w_data_[w] = top_.m_axi_wdata_o[w];
  }
};

}  // namespace pv
