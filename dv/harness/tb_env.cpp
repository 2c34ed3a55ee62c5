// Verilator clocking, APB driver and frame bookkeeping of the top-level harness
#include "tb_env.h"

#include <algorithm>
#include <cstdio>

#include "Vtmk_tb.h"
#include "Vtmk_tb__Dpi.h"
#include "svdpi.h"
#include "verilated.h"

namespace tb {

namespace {

constexpr uint32_t kApbWaitLimit = 0;
constexpr uint32_t kApbGiveUp = 64;
constexpr uint64_t kQuietLimit = 100000;

}  // namespace

Env::Env(int argc, char** argv, uint64_t seed)
    : memory(seed), axi(memory, failures, seed), context_(std::make_unique<VerilatedContext>()) {
  context_->commandArgs(argc, argv);
  context_->randReset(2);
  // Verilator picks a seed of its own for 0
  context_->randSeed(static_cast<int>(seed & 0x7FFFFFFF) ? static_cast<int>(seed & 0x7FFFFFFF) : 1);
  context_->fatalOnError(false);
  context_->assertOn(true);
  top_ = std::make_unique<Vtmk_tb>(context_.get(), "tb");
  top_->clk_i = 0;
  top_->rst_ni = 1;
  top_->psel_i = 0;
  top_->penable_i = 0;
  top_->eval();
  axi.port_reset(true);
  port_in_reset_ = true;
}

Env::~Env() { top_->final(); }

bool Env::irq() const { return top_->irq_o; }

bool Env::sva_failed() const { return context_->gotError(); }

void Env::tick() {
  const AxiDrive& d = axi.drive();
  top_->clk_i = 0;
  top_->rst_ni = reset_n_;
  top_->ar_ready_i = d.ar_ready;
  top_->aw_ready_i = d.aw_ready;
  top_->w_ready_i = d.w_ready;
  top_->b_valid_i = d.b_valid;
  top_->b_id_i = d.b_id;
  top_->b_resp_i = d.b_resp;
  top_->r_valid_i = d.r_valid;
  top_->r_id_i = d.r_id;
  top_->r_resp_i = d.r_resp;
  top_->r_last_i = d.r_last;
  for (int i = 0; i < 4; ++i) {
    top_->r_data_i[i] = d.r_data[i];
  }
  top_->eval();
  context_->timeInc(1);

  // Sample before the rising edge
  AxiSample s;
  s.reset_n = reset_n_;
  s.aw.valid = top_->aw_valid_o;
  s.aw.ready = d.aw_ready;
  s.aw.id = top_->aw_id_o;
  s.aw.addr = top_->aw_addr_o;
  s.aw.len = top_->aw_len_o;
  s.aw.size = top_->aw_size_o;
  s.aw.burst = top_->aw_burst_o;
  s.aw.lock = top_->aw_lock_o;
  s.aw.cache = top_->aw_cache_o;
  s.aw.prot = top_->aw_prot_o;
  s.aw.qos = top_->aw_qos_o;
  s.aw.region = top_->aw_region_o;
  s.w_valid = top_->w_valid_o;
  s.w_ready = d.w_ready;
  s.w_last = top_->w_last_o;
  for (int i = 0; i < 4; ++i) {
    s.w_data[i] = top_->w_data_o[i];
  }
  s.w_strb = top_->w_strb_o;
  s.b_valid = d.b_valid;
  s.b_ready = top_->b_ready_o;
  s.ar.valid = top_->ar_valid_o;
  s.ar.ready = d.ar_ready;
  s.ar.id = top_->ar_id_o;
  s.ar.addr = top_->ar_addr_o;
  s.ar.len = top_->ar_len_o;
  s.ar.size = top_->ar_size_o;
  s.ar.burst = top_->ar_burst_o;
  s.ar.lock = top_->ar_lock_o;
  s.ar.cache = top_->ar_cache_o;
  s.ar.prot = top_->ar_prot_o;
  s.ar.qos = top_->ar_qos_o;
  s.ar.region = top_->ar_region_o;
  s.r_valid = d.r_valid;
  s.r_ready = top_->r_ready_o;
  apb_ready_ = top_->pready_o;
  apb_error_ = top_->pslverr_o;
  apb_data_ = top_->prdata_o;
  bool irq_now = top_->irq_o;

  if (!reset_n_ && (apb_ready_ || irq_now)) {
    failures.fail(cycle_, format("reset: PREADY %d irq_o %d while rst_ni is low", apb_ready_, irq_now));
  }
  watch_requests(s, d, reset_n_ && irq_now && !previous_irq_);
  axi.clock(s, cycle_);
  if (reset_n_ && irq_now && !previous_irq_) {
    irq_rise_cycle_ = cycle_;
    if (split_on_irq && close_delay == 0) {
      axi.end_frame();
    } else if (split_on_irq) {
      close_pending_ = true;
      close_at_ = cycle_ + close_delay;
    }
  }
  if (close_pending_ && cycle_ >= close_at_) {
    close_pending_ = false;
    axi.end_frame();
  }
  previous_irq_ = reset_n_ && irq_now;

  top_->clk_i = 1;
  top_->eval();
  context_->timeInc(1);
  ++cycle_;

  if (context_->gotError() && !sva_reported_) {
    sva_reported_ = true;
    failures.fail(cycle_, "an SVA assertion of the design or the testbench failed (message above)");
  }
}

void Env::run(uint64_t cycles) {
  for (uint64_t i = 0; i < cycles; ++i) {
    tick();
  }
}

void Env::assert_reset(bool with_port) {
  reset_n_ = false;
  top_->rst_ni = 0;
  top_->psel_i = 0;
  top_->penable_i = 0;
  top_->eval();
  if (with_port) {
    axi.port_reset(true);
    port_in_reset_ = true;
  }
}

void Env::release_reset() {
  reset_n_ = true;
  if (port_in_reset_) {
    axi.port_reset(false);
    port_in_reset_ = false;
  }
}

void Env::reset(uint32_t cycles, bool with_port) {
  assert_reset(with_port);
  run(cycles);
  release_reset();
}

// STATUS.IDLE promises that nothing is in flight, so every read that shows it
// is checked against the port
uint32_t Env::read(uint32_t offset, bool* slverr) {
  uint32_t value = access(false, offset, 0, 0, slverr);
  if (offset == tmk::reg::kStatus && (value & kStatusIdle) && reset_n_ && !axi.port_idle()) {
    failures.fail(cycle_, format("STATUS 0x%02x shows IDLE while a transfer is in flight at the port\n%s", value,
                                 axi.dump().c_str()));
  }
  // No frame is running or aborting, so the next request may come from a launch
  if (offset == tmk::reg::kStatus && reset_n_ && !(value & kStatusBusy)) {
    stop_events_.clear();
  }
  return value;
}

void Env::write(uint32_t offset, uint32_t value, uint32_t strobes, bool* slverr) {
  access(true, offset, value, strobes, slverr);
}

// One APB transfer: setup, access until PREADY, then idle
uint32_t Env::access(bool write, uint32_t offset, uint32_t value, uint32_t strobes, bool* slverr) {
  const char* kind = write ? "write" : "read";
  top_->paddr_i = offset;
  top_->pwrite_i = write;
  top_->pwdata_i = value;
  top_->pstrb_i = strobes;
  top_->psel_i = 1;
  top_->penable_i = 0;
  tick();
  top_->penable_i = 1;
  uint32_t waits = 0;
  for (;;) {
    tick();
    if (apb_ready_) {
      break;
    }
    if (++waits > kApbGiveUp) {
      top_->psel_i = 0;
      top_->penable_i = 0;
      failures.fail(cycle_, format("APB: %s of 0x%03x got no PREADY in %u cycles", kind, offset, kApbGiveUp));
      return 0;
    }
  }
  top_->psel_i = 0;
  top_->penable_i = 0;
  top_->pwrite_i = 0;
  if (waits > kApbWaitLimit) {
    failures.fail(cycle_, format("APB: %s of 0x%03x took %u wait states", kind, offset, waits));
  }
  if (slverr) {
    *slverr = apb_error_;
  } else if (apb_error_) {
    failures.fail(cycle_, format("APB: %s of 0x%03x answered PSLVERR", kind, offset));
  }
  return apb_data_;
}

// Checks every new AR and AW request against the events that stop them. The
// window of an event closes at a reset, at the rise of irq_o or at a STATUS
// read without BUSY, because a launch can follow each of them. An ABORT counts
// only while the memory model has a frame, since an ABORT while idle stops
// nothing and a later START launches without an interrupt in between.
void Env::watch_requests(const AxiSample& s, const AxiDrive& d, bool irq_rise) {
  if (!reset_n_ || irq_rise) {
    stop_events_.clear();
  }
  if (!reset_n_) {
    ar_held_ = false;
    aw_held_ = false;
    return;
  }

  // Events of this cycle
  auto add = [this](RequestStop::Kind kind) {
    if (stop_events_.empty()) {
      request_stop_.openings.push_back({kind, cycle_, axi.reads_outstanding()});
    }
    stop_events_.push_back({kind, cycle_, false});
    ++request_stop_.events[kind];
  };
  if (d.r_valid && s.r_ready && d.r_resp != 0) {
    add(RequestStop::kReadError);
  }
  if (d.b_valid && s.b_ready && d.b_resp != 0) {
    add(RequestStop::kWriteError);
  }
  bool abort_write = top_->psel_i && top_->penable_i && top_->pwrite_i && apb_ready_ &&
                     top_->paddr_i == tmk::reg::kCtrl && (top_->pwdata_i & kCtrlAbort) && (top_->pstrb_i & 1);
  if (abort_write && axi.has_current()) {
    add(RequestStop::kAbort);
  }

  // A new request is high now and was low, or was handshaken, in the cycle before
  bool new_ar = s.ar.valid && !ar_held_;
  bool new_aw = s.aw.valid && !aw_held_;
  ar_held_ = s.ar.valid && !s.ar.ready;
  aw_held_ = s.aw.valid && !s.aw.ready;
  if (!new_ar && !new_aw) {
    return;
  }
  const char* what = new_ar && new_aw ? "new ARVALID and AWVALID" : new_ar ? "new ARVALID" : "new AWVALID";
  for (StopEvent& event : stop_events_) {
    uint64_t delay = cycle_ - event.cycle;
    int64_t& latest = request_stop_.latest[event.kind];
    latest = std::max(latest, static_cast<int64_t>(delay));
    if (delay > RequestStop::kLastRequest[event.kind] && !event.reported) {
      event.reported = true;
      failures.fail(cycle_, format("%s at event + %llu (%s handshaken in cycle %llu), past the specification's last "
                                   "new request at event + %llu",
                                   what, static_cast<unsigned long long>(delay), RequestStop::kNames[event.kind],
                                   static_cast<unsigned long long>(event.cycle),
                                   static_cast<unsigned long long>(RequestStop::kLastRequest[event.kind])));
    }
  }
}

void Env::cover_frame(const FrameFacts& facts) {
  svScope scope = svGetScopeFromName("tb.tmk_tb.u_cover");
  if (!scope) {
    failures.fail(cycle_, "cover: scope tb.tmk_tb.u_cover of the cover module not found");
    return;
  }
  svSetScope(scope);
  tmk_cover_frame(facts.levels, facts.lr, facts.median, facts.refine_at_zero, facts.refine_at_top, facts.left_edge_win,
                  facts.gray_uniform, facts.outside, facts.outside_invalid, facts.unique_tie_fail,
                  facts.margin_fail_ratio_pass, facts.disparity_page_split, facts.confidence_page_split,
                  facts.search_offset);
}

void Env::hang(const std::string& what) {
  failures.fail(cycle_, "WATCHDOG " + what);
  std::printf("%s", axi.dump().c_str());
  if (!in_hang_ && reset_n_) {
    in_hang_ = true;
    uint32_t status = read(tmk::reg::kStatus);
    uint32_t interrupts = read(tmk::reg::kIntStatus);
    uint32_t records = read(tmk::reg::kRecAck);
    uint32_t sequence = read(tmk::reg::kSeq);
    std::printf("  block: STATUS 0x%02x INT_STATUS 0x%x REC_ACK 0x%x SEQ %u irq_o %d\n", status, interrupts, records,
                sequence, irq());
    in_hang_ = false;
  }
}

bool Env::wait(const std::function<bool()>& until, uint64_t limit, const std::string& what) {
  uint64_t start = cycle_;
  while (!until()) {
    if (cycle_ - start >= limit) {
      hang(format("%s not reached in %llu cycles", what.c_str(), static_cast<unsigned long long>(limit)));
      return false;
    }
    // A frame with work outstanding never goes this long without an AXI handshake
    if (axi.has_current() && cycle_ - std::max(start, axi.last_activity()) >= kQuietLimit) {
      hang(format("%s: no AXI handshake for %llu cycles", what.c_str(), static_cast<unsigned long long>(kQuietLimit)));
      return false;
    }
    tick();
  }
  return true;
}

bool Env::wait_status(uint32_t mask, bool set, uint64_t limit, const std::string& what) {
  uint64_t start = cycle_;
  for (;;) {
    uint32_t status = read(tmk::reg::kStatus);
    if (set ? (status & mask) == mask : (status & mask) == 0) {
      return true;
    }
    if (cycle_ - start >= limit) {
      hang(format("%s not reached in %llu cycles (STATUS 0x%02x)", what.c_str(), static_cast<unsigned long long>(limit),
                  status));
      return false;
    }
    run(16);
  }
}

bool Env::wait_interrupt(uint64_t limit, uint32_t& int_status) {
  if (!wait([this] { return irq(); }, limit, "irq_o")) {
    return false;
  }
  int_status = read(tmk::reg::kIntStatus);
  write(tmk::reg::kIntStatus, int_status);
  return !close_pending_ || wait([this] { return !close_pending_; }, close_delay + 1, "the close of the ended frame");
}

Record Env::read_record(int index) {
  uint32_t base = index ? tmk::reg::kRecord1 : tmk::reg::kRecord0;
  Record r;
  r.seq = read(base + 0x00);
  r.cause = read(base + 0x04);
  r.config_errors = read(base + 0x08);
  r.cycles = read(base + 0x0C);
  r.read_bursts = read(base + 0x10);
  r.write_bursts = read(base + 0x14);
  r.miss_left = read(base + 0x18);
  r.miss_right = read(base + 0x1C);
  r.invalid = read(base + 0x20);
  return r;
}

}  // namespace tb
