// AXI4 memory model and port checkers of the top-level harness
#include "tb_axi.h"

#include <algorithm>
#include <sstream>

namespace tb {

namespace {

constexpr uint32_t kBeatBytes = 16;
constexpr uint32_t kLineBytes = 64;
constexpr uint32_t kPageBytes = 4096;

uint32_t roundup64(uint32_t value) { return (value + 63u) & ~63u; }

// Whether a write burst at row and column of a plane ends its last row
bool closes_plane_at(const PlaneWindow& plane, uint32_t row, uint32_t column, uint32_t bytes) {
  return row + 1 == plane.rows && column + bytes == plane.row_bytes;
}

// Output plane of a write burst (0 disparity, 1 confidence, -1 neither), and
// whether the burst ends the plane's last row
int output_plane(const FrameLayout& layout, uint32_t address, uint32_t bytes, bool& closes_plane) {
  const PlaneWindow* planes[2] = {&layout.disparity, &layout.confidence};
  closes_plane = false;
  for (int plane = 0; plane < 2; ++plane) {
    uint32_t row = 0;
    uint32_t column = 0;
    if (planes[plane]->contains(address, bytes, row, column)) {
      closes_plane = closes_plane_at(*planes[plane], row, column, bytes);
      return plane;
    }
  }
  return -1;
}

}  // namespace

// ---------------------------------------------------------------------------
// Memory
// ---------------------------------------------------------------------------

uint8_t TbMemory::read_byte(uint32_t address) const {
  auto page = pages_.find(address / kPageBytes);
  uint32_t offset = address % kPageBytes;
  if (page != pages_.end() && page->second.written[offset]) {
    return page->second.bytes[offset];
  }
  return static_cast<uint8_t>(tmk::mix64(seed_ ^ (static_cast<uint64_t>(address) * 0x9E3779B97F4A7C15ull)) >> 56);
}

void TbMemory::write_byte(uint32_t address, uint8_t value) {
  Page& page = pages_[address / kPageBytes];
  if (page.bytes.empty()) {
    page.bytes.assign(kPageBytes, 0);
    page.written.assign(kPageBytes, 0);
  }
  page.bytes[address % kPageBytes] = value;
  page.written[address % kPageBytes] = 1;
}

void TbMemory::write_block(uint32_t address, const uint8_t* data, size_t size) {
  for (size_t i = 0; i < size; ++i) {
    write_byte(address + static_cast<uint32_t>(i), data[i]);
  }
}

// ---------------------------------------------------------------------------
// Layout
// ---------------------------------------------------------------------------

bool PlaneWindow::contains(uint32_t address, uint32_t size, uint32_t& row, uint32_t& column) const {
  uint32_t offset = address - base;
  if (stride == 0) {
    row = 0;
    column = offset;
  } else {
    row = offset / stride;
    column = offset % stride;
  }
  return row < rows && static_cast<uint64_t>(column) + size <= row_bytes;
}

FrameLayout layout_of(const tmk::Config& c) {
  FrameLayout layout;
  uint32_t line_bytes = roundup64(c.width);
  uint32_t mesh_bytes = (c.width / 2 + 8 + 15) / 16 * kBeatBytes;
  uint32_t mesh_rows = c.height / 16 + 1;
  layout.sources.push_back({"left luma", c.src_ly_base, c.src_ly_stride, c.height, line_bytes});
  layout.sources.push_back({"left chroma", c.src_luv_base, c.src_luv_stride, c.height / 2, line_bytes});
  layout.sources.push_back({"right luma", c.src_ry_base, c.src_ry_stride, c.height, line_bytes});
  layout.meshes.push_back({"left mesh", c.mesh_l_base, c.mesh_l_stride, mesh_rows, mesh_bytes});
  layout.meshes.push_back({"right mesh", c.mesh_r_base, c.mesh_r_stride, mesh_rows, mesh_bytes});
  layout.disparity = {"disparity", c.out_disp_base, c.out_disp_stride, c.height, 2 * c.width};
  layout.confidence = {"confidence", c.out_conf_base, c.out_conf_stride, c.height, c.width};
  return layout;
}

bool layouts_overlap(const FrameLayout& a, const FrameLayout& b) {
  auto windows = [](const FrameLayout& layout) {
    std::vector<const PlaneWindow*> list = {&layout.disparity, &layout.confidence};
    for (const PlaneWindow& window : layout.sources) {
      list.push_back(&window);
    }
    for (const PlaneWindow& window : layout.meshes) {
      list.push_back(&window);
    }
    return list;
  };
  auto extent = [](const PlaneWindow& window, uint64_t& low, uint64_t& high) {
    low = window.base;
    high = low + static_cast<uint64_t>(window.rows - 1) * window.stride + window.row_bytes;
  };
  for (const PlaneWindow* first : windows(a)) {
    for (const PlaneWindow* second : windows(b)) {
      uint64_t first_low = 0, first_high = 0, second_low = 0, second_high = 0;
      extent(*first, first_low, first_high);
      extent(*second, second_low, second_high);
      if (first_low < second_high && second_low < first_high) {
        return true;
      }
    }
  }
  return false;
}

// ---------------------------------------------------------------------------
// AXI memory
// ---------------------------------------------------------------------------

AxiMemory::AxiMemory(TbMemory& memory, Failures& failures, uint64_t seed)
    : memory_(memory), failures_(failures), random_(tmk::mix64(seed + 0x51ED)) {}

bool AxiMemory::chance(double probability) {
  if (probability <= 0.0) {
    return false;
  }
  return random_.uniform() < probability;
}

uint32_t AxiMemory::latency() {
  switch (timing_.mode) {
    case MemoryTiming::Mode::kIdeal:
      return 1;
    case MemoryTiming::Mode::kFixed:
      return 100;
    case MemoryTiming::Mode::kRandom:
      break;
  }
  return static_cast<uint32_t>(random_.range(timing_.latency_min, timing_.latency_max));
}

void AxiMemory::queue_frame(const tmk::Config& config) {
  auto frame = std::make_unique<FrameTraffic>();
  frame->layout = layout_of(config);
  frame->disparity_count.assign(static_cast<size_t>(frame->layout.disparity.rows) * frame->layout.disparity.row_bytes, 0);
  frame->confidence_count.assign(static_cast<size_t>(frame->layout.confidence.rows) * frame->layout.confidence.row_bytes, 0);
  for (size_t mesh = 0; mesh < 2; ++mesh) {
    const PlaneWindow& window = frame->layout.meshes[mesh];
    frame->mesh_beats_read[mesh].assign(static_cast<size_t>(window.rows) * (window.row_bytes / kBeatBytes), 0);
  }
  std::vector<FrameTraffic*> open = open_frames();
  if (!open.empty() && layouts_overlap(open.back()->layout, frame->layout)) {
    failures_.fail(clock_cycle_, "harness: a queued frame shares addresses with the frame before it, so its traffic "
                                 "cannot be told apart");
  }
  if (!current_) {
    current_ = std::move(frame);
    active_ = current_.get();
  } else {
    queued_.push_back(std::move(frame));
  }
}

void AxiMemory::end_frame() {
  if (current_) {
    FrameTraffic& frame = *current_;
    frame.ended = true;
    frame.writes_open_at_end = writes_open_before_;
    frame.w_beats_waiting_at_end = w_beats_waiting_before_;
    frame.reads_open_at_end = reads_open_before_;
    if (reads_open_before_ != 0 || ar_valid_before_) {
      frame.reads_at_end = reads_before_edge();
    }
    frame.aw_valid_at_end = aw_valid_before_;
    frame.w_valid_at_end = w_valid_before_;
    frame.ar_valid_at_end = ar_valid_before_;
    frame.next_queued_at_end = !queued_.empty();
    bool on_port = active_ == current_.get();
    finished_.push_back(std::move(current_));
    current_.reset();
    if (!queued_.empty()) {
      current_ = std::move(queued_.front());
      queued_.pop_front();
    }
    if (on_port) {
      active_ = current_.get();
    }
  }
}

void AxiMemory::forget_frames() {
  current_.reset();
  queued_.clear();
  active_ = nullptr;
  // Transactions still held are not counted to any frame
  for (auto& entry : reads_) {
    entry.second.frame = nullptr;
  }
  completed_burst_.frame = nullptr;
  for (WriteBurst& burst : write_address_) {
    burst.frame = nullptr;
  }
  for (Response& response : responses_) {
    response.frame = nullptr;
  }
}

std::vector<FrameTraffic*> AxiMemory::open_frames() const {
  std::vector<FrameTraffic*> frames;
  if (current_) {
    frames.push_back(current_.get());
  }
  for (const auto& frame : queued_) {
    frames.push_back(frame.get());
  }
  return frames;
}

// A frame launches only once the frame before it has ended, and a frame ends
// only when no read, no write and no W beat of it is outstanding. So the first
// request of the next frame must find nothing of the frame before it open,
// whether or not irq_o has risen yet.
FrameTraffic* AxiMemory::frame_of(const char* channel, uint32_t address,
                                  const std::function<bool(const FrameLayout&)>& inside, uint64_t cycle) {
  if (active_ && inside(active_->layout)) {
    return active_;
  }
  std::vector<FrameTraffic*> frames = open_frames();
  size_t position = std::find(frames.begin(), frames.end(), active_) - frames.begin();
  for (size_t later = position + 1; later < frames.size(); ++later) {
    if (!inside(frames[later]->layout)) {
      continue;
    }
    if (later != position + 1) {
      failures_.fail(cycle, format("%s: 0x%08x belongs to a frame queued two launches ahead", channel, address));
      return nullptr;
    }
    size_t writes = write_address_.size() + responses_.size();
    if (!reads_.empty() || writes != 0 || !write_data_.empty()) {
      failures_.fail(cycle, format("%s: first request of the next frame (0x%08x) while the frame before it has %zu "
                                   "reads and %zu writes outstanding and %zu W beats waiting for an AW",
                                   channel, address, reads_.size(), writes, write_data_.size()));
    }
    FrameTraffic* next = frames[later];
    next->requested_before_close = active_ == current_.get();
    active_ = next;
    return next;
  }
  return nullptr;
}

bool AxiMemory::in_next_frame(uint32_t address, bool write) const {
  std::vector<FrameTraffic*> frames = open_frames();
  size_t position = std::find(frames.begin(), frames.end(), active_) - frames.begin();
  uint32_t row = 0;
  uint32_t column = 0;
  for (size_t later = position + 1; later < frames.size(); ++later) {
    const FrameLayout& layout = frames[later]->layout;
    std::vector<const PlaneWindow*> windows;
    if (write) {
      windows = {&layout.disparity, &layout.confidence};
    } else {
      for (const PlaneWindow& window : layout.sources) {
        windows.push_back(&window);
      }
      for (const PlaneWindow& window : layout.meshes) {
        windows.push_back(&window);
      }
    }
    for (const PlaneWindow* window : windows) {
      if (window->contains(address, kBeatBytes, row, column)) {
        return true;
      }
    }
  }
  return false;
}

void AxiMemory::arm_error(const ErrorRule& rule) {
  errors_.push_back(rule);
  reads_since_arm_ = 0;
  writes_since_arm_ = 0;
}

bool AxiMemory::set_hold_pattern(const std::string& channel, uint32_t low, uint32_t high) {
  HoldPattern* pattern = channel == "aw" ? &aw_pattern_ : channel == "w" ? &w_pattern_ : channel == "b" ? &b_pattern_ : nullptr;
  if (!pattern || low == 0 || high == 0) {
    return false;
  }
  pattern->low = low;
  pattern->high = high;
  pattern->phase = static_cast<uint32_t>(random_.range(0, static_cast<int64_t>(low + high) - 1));
  return true;
}

bool AxiMemory::has_hold_pattern(const std::string& channel) const {
  return channel == "aw" ? aw_pattern_.active() : channel == "w" ? w_pattern_.active() : b_pattern_.active();
}

bool AxiMemory::all_errors_fired() const {
  for (const ErrorRule& rule : errors_) {
    if (!rule.fired) {
      return false;
    }
  }
  return true;
}

uint32_t AxiMemory::match_error(bool write, uint32_t address, uint32_t bytes) {
  uint64_t index = write ? writes_since_arm_++ : reads_since_arm_++;
  uint32_t response = 0;
  for (ErrorRule& rule : errors_) {
    if (rule.fired || rule.write != write || rule.last_of_frame) {
      continue;
    }
    bool hit = rule.by_address ? (static_cast<uint64_t>(address) < rule.high && static_cast<uint64_t>(address) + bytes > rule.low)
                               : index == rule.burst_index;
    if (hit && response == 0) {
      rule.fired = true;
      response = rule.response;
    }
  }
  return response;
}

void AxiMemory::port_reset(bool asserted) {
  if (asserted) {
    reads_.clear();
    read_active_ = -1;
    last_read_id_ = -1;
    completed_on_edge_ = false;
    write_address_.clear();
    write_data_.clear();
    write_beats_done_ = 0;
    responses_.clear();
    aw_cycles_.clear();
    wlast_cycles_.clear();
    drive_ = AxiDrive();
    in_reset_ = true;
  } else if (in_reset_) {
    in_reset_ = false;
    // Every READY is high in the first cycle after reset
    drive_.ar_ready = true;
    drive_.aw_ready = !timing_.aw_after_w;
    drive_.w_ready = true;
  }
  previous_valid_ = false;
}

bool AxiMemory::fail_outstanding_read(uint32_t response) {
  ReadBurst* chosen = nullptr;
  for (auto& entry : reads_) {
    ReadBurst& burst = entry.second;
    if (burst.sent < burst.beats && (!chosen || (chosen->sent > 0 && burst.sent == 0))) {
      chosen = &burst;
    }
  }
  if (!chosen) {
    return false;
  }
  chosen->response = response;
  ++cover_.error_responses;
  return true;
}

bool AxiMemory::fail_outstanding_write(uint32_t response) {
  uint32_t* next = !responses_.empty()        ? &responses_.front().response
                   : !write_address_.empty() ? &write_address_.front().response
                                             : nullptr;
  if (!next) {
    return false;
  }
  *next = response;
  ++cover_.error_responses;
  return true;
}

bool AxiMemory::quiet() const {
  return reads_.empty() && write_address_.empty() && write_data_.empty() && responses_.empty() && !drive_.r_valid &&
         !drive_.b_valid;
}

bool AxiMemory::port_idle() const {
  bool valids = previous_valid_ && (previous_.ar.valid || previous_.aw.valid || previous_.w_valid);
  return quiet() && !valids;
}

void AxiMemory::check_address_stable(const char* channel, const AddressBeat& p, const AddressBeat& s, uint64_t cycle) {
  if (!p.valid || p.ready) {
    return;
  }
  if (!s.valid) {
    failures_.fail(cycle, format("%s: %sVALID dropped before %sREADY", channel, channel, channel));
  } else if (s.id != p.id || s.addr != p.addr || s.len != p.len || s.size != p.size || s.burst != p.burst ||
             s.cache != p.cache || s.prot != p.prot || s.lock != p.lock || s.qos != p.qos || s.region != p.region) {
    failures_.fail(cycle, format("%s: payload changed before %sREADY (id %u addr 0x%08x -> id %u addr 0x%08x)", channel,
                                 channel, p.id, p.addr, s.id, s.addr));
  }
}

void AxiMemory::check_stable(const AxiSample& s, uint64_t cycle) {
  const AxiSample& p = previous_;
  check_address_stable("AR", p.ar, s.ar, cycle);
  check_address_stable("AW", p.aw, s.aw, cycle);
  if (p.w_valid && !p.w_ready) {
    if (!s.w_valid) {
      failures_.fail(cycle, "W: WVALID dropped before WREADY");
    } else if (!std::equal(s.w_data, s.w_data + 4, p.w_data) || s.w_strb != p.w_strb || s.w_last != p.w_last) {
      failures_.fail(cycle, "W: payload changed before WREADY");
    }
  }
}

void AxiMemory::check_address(const AxiSample& s, bool write, uint64_t cycle) {
  const char* channel = write ? "AW" : "AR";
  const AddressBeat& beat = write ? s.aw : s.ar;
  uint32_t address = beat.addr;
  uint32_t len = beat.len;
  uint32_t size = beat.size;
  uint32_t burst = beat.burst;
  uint32_t cache = beat.cache;
  uint32_t others = beat.lock | beat.prot | beat.qos | beat.region;
  uint32_t bytes = (len + 1) * kBeatBytes;
  if (burst != 1) {
    failures_.fail(cycle, format("%s: burst type %u, not INCR (addr 0x%08x)", channel, burst, address));
  }
  if (size != 4) {
    failures_.fail(cycle, format("%s: size %u, not 16 bytes (addr 0x%08x)", channel, size, address));
  }
  if (address % kBeatBytes != 0) {
    failures_.fail(cycle, format("%s: address 0x%08x not 16-byte aligned", channel, address));
  }
  if (address % kPageBytes + bytes > kPageBytes) {
    failures_.fail(cycle, format("%s: burst 0x%08x len %u crosses a 4 KB boundary", channel, address, len));
  }
  if (cache != 3 || others != 0) {
    failures_.fail(cycle, format("%s: cache 0x%x and lock/prot/qos/region 0x%x, expected 0x3 and 0", channel, cache, others));
  }
}

void AxiMemory::account_read(uint32_t address, uint32_t bytes, uint64_t cycle, ReadBurst& burst) {
  if (!current_) {
    failures_.fail(cycle, format("AR: read 0x%08x with no frame running", address));
    return;
  }
  ReadPlace place;
  auto inside = [&](const FrameLayout& layout) {
    for (size_t plane = 0; plane < layout.sources.size() + layout.meshes.size(); ++plane) {
      const PlaneWindow& window =
          plane < layout.sources.size() ? layout.sources[plane] : layout.meshes[plane - layout.sources.size()];
      if (window.contains(address, bytes, place.row, place.column)) {
        place.plane = plane;
        return true;
      }
    }
    return false;
  };
  FrameTraffic* frame = frame_of("AR", address, inside, cycle);
  if (!frame) {
    failures_.fail(cycle, format("AR: read 0x%08x of %u bytes lies outside every source and mesh row", address, bytes));
    return;
  }
  burst.frame = frame;
  ++frame->read_bursts;
  if (!frame->any_request) {
    frame->any_request = true;
    frame->first_request_cycle = cycle;
  }
  if (place.plane < frame->layout.sources.size()) {
    if (bytes != kLineBytes || address % kLineBytes != 0) {
      failures_.fail(cycle, format("AR: %s read 0x%08x of %u bytes is not one 64-byte line",
                                   frame->layout.sources[place.plane].name.c_str(), address, bytes));
    }
    if (place.plane == 0) {
      frame->left_luma_rows = std::max(frame->left_luma_rows, place.row + 1);
    }
    // Planes 0 and 1 are the left camera's luma and chroma, plane 2 the right luma
    int camera = place.plane < 2 ? 0 : 1;
    frame->lines_read[camera].insert(address);
    frame->left_lines += camera == 0;
    frame->right_lines += camera == 1;
  } else {
    size_t mesh = place.plane - frame->layout.sources.size();
    uint32_t beats_per_row = frame->layout.meshes[mesh].row_bytes / kBeatBytes;
    ++frame->mesh_bursts;
    for (uint32_t beat = 0; beat < bytes / kBeatBytes; ++beat) {
      frame->mesh_beats_read[mesh][static_cast<size_t>(place.row) * beats_per_row + place.column / kBeatBytes + beat] = 1;
    }
  }
}

std::string AxiMemory::read_place(uint32_t address) const {
  if (!current_) {
    return "no frame";
  }
  std::vector<std::pair<const FrameLayout*, const char*>> layouts;
  for (FrameTraffic* frame : open_frames()) {
    layouts.push_back({&frame->layout, frame == current_.get() ? "" : "next frame's "});
  }
  uint32_t row = 0;
  uint32_t column = 0;
  for (const auto& layout : layouts) {
    std::vector<const PlaneWindow*> windows;
    for (const PlaneWindow& window : layout.first->sources) {
      windows.push_back(&window);
    }
    for (const PlaneWindow& window : layout.first->meshes) {
      windows.push_back(&window);
    }
    for (const PlaneWindow* window : windows) {
      if (window->contains(address, kBeatBytes, row, column)) {
        return format("%s%s row %u", layout.second, window->name.c_str(), row);
      }
    }
  }
  return "outside every plane";
}

std::string AxiMemory::reads_before_edge() const {
  std::vector<const ReadBurst*> open;
  for (const auto& entry : reads_) {
    if (entry.second.issue_cycle < clock_cycle_ && entry.second.frame == current_.get()) {
      open.push_back(&entry.second);
    }
  }
  if (completed_on_edge_ && completed_burst_.frame == current_.get()) {
    open.push_back(&completed_burst_);
  }
  std::string text;
  for (const ReadBurst* burst : open) {
    text += format("%sID %u at 0x%08x (%s), %u of %u beats returned, AR at cycle %llu", text.empty() ? "" : "; ",
                   burst->id, burst->address, read_place(burst->address).c_str(), burst->sent, burst->beats,
                   static_cast<unsigned long long>(burst->issue_cycle));
  }
  if (ar_valid_before_) {
    text += format("%sARVALID up with ID %u at 0x%08x (%s)", text.empty() ? "" : "; ", previous_.ar.id,
                   previous_.ar.addr, read_place(previous_.ar.addr).c_str());
  }
  return text;
}

void AxiMemory::accept_aw(const AxiSample& s, uint64_t cycle) {
  check_address(s, true, cycle);
  if (s.aw.id != 0) {
    failures_.fail(cycle, format("AW: ID %u, writes use ID 0 only", s.aw.id));
  }
  WriteBurst burst;
  burst.address = s.aw.addr;
  burst.beats = s.aw.len + 1;
  burst.response = match_error(true, s.aw.addr, burst.beats * kBeatBytes);
  cover_.error_responses += burst.response != 0;
  ++total_writes_;

  uint32_t bytes = burst.beats * kBeatBytes;
  uint32_t row = 0;
  uint32_t column = 0;
  auto inside = [&](const FrameLayout& layout) {
    return layout.disparity.contains(s.aw.addr, bytes, row, column) ||
           layout.confidence.contains(s.aw.addr, bytes, row, column);
  };
  FrameTraffic* target = current_ ? frame_of("AW", s.aw.addr, inside, cycle) : nullptr;
  if (!current_) {
    failures_.fail(cycle, format("AW: write 0x%08x with no frame running", s.aw.addr));
  } else if (!target) {
    failures_.fail(cycle, format("AW: write 0x%08x len %u is not inside one row of an output plane", s.aw.addr, s.aw.len));
  } else {
    FrameTraffic& frame = *target;
    burst.frame = target;
    ++frame.write_bursts;
    frame.last_aw_rise_cycle = std::max(frame.last_aw_rise_cycle, aw_rise_cycle_);
    if (!frame.any_request) {
      frame.any_request = true;
      frame.first_request_cycle = cycle;
    }
    // A burst that ends on a 4 KB boundary before the row end was split there
    bool page_end = (s.aw.addr + bytes) % kPageBytes == 0;
    if (frame.layout.disparity.contains(s.aw.addr, bytes, row, column)) {
      if (closes_plane_at(frame.layout.disparity, row, column, bytes)) {
        frame.plane_last_aw_cycle[0] = cycle;
      }
      uint64_t position = static_cast<uint64_t>(row) * frame.layout.disparity.row_bytes + column;
      if (position < frame.disparity_reached) {
        failures_.fail(cycle, format("AW: disparity write 0x%08x (row %u byte %u) is behind the raster position", s.aw.addr,
                                     row, column));
      }
      frame.disparity_reached = position + bytes;
      bool split = page_end && column + bytes < frame.layout.disparity.row_bytes;
      frame.disparity_page_splits += split;
      cover_.disparity_page_splits += split;
    } else if (frame.layout.confidence.contains(s.aw.addr, bytes, row, column)) {
      if (closes_plane_at(frame.layout.confidence, row, column, bytes)) {
        frame.plane_last_aw_cycle[1] = cycle;
      }
      uint64_t position = static_cast<uint64_t>(row) * frame.layout.confidence.row_bytes + column;
      if (position < frame.confidence_reached) {
        failures_.fail(cycle, format("AW: confidence write 0x%08x (row %u byte %u) is behind the raster position",
                                     s.aw.addr, row, column));
      }
      frame.confidence_reached = position + bytes;
      bool split = page_end && column + bytes < frame.layout.confidence.row_bytes;
      frame.confidence_page_splits += split;
      cover_.confidence_page_splits += split;
    }
  }
  write_address_.push_back(burst);
  cover_.most_writes = std::max<uint64_t>(cover_.most_writes, write_address_.size() + responses_.size());
}

void AxiMemory::accept_w(const AxiSample& s, uint64_t cycle) {
  last_w_cycle_ = cycle;
  if (s.w_strb != 0xFFFF) {
    failures_.fail(cycle, format("W: strobes 0x%04x, expected all set", s.w_strb));
  }
  uint64_t beats_announced = 0;
  for (const WriteBurst& burst : write_address_) {
    beats_announced += burst.beats;
  }
  if (beats_announced <= write_beats_done_ + write_data_.size()) {
    ++cover_.w_before_aw;
  }
  WriteBeat beat;
  std::copy(s.w_data, s.w_data + 4, beat.data);
  beat.last = s.w_last;
  beat.cycle = cycle;
  write_data_.push_back(beat);
  if (active_) {
    ++active_->write_beats;
    active_->last_write_cycle = cycle;
    if (!active_->any_write) {
      active_->any_write = true;
      active_->first_write_cycle = cycle;
    }
  }
}

// Whether a W beat of the next AW has been accepted or is waiting on W. After
// retire_writes, beats are left over only when no accepted AW needs them.
bool AxiMemory::write_data_ahead(const AxiSample& s) const {
  if (!write_data_.empty()) {
    return true;
  }
  return write_address_.empty() && s.reset_n && s.w_valid && !s.w_ready;
}

void AxiMemory::store_beat(const WriteBurst& burst, uint32_t index, const WriteBeat& beat) {
  uint32_t address = burst.address + index * kBeatBytes;
  for (uint32_t i = 0; i < kBeatBytes; ++i) {
    memory_.write_byte(address + i, static_cast<uint8_t>(beat.data[i / 4] >> (8 * (i % 4))));
  }
  if (!burst.frame) {
    return;
  }
  FrameTraffic& frame = *burst.frame;
  for (uint32_t watched : watch_list_) {
    if (watched - address < kBeatBytes) {
      frame.watched[watched] = beat.cycle;
    }
  }
  uint32_t row = 0;
  uint32_t column = 0;
  bool twice = false;
  if (frame.layout.disparity.contains(address, kBeatBytes, row, column)) {
    size_t at = static_cast<size_t>(row) * frame.layout.disparity.row_bytes + column;
    for (uint32_t i = 0; i < kBeatBytes; ++i) {
      twice |= ++frame.disparity_count[at + i] > 1;
      frame.bytes_written += frame.disparity_count[at + i] == 1;
    }
  } else if (frame.layout.confidence.contains(address, kBeatBytes, row, column)) {
    size_t at = static_cast<size_t>(row) * frame.layout.confidence.row_bytes + column;
    for (uint32_t i = 0; i < kBeatBytes; ++i) {
      twice |= ++frame.confidence_count[at + i] > 1;
      frame.bytes_written += frame.confidence_count[at + i] == 1;
    }
  }
  if (twice) {
    failures_.fail(beat.cycle, format("MISMATCH W: bytes at 0x%08x written a second time in the frame", address));
  }
}

void AxiMemory::retire_writes(uint64_t cycle) {
  while (!write_address_.empty() && !write_data_.empty()) {
    WriteBurst& burst = write_address_.front();
    WriteBeat beat = write_data_.front();
    write_data_.pop_front();
    uint32_t index = write_beats_done_++;
    store_beat(burst, index, beat);
    bool final_beat = index + 1 == burst.beats;
    if (beat.last && !final_beat) {
      failures_.fail(beat.cycle, format("W: WLAST on beat %u of a %u-beat burst at 0x%08x", index, burst.beats, burst.address));
    }
    if (!beat.last && final_beat) {
      failures_.fail(beat.cycle, format("W: WLAST missing on beat %u of the burst at 0x%08x", index, burst.address));
    }
    if (final_beat) {
      // The burst that completes both planes carries the frame's last B response
      FrameTraffic* frame = burst.frame;
      if (frame && burst.response == 0 &&
          frame->bytes_written == frame->disparity_count.size() + frame->confidence_count.size()) {
        for (ErrorRule& rule : errors_) {
          if (rule.last_of_frame && rule.write && !rule.fired) {
            rule.fired = true;
            burst.response = rule.response;
            ++cover_.error_responses;
            failures_.note(format("response %u given to the frame's last write burst, at 0x%08x", rule.response,
                                  burst.address));
            break;
          }
        }
      }
      uint64_t due = std::max(cycle, beat.cycle) + latency() + timing_.b_latency;
      bool closes_plane = false;
      int plane = frame ? output_plane(frame->layout, burst.address, burst.beats * kBeatBytes, closes_plane) : -1;
      if (plane_hold_.active() && plane == plane_hold_.plane && closes_plane) {
        due += plane_hold_.cycles;
        ++cover_.plane_held_responses;
      }
      responses_.push_back({due, burst.response, burst.frame, plane, closes_plane});
      write_address_.pop_front();
      write_beats_done_ = 0;
    }
  }
}

// Ideal memory serves the oldest ready burst to its end. The random and fixed
// modes pick a ready burst afresh for every beat, so bursts of different IDs
// interleave and complete out of order.
void AxiMemory::choose_read_beat(uint64_t cycle) {
  bool shuffle = timing_.mode != MemoryTiming::Mode::kIdeal;
  read_active_ = -1;
  std::vector<uint32_t> candidates;
  uint64_t oldest = UINT64_MAX;
  for (const auto& entry : reads_) {
    const ReadBurst& burst = entry.second;
    if (burst.ready_cycle > cycle + 1) {
      continue;
    }
    candidates.push_back(entry.first);
    if (burst.order < oldest) {
      oldest = burst.order;
      read_active_ = static_cast<int>(entry.first);
    }
  }
  if (shuffle && !candidates.empty()) {
    read_active_ = static_cast<int>(candidates[random_.range(0, static_cast<int64_t>(candidates.size()) - 1)]);
  }
}

void AxiMemory::clock(const AxiSample& s, uint64_t cycle) {
  // The block in reset must keep every valid and ready low
  if (!s.reset_n) {
    if (s.ar.valid || s.aw.valid || s.w_valid || s.r_ready || s.b_ready) {
      failures_.fail(cycle, "reset: a valid or ready output of the block is high while rst_ni is low");
    }
    previous_valid_ = false;
    if (in_reset_) {
      return;
    }
  } else {
    if (previous_valid_) {
      check_stable(s, cycle);
    }
    // Like PREADY, the ready outputs may come from flops and rise at the first edge after reset
    if (previous_valid_ && (!s.r_ready || !s.b_ready)) {
      failures_.fail(cycle, format("RREADY %d BREADY %d, both must be high out of reset", s.r_ready, s.b_ready));
    }
    bool aw_waited = previous_valid_ && previous_.aw.valid && !previous_.aw.ready;
    if (s.aw.valid && !aw_waited) {
      aw_rise_cycle_ = cycle;
    }
    previous_ = s;
    previous_valid_ = true;
  }
  if (in_reset_) {
    failures_.fail(cycle, "AXI: block out of reset while its interconnect port is held in reset");
    return;
  }

  // What was open before this edge, in case irq_o is first seen in this sample
  clock_cycle_ = cycle;
  completed_on_edge_ = false;
  // Only what belongs to the oldest frame, which a rise of irq_o would end
  FrameTraffic* oldest = current_.get();
  writes_open_before_ = 0;
  for (const WriteBurst& burst : write_address_) {
    writes_open_before_ += burst.frame == oldest;
  }
  for (const Response& response : responses_) {
    writes_open_before_ += response.frame == oldest;
  }
  w_beats_waiting_before_ = active_ == oldest ? write_data_.size() : 0;
  reads_open_before_ = 0;
  for (const auto& entry : reads_) {
    reads_open_before_ += entry.second.frame == oldest;
  }
  bool oldest_on_port = s.reset_n && active_ == oldest;
  aw_valid_before_ = oldest_on_port && s.aw.valid && !in_next_frame(s.aw.addr, true);
  w_valid_before_ = oldest_on_port && s.w_valid;
  ar_valid_before_ = oldest_on_port && s.ar.valid && !in_next_frame(s.ar.addr, false);

  if (reads_.size() == kReadIds) {
    ++cover_.cycles_at_limit;
    FrameTraffic* frame = reads_.begin()->second.frame;
    if (frame) {
      ++frame->cycles_at_limit;
    }
  }

  // The memory model's own check of AXI4: writes use one ID, so the B
  // response shown now answers the oldest burst not yet answered, and it may
  // come only in a cycle after that burst's AW handshake and WLAST handshake
  if (s.b_valid && (aw_cycles_.empty() || wlast_cycles_.empty())) {
    failures_.fail(cycle, format("memory model: BVALID before the %s handshake of its write burst",
                                 aw_cycles_.empty() ? "AW" : "WLAST"));
  }

  // Handshakes of this edge
  bool active = false;
  cover_.ar_stalls += s.reset_n && s.ar.valid && !s.ar.ready;
  cover_.aw_stalls += s.reset_n && s.aw.valid && !s.aw.ready;
  cover_.w_stalls += s.reset_n && s.w_valid && !s.w_ready;
  cover_.held_ar_cycles += s.reset_n && s.ar.valid && !s.ar.ready && hold_ar_;
  cover_.held_aw_cycles += s.reset_n && s.aw.valid && !s.aw.ready && (hold_aw_ || aw_pattern_.held(cycle));
  cover_.held_w_cycles += s.reset_n && s.w_valid && !s.w_ready && (hold_w_ || w_pattern_.held(cycle));
  if (s.reset_n && s.ar.valid && s.ar.ready) {
    active = true;
    check_address(s, false, cycle);
    uint32_t bytes = (s.ar.len + 1) * kBeatBytes;
    ReadBurst burst;
    account_read(s.ar.addr, bytes, cycle, burst);
    if (s.ar.id >= kReadIds) {
      failures_.fail(cycle, format("AR: ID %u out of range", s.ar.id));
    }
    if (reads_.count(s.ar.id)) {
      failures_.fail(cycle, format("AR: ID %u issued while its burst at 0x%08x is outstanding", s.ar.id,
                                   reads_[s.ar.id].address));
    } else {
      burst.id = s.ar.id;
      burst.address = s.ar.addr;
      burst.beats = s.ar.len + 1;
      burst.ready_cycle = cycle + latency() + timing_.r_latency;
      burst.order = read_order_++;
      burst.issue_cycle = cycle;
      burst.response = match_error(false, s.ar.addr, bytes);
      reads_[s.ar.id] = burst;
      cover_.most_reads = std::max<uint64_t>(cover_.most_reads, reads_.size());
      if (reads_.size() == kReadIds) {
        ++cover_.reads_at_limit;
        if (FrameTraffic* frame = burst.frame) {
          ++frame->reads_at_limit;
          frame->first_limit_read = frame->first_limit_read ? frame->first_limit_read : frame->read_bursts;
          frame->last_limit_read = frame->read_bursts;
          frame->last_limit_cycle = cycle;
        }
      }
      cover_.error_responses += burst.response != 0;
    }
    ++total_reads_;
  }
  if (s.reset_n && s.aw.valid && s.aw.ready) {
    active = true;
    aw_cycles_.push_back(cycle);
    accept_aw(s, cycle);
  }
  if (s.reset_n && s.w_valid && s.w_ready) {
    active = true;
    if (s.w_last) {
      wlast_cycles_.push_back(cycle);
    }
    accept_w(s, cycle);
  }
  if (s.r_ready && drive_.r_valid) {
    active = true;
    auto it = reads_.find(drive_.r_id);
    if (it == reads_.end()) {
      failures_.fail(cycle, format("memory model: R beat for ID %u with no burst outstanding", drive_.r_id));
    } else {
      ReadBurst& burst = it->second;
      if (last_read_id_ >= 0 && last_read_id_ != static_cast<int>(burst.id) && reads_.count(static_cast<uint32_t>(last_read_id_))) {
        ++cover_.interleaved_beats;
        cover_.interleaved_at_limit += reads_.size() == kReadIds;
      }
      last_read_id_ = static_cast<int>(burst.id);
      ++burst.sent;
      if (burst.frame) {
        burst.frame->last_read_cycle = cycle;
      }
      if (burst.sent == burst.beats) {
        for (const auto& other : reads_) {
          if (other.second.order < burst.order) {
            ++cover_.reordered_bursts;
            cover_.reordered_at_limit += reads_.size() == kReadIds;
            break;
          }
        }
        completed_burst_ = burst;
        completed_on_edge_ = true;
        reads_.erase(it);
        read_active_ = -1;
      }
    }
    drive_.r_valid = false;
  }
  if (s.b_ready && drive_.b_valid) {
    active = true;
    if (!aw_cycles_.empty() && !wlast_cycles_.empty()) {
      cover_.closest_b = std::min(cover_.closest_b, cycle - std::max(aw_cycles_.front(), wlast_cycles_.front()));
      aw_cycles_.pop_front();
      wlast_cycles_.pop_front();
    }
    const Response& taken = responses_.front();
    if (taken.frame) {
      FrameTraffic& frame = *taken.frame;
      ++frame.b_responses;
      frame.last_b_cycle = cycle;
      if (taken.plane >= 0 && taken.closes_plane) {
        frame.plane_closed[taken.plane] = true;
        frame.plane_last_b_cycle[taken.plane] = cycle;
      }
    }
    responses_.pop_front();
    drive_.b_valid = false;
  }
  if (active) {
    last_activity_ = cycle;
  }
  retire_writes(cycle);

  // Drive of the next cycle
  bool stalls = timing_.mode != MemoryTiming::Mode::kIdeal;
  drive_.ar_ready = !(stalls && chance(timing_.ready_drop)) && !hold_ar_;
  drive_.aw_ready = !(stalls && chance(timing_.ready_drop)) && !hold_aw_ && !aw_pattern_.held(cycle + 1);
  if (timing_.aw_after_w && !write_data_ahead(s)) {
    drive_.aw_ready = false;
  }
  drive_.w_ready = !(stalls && chance(timing_.ready_drop)) && !hold_w_ && !w_pattern_.held(cycle + 1);

  bool gaps = timing_.mode == MemoryTiming::Mode::kRandom;
  if (hold_r_ && !drive_.r_valid) {
    bool waiting = false;
    for (const auto& entry : reads_) {
      waiting |= entry.second.ready_cycle <= cycle + 1;
    }
    cover_.held_r_cycles += waiting;
  } else if (!drive_.r_valid && !(gaps && chance(timing_.valid_gap))) {
    choose_read_beat(cycle);
    if (read_active_ >= 0) {
      const ReadBurst& burst = reads_[static_cast<uint32_t>(read_active_)];
      uint32_t address = burst.address + burst.sent * kBeatBytes;
      drive_.r_valid = true;
      drive_.r_id = burst.id;
      drive_.r_resp = burst.response;
      drive_.r_last = burst.sent + 1 == burst.beats;
      for (uint32_t i = 0; i < 4; ++i) {
        uint32_t word = 0;
        for (uint32_t b = 0; b < 4; ++b) {
          word |= static_cast<uint32_t>(memory_.read_byte(address + 4 * i + b)) << (8 * b);
        }
        drive_.r_data[i] = word;
      }
    }
  }
  bool b_held = hold_b_ || b_pattern_.held(cycle + 1);
  bool b_due = !drive_.b_valid && !responses_.empty() && responses_.front().ready_cycle <= cycle + 1;
  cover_.held_b_cycles += b_due && b_held;
  if (b_due && !b_held && !(gaps && chance(timing_.valid_gap))) {
    drive_.b_valid = true;
    drive_.b_id = 0;
    drive_.b_resp = responses_.front().response;
  }
}

std::string AxiMemory::dump() const {
  std::ostringstream out;
  out << "memory model queues:\n";
  out << "  reads outstanding: " << reads_.size() << "\n";
  for (const auto& entry : reads_) {
    const ReadBurst& b = entry.second;
    out << format("    id %2u addr 0x%08x beats %u sent %u ready at %llu resp %u\n", b.id, b.address, b.beats, b.sent,
                  static_cast<unsigned long long>(b.ready_cycle), b.response);
  }
  out << "  write bursts waiting for data: " << write_address_.size() << " (beats of head stored " << write_beats_done_
      << ")\n";
  for (const WriteBurst& b : write_address_) {
    out << format("    addr 0x%08x beats %u resp %u\n", b.address, b.beats, b.response);
  }
  out << "  W beats waiting for an AW: " << write_data_.size() << "\n";
  out << "  B responses queued: " << responses_.size() << "\n";
  out << format("  drive: arready %d awready %d wready %d rvalid %d (id %u) bvalid %d\n", drive_.ar_ready, drive_.aw_ready,
                drive_.w_ready, drive_.r_valid, drive_.r_id, drive_.b_valid);
  out << format("  totals: %llu AR, %llu AW, last handshake at cycle %llu\n", static_cast<unsigned long long>(total_reads_),
                static_cast<unsigned long long>(total_writes_), static_cast<unsigned long long>(last_activity_));
  if (active_) {
    out << format("  current frame: %llu AR, %llu AW, %llu W beats\n", static_cast<unsigned long long>(active_->read_bursts),
                  static_cast<unsigned long long>(active_->write_bursts),
                  static_cast<unsigned long long>(active_->write_beats));
  }
  return out.str();
}

}  // namespace tb
