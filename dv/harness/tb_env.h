// Verilator clocking, APB driver and frame bookkeeping of the top-level harness
#pragma once

#include <cstdint>
#include <functional>
#include <memory>
#include <string>
#include <vector>

#include "tb_axi.h"
#include "tb_util.h"

class Vtmk_tb;
class VerilatedContext;

namespace tb {

// Interrupt status bits
constexpr uint32_t kIntDone = 1u << 0;
constexpr uint32_t kIntError = 1u << 1;
constexpr uint32_t kIntOverrun = 1u << 2;

// STATUS bits
constexpr uint32_t kStatusBusy = 1u << 0;
constexpr uint32_t kStatusAborting = 1u << 1;
constexpr uint32_t kStatusPending = 1u << 2;
constexpr uint32_t kStatusIdle = 1u << 3;
constexpr uint32_t kStatusHold = 1u << 4;

// CTRL bits
constexpr uint32_t kCtrlStart = 1u << 0;
constexpr uint32_t kCtrlAbort = 1u << 1;

struct Record {
  uint32_t seq = 0;
  uint32_t cause = 0;
  uint32_t config_errors = 0;
  uint32_t cycles = 0;
  uint32_t read_bursts = 0;
  uint32_t write_bursts = 0;
  uint32_t miss_left = 0;
  uint32_t miss_right = 0;
  uint32_t invalid = 0;
};

// Facts of a frame that passed its checks, for the functional cover points
struct FrameFacts {
  int levels = 0;
  bool lr = false;
  bool median = false;
  bool refine_at_zero = false;
  bool refine_at_top = false;
  bool left_edge_win = false;
  bool gray_uniform = false;
  bool outside = false;
  bool outside_invalid = false;
  bool unique_tie_fail = false;
  bool margin_fail_ratio_pass = false;
  bool disparity_page_split = false;
  bool confidence_page_split = false;
  int search_offset = 0;
};

// New AR and AW requests after the events that stop them. For an event in
// cycle 0 the specification (Frame sequence, Errors and abort) allows a new
// request up to the cycle given here, and none after it until a frame is
// launched again.
struct RequestStop {
  enum Kind { kReadError, kWriteError, kAbort, kKinds };
  static constexpr const char* kNames[kKinds] = {"R error", "B error", "ABORT"};
  static constexpr uint64_t kLastRequest[kKinds] = {3, 2, 1};

  uint64_t events[kKinds] = {0, 0, 0};
  // Latest new request seen after an event of each kind, in cycles from the event
  int64_t latest[kKinds] = {-1, -1, -1};

  // Events that met no earlier event since the last point a launch could
  // follow, so that they are the ones that stop the requests, with the read
  // bursts outstanding at the memory in their cycle
  struct Opening {
    Kind kind;
    uint64_t cycle;
    size_t reads;
  };
  std::vector<Opening> openings;
};

class Env {
 public:
  Env(int argc, char** argv, uint64_t seed);
  ~Env();

  Failures failures;
  TbMemory memory;
  AxiMemory axi;
  // A rising irq_o closes the memory model's current frame, close_delay cycles
  // later when that is nonzero, so that the next frame's first requests come
  // before the close
  bool split_on_irq = true;
  uint32_t close_delay = 0;

  uint64_t cycle() const { return cycle_; }
  bool irq() const;
  bool in_reset() const { return !reset_n_; }

  // One clock period with the current inputs
  void tick();
  void run(uint64_t cycles);

  // rst_ni low for some cycles, optionally with the interconnect port. It is
  // released so that the next tick is the first cycle after reset.
  void reset(uint32_t cycles, bool with_port);
  void assert_reset(bool with_port);
  void release_reset();

  // Blocking APB accesses, starting in the next cycle
  uint32_t read(uint32_t offset, bool* slverr = nullptr);
  void write(uint32_t offset, uint32_t value, uint32_t strobes = 0xF, bool* slverr = nullptr);

  // Ticks until the condition holds. A time-out fails with the state of the queues.
  bool wait(const std::function<bool()>& until, uint64_t limit, const std::string& what);
  // Ticks until STATUS shows every bit of mask set (or clear), polling
  bool wait_status(uint32_t mask, bool set, uint64_t limit, const std::string& what);

  // Waits for irq_o, clears INT_STATUS and returns the value that was read. A
  // rising irq_o also closes the memory model's current frame.
  bool wait_interrupt(uint64_t limit, uint32_t& int_status);
  Record read_record(int index);
  uint64_t last_irq_rise() const { return irq_rise_cycle_; }

  // Samples the frame cover points of tmk_tb_cover
  void cover_frame(const FrameFacts& facts);

  const RequestStop& request_stop() const { return request_stop_; }

  // Stops a test that cannot continue; the state of the queues is printed
  void hang(const std::string& what);
  bool sva_failed() const;

 private:
  uint32_t access(bool write, uint32_t offset, uint32_t value, uint32_t strobes, bool* slverr);
  void watch_requests(const AxiSample& s, const AxiDrive& d, bool irq_rise);

  struct StopEvent {
    RequestStop::Kind kind;
    uint64_t cycle;
    bool reported;
  };

  std::unique_ptr<VerilatedContext> context_;
  std::unique_ptr<Vtmk_tb> top_;
  uint64_t cycle_ = 0;
  bool reset_n_ = false;
  bool port_in_reset_ = false;
  bool previous_irq_ = false;
  uint64_t irq_rise_cycle_ = 0;
  bool close_pending_ = false;
  uint64_t close_at_ = 0;
  bool apb_ready_ = false;
  bool apb_error_ = false;
  uint32_t apb_data_ = 0;
  bool sva_reported_ = false;
  bool in_hang_ = false;
  // Events since the last launch could have happened, and the request channels of the last sample
  std::vector<StopEvent> stop_events_;
  RequestStop request_stop_;
  bool ar_held_ = false;
  bool aw_held_ = false;
};

}  // namespace tb
