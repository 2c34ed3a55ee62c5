// Top-level test scenarios
#include "tb_tests.h"

#include <algorithm>
#include <cmath>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <functional>
#include <string>
#include <unordered_set>
#include <vector>

#include "tb_env.h"
#include "tmk_model.h"
#include "tmk_scene.h"

namespace tb {

namespace {

constexpr uint32_t kRegionBase = 0x10000000;
constexpr uint32_t kRegionSpan = 0x08000000;
constexpr uint32_t kSlotAlign = 0x100000;
constexpr uint32_t kStatusReset = 0x8;
// Interleaved R beats the fixed memory mode must reach, per read burst
constexpr uint64_t kFixedReadsPerInterleave = 16;
// Cycles a held-abort round waits for a request to meet its held channel
constexpr uint64_t kHoldWaitLimit = 4000;
// Frame end of the tail sweeps: the last output pixels formed by column steps
// after the last column of the last row, the fewest cycles a column step
// takes, and the cycles from the start of an APB write to the edge that takes it
constexpr int64_t kPhantomSteps = 15;
constexpr int64_t kStepCycles = 2;
constexpr int64_t kApbWriteCycles = 2;
// The last W beat of frames of one configuration under ideal memory was seen
// to move by one cycle, so a disturbed frame may differ from the calibration
// by this much
constexpr uint64_t kTimelineSlack = 2;

uint32_t roundup(uint32_t value, uint32_t step) { return (value + step - 1) / step * step; }

// Census points of CENSUS=unused. Frame k programs kUnusedCounts[k mod 7]
// points, and its unused points take the next slots of one sequence that runs
// across the frames. Slots 0 to 80 hold every pair of the nine field values
// outside [-3, 3], slot s holding DX kOutOfRange[s mod 9] and DY
// kOutOfRange[(s mod 9 + s / 9) mod 9], so the first nine slots already give
// each value to both fields. Slots 81 to 98 leave one field in range.
constexpr int kOutOfRange[] = {-8, -7, -6, -5, -4, 4, 5, 6, 7};
constexpr int kOutOfRangeCount = 9;
constexpr int kUnusedFrames = 7;
constexpr uint32_t kUnusedCounts[kUnusedFrames] = {1, 3, 6, 12, 18, 23, 6};
constexpr int kUnusedBothSlots = kOutOfRangeCount * kOutOfRangeCount;
constexpr int kUnusedSlots = kUnusedBothSlots + 2 * kOutOfRangeCount;
// Bits of CENSUS_COUNT and of a census point that hold a field
constexpr uint32_t kCensusCountMask = 0x1F;
constexpr uint32_t kCensusPointMask = 0xF0F;

// One output pixel as the block wrote it to memory
uint16_t written_disparity(const tmk::Memory& memory, const tmk::Config& c, uint32_t x, uint32_t y) {
  uint32_t address = c.out_disp_base + y * c.out_disp_stride + 2 * x;
  return static_cast<uint16_t>(memory.read_byte(address) | (memory.read_byte(address + 1) << 8));
}

uint8_t written_confidence(const tmk::Memory& memory, const tmk::Config& c, uint32_t x, uint32_t y) {
  return memory.read_byte(c.out_conf_base + y * c.out_conf_stride + x);
}

struct NamedRegister {
  const char* name;
  uint32_t offset;
};

const NamedRegister kNamedRegisters[] = {
    {"OUTSIDE", 0x02C},       {"CENSUS_COUNT", 0x068},  {"WEIGHT_SHIFT", 0x06C},  {"WEIGHT_TABLE0", 0x070},
    {"WEIGHT_TABLE1", 0x074}, {"WEIGHT_TABLE2", 0x078}, {"WEIGHT_TABLE3", 0x07C}, {"UNIQUENESS", 0x080},
    {"LR_CTRL", 0x084},       {"POST_CTRL", 0x088},     {"CONF_CTRL", 0x08C},     {"SGM_CTRL", 0x090},
    {"SEARCH_OFFSET", 0x094},
};

// Offset of a register of kNamedRegisters, 0 for another name
uint32_t register_offset(const std::string& name) {
  for (const NamedRegister& reg : kNamedRegisters) {
    if (name == reg.name) {
      return reg.offset;
    }
  }
  return 0;
}

std::vector<uint32_t> config_offsets() {
  std::vector<uint32_t> offsets;
  for (uint32_t offset = 0x020; offset <= tmk::reg::kSearchOffset; offset += 4) {
    offsets.push_back(offset);
  }
  for (uint32_t offset = 0x100; offset <= 0x15C; offset += 4) {
    offsets.push_back(offset);
  }
  return offsets;
}

struct Plan {
  int index = 0;
  tmk::Config config;
  tmk::SceneParams scene;
  tmk::StereoFrame frame;
  std::string mesh_names[2];
  std::string scene_name;
  uint64_t start_cycle = 0;
  // START written to an idle block whose record for the frame is free, so
  // the frame launches by the cycle after the write
  bool launch_at_start = false;
};

// Meshes that the harness builds itself, on top of the model's kinds
const char kMeshRowUp[] = "rowup";
const char kMeshUpLeft[] = "upleft";
const char kMeshFan[] = "fan";
// The identity moved left by --band source columns, so that output columns 0
// to band-1 sample left of column 0 and lie outside. Every disparity seen
// through it shrinks by band, which --disparity-base can make up.
const char kMeshBand[] = "band";

// A scene that the harness builds itself: random left luma, and a right view
// that is the left one moved by ndisp-1, so that every pixel from column
// ndisp-1 on matches at the top level. Columns that the move leaves empty hold
// random luma too.
const char kSceneTop[] = "top";

void shift_to_top(tmk::StereoFrame& frame, int levels, uint64_t seed) {
  tmk::Random noise(tmk::mix64(seed ^ 0x70B));
  int width = frame.left_y.width;
  for (uint8_t& sample : frame.left_y.pixels) {
    sample = static_cast<uint8_t>(noise.range(0, 255));
  }
  for (int y = 0; y < frame.left_y.height; ++y) {
    for (int x = 0; x < width; ++x) {
      int source = x + levels - 1;
      size_t i = static_cast<size_t>(y) * width + x;
      frame.right_y.pixels[i] =
          source < width ? frame.left_y.at(source, y) : static_cast<uint8_t>(noise.range(0, 255));
    }
  }
}

// Identity moved up by one source row, so output row 0 samples row -1 and is
// outside, and every later row is inside. With left set it also moves left by
// one source column, so column 0 is outside too.
tmk::MeshGrid row_up_mesh(int width, int height, bool left = false) {
  tmk::MeshGrid mesh;
  mesh.nodes_x = width / 16 + 1;
  mesh.nodes_y = height / 16 + 1;
  for (int m = 0; m < mesh.nodes_y; ++m) {
    for (int n = 0; n < mesh.nodes_x; ++n) {
      mesh.coords.push_back(1024 * n - (left ? 64 : 0));
      mesh.coords.push_back(1024 * m - 64);
    }
  }
  return mesh;
}

tmk::MeshGrid band_mesh(int width, int height, int band) {
  tmk::MeshGrid mesh;
  mesh.nodes_x = width / 16 + 1;
  mesh.nodes_y = height / 16 + 1;
  for (int m = 0; m < mesh.nodes_y; ++m) {
    for (int n = 0; n < mesh.nodes_x; ++n) {
      mesh.coords.push_back(1024 * n - 64 * band);
      mesh.coords.push_back(1024 * m);
    }
  }
  return mesh;
}

// Identity down to the middle node row, then a vertical shear of 120 source
// rows per node column. The first rectified rows below the middle sweep every
// source row left across the width, so those rows are first read in one burst
// of cache misses while the output of the upper half is being written. Most
// of the rest of the frame samples the clamped last row.
tmk::MeshGrid fan_mesh(int width, int height) {
  constexpr int32_t kFanRowsPerColumn = 120;
  tmk::MeshGrid mesh;
  mesh.nodes_x = width / 16 + 1;
  mesh.nodes_y = height / 16 + 1;
  int middle = mesh.nodes_y / 2;
  for (int m = 0; m < mesh.nodes_y; ++m) {
    for (int n = 0; n < mesh.nodes_x; ++n) {
      int32_t row = m <= middle ? 16 * m : 16 * middle + kFanRowsPerColumn * n;
      mesh.coords.push_back(1024 * n);
      mesh.coords.push_back(64 * row);
    }
  }
  return mesh;
}

// Meshes of a random draw, by weight out of ten. A mesh far outside the
// source leaves most of the frame invalid, so outside and extreme meshes
// together take two draws in ten.
struct MeshWeight {
  tmk::MeshKind kind;
  int weight;
};

const MeshWeight kMeshWeights[] = {{tmk::MeshKind::kIdentity, 3},
                                   {tmk::MeshKind::kRadial, 3},
                                   {tmk::MeshKind::kVertical, 2},
                                   {tmk::MeshKind::kOutside, 1},
                                   {tmk::MeshKind::kExtreme, 1}};

tmk::MeshKind draw_mesh(tmk::Random& draw) {
  int total = 0;
  for (const MeshWeight& entry : kMeshWeights) {
    total += entry.weight;
  }
  int ticket = static_cast<int>(draw.range(0, total - 1));
  for (const MeshWeight& entry : kMeshWeights) {
    if (ticket < entry.weight) {
      return entry.kind;
    }
    ticket -= entry.weight;
  }
  return tmk::MeshKind::kIdentity;
}

uint32_t cause_of(const std::string& direction, const std::string& kind) {
  bool write = direction == "wr";
  bool decode = kind == "decerr";
  if (write) {
    return decode ? tmk::cause::kWriteDecerr : tmk::cause::kWriteSlverr;
  }
  return decode ? tmk::cause::kReadDecerr : tmk::cause::kReadSlverr;
}

std::vector<std::string> split(const std::string& text, char separator) {
  std::vector<std::string> parts;
  size_t start = 0;
  for (;;) {
    size_t end = text.find(separator, start);
    parts.push_back(text.substr(start, end - start));
    if (end == std::string::npos) {
      return parts;
    }
    start = end + 1;
  }
}

// One round of the held-abort scenario: a clean frame, or a frame aborted at
// a point while the memory holds back AR, R or B around the ABORT
struct AbortRound {
  enum class Point { kClean, kStart, kReads, kSourceRow, kOutputRow, kTail };
  Point point = Point::kClean;
  // The point's value, or the largest gap between tail points
  int64_t value = 0;
  bool hold_ar = false;
  bool hold_r = false;
  bool hold_b = false;
  bool hold_aw = false;
  bool hold_w = false;
  bool read_error = false;
  // An error response takes the place of the ABORT: on a withheld read burst,
  // or on the next B response owed
  bool error_read = false;
  bool error_write = false;
  bool start_pending = false;
  // Cycles from reaching the point to the ABORT, without the random lead, or -1
  int64_t delay = -1;
  // Each round of a range is followed by a clean frame
  bool then_clean = false;
  // A start+N round placed by the calibration frame of a tail sweep
  bool on_timeline = false;
  std::string text;
};

bool parse_number(const std::string& text, int64_t& value) {
  char* end = nullptr;
  value = std::strtoll(text.c_str(), &end, 10);
  return !text.empty() && *end == '\0';
}

// A point takes one value, or a range A..B with an optional :STEP that makes
// one round per value
bool parse_rounds(const std::string& text, std::vector<AbortRound>& rounds, std::string& error) {
  struct PointName {
    const char* prefix;
    AbortRound::Point point;
  };
  const PointName points[] = {{"start+", AbortRound::Point::kStart},
                              {"reads=", AbortRound::Point::kReads},
                              {"src=", AbortRound::Point::kSourceRow},
                              {"row=", AbortRound::Point::kOutputRow},
                              {"tail:", AbortRound::Point::kTail}};
  for (const std::string& token : split(text, ',')) {
    std::vector<std::string> parts = split(token, '/');
    AbortRound round;
    if (parts[0] == "clean" && parts.size() == 1) {
      round.text = "clean";
      rounds.push_back(round);
      continue;
    }
    std::string prefix;
    std::string values;
    for (const PointName& name : points) {
      if (parts[0].rfind(name.prefix, 0) == 0) {
        round.point = name.point;
        prefix = name.prefix;
        values = parts[0].substr(prefix.size());
      }
    }
    if (prefix.empty()) {
      error = "unknown point in " + token;
      return false;
    }
    for (size_t k = 1; k < parts.size(); ++k) {
      const std::string& flag = parts[k];
      if (flag == "ar") {
        round.hold_ar = true;
      } else if (flag == "r") {
        round.hold_r = true;
      } else if (flag == "b") {
        round.hold_b = true;
      } else if (flag == "aw") {
        round.hold_aw = true;
      } else if (flag == "w") {
        round.hold_w = true;
      } else if (flag == "err") {
        round.read_error = true;
      } else if (flag == "rerr") {
        round.error_read = true;
      } else if (flag == "werr") {
        round.error_write = true;
      } else if (flag == "pend") {
        round.start_pending = true;
      } else if (flag == "clean") {
        round.then_clean = true;
      } else {
        error = "unknown flag " + flag + " in " + token;
        return false;
      }
    }
    // The error beat must come after the ABORT, so its read is withheld
    if (round.read_error && !round.hold_r) {
      error = token + ": err needs r";
      return false;
    }
    // The error must wait behind the hold, so that it meets the requests the hold kept back
    if ((round.error_read && !round.hold_r) || (round.error_write && !round.hold_b) ||
        (round.error_read + round.error_write + round.read_error > 1)) {
      error = token + ": rerr needs r, werr needs b, and err, rerr and werr exclude each other";
      return false;
    }
    // Tail points are placed once the calibration frame has run
    if (round.point == AbortRound::Point::kTail) {
      if (round.hold_ar || round.hold_r || round.hold_b || round.hold_aw || round.hold_w || round.start_pending) {
        error = token + ": tail takes no holds and no pend";
        return false;
      }
      if (!parse_number(values, round.value) || round.value < 1 || round.value >= kPhantomSteps * kStepCycles) {
        error = token + ": tail takes a gap of 1 to " + std::to_string(kPhantomSteps * kStepCycles - 1) + " cycles";
        return false;
      }
      round.text = token;
      rounds.push_back(round);
      if (round.then_clean) {
        AbortRound clean;
        clean.text = "clean";
        rounds.push_back(clean);
      }
      continue;
    }
    // A delay after the point takes the range instead of the point's value
    size_t plus = round.point == AbortRound::Point::kStart ? std::string::npos : values.find('+', 1);
    if (plus != std::string::npos && (round.hold_ar || round.hold_r || round.hold_b)) {
      error = token + ": a delay after the point takes no holds";
      return false;
    }
    if (plus != std::string::npos) {
      if (!parse_number(values.substr(0, plus), round.value)) {
        error = "bad value in " + token;
        return false;
      }
      values = values.substr(plus + 1);
    }
    int64_t first = 0;
    int64_t last = 0;
    int64_t step = 1;
    size_t dots = values.find("..");
    if (dots == std::string::npos) {
      if (!parse_number(values, first)) {
        error = "bad value in " + token;
        return false;
      }
      last = first;
    } else {
      std::string high = values.substr(dots + 2);
      size_t colon = high.find(':');
      if (colon != std::string::npos) {
        if (!parse_number(high.substr(colon + 1), step) || step < 1) {
          error = "bad step in " + token;
          return false;
        }
        high = high.substr(0, colon);
      }
      if (!parse_number(values.substr(0, dots), first) || !parse_number(high, last) || last < first) {
        error = "bad range in " + token;
        return false;
      }
    }
    std::string flags = token.substr(parts[0].size());
    for (int64_t value = first; value <= last; value += step) {
      AbortRound expanded = round;
      if (plus != std::string::npos) {
        expanded.delay = value;
        expanded.text = prefix + std::to_string(round.value) + "+" + std::to_string(value) + flags;
      } else {
        expanded.value = value;
        expanded.text = prefix + std::to_string(value) + flags;
      }
      if ((expanded.point == AbortRound::Point::kStart && expanded.value < 0) ||
          (expanded.point == AbortRound::Point::kReads && expanded.value < 1) ||
          (plus != std::string::npos && value < 0)) {
        error = "value out of range in " + token;
        return false;
      }
      rounds.push_back(expanded);
      if (round.then_clean) {
        AbortRound clean;
        clean.text = "clean";
        rounds.push_back(clean);
      }
    }
  }
  for (size_t i = 0; i < rounds.size(); ++i) {
    bool last = i + 1 == rounds.size();
    if (rounds[i].start_pending && rounds[i].then_clean) {
      error = rounds[i].text + ": pend and clean do not go together";
      return false;
    }
    if (rounds[i].start_pending && (last || rounds[i + 1].point != AbortRound::Point::kClean)) {
      error = rounds[i].text + ": pend must be followed by clean";
      return false;
    }
  }
  if (rounds.empty() || rounds.back().point != AbortRound::Point::kClean) {
    error = "the rounds must end with a clean frame";
    return false;
  }
  return true;
}

// Cycles from START to the events of an undisturbed frame at the ports
struct Timeline {
  uint64_t last_read = 0;
  uint64_t first_write = 0;
  uint64_t last_write = 0;
  uint64_t interrupt = 0;
};

// 4 KB boundaries strictly inside [start, start + bytes)
uint64_t page_boundaries(uint64_t start, uint64_t bytes) { return (start + bytes - 1) / 4096 - start / 4096; }

// Fewest bursts of at most max_bytes that cover [start, start + bytes)
// without crossing a 4 KB boundary
uint64_t fewest_bursts(uint64_t start, uint64_t bytes, uint64_t max_bytes) {
  uint64_t bursts = 0;
  for (uint64_t at = start; at < start + bytes;) {
    uint64_t piece_end = std::min(start + bytes, (at / 4096 + 1) * 4096);
    bursts += (piece_end - at + max_bytes - 1) / max_bytes;
    at = piece_end;
  }
  return bursts;
}

// What the configuration and the meshes in memory demand of a good frame's
// traffic. Cache tags are cleared at launch, so every source line that holds
// a tap of nonzero weight must be fetched within the frame.
struct TrafficFloor {
  std::unordered_set<uint32_t> lines[2];
  uint64_t mesh_bursts = 0;
  uint64_t write_bursts = 0;
  uint64_t disparity_splits = 0;
  uint64_t confidence_splits = 0;
};

int32_t read_word(const tmk::Memory& memory, uint32_t address) {
  uint32_t value = 0;
  for (uint32_t b = 0; b < 4; ++b) {
    value |= static_cast<uint32_t>(memory.read_byte(address + b)) << (8 * b);
  }
  return static_cast<int32_t>(value);
}

// Lines of the bilinear taps of weight above zero at (px, py) in 1/64 sample
void add_taps(std::unordered_set<uint32_t>& lines, int64_t px, int64_t py, int64_t columns, int64_t rows, uint32_t base,
              uint32_t stride, uint32_t bytes_per_sample) {
  int64_t ix = px >> 6;
  int64_t iy = py >> 6;
  bool second_column = (px & 63) != 0;
  bool second_row = (py & 63) != 0;
  for (int dy = 0; dy <= (second_row ? 1 : 0); ++dy) {
    for (int dx = 0; dx <= (second_column ? 1 : 0); ++dx) {
      int64_t column = std::min(std::max(ix + dx, int64_t{0}), columns - 1);
      int64_t row = std::min(std::max(iy + dy, int64_t{0}), rows - 1);
      uint32_t byte = static_cast<uint32_t>(column) * bytes_per_sample;
      lines.insert(base + static_cast<uint32_t>(row) * stride + (byte & ~63u));
    }
  }
}

TrafficFloor traffic_floor(const tmk::Config& c, const tmk::Memory& memory) {
  TrafficFloor floor;
  const int64_t width = c.width;
  const int64_t height = c.height;
  const uint32_t mesh_bases[2] = {c.mesh_l_base, c.mesh_r_base};
  const uint32_t mesh_strides[2] = {c.mesh_l_stride, c.mesh_r_stride};
  const uint64_t mesh_row_bytes = (c.width / 2 + 8 + 15) / 16 * 16;
  for (int camera = 0; camera < 2; ++camera) {
    const int64_t nodes_x = width / 16 + 1;
    std::vector<int64_t> nodes;
    for (uint32_t m = 0; m <= c.height / 16; ++m) {
      for (uint32_t k = 0; k < 2 * static_cast<uint32_t>(nodes_x); ++k) {
        nodes.push_back(read_word(memory, mesh_bases[camera] + m * mesh_strides[camera] + 4u * k));
      }
    }
    auto node = [&](int64_t n, int64_t m, int k) { return nodes[static_cast<size_t>((m * nodes_x + n) * 2 + k)]; };
    for (int64_t y = 0; y < height; ++y) {
      for (int64_t x = 0; x < width; ++x) {
        int64_t n = x >> 4, fx = x & 15, m = y >> 4, fy = y & 15;
        int64_t p[2];
        for (int k = 0; k < 2; ++k) {
          int64_t sum = (16 - fx) * (16 - fy) * node(n, m, k) + fx * (16 - fy) * node(n + 1, m, k) +
                        (16 - fx) * fy * node(n, m + 1, k) + fx * fy * node(n + 1, m + 1, k);
          p[k] = (sum + 128) >> 8;
        }
        if (camera == 0) {
          add_taps(floor.lines[0], p[0], p[1], width, height, c.src_ly_base, c.src_ly_stride, 1);
          add_taps(floor.lines[0], p[0] >> 1, p[1] >> 1, width / 2, height / 2, c.src_luv_base, c.src_luv_stride, 2);
        } else {
          add_taps(floor.lines[1], p[0], p[1], width, height, c.src_ry_base, c.src_ry_stride, 1);
        }
      }
    }
    for (uint32_t m = 0; m <= c.height / 16; ++m) {
      floor.mesh_bursts += fewest_bursts(mesh_bases[camera] + static_cast<uint64_t>(m) * mesh_strides[camera],
                                         mesh_row_bytes, 16 * 16);
    }
  }
  for (uint32_t y = 0; y < c.height; ++y) {
    uint64_t disparity_row = c.out_disp_base + static_cast<uint64_t>(y) * c.out_disp_stride;
    uint64_t confidence_row = c.out_conf_base + static_cast<uint64_t>(y) * c.out_conf_stride;
    floor.disparity_splits += page_boundaries(disparity_row, 2 * c.width);
    floor.confidence_splits += page_boundaries(confidence_row, c.width);
  }
  // An AXI4 burst carries at most 256 beats, that is one whole 4 KB piece
  floor.write_bursts = 2 * static_cast<uint64_t>(c.height) + floor.disparity_splits + floor.confidence_splits;
  return floor;
}

class Test {
 public:
  Test(int argc, char** argv, const Options& options)
      : o_(options), env_(argc, argv, options.seed), random_(tmk::mix64(options.seed ^ 0x7E57)) {}

  uint64_t run();

 private:
  // Frame preparation
  Plan make_plan(int index);
  void place(Plan& plan);
  void apply_settings(tmk::Config& config, int index);
  void unused_census(tmk::Config& config, int index);
  void program(const tmk::Config& config);
  void start(Plan& plan);
  uint64_t frame_limit(const tmk::Config& config) const;

  // Frame completion and checks
  bool wait_end(const tmk::Config& config, Record& record, FrameTraffic*& traffic, bool acknowledge);
  void check_good(Plan& plan, const Record& record, const FrameTraffic* traffic);
  void check_counters(const tmk::Config& config, const Record& record, const FrameTraffic& traffic, bool good,
                      const std::string& what);
  void check_coverage(const FrameTraffic& traffic);
  void check_end_after_last_b(const Plan& plan, const Record& record, const FrameTraffic& traffic);
  std::vector<std::pair<int, int>> left_edge_probes(const tmk::Config& config) const;
  FrameFacts frame_facts(const tmk::Config& config, const tmk::FrameResult& model) const;
  void check_invalid_row(const Plan& plan);
  void check_no_candidate(const Plan& plan);
  void check_gray(const Plan& plan);
  void check_gray_sgm(const Plan& plan);
  void check_top_level(const Plan& plan, const tmk::FrameResult& model);
  void check_uniqueness(const Plan& plan, const tmk::FrameResult& model);
  void check_weights(const Plan& plan, const tmk::FrameResult& model);
  uint64_t compare(const Plan& plan, const tmk::FrameResult& model, std::vector<uint16_t>& disparity);
  void trace(const Plan& plan, const tmk::FrameResult& model, const std::vector<std::pair<int, int>>& pixels,
             const std::vector<uint16_t>& disparity, const std::vector<uint8_t>& confidence);
  void measure_throughput(const Plan& plan, const Record& record, const FrameTraffic& traffic);
  void measure_accuracy(const Plan& plan, const tmk::FrameResult& model, const std::vector<uint16_t>& disparity);
  void check_accuracy();
  bool run_until_traffic(uint64_t bursts, uint64_t limit);
  // Runs the started frame until it reaches a point of the held-abort rounds
  bool run_to_point(const tmk::Config& c, const AbortRound& round);
  bool starve(const Plan& plan);
  // Watches the frame end while the plane hold keeps back one plane's last B
  bool watch_held_plane(const Plan& plan);
  void parse_plane_hold(const std::string& text);
  // Holds of the reset scenario's --reset-when, and their release
  bool hold_for_reset(const tmk::Config& c);
  void release_holds();
  // Starts the frame and waits until it has issued its first reads
  bool start_running(Plan& plan);
  void arm_errors(const Plan& plan, uint32_t& expected_cause);
  // Tail sweeps: the calibration frame, the points it places and the check
  // that a disturbed frame kept to its timeline
  bool calibrate(int& index);
  bool place_tail(std::vector<AbortRound>& rounds, int& index);
  void check_on_timeline(const Plan& plan, const AbortRound& round);

  void reset_and_probe(bool with_port);
  void report_cover();
  void expect(bool condition, const std::string& message) {
    if (!condition) {
      env_.failures.fail(env_.cycle(), message);
    }
  }
  std::string describe(const Plan& plan) const;

  // Scenarios
  void scenario_frame();
  void scenario_errors();
  void scenario_reset();
  void scenario_regs();
  void scenario_config_checks();
  void scenario_abort();
  void scenario_overrun();
  void scenario_records();
  void scenario_held_abort();
  bool abort_round(const AbortRound& round, int& index, Plan& next);

  Options o_;
  Env env_;
  tmk::Random random_;
  uint32_t seq_ = 0;
  // Set by CENSUS=unused, which also writes the bits outside the census fields
  bool census_unused_ = false;
  int invalid_rows_checked_ = 0;
  int gray_frames_checked_ = 0;
  int no_candidate_frames_checked_ = 0;
  int top_level_frames_checked_ = 0;
  int uniqueness_frames_checked_ = 0;
  int weight_frames_checked_ = 0;
  int held_plane_frames_checked_ = 0;
  // Aborts of the held-abort scenario that met ARVALID waiting, or reads or
  // writes outstanding at the memory
  int aborts_on_held_ar_ = 0;
  int aborts_on_open_reads_ = 0;
  int aborts_on_open_writes_ = 0;
  int aborts_on_waiting_aw_ = 0;
  int aborts_on_owed_w_ = 0;
  // Whether a held-abort round writes ABORT rather than giving an error response
  bool held_rounds_abort_ = false;
  size_t most_reads_at_abort_ = 0;
  Timeline timeline_;
  int points_on_timeline_ = 0;
  tmk::AccuracyTable accuracy_{{"block", "fixed-point model", "double model"}};
};

// ---------------------------------------------------------------------------
// Preparation
// ---------------------------------------------------------------------------

void Test::apply_settings(tmk::Config& config, int index) {
  for (const std::string& setting : o_.settings) {
    size_t equals = setting.find('=');
    std::string name = setting.substr(0, equals);
    std::string value = equals == std::string::npos ? "" : setting.substr(equals + 1);
    // A comma list gives frame k the value k mod its length
    std::vector<std::string> values = split(value, ',');
    value = values[static_cast<size_t>(index) % values.size()];
    if (name == "CENSUS" && value == "random") {
      config.census_count = static_cast<uint32_t>(random_.range(1, tmk::kMaxCensusPoints));
      for (int i = 0; i < tmk::kMaxCensusPoints; ++i) {
        config.census_dx[i] = static_cast<int>(random_.range(-3, 3));
        config.census_dy[i] = static_cast<int>(random_.range(-3, 3));
      }
      continue;
    }
    if (name == "CENSUS" && value == "unused") {
      unused_census(config, index);
      continue;
    }
    if (name == "SGM_CTRL" && value == "random") {
      // A third of the draws of each penalty take an end of its range
      auto penalty = [this] {
        int64_t pick = random_.range(0, 5);
        return static_cast<uint32_t>(pick == 0 ? 0 : pick == 1 ? tmk::kSgmPenaltyMax
                                                              : random_.range(1, tmk::kSgmPenaltyMax - 1));
      };
      config.sgm_enable = true;
      config.sgm_p1 = penalty();
      config.sgm_p2 = penalty();
      std::printf("frame %d SGM penalties drawn: P1 %u, P2 %u\n", index, config.sgm_p1, config.sgm_p2);
      continue;
    }
    if (name == "WEIGHTS" && value == "random") {
      for (int i = 0; i < tmk::kWeightEntries; ++i) {
        config.weight_table[i] = static_cast<uint8_t>(random_.range(0, 7));
      }
      continue;
    }
    bool known = false;
    for (const NamedRegister& reg : kNamedRegisters) {
      if (name == reg.name) {
        config.write_register(reg.offset, static_cast<uint32_t>(std::strtoul(value.c_str(), nullptr, 0)));
        known = true;
      }
    }
    if (!known) {
      env_.failures.fail(0, "unknown register setting " + setting);
    }
  }
}

void Test::unused_census(tmk::Config& config, int index) {
  census_unused_ = true;
  int frame = index % kUnusedFrames;
  int slot = 0;
  for (int k = 0; k < frame; ++k) {
    slot += tmk::kMaxCensusPoints - static_cast<int>(kUnusedCounts[k]);
  }
  config.census_count = kUnusedCounts[frame];
  for (int i = 0; i < tmk::kMaxCensusPoints; ++i) {
    int in_range = static_cast<int>(random_.range(-3, 3));
    if (i < static_cast<int>(config.census_count)) {
      config.census_dx[i] = in_range;
      config.census_dy[i] = static_cast<int>(random_.range(-3, 3));
      continue;
    }
    int s = slot++ % kUnusedSlots;
    if (s < kUnusedBothSlots) {
      config.census_dx[i] = kOutOfRange[s % kOutOfRangeCount];
      config.census_dy[i] = kOutOfRange[(s % kOutOfRangeCount + s / kOutOfRangeCount) % kOutOfRangeCount];
    } else if (s < kUnusedBothSlots + kOutOfRangeCount) {
      config.census_dx[i] = kOutOfRange[s - kUnusedBothSlots];
      config.census_dy[i] = in_range;
    } else {
      config.census_dx[i] = in_range;
      config.census_dy[i] = kOutOfRange[s - kUnusedBothSlots - kOutOfRangeCount];
    }
  }
  std::printf("frame %d census: %u points, unused (DX, DY):", index, config.census_count);
  for (int i = static_cast<int>(config.census_count); i < tmk::kMaxCensusPoints; ++i) {
    std::printf(" (%d, %d)", config.census_dx[i], config.census_dy[i]);
  }
  std::printf("\n");
}

Plan Test::make_plan(int index) {
  Plan plan;
  plan.index = index;
  int width = o_.width;
  int height = o_.height;
  int levels = o_.ndisp;
  tmk::SceneKind kind = tmk::SceneKind::kMixed;
  std::vector<std::string> scenes = split(o_.scene, ',');
  std::string scene_name = scenes[static_cast<size_t>(index) % scenes.size()];
  bool top_scene = scene_name == kSceneTop;
  if (top_scene) {
    kind = tmk::SceneKind::kFlat;
  } else if (!tmk::parse_scene_kind(scene_name, kind)) {
    env_.failures.fail(0, "unknown scene " + o_.scene);
  }
  if (o_.vary && index > 0) {
    // Reconfiguration between frames: size, range and scene change
    const int ndisps[] = {16, 64, 128, 32, 48};
    const tmk::SceneKind kinds[] = {tmk::SceneKind::kSteps, tmk::SceneKind::kSlanted, tmk::SceneKind::kPeriodic,
                                    tmk::SceneKind::kMixed, tmk::SceneKind::kFlat};
    levels = ndisps[index % 5];
    kind = kinds[index % 5];
    if (index % 2) {
      width = std::max(16, width / 2 / 16 * 16);
      height = std::max(16, (height + 16) / 16 * 16);
    }
  }
  tmk::Random draw(tmk::mix64(o_.seed * 7919 + static_cast<uint64_t>(index)));
  if (o_.randomize) {
    const tmk::SceneKind kinds[] = {tmk::SceneKind::kSlanted, tmk::SceneKind::kSteps, tmk::SceneKind::kPeriodic,
                                    tmk::SceneKind::kFlat,    tmk::SceneKind::kGray,  tmk::SceneKind::kMixed};
    int drawn_width = 16 * static_cast<int>(draw.range(1, 12));
    height = 16 * static_cast<int>(draw.range(1, 4));
    int drawn_levels = 16 * static_cast<int>(draw.range(1, 8));
    kind = kinds[draw.range(0, 5)];
    width = o_.width_given ? width : drawn_width;
    levels = o_.ndisp_given ? levels : drawn_levels;
  }
  plan.scene.width = width;
  plan.scene.height = height;
  plan.scene.levels = levels;
  plan.scene.kind = kind;
  plan.scene.seed = o_.seed * 1000 + static_cast<uint64_t>(index);
  plan.scene.vertical_shift = o_.vertical_shift;
  plan.scene.disparity_base = o_.disparity_base;
  // A harness mesh is rendered as identity and replaced after rendering
  bool up_left[2] = {o_.left_mesh == kMeshUpLeft, o_.right_mesh == kMeshUpLeft};
  bool row_up[2] = {o_.left_mesh == kMeshRowUp || up_left[0], o_.right_mesh == kMeshRowUp || up_left[1]};
  bool fan[2] = {o_.left_mesh == kMeshFan, o_.right_mesh == kMeshFan};
  bool band[2] = {o_.left_mesh == kMeshBand, o_.right_mesh == kMeshBand};
  bool own_mesh[2] = {row_up[0] || fan[0] || band[0], row_up[1] || fan[1] || band[1]};
  if ((!own_mesh[0] && !tmk::parse_mesh_kind(o_.left_mesh, plan.scene.left_mesh)) ||
      (!own_mesh[1] && !tmk::parse_mesh_kind(o_.right_mesh, plan.scene.right_mesh))) {
    env_.failures.fail(0, "unknown mesh kind " + o_.left_mesh + " or " + o_.right_mesh);
  }
  if (own_mesh[0]) {
    plan.scene.left_mesh = tmk::MeshKind::kIdentity;
  }
  if (own_mesh[1]) {
    plan.scene.right_mesh = tmk::MeshKind::kIdentity;
  }
  if (o_.randomize) {
    plan.scene.left_mesh = draw_mesh(draw);
    plan.scene.right_mesh = draw_mesh(draw);
    plan.scene.vertical_shift = static_cast<double>(draw.range(0, 40));
  }
  plan.frame = tmk::render_scene(plan.scene);
  plan.scene_name = tmk::scene_kind_name(kind);
  if (top_scene && !o_.randomize && !o_.vary) {
    shift_to_top(plan.frame, levels + o_.disparity_base, plan.scene.seed);
    plan.scene_name = kSceneTop;
  } else if (top_scene) {
    env_.failures.fail(0, "--scene top takes neither --randomize nor --vary");
  }
  if (o_.chroma == "random") {
    // Left chroma only, so the luma that the census matches stays a stereo pair
    tmk::Random noise(tmk::mix64(plan.scene.seed ^ 0xC4C4));
    for (uint8_t& sample : plan.frame.left_uv.pixels) {
      sample = static_cast<uint8_t>(noise.range(0, 255));
    }
  }
  plan.mesh_names[0] = tmk::mesh_kind_name(plan.scene.left_mesh);
  plan.mesh_names[1] = tmk::mesh_kind_name(plan.scene.right_mesh);
  if (!o_.randomize) {
    tmk::MeshGrid* meshes[2] = {&plan.frame.left_mesh, &plan.frame.right_mesh};
    for (int camera = 0; camera < 2; ++camera) {
      if (row_up[camera]) {
        *meshes[camera] = row_up_mesh(width, height, up_left[camera]);
        plan.mesh_names[camera] = up_left[camera] ? kMeshUpLeft : kMeshRowUp;
      }
      if (fan[camera]) {
        *meshes[camera] = fan_mesh(width, height);
        plan.mesh_names[camera] = kMeshFan;
      }
      if (band[camera]) {
        *meshes[camera] = band_mesh(width, height, o_.band);
        plan.mesh_names[camera] = format("%s%d", kMeshBand, o_.band);
      }
    }
  }
  plan.config = tmk::Config::for_frame(static_cast<uint32_t>(width), static_cast<uint32_t>(height),
                                       static_cast<uint32_t>(levels));
  apply_settings(plan.config, index);
  if (o_.randomize) {
    tmk::Config& c = plan.config;
    c.outside_policy = static_cast<uint32_t>(draw.range(0, 1));
    if (draw.range(0, 1)) {
      c.census_count = static_cast<uint32_t>(draw.range(1, tmk::kMaxCensusPoints));
      for (int i = 0; i < tmk::kMaxCensusPoints; ++i) {
        c.census_dx[i] = static_cast<int>(draw.range(-3, 3));
        c.census_dy[i] = static_cast<int>(draw.range(-3, 3));
      }
    }
    if (draw.range(0, 1)) {
      for (int i = 0; i < tmk::kWeightEntries; ++i) {
        c.weight_table[i] = static_cast<uint8_t>(draw.range(0, 7));
      }
    }
    c.weight_shift = static_cast<uint32_t>(draw.range(0, 7));
    // A ratio above 64 of 256 invalidates nearly every pixel, so it is drawn
    // only one time in ten
    int64_t uniqueness_pick = draw.range(0, 9);
    c.uniqueness = uniqueness_pick < 5   ? 0
                   : uniqueness_pick < 9 ? static_cast<uint32_t>(draw.range(1, 63))
                                         : static_cast<uint32_t>(draw.range(64, 255));
    c.lr_enable = draw.range(0, 1);
    c.lr_threshold = static_cast<uint32_t>(draw.range(0, 3));
    c.median_enable = draw.range(0, 1);
    c.refine_enable = draw.range(0, 1);
    c.conf_gain = static_cast<uint32_t>(draw.range(0, 7));
    // The margin floor is drawn last, so every earlier draw of a seed is the
    // same as before it existed. A floor above 64 invalidates most pixels,
    // so three draws in ten take 0, five take 1 to 64 and two take 65 to 255.
    int64_t floor_pick = draw.range(0, 9);
    c.margin_floor = floor_pick < 3   ? 0
                     : floor_pick < 8 ? static_cast<uint32_t>(draw.range(1, 64))
                                      : static_cast<uint32_t>(draw.range(65, 255));
  }
  place(plan);
  if (o_.randomize) {
    const tmk::Config& c = plan.config;
    std::printf("frame %d drawn: %s, outside %u, census %u points, shift %u, uniqueness ratio %u floor %u, lr %d/%u, "
                "median %d, refine %d, gain %u\n",
                index, describe(plan).c_str(), c.outside_policy, c.census_count, c.weight_shift, c.uniqueness,
                c.margin_floor, c.lr_enable, c.lr_threshold, c.median_enable, c.refine_enable, c.conf_gain);
  }
  return plan;
}

void Test::place(Plan& plan) {
  tmk::Config& c = plan.config;
  bool padded = o_.layout == "padded" || o_.layout == "page";
  auto pad = [&](uint32_t stride) { return padded ? stride + 64 * static_cast<uint32_t>(random_.range(1, 4)) : stride; };
  c.src_ly_stride = pad(c.src_ly_stride);
  c.src_luv_stride = pad(c.src_luv_stride);
  c.src_ry_stride = pad(c.src_ry_stride);
  c.mesh_l_stride = pad(c.mesh_l_stride);
  c.mesh_r_stride = pad(c.mesh_r_stride);
  c.out_disp_stride = pad(c.out_disp_stride);
  c.out_conf_stride = pad(c.out_conf_stride);

  uint32_t largest = std::max(c.out_disp_stride, std::max(c.src_ly_stride, c.out_conf_stride)) * (c.height + 1);
  uint32_t slot = roundup(largest + 8192, kSlotAlign);
  uint32_t base = kRegionBase + static_cast<uint32_t>(plan.index % 2) * kRegionSpan;
  uint32_t next = 0;
  auto take = [&]() {
    uint32_t address = base + slot * next++;
    if (o_.layout == "page") {
      // Rows start 64 to 192 bytes below a 4 KB boundary
      address += 4096 - 64 * static_cast<uint32_t>(random_.range(1, 3));
    }
    return address;
  };
  c.src_ly_base = take();
  c.src_luv_base = take();
  c.src_ry_base = take();
  c.mesh_l_base = take();
  c.mesh_r_base = take();
  c.out_disp_base = take();
  c.out_conf_base = take();

  const tmk::StereoFrame& f = plan.frame;
  for (uint32_t y = 0; y < c.height; ++y) {
    env_.memory.write_block(c.src_ly_base + y * c.src_ly_stride, &f.left_y.pixels[y * c.width], c.width);
    env_.memory.write_block(c.src_ry_base + y * c.src_ry_stride, &f.right_y.pixels[y * c.width], c.width);
  }
  for (uint32_t y = 0; y < c.height / 2; ++y) {
    env_.memory.write_block(c.src_luv_base + y * c.src_luv_stride, &f.left_uv.pixels[y * c.width], c.width);
  }
  auto store_mesh = [&](const tmk::MeshGrid& mesh, uint32_t mesh_base, uint32_t stride) {
    for (int m = 0; m < mesh.nodes_y; ++m) {
      for (int n = 0; n < mesh.nodes_x; ++n) {
        int32_t values[2] = {mesh.x(n, m), mesh.y(n, m)};
        for (int k = 0; k < 2; ++k) {
          uint32_t address = mesh_base + static_cast<uint32_t>(m) * stride + 8u * static_cast<uint32_t>(n) + 4u * k;
          for (int b = 0; b < 4; ++b) {
            env_.memory.write_byte(address + b, static_cast<uint8_t>(static_cast<uint32_t>(values[k]) >> (8 * b)));
          }
        }
      }
    }
  };
  store_mesh(f.left_mesh, c.mesh_l_base, c.mesh_l_stride);
  store_mesh(f.right_mesh, c.mesh_r_base, c.mesh_r_stride);
}

void Test::program(const tmk::Config& config) {
  std::vector<std::pair<uint32_t, uint32_t>> census_words;
  for (uint32_t offset : config_offsets()) {
    uint32_t value = 0;
    config.read_register(offset, value);
    bool census_word = offset == tmk::reg::kCensusCount || offset >= tmk::reg::kCensusPoint0;
    if (census_unused_ && census_word) {
      // Random bits outside the fields, which the block must ignore
      uint32_t mask = offset == tmk::reg::kCensusCount ? kCensusCountMask : kCensusPointMask;
      census_words.emplace_back(offset, value);
      value |= static_cast<uint32_t>(random_.next()) & ~mask;
    }
    env_.write(offset, value);
  }

  // Read back the fields alone
  for (const auto& [offset, expected] : census_words) {
    uint32_t value = env_.read(offset);
    expect(value == expected,
           format("register 0x%03x reads 0x%08x after a write with bits outside its fields, expected 0x%08x", offset,
                  value, expected));
  }
}

void Test::start(Plan& plan) {
  env_.axi.queue_frame(plan.config);
  env_.write(tmk::reg::kCtrl, kCtrlStart);
  plan.start_cycle = env_.cycle();
}

uint64_t Test::frame_limit(const tmk::Config& config) const {
  if (o_.timeout) {
    return o_.timeout;
  }
  uint64_t groups = std::max<uint64_t>(2, config.ndisp / 16);
  return static_cast<uint64_t>(config.width) * config.height * groups * 12 + 400000;
}

std::string Test::describe(const Plan& plan) const {
  const tmk::Config& c = plan.config;
  std::string mode = c.sgm_enable ? format(" SGM P1 %u P2 %u", c.sgm_p1, c.sgm_p2) : "";
  std::string offset = c.search_offset ? format(" offset %u", c.search_offset) : "";
  std::string base = plan.scene.disparity_base ? format(" disparity base %d", plan.scene.disparity_base) : "";
  return format("%ux%u ndisp %u%s scene %s%s mesh %s/%s%s seed %llu frame %d", c.width, c.height, c.ndisp,
                offset.c_str(), plan.scene_name.c_str(), base.c_str(), plan.mesh_names[0].c_str(),
                plan.mesh_names[1].c_str(), mode.c_str(), static_cast<unsigned long long>(o_.seed), plan.index);
}

void Test::reset_and_probe(bool with_port) {
  env_.reset(8, with_port);
  // APB access in the first cycle after reset
  uint32_t id = env_.read(tmk::reg::kId);
  expect(id == tmk::kIdValue, format("ID read in the first cycle after reset gave 0x%08x", id));
  uint32_t status = env_.read(tmk::reg::kStatus);
  expect(status == kStatusReset, format("STATUS after reset 0x%02x, expected 0x%02x", status, kStatusReset));
  env_.write(tmk::reg::kIntEnable, kIntDone);
  seq_ = 0;
}

bool Test::run_until_traffic(uint64_t bursts, uint64_t limit) {
  return env_.wait(
      [this, bursts] {
        FrameTraffic* frame = env_.axi.current();
        return frame && frame->read_bursts >= bursts;
      },
      limit, format("%llu read bursts of the running frame", static_cast<unsigned long long>(bursts)));
}

// R is withheld from an output row on, so the engine runs dry. The block
// raises AWVALID only once every beat of the burst is buffered, so once no W
// beat has moved for a long stretch, no accepted or waiting AW may be owed W
// beats.
bool Test::starve(const Plan& plan) {
  const tmk::Config& c = plan.config;
  constexpr uint64_t kStarvedCycles = 1000;
  if (o_.starve_row >= static_cast<int>(c.height) || o_.starve_cycles < 2 * kStarvedCycles) {
    env_.failures.fail(env_.cycle(), format("--starve-at %d:%llu needs a row inside the frame and at least %llu cycles",
                                            o_.starve_row, static_cast<unsigned long long>(o_.starve_cycles),
                                            static_cast<unsigned long long>(2 * kStarvedCycles)));
    return false;
  }
  uint64_t beats = static_cast<uint64_t>(o_.starve_row) * 3 * c.width / 16;
  bool reached = env_.wait(
      [&] {
        FrameTraffic* frame = env_.axi.current();
        return frame && frame->write_beats >= beats;
      },
      frame_limit(c), format("write beats of output row %d", o_.starve_row));
  if (!reached) {
    return false;
  }
  env_.axi.hold_r(true);
  env_.run(o_.starve_cycles);
  uint64_t quiet = env_.cycle() - env_.axi.last_w_cycle();
  size_t owed = env_.axi.writes_waiting_for_data();
  bool aw_waiting = env_.axi.aw_waiting();
  std::printf("starved from output row %d for %llu cycles: last W beat %llu cycles before the end, %zu accepted bursts "
              "owed W beats, AWVALID waiting %d\n",
              o_.starve_row, static_cast<unsigned long long>(o_.starve_cycles), static_cast<unsigned long long>(quiet),
              owed, aw_waiting);
  expect(quiet >= kStarvedCycles, format("cover: W beats still moved %llu cycles before the end of the withheld R, so "
                                         "the engine did not run dry",
                                         static_cast<unsigned long long>(quiet)));
  expect(owed == 0 && !aw_waiting,
         format("no W beat for %llu cycles while %zu accepted bursts are owed W beats and AWVALID waiting is %d, so an AW "
                "was raised before its burst was buffered",
                static_cast<unsigned long long>(quiet), owed, aw_waiting));
  env_.axi.hold_r(false);
  return true;
}

// The specification ends a frame only when the last B response of both output
// planes has returned. The plane hold keeps back the held plane's responses, so
// the other plane's last B returns long before the held plane's last B. Through
// that stretch the block is polled: INT_STATUS.DONE, the FULL bit of the record
// the frame will write and irq_o must stay clear and STATUS.BUSY set. A value
// counts only when its read was sampled before the held B was accepted.
bool Test::watch_held_plane(const Plan& plan) {
  constexpr uint64_t kPollGap = 200;
  constexpr uint64_t kFewestPolls = 8;
  const PlaneHold& hold = env_.axi.plane_hold();
  const char* names[2] = {"disparity", "confidence"};
  int held = hold.plane;
  int other = 1 - held;
  FrameTraffic* frame = env_.axi.current();
  if (!frame) {
    env_.failures.fail(env_.cycle(), "plane hold: no frame on the port after START");
    return false;
  }
  bool reached = env_.wait([&] { return frame->plane_closed[0] || frame->plane_closed[1] || env_.irq(); },
                           frame_limit(plan.config), "the last B response of either output plane");
  if (!reached) {
    return false;
  }
  if (!frame->plane_closed[other]) {
    std::string seen = frame->plane_closed[held] ? "the held plane's last B response was accepted first"
                                                 : "irq_o rose before either plane's last B response";
    env_.failures.fail(env_.cycle(),
                       format("cover: the %s plane is held, but %s (last AW of the disparity plane at START + %lld, of "
                              "the confidence plane at START + %lld). B responses return in AW order, so the held "
                              "plane's last AW must come after the other plane's",
                              names[held], seen.c_str(),
                              static_cast<long long>(frame->plane_last_aw_cycle[0] - plan.start_cycle),
                              static_cast<long long>(frame->plane_last_aw_cycle[1] - plan.start_cycle)));
    return true;
  }

  int index = static_cast<int>(seq_ % 2);
  uint64_t polls = 0;
  bool failed = false;
  uint64_t give_up = env_.cycle() + frame_limit(plan.config);
  auto before_held = [&] { return !frame->plane_closed[held]; };
  while (before_held() && !failed) {
    uint32_t interrupts = env_.read(tmk::reg::kIntStatus);
    bool valid = before_held();
    uint32_t records = env_.read(tmk::reg::kRecAck);
    valid = valid && before_held();
    uint32_t status = env_.read(tmk::reg::kStatus);
    valid = valid && before_held();
    bool interrupt = env_.irq();
    if (!valid) {
      break;
    }
    ++polls;
    if ((interrupts & kIntDone) || (records & (1u << index)) || !(status & kStatusBusy) || interrupt) {
      failed = true;
      env_.failures.fail(env_.cycle(),
                         format("frame %u ended before the last B response of the %s plane: INT_STATUS 0x%x, REC_ACK "
                                "0x%x, STATUS 0x%02x and irq_o %d, %llu cycles after the last B response of the %s "
                                "plane, with %zu write bursts open",
                                seq_, names[held], interrupts, records, status, interrupt,
                                static_cast<unsigned long long>(env_.cycle() - frame->plane_last_b_cycle[other]),
                                names[other], env_.axi.writes_outstanding()));
    }
    for (uint64_t tick = 0; tick < kPollGap && before_held(); ++tick) {
      env_.tick();
    }
    if (before_held() && env_.cycle() >= give_up) {
      env_.hang(format("the last B response of the held %s plane", names[held]));
      return false;
    }
  }

  if (failed) {
    return true;
  }
  uint64_t gap = frame->plane_last_b_cycle[held] - frame->plane_last_b_cycle[other];
  ++held_plane_frames_checked_;
  std::printf("RESULT plane hold: last B of the %s plane at START + %llu, of the held %s plane %llu cycles later, %llu "
              "polls in between without an end\n",
              names[other], static_cast<unsigned long long>(frame->plane_last_b_cycle[other] - plan.start_cycle),
              names[held], static_cast<unsigned long long>(gap), static_cast<unsigned long long>(polls));
  expect(gap >= hold.cycles / 2,
         format("cover: the held %s plane's last B came only %llu cycles after the %s plane's, less than half the "
                "hold of %u cycles",
                names[held], static_cast<unsigned long long>(gap), names[other], hold.cycles));
  expect(polls >= kFewestPolls,
         format("cover: %llu polls between the last B responses of the two planes, at least %llu expected",
                static_cast<unsigned long long>(polls), static_cast<unsigned long long>(kFewestPolls)));
  return true;
}

bool Test::start_running(Plan& plan) {
  start(plan);
  return run_until_traffic(4, frame_limit(plan.config));
}

// ---------------------------------------------------------------------------
// Completion and checks
// ---------------------------------------------------------------------------

bool Test::wait_end(const tmk::Config& config, Record& record, FrameTraffic*& traffic, bool acknowledge) {
  traffic = nullptr;
  uint32_t interrupts = 0;
  if (!env_.wait_interrupt(frame_limit(config), interrupts)) {
    return false;
  }
  if (!env_.axi.finished().empty()) {
    traffic = env_.axi.finished().back().get();
  }
  expect(interrupts & kIntDone, format("interrupt without DONE, INT_STATUS 0x%x", interrupts));
  int index = static_cast<int>(seq_ % 2);
  uint32_t full = env_.read(tmk::reg::kRecAck);
  expect(full & (1u << index), format("record %d not full after frame %u ended (REC_ACK 0x%x)", index, seq_, full));
  record = env_.read_record(index);
  expect(record.seq == seq_, format("record %d holds sequence %u, expected %u", index, record.seq, seq_));
  expect(((interrupts & kIntError) != 0) == (record.cause != 0),
         format("INT_STATUS 0x%x does not agree with cause 0x%x", interrupts, record.cause));
  // A frame ends only after its last B response and with no read outstanding,
  // whether it ends normally or with a cause. The port is judged before the
  // edge on which irq_o is first seen high, which allows one cycle for the
  // flop that drives irq_o. A pending frame launches at the earliest in the
  // cycle in which irq_o rises, so an AR of it counted here would have to be
  // raised in its launch cycle.
  if (traffic && traffic->ended) {
    expect(traffic->writes_open_at_end == 0 && traffic->w_beats_waiting_at_end == 0 && !traffic->aw_valid_at_end &&
               !traffic->w_valid_at_end,
           format("frame %u ended (irq_o rose) with %llu write bursts not answered on B, %llu W beats waiting for an "
                  "AW, AWVALID %d and WVALID %d",
                  seq_, static_cast<unsigned long long>(traffic->writes_open_at_end),
                  static_cast<unsigned long long>(traffic->w_beats_waiting_at_end), traffic->aw_valid_at_end,
                  traffic->w_valid_at_end));
    expect(traffic->reads_open_at_end == 0 && !traffic->ar_valid_at_end,
           format("frame %u ended (irq_o rose) with cause 0x%x while %llu read bursts were outstanding and ARVALID was "
                  "%d, next START %s: %s",
                  seq_, record.cause, static_cast<unsigned long long>(traffic->reads_open_at_end),
                  traffic->ar_valid_at_end, traffic->next_queued_at_end ? "pending" : "not pending",
                  traffic->reads_at_end.c_str()));
  }
  if (acknowledge) {
    env_.write(tmk::reg::kRecAck, 1u << index);
  }
  ++seq_;
  return true;
}

void Test::check_coverage(const FrameTraffic& traffic) {
  const PlaneWindow* planes[2] = {&traffic.layout.disparity, &traffic.layout.confidence};
  const std::vector<uint8_t>* counts[2] = {&traffic.disparity_count, &traffic.confidence_count};
  for (int p = 0; p < 2; ++p) {
    size_t missing = 0;
    size_t first = SIZE_MAX;
    for (size_t i = 0; i < counts[p]->size(); ++i) {
      if ((*counts[p])[i] != 1) {
        ++missing;
        if (first == SIZE_MAX) {
          first = i;
        }
      }
    }
    if (missing) {
      uint32_t row_bytes = planes[p]->row_bytes;
      env_.failures.fail(env_.cycle(),
                         format("MISMATCH %s plane: %zu bytes not written exactly once, first at row %zu byte %zu (count %u)",
                                planes[p]->name.c_str(), missing, first / row_bytes, first % row_bytes,
                                (*counts[p])[first]));
    }
  }
}

// Every pixel of the row must be invalid, read straight from memory and
// independent of the model comparison
void Test::check_invalid_row(const Plan& plan) {
  const tmk::Config& c = plan.config;
  if (o_.expect_invalid_row >= static_cast<int>(c.height)) {
    env_.failures.fail(env_.cycle(), format("--expect-invalid-row %d is outside a frame of %u rows", o_.expect_invalid_row,
                                            c.height));
    return;
  }
  uint32_t y = static_cast<uint32_t>(o_.expect_invalid_row);
  uint32_t wrong = 0;
  for (uint32_t x = 0; x < c.width; ++x) {
    uint32_t address = c.out_disp_base + y * c.out_disp_stride + 2 * x;
    uint32_t disparity = env_.memory.read_byte(address) | (env_.memory.read_byte(address + 1) << 8);
    uint32_t confidence = env_.memory.read_byte(c.out_conf_base + y * c.out_conf_stride + x);
    if (disparity == 0xFFFF && confidence == 0) {
      continue;
    }
    if (wrong < 8) {
      env_.failures.fail(env_.cycle(), format("MISMATCH pixel (%u, %u) of %s: expected invalid (0xFFFF, confidence 0), "
                                              "got 0x%04x and %u",
                                              x, y, describe(plan).c_str(), disparity, confidence));
    }
    ++wrong;
  }
  ++invalid_rows_checked_;
  std::printf("RESULT invalid row %u: %u of %u pixels not invalid\n", y, wrong, c.width);
  if (wrong) {
    env_.failures.fail(env_.cycle(), format("MISMATCH %u pixels of row %u are valid or carry a confidence", wrong, y));
  }
}

// Pixels x < o have no candidate, so they must be invalid with confidence 0
// whatever the scene. Read from memory, independent of the model.
void Test::check_no_candidate(const Plan& plan) {
  const tmk::Config& c = plan.config;
  uint32_t columns = std::min(c.search_offset, c.width);
  uint32_t wrong = 0;
  for (uint32_t y = 0; y < c.height; ++y) {
    for (uint32_t x = 0; x < columns; ++x) {
      uint16_t disparity = written_disparity(env_.memory, c, x, y);
      uint8_t confidence = written_confidence(env_.memory, c, x, y);
      if (disparity == tmk::kInvalidDisparity && confidence == 0) {
        continue;
      }
      if (wrong < 8) {
        env_.failures.fail(env_.cycle(), format("MISMATCH pixel (%u, %u) of %s has no candidate and must be invalid with "
                                                "confidence 0, got 0x%04x and %u",
                                                x, y, describe(plan).c_str(), disparity, confidence));
      }
      ++wrong;
    }
  }
  ++no_candidate_frames_checked_;
  std::printf("RESULT pixels without a candidate (x < %u): %u of %u not invalid with confidence 0\n", c.search_offset,
              wrong, columns * c.height);
  if (wrong) {
    env_.failures.fail(env_.cycle(), format("MISMATCH %u pixels without a candidate are valid or carry a confidence", wrong));
  }
}

// The outcome of a uniform gray frame, worked out from the specification's
// algorithm and read from memory, independent of the model. Every census code
// is 0 and every weight is w0 = weight(0), so the only nonzero costs are the
// N of columns c < d whose match lies left of column 0. With K = N w0^2 rows(y)
// and lo = max(0, x - 15), the first column of the window, H(d) is
// K max(0, d - lo), so d1 = 0, C1 = 0 and C2 = H(2) = K m with m = max(0, 2 - lo),
// which is 2K up to x = 15, K at x = 16 and 0 from x = 17 on (or when w0 is 0).
// The total weight is Wt = w0^2 rows(y) cols(x), so the margin test fails when
// 512 N m < f cols(x), where cols(x) is the number of window columns inside
// the frame. At any floor above 0 it fails on the ties from x = 17 on, and a
// large floor at a small N also fails some pixels with x from 2 to 16. A valid
// pixel with C2 above 0 has confidence 255, every other pixel 0. Neither the
// left-right check (every dR is 0), the median nor refinement (d1 = 0) changes
// this outcome.
// With a search offset o the candidates are o to min(o + D - 1, x), H still
// never falls as d grows, so d1 = o, and pixels x < o have no candidate and are
// invalid with confidence 0. C1 = K m1 and C2 = H(o + 2) = K m2 with
// m1 = max(0, o - lo) and m2 = max(0, o + 2 - lo), so the ratio test fails when
// 256 m1 >= (256 - r) m2, the margin test when 512 N (m2 - m1) < f cols(x), and
// a valid pixel has confidence min(255, floor(256 (m2 - m1) / m2) << GAIN). The
// right view still gives dR = o: Hn(xr + d, d) is 0 from xr = 15 on, and below
// it rises with d up to d = 15 - xr and is flat beyond, so the lowest level wins.
void Test::check_gray(const Plan& plan) {
  const tmk::Config& c = plan.config;
  const tmk::StereoFrame& f = plan.frame;
  auto uniform = [](const tmk::Image8& image, size_t first, size_t step) {
    for (size_t i = first; i < image.pixels.size(); i += step) {
      if (image.pixels[i] != image.pixels[first]) {
        return false;
      }
    }
    return image.pixels.size() > first;
  };
  bool flat = uniform(f.left_y, 0, 1) && uniform(f.right_y, 0, 1) && uniform(f.left_uv, 0, 2) && uniform(f.left_uv, 1, 2);
  const char* identity = tmk::mesh_kind_name(tmk::MeshKind::kIdentity);
  if (!flat || plan.mesh_names[0] != identity || plan.mesh_names[1] != identity) {
    env_.failures.fail(env_.cycle(), format("--expect-gray needs uniform source planes and identity meshes, %s has %s",
                                            describe(plan).c_str(), flat ? "another mesh" : "a plane that is not uniform"));
    return;
  }
  if (c.sgm_enable) {
    check_gray_sgm(plan);
    return;
  }
  bool with_confidence = o_.compare == "all";
  bool zero_weight = c.weight_table[0] == 0;
  int64_t radius = tmk::kWindowRadius;
  int64_t last_column = static_cast<int64_t>(c.width) - 1;
  int64_t offset = c.search_offset;
  int64_t ratio = c.uniqueness;
  uint32_t invalid = 0;
  uint32_t margin_only = 0;
  uint32_t valid = 0;
  uint32_t wrong = 0;
  uint32_t no_candidate = 0;
  for (uint32_t y = 0; y < c.height; ++y) {
    for (uint32_t x = 0; x < c.width; ++x) {
      int64_t column = x;
      int64_t first = std::max<int64_t>(0, column - radius);
      int64_t columns = std::min(last_column, column + radius) - first + 1;
      int64_t best_columns = std::max<int64_t>(0, offset - first);
      int64_t left_columns = std::max<int64_t>(0, offset + 2 - first);
      bool candidate = column >= offset;
      bool second = column >= offset + 2;
      bool second_zero = zero_weight || left_columns == 0;
      bool ratio_fails = ratio != 0 && second && (zero_weight || 256 * best_columns >= (256 - ratio) * left_columns);
      bool margin_fails = second && !zero_weight &&
                          512 * int64_t{c.census_count} * (left_columns - best_columns) < int64_t{c.margin_floor} * columns;
      bool fails = !candidate || ratio_fails || margin_fails;
      uint16_t expected = fails ? tmk::kInvalidDisparity : static_cast<uint16_t>(16 * offset);
      int64_t quotient = second_zero ? 0 : 256 * (left_columns - best_columns) / left_columns;
      uint8_t expected_confidence =
          !fails && second && !second_zero ? static_cast<uint8_t>(std::min<int64_t>(255, quotient << c.conf_gain)) : 0;
      no_candidate += !candidate;
      uint16_t disparity = written_disparity(env_.memory, c, x, y);
      uint8_t confidence = written_confidence(env_.memory, c, x, y);
      if (disparity == expected && (!with_confidence || confidence == expected_confidence)) {
        ++(fails ? invalid : valid);
        margin_only += margin_fails && !ratio_fails;
        continue;
      }
      if (wrong < 8) {
        env_.failures.fail(env_.cycle(), format("MISMATCH pixel (%u, %u) of %s: a gray frame at uniqueness ratio %u "
                                                "floor %u gives 0x%04x with confidence %u, got 0x%04x and %u",
                                                x, y, describe(plan).c_str(), c.uniqueness, c.margin_floor, expected,
                                                expected_confidence, disparity, confidence));
      }
      ++wrong;
    }
  }
  ++gray_frames_checked_;
  std::printf("RESULT gray frame at uniqueness ratio %u floor %u offset %u: %u pixels invalid (%u without a candidate, "
              "%u by the margin test alone) and %u valid at disparity %u as the algorithm gives, %u differ%s\n",
              c.uniqueness, c.margin_floor, c.search_offset, invalid, no_candidate, margin_only, valid, c.search_offset,
              wrong, with_confidence ? ", confidences compared too" : "");
  if (wrong) {
    env_.failures.fail(env_.cycle(), format("MISMATCH %u pixels of the gray frame differ from the specification", wrong));
  }
}

// The same in SGM mode. Every cost C(x, y, d) is 0 for d <= x and N beyond,
// and the candidates of pixel (x, y) are d <= x. Paths 2 and 3 come from columns
// x and x+1, where every candidate level costs 0 all the way back, so their L
// is 0 there. Level 0 costs 0 everywhere, so every M_r is 0 and L_r(p, 0) is 0.
// A path from the left reaches level d of column x either from level 0 of its
// start column s0, climbing one level per column at P1 each, or over levels
// that cost N each on the columns where they exceed the column, or by the cap
// P2. Its cheapest L is min(P2, max(0, d - s0) m) with m = min(N, P1). Path 0
// starts at column 0 and path 1 at column s = max(0, x - y), so
//   S(x, y, d) = min(P2, d m) + min(P2, max(0, d - s) m)
// for every candidate. Then d1 = 0 and C1 = 0, and for x >= 2 C2 = S(x, y, 2).
// The ratio test fails exactly where C2 is 0 (P1 or P2 at 0), and with Wt = 512
// the margin test fails where C2 < f. A valid pixel with C2 above 0 has
// confidence 255, every other pixel 0. The right view takes dR = 0 from
// S(xr, y, 0) = 0, so the left-right check passes, and neither the median nor
// refinement changes a disparity of 0.
// With a search offset o every window cost of a pixel x < o is N, so paths 0
// and 1 carry the same L at every level there and restart from C at the first
// column x >= o that they reach, and paths 2 and 3 stay 0 at every candidate.
// S(x, y, o + k) is then the sum above at column x - o and level k, so d1 = o,
// C2 = S(x, y, o + 2) from the formula at x - o, dR = o, and pixels x < o have no
// candidate.
void Test::check_gray_sgm(const Plan& plan) {
  const tmk::Config& c = plan.config;
  bool with_confidence = o_.compare == "all";
  int64_t step = std::min<int64_t>(c.census_count, c.sgm_p1);
  int64_t cap = c.sgm_p2;
  uint32_t invalid = 0;
  uint32_t margin_only = 0;
  uint32_t valid = 0;
  uint32_t wrong = 0;
  uint32_t second_costs[3] = {0, 0, 0};
  int64_t lowest = INT64_MAX;
  int64_t highest = -1;
  int64_t offset = c.search_offset;
  for (uint32_t y = 0; y < c.height; ++y) {
    for (uint32_t x = 0; x < c.width; ++x) {
      int64_t column = static_cast<int64_t>(x) - offset;
      bool candidate = column >= 0;
      bool second = column >= 2;
      int64_t start = std::max<int64_t>(0, column - static_cast<int64_t>(y));
      int64_t second_cost = std::min(cap, 2 * step) + std::min(cap, std::max<int64_t>(0, 2 - start) * step);
      bool ratio_fails = c.uniqueness != 0 && second && second_cost == 0;
      bool margin_fails = second && second_cost < int64_t{c.margin_floor};
      bool fails = !candidate || ratio_fails || margin_fails;
      uint16_t expected = fails ? tmk::kInvalidDisparity : static_cast<uint16_t>(16 * offset);
      uint8_t expected_confidence = !fails && second && second_cost > 0 ? 255 : 0;
      if (second) {
        ++second_costs[std::min<int64_t>(start, 2)];
        lowest = std::min(lowest, second_cost);
        highest = std::max(highest, second_cost);
      }
      uint16_t disparity = written_disparity(env_.memory, c, x, y);
      uint8_t confidence = written_confidence(env_.memory, c, x, y);
      if (disparity == expected && (!with_confidence || confidence == expected_confidence)) {
        ++(fails ? invalid : valid);
        margin_only += margin_fails && !ratio_fails;
        continue;
      }
      if (wrong < 8) {
        env_.failures.fail(env_.cycle(), format("MISMATCH pixel (%u, %u) of %s: a gray frame in SGM mode at uniqueness "
                                                "ratio %u floor %u has C2 %lld and gives 0x%04x with confidence %u, got "
                                                "0x%04x and %u",
                                                x, y, describe(plan).c_str(), c.uniqueness, c.margin_floor,
                                                static_cast<long long>(second_cost), expected, expected_confidence,
                                                disparity, confidence));
      }
      ++wrong;
    }
  }
  ++gray_frames_checked_;
  std::printf("RESULT gray frame in SGM mode (P1 %u, P2 %u, N %u, offset %u) at uniqueness ratio %u floor %u: C2 from %lld to %lld "
              "(path 1 starting at column x, x-1 and x-2 or before: %u, %u and %u pixels), %u pixels invalid (%u by the "
              "margin test alone) and %u valid at disparity 0 as the algorithm gives, %u differ%s\n",
              c.sgm_p1, c.sgm_p2, c.census_count, c.search_offset, c.uniqueness, c.margin_floor,
              static_cast<long long>(lowest),
              static_cast<long long>(highest), second_costs[0], second_costs[1], second_costs[2], invalid, margin_only,
              valid, wrong, with_confidence ? ", confidences compared too" : "");
  if (wrong) {
    env_.failures.fail(env_.cycle(), format("MISMATCH %u pixels of the gray frame differ from the specification", wrong));
  }
}

// The uniqueness test and the margin test recomputed from the model's C1, C2
// and Wt. The model keeps them apart (unique_fail is the ratio rule alone), so
// each is compared with its own rule. A pixel that fails either is invalid in
// memory whatever the rest of the configuration does. The frame must also
// contain what --expect-unique names, or the rule was not exercised.
void Test::check_uniqueness(const Plan& plan, const tmk::FrameResult& model) {
  const tmk::Config& c = plan.config;
  bool needs_ratio = false;
  bool needs_floor = false;
  for (const std::string& kind : o_.expect_unique) {
    needs_ratio |= kind == "ties" || kind == "ratio";
    needs_floor |= kind == "margin";
  }
  if ((needs_ratio && c.uniqueness == 0) || (needs_floor && c.margin_floor == 0)) {
    env_.failures.fail(env_.cycle(), format("--expect-unique needs UNIQUENESS RATIO above 0 for ties and ratio and FLOOR "
                                            "above 0 for margin, the frame has ratio %u and floor %u",
                                            c.uniqueness, c.margin_floor));
    return;
  }
  int64_t ratio = c.uniqueness;
  int64_t floor_value = c.margin_floor;
  bool with_confidence = o_.compare == "all";
  uint32_t ties = 0;
  uint32_t zero_ties = 0;
  uint32_t other_fails = 0;
  uint32_t passes = 0;
  uint32_t boundary = 0;
  uint32_t margin_failed = 0;
  uint32_t margin_only = 0;
  uint32_t both_pass = 0;
  uint32_t margin_boundary = 0;
  uint32_t off_rule = 0;
  uint32_t kept = 0;
  for (uint32_t y = 0; y < c.height; ++y) {
    for (uint32_t x = 0; x < c.width; ++x) {
      size_t i = model.index(static_cast<int>(x), static_cast<int>(y));
      int64_t c1 = static_cast<int64_t>(model.best_cost[i]);
      int64_t c2 = static_cast<int64_t>(model.second_cost[i]);
      int64_t total = model.total_weight[i];
      bool exists = model.second_exists[i] != 0;
      bool ratio_fails = ratio != 0 && exists && 256 * c1 >= (256 - ratio) * c2;
      bool margin_fail = exists && 512 * (c2 - c1) < floor_value * total;
      if (ratio_fails != (model.unique_fail[i] != 0) || margin_fail != (model.margin_fail[i] != 0)) {
        if (off_rule < 8) {
          env_.failures.fail(env_.cycle(), format("MODEL pixel (%u, %u) of %s: C1 %lld, C2 %lld (exists %d), Wt %lld at "
                                                  "ratio %lld floor %lld fail the uniqueness test by the specification "
                                                  "%d, by the model %u, and the margin test by the specification %d, by "
                                                  "the model %u",
                                                  x, y, describe(plan).c_str(), static_cast<long long>(c1),
                                                  static_cast<long long>(c2), exists, static_cast<long long>(total),
                                                  static_cast<long long>(ratio), static_cast<long long>(floor_value),
                                                  ratio_fails, model.unique_fail[i], margin_fail, model.margin_fail[i]));
        }
        ++off_rule;
      }
      if (!exists) {
        continue;
      }
      boundary += ratio != 0 && 256 * c1 == (256 - ratio) * c2;
      margin_boundary += floor_value != 0 && 512 * (c2 - c1) == floor_value * total;
      margin_failed += margin_fail;
      margin_only += margin_fail && !ratio_fails;
      both_pass += !margin_fail && !ratio_fails;
      if (ratio_fails && c1 == c2) {
        ++ties;
        zero_ties += c1 == 0;
      } else if (ratio_fails) {
        ++other_fails;
      } else {
        ++passes;
      }
      if (!ratio_fails && !margin_fail) {
        continue;
      }
      uint16_t disparity = written_disparity(env_.memory, c, x, y);
      uint8_t confidence = written_confidence(env_.memory, c, x, y);
      if (disparity == tmk::kInvalidDisparity && (!with_confidence || confidence == 0)) {
        continue;
      }
      if (kept < 8) {
        env_.failures.fail(env_.cycle(), format("MISMATCH pixel (%u, %u) of %s fails the %s (C1 %lld, C2 %lld, Wt %lld, "
                                                "ratio %lld, floor %lld) and must be invalid with confidence 0, got "
                                                "0x%04x and %u",
                                                x, y, describe(plan).c_str(),
                                                ratio_fails && margin_fail ? "uniqueness and the margin test"
                                                : ratio_fails              ? "uniqueness test"
                                                                           : "margin test",
                                                static_cast<long long>(c1), static_cast<long long>(c2),
                                                static_cast<long long>(total), static_cast<long long>(ratio),
                                                static_cast<long long>(floor_value), disparity, confidence));
      }
      ++kept;
    }
  }
  ++uniqueness_frames_checked_;
  std::printf("RESULT uniqueness at ratio %lld: %u ties failed (%u at cost 0), %u pixels with C1 < C2 failed, %u passed, "
              "%u on the boundary 256 C1 = (256 - r) C2\n",
              static_cast<long long>(ratio), ties, zero_ties, other_fails, passes, boundary);
  std::printf("RESULT margin at floor %lld: %u pixels failed, %u of them passing the ratio test, %u passed both tests, "
              "%u on the boundary 512 (C2 - C1) = f Wt; %u failing pixels not invalid in memory, %u model outcomes off "
              "the rules\n",
              static_cast<long long>(floor_value), margin_failed, margin_only, both_pass, margin_boundary, kept, off_rule);
  if (kept) {
    env_.failures.fail(env_.cycle(), format("MISMATCH %u pixels fail the uniqueness or the margin test but are not "
                                            "invalid",
                                            kept));
  }
  if (off_rule) {
    env_.failures.fail(env_.cycle(), format("MODEL %u uniqueness or margin outcomes of the model differ from the "
                                            "specification's rules",
                                            off_rule));
  }
  for (const std::string& kind : o_.expect_unique) {
    if (kind == "ties") {
      expect(ties > 0 && zero_ties > 0,
             format("--expect-unique ties: %u failing ties, %u of them at cost 0, and both must be above 0", ties,
                    zero_ties));
    } else if (kind == "ratio") {
      expect(other_fails > 0 && passes > 0,
             format("--expect-unique ratio: %u pixels with C1 < C2 failed and %u passed, and both must be above 0",
                    other_fails, passes));
    } else if (kind == "margin") {
      expect(margin_only > 0 && both_pass > 0,
             format("--expect-unique margin: %u pixels passed the ratio test and failed the margin test, %u passed "
                    "both, and both must be above 0",
                    margin_only, both_pass));
    }
  }
}

// The colour distances that the frame's weights look up, counted over every
// pair of a pixel and a neighbour inside the frame within the window, once per
// pair and without the centre, for each pass. Distance 32 stands for 32 and
// beyond. A test of the weight table names how many distances from 0 up must
// occur in both passes, so that a table whose entries differ is exercised
// entry by entry.
void Test::check_weights(const Plan& plan, const tmk::FrameResult& model) {
  const tmk::Config& c = plan.config;
  const int beyond = 32;
  std::vector<uint64_t> vertical(beyond + 1, 0);
  std::vector<uint64_t> horizontal(beyond + 1, 0);
  int width = static_cast<int>(c.width);
  int height = static_cast<int>(c.height);
  auto bucket = [&](size_t p, size_t q) { return std::min(beyond, tmk::yuv_distance(model, p, q) >> c.weight_shift); };
  for (int y = 0; y < height; ++y) {
    for (int x = 0; x < width; ++x) {
      size_t p = model.index(x, y);
      for (int k = 1; k <= tmk::kWindowRadius; ++k) {
        if (y + k < height) {
          ++vertical[static_cast<size_t>(bucket(p, model.index(x, y + k)))];
        }
        if (x + k < width) {
          ++horizontal[static_cast<size_t>(bucket(p, model.index(x + k, y)))];
        }
      }
    }
  }
  std::string missing;
  std::string counts;
  for (int d = 0; d <= beyond; ++d) {
    counts += format(" %d:%llu/%llu", d, static_cast<unsigned long long>(vertical[static_cast<size_t>(d)]),
                     static_cast<unsigned long long>(horizontal[static_cast<size_t>(d)]));
    if (d < o_.expect_weights && (vertical[static_cast<size_t>(d)] == 0 || horizontal[static_cast<size_t>(d)] == 0)) {
      missing += format(" %d", d);
    }
  }
  ++weight_frames_checked_;
  std::printf("RESULT weights of %s at shift %u, vertical/horizontal pairs per distance (32 and beyond last):%s\n",
              describe(plan).c_str(), c.weight_shift, counts.c_str());
  expect(missing.empty(), format("--expect-weights %d: distances%s do not occur in both passes", o_.expect_weights,
                                 missing.c_str()));
}

// The counters of the record against the traffic that the memory gave the
// frame by address. A good frame is also held to the floor that its
// configuration sets. The number of line fetches beyond that floor depends on
// the cache, which the specification leaves open.
void Test::check_counters(const tmk::Config& config, const Record& record, const FrameTraffic& traffic, bool good,
                          const std::string& what) {
  expect(record.read_bursts == traffic.read_bursts,
         format("%s: REC_RD_BURSTS %u, memory saw %llu AR", what.c_str(), record.read_bursts,
                static_cast<unsigned long long>(traffic.read_bursts)));
  expect(record.write_bursts == traffic.write_bursts,
         format("%s: REC_WR_BURSTS %u, memory saw %llu AW", what.c_str(), record.write_bursts,
                static_cast<unsigned long long>(traffic.write_bursts)));
  expect(record.miss_left == traffic.left_lines && record.miss_right == traffic.right_lines,
         format("%s: REC_MISS_LEFT %u and REC_MISS_RIGHT %u, memory saw %llu left and %llu right line reads", what.c_str(),
                record.miss_left, record.miss_right, static_cast<unsigned long long>(traffic.left_lines),
                static_cast<unsigned long long>(traffic.right_lines)));
  expect(traffic.b_responses == traffic.write_bursts,
         format("%s: %llu B responses returned within the frame for %llu AW", what.c_str(),
                static_cast<unsigned long long>(traffic.b_responses),
                static_cast<unsigned long long>(traffic.write_bursts)));
  if (!good) {
    std::printf("counters of %s: %u AR (%llu left lines, %llu right lines, %llu mesh), %u AW, %llu B\n", what.c_str(),
                record.read_bursts, static_cast<unsigned long long>(traffic.left_lines),
                static_cast<unsigned long long>(traffic.right_lines), static_cast<unsigned long long>(traffic.mesh_bursts),
                record.write_bursts, static_cast<unsigned long long>(traffic.b_responses));
    return;
  }

  TrafficFloor floor = traffic_floor(config, env_.memory);
  const char* cameras[2] = {"left", "right"};
  for (int camera = 0; camera < 2; ++camera) {
    size_t missing = 0;
    uint32_t first = 0;
    for (uint32_t line : floor.lines[camera]) {
      if (!traffic.lines_read[camera].count(line)) {
        first = missing++ ? std::min(first, line) : line;
      }
    }
    expect(missing == 0, format("%s: %zu %s source lines that hold a tap were never fetched in the frame, the lowest "
                                "at 0x%08x",
                                what.c_str(), missing, cameras[camera], first));
  }
  size_t mesh_beats_missing = 0;
  for (int mesh = 0; mesh < 2; ++mesh) {
    mesh_beats_missing += static_cast<size_t>(
        std::count(traffic.mesh_beats_read[mesh].begin(), traffic.mesh_beats_read[mesh].end(), 0));
  }
  expect(mesh_beats_missing == 0,
         format("%s: %zu beats of the node row windows were never read in the frame", what.c_str(), mesh_beats_missing));
  expect(traffic.disparity_page_splits == floor.disparity_splits &&
             traffic.confidence_page_splits == floor.confidence_splits,
         format("%s: write bursts ending on a 4 KB boundary inside a row: %llu disparity and %llu confidence, the "
                "layout has %llu and %llu such boundaries",
                what.c_str(), static_cast<unsigned long long>(traffic.disparity_page_splits),
                static_cast<unsigned long long>(traffic.confidence_page_splits),
                static_cast<unsigned long long>(floor.disparity_splits),
                static_cast<unsigned long long>(floor.confidence_splits)));
  uint64_t read_floor = floor.lines[0].size() + floor.lines[1].size() + floor.mesh_bursts;
  expect(record.read_bursts >= read_floor && record.miss_left >= floor.lines[0].size() &&
             record.miss_right >= floor.lines[1].size() && record.write_bursts >= floor.write_bursts,
         format("%s: REC_RD_BURSTS %u, REC_MISS_LEFT %u, REC_MISS_RIGHT %u and REC_WR_BURSTS %u, the configuration "
                "needs at least %llu, %zu, %zu and %llu",
                what.c_str(), record.read_bursts, record.miss_left, record.miss_right, record.write_bursts,
                static_cast<unsigned long long>(read_floor), floor.lines[0].size(), floor.lines[1].size(),
                static_cast<unsigned long long>(floor.write_bursts)));
  std::printf("counters of %s: REC_RD_BURSTS %u (floor %llu), REC_MISS_LEFT %u (%zu distinct, floor %zu), "
              "REC_MISS_RIGHT %u (%zu distinct, floor %zu), mesh bursts %llu (floor %llu), REC_WR_BURSTS %u (floor "
              "%llu, %llu and %llu split at 4 KB), B %llu, first request before the frame before was closed %d\n",
              what.c_str(), record.read_bursts, static_cast<unsigned long long>(read_floor), record.miss_left,
              traffic.lines_read[0].size(), floor.lines[0].size(), record.miss_right, traffic.lines_read[1].size(),
              floor.lines[1].size(), static_cast<unsigned long long>(traffic.mesh_bursts),
              static_cast<unsigned long long>(floor.mesh_bursts), record.write_bursts,
              static_cast<unsigned long long>(floor.write_bursts),
              static_cast<unsigned long long>(traffic.disparity_page_splits),
              static_cast<unsigned long long>(traffic.confidence_page_splits),
              static_cast<unsigned long long>(traffic.b_responses),
              traffic.requested_before_close);
}

// REC_CYCLES runs from launch to the end of the frame, and a frame ends only
// once the last B response of both planes has returned. The START write is
// taken on the edge before start_cycle, so a frame launched at once cannot
// launch later than start_cycle. One cycle is allowed for how the end cycle
// is counted.
void Test::check_end_after_last_b(const Plan& plan, const Record& record, const FrameTraffic& traffic) {
  auto from_start = [&](uint64_t cycle) {
    return static_cast<long long>(cycle) - static_cast<long long>(plan.start_cycle);
  };
  long long last_b = from_start(traffic.last_b_cycle);
  std::printf("frame end of %s from START: last AW of the disparity plane %lld and of the confidence plane %lld, their "
              "B responses %lld and %lld, last B response %lld, irq_o %lld, REC_CYCLES %u\n",
              describe(plan).c_str(), from_start(traffic.plane_last_aw_cycle[0]),
              from_start(traffic.plane_last_aw_cycle[1]), from_start(traffic.plane_last_b_cycle[0]),
              from_start(traffic.plane_last_b_cycle[1]), last_b, from_start(env_.last_irq_rise()), record.cycles);
  expect(traffic.plane_closed[0] && traffic.plane_closed[1],
         format("frame %u: the B response of the last burst of the %s plane was not seen", record.seq,
                traffic.plane_closed[0] ? "confidence" : "disparity"));
  if (plan.launch_at_start) {
    expect(static_cast<long long>(record.cycles) >= last_b,
           format("frame %u: REC_CYCLES %u puts the end before the last B response, accepted %lld cycles after START",
                  record.seq, record.cycles, last_b));
  }
}

void Test::check_good(Plan& plan, const Record& record, const FrameTraffic* traffic) {
  uint64_t failures_before = env_.failures.count();
  expect(record.cause == 0, format("frame %u ended with cause 0x%x (%s)", record.seq, record.cause, describe(plan).c_str()));
  expect(record.config_errors == 0, format("frame %u has REC_CFG_ERR 0x%x", record.seq, record.config_errors));
  if (!traffic) {
    env_.failures.fail(env_.cycle(), "no traffic record for the frame");
    return;
  }
  check_coverage(*traffic);
  auto from_start = [&](uint64_t cycle) {
    return static_cast<long long>(cycle) - static_cast<long long>(plan.start_cycle);
  };
  std::printf("timing of %s from START: last R beat %lld, first W beat %lld, last AWVALID rise %lld, last W beat %lld "
              "cycles\n",
              describe(plan).c_str(), from_start(traffic->last_read_cycle), from_start(traffic->first_write_cycle),
              from_start(traffic->last_aw_rise_cycle), from_start(traffic->last_write_cycle));
  // Every read of the frame feeds its output, and AWVALID of a burst rises
  // only once all its beats are buffered. So the last write burst is raised
  // after the last R beat, which is a tighter bound than the end of the frame.
  expect(traffic->last_read_cycle < traffic->last_aw_rise_cycle,
         format("frame %u: R beat at START + %lld, not before AWVALID of the frame's last write burst rose at START + "
                "%lld, so a read was outstanding although the output was complete",
                record.seq, from_start(traffic->last_read_cycle), from_start(traffic->last_aw_rise_cycle)));
  std::string where;
  if (traffic->reads_at_limit) {
    where = format(" (the first at handshake %llu and the last at %llu, %llu cycles before the last R beat)",
                   static_cast<unsigned long long>(traffic->first_limit_read),
                   static_cast<unsigned long long>(traffic->last_limit_read),
                   static_cast<unsigned long long>(traffic->last_read_cycle - traffic->last_limit_cycle));
  }
  std::printf("read limit of %s: all %u read IDs in flight after %llu of %llu AR handshakes%s, for %llu cycles\n",
              describe(plan).c_str(), kReadIds, static_cast<unsigned long long>(traffic->reads_at_limit),
              static_cast<unsigned long long>(traffic->read_bursts), where.c_str(),
              static_cast<unsigned long long>(traffic->cycles_at_limit));
  if (o_.r_latency > 0) {
    expect(traffic->reads_at_limit > 0,
           format("read limit: frame %u never had all %u read IDs in flight under --r-latency %u", record.seq, kReadIds,
                  o_.r_latency));
  }
  check_counters(plan.config, record, *traffic, true, describe(plan));
  check_end_after_last_b(plan, record, *traffic);

  tmk::FrameResult model;
  try {
    model = tmk::run_frame(plan.config, env_.memory, left_edge_probes(plan.config));
  } catch (const std::exception& error) {
    env_.failures.fail(env_.cycle(), std::string("reference model stopped: ") + error.what());
    return;
  }
  std::vector<uint16_t> disparity;
  if (o_.compare != "none") {
    uint64_t mismatches = compare(plan, model, disparity);
    int lowest = 1 << 16;
    int highest = -1;
    for (size_t i = 0; i < model.winner.size(); ++i) {
      lowest = std::min<int>(lowest, model.winner[i]);
      highest = std::max<int>(highest, model.winner[i]);
    }
    uint32_t pixels = plan.config.width * plan.config.height;
    std::printf("compare %s: %llu mismatching pixels of %u (model: %u invalid, valid share %.1f%%, winners %d to %d)\n",
                describe(plan).c_str(), static_cast<unsigned long long>(mismatches), pixels, model.invalid_count,
                100.0 * (pixels - model.invalid_count) / pixels, lowest, highest);
    if (o_.compare == "all") {
      expect(record.invalid == model.invalid_count,
             format("REC_INVALID %u, model has %u invalid pixels", record.invalid, model.invalid_count));
    }
  }
  if (o_.expect_invalid_row >= 0) {
    check_invalid_row(plan);
  }
  if (plan.config.search_offset > 0) {
    check_no_candidate(plan);
  }
  if (o_.expect_gray) {
    check_gray(plan);
  }
  if (o_.expect_top_level) {
    check_top_level(plan, model);
  }
  if (!o_.expect_unique.empty()) {
    check_uniqueness(plan, model);
  }
  if (o_.expect_weights) {
    check_weights(plan, model);
  }
  if (o_.refine_check && (plan.config.median_enable || !plan.config.refine_enable || o_.compare == "none")) {
    env_.failures.fail(env_.cycle(), "the refinement check needs REFINE on, MEDIAN off and the output compared");
  } else if (o_.refine_check) {
    tmk::RefinementReport report = tmk::check_refinement(model, disparity.data());
    std::printf("RESULT refinement: %zu refined pixels checked, %zu beyond 1/16 pixel, largest error %.4f pixel\n",
                report.checked_pixels, report.violations, report.largest_error);
    expect(report.checked_pixels > 0, "refinement check saw no refined pixel");
    expect(report.violations == 0, format("refinement off by more than 1/16 pixel at (%d, %d)", report.first_x,
                                          report.first_y));
  }
  if (o_.accuracy) {
    measure_accuracy(plan, model, disparity);
  }
  if (o_.limit > 0.0) {
    measure_throughput(plan, record, *traffic);
  }
  if (env_.failures.count() == failures_before && o_.compare != "none") {
    FrameFacts facts = frame_facts(plan.config, model);
    facts.disparity_page_split = traffic->disparity_page_splits > 0;
    facts.confidence_page_split = traffic->confidence_page_splits > 0;
    std::printf("frame cover: %d levels, lr %d, median %d, refined at 0 %d and at D-1 %d, level beyond dmax would win %d, "
                "uniform %d, outside %d under policy %s, uniqueness failed on a tie %d, margin failed where the ratio "
                "passed %d, 4 KB split of the disparity plane %d and of the confidence plane %d, search offset %d\n",
                facts.levels, facts.lr, facts.median, facts.refine_at_zero, facts.refine_at_top, facts.left_edge_win,
                facts.gray_uniform, facts.outside, facts.outside_invalid ? "invalid" : "replicate",
                facts.unique_tie_fail, facts.margin_fail_ratio_pass, facts.disparity_page_split,
                facts.confidence_page_split, facts.search_offset);
    env_.cover_frame(facts);
  }
}

// Output pixels whose winner is the top level o + D - 1, valid in the model's
// output and therefore compared with the block's
void Test::check_top_level(const Plan& plan, const tmk::FrameResult& model) {
  int top = static_cast<int>(plan.config.search_offset + plan.config.ndisp) - 1;
  uint32_t winners = 0;
  uint32_t kept = 0;
  for (size_t i = 0; i < model.winner.size(); ++i) {
    if (model.winner[i] != top) {
      continue;
    }
    ++winners;
    kept += model.disparity[i] != tmk::kInvalidDisparity;
  }
  std::printf("RESULT top level %d: winner of %u pixels, %u of them valid at the output\n", top, winners, kept);
  expect(kept > 0, format("cover: no valid output pixel of %s has its winner at o + ndisp - 1 = %d", describe(plan).c_str(),
                          top));
  ++top_level_frames_checked_;
}

// Pixels with candidates that stop short of o + D - 1 because they would reach
// left of column 0. The model keeps their sums over the whole window, so the
// harness can tell whether a candidate beyond dmax would have won.
std::vector<std::pair<int, int>> Test::left_edge_probes(const tmk::Config& c) const {
  std::vector<std::pair<int, int>> pixels;
  int first = static_cast<int>(c.search_offset);
  int columns = std::min<int>(static_cast<int>(c.width), first + static_cast<int>(c.ndisp) - 1);
  for (int y = 0; y < static_cast<int>(c.height); ++y) {
    for (int x = first; x < columns; ++x) {
      pixels.push_back({x, y});
    }
  }
  return pixels;
}

FrameFacts Test::frame_facts(const tmk::Config& c, const tmk::FrameResult& model) const {
  FrameFacts facts;
  facts.levels = static_cast<int>(c.ndisp);
  facts.lr = c.lr_enable;
  facts.median = c.median_enable;
  facts.outside_invalid = c.outside_policy != 0;
  facts.search_offset = static_cast<int>(c.search_offset);
  // Window ends, o and o + D - 1
  int offset = static_cast<int>(c.search_offset);
  int top = static_cast<int>(c.ndisp) - 1;
  for (size_t i = 0; i < model.winner.size(); ++i) {
    facts.refine_at_zero |= c.refine_enable && model.winner[i] == offset;
    facts.refine_at_top |= c.refine_enable && model.winner[i] == offset + top;
    facts.outside |= model.left_outside[i] || model.right_outside[i];
    facts.unique_tie_fail |= c.uniqueness != 0 && model.second_exists[i] && model.unique_fail[i] &&
                             model.best_cost[i] == model.second_cost[i];
    facts.margin_fail_ratio_pass |=
        c.uniqueness != 0 && model.second_exists[i] && model.margin_fail[i] && !model.unique_fail[i];
  }

  // Uniform when every rectified sample equals the first
  facts.gray_uniform = !model.left_luma.empty();
  for (size_t i = 0; i < model.left_luma.size() && facts.gray_uniform; ++i) {
    facts.gray_uniform = model.left_luma[i] == model.left_luma[0] && model.right_luma[i] == model.right_luma[0] &&
                         model.left_u[i] == model.left_u[0] && model.left_v[i] == model.left_v[0];
  }

  // A level beyond dmax with a lower sum than the winner's, by window index
  for (const tmk::Probe& probe : model.probes) {
    int winner = model.winner[model.index(probe.x, probe.y)];
    if (winner == tmk::kNoDisparity || probe.horizontal.size() < static_cast<size_t>(top + 1)) {
      continue;
    }
    int index = winner - offset;
    for (int k = probe.x - offset + 1; k <= top && !facts.left_edge_win; ++k) {
      facts.left_edge_win = probe.horizontal[static_cast<size_t>(k)] < probe.horizontal[static_cast<size_t>(index)];
    }
  }
  return facts;
}

uint64_t Test::compare(const Plan& plan, const tmk::FrameResult& model, std::vector<uint16_t>& disparity) {
  const tmk::Config& c = plan.config;
  int width = static_cast<int>(c.width);
  int height = static_cast<int>(c.height);
  std::vector<uint8_t> confidence(static_cast<size_t>(width) * height);
  disparity.assign(static_cast<size_t>(width) * height, 0);
  for (int y = 0; y < height; ++y) {
    for (int x = 0; x < width; ++x) {
      size_t i = static_cast<size_t>(y) * width + x;
      uint32_t address = c.out_disp_base + static_cast<uint32_t>(y) * c.out_disp_stride + 2u * static_cast<uint32_t>(x);
      disparity[i] = static_cast<uint16_t>(env_.memory.read_byte(address) | (env_.memory.read_byte(address + 1) << 8));
      confidence[i] = env_.memory.read_byte(c.out_conf_base + static_cast<uint32_t>(y) * c.out_conf_stride +
                                            static_cast<uint32_t>(x));
    }
  }
  bool with_confidence = o_.compare == "all";
  uint64_t mismatches = 0;
  std::vector<std::pair<int, int>> first;
  for (int y = 0; y < height; ++y) {
    for (int x = 0; x < width; ++x) {
      size_t i = model.index(x, y);
      bool bad = disparity[i] != model.disparity[i] || (with_confidence && confidence[i] != model.output_confidence[i]);
      if (!bad) {
        continue;
      }
      if (mismatches < 8) {
        env_.failures.fail(env_.cycle(),
                           format("MISMATCH pixel (%d, %d) of %s: expected disparity 0x%04x confidence %u, got 0x%04x and "
                                  "%u (model: uniqueness fail %u, margin fail %u, Wt %u)",
                                  x, y, describe(plan).c_str(), model.disparity[i], model.output_confidence[i],
                                  disparity[i], confidence[i], model.unique_fail[i], model.margin_fail[i],
                                  model.total_weight[i]));
      }
      if (first.size() < 3) {
        first.push_back({x, y});
      }
      ++mismatches;
    }
  }
  if (mismatches) {
    env_.failures.fail(env_.cycle(), format("MISMATCH %llu of %d pixels differ from the model",
                                            static_cast<unsigned long long>(mismatches), width * height));
    trace(plan, model, first, disparity, confidence);
  }
  return mismatches;
}

void Test::trace(const Plan& plan, const tmk::FrameResult& model, const std::vector<std::pair<int, int>>& pixels,
                 const std::vector<uint16_t>& disparity, const std::vector<uint8_t>& confidence) {
  tmk::FrameResult probed;
  try {
    probed = tmk::run_frame(plan.config, env_.memory, pixels);
  } catch (const std::exception& error) {
    std::printf("     trace: model run with probes stopped: %s\n", error.what());
  }
  const tmk::Config& c = plan.config;
  for (size_t k = 0; k < pixels.size(); ++k) {
    int x = pixels[k].first;
    int y = pixels[k].second;
    size_t i = model.index(x, y);
    int d1 = model.winner[i];
    uint16_t got = disparity[i];
    std::printf("     trace of (%d, %d), the model's planes (the block has no internal taps):\n", x, y);
    std::printf("       rectified: left Y %u U %u V %u at (%.3f, %.3f) invalid %u, right Y %u at (%.3f, %.3f) invalid %u\n",
                model.left_luma[i], model.left_u[i], model.left_v[i], model.left_px[i] / 64.0, model.left_py[i] / 64.0,
                model.left_invalid[i], model.right_luma[i], model.right_px[i] / 64.0, model.right_py[i] / 64.0,
                model.right_invalid[i]);
    uint32_t right_code = x - d1 >= 0 ? model.right_code[model.index(x - d1, y)] : 0;
    std::printf("       census: left 0x%06x, right at x-d1 0x%06x\n", model.left_code[i], right_code);
    std::printf("       winner d1 %d, C1 %llu, C2 %llu (exists %u), uniqueness fail %u at ratio %u, margin fail %u at "
                "floor %u with Wt %u\n",
                d1, static_cast<unsigned long long>(model.best_cost[i]),
                static_cast<unsigned long long>(model.second_cost[i]), model.second_exists[i], model.unique_fail[i],
                c.uniqueness, model.margin_fail[i], c.margin_floor, model.total_weight[i]);
    std::printf("       refined %u (C(d1-1) %llu, C(d1+1) %llu) -> 0x%04x, confidence %u\n", model.refined[i],
                static_cast<unsigned long long>(model.cost_minus[i]), static_cast<unsigned long long>(model.cost_plus[i]),
                model.refined_disparity[i], model.confidence[i]);
    int right_x = x - d1;
    if (right_x >= 0) {
      std::printf("       dR(x-d1) %u, left-right fail %u\n", model.right_disparity[model.index(right_x, y)],
                  model.lr_fail[i]);
    }
    std::printf("       pre-median 0x%04x, output 0x%04x and %u; the block wrote 0x%04x and %u\n", model.pre_median[i],
                model.disparity[i], model.output_confidence[i], got, confidence[i]);

    std::string stage;
    if (got == model.disparity[i]) {
      stage = format("confidence only: C1 %llu C2 %llu gain %u", static_cast<unsigned long long>(model.best_cost[i]),
                     static_cast<unsigned long long>(model.second_cost[i]), c.conf_gain);
    } else if (got == tmk::kInvalidDisparity) {
      stage = "the block marked a pixel invalid that the model keeps: validity (uniqueness, margin, outside flags, "
              "left-right)";
    } else if (model.disparity[i] == tmk::kInvalidDisparity) {
      stage = format("the block kept a pixel that the model marks invalid (uniqueness %u, margin %u, IL %u, IR %u, "
                     "left-right %u)",
                     model.unique_fail[i], model.margin_fail[i], model.left_invalid[i],
                     right_x >= 0 ? model.right_invalid[model.index(right_x, y)] : 0, model.lr_fail[i]);
    } else if (got == model.pre_median[i]) {
      stage = "the block wrote the pre-median value: median";
    } else if (std::abs(static_cast<int>(got) - 16 * d1) <= 8) {
      stage = "winner agrees, sub-pixel value differs: refinement";
    } else {
      stage = format("winner differs (model %d, block near %d): %s or selection", d1, (got + 8) / 16,
                     c.sgm_enable ? "path costs" : "aggregation");
    }
    std::printf("       likely stage: %s\n", stage.c_str());

    // Probe entries are window indices k of disparities o + k
    int offset = static_cast<int>(c.search_offset);
    for (const tmk::Probe& probe : probed.probes) {
      if (probe.x != x || probe.y != y || probe.horizontal.empty() || d1 == tmk::kNoDisparity) {
        continue;
      }
      int last = static_cast<int>(probe.horizontal.size()) - 1;
      int k1 = std::min(std::max(d1 - offset, 0), last);
      int other = std::min(std::max((got + 8) / 16 - offset, 0), last);
      const char* sum = c.sgm_enable ? "S" : "H";
      std::string vertical = probe.vertical.empty() ? "" : format(", V(d1) %u", probe.vertical[k1]);
      std::printf("       %s(d1=%d) %llu, %s(%d) %llu%s, C(d1) %u\n", sum, offset + k1,
                  static_cast<unsigned long long>(probe.horizontal[k1]), sum, offset + other,
                  static_cast<unsigned long long>(probe.horizontal[other]), vertical.c_str(), probe.cost[k1]);
    }
  }
}

void Test::measure_throughput(const Plan& plan, const Record& record, const FrameTraffic& traffic) {
  const tmk::Config& c = plan.config;
  uint32_t first = c.out_disp_base + 16 * c.out_disp_stride;
  uint32_t last = c.out_disp_base + 63 * c.out_disp_stride + 2 * (c.width - 1);
  auto a = traffic.watched.find(first);
  auto b = traffic.watched.find(last);
  if (a == traffic.watched.end() || b == traffic.watched.end()) {
    env_.failures.fail(env_.cycle(), "throughput: the beats of pixels (0, 16) and (W-1, 63) were not both seen");
    return;
  }
  double interval = static_cast<double>(b->second - a->second);
  double per_pixel = interval / (48.0 * c.width);
  double whole = static_cast<double>(record.cycles) / (static_cast<double>(c.width) * c.height);
  uint64_t latency = traffic.first_write_cycle - plan.start_cycle;
  std::printf("RESULT throughput %s: %.3f cycles per pixel over rows 16 to 63 (limit %.1f), whole frame %.3f, "
              "latency %llu cycles\n",
              describe(plan).c_str(), per_pixel, o_.limit, whole, static_cast<unsigned long long>(latency));
  expect(per_pixel <= o_.limit, format("throughput %.3f cycles per pixel above the limit %.1f", per_pixel, o_.limit));
}

void Test::measure_accuracy(const Plan& plan, const tmk::FrameResult& model, const std::vector<uint16_t>& disparity) {
  if (plan.config.sgm_enable) {
    env_.failures.fail(env_.cycle(), "--accuracy compares with the double model, which has no SGM mode");
    return;
  }
  tmk::DoubleResult reference = tmk::run_double(plan.config, model);
  std::vector<tmk::AccuracyCount> counts = {tmk::count_accuracy(plan.frame, disparity.data()),
                                            tmk::count_accuracy(plan.frame, model.disparity.data()),
                                            tmk::count_accuracy(plan.frame, reference.disparity)};
  accuracy_.add(plan.scene, plan.config, counts);
  std::printf("accuracy %s: block %.2f%% bad and %.2f%% invalid, double model %.2f%% bad and %.2f%% invalid\n",
              describe(plan).c_str(), counts[0].bad_percent(), counts[0].invalid_percent(),
              counts[2].bad_percent(), counts[2].invalid_percent());
}

// The limits are the specification's for offset 0. At an offset the frames must
// still be the scene set rendered with that disparity base, and the figures are
// reported beside the limits without failing on them.
void Test::check_accuracy() {
  int offset = accuracy_.offset();
  std::printf("RESULT accuracy of the accuracy scene set at offset %d, percent of the non-occluded pixels:\n", offset);
  accuracy_.print();
  std::vector<std::string> failures = offset == 0 ? accuracy_.check(0) : accuracy_.check_frames();
  for (const std::string& failure : failures) {
    expect(false, "accuracy: " + failure);
  }
  if (offset == 0) {
    std::printf("accuracy target: %s\n", failures.empty() ? "met" : "missed");
    return;
  }
  std::vector<tmk::AccuracyCount> pooled = accuracy_.pooled();
  std::vector<std::string> beyond = accuracy_.check_limits(0);
  std::printf("RESULT accuracy at offset %d, reported only: block %.2f%% bad (limit %.1f%% at offset 0), double model "
              "%.2f%% bad, block %.2f%% and double model %.2f%% invalid\n",
              offset, pooled[0].bad_percent(), tmk::kAccuracyBadLimit, pooled[2].bad_percent(),
              pooled[0].invalid_percent(), pooled[2].invalid_percent());
  for (const std::string& text : beyond) {
    std::printf("accuracy at offset %d, beside the limits of offset 0: %s\n", offset, text.c_str());
  }
}

void Test::arm_errors(const Plan& plan, uint32_t& expected_cause) {
  expected_cause = 0;
  const tmk::Config& c = plan.config;
  for (const std::string& text : o_.errors) {
    std::vector<std::string> parts = split(text, ':');
    if (parts.size() < 2) {
      env_.failures.fail(0, "bad error rule " + text);
      continue;
    }
    ErrorRule rule;
    rule.write = parts[0] == "wr";
    rule.response = parts[1] == "decerr" ? 3 : parts[1] == "exokay" ? 1 : 2;
    uint32_t row = c.height / 2;
    bool confidence = false;
    bool bad = false;
    for (size_t k = 2; k < parts.size(); ++k) {
      if (parts[k] == "last") {
        rule.by_address = false;
        rule.last_of_frame = true;
      } else if (parts[k] == "conf") {
        confidence = true;
      } else if (parts[k].rfind("burst=", 0) == 0) {
        rule.by_address = false;
        rule.burst_index = std::strtoull(parts[k].c_str() + 6, nullptr, 0);
      } else if (parts[k].rfind("row=", 0) == 0) {
        row = static_cast<uint32_t>(std::strtoul(parts[k].c_str() + 4, nullptr, 0));
      } else {
        bad = true;
      }
    }
    if (bad || ((rule.last_of_frame || confidence) && !rule.write)) {
      env_.failures.fail(0, "bad error rule " + text + ", last and conf are for writes only");
      continue;
    }
    if (rule.by_address) {
      // Writes go to a row of the disparity plane, or of the confidence plane with conf
      uint32_t base = !rule.write ? c.src_ly_base + row * c.src_ly_stride
                      : confidence ? c.out_conf_base + row * c.out_conf_stride
                                   : c.out_disp_base + row * c.out_disp_stride;
      rule.low = base;
      rule.high = base + (rule.write && !confidence ? 2 * c.width : c.width);
    }
    expected_cause |= cause_of(parts[0], parts[1]);
    env_.axi.arm_error(rule);
  }
}

// ---------------------------------------------------------------------------
// Tail sweeps
// ---------------------------------------------------------------------------

// Runs an undisturbed frame of the sweep's configuration and reads the cycles
// of its events from the ports. The frame must match the model and show
// every event, or no point can be placed from it.
bool Test::calibrate(int& index) {
  Plan plan = make_plan(index++);
  const tmk::Config& c = plan.config;
  if (c.width != 16 || c.height != 16 || o_.compare == "none") {
    env_.failures.fail(env_.cycle(), format("tail points need a 16 by 16 frame compared with the model, not %s with "
                                            "--compare %s",
                                            describe(plan).c_str(), o_.compare.c_str()));
    return false;
  }
  uint64_t failures_before = env_.failures.count();
  program(c);
  start(plan);
  Record record;
  FrameTraffic* traffic = nullptr;
  if (!wait_end(c, record, traffic, true)) {
    return false;
  }
  check_good(plan, record, traffic);
  if (env_.failures.count() != failures_before) {
    env_.failures.fail(env_.cycle(), "the calibration frame failed its checks, so no tail point is placed");
    return false;
  }
  if (!traffic->ended || !traffic->any_write || traffic->last_read_cycle <= plan.start_cycle ||
      env_.last_irq_rise() <= traffic->last_write_cycle) {
    env_.failures.fail(env_.cycle(), format("the calibration frame lacks an event: irq_o seen rising %d, W beats %llu, "
                                            "last R beat at cycle %llu, last W beat at %llu, irq_o at %llu, START at "
                                            "%llu",
                                            traffic->ended, static_cast<unsigned long long>(traffic->write_beats),
                                            static_cast<unsigned long long>(traffic->last_read_cycle),
                                            static_cast<unsigned long long>(traffic->last_write_cycle),
                                            static_cast<unsigned long long>(env_.last_irq_rise()),
                                            static_cast<unsigned long long>(plan.start_cycle)));
    return false;
  }
  timeline_.last_read = traffic->last_read_cycle - plan.start_cycle;
  timeline_.first_write = traffic->first_write_cycle - plan.start_cycle;
  timeline_.last_write = traffic->last_write_cycle - plan.start_cycle;
  timeline_.interrupt = env_.last_irq_rise() - plan.start_cycle;
  std::printf("calibration frame %s from START: last R beat %llu, first W beat %llu, last W beat %llu, irq_o %llu "
              "cycles\n",
              describe(plan).c_str(), static_cast<unsigned long long>(timeline_.last_read),
              static_cast<unsigned long long>(timeline_.first_write),
              static_cast<unsigned long long>(timeline_.last_write),
              static_cast<unsigned long long>(timeline_.interrupt));
  return true;
}

// Replaces each tail round by start+N rounds spread evenly over the window of
// the phantom steps, at most the round's gap apart. Pixel (0, 0) of a 16 by 16
// frame needs every source read, so the latency from forming the last pixel
// of a burst to its W beat is at most first W - last R. The phantom steps end
// that latency before the last W beat and last at least 30 cycles, so a
// stretch of 30 cycles of them lies between last W - (first W - last R) - 30
// and the last W beat, and a gap below 30 puts a point inside them. The last
// point leaves the ABORT its APB write before the last W beat.
bool Test::place_tail(std::vector<AbortRound>& rounds, int& index) {
  bool any = std::any_of(rounds.begin(), rounds.end(),
                         [](const AbortRound& round) { return round.point == AbortRound::Point::kTail; });
  if (!any) {
    return true;
  }
  if (!calibrate(index)) {
    return false;
  }
  const Timeline& t = timeline_;
  if (t.first_write <= t.last_read) {
    env_.failures.fail(env_.cycle(), format("the first W beat (%llu) does not follow the last R beat (%llu), so pixel "
                                            "(0, 0) did not wait for every read and the tail window has no bound",
                                            static_cast<unsigned long long>(t.first_write),
                                            static_cast<unsigned long long>(t.last_read)));
    return false;
  }
  int64_t latency_bound = static_cast<int64_t>(t.first_write - t.last_read);
  int64_t low = static_cast<int64_t>(t.last_write) - latency_bound - kPhantomSteps * kStepCycles;
  int64_t high = static_cast<int64_t>(t.last_write) - kApbWriteCycles;
  if (low < 0 || high <= low) {
    env_.failures.fail(env_.cycle(), format("tail window %lld to %lld cycles after START is empty",
                                            static_cast<long long>(low), static_cast<long long>(high)));
    return false;
  }
  std::vector<AbortRound> placed;
  for (const AbortRound& round : rounds) {
    if (round.point != AbortRound::Point::kTail) {
      placed.push_back(round);
      continue;
    }
    size_t slash = round.text.find('/');
    std::string flags = slash == std::string::npos ? "" : round.text.substr(slash);
    int64_t gaps = (high - low + round.value - 1) / round.value;
    for (int64_t i = 0; i <= gaps; ++i) {
      AbortRound point = round;
      point.point = AbortRound::Point::kStart;
      point.value = low + (high - low) * i / gaps;
      point.on_timeline = true;
      point.text = "start+" + std::to_string(point.value) + flags;
      placed.push_back(point);
      if (round.then_clean && i < gaps) {
        AbortRound clean;
        clean.text = "clean";
        placed.push_back(clean);
      }
    }
    std::printf("%s: window %lld to %lld cycles after START (latency bound %lld), %lld points at most %lld apart\n",
                round.text.c_str(), static_cast<long long>(low), static_cast<long long>(high),
                static_cast<long long>(latency_bound), static_cast<long long>(gaps + 1),
                static_cast<long long>(round.value));
  }
  rounds = placed;
  return true;
}

// At its point a frame of a tail sweep must have shown the calibration
// frame's events up to there at the same cycles, or the point is not where
// the window put it
void Test::check_on_timeline(const Plan& plan, const AbortRound& round) {
  if (!round.on_timeline) {
    return;
  }
  const FrameTraffic* frame = env_.axi.current();
  uint64_t point = env_.cycle() - plan.start_cycle;
  uint64_t last_read = frame ? frame->last_read_cycle - plan.start_cycle : 0;
  uint64_t first_write = frame && frame->any_write ? frame->first_write_cycle - plan.start_cycle : 0;
  auto near = [](uint64_t a, uint64_t b) { return (a > b ? a - b : b - a) <= kTimelineSlack; };
  bool reads_kept = timeline_.last_read + kTimelineSlack >= point || near(last_read, timeline_.last_read);
  bool writes_kept = timeline_.first_write + kTimelineSlack >= point || near(first_write, timeline_.first_write);
  expect(frame && reads_kept && writes_kept,
         format("%s: the frame left the calibrated timeline before its point (%llu cycles after START): last R beat "
                "%llu and first W beat %llu, calibration %llu and %llu",
                round.text.c_str(), static_cast<unsigned long long>(point), static_cast<unsigned long long>(last_read),
                static_cast<unsigned long long>(first_write), static_cast<unsigned long long>(timeline_.last_read),
                static_cast<unsigned long long>(timeline_.first_write)));
  ++points_on_timeline_;
}

// ---------------------------------------------------------------------------
// Scenarios
// ---------------------------------------------------------------------------

void Test::scenario_frame() {
  if (!o_.write_pending.empty() && !o_.back_to_back) {
    env_.failures.fail(0, "--write-pending needs --back-to-back");
    return;
  }
  for (const std::string& name : o_.write_pending) {
    if (register_offset(name) == 0) {
      env_.failures.fail(0, "--write-pending: unknown register " + name);
      return;
    }
  }
  reset_and_probe(true);
  env_.close_delay = o_.close_delay;
  std::vector<Plan> plans;
  plans.push_back(make_plan(0));
  program(plans[0].config);
  if (o_.limit > 0.0) {
    const tmk::Config& c = plans[0].config;
    env_.axi.watch_address(c.out_disp_base + 16 * c.out_disp_stride);
    env_.axi.watch_address(c.out_disp_base + 63 * c.out_disp_stride + 2 * (c.width - 1));
  }
  start(plans[0]);
  plans[0].launch_at_start = true;
  int early_requests = 0;
  int64_t closest = INT64_MAX;
  uint64_t previous_irq = 0;
  for (int i = 0; i < o_.frames; ++i) {
    bool next = i + 1 < o_.frames;
    if (o_.back_to_back && next) {
      plans.push_back(make_plan(i + 1));
      if (!run_until_traffic(4, frame_limit(plans[i].config))) {
        return;
      }
      // The working registers change under a running frame. Those of
      // --write-pending keep the running frame's value until the START is pending.
      tmk::Config early = plans[i + 1].config;
      std::vector<std::pair<uint32_t, uint32_t>> late;
      for (const std::string& name : o_.write_pending) {
        uint32_t offset = register_offset(name);
        uint32_t running = 0;
        uint32_t value = 0;
        plans[i].config.read_register(offset, running);
        plans[i + 1].config.read_register(offset, value);
        early.write_register(offset, running);
        late.emplace_back(offset, value);
      }
      program(early);
      start(plans[i + 1]);
      uint32_t status = env_.read(tmk::reg::kStatus);
      expect(status & kStatusPending, format("START while a frame runs: STATUS 0x%02x without PENDING", status));
      for (const auto& [offset, value] : late) {
        uint32_t running = 0;
        plans[i].config.read_register(offset, running);
        env_.write(offset, value);
        std::printf("frame %d: register 0x%03x written from 0x%08x to 0x%08x while frame %d runs and its START is "
                    "pending\n",
                    i + 1, offset, running, value, i);
      }
      if (!late.empty()) {
        status = env_.read(tmk::reg::kStatus);
        expect((status & (kStatusBusy | kStatusPending)) == (kStatusBusy | kStatusPending),
               format("--write-pending: STATUS 0x%02x after the writes, expected BUSY and PENDING, so the frame before "
                      "ended first and the writes did not meet a pending START",
                      status));
      }
    }
    if (i == 0 && o_.starve_row >= 0 && !starve(plans[0])) {
      return;
    }
    if (env_.axi.plane_hold().active() && !watch_held_plane(plans[i])) {
      return;
    }
    Record record;
    FrameTraffic* traffic = nullptr;
    if (!wait_end(plans[i].config, record, traffic, true)) {
      return;
    }
    check_good(plans[i], record, traffic);
    if (o_.back_to_back && i > 0 && traffic && traffic->any_request) {
      early_requests += traffic->requested_before_close;
      int64_t gap = static_cast<int64_t>(traffic->first_request_cycle) - static_cast<int64_t>(previous_irq);
      closest = std::min(closest, gap);
    }
    previous_irq = env_.last_irq_rise();
    if (!o_.back_to_back && next) {
      plans.push_back(make_plan(i + 1));
      program(plans[i + 1].config);
      start(plans[i + 1]);
      plans[i + 1].launch_at_start = true;
    }
  }
  if (o_.back_to_back) {
    std::printf("back to back: %d of %d frames issued their first request before the frame before was closed "
                "(%u cycles after its interrupt), the earliest %lld cycles after the interrupt\n",
                early_requests, o_.frames - 1, o_.close_delay, static_cast<long long>(closest));
  }
  if (o_.accuracy) {
    check_accuracy();
  }
  env_.run(200);
  uint32_t status = env_.read(tmk::reg::kStatus);
  expect(status == kStatusIdle, format("STATUS 0x%02x after the last frame, expected IDLE only", status));
  expect(env_.axi.quiet(), "memory model not quiet after the last frame");
}

void Test::scenario_errors() {
  reset_and_probe(true);
  Plan first = make_plan(0);
  uint32_t expected_cause = 0;
  arm_errors(first, expected_cause);
  program(first.config);
  start(first);
  Plan second = make_plan(1);
  if (o_.pending) {
    if (!run_until_traffic(2, frame_limit(first.config))) {
      return;
    }
    program(second.config);
    start(second);
  }
  uint32_t first_seq = seq_;
  Record record;
  FrameTraffic* traffic = nullptr;
  if (!wait_end(first.config, record, traffic, !o_.pending)) {
    return;
  }
  expect(env_.axi.all_errors_fired(), "an injected error never met a matching burst");
  expect(record.cause == expected_cause,
         format("failed frame has cause 0x%x, expected 0x%x", record.cause, expected_cause));
  std::printf("error frame %u: cause 0x%x, %u AR and %u AW before the end\n", record.seq, record.cause,
              record.read_bursts, record.write_bursts);
  if (traffic) {
    check_counters(first.config, record, *traffic, false, format("error frame %u", record.seq));
  }
  if (!o_.pending) {
    // With nothing pending the block is idle once the failed frame has ended
    uint32_t status = env_.read(tmk::reg::kStatus);
    expect(status == kStatusIdle, format("STATUS 0x%02x after the failed frame ended, expected IDLE only", status));
    expect(env_.axi.quiet(), "memory model not quiet after the failed frame ended");
    program(second.config);
    start(second);
  }
  Record good;
  if (!wait_end(second.config, good, traffic, !o_.pending)) {
    return;
  }
  check_good(second, good, traffic);
  if (o_.pending) {
    // The failed frame's record must have survived the frame after it
    Record kept = env_.read_record(static_cast<int>(first_seq % 2));
    expect(kept.seq == first_seq && kept.cause == expected_cause,
           format("record of the failed frame now holds sequence %u cause 0x%x", kept.seq, kept.cause));
    env_.write(tmk::reg::kRecAck, 3);
  }
  uint32_t status = env_.read(tmk::reg::kStatus);
  expect(status == kStatusIdle, format("STATUS 0x%02x after recovery, expected IDLE only", status));
}

// Holds one write channel until the reset or the ABORT of the reset scenario
// meets what --reset-when names. For a reset in mid-burst, W is held only once
// part of a burst is stored.
bool Test::hold_for_reset(const tmk::Config& c) {
  if (o_.reset_when.empty()) {
    return true;
  }
  bool mid_burst = o_.reset_when == "w-mid-burst";
  bool hold_w = o_.reset_when == "w-owed" || mid_burst;
  bool hold_b = o_.reset_when == "b-owed";
  bool hold_aw = o_.reset_when == "aw-waiting";
  if (!hold_w && !hold_b && !hold_aw) {
    env_.failures.fail(0, "unknown --reset-when " + o_.reset_when);
    return false;
  }
  if (mid_burst && !env_.wait([&] { return env_.axi.writes_waiting_for_data() > 0 && env_.axi.head_beats_stored() > 0; },
                              frame_limit(c), "a write burst with part of its W beats stored")) {
    return false;
  }
  auto met = [&] {
    if (hold_w) {
      return env_.axi.writes_waiting_for_data() > 0;
    }
    if (hold_b) {
      return env_.axi.writes_outstanding() > env_.axi.writes_waiting_for_data();
    }
    return env_.axi.aw_waiting();
  };
  env_.axi.hold_w(hold_w);
  env_.axi.hold_b(hold_b);
  env_.axi.hold_aw(hold_aw);
  if (!env_.wait(met, kHoldWaitLimit, "--reset-when " + o_.reset_when)) {
    return false;
  }
  env_.run(static_cast<uint64_t>(random_.range(4, 40)));
  expect(met(), "--reset-when " + o_.reset_when + ": the condition no longer holds at the reset");
  std::printf("reset when %s: %zu accepted bursts owed W beats (the oldest has %u of its beats stored), %zu write "
              "bursts not answered, AWVALID waiting %d\n",
              o_.reset_when.c_str(), env_.axi.writes_waiting_for_data(), env_.axi.head_beats_stored(),
              env_.axi.writes_outstanding(), env_.axi.aw_waiting());
  expect(!mid_burst || env_.axi.head_beats_stored() > 0,
         "--reset-when w-mid-burst: no burst is part way through its W beats at the reset");
  return true;
}

void Test::release_holds() {
  env_.axi.hold_w(false);
  env_.axi.hold_b(false);
  env_.axi.hold_aw(false);
}

void Test::scenario_reset() {
  reset_and_probe(true);
  // Without --reset-at one reset meets half of the frame's write beats
  std::vector<AbortRound> points(1);
  int index = 0;
  if (!o_.reset_at.empty()) {
    std::string error;
    points.clear();
    if (!parse_rounds(o_.reset_at + ",clean", points, error)) {
      env_.failures.fail(0, "--reset-at: " + error);
      return;
    }
    points.erase(std::remove_if(points.begin(), points.end(),
                                [](const AbortRound& round) { return round.point == AbortRound::Point::kClean; }),
                 points.end());
    for (const AbortRound& point : points) {
      if (point.hold_ar || point.hold_r || point.hold_b || point.hold_aw || point.hold_w || point.start_pending) {
        env_.failures.fail(0, "--reset-at takes points without holds or pend, not " + point.text);
        return;
      }
    }
    if (!place_tail(points, index)) {
      return;
    }
  }
  for (const AbortRound& point : points) {
    Plan first = make_plan(index++);
    program(first.config);
    start(first);
    const tmk::Config& c = first.config;
    if (point.point == AbortRound::Point::kClean) {
      uint64_t half_beats = static_cast<uint64_t>(c.height) * (2 * c.width + c.width) / 16 / 2;
      bool reached = env_.wait(
          [&] {
            FrameTraffic* frame = env_.axi.current();
            return frame && frame->write_beats >= half_beats;
          },
          frame_limit(c), "half of the frame's write beats");
      if (!reached) {
        return;
      }
      env_.run(static_cast<uint64_t>(random_.range(0, 40)));
      if (!hold_for_reset(c)) {
        return;
      }
    } else {
      if (point.point == AbortRound::Point::kStart) {
        env_.run(static_cast<uint64_t>(point.value));
        check_on_timeline(first, point);
      } else if (!run_to_point(c, point)) {
        return;
      } else {
        env_.run(static_cast<uint64_t>(std::max<int64_t>(0, point.delay)));
      }
      expect(!env_.irq(), format("reset at %s: the frame ended before the reset", point.text.c_str()));
      std::printf("reset at %s, %llu cycles after START\n", point.text.c_str(),
                  static_cast<unsigned long long>(env_.cycle() - first.start_cycle));
    }
    if (o_.reset_order == "abort") {
      env_.write(tmk::reg::kCtrl, kCtrlAbort);
      if (!o_.reset_when.empty()) {
        env_.run(static_cast<uint64_t>(random_.range(0, 120)));
        release_holds();
      }
      if (!env_.wait_status(kStatusIdle, true, frame_limit(c), "STATUS.IDLE after ABORT")) {
        return;
      }
      expect(env_.axi.quiet(), "STATUS.IDLE while the memory model still holds transactions:\n" + env_.axi.dump());
      std::printf("abort then reset at cycle %llu\n", static_cast<unsigned long long>(env_.cycle()));
      env_.axi.forget_frames();
      env_.split_on_irq = false;
      env_.assert_reset(false);
      env_.run(6);
      env_.release_reset();
      env_.split_on_irq = true;
    } else {
      std::printf("port and block reset at cycle %llu\n%s", static_cast<unsigned long long>(env_.cycle()),
                  env_.axi.dump().c_str());
      env_.assert_reset(true);
      release_holds();
      env_.axi.forget_frames();
      env_.run(6);
      env_.release_reset();
    }
    uint32_t id = env_.read(tmk::reg::kId);
    expect(id == tmk::kIdValue, format("ID read in the first cycle after reset gave 0x%08x", id));
    uint32_t status = env_.read(tmk::reg::kStatus);
    expect(status == kStatusReset, format("STATUS after reset 0x%02x", status));
    expect(env_.read(tmk::reg::kSeq) == 0, "SEQ not zero after reset");
    expect(env_.read(tmk::reg::kRecAck) == 0, "REC_ACK not zero after reset");
    // The frame before the reset wrote SGM_CTRL, so a mode or a penalty kept through the reset shows here
    uint32_t sgm_ctrl = env_.read(tmk::reg::kSgmCtrl);
    expect(sgm_ctrl == tmk::kSgmCtrlReset,
           format("SGM_CTRL 0x%08x after reset, expected 0x%08x", sgm_ctrl, tmk::kSgmCtrlReset));
    uint32_t search_offset = env_.read(tmk::reg::kSearchOffset);
    expect(search_offset == 0, format("SEARCH_OFFSET 0x%08x after reset, expected 0", search_offset));
    env_.write(tmk::reg::kIntEnable, kIntDone);
    seq_ = 0;

    Plan second = make_plan(index++);
    program(second.config);
    start(second);
    Record record;
    FrameTraffic* traffic = nullptr;
    if (!wait_end(second.config, record, traffic, true)) {
      return;
    }
    check_good(second, record, traffic);
  }
  if (points_on_timeline_) {
    std::printf("tail sweep: %d resets placed by the calibration frame, each followed by a compared frame\n",
                points_on_timeline_);
  }
}

void Test::scenario_regs() {
  reset_and_probe(true);
  env_.write(tmk::reg::kIntEnable, 0);
  tmk::Config defaults;
  uint32_t fixed[][2] = {{tmk::reg::kId, tmk::kIdValue}, {tmk::reg::kCtrl, 0},     {tmk::reg::kStatus, kStatusReset},
                         {tmk::reg::kIntStatus, 0}, {tmk::reg::kIntEnable, 0}, {tmk::reg::kRecAck, 0},
                         {tmk::reg::kSeq, 0}};
  for (auto& entry : fixed) {
    uint32_t value = env_.read(entry[0]);
    expect(value == entry[1], format("register 0x%03x reads 0x%08x after reset, expected 0x%08x", entry[0], value, entry[1]));
  }
  for (uint32_t offset : config_offsets()) {
    uint32_t expected = 0;
    defaults.read_register(offset, expected);
    uint32_t value = env_.read(offset);
    expect(value == expected, format("register 0x%03x reads 0x%08x after reset, expected 0x%08x", offset, value, expected));
  }
  for (uint32_t record = 0; record < 2; ++record) {
    for (uint32_t word = 0; word < 9; ++word) {
      uint32_t offset = 0x200 + 0x40 * record + 4 * word;
      uint32_t value = env_.read(offset);
      expect(value == 0, format("record register 0x%03x reads 0x%08x after reset", offset, value));
    }
  }

  // Field masks of the working registers
  tmk::Config shadow;
  const uint32_t patterns[] = {0xFFFFFFFF, 0x00000000, 0xA5A5A5A5, 0x5A5A5A5A,
                               static_cast<uint32_t>(random_.next()), static_cast<uint32_t>(random_.next())};
  for (uint32_t pattern : patterns) {
    for (uint32_t offset : config_offsets()) {
      env_.write(offset, pattern);
      shadow.write_register(offset, pattern);
    }
    for (uint32_t offset : config_offsets()) {
      uint32_t expected = 0;
      shadow.read_register(offset, expected);
      uint32_t value = env_.read(offset);
      expect(value == expected, format("register 0x%03x: wrote 0x%08x, read 0x%08x, expected 0x%08x", offset, pattern,
                                       value, expected));
    }
  }

  // Byte strobes
  for (uint32_t strobes = 0; strobes < 16; ++strobes) {
    uint32_t offset = tmk::reg::kSrcLyBase;
    uint32_t old_value = env_.read(offset);
    uint32_t value = static_cast<uint32_t>(random_.next());
    uint32_t mask = 0;
    for (int b = 0; b < 4; ++b) {
      if (strobes & (1u << b)) {
        mask |= 0xFFu << (8 * b);
      }
    }
    uint32_t merged = (old_value & ~mask) | (value & mask);
    shadow.write_register(offset, merged);
    uint32_t expected = 0;
    shadow.read_register(offset, expected);
    env_.write(offset, value, strobes);
    uint32_t got = env_.read(offset);
    expect(got == expected, format("PSTRB 0x%x write of 0x%08x over 0x%08x read 0x%08x, expected 0x%08x", strobes, value,
                                   old_value, got, expected));
  }

  // Offsets outside the map
  const uint32_t holes[] = {0x01C, 0x098, 0x0FC, 0x160, 0x1FC, 0x224, 0x23C, 0x264, 0x300, 0x800, 0xFFC};
  for (uint32_t offset : holes) {
    bool error = false;
    uint32_t value = env_.read(offset, &error);
    expect(error && value == 0, format("read of unmapped 0x%03x: PSLVERR %d data 0x%08x", offset, error, value));
    env_.write(offset, 0xFFFFFFFF, 0xF, &error);
    expect(error, format("write of unmapped 0x%03x without PSLVERR", offset));
  }
  for (uint32_t offset : config_offsets()) {
    uint32_t expected = 0;
    shadow.read_register(offset, expected);
    uint32_t value = env_.read(offset);
    expect(value == expected, format("register 0x%03x changed to 0x%08x by unmapped writes", offset, value));
  }

  // Read-only registers ignore writes without an error
  const uint32_t read_only[] = {tmk::reg::kId, tmk::reg::kStatus, tmk::reg::kSeq, 0x200, 0x204, 0x220, 0x240, 0x260};
  for (uint32_t offset : read_only) {
    uint32_t before = env_.read(offset);
    bool error = true;
    env_.write(offset, ~before, 0xF, &error);
    uint32_t after = env_.read(offset);
    expect(!error && after == before, format("write to read-only 0x%03x: PSLVERR %d, 0x%08x became 0x%08x", offset, error,
                                             before, after));
  }

  // Command bits need PSTRB[0]. A wrong start of the full-size reset
  // configuration would show as BUSY.
  env_.write(tmk::reg::kCtrl, kCtrlStart, 0xE);
  env_.run(20);
  uint32_t status = env_.read(tmk::reg::kStatus);
  expect(status == kStatusIdle && env_.read(tmk::reg::kSeq) == 0,
         format("CTRL.START with PSTRB[0] low started a frame (STATUS 0x%02x)", status));
  expect(env_.read(tmk::reg::kCtrl) == 0, "CTRL does not read as zero");
  expect(!env_.irq(), "irq_o high with nothing enabled");
  env_.write(tmk::reg::kIntEnable, 0x7);
  env_.run(3);
  expect(!env_.irq(), "irq_o high with INT_STATUS zero");
  expect(env_.read(tmk::reg::kIntEnable) == 0x7, "INT_ENABLE does not hold its three bits");
  if (status & kStatusBusy) {
    env_.write(tmk::reg::kCtrl, kCtrlAbort);
    env_.wait_status(kStatusIdle, true, 2000000, "STATUS.IDLE after the unwanted start");
  }
}

void Test::scenario_config_checks() {
  reset_and_probe(true);
  Plan base = make_plan(0);
  using Mutation = std::function<void(tmk::Config&)>;
  struct Variant {
    const char* what;
    Mutation change;
  };
  const std::vector<Variant> variants = {
      {"width 0", [](tmk::Config& c) { c.width = 0; }},
      {"width 24", [](tmk::Config& c) { c.width = 24; }},
      {"width 1296", [](tmk::Config& c) { c.width = 1296; }},
      {"height 0", [](tmk::Config& c) { c.height = 0; }},
      {"height 40", [](tmk::Config& c) { c.height = 40; }},
      {"height 816", [](tmk::Config& c) { c.height = 816; }},
      {"ndisp 0", [](tmk::Config& c) { c.ndisp = 0; }},
      {"ndisp 24", [](tmk::Config& c) { c.ndisp = 24; }},
      {"ndisp 144", [](tmk::Config& c) { c.ndisp = 144; }},
      {"left luma base 0x20", [](tmk::Config& c) { c.src_ly_base += 0x20; }},
      {"left luma stride below W", [](tmk::Config& c) { c.src_ly_stride = 0; }},
      {"left chroma base 0x10", [](tmk::Config& c) { c.src_luv_base += 0x10; }},
      {"left chroma stride 0x..20", [](tmk::Config& c) { c.src_luv_stride += 0x20; }},
      {"right luma base 0x30", [](tmk::Config& c) { c.src_ry_base += 0x30; }},
      {"right luma stride below W", [](tmk::Config& c) { c.src_ry_stride = 0; }},
      {"left mesh base 0x08", [](tmk::Config& c) { c.mesh_l_base += 0x08; }},
      {"left mesh stride 0", [](tmk::Config& c) { c.mesh_l_stride = 0; }},
      {"right mesh base 0x38", [](tmk::Config& c) { c.mesh_r_base += 0x38; }},
      {"right mesh stride 0x..08", [](tmk::Config& c) { c.mesh_r_stride += 0x08; }},
      {"disparity base 0x02", [](tmk::Config& c) { c.out_disp_base += 0x02; }},
      {"disparity stride W", [](tmk::Config& c) { c.out_disp_stride = c.width; }},
      {"confidence base 0x04", [](tmk::Config& c) { c.out_conf_base += 0x04; }},
      {"confidence stride 0", [](tmk::Config& c) { c.out_conf_stride = 0; }},
      {"census count 0", [](tmk::Config& c) { c.census_count = 0; }},
      {"census count 25", [](tmk::Config& c) { c.census_count = 25; }},
      {"census point 0 DX -4", [](tmk::Config& c) { c.census_dx[0] = -4; }},
      {"last census point DY 4", [](tmk::Config& c) { c.census_dy[c.census_count - 1] = 4; }},
      {"census point 23 DX 7 with N 6 (legal)", [](tmk::Config& c) { c.census_dx[23] = 7; }},
      {"search offset one above 256 - NDISP", [](tmk::Config& c) { c.search_offset = 257 - c.ndisp; }},
      {"search offset 255", [](tmk::Config& c) { c.search_offset = 255; }},
      {"NDISP 144 with offset 120 (checks 2 and 12)",
       [](tmk::Config& c) {
         c.ndisp = 144;
         c.search_offset = 120;
       }},
      {"search offset 256 - NDISP (legal)", [](tmk::Config& c) { c.search_offset = 256 - c.ndisp; }},
  };
  for (const Variant& variant : variants) {
    tmk::Config config = base.config;
    variant.change(config);
    uint32_t expected = tmk::check_config(config);
    std::printf("configuration check: %s, model expects REC_CFG_ERR 0x%x\n", variant.what, expected);
    program(config);
    env_.axi.queue_frame(config);
    env_.write(tmk::reg::kCtrl, kCtrlStart);
    uint64_t reads_before = env_.axi.total_reads();
    uint64_t writes_before = env_.axi.total_writes();
    Record record;
    FrameTraffic* traffic = nullptr;
    if (!wait_end(config, record, traffic, true)) {
      return;
    }
    if (expected == 0) {
      Plan legal = base;
      legal.config = config;
      check_good(legal, record, traffic);
      continue;
    }
    expect(record.cause == tmk::cause::kConfig,
           format("%s: cause 0x%x, expected CONFIG only", variant.what, record.cause));
    expect(record.config_errors == expected,
           format("%s: REC_CFG_ERR 0x%x, expected 0x%x", variant.what, record.config_errors, expected));
    expect(env_.axi.total_reads() == reads_before && env_.axi.total_writes() == writes_before &&
               (!traffic || (traffic->read_bursts == 0 && traffic->write_bursts == 0)),
           format("%s: a rejected frame made a memory access", variant.what));
    expect(record.read_bursts == 0 && record.write_bursts == 0,
           format("%s: rejected frame counts %u AR and %u AW", variant.what, record.read_bursts, record.write_bursts));
  }
  program(base.config);
  start(base);
  Record record;
  FrameTraffic* traffic = nullptr;
  if (wait_end(base.config, record, traffic, true)) {
    check_good(base, record, traffic);
  }
}

void Test::scenario_abort() {
  reset_and_probe(true);
  Plan plan = make_plan(0);
  program(plan.config);

  // ABORT while idle, and START with ABORT in one write
  for (uint32_t command : {kCtrlAbort, kCtrlAbort | kCtrlStart}) {
    uint64_t reads = env_.axi.total_reads();
    env_.write(tmk::reg::kCtrl, command);
    env_.run(100);
    uint32_t status = env_.read(tmk::reg::kStatus);
    expect(status == kStatusIdle, format("CTRL 0x%x while idle: STATUS 0x%02x", command, status));
    expect(env_.read(tmk::reg::kSeq) == 0 && env_.read(tmk::reg::kIntStatus) == 0 && env_.read(tmk::reg::kRecAck) == 0,
           format("CTRL 0x%x while idle launched or ended a frame", command));
    expect(env_.axi.total_reads() == reads, format("CTRL 0x%x while idle made a read", command));
  }

  Record record;
  FrameTraffic* traffic = nullptr;
  auto aborted = [&](const char* what) {
    if (!wait_end(plan.config, record, traffic, true)) {
      return false;
    }
    expect(record.cause == tmk::cause::kAbort, format("%s: cause 0x%x, expected ABORT only", what, record.cause));
    if (traffic) {
      // Every byte of an aborted frame is written at most once and only inside the planes
      for (uint8_t count : traffic->disparity_count) {
        expect(count <= 1, format("%s: a disparity byte written twice", what));
      }
      check_counters(plan.config, record, *traffic, false, what);
    }
    return true;
  };

  // ABORT of a running frame
  if (!start_running(plan)) {
    return;
  }
  env_.write(tmk::reg::kCtrl, kCtrlAbort);
  if (!aborted("ABORT while running")) {
    return;
  }

  // ABORT while aborting adds no cause
  if (!start_running(plan)) {
    return;
  }
  env_.write(tmk::reg::kCtrl, kCtrlAbort);
  uint32_t status = env_.read(tmk::reg::kStatus);
  expect(status & kStatusAborting, format("STATUS 0x%02x right after ABORT, ABORTING not seen (cover point)", status));
  env_.write(tmk::reg::kCtrl, kCtrlAbort);
  if (!aborted("ABORT while aborting")) {
    return;
  }

  // ABORT cancels a pending start
  if (!start_running(plan)) {
    return;
  }
  env_.write(tmk::reg::kCtrl, kCtrlStart);
  status = env_.read(tmk::reg::kStatus);
  expect(status & kStatusPending, format("second START: STATUS 0x%02x without PENDING", status));
  env_.write(tmk::reg::kCtrl, kCtrlAbort);
  if (!aborted("ABORT with a pending start")) {
    return;
  }
  env_.run(3000);
  status = env_.read(tmk::reg::kStatus);
  expect(status == kStatusIdle, format("cancelled start: STATUS 0x%02x, expected IDLE", status));
  expect(env_.read(tmk::reg::kSeq) == seq_, "a cancelled start launched a frame");
  expect(env_.axi.quiet(), "memory not quiet after the abort");

  // START while aborting becomes pending and launches a good frame
  if (!start_running(plan)) {
    return;
  }
  env_.write(tmk::reg::kCtrl, kCtrlAbort);
  Plan next = make_plan(1);
  program(next.config);
  start(next);
  status = env_.read(tmk::reg::kStatus);
  expect(status & kStatusPending, format("START while aborting: STATUS 0x%02x without PENDING", status));
  if (!aborted("START while aborting")) {
    return;
  }
  if (wait_end(next.config, record, traffic, true)) {
    check_good(next, record, traffic);
  }
}

void Test::scenario_overrun() {
  reset_and_probe(true);
  Plan first = make_plan(0);
  Plan second = make_plan(1);
  program(first.config);
  if (!start_running(first)) {
    return;
  }
  program(second.config);
  start(second);
  uint32_t status = env_.read(tmk::reg::kStatus);
  expect(status & kStatusPending, format("START while running: STATUS 0x%02x without PENDING", status));
  env_.write(tmk::reg::kCtrl, kCtrlStart);
  uint32_t interrupts = env_.read(tmk::reg::kIntStatus);
  expect(interrupts & kIntOverrun, format("third START: INT_STATUS 0x%x without OVERRUN", interrupts));

  // OVERRUN raises irq_o when enabled and clears only with PSTRB[0]
  env_.split_on_irq = false;
  env_.write(tmk::reg::kIntEnable, kIntOverrun);
  env_.run(2);
  expect(env_.irq(), "irq_o low with OVERRUN set and enabled");
  env_.write(tmk::reg::kIntStatus, kIntOverrun, 0xE);
  expect(env_.read(tmk::reg::kIntStatus) & kIntOverrun, "INT_STATUS cleared by a write with PSTRB[0] low");
  env_.write(tmk::reg::kIntStatus, kIntOverrun);
  env_.run(2);
  expect(!env_.irq(), "irq_o still high after OVERRUN was cleared");
  bool done_early = env_.read(tmk::reg::kIntStatus) & kIntDone;
  env_.write(tmk::reg::kIntEnable, kIntDone);
  env_.split_on_irq = true;
  expect(!done_early, "the first frame ended during the interrupt checks; lengthen the frame");

  Record record;
  FrameTraffic* traffic = nullptr;
  if (!wait_end(first.config, record, traffic, true)) {
    return;
  }
  check_good(first, record, traffic);
  if (!wait_end(second.config, record, traffic, true)) {
    return;
  }
  check_good(second, record, traffic);
  env_.run(3000);
  expect(env_.read(tmk::reg::kSeq) == 2, "the dropped START launched a frame");
  status = env_.read(tmk::reg::kStatus);
  expect(status == kStatusIdle, format("STATUS 0x%02x after two frames", status));
}

void Test::scenario_records() {
  reset_and_probe(true);
  std::vector<Plan> plans;
  std::vector<Record> records(2);
  std::vector<FrameTraffic*> traffic(2, nullptr);
  for (int i = 0; i < 2; ++i) {
    plans.push_back(make_plan(i));
    program(plans[i].config);
    start(plans[i]);
    if (!wait_end(plans[i].config, records[i], traffic[i], false)) {
      return;
    }
    check_good(plans[i], records[i], traffic[i]);
    expect(records[i].cycles > 0 && records[i].cycles <= env_.last_irq_rise() - plans[i].start_cycle + 4,
           format("REC_CYCLES %u outside (0, %llu]", records[i].cycles,
                  static_cast<unsigned long long>(env_.last_irq_rise() - plans[i].start_cycle + 4)));
    expect(records[i].miss_left > 0 && records[i].miss_right > 0, "REC_MISS_LEFT or REC_MISS_RIGHT is zero");
  }
  expect(env_.read(tmk::reg::kRecAck) == 3, "both records should be full");

  // Both records full, so the next start holds
  plans.push_back(make_plan(2));
  program(plans[2].config);
  start(plans[2]);
  env_.run(3000);
  uint32_t status = env_.read(tmk::reg::kStatus);
  expect(status == (kStatusPending | kStatusHold), format("START with both records full: STATUS 0x%02x", status));
  expect(env_.read(tmk::reg::kSeq) == 2, "a frame launched while its record was full");
  expect(env_.axi.total_reads() == records[0].read_bursts + records[1].read_bursts, "memory traffic during HOLD");

  // Acknowledge needs PSTRB[0]
  env_.write(tmk::reg::kRecAck, 3, 0xE);
  expect(env_.read(tmk::reg::kRecAck) == 3, "REC_ACK cleared by a write with PSTRB[0] low");
  for (int i = 0; i < 2; ++i) {
    Record again = env_.read_record(i);
    expect(again.seq == static_cast<uint32_t>(i) && again.cause == 0 && again.cycles == records[i].cycles,
           format("record %d changed while held", i));
  }
  env_.write(tmk::reg::kRecAck, 1);
  Record record;
  FrameTraffic* frame = nullptr;
  if (!wait_end(plans[2].config, record, frame, true)) {
    return;
  }
  check_good(plans[2], record, frame);
  Record kept = env_.read_record(1);
  expect(kept.seq == 1 && kept.cycles == records[1].cycles, "record 1 changed by frame 2");
  env_.write(tmk::reg::kRecAck, 2);
  expect(env_.read(tmk::reg::kRecAck) == 0, "REC_ACK not clear after acknowledging both");
}

// Aborts with read requests held back. The memory holds ARREADY low, or
// withholds R or B, from a point of the frame until some cycles after the
// ABORT, so that requests sit in the client skids and in the read manager when
// the abort starts. Software then does what the specification asks (wait for
// the interrupt, read and acknowledge the record, wait for STATUS.IDLE), and
// the clean frames between the aborts are compared with the model.
void Test::scenario_held_abort() {
  reset_and_probe(true);
  std::vector<AbortRound> rounds;
  std::string error;
  if (!parse_rounds(o_.aborts, rounds, error)) {
    env_.failures.fail(0, "--aborts: " + error);
    return;
  }
  int index = 0;
  if (!place_tail(rounds, index)) {
    return;
  }
  int aborted = 0;
  int clean = 0;
  bool next_started = false;
  Plan next;
  for (size_t i = 0; i < rounds.size(); ++i) {
    const AbortRound& round = rounds[i];
    if (round.point != AbortRound::Point::kClean) {
      held_rounds_abort_ |= !round.error_read && !round.error_write;
      if (!abort_round(round, index, next)) {
        return;
      }
      next_started = round.start_pending;
      ++aborted;
      continue;
    }
    Plan plan = next_started ? next : make_plan(index++);
    if (!next_started) {
      program(plan.config);
      start(plan);
    }
    Record record;
    FrameTraffic* traffic = nullptr;
    if (!wait_end(plan.config, record, traffic, true)) {
      return;
    }
    std::printf("round %zu clean: %s\n", i, describe(plan).c_str());
    check_good(plan, record, traffic);
    next_started = false;
    ++clean;
  }

  std::printf("held aborts: %d aborted frames, %d clean frames; at the ABORT ARVALID waited %d times, reads were "
              "outstanding %d times (at most %zu) and writes %d times\n",
              aborted, clean, aborts_on_held_ar_, aborts_on_open_reads_, most_reads_at_abort_, aborts_on_open_writes_);
  if (points_on_timeline_) {
    std::printf("tail sweep: %d of the aborts placed by the calibration frame\n", points_on_timeline_);
  }
  bool any_ar = false;
  bool any_r = false;
  bool any_aw = false;
  bool any_w = false;
  for (const AbortRound& round : rounds) {
    any_ar |= round.hold_ar;
    any_r |= round.hold_r;
    any_aw |= round.hold_aw;
    any_w |= round.hold_w;
  }
  std::printf("held aborts on the write side: AWVALID waited at %d ABORTs and W beats were owed at %d\n",
              aborts_on_waiting_aw_, aborts_on_owed_w_);
  expect(!any_ar || aborts_on_held_ar_ > 0, "cover: no ABORT met a read request held on AR");
  expect(!any_r || aborts_on_open_reads_ > 0, "cover: no ABORT met read data withheld");
  expect(!any_aw || aborts_on_waiting_aw_ > 0, "cover: no ABORT met AWVALID waiting");
  expect(!any_w || aborts_on_owed_w_ > 0, "cover: no ABORT met W beats owed to an accepted AW");
  env_.run(200);
  uint32_t status = env_.read(tmk::reg::kStatus);
  expect(status == kStatusIdle, format("STATUS 0x%02x after the last frame, expected IDLE only", status));
  expect(env_.axi.quiet(), "memory model not quiet after the last frame");
}

bool Test::run_to_point(const tmk::Config& c, const AbortRound& round) {
  uint32_t row = static_cast<uint32_t>(round.value < 0 ? c.height + round.value : round.value);
  uint64_t beats_per_row = 3ull * c.width / 16;
  std::function<bool()> reached;
  if (round.point == AbortRound::Point::kReads) {
    reached = [&] {
      FrameTraffic* frame = env_.axi.current();
      return frame && frame->read_bursts >= static_cast<uint64_t>(round.value);
    };
  } else if (round.point == AbortRound::Point::kSourceRow) {
    reached = [&] {
      FrameTraffic* frame = env_.axi.current();
      return frame && frame->left_luma_rows > row;
    };
  } else {
    reached = [&] {
      FrameTraffic* frame = env_.axi.current();
      return frame && frame->write_beats >= row * beats_per_row;
    };
  }
  if (round.point != AbortRound::Point::kReads && row >= c.height) {
    env_.failures.fail(env_.cycle(), format("%s: row outside a frame of %u rows", round.text.c_str(), c.height));
    return false;
  }
  return env_.wait(reached, frame_limit(c), round.text);
}

bool Test::abort_round(const AbortRound& round, int& index, Plan& next) {
  Plan plan = make_plan(index++);
  const tmk::Config& c = plan.config;
  program(c);
  uint64_t before = static_cast<uint64_t>(random_.range(4, 40));
  uint64_t after = static_cast<uint64_t>(random_.range(0, 120));
  auto hold = [&](bool on) {
    env_.axi.hold_ar(on && round.hold_ar);
    env_.axi.hold_r(on && round.hold_r);
    env_.axi.hold_b(on && round.hold_b);
    env_.axi.hold_aw(on && round.hold_aw);
    env_.axi.hold_w(on && round.hold_w);
  };

  // Run to the point, then hold
  if (round.point == AbortRound::Point::kStart) {
    hold(true);
    start(plan);
    env_.run(static_cast<uint64_t>(round.value));
    before = static_cast<uint64_t>(round.value);
  } else if (round.delay >= 0) {
    start(plan);
    if (!run_to_point(c, round)) {
      return false;
    }
    env_.run(static_cast<uint64_t>(round.delay));
    before = static_cast<uint64_t>(round.delay);
  } else {
    start(plan);
    if (!run_to_point(c, round)) {
      return false;
    }

    // Hold until something waits on each held channel, then a little longer
    // so that the client skids fill behind a waiting AR. Withheld R data can
    // stop the block before it raises another AR, so with both held either
    // will do. The same goes for a held AW and held W beats, because the
    // block may send W beats ahead of their AW.
    hold(true);
    auto waiting = [&] {
      bool reads = env_.axi.ar_waiting() || env_.axi.reads_outstanding() > 0;
      bool aw = env_.axi.aw_waiting();
      bool w = env_.axi.writes_waiting_for_data() > 0;
      return (!round.hold_ar || round.hold_r || env_.axi.ar_waiting()) && (!round.hold_r || reads) &&
             (!round.hold_b || env_.axi.writes_outstanding() > 0) && (!round.hold_aw || aw || (round.hold_w && w)) &&
             (!round.hold_w || w || (round.hold_aw && aw));
    };
    if (!env_.wait(waiting, kHoldWaitLimit, round.text + ": a request waiting on each held channel")) {
      return false;
    }
    env_.run(before);
  }

  // What is held back when the ABORT is written
  check_on_timeline(plan, round);
  bool ended = env_.irq();
  bool ar_waiting = env_.axi.ar_waiting();
  size_t reads_open = env_.axi.reads_outstanding();
  size_t writes_open = env_.axi.writes_outstanding();
  bool aw_waiting = env_.axi.aw_waiting();
  size_t w_owed = env_.axi.writes_waiting_for_data();
  uint64_t abort_cycle = env_.cycle();
  bool error_only = round.error_read || round.error_write;
  uint32_t expected_cause = tmk::cause::kAbort;
  if (error_only) {
    // Nothing of the error reaches the block until the hold ends
    bool given = round.error_read ? env_.axi.fail_outstanding_read(2) : env_.axi.fail_outstanding_write(2);
    expect(given, format("%s: no %s outstanding to answer with SLVERR", round.text.c_str(),
                         round.error_read ? "read burst" : "write burst"));
    expected_cause = round.error_read ? tmk::cause::kReadSlverr : tmk::cause::kWriteSlverr;
  } else {
    env_.write(tmk::reg::kCtrl, kCtrlAbort);
  }
  if (round.read_error) {
    expect(env_.axi.fail_outstanding_read(2), format("%s: no read burst outstanding to answer with SLVERR", round.text.c_str()));
    expected_cause |= tmk::cause::kReadSlverr;
  }
  uint32_t status = env_.read(tmk::reg::kStatus);
  std::printf("round %s: %s, %s at cycle %llu, %llu cycles after START, held %llu cycles before and %llu after; "
              "at the ABORT ARVALID waiting %d, %zu reads and %zu writes outstanding, AWVALID waiting %d, %zu accepted "
              "bursts owed W beats, STATUS 0x%02x\n",
              round.text.c_str(), describe(plan).c_str(),
              error_only ? "SLVERR given to a withheld response" : "ABORT", static_cast<unsigned long long>(abort_cycle),
              static_cast<unsigned long long>(abort_cycle - plan.start_cycle), static_cast<unsigned long long>(before),
              static_cast<unsigned long long>(after), ar_waiting, reads_open, writes_open, aw_waiting, w_owed, status);
  expect(!ended, format("%s: the frame ended before its ABORT, move the point earlier", round.text.c_str()));
  aborts_on_held_ar_ += ar_waiting;
  aborts_on_open_reads_ += reads_open > 0;
  aborts_on_open_writes_ += writes_open > 0;
  aborts_on_waiting_aw_ += aw_waiting;
  aborts_on_owed_w_ += w_owed > 0;
  most_reads_at_abort_ = std::max(most_reads_at_abort_, reads_open);
  // A point inside the frame must meet what it holds, or the round tests nothing
  // it names. Right after START the first request may not have been raised.
  if (round.point != AbortRound::Point::kStart) {
    expect(!round.hold_ar || round.hold_r || ar_waiting,
           format("%s: ARVALID was not waiting at the ABORT", round.text.c_str()));
    expect(!round.hold_r || ar_waiting || reads_open > 0,
           format("%s: no read outstanding at the ABORT", round.text.c_str()));
    expect(!round.hold_b || writes_open > 0, format("%s: no write outstanding at the ABORT", round.text.c_str()));
    expect(!round.hold_aw || round.hold_w || aw_waiting, format("%s: AWVALID was not waiting at the ABORT", round.text.c_str()));
    expect(!round.hold_w || round.hold_aw || w_owed > 0,
           format("%s: no accepted burst owed W beats at the ABORT", round.text.c_str()));
    expect(!(round.hold_aw && round.hold_w) || aw_waiting || w_owed > 0,
           format("%s: neither AWVALID waiting nor W beats owed at the ABORT", round.text.c_str()));
  }
  if (error_only) {
    expect((status & (kStatusBusy | kStatusAborting)) == kStatusBusy,
           format("%s: STATUS 0x%02x while the error response is withheld, expected BUSY without ABORTING",
                  round.text.c_str(), status));
  } else if (ar_waiting || reads_open > 0 || writes_open > 0 || aw_waiting) {
    expect((status & (kStatusBusy | kStatusAborting)) == (kStatusBusy | kStatusAborting),
           format("%s: STATUS 0x%02x after ABORT with transfers held, expected BUSY and ABORTING", round.text.c_str(),
                  status));
  }
  if (round.start_pending) {
    // START while aborting becomes pending and launches once the frame ends
    next = make_plan(index++);
    program(next.config);
    start(next);
    status = env_.read(tmk::reg::kStatus);
    expect(status & kStatusPending, format("%s: START while aborting, STATUS 0x%02x without PENDING", round.text.c_str(),
                                           status));
  }
  env_.run(after);
  hold(false);

  // The record of an aborted frame
  Record record;
  FrameTraffic* traffic = nullptr;
  if (!wait_end(c, record, traffic, true)) {
    return false;
  }
  expect(record.cause == expected_cause,
         format("%s: cause 0x%x, expected 0x%x", round.text.c_str(), record.cause, expected_cause));
  expect(record.config_errors == 0, format("%s: REC_CFG_ERR 0x%x", round.text.c_str(), record.config_errors));
  uint64_t span = env_.last_irq_rise() - plan.start_cycle + 4;
  expect(record.cycles > 0 && record.cycles <= span,
         format("%s: REC_CYCLES %u outside (0, %llu]", round.text.c_str(), record.cycles,
                static_cast<unsigned long long>(span)));
  if (!traffic) {
    env_.failures.fail(env_.cycle(), "no traffic record for the aborted frame");
    return false;
  }
  size_t written = 0;
  for (uint8_t count : traffic->disparity_count) {
    written += count != 0;
  }
  std::printf("round %s: the aborted frame wrote %zu of %zu disparity bytes\n", round.text.c_str(), written,
              traffic->disparity_count.size());
  // The counters count what happened up to the end
  check_counters(c, record, *traffic, false, round.text);
  if (!round.start_pending) {
    if (!env_.wait_status(kStatusIdle, true, frame_limit(c), round.text + ": STATUS.IDLE after the abort")) {
      return false;
    }
    status = env_.read(tmk::reg::kStatus);
    expect(status == kStatusIdle, format("%s: STATUS 0x%02x after the abort, expected IDLE only", round.text.c_str(), status));
    expect(env_.read(tmk::reg::kSeq) == seq_, format("%s: SEQ is not %u after the abort", round.text.c_str(), seq_));
    expect(env_.axi.quiet(), round.text + ": STATUS.IDLE while the memory model holds transactions:\n" + env_.axi.dump());
  }
  return true;
}

void Test::report_cover() {
  const AxiCover& c = env_.axi.cover();
  std::printf("cover: %llu AR, %llu AW; stalls AR %llu AW %llu W %llu; %llu interleaved R beats, %llu bursts completed "
              "ahead of older ones, %llu W beats ahead of their AW, %llu reads outstanding at most, %llu disparity and "
              "%llu confidence bursts ending on a 4 KB boundary inside a row, %llu error responses; %llu cycles of "
              "ARVALID held and %llu of R withheld by the test\n",
              static_cast<unsigned long long>(env_.axi.total_reads()), static_cast<unsigned long long>(env_.axi.total_writes()),
              static_cast<unsigned long long>(c.ar_stalls), static_cast<unsigned long long>(c.aw_stalls),
              static_cast<unsigned long long>(c.w_stalls), static_cast<unsigned long long>(c.interleaved_beats),
              static_cast<unsigned long long>(c.reordered_bursts), static_cast<unsigned long long>(c.w_before_aw),
              static_cast<unsigned long long>(c.most_reads), static_cast<unsigned long long>(c.disparity_page_splits),
              static_cast<unsigned long long>(c.confidence_page_splits),
              static_cast<unsigned long long>(c.error_responses), static_cast<unsigned long long>(c.held_ar_cycles),
              static_cast<unsigned long long>(c.held_r_cycles));
  std::printf("write cover: %llu write bursts not answered on B at most; cycles held by the test or a hold pattern "
              "with AWVALID up %llu, with WVALID up %llu, with a B response due %llu; fewest cycles from the AW and "
              "WLAST handshakes of a burst to its B response %s\n",
              static_cast<unsigned long long>(c.most_writes), static_cast<unsigned long long>(c.held_aw_cycles),
              static_cast<unsigned long long>(c.held_w_cycles), static_cast<unsigned long long>(c.held_b_cycles),
              c.closest_b == UINT64_MAX ? "none" : std::to_string(c.closest_b).c_str());
  const RequestStop& stop = env_.request_stop();
  std::string stops;
  for (int kind = 0; kind < RequestStop::kKinds; ++kind) {
    stops += format("%s%s %llu, %s, %llu", kind ? "; " : "", RequestStop::kNames[kind],
                    static_cast<unsigned long long>(stop.events[kind]),
                    stop.latest[kind] < 0 ? "none" : std::to_string(stop.latest[kind]).c_str(),
                    static_cast<unsigned long long>(RequestStop::kLastRequest[kind]));
  }
  std::printf("request stop (events, latest new AR or AW in cycles after one, the specification's last): %s\n",
              stops.c_str());
  if (!stop.openings.empty()) {
    size_t at_limit = 0;
    size_t fewest = kReadIds;
    for (const RequestStop::Opening& opening : stop.openings) {
      at_limit += opening.reads == kReadIds;
      fewest = std::min(fewest, opening.reads);
    }
    std::printf("request stop openings: %zu events stopped the requests, %zu of them with all %u read IDs in flight, "
                "the fewest in flight %zu\n",
                stop.openings.size(), at_limit, kReadIds, fewest);
  }
  if (o_.stop_at_read_limit) {
    expect(!stop.openings.empty(), "read limit: no R error, B error or ABORT stopped the requests");
    for (const RequestStop::Opening& opening : stop.openings) {
      std::printf("request stop at the read limit: %s in cycle %llu with %zu of %u read IDs in flight\n",
                  RequestStop::kNames[opening.kind], static_cast<unsigned long long>(opening.cycle), opening.reads,
                  kReadIds);
      expect(opening.reads == kReadIds,
             format("read limit: the %s in cycle %llu came with %zu of %u read IDs in flight, all %u expected",
                    RequestStop::kNames[opening.kind], static_cast<unsigned long long>(opening.cycle), opening.reads,
                    kReadIds, kReadIds));
    }
  }
  if (c.error_responses > 0) {
    expect(stop.events[RequestStop::kReadError] + stop.events[RequestStop::kWriteError] > 0,
           "request stop: error responses were given, but none was handshaken");
  }
  if (o_.scenario == "abort" || (o_.scenario == "held-abort" && held_rounds_abort_) || o_.reset_order == "abort") {
    expect(stop.events[RequestStop::kAbort] > 0, "request stop: no ABORT was written while a frame was current");
  }
  const std::pair<const char*, uint64_t> patterns[] = {{"aw", c.held_aw_cycles}, {"w", c.held_w_cycles}, {"b", c.held_b_cycles}};
  for (const auto& pattern : patterns) {
    if (env_.axi.has_hold_pattern(pattern.first)) {
      expect(pattern.second > 0, format("cover: the %s hold pattern never met a transfer waiting on it", pattern.first));
    }
  }
  if (env_.axi.plane_hold().active()) {
    std::printf("plane hold cover: %llu B responses held, %d frames watched between the two planes' last B\n",
                static_cast<unsigned long long>(c.plane_held_responses), held_plane_frames_checked_);
    expect(c.plane_held_responses > 0 && held_plane_frames_checked_ > 0,
           "cover: the plane hold held no B response or no frame reached its watch");
  }
  std::printf("read limit cover: %llu AR handshakes left all %u read IDs in flight, %llu cycles with all in flight, "
              "in which %llu R beats interleaved and %llu bursts completed ahead of older ones\n",
              static_cast<unsigned long long>(c.reads_at_limit), kReadIds,
              static_cast<unsigned long long>(c.cycles_at_limit),
              static_cast<unsigned long long>(c.interleaved_at_limit),
              static_cast<unsigned long long>(c.reordered_at_limit));
  if (o_.r_latency > 0) {
    expect(c.reads_at_limit > 0, format("cover: read bursts delayed by %u cycles, but all %u read IDs were never in "
                                        "flight at once", o_.r_latency, kReadIds));
    expect(c.interleaved_at_limit > 0 && c.reordered_at_limit > 0,
           format("cover: with all %u read IDs in flight, %llu R beats interleaved and %llu bursts completed ahead of "
                  "older ones, at least one of each expected",
                  kReadIds, static_cast<unsigned long long>(c.interleaved_at_limit),
                  static_cast<unsigned long long>(c.reordered_at_limit)));
  }
  if (o_.b_latency > 0) {
    expect(c.most_writes >= 2, format("cover: B responses delayed by %u cycles, but never two write bursts open at once",
                                      o_.b_latency));
  }
  // Random memory timing must have exercised reordering and stalls once the
  // block kept several reads in flight
  if (o_.memory == "random" && env_.axi.total_reads() >= 64) {
    expect(c.ar_stalls > 0 && c.w_stalls > 0, "cover: no AR or W ready stall under random memory timing");
    expect(c.most_reads >= 2 && c.interleaved_beats > 0 && c.reordered_bursts > 0,
           "cover: no overlapping reads, so no interleaving or reordering across IDs happened");
  }
  // The fixed mode must interleave too, or the throughput strips would be
  // measured on an easier R channel than the random tests see
  if (o_.memory == "fixed" && env_.axi.total_reads() >= 64) {
    uint64_t floor = env_.axi.total_reads() / kFixedReadsPerInterleave;
    expect(c.interleaved_beats >= floor && c.reordered_bursts > 0,
           format("cover: %llu interleaved R beats under fixed memory timing, at least %llu expected (one per %llu "
                  "read bursts), and %llu bursts completed ahead of older ones",
                  static_cast<unsigned long long>(c.interleaved_beats), static_cast<unsigned long long>(floor),
                  static_cast<unsigned long long>(kFixedReadsPerInterleave),
                  static_cast<unsigned long long>(c.reordered_bursts)));
  }
  // The 4 KB rule holds for each plane's own write path
  if (o_.layout == "page") {
    expect(c.disparity_page_splits > 0, "cover: no write burst of the disparity plane was split at a 4 KB boundary");
    expect(c.confidence_page_splits > 0, "cover: no write burst of the confidence plane was split at a 4 KB boundary");
  }
  if (!o_.errors.empty()) {
    expect(c.error_responses > 0, "cover: no error response was given");
  }
  if (o_.expect_invalid_row >= 0) {
    expect(invalid_rows_checked_ > 0, "--expect-invalid-row given, but no frame reached the check");
  }
  if (o_.expect_gray) {
    expect(gray_frames_checked_ > 0, "--expect-gray given, but no frame reached the check");
  }
  if (o_.expect_top_level) {
    expect(top_level_frames_checked_ > 0, "--expect-top-level given, but no frame reached the check");
  }
  if (!o_.expect_unique.empty()) {
    expect(uniqueness_frames_checked_ > 0, "--expect-unique given, but no frame reached the check");
  }
  if (o_.expect_weights) {
    expect(weight_frames_checked_ > 0, "--expect-weights given, but no frame reached the check");
  }
  if (o_.aw_after_w) {
    expect(c.w_before_aw > 0, "cover: no W beat was accepted ahead of its AW while AWREADY waited for WVALID");
  }
}

// b-disparity-last:CYCLES or b-confidence-last:CYCLES
void Test::parse_plane_hold(const std::string& text) {
  size_t colon = text.find(':');
  std::string target = text.substr(0, colon);
  PlaneHold hold;
  hold.plane = target == "b-disparity-last" ? PlaneHold::kDisparity
               : target == "b-confidence-last" ? PlaneHold::kConfidence
                                               : -1;
  std::string cycles = colon == std::string::npos ? "" : text.substr(colon + 1);
  char* end = nullptr;
  hold.cycles = static_cast<uint32_t>(std::strtoul(cycles.c_str(), &end, 0));
  if (hold.plane < 0 || cycles.empty() || *end != '\0' || hold.cycles == 0 || env_.axi.plane_hold().active()) {
    env_.failures.fail(0, "bad hold pattern " + text + ", expected one of b-disparity-last or b-confidence-last, then "
                                                       ":CYCLES above 0");
    return;
  }
  env_.axi.set_plane_hold(hold);
}

uint64_t Test::run() {
  MemoryTiming timing;
  if (o_.memory == "ideal") {
    timing.mode = MemoryTiming::Mode::kIdeal;
  } else if (o_.memory == "fixed") {
    timing.mode = MemoryTiming::Mode::kFixed;
    timing.ready_drop = 0.25;
    timing.valid_gap = 0.0;
  } else if (o_.memory != "random") {
    env_.failures.fail(0, "unknown memory mode " + o_.memory);
  }
  timing.aw_after_w = o_.aw_after_w;
  timing.b_latency = o_.b_latency;
  timing.r_latency = o_.r_latency;
  env_.axi.set_timing(timing);
  for (const std::string& text : o_.hold_patterns) {
    if (text.rfind("b-", 0) == 0) {
      parse_plane_hold(text);
      continue;
    }
    size_t colon = text.find(':');
    size_t slash = text.find('/');
    bool parsed = colon != std::string::npos && slash != std::string::npos && slash > colon;
    if (!parsed ||
        !env_.axi.set_hold_pattern(text.substr(0, colon),
                                   static_cast<uint32_t>(std::strtoul(text.substr(colon + 1, slash - colon - 1).c_str(), nullptr, 0)),
                                   static_cast<uint32_t>(std::strtoul(text.substr(slash + 1).c_str(), nullptr, 0)))) {
      env_.failures.fail(0, "bad hold pattern " + text + ", expected aw, w or b:LOW/HIGH with both above 0");
    }
  }

  std::printf("test %s: scenario %s, %dx%d, ndisp %d, scene %s, mesh %s/%s, memory %s%s, seed %llu\n", o_.name.c_str(),
              o_.scenario.c_str(), o_.width, o_.height, o_.ndisp, o_.scene.c_str(), o_.left_mesh.c_str(),
              o_.right_mesh.c_str(), o_.memory.c_str(), o_.aw_after_w ? " (AWREADY after WVALID)" : "",
              static_cast<unsigned long long>(o_.seed));
  if (o_.scenario == "frame") {
    scenario_frame();
  } else if (o_.scenario == "errors") {
    scenario_errors();
  } else if (o_.scenario == "reset") {
    scenario_reset();
  } else if (o_.scenario == "regs") {
    scenario_regs();
  } else if (o_.scenario == "config") {
    scenario_config_checks();
  } else if (o_.scenario == "abort") {
    scenario_abort();
  } else if (o_.scenario == "overrun") {
    scenario_overrun();
  } else if (o_.scenario == "records") {
    scenario_records();
  } else if (o_.scenario == "held-abort") {
    scenario_held_abort();
  } else {
    env_.failures.fail(0, "unknown scenario " + o_.scenario);
  }
  env_.run(10);
  report_cover();
  if (env_.sva_failed() && env_.failures.count() == 0) {
    env_.failures.fail(env_.cycle(), "an SVA assertion failed");
  }
  std::printf("%llu cycles simulated\n", static_cast<unsigned long long>(env_.cycle()));
  return env_.failures.count();
}

}  // namespace

uint64_t run_test(int argc, char** argv, const Options& options) {
  Test test(argc, argv, options);
  return test.run();
}

}  // namespace tb
