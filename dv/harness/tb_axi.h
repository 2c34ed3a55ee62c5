// AXI4 memory model and port checkers of the top-level harness
#pragma once

#include <cstdint>
#include <deque>
#include <functional>
#include <map>
#include <memory>
#include <string>
#include <unordered_map>
#include <unordered_set>
#include <vector>

#include "tb_util.h"
#include "tmk_model.h"
#include "tmk_scene.h"

namespace tb {

// Read IDs 0 to 15 with at most one burst each, so at most this many read
// bursts are outstanding
constexpr uint32_t kReadIds = 16;

// Sparse memory. A byte that was never written reads as a hash of its address,
// so padding and unused bytes are never zero by accident.
class TbMemory : public tmk::Memory {
 public:
  explicit TbMemory(uint64_t seed) : seed_(seed) {}
  uint8_t read_byte(uint32_t address) const override;
  void write_byte(uint32_t address, uint8_t value) override;
  void write_block(uint32_t address, const uint8_t* data, size_t size);

 private:
  struct Page {
    std::vector<uint8_t> bytes;
    std::vector<uint8_t> written;
  };
  uint64_t seed_;
  std::unordered_map<uint32_t, Page> pages_;
};

// One plane as rows of row_bytes starting at base + y * stride
struct PlaneWindow {
  std::string name;
  uint32_t base = 0;
  uint32_t stride = 0;
  uint32_t rows = 0;
  uint32_t row_bytes = 0;

  // Row of [address, address + size) when the range lies inside one row's bytes
  bool contains(uint32_t address, uint32_t size, uint32_t& row, uint32_t& column) const;
};

// What a frame may read and must write
struct FrameLayout {
  std::vector<PlaneWindow> sources;  // luma and chroma planes, read in 64-byte lines
  std::vector<PlaneWindow> meshes;
  PlaneWindow disparity;
  PlaneWindow confidence;
};

FrameLayout layout_of(const tmk::Config& config);
// Whether a window of one layout meets a window of the other
bool layouts_overlap(const FrameLayout& a, const FrameLayout& b);

// Requests and responses of one frame. Consecutive frames must use disjoint
// addresses, because every AR and AW is given to its frame by address, and
// every R beat and B response to the frame of its request.
struct FrameTraffic {
  FrameLayout layout;
  std::vector<uint8_t> disparity_count;
  std::vector<uint8_t> confidence_count;
  uint64_t read_bursts = 0;
  uint64_t left_lines = 0;
  uint64_t right_lines = 0;
  uint64_t mesh_bursts = 0;
  uint64_t write_bursts = 0;
  uint64_t b_responses = 0;
  uint64_t write_beats = 0;
  // Distinct 64-byte lines read, of the left planes and of the right plane
  std::unordered_set<uint32_t> lines_read[2];
  // Beats of the node row windows read, per mesh, row after row
  std::vector<uint8_t> mesh_beats_read[2];
  // Raster positions reached in the output planes
  uint64_t disparity_reached = 0;
  uint64_t confidence_reached = 0;
  // The frame's first AR or AW, and whether it came before the frame before it
  // was closed
  bool any_request = false;
  uint64_t first_request_cycle = 0;
  bool requested_before_close = false;
  uint64_t first_write_cycle = 0;
  uint64_t last_write_cycle = 0;
  // Handshake cycle of the frame's latest R beat
  uint64_t last_read_cycle = 0;
  // Cycle in which AWVALID of the frame's latest write burst rose
  uint64_t last_aw_rise_cycle = 0;
  // AR handshakes that left every read ID outstanding, the first and the last
  // of them counted among the frame's read bursts from 1, and the cycles with
  // every read ID outstanding
  uint64_t reads_at_limit = 0;
  uint64_t first_limit_read = 0;
  uint64_t last_limit_read = 0;
  uint64_t last_limit_cycle = 0;
  uint64_t cycles_at_limit = 0;
  bool any_write = false;
  // Rows of the left luma plane read so far, the highest plus one
  uint32_t left_luma_rows = 0;
  // Handshake cycles of W beats that carry watched addresses
  std::map<uint32_t, uint64_t> watched;
  // Output bytes written at least once, to find the burst that completes the frame
  uint64_t bytes_written = 0;
  // The port before the edge on which irq_o was first seen high
  bool ended = false;
  uint64_t writes_open_at_end = 0;
  uint64_t w_beats_waiting_at_end = 0;
  uint64_t reads_open_at_end = 0;
  // The read bursts open then and the address that ARVALID offered, for the report
  std::string reads_at_end;
  bool aw_valid_at_end = false;
  bool w_valid_at_end = false;
  bool ar_valid_at_end = false;
  bool next_queued_at_end = false;
  // Write bursts of each output plane ending on a 4 KB boundary inside a row
  uint64_t disparity_page_splits = 0;
  uint64_t confidence_page_splits = 0;
  // Handshake cycles of the frame's last B response, and per output plane
  // (disparity, confidence) of the AW and the B response of the burst that
  // ends the plane's last row
  uint64_t last_b_cycle = 0;
  bool plane_closed[2] = {false, false};
  uint64_t plane_last_aw_cycle[2] = {0, 0};
  uint64_t plane_last_b_cycle[2] = {0, 0};
};

struct ErrorRule {
  bool write = false;
  uint8_t response = 2;
  bool by_address = true;
  uint32_t low = 0;   // address range [low, high) that a burst touches
  uint32_t high = 0;
  uint64_t burst_index = 0;  // or the n-th burst after arming, from 0
  // Or the B response of the burst whose last beat completes both output planes
  bool last_of_frame = false;
  bool fired = false;
};

struct MemoryTiming {
  enum class Mode { kIdeal, kRandom, kFixed };
  Mode mode = Mode::kRandom;
  uint32_t latency_min = 1;
  uint32_t latency_max = 160;
  double ready_drop = 0.3;
  double valid_gap = 0.2;
  // AWREADY only once WVALID of the burst has been seen
  bool aw_after_w = false;
  // Cycles added to the latency of every B response and of every read burst
  uint32_t b_latency = 0;
  uint32_t r_latency = 0;
};

// The B response of the burst that ends one output plane's last row, raised
// no earlier than cycles after its latency has passed. Writes use one ID, so
// it also holds back every response behind it.
struct PlaneHold {
  static constexpr int kDisparity = 0;
  static constexpr int kConfidence = 1;
  int plane = -1;
  uint32_t cycles = 0;
  bool active() const { return plane >= 0 && cycles > 0; }
};

// A channel held for low cycles, then free for high cycles, repeating from a
// phase drawn from the seed
struct HoldPattern {
  uint32_t low = 0;
  uint32_t high = 0;
  uint32_t phase = 0;
  bool active() const { return low > 0; }
  bool held(uint64_t cycle) const { return active() && (cycle + phase) % (low + high) < low; }
};

// One address channel (AW or AR) in one cycle
struct AddressBeat {
  bool valid = false, ready = false;
  uint32_t id = 0, addr = 0, len = 0, size = 0, burst = 0, lock = 0;
  uint32_t cache = 0, prot = 0, qos = 0, region = 0;
};

// Signals of the AXI port in one cycle, sampled before the rising edge
struct AxiSample {
  bool reset_n = false;
  AddressBeat aw;
  bool w_valid = false, w_ready = false, w_last = false;
  uint32_t w_data[4] = {0, 0, 0, 0};
  uint32_t w_strb = 0;
  bool b_valid = false, b_ready = false;
  AddressBeat ar;
  bool r_valid = false, r_ready = false;
};

// What the memory drives in the next cycle
struct AxiDrive {
  bool aw_ready = false, w_ready = false, ar_ready = false;
  bool b_valid = false;
  uint32_t b_id = 0, b_resp = 0;
  bool r_valid = false, r_last = false;
  uint32_t r_id = 0, r_resp = 0;
  uint32_t r_data[4] = {0, 0, 0, 0};
};

// Events the tests must reach, counted over the whole test
struct AxiCover {
  uint64_t ar_stalls = 0;
  uint64_t aw_stalls = 0;
  uint64_t w_stalls = 0;
  uint64_t interleaved_beats = 0;
  uint64_t reordered_bursts = 0;
  uint64_t w_before_aw = 0;
  uint64_t most_reads = 0;
  // AR handshakes that left every read ID outstanding, cycles with every read
  // ID outstanding, and the interleaved R beats and bursts completed ahead of
  // older ones in those cycles
  uint64_t reads_at_limit = 0;
  uint64_t cycles_at_limit = 0;
  uint64_t interleaved_at_limit = 0;
  uint64_t reordered_at_limit = 0;
  // Write bursts ending on a 4 KB boundary inside a row, per output plane
  uint64_t disparity_page_splits = 0;
  uint64_t confidence_page_splits = 0;
  uint64_t error_responses = 0;
  // Cycles with ARVALID up while the test held ARREADY low
  uint64_t held_ar_cycles = 0;
  // Cycles with a read burst ready to return while the test withheld R
  uint64_t held_r_cycles = 0;
  // Write bursts accepted on AW and not yet answered on B, the most at once
  uint64_t most_writes = 0;
  // Cycles in which a hold or a hold pattern met AWVALID, WVALID or a B response that was due
  uint64_t held_aw_cycles = 0;
  uint64_t held_w_cycles = 0;
  uint64_t held_b_cycles = 0;
  // B responses whose due cycle the plane hold moved
  uint64_t plane_held_responses = 0;
  // Fewest cycles from the later of the AW and the WLAST handshake of a burst
  // to its B response
  uint64_t closest_b = UINT64_MAX;
};

class AxiMemory {
 public:
  const AxiCover& cover() const { return cover_; }
  size_t reads_outstanding() const { return reads_.size(); }
  AxiMemory(TbMemory& memory, Failures& failures, uint64_t seed);

  void set_timing(const MemoryTiming& timing) { timing_ = timing; }
  const MemoryTiming& timing() const { return timing_; }

  // Frames in launch order. The first queued layout becomes current at once when
  // no frame is current. A layout that shares an address with the frame queued
  // before it fails the test.
  void queue_frame(const tmk::Config& config);
  // The oldest frame ended (its interrupt was seen) and is moved to finished
  void end_frame();
  bool has_current() const { return current_ != nullptr; }
  // The frame whose requests the port carries: the oldest, or the next one once
  // its first AR or AW has been seen
  FrameTraffic* current() { return active_; }
  std::vector<std::unique_ptr<FrameTraffic>>& finished() { return finished_; }
  void watch_address(uint32_t address) { watch_list_.push_back(address); }
  void forget_frames();

  void arm_error(const ErrorRule& rule);
  void clear_errors() { errors_.clear(); }
  bool all_errors_fired() const;

  // Interconnect port reset: every transaction in flight is dropped
  void port_reset(bool asserted);

  // Backpressure of the test's own on top of the timing mode: ARREADY held
  // low, or no new R beat or B response raised. A beat already on R or B
  // stays until it is taken.
  void hold_ar(bool held) {
    hold_ar_ = held;
    drive_.ar_ready = drive_.ar_ready && !held;
  }
  void hold_r(bool held) { hold_r_ = held; }
  void hold_b(bool held) { hold_b_ = held; }
  void hold_aw(bool held) {
    hold_aw_ = held;
    drive_.aw_ready = drive_.aw_ready && !held;
  }
  void hold_w(bool held) {
    hold_w_ = held;
    drive_.w_ready = drive_.w_ready && !held;
  }
  // Channel: "aw", "w" or "b"; returns false for another name
  bool set_hold_pattern(const std::string& channel, uint32_t low, uint32_t high);
  bool has_hold_pattern(const std::string& channel) const;
  void set_plane_hold(const PlaneHold& hold) { plane_hold_ = hold; }
  const PlaneHold& plane_hold() const { return plane_hold_; }
  // Write bursts accepted on AW whose W beats are not all stored yet
  size_t writes_waiting_for_data() const { return write_address_.size(); }
  // W beats already stored of the oldest such burst
  uint32_t head_beats_stored() const { return write_beats_done_; }
  uint64_t last_w_cycle() const { return last_w_cycle_; }
  // Whether AWVALID was up without AWREADY in the last sampled cycle
  bool aw_waiting() const { return previous_valid_ && previous_.aw.valid && !previous_.aw.ready; }
  // Nothing outstanding at the memory and no valid up on the block's side
  bool port_idle() const;
  // Write bursts accepted and not yet answered on B
  size_t writes_outstanding() const { return write_address_.size() + responses_.size(); }
  // Whether ARVALID was up without ARREADY in the last sampled cycle
  bool ar_waiting() const { return previous_valid_ && previous_.ar.valid && !previous_.ar.ready; }
  // Gives the beats not yet sent of one outstanding read burst the response,
  // preferring a burst with no beat sent. Returns false when none is outstanding.
  bool fail_outstanding_read(uint32_t response);
  // Gives the next B response owed the response. Returns false when no write burst is open.
  bool fail_outstanding_write(uint32_t response);

  // One clock: checks the sample and applies its handshakes, then decides the next drive
  void clock(const AxiSample& sample, uint64_t cycle);
  const AxiDrive& drive() const { return drive_; }

  bool quiet() const;
  uint64_t total_reads() const { return total_reads_; }
  uint64_t total_writes() const { return total_writes_; }
  uint64_t last_activity() const { return last_activity_; }
  std::string dump() const;

 private:
  struct ReadBurst {
    FrameTraffic* frame = nullptr;
    uint32_t id = 0;
    uint32_t address = 0;
    uint32_t beats = 0;
    uint32_t sent = 0;
    uint64_t ready_cycle = 0;
    uint64_t order = 0;
    uint32_t response = 0;
    uint64_t issue_cycle = 0;
  };
  struct WriteBurst {
    FrameTraffic* frame = nullptr;
    uint32_t address = 0;
    uint32_t beats = 0;
    uint32_t response = 0;
    bool address_seen = false;
  };
  struct WriteBeat {
    uint32_t data[4];
    bool last;
    uint64_t cycle;
  };
  struct Response {
    uint64_t ready_cycle;
    uint32_t response;
    FrameTraffic* frame;
    // Output plane of the burst, and whether it ends the plane's last row
    int plane;
    bool closes_plane;
  };
  // Where a read lies: plane 0 to 2 are the sources, 3 and 4 the meshes
  struct ReadPlace {
    size_t plane = 0;
    uint32_t row = 0;
    uint32_t column = 0;
  };

  bool chance(double probability);
  uint32_t latency();
  uint32_t match_error(bool write, uint32_t address, uint32_t bytes);
  void check_address(const AxiSample& s, bool write, uint64_t cycle);
  // Records a read in its frame's traffic and checks its window
  void account_read(uint32_t address, uint32_t bytes, uint64_t cycle, ReadBurst& burst);
  // The frame of an AR or AW whose address satisfies inside: the frame on the
  // port, or the next one queued, which then takes over the port
  FrameTraffic* frame_of(const char* channel, uint32_t address, const std::function<bool(const FrameLayout&)>& inside,
                         uint64_t cycle);
  // Frames in launch order: the oldest, then the queued ones
  std::vector<FrameTraffic*> open_frames() const;
  // Whether an address lies in a read window or an output row of a frame queued
  // after the one on the port
  bool in_next_frame(uint32_t address, bool write) const;
  // Plane and row of a read address, in the current or a queued frame
  std::string read_place(uint32_t address) const;
  // The read bursts open before the edge of the last clock
  std::string reads_before_edge() const;
  void accept_aw(const AxiSample& s, uint64_t cycle);
  void accept_w(const AxiSample& s, uint64_t cycle);
  void retire_writes(uint64_t cycle);
  void store_beat(const WriteBurst& burst, uint32_t index, const WriteBeat& beat);
  void check_stable(const AxiSample& s, uint64_t cycle);
  void check_address_stable(const char* channel, const AddressBeat& previous, const AddressBeat& now, uint64_t cycle);
  bool write_data_ahead(const AxiSample& s) const;
  void choose_read_beat(uint64_t cycle);

  TbMemory& memory_;
  Failures& failures_;
  tmk::Random random_;
  MemoryTiming timing_;
  AxiDrive drive_;
  bool in_reset_ = true;
  bool hold_ar_ = false;
  bool hold_r_ = false;
  bool hold_b_ = false;
  bool hold_aw_ = false;
  bool hold_w_ = false;
  HoldPattern aw_pattern_;
  HoldPattern w_pattern_;
  HoldPattern b_pattern_;
  PlaneHold plane_hold_;
  // The port before this edge's handshakes, kept for end_frame
  uint64_t writes_open_before_ = 0;
  uint64_t w_beats_waiting_before_ = 0;
  uint64_t reads_open_before_ = 0;
  bool aw_valid_before_ = false;
  bool w_valid_before_ = false;
  bool ar_valid_before_ = false;
  uint64_t clock_cycle_ = 0;
  // The read burst whose last beat was taken on the last edge, if any
  ReadBurst completed_burst_;
  bool completed_on_edge_ = false;

  std::unique_ptr<FrameTraffic> current_;
  std::deque<std::unique_ptr<FrameTraffic>> queued_;
  FrameTraffic* active_ = nullptr;
  std::vector<std::unique_ptr<FrameTraffic>> finished_;
  std::vector<uint32_t> watch_list_;
  std::vector<ErrorRule> errors_;
  uint64_t reads_since_arm_ = 0;
  uint64_t writes_since_arm_ = 0;

  std::map<uint32_t, ReadBurst> reads_;  // by ID
  int read_active_ = -1;                 // ID whose beat is on R
  uint64_t read_order_ = 0;
  std::deque<WriteBurst> write_address_;  // AW accepted, data not complete
  std::deque<WriteBeat> write_data_;      // W beats not yet matched to an AW
  uint32_t write_beats_done_ = 0;         // beats of the head AW already stored
  std::deque<Response> responses_;

  AxiCover cover_;
  int last_read_id_ = -1;
  AxiSample previous_;
  bool previous_valid_ = false;
  uint64_t total_reads_ = 0;
  uint64_t total_writes_ = 0;
  uint64_t last_activity_ = 0;
  uint64_t last_w_cycle_ = 0;
  // Cycle in which the AWVALID now up rose
  uint64_t aw_rise_cycle_ = 0;
  // Cycles of the AW handshakes and of the WLAST handshakes of the write
  // bursts not yet answered on B, oldest first, for the memory model's own
  // check of the AXI4 order of B responses
  std::deque<uint64_t> aw_cycles_;
  std::deque<uint64_t> wlast_cycles_;
};

}  // namespace tb
