// Temuka-SDE fixed-point reference model
#include "tmk_model.h"

#include <algorithm>
#include <cmath>
#include <cstdlib>
#include <cstring>

namespace tmk {

namespace {

const int kDefaultDx[6] = {-2, 2, -3, 3, -2, 2};
const int kDefaultDy[6] = {-3, -3, 0, 0, 3, 3};

int64_t floor_shift(int64_t value, int bits) {
  // Arithmetic shift written out, so it does not rest on the compiler
  if (value >= 0) return value >> bits;
  return -((-value + (int64_t{1} << bits) - 1) >> bits);
}

int64_t clamp64(int64_t value, int64_t low, int64_t high) {
  return std::min(std::max(value, low), high);
}

int sign_extend4(uint32_t field) { return (field & 0x8) ? static_cast<int>(field) - 16 : static_cast<int>(field); }

int popcount32(uint32_t value) { return __builtin_popcount(value); }

void check(bool condition, const char* what) {
  if (!condition) throw ModelError(what);
}

struct Rectified {
  std::vector<int64_t> px;
  std::vector<int64_t> py;
  std::vector<uint8_t> outside;
};

// Mesh interpolation for every output pixel of one camera
Rectified interpolate_mesh(const std::vector<int32_t>& mesh, int width, int height) {
  Rectified out;
  size_t pixels = static_cast<size_t>(width) * height;
  out.px.resize(pixels);
  out.py.resize(pixels);
  out.outside.resize(pixels);
  int nodes_x = width / 16 + 1;
  auto node = [&](int n, int m, int axis) -> int64_t {
    return mesh[2 * (static_cast<size_t>(m) * nodes_x + n) + axis];
  };

  for (int y = 0; y < height; ++y) {
    int m = y >> 4;
    int64_t fy = y & 15;
    for (int x = 0; x < width; ++x) {
      int n = x >> 4;
      int64_t fx = x & 15;
      int64_t position[2];
      for (int axis = 0; axis < 2; ++axis) {
        position[axis] = mesh_position(node(n, m, axis), node(n + 1, m, axis), node(n, m + 1, axis),
                                       node(n + 1, m + 1, axis), static_cast<int>(fx), static_cast<int>(fy));
      }
      size_t i = static_cast<size_t>(y) * width + x;
      out.px[i] = position[0];
      out.py[i] = position[1];
      out.outside[i] = position[0] < 0 || position[0] > 64 * int64_t{width - 1} || position[1] < 0 ||
                       position[1] > 64 * int64_t{height - 1};
    }
  }
  return out;
}

}  // namespace

int64_t mesh_position(int64_t a, int64_t b, int64_t c, int64_t e, int fx, int fy) {
  int64_t sum = int64_t{16 - fx} * (16 - fy) * a + int64_t{fx} * (16 - fy) * b + int64_t{16 - fx} * fy * c +
                int64_t{fx} * fy * e;
  return floor_shift(sum + 128, 8);
}

uint8_t bilinear_sample(const uint8_t* plane, size_t row_bytes, int step, int columns, int rows, int64_t px, int64_t py) {
  int64_t ix = floor_shift(px, 6);
  int64_t iy = floor_shift(py, 6);
  int64_t ax = px - ix * 64;
  int64_t ay = py - iy * 64;
  int64_t c0 = clamp64(ix, 0, columns - 1);
  int64_t c1 = clamp64(ix + 1, 0, columns - 1);
  int64_t r0 = clamp64(iy, 0, rows - 1);
  int64_t r1 = clamp64(iy + 1, 0, rows - 1);
  int64_t t00 = plane[r0 * row_bytes + c0 * step];
  int64_t t10 = plane[r0 * row_bytes + c1 * step];
  int64_t t01 = plane[r1 * row_bytes + c0 * step];
  int64_t t11 = plane[r1 * row_bytes + c1 * step];
  int64_t value = ((64 - ax) * (64 - ay) * t00 + ax * (64 - ay) * t10 + (64 - ax) * ay * t01 + ax * ay * t11 + 2048) >> 12;
  check(value >= 0 && value <= 255, "bilinear sample out of range");
  return static_cast<uint8_t>(value);
}

uint32_t census_code(const Config& config, const uint8_t* luma, int width, int height, int x, int y) {
  uint8_t centre = luma[static_cast<size_t>(y) * width + x];
  uint32_t code = 0;
  for (int k = 0; k < static_cast<int>(config.census_count); ++k) {
    int sx = static_cast<int>(clamp64(x + config.census_dx[k], 0, width - 1));
    int sy = static_cast<int>(clamp64(y + config.census_dy[k], 0, height - 1));
    if (luma[static_cast<size_t>(sy) * width + sx] < centre) code |= 1u << k;
  }
  return code;
}

uint32_t weight_value(const Config& config, int yuv_distance) {
  int distance = yuv_distance >> config.weight_shift;
  if (distance >= kWeightEntries) return 0;
  uint32_t code = config.weight_table[distance];
  return code == 0 ? 0 : 1u << (code - 1);
}

namespace {

void census(const Config& config, const std::vector<uint8_t>& luma, int width, int height,
            std::vector<uint32_t>& codes) {
  codes.assign(static_cast<size_t>(width) * height, 0);
  for (int y = 0; y < height; ++y) {
    for (int x = 0; x < width; ++x) codes[static_cast<size_t>(y) * width + x] = census_code(config, luma.data(), width, height, x, y);
  }
}

}  // namespace

int yuv_distance(const FrameResult& frame, size_t p, size_t q) {
  return std::abs(int{frame.left_luma[p]} - int{frame.left_luma[q]}) +
         std::abs(int{frame.left_u[p]} - int{frame.left_u[q]}) + std::abs(int{frame.left_v[p]} - int{frame.left_v[q]});
}

// Invalid-aware 3x3 median, lower middle for an even count
void median_filter(const std::vector<uint16_t>& input, int width, int height, std::vector<uint16_t>& output) {
  output.assign(input.size(), kInvalidDisparity);
  for (int y = 0; y < height; ++y) {
    for (int x = 0; x < width; ++x) {
      size_t centre = static_cast<size_t>(y) * width + x;
      if (input[centre] == kInvalidDisparity) continue;
      output[centre] =
          median_window(input, width, height, x, y, [](uint16_t value) { return value != kInvalidDisparity; });
    }
  }
}

bool uniqueness_fails(const Config& config, uint64_t best, bool has_second, uint64_t second) {
  return config.uniqueness != 0 && has_second && 256 * best >= (256 - uint64_t{config.uniqueness}) * second;
}

bool margin_fails(const Config& config, uint64_t best, bool has_second, uint64_t second, uint32_t total_weight) {
  if (!has_second) return false;
  check(second >= best, "second cost below best cost");
  return 512 * (second - best) < uint64_t{config.margin_floor} * total_weight;
}

Selection select_disparity(const Config& config, const uint64_t* h, int kmax, uint32_t total_weight) {
  Selection out;
  const int offset = static_cast<int>(config.search_offset);
  if (kmax < 0) {
    out.has_candidate = false;
    out.winner = kNoDisparity;
    out.disparity = kInvalidDisparity;
    return out;
  }
  int best = 0;
  for (int k = 1; k <= kmax; ++k) {
    if (h[k] < h[best]) best = k;
  }
  uint64_t c1 = h[best];
  bool has_second = false;
  uint64_t c2 = 0;
  for (int k = 0; k <= kmax; ++k) {
    if (std::abs(k - best) < 2) continue;
    if (!has_second || h[k] < c2) c2 = h[k];
    has_second = true;
  }
  out.index = best;
  out.winner = offset + best;
  out.best = c1;
  out.has_second = has_second;
  out.second = c2;
  out.unique_fail = uniqueness_fails(config, c1, has_second, c2);
  out.margin_fail = margin_fails(config, c1, has_second, c2, total_weight);

  // Refinement, integer at both ends of the window
  int64_t disparity = 16 * int64_t{offset + best};
  if (config.refine_enable && best > 0 && best < kmax) {
    int64_t cm = static_cast<int64_t>(h[best - 1]);
    int64_t cp = static_cast<int64_t>(h[best + 1]);
    int64_t den = cm + cp - 2 * static_cast<int64_t>(c1);
    check(den >= 1, "parabola denominator below 1");
    int64_t num = cm - cp;
    int64_t magnitude = (16 * std::abs(num) + den) / (2 * den);
    int64_t delta = num < 0 ? -magnitude : magnitude;
    check(delta >= -8 && delta <= 8, "refinement offset outside [-8, 8]");
    disparity += delta;
    out.refined = true;
  }
  check(disparity >= 16 * int64_t{offset} && disparity <= 16 * int64_t{offset + kmax} &&
            disparity <= 16 * (kDisparityRange - 1),
        "disparity outside the window");
  out.disparity = static_cast<uint16_t>(disparity);

  // Confidence
  if (has_second && c2 != 0) {
    check(c2 >= c1, "second cost below best cost");
    uint64_t q = 256 * (c2 - c1) / c2;
    out.confidence = static_cast<uint8_t>(std::min<uint64_t>(255, q << config.conf_gain));
  }
  return out;
}

uint64_t normalize_cost(uint64_t horizontal, uint32_t total_weight) {
  if (total_weight == 0) return 0;
  int exponent = 31 - __builtin_clz(total_weight);
  uint64_t reciprocal = (uint64_t{1} << (exponent + 9)) / total_weight;
  check(reciprocal >= 256 && reciprocal <= 512, "reciprocal outside [256, 512]");
  return (horizontal * reciprocal) >> exponent;
}

void right_view(const uint64_t* costs, int width, int levels, uint16_t* disparities, int offset) {
  for (int xr = 0; xr < width; ++xr) {
    int top = std::min(levels - 1, width - 1 - offset - xr);
    if (top < 0) {
      disparities[xr] = kNoDisparity;
      continue;
    }
    int best = 0;
    uint64_t best_cost = costs[static_cast<size_t>(xr + offset) * levels];
    for (int k = 1; k <= top; ++k) {
      uint64_t cost = costs[static_cast<size_t>(xr + offset + k) * levels + k];
      if (cost < best_cost) {
        best = k;
        best_cost = cost;
      }
    }
    disparities[xr] = static_cast<uint16_t>(offset + best);
  }
}

// Semi-global path costs
namespace {

// L_r(p, .) from the cost vector of p and the path vector of its predecessor q
void sgm_step(const uint8_t* cost, const uint16_t* previous, int levels, int p1, int p2, uint16_t* path) {
  int lowest = previous[0];
  for (int e = 1; e < levels; ++e) lowest = std::min<int>(lowest, previous[e]);
  for (int d = 0; d < levels; ++d) {
    int candidate = previous[d];
    if (d > 0) candidate = std::min(candidate, previous[d - 1] + p1);
    if (d < levels - 1) candidate = std::min(candidate, previous[d + 1] + p1);
    check(candidate >= lowest, "path candidate below the predecessor minimum");
    path[d] = static_cast<uint16_t>(cost[d] + std::min(candidate - lowest, p2));
  }
}

}  // namespace

void sgm_path_sum(const std::vector<uint8_t>& cost, int width, int height, int levels, int p1, int p2,
                  std::vector<uint16_t>& sum) {
  check(width >= 1 && height >= 1 && levels >= 1, "SGM frame size below 1");
  check(p1 >= 0 && p1 <= kSgmPenaltyMax && p2 >= 0 && p2 <= kSgmPenaltyMax, "SGM penalty outside 0 to 127");
  const size_t row_size = static_cast<size_t>(width) * levels;
  check(cost.size() == row_size * height, "SGM cost size differs from the frame");
  const int largest_cost = cost.empty() ? 0 : *std::max_element(cost.begin(), cost.end());
  const int path_bound = largest_cost + p2;

  // Paths 1 to 3 read the row above, path 0 the pixel to the left
  std::vector<uint16_t> above[kSgmPaths];
  std::vector<uint16_t> current[kSgmPaths];
  for (int r = 1; r < kSgmPaths; ++r) {
    above[r].assign(row_size, 0);
    current[r].assign(row_size, 0);
  }
  current[0].assign(row_size, 0);
  sum.assign(cost.size(), 0);

  for (int y = 0; y < height; ++y) {
    const uint8_t* row_cost = &cost[static_cast<size_t>(y) * row_size];
    for (int x = 0; x < width; ++x) {
      const size_t k = static_cast<size_t>(x) * levels;
      const uint8_t* c = row_cost + k;
      uint16_t* left = &current[0][k];
      uint16_t* diagonal = &current[1][k];
      uint16_t* vertical = &current[2][k];
      uint16_t* anti_diagonal = &current[3][k];

      // Path starts
      auto start = [&](uint16_t* path) {
        for (int d = 0; d < levels; ++d) path[d] = c[d];
      };
      if (x == 0) {
        start(left);
      } else {
        sgm_step(c, &current[0][k - levels], levels, p1, p2, left);
      }
      if (x == 0 || y == 0) {
        start(diagonal);
      } else {
        sgm_step(c, &above[1][k - levels], levels, p1, p2, diagonal);
      }
      if (y == 0) {
        start(vertical);
      } else {
        sgm_step(c, &above[2][k], levels, p1, p2, vertical);
      }
      if (x == width - 1 || y == 0) {
        start(anti_diagonal);
      } else {
        sgm_step(c, &above[3][k + levels], levels, p1, p2, anti_diagonal);
      }

      uint16_t* s = &sum[static_cast<size_t>(y) * row_size + k];
      for (int d = 0; d < levels; ++d) {
        int total = 0;
        for (int r = 0; r < kSgmPaths; ++r) {
          int path = current[r][k + d];
          check(path >= c[d] && path <= c[d] + p2 && path <= path_bound, "path cost above its bound");
          total += path;
        }
        check(total <= static_cast<int>(kSgmSumBound), "SGM sum above 604");
        s[d] = static_cast<uint16_t>(total);
      }
    }
    for (int r = 1; r < kSgmPaths; ++r) std::swap(above[r], current[r]);
  }
}

// Configuration registers
Config::Config() {
  for (int k = 0; k < 6; ++k) {
    census_dx[k] = kDefaultDx[k];
    census_dy[k] = kDefaultDy[k];
  }
  for (int distance = 0; distance < kWeightEntries; ++distance) {
    uint8_t code = 1;
    if (distance == 0) {
      code = 7;
    } else if (distance < 5) {
      code = 6;
    } else if (distance < 10) {
      code = 5;
    } else if (distance < 15) {
      code = 4;
    } else if (distance < 20) {
      code = 3;
    } else if (distance < 25) {
      code = 2;
    }
    weight_table[distance] = code;
  }
}

Config Config::for_frame(uint32_t frame_width, uint32_t frame_height, uint32_t levels) {
  Config config;
  config.width = frame_width;
  config.height = frame_height;
  config.ndisp = levels;
  uint32_t row = (frame_width + 63) / 64 * 64;
  config.src_ly_stride = row;
  config.src_luv_stride = row;
  config.src_ry_stride = row;
  uint32_t mesh_row = (8 * (frame_width / 16 + 1) + 63) / 64 * 64;
  config.mesh_l_stride = mesh_row;
  config.mesh_r_stride = mesh_row;
  config.out_disp_stride = (2 * frame_width + 63) / 64 * 64;
  config.out_conf_stride = row;
  return config;
}

bool Config::write_register(uint32_t offset, uint32_t value) {
  uint32_t* plain[] = {&src_ly_base,  &src_ly_stride, &src_luv_base,    &src_luv_stride,
                       &src_ry_base,  &src_ry_stride, &mesh_l_base,     &mesh_l_stride,
                       &mesh_r_base,  &mesh_r_stride, &out_disp_base,   &out_disp_stride,
                       &out_conf_base, &out_conf_stride};
  if (offset >= reg::kSrcLyBase && offset <= reg::kOutConfStride && (offset & 3) == 0) {
    *plain[(offset - reg::kSrcLyBase) / 4] = value;
    return true;
  }
  if (offset >= reg::kWeightTable0 && offset < reg::kWeightTable0 + 16 && (offset & 3) == 0) {
    int first = static_cast<int>(offset - reg::kWeightTable0) / 4 * 8;
    for (int k = 0; k < 8 && first + k < kWeightEntries; ++k) {
      weight_table[first + k] = static_cast<uint8_t>((value >> (4 * k)) & 7);
    }
    return true;
  }
  if (offset >= reg::kCensusPoint0 && offset < reg::kCensusPoint0 + 4 * kMaxCensusPoints &&
      (offset & 3) == 0) {
    int k = static_cast<int>(offset - reg::kCensusPoint0) / 4;
    census_dx[k] = sign_extend4(value & 0xF);
    census_dy[k] = sign_extend4((value >> 8) & 0xF);
    return true;
  }
  switch (offset) {
    case reg::kFrameWidth: width = value & 0x7FF; return true;
    case reg::kFrameHeight: height = value & 0x7FF; return true;
    case reg::kNdisp: ndisp = value & 0xFF; return true;
    case reg::kOutside: outside_policy = value & 1; return true;
    case reg::kCensusCount: census_count = value & 0x1F; return true;
    case reg::kWeightShift: weight_shift = value & 7; return true;
    case reg::kUniqueness:
      uniqueness = value & 0xFF;
      margin_floor = (value >> 8) & 0xFF;
      return true;
    case reg::kLrCtrl:
      lr_enable = value & 1;
      lr_threshold = (value >> 8) & 0x7F;
      return true;
    case reg::kPostCtrl:
      median_enable = value & 1;
      refine_enable = (value >> 1) & 1;
      return true;
    case reg::kConfCtrl: conf_gain = value & 7; return true;
    case reg::kSgmCtrl:
      sgm_enable = value & 1;
      sgm_p1 = (value >> 8) & 0x7F;
      sgm_p2 = (value >> 16) & 0x7F;
      return true;
    case reg::kSearchOffset: search_offset = value & 0xFF; return true;
    default: return false;
  }
}

bool Config::read_register(uint32_t offset, uint32_t& value) const {
  const uint32_t* plain[] = {&src_ly_base,  &src_ly_stride, &src_luv_base,    &src_luv_stride,
                             &src_ry_base,  &src_ry_stride, &mesh_l_base,     &mesh_l_stride,
                             &mesh_r_base,  &mesh_r_stride, &out_disp_base,   &out_disp_stride,
                             &out_conf_base, &out_conf_stride};
  value = 0;
  if (offset >= reg::kSrcLyBase && offset <= reg::kOutConfStride && (offset & 3) == 0) {
    value = *plain[(offset - reg::kSrcLyBase) / 4];
    return true;
  }
  if (offset >= reg::kWeightTable0 && offset < reg::kWeightTable0 + 16 && (offset & 3) == 0) {
    int first = static_cast<int>(offset - reg::kWeightTable0) / 4 * 8;
    for (int k = 0; k < 8 && first + k < kWeightEntries; ++k) {
      value |= static_cast<uint32_t>(weight_table[first + k]) << (4 * k);
    }
    return true;
  }
  if (offset >= reg::kCensusPoint0 && offset < reg::kCensusPoint0 + 4 * kMaxCensusPoints &&
      (offset & 3) == 0) {
    int k = static_cast<int>(offset - reg::kCensusPoint0) / 4;
    value = (static_cast<uint32_t>(census_dx[k]) & 0xF) | ((static_cast<uint32_t>(census_dy[k]) & 0xF) << 8);
    return true;
  }
  switch (offset) {
    case reg::kFrameWidth: value = width; return true;
    case reg::kFrameHeight: value = height; return true;
    case reg::kNdisp: value = ndisp; return true;
    case reg::kOutside: value = outside_policy; return true;
    case reg::kCensusCount: value = census_count; return true;
    case reg::kWeightShift: value = weight_shift; return true;
    case reg::kUniqueness: value = uniqueness | (margin_floor << 8); return true;
    case reg::kLrCtrl: value = (lr_enable ? 1u : 0u) | (lr_threshold << 8); return true;
    case reg::kPostCtrl: value = (median_enable ? 1u : 0u) | (refine_enable ? 2u : 0u); return true;
    case reg::kConfCtrl: value = conf_gain; return true;
    case reg::kSgmCtrl: value = (sgm_enable ? 1u : 0u) | (sgm_p1 << 8) | (sgm_p2 << 16); return true;
    case reg::kSearchOffset: value = search_offset; return true;
    default: return false;
  }
}

uint32_t check_config(const Config& c) {
  uint32_t errors = 0;
  auto plane_ok = [](uint32_t base, uint32_t stride, uint64_t row_bytes) {
    return base % 64 == 0 && stride % 64 == 0 && stride >= row_bytes;
  };
  uint64_t width = c.width;
  if (c.width % 16 || c.width < 16 || c.width > 1280) errors |= cfg_err::kWidth;
  if (c.height % 16 || c.height < 16 || c.height > 800) errors |= cfg_err::kHeight;
  if (c.ndisp % 16 || c.ndisp < 16 || c.ndisp > 128) errors |= cfg_err::kNdisp;
  if (!plane_ok(c.src_ly_base, c.src_ly_stride, width)) errors |= cfg_err::kSrcLy;
  if (!plane_ok(c.src_luv_base, c.src_luv_stride, width)) errors |= cfg_err::kSrcLuv;
  if (!plane_ok(c.src_ry_base, c.src_ry_stride, width)) errors |= cfg_err::kSrcRy;
  uint64_t mesh_row = 8 * ((width >> 4) + 1);
  if (!plane_ok(c.mesh_l_base, c.mesh_l_stride, mesh_row)) errors |= cfg_err::kMeshL;
  if (!plane_ok(c.mesh_r_base, c.mesh_r_stride, mesh_row)) errors |= cfg_err::kMeshR;
  if (!plane_ok(c.out_disp_base, c.out_disp_stride, 2 * width)) errors |= cfg_err::kOutDisp;
  if (!plane_ok(c.out_conf_base, c.out_conf_stride, width)) errors |= cfg_err::kOutConf;
  if (c.census_count < 1 || c.census_count > 24) errors |= cfg_err::kCensusCount;
  int points = static_cast<int>(std::min<uint32_t>(c.census_count, 24));
  for (int k = 0; k < points; ++k) {
    if (c.census_dx[k] < -3 || c.census_dx[k] > 3 || c.census_dy[k] < -3 || c.census_dy[k] > 3) {
      errors |= cfg_err::kCensusPoint;
    }
  }
  if (uint64_t{c.search_offset} + c.ndisp > kDisparityRange) errors |= cfg_err::kSearchOffset;
  return errors;
}

// Memory
uint8_t SparseMemory::read_byte(uint32_t address) const {
  auto found = pages_.find(address >> 12);
  if (found == pages_.end()) return fill_;
  return found->second.bytes[address & 0xFFF];
}

void SparseMemory::write_byte(uint32_t address, uint8_t value) {
  Page& page = pages_[address >> 12];
  if (page.bytes.empty()) {
    page.bytes.assign(4096, fill_);
    page.written.assign(4096, 0);
  }
  page.bytes[address & 0xFFF] = value;
  page.written[address & 0xFFF] = 1;
}

void SparseMemory::write_block(uint32_t address, const uint8_t* data, size_t size) {
  for (size_t i = 0; i < size; ++i) write_byte(static_cast<uint32_t>(address + i), data[i]);
}

std::vector<uint32_t> SparseMemory::written_addresses() const {
  std::vector<uint32_t> addresses;
  for (const auto& entry : pages_) {
    for (uint32_t offset = 0; offset < 4096; ++offset) {
      if (entry.second.written[offset]) addresses.push_back((entry.first << 12) | offset);
    }
  }
  std::sort(addresses.begin(), addresses.end());
  return addresses;
}

bool SparseMemory::was_written(uint32_t address) const {
  auto found = pages_.find(address >> 12);
  return found != pages_.end() && found->second.written[address & 0xFFF];
}

void SparseMemory::clear() { pages_.clear(); }

SourceFrame fetch_sources(const Config& config, const Memory& memory) {
  SourceFrame source;
  int width = static_cast<int>(config.width);
  int height = static_cast<int>(config.height);
  source.width = width;
  source.height = height;

  auto read_plane = [&](uint32_t base, uint32_t stride, int row_bytes, int rows, std::vector<uint8_t>& plane) {
    plane.resize(static_cast<size_t>(row_bytes) * rows);
    for (int y = 0; y < rows; ++y) {
      uint32_t row = base + static_cast<uint32_t>(y) * stride;
      for (int x = 0; x < row_bytes; ++x) {
        plane[static_cast<size_t>(y) * row_bytes + x] = memory.read_byte(row + static_cast<uint32_t>(x));
      }
    }
  };
  read_plane(config.src_ly_base, config.src_ly_stride, width, height, source.left_y);
  read_plane(config.src_luv_base, config.src_luv_stride, width, height / 2, source.left_uv);
  read_plane(config.src_ry_base, config.src_ry_stride, width, height, source.right_y);

  int nodes_x = width / 16 + 1;
  int nodes_y = height / 16 + 1;
  auto read_mesh = [&](uint32_t base, uint32_t stride, std::vector<int32_t>& mesh) {
    std::vector<uint8_t> bytes;
    read_plane(base, stride, 8 * nodes_x, nodes_y, bytes);
    mesh.resize(2 * static_cast<size_t>(nodes_x) * nodes_y);
    for (size_t k = 0; k < mesh.size(); ++k) {
      uint32_t word = 0;
      for (int b = 0; b < 4; ++b) word |= static_cast<uint32_t>(bytes[4 * k + b]) << (8 * b);
      int32_t value;
      std::memcpy(&value, &word, 4);
      mesh[k] = value;
    }
  };
  read_mesh(config.mesh_l_base, config.mesh_l_stride, source.left_mesh);
  read_mesh(config.mesh_r_base, config.mesh_r_stride, source.right_mesh);
  return source;
}

FrameResult run_frame(const Config& config, const Memory& memory, const std::vector<std::pair<int, int>>& probes) {
  if (check_config(config) != 0) return run_source(config, SourceFrame{}, probes);
  return run_source(config, fetch_sources(config, memory), probes);
}

FrameResult run_source(const Config& config, const SourceFrame& source, const std::vector<std::pair<int, int>>& probes) {
  FrameResult r;
  r.config_errors = check_config(config);
  if (r.config_errors != 0) {
    r.cause = cause::kConfig;
    return r;
  }
  const int width = static_cast<int>(config.width);
  const int height = static_cast<int>(config.height);
  const int levels = static_cast<int>(config.ndisp);
  const int offset = static_cast<int>(config.search_offset);
  const uint32_t points = config.census_count;
  check(source.width == width && source.height == height, "source size differs from the configuration");
  size_t nodes = static_cast<size_t>(width / 16 + 1) * (height / 16 + 1);
  check(source.left_mesh.size() == 2 * nodes && source.right_mesh.size() == 2 * nodes, "mesh size");
  size_t pixels = static_cast<size_t>(width) * height;
  check(source.left_y.size() == pixels && source.right_y.size() == pixels && source.left_uv.size() == pixels / 2,
        "plane size");
  r.ran = true;
  r.width = width;
  r.height = height;
  r.ndisp = levels;
  r.offset = offset;
  r.sgm = config.sgm_enable;

  // Rectification
  Rectified left = interpolate_mesh(source.left_mesh, width, height);
  Rectified right = interpolate_mesh(source.right_mesh, width, height);
  r.left_px = left.px;
  r.left_py = left.py;
  r.right_px = right.px;
  r.right_py = right.py;
  r.left_outside = left.outside;
  r.right_outside = right.outside;
  r.left_invalid.assign(pixels, 0);
  r.right_invalid.assign(pixels, 0);
  r.left_luma.resize(pixels);
  r.left_u.resize(pixels);
  r.left_v.resize(pixels);
  r.right_luma.resize(pixels);
  for (size_t i = 0; i < pixels; ++i) {
    r.left_luma[i] = bilinear_sample(source.left_y.data(), width, 1, width, height, left.px[i], left.py[i]);
    r.right_luma[i] = bilinear_sample(source.right_y.data(), width, 1, width, height, right.px[i], right.py[i]);
    int64_t qx = floor_shift(left.px[i], 1);
    int64_t qy = floor_shift(left.py[i], 1);
    r.left_u[i] = bilinear_sample(source.left_uv.data(), width, 2, width / 2, height / 2, qx, qy);
    r.left_v[i] = bilinear_sample(source.left_uv.data() + 1, width, 2, width / 2, height / 2, qx, qy);
    if (config.outside_policy == 1) {
      r.left_invalid[i] = left.outside[i];
      r.right_invalid[i] = right.outside[i];
    }
  }

  // Census
  census(config, r.left_luma, width, height, r.left_code);
  census(config, r.right_luma, width, height, r.right_code);

  r.has_candidate.assign(pixels, 0);
  r.winner.assign(pixels, 0);
  r.best_cost.assign(pixels, 0);
  r.second_cost.assign(pixels, 0);
  r.second_exists.assign(pixels, 0);
  r.unique_fail.assign(pixels, 0);
  r.margin_fail.assign(pixels, 0);
  r.refined.assign(pixels, 0);
  r.cost_minus.assign(pixels, 0);
  r.cost_plus.assign(pixels, 0);
  r.refined_disparity.assign(pixels, 0);
  r.confidence.assign(pixels, 0);
  r.column_weight.assign(pixels, 0);
  r.total_weight.assign(pixels, 0);
  r.right_disparity.assign(pixels, 0);
  r.lr_fail.assign(pixels, 0);
  r.pre_median.assign(pixels, kInvalidDisparity);
  for (const auto& probe : probes) {
    check(probe.first >= 0 && probe.first < width && probe.second >= 0 && probe.second < height, "probe outside frame");
    Probe entry;
    entry.x = probe.first;
    entry.y = probe.second;
    r.probes.push_back(entry);
  }

  // Costs by window index, k for disparity o + k
  auto fill_cost_row = [&](int row, uint8_t* slot) {
    for (int x = 0; x < width; ++x) {
      uint32_t code = r.left_code[static_cast<size_t>(row) * width + x];
      for (int k = 0; k < levels; ++k) {
        int right_x = x - offset - k;
        uint8_t cost = static_cast<uint8_t>(points);
        if (right_x >= 0) cost = static_cast<uint8_t>(popcount32(code ^ r.right_code[static_cast<size_t>(row) * width + right_x]));
        slot[static_cast<size_t>(x) * levels + k] = cost;
      }
    }
  };

  // Cost rows are kept in a ring of 31, computed once per row
  const int ring = 2 * kWindowRadius + 1;
  std::vector<uint8_t> cost_ring(static_cast<size_t>(ring) * width * levels);
  std::vector<int> ring_row(ring, -1);
  auto cost_row = [&](int row) -> const uint8_t* {
    uint8_t* slot = &cost_ring[static_cast<size_t>(row % ring) * width * levels];
    if (ring_row[row % ring] != row) {
      fill_cost_row(row, slot);
      ring_row[row % ring] = row;
    }
    return slot;
  };

  // SGM mode takes the whole cost volume and its path sums before the rows
  const bool sgm = config.sgm_enable;
  const size_t row_size = static_cast<size_t>(width) * levels;
  std::vector<uint8_t> sgm_cost;
  std::vector<uint16_t> sgm_sum;
  if (sgm) {
    sgm_cost.resize(row_size * height);
    for (int y = 0; y < height; ++y) fill_cost_row(y, &sgm_cost[static_cast<size_t>(y) * row_size]);
    sgm_path_sum(sgm_cost, width, height, levels, static_cast<int>(config.sgm_p1), static_cast<int>(config.sgm_p2),
                 sgm_sum);
  }

  std::vector<uint32_t> vertical(static_cast<size_t>(width) * levels);
  std::vector<uint64_t> horizontal(static_cast<size_t>(width) * levels);
  std::vector<uint64_t> normalized(static_cast<size_t>(width) * levels);

  // ASW mode aggregates one row at a time
  auto aggregate_row = [&](int y) {
    // Vertical pass
    std::fill(vertical.begin(), vertical.end(), 0);
    for (int j = -kWindowRadius; j <= kWindowRadius; ++j) {
      int row = y + j;
      if (row < 0 || row >= height) continue;
      const uint8_t* costs = cost_row(row);
      for (int x = 0; x < width; ++x) {
        uint32_t weight = weight_value(config, yuv_distance(r, r.index(x, y), r.index(x, row)));
        r.column_weight[r.index(x, y)] += weight;
        if (weight == 0) continue;
        uint32_t* sums = &vertical[static_cast<size_t>(x) * levels];
        const uint8_t* column = &costs[static_cast<size_t>(x) * levels];
        for (int d = 0; d < levels; ++d) sums[d] += weight * column[d];
      }
    }
    uint32_t largest_v = *std::max_element(vertical.begin(), vertical.end());
    check(largest_v <= kVerticalBound, "vertical sum above its bound");
    r.largest_vertical = std::max(r.largest_vertical, largest_v);

    // Horizontal pass
    std::fill(horizontal.begin(), horizontal.end(), 0);
    for (int x = 0; x < width; ++x) {
      uint64_t* sums = &horizontal[static_cast<size_t>(x) * levels];
      for (int i = -kWindowRadius; i <= kWindowRadius; ++i) {
        int column = x + i;
        if (column < 0 || column >= width) continue;
        uint64_t weight = weight_value(config, yuv_distance(r, r.index(x, y), r.index(column, y)));
        r.total_weight[r.index(x, y)] += static_cast<uint32_t>(weight) * r.column_weight[r.index(column, y)];
        if (weight == 0) continue;
        const uint32_t* source_sums = &vertical[static_cast<size_t>(column) * levels];
        for (int d = 0; d < levels; ++d) sums[d] += weight * source_sums[d];
      }
    }
  };

  for (int y = 0; y < height; ++y) {
    if (sgm) {
      for (size_t k = 0; k < row_size; ++k) horizontal[k] = sgm_sum[static_cast<size_t>(y) * row_size + k];
      for (int x = 0; x < width; ++x) r.total_weight[r.index(x, y)] = kSgmTotalWeight;
    } else {
      aggregate_row(y);
    }

    // Right-view normalization
    for (int x = 0; x < width; ++x) {
      size_t i = r.index(x, y);
      check(r.column_weight[i] <= kColumnWeightBound && r.total_weight[i] <= kTotalWeightBound, "weight sum above its bound");
      for (int d = 0; d < levels; ++d) {
        size_t k = static_cast<size_t>(x) * levels + d;
        normalized[k] = normalize_cost(horizontal[k], r.total_weight[i]);
        check(normalized[k] <= kNormalizedBound, "normalized cost above its bound");
        check(!sgm || normalized[k] == horizontal[k], "normalized SGM sum differs from S");
      }
    }

    uint64_t largest_h = *std::max_element(horizontal.begin(), horizontal.end());
    check(largest_h <= kHorizontalBound, "horizontal sum above its bound");
    r.largest_horizontal = std::max(r.largest_horizontal, largest_h);

    for (Probe& probe : r.probes) {
      if (probe.y != y) continue;
      const uint8_t* costs = cost_row(y);
      probe.cost.assign(costs + static_cast<size_t>(probe.x) * levels, costs + static_cast<size_t>(probe.x + 1) * levels);
      if (!sgm) {
        probe.vertical.assign(&vertical[static_cast<size_t>(probe.x) * levels],
                              &vertical[static_cast<size_t>(probe.x + 1) * levels]);
      }
      probe.horizontal.assign(&horizontal[static_cast<size_t>(probe.x) * levels],
                              &horizontal[static_cast<size_t>(probe.x + 1) * levels]);
      probe.normalized.assign(&normalized[static_cast<size_t>(probe.x) * levels],
                              &normalized[static_cast<size_t>(probe.x + 1) * levels]);
    }

    // Winner, second cost, uniqueness, refinement and confidence
    for (int x = 0; x < width; ++x) {
      const uint64_t* h = &horizontal[static_cast<size_t>(x) * levels];
      int kmax = std::min(levels - 1, x - offset);
      size_t i = r.index(x, y);
      Selection selection = select_disparity(config, h, kmax, r.total_weight[i]);
      r.has_candidate[i] = selection.has_candidate;
      r.winner[i] = static_cast<uint16_t>(selection.winner);
      r.best_cost[i] = selection.best;
      r.second_cost[i] = selection.second;
      r.second_exists[i] = selection.has_second;
      r.unique_fail[i] = selection.unique_fail;
      r.margin_fail[i] = selection.margin_fail;
      r.refined[i] = selection.refined;
      if (selection.refined) {
        r.cost_minus[i] = h[selection.index - 1];
        r.cost_plus[i] = h[selection.index + 1];
      }
      r.refined_disparity[i] = selection.disparity;
      r.confidence[i] = selection.confidence;
    }

    // Right view
    right_view(normalized.data(), width, levels, &r.right_disparity[r.index(0, y)], offset);
  }

  finish_frame(config, r);
  return r;
}

void finish_frame(const Config& config, FrameResult& r) {
  if (!r.ran) return;
  const int width = r.width;
  const int height = r.height;
  const size_t pixels = static_cast<size_t>(width) * height;

  // Validity before the median
  for (int y = 0; y < height; ++y) {
    for (int x = 0; x < width; ++x) {
      size_t i = r.index(x, y);
      if (!r.has_candidate[i]) {
        r.unique_fail[i] = 0;
        r.margin_fail[i] = 0;
        r.lr_fail[i] = 0;
        r.pre_median[i] = kInvalidDisparity;
        continue;
      }

      // Whole disparities on both sides, and x - d1 is the right pixel the winner matches
      int d1 = r.winner[i];
      check(d1 >= r.offset && d1 <= x && d1 < r.offset + r.ndisp, "winner outside the candidates");
      size_t matched = r.index(x - d1, y);
      int right = r.right_disparity[matched];
      check(right != kNoDisparity, "matched right pixel without a right disparity");
      r.unique_fail[i] = uniqueness_fails(config, r.best_cost[i], r.second_exists[i], r.second_cost[i]);
      r.margin_fail[i] =
          margin_fails(config, r.best_cost[i], r.second_exists[i], r.second_cost[i], r.total_weight[i]);
      r.lr_fail[i] = config.lr_enable && static_cast<uint32_t>(std::abs(d1 - right)) > config.lr_threshold;
      bool invalid = r.unique_fail[i] || r.margin_fail[i] || r.left_invalid[i] || r.right_invalid[matched] || r.lr_fail[i];
      r.pre_median[i] = invalid ? kInvalidDisparity : r.refined_disparity[i];
    }
  }

  // Median and output planes
  if (config.median_enable) {
    median_filter(r.pre_median, width, height, r.disparity);
  } else {
    r.disparity = r.pre_median;
  }
  r.output_confidence.assign(pixels, 0);
  r.invalid_count = 0;
  for (size_t i = 0; i < pixels; ++i) {
    check((r.disparity[i] == kInvalidDisparity) == (r.pre_median[i] == kInvalidDisparity), "median changed validity");
    if (r.disparity[i] == kInvalidDisparity) {
      ++r.invalid_count;
    } else {
      r.output_confidence[i] = r.confidence[i];
    }
  }
}

void store_outputs(const Config& config, const FrameResult& result, Memory& memory) {
  if (!result.ran) return;
  for (int y = 0; y < result.height; ++y) {
    uint32_t disparity_row = config.out_disp_base + static_cast<uint32_t>(y) * config.out_disp_stride;
    uint32_t confidence_row = config.out_conf_base + static_cast<uint32_t>(y) * config.out_conf_stride;
    for (int x = 0; x < result.width; ++x) {
      uint16_t value = result.disparity[result.index(x, y)];
      memory.write_byte(disparity_row + 2 * static_cast<uint32_t>(x), static_cast<uint8_t>(value & 0xFF));
      memory.write_byte(disparity_row + 2 * static_cast<uint32_t>(x) + 1, static_cast<uint8_t>(value >> 8));
      memory.write_byte(confidence_row + static_cast<uint32_t>(x), result.output_confidence[result.index(x, y)]);
    }
  }
}

RefinementReport check_refinement(const FrameResult& model, const uint16_t* disparities) {
  RefinementReport report;
  if (!model.ran) return report;
  for (int y = 0; y < model.height; ++y) {
    for (int x = 0; x < model.width; ++x) {
      size_t i = model.index(x, y);
      if (!model.refined[i]) continue;
      ++report.refined_pixels;
      uint16_t value = disparities ? disparities[i] : model.refined_disparity[i];
      if (value == kInvalidDisparity) continue;
      ++report.checked_pixels;
      double cm = static_cast<double>(model.cost_minus[i]);
      double cp = static_cast<double>(model.cost_plus[i]);
      double c1 = static_cast<double>(model.best_cost[i]);
      double vertex = model.winner[i] + (cm - cp) / (2.0 * (cm + cp - 2.0 * c1));
      double error = std::fabs(value / 16.0 - vertex);
      report.largest_error = std::max(report.largest_error, error);
      if (error > 1.0 / 16.0) {
        if (report.violations == 0) {
          report.first_x = x;
          report.first_y = y;
        }
        ++report.violations;
      }
    }
  }
  return report;
}

}  // namespace tmk
