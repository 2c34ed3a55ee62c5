// Temuka-SDE frame-level reference model
#pragma once

#include <array>
#include <cstddef>
#include <cstdint>
#include <memory>
#include <stdexcept>
#include <string>
#include <unordered_map>
#include <utility>
#include <vector>

#include "tmk_scene.h"

namespace tmk {

// Register offsets
namespace reg {
constexpr uint32_t kId = 0x000;
constexpr uint32_t kCtrl = 0x004;
constexpr uint32_t kStatus = 0x008;
constexpr uint32_t kIntStatus = 0x00C;
constexpr uint32_t kIntEnable = 0x010;
constexpr uint32_t kRecAck = 0x014;
constexpr uint32_t kSeq = 0x018;
constexpr uint32_t kFrameWidth = 0x020;
constexpr uint32_t kFrameHeight = 0x024;
constexpr uint32_t kNdisp = 0x028;
constexpr uint32_t kOutside = 0x02C;
constexpr uint32_t kSrcLyBase = 0x030;
constexpr uint32_t kSrcLyStride = 0x034;
constexpr uint32_t kSrcLuvBase = 0x038;
constexpr uint32_t kSrcLuvStride = 0x03C;
constexpr uint32_t kSrcRyBase = 0x040;
constexpr uint32_t kSrcRyStride = 0x044;
constexpr uint32_t kMeshLBase = 0x048;
constexpr uint32_t kMeshLStride = 0x04C;
constexpr uint32_t kMeshRBase = 0x050;
constexpr uint32_t kMeshRStride = 0x054;
constexpr uint32_t kOutDispBase = 0x058;
constexpr uint32_t kOutDispStride = 0x05C;
constexpr uint32_t kOutConfBase = 0x060;
constexpr uint32_t kOutConfStride = 0x064;
constexpr uint32_t kCensusCount = 0x068;
constexpr uint32_t kWeightShift = 0x06C;
constexpr uint32_t kWeightTable0 = 0x070;
constexpr uint32_t kUniqueness = 0x080;
constexpr uint32_t kLrCtrl = 0x084;
constexpr uint32_t kPostCtrl = 0x088;
constexpr uint32_t kConfCtrl = 0x08C;
constexpr uint32_t kSgmCtrl = 0x090;
constexpr uint32_t kSearchOffset = 0x094;
constexpr uint32_t kCensusPoint0 = 0x100;
constexpr uint32_t kRecord0 = 0x200;
constexpr uint32_t kRecord1 = 0x240;
}  // namespace reg

// Values of the read-only ID and the reset value of SGM_CTRL
constexpr uint32_t kIdValue = 0x544D4B12;
constexpr uint32_t kSgmCtrlReset = 0x00020000;

// Frame record cause bits
namespace cause {
constexpr uint32_t kConfig = 1u << 0;
constexpr uint32_t kAbort = 1u << 1;
constexpr uint32_t kReadSlverr = 1u << 2;
constexpr uint32_t kReadDecerr = 1u << 3;
constexpr uint32_t kWriteSlverr = 1u << 4;
constexpr uint32_t kWriteDecerr = 1u << 5;
}  // namespace cause

// Configuration check bits of REC_CFG_ERR
namespace cfg_err {
constexpr uint32_t kWidth = 1u << 0;
constexpr uint32_t kHeight = 1u << 1;
constexpr uint32_t kNdisp = 1u << 2;
constexpr uint32_t kSrcLy = 1u << 3;
constexpr uint32_t kSrcLuv = 1u << 4;
constexpr uint32_t kSrcRy = 1u << 5;
constexpr uint32_t kMeshL = 1u << 6;
constexpr uint32_t kMeshR = 1u << 7;
constexpr uint32_t kOutDisp = 1u << 8;
constexpr uint32_t kOutConf = 1u << 9;
constexpr uint32_t kCensusCount = 1u << 10;
constexpr uint32_t kCensusPoint = 1u << 11;
constexpr uint32_t kSearchOffset = 1u << 12;
}  // namespace cfg_err

constexpr int kMaxCensusPoints = 24;
constexpr int kWeightEntries = 30;
constexpr int kWindowRadius = 15;
constexpr uint16_t kInvalidDisparity = 0xFFFF;
// Whole disparities run from 0 to 255, so the window o to o + D - 1 ends at 255 at most
constexpr int kDisparityRange = 256;
// Winner of a pixel without a candidate, and right disparity of right pixels W - o to W - 1
constexpr uint16_t kNoDisparity = 0xFFFF;
constexpr uint32_t kVerticalBound = 47616;
constexpr uint64_t kHorizontalBound = 94470144;
constexpr uint32_t kColumnWeightBound = 1984;
constexpr uint32_t kTotalWeightBound = 3936256;
constexpr uint64_t kNormalizedBound = 12288;
constexpr int kSgmPaths = 4;
constexpr int kSgmPenaltyMax = 127;
constexpr uint32_t kSgmSumBound = 604;
// Total weight of every pixel in SGM mode, so that Hn = S
constexpr uint32_t kSgmTotalWeight = 512;

// Field values of the working configuration registers. The constructor gives the
// reset values. Fields hold exactly what the register fields can hold.
struct Config {
  uint32_t width = 1280;
  uint32_t height = 800;
  uint32_t ndisp = 128;
  uint32_t outside_policy = 1;

  uint32_t src_ly_base = 0;
  uint32_t src_ly_stride = 1280;
  uint32_t src_luv_base = 0;
  uint32_t src_luv_stride = 1280;
  uint32_t src_ry_base = 0;
  uint32_t src_ry_stride = 1280;
  uint32_t mesh_l_base = 0;
  uint32_t mesh_l_stride = 704;
  uint32_t mesh_r_base = 0;
  uint32_t mesh_r_stride = 704;
  uint32_t out_disp_base = 0;
  uint32_t out_disp_stride = 2560;
  uint32_t out_conf_base = 0;
  uint32_t out_conf_stride = 1280;

  uint32_t census_count = 6;
  // Signed 4-bit DX and DY, sign-extended
  std::array<int, kMaxCensusPoints> census_dx{};
  std::array<int, kMaxCensusPoints> census_dy{};
  uint32_t weight_shift = 1;
  // 3-bit weight codes, weight = code ? 1 << (code - 1) : 0
  std::array<uint8_t, kWeightEntries> weight_table{};

  // UNIQUENESS RATIO and FLOOR
  uint32_t uniqueness = 16;
  uint32_t margin_floor = 0;
  bool lr_enable = true;
  uint32_t lr_threshold = 1;
  bool median_enable = true;
  bool refine_enable = true;
  uint32_t conf_gain = 0;
  // SGM_CTRL MODE, P1 and P2
  bool sgm_enable = false;
  uint32_t sgm_p1 = 0;
  uint32_t sgm_p2 = 2;
  // SEARCH_OFFSET OFFSET, the first disparity of the search window
  uint32_t search_offset = 0;

  Config();

  // A full-strobe APB write or read of a configuration register. Returns false for
  // an offset outside the configuration registers 0x020 to 0x15C.
  bool write_register(uint32_t offset, uint32_t value);
  bool read_register(uint32_t offset, uint32_t& value) const;

  // Smallest legal strides and default sizes for a W x H frame at ndisp levels
  static Config for_frame(uint32_t width, uint32_t height, uint32_t ndisp);
};

// REC_CFG_ERR bits of a shadow configuration, zero when the frame can run
uint32_t check_config(const Config& config);

// Byte-addressed memory with 32-bit address wrap
class Memory {
 public:
  virtual ~Memory() = default;
  virtual uint8_t read_byte(uint32_t address) const = 0;
  virtual void write_byte(uint32_t address, uint8_t value) = 0;
};

// Sparse 4 KB pages. Bytes never written read as fill_value.
class SparseMemory : public Memory {
 public:
  explicit SparseMemory(uint8_t fill_value = 0) : fill_(fill_value) {}
  uint8_t read_byte(uint32_t address) const override;
  void write_byte(uint32_t address, uint8_t value) override;
  void write_block(uint32_t address, const uint8_t* data, size_t size);
  // Addresses written since construction or the last clear, sorted
  std::vector<uint32_t> written_addresses() const;
  bool was_written(uint32_t address) const;
  void clear();

 private:
  struct Page {
    std::vector<uint8_t> bytes;
    std::vector<uint8_t> written;
  };
  uint8_t fill_;
  std::unordered_map<uint32_t, Page> pages_;
};

// Source data of one frame, already fetched from memory. Meshes are x then y per node.
struct SourceFrame {
  int width = 0;
  int height = 0;
  std::vector<uint8_t> left_y;   // W x H
  std::vector<uint8_t> left_uv;  // W bytes x H/2 rows, U then V
  std::vector<uint8_t> right_y;  // W x H
  std::vector<int32_t> left_mesh;
  std::vector<int32_t> right_mesh;
};

// Reads the source planes and meshes that the configuration names
SourceFrame fetch_sources(const Config& config, const Memory& memory);

// Sums of one pixel over its window, kept on request. Entry k belongs to disparity o + k.
struct Probe {
  int x = 0;
  int y = 0;
  std::vector<uint32_t> cost;
  std::vector<uint32_t> vertical;
  std::vector<uint64_t> horizontal;
  std::vector<uint64_t> normalized;
};

// Every stage of the fixed-point model, one entry per pixel in raster order
struct FrameResult {
  uint32_t config_errors = 0;
  uint32_t cause = 0;
  bool ran = false;
  int width = 0;
  int height = 0;
  int ndisp = 0;
  // Search offset o, the first disparity of the window
  int offset = 0;
  bool sgm = false;

  // Rectification, source positions in 1/64 pixel
  std::vector<int64_t> left_px;
  std::vector<int64_t> left_py;
  std::vector<int64_t> right_px;
  std::vector<int64_t> right_py;
  std::vector<uint8_t> left_outside;
  std::vector<uint8_t> right_outside;
  std::vector<uint8_t> left_invalid;
  std::vector<uint8_t> right_invalid;
  std::vector<uint8_t> left_luma;
  std::vector<uint8_t> left_u;
  std::vector<uint8_t> left_v;
  std::vector<uint8_t> right_luma;

  // Census
  std::vector<uint32_t> left_code;
  std::vector<uint32_t> right_code;

  // Selection. Pixels with x < o have no candidate: their winner is kNoDisparity, their
  // refined value 0xFFFF and every flag and cost 0. The winner is the whole disparity
  // o + k. Cost neighbours are kept where refinement applied.
  std::vector<uint8_t> has_candidate;
  std::vector<uint16_t> winner;
  std::vector<uint64_t> best_cost;
  std::vector<uint64_t> second_cost;
  std::vector<uint8_t> second_exists;
  std::vector<uint8_t> unique_fail;
  std::vector<uint8_t> margin_fail;
  std::vector<uint8_t> refined;
  std::vector<uint64_t> cost_minus;
  std::vector<uint64_t> cost_plus;
  std::vector<uint16_t> refined_disparity;
  std::vector<uint8_t> confidence;

  // Right view and left-right check. Weight sums belong to the left pixel. Right
  // pixels W - o to W - 1 have no right disparity and hold kNoDisparity.
  std::vector<uint32_t> column_weight;
  std::vector<uint32_t> total_weight;
  std::vector<uint16_t> right_disparity;
  std::vector<uint8_t> lr_fail;

  // Outputs, 0xFFFF where invalid
  std::vector<uint16_t> pre_median;
  std::vector<uint16_t> disparity;
  std::vector<uint8_t> output_confidence;
  uint32_t invalid_count = 0;

  uint32_t largest_vertical = 0;
  uint64_t largest_horizontal = 0;
  std::vector<Probe> probes;

  size_t index(int x, int y) const { return static_cast<size_t>(y) * width + x; }
};

// Runs one frame from memory as the block would after launch with this shadow
// configuration. A configuration that fails a check gives cause CONFIG and no planes.
FrameResult run_frame(const Config& config, const Memory& memory,
                      const std::vector<std::pair<int, int>>& probes = {});

// Same, on sources already in hand. Sizes come from the configuration.
FrameResult run_source(const Config& config, const SourceFrame& source,
                       const std::vector<std::pair<int, int>>& probes = {});

// Left-right check, validity, median and output planes of a frame from its stored
// selection and right view. run_source ends with it. Only UNIQUENESS, LR_CTRL and
// the MEDIAN enable act here alone, so a sweep of those fields can call it again on
// the same frame instead of running the frame again.
void finish_frame(const Config& config, FrameResult& result);

// Writes both output planes into memory at base + y * stride, little-endian
void store_outputs(const Config& config, const FrameResult& result, Memory& memory);

// Unquantized weights 64 exp(-dist ln2 / 5) on a real distance, same pipeline otherwise.
// It reuses the rectified planes and census codes of a fixed-point run. There is
// no double model of SGM mode, and it throws ModelError when asked for one.
struct DoubleResult {
  int width = 0;
  int height = 0;
  // Whole disparity, -1 where the pixel has no candidate
  std::vector<int> winner;
  std::vector<uint8_t> valid;
  // Pixels, NaN where invalid
  std::vector<double> disparity;
  std::vector<double> pre_median;
};

DoubleResult run_double(const Config& config, const FrameResult& fixed);
double exponential_weight(const Config& config, int yuv_distance);

// Refined pixels compared with the double parabola through the same integer costs
struct RefinementReport {
  size_t refined_pixels = 0;
  size_t checked_pixels = 0;
  size_t violations = 0;
  double largest_error = 0.0;
  int first_x = -1;
  int first_y = -1;
};

// disparities: W x H 8.4 values to check (nullptr checks the model's own refined plane).
// Pixels whose value is 0xFFFF are not checked.
RefinementReport check_refinement(const FrameResult& model, const uint16_t* disparities);

// Accuracy of one output against ground truth on non-occluded pixels. A pixel is
// bad when it is valid and more than one level off. Invalid pixels are counted
// apart, and the strict figure counts them as bad too.
struct AccuracyCount {
  size_t considered = 0;
  size_t bad = 0;
  size_t invalid = 0;

  void add(const AccuracyCount& other);
  // Percent of the considered pixels
  double bad_percent() const;
  double invalid_percent() const;
  double strict_percent() const;
};

AccuracyCount count_accuracy(const StereoFrame& scene, const uint16_t* disparities);
AccuracyCount count_accuracy(const StereoFrame& scene, const std::vector<double>& disparities);

// Limits of the accuracy target in percent of the non-occluded pixels
constexpr double kAccuracyBadLimit = 6.0;
constexpr double kAccuracyMarginPoints = 1.0;

// True when every field that the accuracy target fixes holds its reset value.
// SGM_CTRL.MODE is left out, because the target runs in both modes, and so is
// SEARCH_OFFSET, which AccuracyTable compares with the disparity base of each scene.
bool at_reset_settings(const Config& config);

// Per-scene counts of several outputs of the accuracy scene set, printed as one
// table. In ASW mode the last output is the double model, which the checks
// compare against. In SGM mode only the bad-rate limit applies. Frames at a search
// offset must show the accuracy scenes rendered with that disparity base.
class AccuracyTable {
 public:
  explicit AccuracyTable(std::vector<std::string> outputs);
  void add(const SceneParams& scene, const Config& config, const std::vector<AccuracyCount>& counts);
  std::vector<AccuracyCount> pooled() const;
  void print() const;
  // Failure messages of the target for output `tested`, empty when it is met.
  // check is check_frames and check_limits together.
  std::vector<std::string> check(size_t tested) const;
  // Frames that are not the scene set at the reset configuration and one offset
  std::vector<std::string> check_frames() const;
  // Limits that output `tested` misses
  std::vector<std::string> check_limits(size_t tested) const;
  // Search offset of the frames
  int offset() const { return offset_; }

 private:
  std::vector<std::string> outputs_;
  std::vector<SceneParams> scenes_;
  bool at_reset_ = true;
  bool sgm_ = false;
  bool mixed_modes_ = false;
  int offset_ = 0;
  bool offset_apart_ = false;
  std::vector<std::vector<AccuracyCount>> counts_;
};

// A rendered scene as the block would fetch it, without a memory image
SourceFrame source_from_scene(const StereoFrame& scene);

// Stores a rendered scene at the bases and strides of the configuration
void load_scene(const StereoFrame& scene, const Config& config, Memory& memory);

// Stage functions of the fixed-point model
int64_t mesh_position(int64_t a, int64_t b, int64_t c, int64_t e, int fx, int fy);
uint8_t bilinear_sample(const uint8_t* plane, size_t row_bytes, int step, int columns, int rows, int64_t px,
                        int64_t py);
uint32_t census_code(const Config& config, const uint8_t* luma, int width, int height, int x, int y);
uint32_t weight_value(const Config& config, int yuv_distance);

// Manhattan YUV distance between two left pixels of the rectified planes, before
// the distance shift. Both models take their weights from it.
int yuv_distance(const FrameResult& frame, size_t p, size_t q);

// A pixel has candidates when kmax >= 0. winner is the whole disparity o + index.
struct Selection {
  bool has_candidate = true;
  int index = 0;
  int winner = 0;
  uint64_t best = 0;
  bool has_second = false;
  uint64_t second = 0;
  bool unique_fail = false;
  bool margin_fail = false;
  bool refined = false;
  uint16_t disparity = 0;
  uint8_t confidence = 0;
};

// costs[k] for window index k = 0 to kmax, the candidates o + k of one left pixel
// with o = SEARCH_OFFSET, so kmax = min(D - 1, x - o). The margin test takes the
// total weight Wt. A negative kmax gives a pixel without a candidate: winner
// kNoDisparity, disparity 0xFFFF, confidence 0 and no failed test.
Selection select_disparity(const Config& config, const uint64_t* costs, int kmax, uint32_t total_weight);

// The uniqueness test on RATIO and the margin test on FLOOR, true when the test fails
bool uniqueness_fails(const Config& config, uint64_t best, bool has_second, uint64_t second);
bool margin_fails(const Config& config, uint64_t best, bool has_second, uint64_t second, uint32_t total_weight);

// Right-view cost (H * r) >> e with e = floor(log2 total) and r = floor(2^(e+9) / total)
uint64_t normalize_cost(uint64_t horizontal, uint32_t total_weight);

// Right disparities of one row from its normalized sums, costs[x * levels + k] for
// disparity offset + k. Right pixel xr gets offset + the lowest k of minimum cost
// over left pixels xr + offset + k, and right pixels width - offset to width - 1
// get kNoDisparity.
void right_view(const uint64_t* costs, int width, int levels, uint16_t* disparities, int offset = 0);

// Sum S of the four SGM path costs of a frame. cost and sum are indexed
// [(y * width + x) * levels + k] by window index, so the same call serves every
// search offset: the window ends k = 0 and k = levels - 1 are d = o and o + D - 1. Throws ModelError when a path cost exceeds the
// largest cost plus P2 or S exceeds 604.
void sgm_path_sum(const std::vector<uint8_t>& cost, int width, int height, int levels, int p1, int p2, std::vector<uint16_t>& sum);

// Invalid-aware 3x3 median of a pre-median plane
void median_filter(const std::vector<uint16_t>& input, int width, int height, std::vector<uint16_t>& output);

// Median of the valid values of the 3x3 window at (x, y) inside the frame, the
// lower middle one for an even count. The fixed-point and double models share
// this rule, so it is written once for both value types.
template <typename T, typename Valid>
T median_window(const std::vector<T>& plane, int width, int height, int x, int y, Valid valid) {
  T values[9];
  int count = 0;
  for (int dy = -1; dy <= 1; ++dy) {
    for (int dx = -1; dx <= 1; ++dx) {
      int sx = x + dx;
      int sy = y + dy;
      if (sx < 0 || sx >= width || sy < 0 || sy >= height) continue;
      T value = plane[static_cast<size_t>(sy) * width + sx];
      if (!valid(value)) continue;
      int k = count++;
      for (; k > 0 && values[k - 1] > value; --k) values[k] = values[k - 1];
      values[k] = value;
    }
  }
  return values[(count - 1) >> 1];
}

// Thrown when a derived bound or an internal invariant of the model fails
class ModelError : public std::runtime_error {
 public:
  using std::runtime_error::runtime_error;
};

}  // namespace tmk
