// Unit tests of the reference model and the renderer, values worked out by hand
#include <algorithm>
#include <cmath>
#include <cstdio>
#include <cstring>
#include <ctime>
#include <functional>
#include <limits>
#include <string>
#include <vector>

#include "tmk_model.h"

namespace {

int passed = 0;
int failed = 0;
std::string current;

void expect(bool condition, const char* text, int line) {
  if (condition) {
    ++passed;
    return;
  }
  ++failed;
  std::printf("FAIL %s line %d: %s\n", current.c_str(), line, text);
}

#define CHECK(condition) expect((condition), #condition, __LINE__)
#define CHECK_EQ(actual, wanted)                                                                   \
  do {                                                                                             \
    long long actual_value = static_cast<long long>(actual);                                       \
    long long wanted_value = static_cast<long long>(wanted);                                       \
    if (actual_value != wanted_value) {                                                            \
      std::printf("  %s = %lld, expected %lld\n", #actual, actual_value, wanted_value);            \
    }                                                                                              \
    expect(actual_value == wanted_value, #actual " == " #wanted, __LINE__);                        \
  } while (0)

constexpr int32_t kMin32 = std::numeric_limits<int32_t>::min();
constexpr int32_t kMax32 = std::numeric_limits<int32_t>::max();

// Identity meshes, grey chroma and the given luma
tmk::SourceFrame make_source(int width, int height, const std::vector<uint8_t>& left, const std::vector<uint8_t>& right) {
  tmk::SourceFrame source;
  source.width = width;
  source.height = height;
  source.left_y = left;
  source.right_y = right;
  source.left_uv.assign(static_cast<size_t>(width) * height / 2, 128);
  for (int m = 0; m <= height / 16; ++m) {
    for (int n = 0; n <= width / 16; ++n) {
      source.left_mesh.push_back(1024 * n);
      source.left_mesh.push_back(1024 * m);
    }
  }
  source.right_mesh = source.left_mesh;
  return source;
}

tmk::SourceFrame grey_source(int width, int height, uint8_t value) {
  std::vector<uint8_t> plane(static_cast<size_t>(width) * height, value);
  return make_source(width, height, plane, plane);
}

class CountingMemory : public tmk::Memory {
 public:
  uint8_t read_byte(uint32_t) const override {
    ++reads;
    return 0;
  }
  void write_byte(uint32_t, uint8_t) override { ++writes; }
  mutable size_t reads = 0;
  size_t writes = 0;
};

// Configuration
void test_config_reset() {
  tmk::Config config;
  uint32_t value = 0;
  const uint32_t tables[4] = {0x55566667, 0x34444455, 0x22223333, 0x00111112};
  for (uint32_t k = 0; k < 4; ++k) {
    CHECK(config.read_register(tmk::reg::kWeightTable0 + 4 * k, value));
    CHECK_EQ(value, tables[k]);
  }
  const std::pair<uint32_t, uint32_t> resets[] = {
      {tmk::reg::kFrameWidth, 1280}, {tmk::reg::kFrameHeight, 800},  {tmk::reg::kNdisp, 128},
      {tmk::reg::kOutside, 1},       {tmk::reg::kSrcLyStride, 1280}, {tmk::reg::kMeshLStride, 704},
      {tmk::reg::kMeshRStride, 704}, {tmk::reg::kOutDispStride, 2560}, {tmk::reg::kOutConfStride, 1280},
      {tmk::reg::kCensusCount, 6},   {tmk::reg::kWeightShift, 1},    {tmk::reg::kUniqueness, 0x10},
      {tmk::reg::kLrCtrl, 0x101},    {tmk::reg::kPostCtrl, 0x3},     {tmk::reg::kConfCtrl, 0},
      {tmk::reg::kSgmCtrl, tmk::kSgmCtrlReset}, {tmk::reg::kSearchOffset, 0},
      {tmk::reg::kCensusPoint0, 0xD0E}, {tmk::reg::kCensusPoint0 + 12, 0x003},
      {tmk::reg::kCensusPoint0 + 20, 0x302}, {tmk::reg::kCensusPoint0 + 24, 0},
  };
  for (const auto& entry : resets) {
    CHECK(config.read_register(entry.first, value));
    CHECK_EQ(value, entry.second);
  }
  CHECK_EQ(tmk::check_config(config), 0);

  // Field masks and sign extension
  CHECK(config.write_register(tmk::reg::kCensusPoint0 + 28, 0xFFFFFF0D));
  CHECK_EQ(config.census_dx[7], -3);
  CHECK_EQ(config.census_dy[7], -1);
  CHECK(config.read_register(tmk::reg::kCensusPoint0 + 28, value));
  CHECK_EQ(value, 0xF0D);
  CHECK(config.write_register(tmk::reg::kFrameWidth, 0xFFFFFFFF));
  CHECK_EQ(config.width, 0x7FF);
  CHECK(config.write_register(tmk::reg::kLrCtrl, 0xFFFFFFFF));
  CHECK(config.read_register(tmk::reg::kLrCtrl, value));
  CHECK_EQ(value, 0x7F01);
  CHECK(config.write_register(tmk::reg::kWeightTable0 + 12, 0xFFFFFFFF));
  CHECK(config.read_register(tmk::reg::kWeightTable0 + 12, value));
  CHECK_EQ(value, 0x00777777);
  CHECK_EQ(tmk::kSgmCtrlReset, 0x00020000);
  CHECK_EQ(tmk::kIdValue, 0x544D4B12);
  CHECK(!config.sgm_enable);
  CHECK_EQ(config.sgm_p1, 0);
  CHECK_EQ(config.sgm_p2, 2);
  CHECK(config.write_register(tmk::reg::kSgmCtrl, 0xFFFFFFFF));
  CHECK(config.sgm_enable);
  CHECK_EQ(config.sgm_p1, 127);
  CHECK_EQ(config.sgm_p2, 127);
  CHECK(config.read_register(tmk::reg::kSgmCtrl, value));
  CHECK_EQ(value, 0x007F7F01);
  CHECK(config.write_register(tmk::reg::kSgmCtrl, 0x00030400));
  CHECK(!config.sgm_enable);
  CHECK_EQ(config.sgm_p1, 4);
  CHECK_EQ(config.sgm_p2, 3);
  CHECK_EQ(config.search_offset, 0);
  CHECK(config.write_register(tmk::reg::kSearchOffset, 0xFFFFFFFF));
  CHECK_EQ(config.search_offset, 255);
  CHECK(config.read_register(tmk::reg::kSearchOffset, value));
  CHECK_EQ(value, 0xFF);
  CHECK(config.write_register(tmk::reg::kSearchOffset, 0x12345680));
  CHECK_EQ(config.search_offset, 0x80);
  CHECK(!config.write_register(0x098, 1));
  CHECK(!config.write_register(0x160, 1));
  CHECK(!config.read_register(0x0FC, value));
}

void test_config_checks() {
  struct Case {
    const char* name;
    std::function<void(tmk::Config&)> change;
    uint32_t errors;
  };
  const Case cases[] = {
      {"width 0", [](tmk::Config& c) { c.width = 0; }, tmk::cfg_err::kWidth},
      {"width 1296", [](tmk::Config& c) { c.width = 1296; }, tmk::cfg_err::kWidth | tmk::cfg_err::kSrcLy |
                                                                tmk::cfg_err::kSrcLuv | tmk::cfg_err::kSrcRy |
                                                                tmk::cfg_err::kOutDisp | tmk::cfg_err::kOutConf},
      {"width 1272", [](tmk::Config& c) { c.width = 1272; }, tmk::cfg_err::kWidth},
      {"height 0", [](tmk::Config& c) { c.height = 0; }, tmk::cfg_err::kHeight},
      {"height 816", [](tmk::Config& c) { c.height = 816; }, tmk::cfg_err::kHeight},
      {"height 792", [](tmk::Config& c) { c.height = 792; }, tmk::cfg_err::kHeight},
      {"height 784", [](tmk::Config& c) { c.height = 784; }, 0},
      {"ndisp 0", [](tmk::Config& c) { c.ndisp = 0; }, tmk::cfg_err::kNdisp},
      {"ndisp 24", [](tmk::Config& c) { c.ndisp = 24; }, tmk::cfg_err::kNdisp},
      {"ndisp 144", [](tmk::Config& c) { c.ndisp = 144; }, tmk::cfg_err::kNdisp},
      {"ndisp 16", [](tmk::Config& c) { c.ndisp = 16; }, 0},
      {"luma base", [](tmk::Config& c) { c.src_ly_base = 0x1020; }, tmk::cfg_err::kSrcLy},
      {"luma stride short", [](tmk::Config& c) { c.src_ly_stride = 1216; }, tmk::cfg_err::kSrcLy},
      {"chroma stride odd", [](tmk::Config& c) { c.src_luv_stride = 1281; }, tmk::cfg_err::kSrcLuv},
      {"right base", [](tmk::Config& c) { c.src_ry_base = 4; }, tmk::cfg_err::kSrcRy},
      {"left mesh stride 640", [](tmk::Config& c) { c.mesh_l_stride = 640; }, tmk::cfg_err::kMeshL},
      {"right mesh base", [](tmk::Config& c) { c.mesh_r_base = 0x7FFFFFF8; }, tmk::cfg_err::kMeshR},
      {"disparity stride 2496", [](tmk::Config& c) { c.out_disp_stride = 2496; }, tmk::cfg_err::kOutDisp},
      {"confidence base", [](tmk::Config& c) { c.out_conf_base = 0x40000010; }, tmk::cfg_err::kOutConf},
      {"census 0", [](tmk::Config& c) { c.census_count = 0; }, tmk::cfg_err::kCensusCount},
      {"census 25", [](tmk::Config& c) { c.census_count = 25; }, tmk::cfg_err::kCensusCount},
      {"census 24", [](tmk::Config& c) { c.census_count = 24; }, 0},
      {"point dx -4", [](tmk::Config& c) { c.census_dx[5] = -4; }, tmk::cfg_err::kCensusPoint},
      {"point dy 4", [](tmk::Config& c) { c.census_dy[0] = 4; }, tmk::cfg_err::kCensusPoint},
      {"unused point", [](tmk::Config& c) { c.census_dx[6] = -8; }, 0},
      {"point 23 with 31 points", [](tmk::Config& c) { c.census_count = 31; c.census_dy[23] = 7; },
       tmk::cfg_err::kCensusCount | tmk::cfg_err::kCensusPoint},
      {"small frame", [](tmk::Config& c) { c = tmk::Config::for_frame(16, 16, 16); }, 0},
      {"small mesh stride", [](tmk::Config& c) { c = tmk::Config::for_frame(16, 16, 16); c.mesh_l_stride = 0; },
       tmk::cfg_err::kMeshL},
  };
  for (const Case& entry : cases) {
    tmk::Config config;
    entry.change(config);
    uint32_t errors = tmk::check_config(config);
    if (errors != entry.errors) std::printf("  case %s: 0x%x, expected 0x%x\n", entry.name, errors, entry.errors);
    CHECK_EQ(errors, entry.errors);
  }
  tmk::Config for_frame = tmk::Config::for_frame(320, 240, 64);
  CHECK_EQ(for_frame.mesh_l_stride, 192);
  CHECK_EQ(for_frame.out_disp_stride, 640);
  CHECK_EQ(tmk::check_config(for_frame), 0);
}

void test_config_rejected_frame() {
  tmk::Config config;
  config.ndisp = 8;
  CountingMemory memory;
  tmk::FrameResult result = tmk::run_frame(config, memory);
  CHECK(!result.ran);
  CHECK_EQ(result.cause, tmk::cause::kConfig);
  CHECK_EQ(result.config_errors, tmk::cfg_err::kNdisp);
  CHECK_EQ(memory.reads, 0);
  tmk::store_outputs(config, result, memory);
  CHECK_EQ(memory.writes, 0);
}

// Rectification
void test_mesh_position() {
  CHECK_EQ(tmk::mesh_position(0, 100, 0, 0, 8, 0), 50);
  CHECK_EQ(tmk::mesh_position(0, -100, 0, 0, 8, 0), -50);
  CHECK_EQ(tmk::mesh_position(1, 0, 0, 0, 8, 8), 0);
  CHECK_EQ(tmk::mesh_position(2, 0, 0, 0, 8, 8), 1);
  CHECK_EQ(tmk::mesh_position(-2, 0, 0, 0, 8, 8), 0);
  CHECK_EQ(tmk::mesh_position(-3, 0, 0, 0, 8, 8), -1);
  CHECK_EQ(tmk::mesh_position(1024, 2048, 1024, 2048, 5, 9), 1024 + 5 * 64);
  CHECK_EQ(tmk::mesh_position(kMin32, kMax32, 0, 0, 8, 0), 0);
  CHECK_EQ(tmk::mesh_position(kMax32, kMax32, kMax32, kMax32, 15, 15), kMax32);
  CHECK_EQ(tmk::mesh_position(kMin32, kMin32, kMin32, kMin32, 7, 3), kMin32);
  CHECK_EQ(tmk::mesh_position(kMax32, 0, 0, 0, 0, 0), kMax32);
  // 193 * -2^31 + 63 * (2^31 - 1) + 128, floored over 256
  CHECK_EQ(tmk::mesh_position(kMin32, kMin32, kMax32, kMin32, 9, 9), -130 * (int64_t{1} << 23));
}

void test_bilinear() {
  // 4 x 2 plane
  const uint8_t plane[8] = {0, 64, 1, 200, 10, 20, 30, 40};
  CHECK_EQ(tmk::bilinear_sample(plane, 4, 1, 4, 2, 32, 0), 32);
  CHECK_EQ(tmk::bilinear_sample(plane, 4, 1, 4, 2, 64 + 32, 0), 33);
  CHECK_EQ(tmk::bilinear_sample(plane, 4, 1, 4, 2, 64 + 31, 0), 33);
  CHECK_EQ(tmk::bilinear_sample(plane, 4, 1, 4, 2, 128 + 32, 0), 101);
  CHECK_EQ(tmk::bilinear_sample(plane, 4, 1, 4, 2, 0, 32), 5);
  CHECK_EQ(tmk::bilinear_sample(plane, 4, 1, 4, 2, 32, 32), 24);
  // (1*64*64*... ) a lone 1 at a quarter weight rounds down, at a half up
  const uint8_t ones[4] = {0, 1, 0, 0};
  CHECK_EQ(tmk::bilinear_sample(ones, 2, 1, 2, 2, 32, 0), 1);
  CHECK_EQ(tmk::bilinear_sample(ones, 2, 1, 2, 2, 31, 0), 0);
  CHECK_EQ(tmk::bilinear_sample(ones, 2, 1, 2, 2, 32, 32), 0);
  // Clamped taps
  CHECK_EQ(tmk::bilinear_sample(plane, 4, 1, 4, 2, -1000000, -50), 0);
  CHECK_EQ(tmk::bilinear_sample(plane, 4, 1, 4, 2, kMax32, kMax32), 40);
  CHECK_EQ(tmk::bilinear_sample(plane, 4, 1, 4, 2, kMin32, 10000), 10);
  CHECK_EQ(tmk::bilinear_sample(plane, 4, 1, 4, 2, 3 * 64 + 40, 0), 200);
  CHECK_EQ(tmk::bilinear_sample(plane, 4, 1, 4, 2, -20, 0), 0);
  // Interleaved chroma, V one byte on
  const uint8_t chroma[4] = {10, 100, 21, 50};
  CHECK_EQ(tmk::bilinear_sample(chroma, 4, 2, 2, 1, 32, 0), 16);
  CHECK_EQ(tmk::bilinear_sample(chroma + 1, 4, 2, 2, 1, 32, 0), 75);
}

void test_rectify_frame() {
  const int width = 32;
  const int height = 16;
  std::vector<uint8_t> luma(static_cast<size_t>(width) * height);
  for (size_t i = 0; i < luma.size(); ++i) luma[i] = static_cast<uint8_t>((i * 37) & 0xFF);
  tmk::SourceFrame source = make_source(width, height, luma, luma);
  for (int j = 0; j < height / 2; ++j) {
    for (int i = 0; i < width / 2; ++i) {
      source.left_uv[static_cast<size_t>(j) * width + 2 * i] = static_cast<uint8_t>(10 + 11 * i + j);
      source.left_uv[static_cast<size_t>(j) * width + 2 * i + 1] = static_cast<uint8_t>(200 - 3 * i - 2 * j);
    }
  }
  // The last node column points 40 pixels right, so pixels past x = 16 drift outside
  tmk::Config config = tmk::Config::for_frame(width, height, 16);
  for (int m = 0; m <= 1; ++m) source.left_mesh[2 * (m * 3 + 2)] += 64 * 40;
  tmk::FrameResult result = tmk::run_source(config, source);
  CHECK(result.ran);

  auto u_at = [&](int i, int j) { return int{source.left_uv[static_cast<size_t>(j) * width + 2 * i]}; };
  auto v_at = [&](int i, int j) { return int{source.left_uv[static_cast<size_t>(j) * width + 2 * i + 1]}; };
  bool luma_same = true;
  for (int y = 0; y < height; ++y) {
    for (int x = 0; x < 16; ++x) luma_same = luma_same && result.left_luma[result.index(x, y)] == luma[y * width + x];
  }
  CHECK(luma_same);
  CHECK_EQ(result.left_u[result.index(2, 2)], u_at(1, 1));
  CHECK_EQ(result.left_u[result.index(1, 0)], (u_at(0, 0) + u_at(1, 0) + 1) >> 1);
  CHECK_EQ(result.left_v[result.index(1, 1)], (v_at(0, 0) + v_at(1, 0) + v_at(0, 1) + v_at(1, 1) + 2) >> 2);
  CHECK_EQ(result.left_u[result.index(7, 15)], (u_at(3, 7) + u_at(4, 7) + 1) >> 1);

  // px = 64 x + 160 (x - 16) past x = 16, so x = 21 is the first outside pixel
  CHECK_EQ(result.left_px[result.index(24, 3)], 64 * 24 + 1280);
  CHECK_EQ(result.left_px[result.index(31, 3)], 64 * 31 + 15 * 2560 / 16);
  CHECK_EQ(result.left_outside[result.index(20, 3)], 0);
  CHECK_EQ(result.left_outside[result.index(21, 3)], 1);
  CHECK_EQ(result.left_invalid[result.index(20, 3)], 0);
  CHECK_EQ(result.left_invalid[result.index(21, 3)], 1);
  CHECK_EQ(result.left_luma[result.index(31, 3)], luma[3 * width + 31]);
  CHECK_EQ(result.pre_median[result.index(28, 5)], tmk::kInvalidDisparity);
  CHECK_EQ(result.disparity[result.index(28, 5)], tmk::kInvalidDisparity);
  CHECK_EQ(result.output_confidence[result.index(28, 5)], 0);

  // Replicate policy keeps the value and drops the flag
  config.outside_policy = 0;
  tmk::FrameResult replicate = tmk::run_source(config, source);
  CHECK_EQ(replicate.left_outside[replicate.index(25, 3)], 1);
  CHECK_EQ(replicate.left_invalid[replicate.index(25, 3)], 0);
  CHECK_EQ(replicate.left_luma[replicate.index(25, 3)], result.left_luma[result.index(25, 3)]);

  // A right mesh far above the source makes every output invalid
  config.outside_policy = 1;
  for (size_t k = 1; k < source.right_mesh.size(); k += 2) source.right_mesh[k] -= 64 * 5000;
  tmk::FrameResult above = tmk::run_source(config, source);
  CHECK_EQ(above.invalid_count, static_cast<uint32_t>(width * height));
  CHECK_EQ(above.right_luma[above.index(5, 5)], luma[5]);
}

void test_chroma_odd_position() {
  // px = 64 x + 33 is odd, so the chroma position 32 x + 16 keeps a quarter fraction
  tmk::SourceFrame source = grey_source(16, 16, 50);
  for (size_t k = 0; k < source.left_mesh.size(); k += 2) source.left_mesh[k] += 33;
  source.left_uv[0] = 0;
  source.left_uv[1] = 255;
  source.left_uv[2] = 255;
  source.left_uv[3] = 0;
  tmk::Config config = tmk::Config::for_frame(16, 16, 16);
  tmk::FrameResult result = tmk::run_source(config, source);
  CHECK_EQ(result.left_px[0], 33);
  CHECK_EQ(result.left_u[0], 64);
  CHECK_EQ(result.left_v[0], 191);
  CHECK_EQ(result.left_luma[0], 50);
}

void test_extreme_mesh() {
  tmk::SourceFrame source = grey_source(16, 16, 90);
  const int32_t nodes[8] = {kMin32, kMax32, kMax32, kMin32, kMax32, kMax32, kMin32, kMin32};
  source.left_mesh.assign(nodes, nodes + 8);
  source.right_mesh.assign(nodes, nodes + 8);
  tmk::Config config = tmk::Config::for_frame(16, 16, 16);
  tmk::FrameResult result = tmk::run_source(config, source);
  CHECK(result.ran);
  CHECK_EQ(result.left_px[0], kMin32);
  CHECK_EQ(result.left_py[0], kMax32);
  CHECK_EQ(result.left_px[result.index(8, 8)], 0);
  CHECK_EQ(result.left_py[result.index(8, 8)], 0);
  CHECK_EQ(result.left_outside[result.index(8, 8)], 0);
  CHECK_EQ(result.left_outside[0], 1);
  CHECK_EQ(result.left_luma[result.index(3, 12)], 90);
}

// Census and costs
void test_census() {
  std::vector<uint8_t> ramp(256);
  for (int i = 0; i < 256; ++i) ramp[i] = static_cast<uint8_t>(i);
  tmk::Config config = tmk::Config::for_frame(16, 16, 16);
  CHECK_EQ(tmk::census_code(config, ramp.data(), 16, 16, 5, 5), 7);
  CHECK_EQ(tmk::census_code(config, ramp.data(), 16, 16, 0, 0), 0);
  CHECK_EQ(tmk::census_code(config, ramp.data(), 16, 16, 15, 15), 23);

  config.census_count = 3;
  const int dx[3] = {1, 0, -1};
  const int dy[3] = {0, 1, -1};
  for (int k = 0; k < 3; ++k) {
    config.census_dx[k] = dx[k];
    config.census_dy[k] = dy[k];
  }
  CHECK_EQ(tmk::census_code(config, ramp.data(), 16, 16, 5, 5), 4);

  for (int k = 0; k < 24; ++k) {
    config.census_dx[k] = -1;
    config.census_dy[k] = -1;
  }
  CHECK_EQ(tmk::census_code(config, ramp.data(), 16, 16, 5, 5), 7);
  config.census_count = 24;
  CHECK_EQ(tmk::census_code(config, ramp.data(), 16, 16, 5, 5), 0xFFFFFF);
  CHECK_EQ(tmk::census_code(config, ramp.data(), 16, 16, 0, 0), 0);
}

void test_grey_frame() {
  tmk::Config config = tmk::Config::for_frame(16, 16, 16);
  tmk::FrameResult result = tmk::run_source(config, grey_source(16, 16, 128), {{3, 0}, {0, 7}});
  CHECK(result.ran);
  const tmk::Probe& probe = result.probes[0];
  CHECK_EQ(probe.cost[3], 0);
  CHECK_EQ(probe.cost[4], 6);
  CHECK_EQ(probe.cost[15], 6);
  CHECK_EQ(probe.vertical[3], 0);
  CHECK_EQ(probe.vertical[4], 6144);
  CHECK_EQ(probe.horizontal[0], 0);
  CHECK_EQ(probe.horizontal[5], 1966080);
  CHECK_EQ(probe.horizontal[15], 64 * 6144 * 15);
  CHECK_EQ(result.probes[1].horizontal[1], 64 * 6144);
  CHECK_EQ(result.column_weight[result.index(3, 0)], 1024);
  CHECK_EQ(result.total_weight[result.index(3, 0)], 1 << 20);
  CHECK_EQ(probe.normalized[5], 960);

  bool all_zero = true;
  bool conf_ok = true;
  for (int y = 0; y < 16; ++y) {
    for (int x = 0; x < 16; ++x) {
      size_t i = result.index(x, y);
      all_zero = all_zero && result.winner[i] == 0 && result.disparity[i] == 0 && result.right_disparity[i] == 0;
      conf_ok = conf_ok && result.output_confidence[i] == (x >= 2 ? 255 : 0);
    }
  }
  CHECK(all_zero);
  CHECK(conf_ok);
  CHECK_EQ(result.invalid_count, 0);
}

void test_bounds_reached() {
  tmk::Config config = tmk::Config::for_frame(32, 32, 32);
  config.census_count = 24;
  for (int k = 0; k < 24; ++k) {
    config.census_dx[k] = k % 7 - 3;
    config.census_dy[k] = k / 7 - 3;
  }
  tmk::FrameResult result = tmk::run_source(config, grey_source(32, 32, 77), {{15, 15}});
  CHECK_EQ(result.largest_vertical, tmk::kVerticalBound);
  CHECK_EQ(result.largest_horizontal, tmk::kHorizontalBound);
  CHECK_EQ(result.probes[0].horizontal[31], tmk::kHorizontalBound);
  CHECK_EQ(result.column_weight[result.index(15, 15)], tmk::kColumnWeightBound);
  CHECK_EQ(result.total_weight[result.index(15, 15)], tmk::kTotalWeightBound);
  CHECK_EQ(result.probes[0].normalized[31], 12252);
}

// Weights
void test_weights() {
  tmk::Config config;
  const std::pair<int, uint32_t> shift1[] = {{0, 64}, {1, 64},  {2, 32}, {9, 32},  {10, 16}, {19, 16},
                                             {20, 8}, {39, 4},  {49, 2}, {50, 1},  {59, 1},  {60, 0},
                                             {765, 0}};
  for (const auto& entry : shift1) CHECK_EQ(tmk::weight_value(config, entry.first), entry.second);
  config.weight_shift = 0;
  CHECK_EQ(tmk::weight_value(config, 29), 1);
  CHECK_EQ(tmk::weight_value(config, 30), 0);
  config.weight_shift = 7;
  CHECK_EQ(tmk::weight_value(config, 765), 16);
  config.weight_table[5] = 0;
  config.weight_shift = 0;
  CHECK_EQ(tmk::weight_value(config, 5), 0);

  // Unquantized weights of the double model
  tmk::Config real;
  CHECK(std::fabs(tmk::exponential_weight(real, 0) - 64.0) < 1e-12);
  CHECK(std::fabs(tmk::exponential_weight(real, 10) - 32.0) < 1e-12);
  CHECK(std::fabs(tmk::exponential_weight(real, 1) - 64.0 * std::pow(2.0, -0.1)) < 1e-12);
  real.weight_shift = 0;
  CHECK(std::fabs(tmk::exponential_weight(real, 20) - 4.0) < 1e-12);
  CHECK(tmk::exponential_weight(real, 765) > 0.0);

  // One row of another luma, seen through vertical sums
  tmk::Config frame = tmk::Config::for_frame(16, 16, 16);
  frame.census_count = 1;
  frame.census_dx[0] = 0;
  frame.census_dy[0] = 0;
  const std::pair<int, uint32_t> rows[] = {{110, 64 * 15 + 16}, {160, 64 * 15}, {158, 64 * 15 + 1}};
  for (const auto& entry : rows) {
    tmk::SourceFrame source = grey_source(16, 16, 100);
    for (int x = 0; x < 16; ++x) source.left_y[5 * 16 + x] = static_cast<uint8_t>(entry.first);
    tmk::FrameResult result = tmk::run_source(frame, source, {{10, 0}});
    CHECK_EQ(result.probes[0].vertical[12], entry.second);
    CHECK_EQ(result.probes[0].vertical[10], 0);
  }

  // A chroma column seen through horizontal sums
  tmk::SourceFrame source = grey_source(16, 16, 100);
  for (int j = 0; j < 8; ++j) source.left_uv[static_cast<size_t>(j) * 16 + 14] = 140;
  tmk::FrameResult result = tmk::run_source(frame, source, {{0, 0}});
  CHECK_EQ(result.left_u[result.index(13, 0)], 134);
  CHECK_EQ(result.left_u[result.index(15, 0)], 140);
  CHECK_EQ(result.probes[0].horizontal[15], 1024 * (13 * 64 + 32 + 16));
}

// Selection
void test_selection() {
  tmk::Config config;
  {
    const uint64_t h[] = {5, 5, 6, 9};
    tmk::Selection s = tmk::select_disparity(config, h, 3, 0);
    CHECK_EQ(s.winner, 0);
    CHECK_EQ(s.second, 6);
    CHECK(s.has_second);
    CHECK(!s.refined);
    CHECK_EQ(s.disparity, 0);
    CHECK_EQ(s.confidence, 42);
  }
  {
    const uint64_t h[] = {10, 4, 2, 8};
    tmk::Selection s = tmk::select_disparity(config, h, 3, 0);
    CHECK_EQ(s.winner, 2);
    CHECK(s.refined);
    CHECK_EQ(s.disparity, 28);
    CHECK_EQ(s.second, 10);
    CHECK_EQ(s.confidence, 204);
    tmk::Config flat = config;
    flat.refine_enable = false;
    CHECK_EQ(tmk::select_disparity(flat, h, 3, 0).disparity, 32);
  }
  {
    const uint64_t top[] = {9, 7, 5};
    tmk::Selection s = tmk::select_disparity(config, top, 2, 0);
    CHECK_EQ(s.winner, 2);
    CHECK(!s.refined);
    CHECK_EQ(s.disparity, 32);
  }
  {
    const uint64_t up[] = {17, 0, 15, 100};
    const uint64_t down[] = {15, 0, 17, 100};
    const uint64_t below_half[] = {26, 0, 23, 100};
    const uint64_t full[] = {100, 0, 0, 100};
    CHECK_EQ(tmk::select_disparity(config, up, 3, 0).disparity, 17);
    CHECK_EQ(tmk::select_disparity(config, down, 3, 0).disparity, 15);
    CHECK_EQ(tmk::select_disparity(config, below_half, 3, 0).disparity, 16);
    CHECK_EQ(tmk::select_disparity(config, full, 3, 0).disparity, 16 + 8);
  }
  {
    const uint64_t h[] = {100, 200, 110, 300};
    tmk::Config unique = config;
    CHECK(!tmk::select_disparity(unique, h, 3, 0).unique_fail);
    unique.uniqueness = 25;
    CHECK(tmk::select_disparity(unique, h, 3, 0).unique_fail);
    unique.uniqueness = 23;
    CHECK(!tmk::select_disparity(unique, h, 3, 0).unique_fail);
    CHECK_EQ(tmk::select_disparity(config, h, 3, 0).confidence, 23);
    tmk::Config gain = config;
    gain.conf_gain = 2;
    CHECK_EQ(tmk::select_disparity(gain, h, 3, 0).confidence, 92);
    gain.conf_gain = 4;
    CHECK_EQ(tmk::select_disparity(gain, h, 3, 0).confidence, 255);
  }
  {
    // Ties, the exact limit on both sides and a missing second cost
    auto fails = [&](const uint64_t* h, int dmax, uint32_t ratio) {
      tmk::Config c = config;
      c.uniqueness = ratio;
      return tmk::select_disparity(c, h, dmax, 0).unique_fail;
    };
    const uint64_t zeros[] = {0, 0, 0};
    CHECK(!fails(zeros, 2, 0));
    CHECK(fails(zeros, 2, 1));
    CHECK(fails(zeros, 2, 255));
    const uint64_t tie[] = {7, 9, 7, 40};
    CHECK(!fails(tie, 3, 0));
    CHECK(fails(tie, 3, 1));
    CHECK(fails(tie, 3, 128));
    CHECK(fails(tie, 3, 255));
    // 256 * 200 = 200 * 256 at r = 56, and 201 * 256 is above it at r = 55
    const uint64_t limit[] = {200, 500, 256, 900};
    CHECK(!fails(limit, 3, 0));
    CHECK(!fails(limit, 3, 55));
    CHECK(fails(limit, 3, 56));
    CHECK(fails(limit, 3, 57));
    // 256 * 1 = 1 * 256 at r = 255, and a zero best cost passes below a nonzero second
    const uint64_t top_ratio[] = {1, 700, 256};
    CHECK(!fails(top_ratio, 2, 254));
    CHECK(fails(top_ratio, 2, 255));
    const uint64_t zero_best[] = {0, 3, 1};
    CHECK(!fails(zero_best, 2, 255));
    const uint64_t single[] = {4, 4};
    CHECK(!fails(single, 1, 1));
    CHECK(!fails(single, 1, 255));
    const uint64_t one[] = {0};
    CHECK(!fails(one, 0, 255));
  }
  {
    const uint64_t two[] = {5, 3};
    tmk::Config strict = config;
    strict.uniqueness = 255;
    tmk::Selection s = tmk::select_disparity(strict, two, 1, 0);
    CHECK_EQ(s.winner, 1);
    CHECK(!s.has_second);
    CHECK(!s.unique_fail);
    CHECK_EQ(s.confidence, 0);
    CHECK_EQ(s.disparity, 16);
  }
  {
    const uint64_t zeros[] = {0, 0, 0};
    tmk::Selection s = tmk::select_disparity(config, zeros, 2, 0);
    CHECK_EQ(s.winner, 0);
    CHECK(s.has_second);
    CHECK_EQ(s.confidence, 0);
    const uint64_t best_zero[] = {0, 4, 9};
    CHECK_EQ(tmk::select_disparity(config, best_zero, 2, 0).confidence, 255);
    const uint64_t masked[] = {5, 5, 5, 1};
    CHECK_EQ(tmk::select_disparity(config, masked, 2, 0).winner, 0);
  }
}

void test_right_view() {
  CHECK_EQ(tmk::normalize_cost(5, 1), 2560);
  CHECK_EQ(tmk::normalize_cost(7, 3), 1193);
  CHECK_EQ(tmk::normalize_cost(1000, 1000), 511);
  CHECK_EQ(tmk::normalize_cost(1023, 1023), 511);
  CHECK_EQ(tmk::normalize_cost(tmk::kHorizontalBound, tmk::kTotalWeightBound), 12252);
  CHECK_EQ(tmk::normalize_cost(0, 0), 0);
  CHECK_EQ(tmk::normalize_cost(24 * 1024, 1024), 24 * 512);

  // costs[x * 3 + d], 4 columns, 3 levels
  const uint64_t costs[12] = {5, 99, 99, 9, 5, 99, 7, 3, 4, 99, 7, 3};
  uint16_t right[4] = {9, 9, 9, 9};
  tmk::right_view(costs, 4, 3, right);
  CHECK_EQ(right[0], 2);
  CHECK_EQ(right[1], 1);
  CHECK_EQ(right[2], 0);
  CHECK_EQ(right[3], 0);
}

void test_median() {
  const uint16_t x = tmk::kInvalidDisparity;
  std::vector<uint16_t> plane = {1, 2, 3, 4, 5, 6, 7, 8, 9};
  std::vector<uint16_t> out;
  tmk::median_filter(plane, 3, 3, out);
  CHECK_EQ(out[4], 5);
  CHECK_EQ(out[0], 2);
  CHECK_EQ(out[2], 3);
  CHECK_EQ(out[1], 3);

  plane = {40, x, 30, 20, 10, x, 50, 60, x};
  tmk::median_filter(plane, 3, 3, out);
  CHECK_EQ(out[0], 20);
  CHECK_EQ(out[1], x);
  CHECK_EQ(out[4], 30);
  CHECK_EQ(out[8], x);
  CHECK_EQ(out[6], 20);

  plane = {7, x, x, x};
  tmk::median_filter(plane, 2, 2, out);
  CHECK_EQ(out[0], 7);
  CHECK_EQ(out[3], x);
}

// End to end on a shifted texture
tmk::SourceFrame shifted_source(int width, int height, int shift) {
  tmk::Random random(99);
  std::vector<uint8_t> left(static_cast<size_t>(width) * height);
  std::vector<uint8_t> right(left.size());
  for (uint8_t& value : left) value = static_cast<uint8_t>(random.next() & 0xFF);
  for (int y = 0; y < height; ++y) {
    for (int x = 0; x < width; ++x) {
      right[static_cast<size_t>(y) * width + x] =
          x + shift < width ? left[static_cast<size_t>(y) * width + x + shift] : static_cast<uint8_t>(random.next());
    }
  }
  return make_source(width, height, left, right);
}

void test_shifted_texture() {
  tmk::Config config = tmk::Config::for_frame(64, 32, 16);
  tmk::SourceFrame source = shifted_source(64, 32, 4);
  tmk::FrameResult result = tmk::run_source(config, source);
  bool winners = true;
  bool refined = true;
  bool valid = true;
  for (int y = 0; y < 32; ++y) {
    for (int x = 22; x <= 45; ++x) {
      size_t i = result.index(x, y);
      winners = winners && result.winner[i] == 4 && result.best_cost[i] == 0;
      refined = refined && result.refined[i] && std::abs(int{result.refined_disparity[i]} - 64) <= 8;
      valid = valid && result.pre_median[i] != tmk::kInvalidDisparity && result.right_disparity[i - 4] == 4;
    }
  }
  CHECK(winners);
  CHECK(refined);
  CHECK(valid);

  tmk::RefinementReport report = tmk::check_refinement(result, nullptr);
  CHECK(report.refined_pixels > 0);
  CHECK_EQ(report.violations, 0);
  CHECK(report.largest_error <= 1.0 / 32.0 + 1e-12);
  std::vector<uint16_t> planted = result.refined_disparity;
  size_t victim = result.index(30, 10);
  planted[victim] = static_cast<uint16_t>(planted[victim] + 2);
  tmk::RefinementReport caught = tmk::check_refinement(result, planted.data());
  CHECK_EQ(caught.violations, 1);
  CHECK_EQ(caught.first_x, 30);
  CHECK_EQ(caught.first_y, 10);

  tmk::DoubleResult real = tmk::run_double(config, result);
  bool real_ok = true;
  for (int y = 0; y < 32; ++y) {
    for (int x = 22; x <= 45; ++x) {
      size_t i = result.index(x, y);
      real_ok = real_ok && real.winner[i] == 4 && real.valid[i] && std::fabs(real.pre_median[i] - 4.0) <= 0.5;
    }
  }
  CHECK(real_ok);

  // Right pixels from x = 30 on are outside; validity follows the matched right pixel
  tmk::SourceFrame cut = source;
  for (int m = 0; m <= 2; ++m) cut.right_mesh[2 * (m * 5 + 2)] = 1024 * 2 + 64 * 40;
  for (int m = 0; m <= 2; ++m) {
    for (int n = 3; n <= 4; ++n) cut.right_mesh[2 * (m * 5 + n)] = 1024 * n + 64 * 300;
  }
  tmk::Config loose = config;
  loose.lr_enable = false;
  loose.uniqueness = 0;
  tmk::FrameResult cut_result = tmk::run_source(loose, cut);
  CHECK_EQ(cut_result.right_outside[cut_result.index(29, 0)], 0);
  CHECK_EQ(cut_result.right_outside[cut_result.index(30, 0)], 1);
  size_t matched_inside = 0;
  bool rule = true;
  for (int y = 0; y < 32; ++y) {
    for (int x = 0; x < 64; ++x) {
      size_t i = cut_result.index(x, y);
      size_t matched = cut_result.index(x - cut_result.winner[i], y);
      bool right_outside = cut_result.right_outside[matched] != 0;
      rule = rule && (cut_result.pre_median[i] == tmk::kInvalidDisparity) == right_outside;
      if (cut_result.right_outside[i] && !right_outside) ++matched_inside;
    }
  }
  CHECK(rule);
  CHECK(matched_inside > 0);

  // The uniqueness test, the left-right check and the median off leave the refined plane as the output
  config.uniqueness = 0;
  config.lr_enable = false;
  config.median_enable = false;
  tmk::FrameResult raw = tmk::run_source(config, source);
  CHECK(raw.disparity == raw.refined_disparity);
  CHECK_EQ(raw.invalid_count, 0);
}


// Margin test on the gap between the two best costs per unit of total weight
void test_margin() {
  auto select = [](const uint64_t* h, int dmax, uint32_t ratio, uint32_t floor, uint32_t total) {
    tmk::Config c;
    c.uniqueness = ratio;
    c.margin_floor = floor;
    return tmk::select_disparity(c, h, dmax, total);
  };
  auto fails = [&](const uint64_t* h, int dmax, uint32_t floor, uint32_t total) {
    return select(h, dmax, 0, floor, total).margin_fail;
  };

  // Floor 0 never fails, ties and the largest total weight included
  const uint64_t tie[] = {7, 9, 7, 40};
  const uint64_t zeros[] = {0, 0, 0};
  CHECK(!fails(tie, 3, 0, tmk::kTotalWeightBound));
  CHECK(!fails(zeros, 2, 0, tmk::kTotalWeightBound));
  CHECK(!fails(zeros, 2, 0, 0));
  CHECK(fails(tie, 3, 1, 1));
  CHECK(fails(zeros, 2, 255, 1));
  CHECK(!fails(tie, 3, 255, 0));

  // 512 * 10 = 5 * 1024 = 4 * 1280 passes, one more unit of floor or weight fails
  const uint64_t gap[] = {300, 100, 250, 110};
  tmk::Selection s = select(gap, 3, 0, 5, 1024);
  CHECK_EQ(s.winner, 1);
  CHECK_EQ(s.second, 110);
  CHECK(!s.margin_fail);
  CHECK(fails(gap, 3, 5, 1025));
  CHECK(fails(gap, 3, 6, 1024));
  CHECK(!fails(gap, 3, 4, 1280));
  CHECK(fails(gap, 3, 4, 1281));
  CHECK(!fails(gap, 3, 4, 1279));

  // No second cost
  const uint64_t two[] = {5, 3};
  const uint64_t one[] = {0};
  CHECK(!fails(two, 1, 255, tmk::kTotalWeightBound));
  CHECK(!fails(one, 0, 255, tmk::kTotalWeightBound));

  // Largest total weight at floor 255: 255 * 3,936,256 = 512 * 1,960,440
  const uint64_t bound = tmk::kHorizontalBound;
  const uint64_t low_pass[] = {0, 90000000, 1960440};
  const uint64_t low_fail[] = {0, 90000000, 1960439};
  const uint64_t high_pass[] = {bound - 1960440, bound, bound};
  const uint64_t high_fail[] = {bound - 1960439, bound, bound};
  const uint64_t widest[] = {0, bound, bound};
  CHECK(!fails(low_pass, 2, 255, tmk::kTotalWeightBound));
  CHECK(fails(low_fail, 2, 255, tmk::kTotalWeightBound));
  CHECK(!fails(high_pass, 2, 255, tmk::kTotalWeightBound));
  CHECK(fails(high_fail, 2, 255, tmk::kTotalWeightBound));
  CHECK(!fails(widest, 2, 255, tmk::kTotalWeightBound));
  CHECK(fails(low_pass, 2, 255, tmk::kTotalWeightBound + 1));

  // Large costs 1% apart pass the ratio test and fail the margin test
  const uint64_t close[] = {1000, 2000, 1010};
  s = select(close, 2, 1, 8, 1024);
  CHECK(!s.unique_fail);
  CHECK(s.margin_fail);
  s = select(close, 2, 1, 0, 1024);
  CHECK(!s.unique_fail);
  CHECK(!s.margin_fail);

  // Small costs of a pixel with little weight fail the ratio test and pass the margin test
  const uint64_t small[] = {10, 50, 11};
  s = select(small, 2, 32, 1, 100);
  CHECK(s.unique_fail);
  CHECK(!s.margin_fail);
  s = select(small, 2, 23, 1, 100);
  CHECK(!s.unique_fail);
  CHECK(!s.margin_fail);
  s = select(small, 2, 32, 5, 103);
  CHECK(s.unique_fail);
  CHECK(s.margin_fail);

  // Register field and the free functions
  tmk::Config config;
  uint32_t value = 0;
  CHECK(config.write_register(tmk::reg::kUniqueness, 0xFFFFFFFF));
  CHECK_EQ(config.uniqueness, 255);
  CHECK_EQ(config.margin_floor, 255);
  CHECK(config.read_register(tmk::reg::kUniqueness, value));
  CHECK_EQ(value, 0xFFFF);
  CHECK(config.write_register(tmk::reg::kUniqueness, 0x12345678));
  CHECK_EQ(config.uniqueness, 0x78);
  CHECK_EQ(config.margin_floor, 0x56);
  CHECK(config.read_register(tmk::reg::kUniqueness, value));
  CHECK_EQ(value, 0x5678);
  CHECK(tmk::margin_fails(config, 100, true, 101, 10));
  CHECK(!tmk::margin_fails(config, 100, false, 101, 10));
  CHECK(!tmk::uniqueness_fails(config, 100, false, 100));
}

// Gray 64x16 frame at 16 levels, uniqueness ratio 0. C1 = 0 at d1 = 0. For x from
// 2 to 15 C2 = 64 * 6144 * 2 and Wt = 64 * 1024 * (x + 16), so the margin test
// fails when 6144 < f (x + 16). At x = 16 C2 = 64 * 6144 and Wt = 64 * 1024 * 31,
// so it fails when 3072 < 31 f. From x = 17 on C2 ties with C1 and fails for f > 0.
void test_margin_frame() {
  tmk::Config config = tmk::Config::for_frame(64, 16, 16);
  config.uniqueness = 0;
  const std::pair<uint32_t, int> last_valid[] = {{0, 63}, {1, 16}, {99, 16}, {100, 15}, {255, 8}};
  for (const auto& entry : last_valid) {
    config.margin_floor = entry.first;
    tmk::FrameResult fixed = tmk::run_source(config, grey_source(64, 16, 128));
    tmk::DoubleResult real = tmk::run_double(config, fixed);
    bool fixed_ok = true;
    bool real_ok = true;
    for (int y = 0; y < 16; ++y) {
      for (int x = 0; x < 64; ++x) {
        size_t i = fixed.index(x, y);
        bool valid = x <= entry.second;
        fixed_ok = fixed_ok && (fixed.pre_median[i] != tmk::kInvalidDisparity) == valid &&
                   fixed.margin_fail[i] == !valid && !fixed.unique_fail[i];
        real_ok = real_ok && (real.valid[i] != 0) == valid;
      }
    }
    if (!fixed_ok || !real_ok) std::printf("  floor %u\n", entry.first);
    CHECK(fixed_ok);
    CHECK(real_ok);
    CHECK_EQ(fixed.total_weight[fixed.index(8, 3)], 64 * 1024 * 24);
  }

  // finish_frame on a finished frame gives the outputs of a fresh run
  tmk::Config textured = tmk::Config::for_frame(64, 32, 16);
  tmk::SourceFrame source = shifted_source(64, 32, 4);
  tmk::FrameResult swept = tmk::run_source(textured, source);
  size_t margin_failures = 0;
  for (uint32_t floor : {40u, 0u, 255u, 8u}) {
    textured.margin_floor = floor;
    textured.uniqueness = floor == 8 ? 16 : 1;
    tmk::finish_frame(textured, swept);
    tmk::FrameResult fresh = tmk::run_source(textured, source);
    CHECK(swept.disparity == fresh.disparity);
    CHECK(swept.pre_median == fresh.pre_median);
    CHECK(swept.margin_fail == fresh.margin_fail);
    CHECK(swept.unique_fail == fresh.unique_fail);
    CHECK(swept.output_confidence == fresh.output_confidence);
    CHECK_EQ(swept.invalid_count, fresh.invalid_count);
    size_t failures = 0;
    for (uint8_t flag : fresh.margin_fail) failures += flag;
    if (floor == 0) CHECK_EQ(failures, 0);
    if (floor == 255) margin_failures = failures;
  }
  CHECK(margin_failures > 0 && margin_failures < swept.margin_fail.size());
}

// SGM path costs
std::vector<uint8_t> flat_costs(int width, int height, int levels, uint8_t value) {
  return std::vector<uint8_t>(static_cast<size_t>(width) * height * levels, value);
}

uint8_t& cost_at(std::vector<uint8_t>& cost, int width, int levels, int x, int y, int d) {
  return cost[(static_cast<size_t>(y) * width + x) * levels + d];
}

// A direct reading of the recurrence, one path at a time over the whole frame
std::vector<int> naive_path(const std::vector<uint8_t>& cost, int width, int height, int levels, int p1, int p2,
                            int path) {
  const int step_x[4] = {1, 1, 0, -1};
  const int step_y[4] = {0, 1, 1, 1};
  std::vector<int> l(cost.size());
  auto at = [&](int x, int y, int d) { return (static_cast<size_t>(y) * width + x) * levels + d; };
  for (int y = 0; y < height; ++y) {
    for (int x = 0; x < width; ++x) {
      int qx = x - step_x[path];
      int qy = y - step_y[path];
      bool start = qx < 0 || qx >= width || qy < 0;
      int lowest = 0;
      if (!start) {
        lowest = l[at(qx, qy, 0)];
        for (int e = 1; e < levels; ++e) lowest = std::min(lowest, l[at(qx, qy, e)]);
      }
      for (int d = 0; d < levels; ++d) {
        int c = cost[at(x, y, d)];
        if (start) {
          l[at(x, y, d)] = c;
          continue;
        }
        int a = l[at(qx, qy, d)];
        if (d > 0) a = std::min(a, l[at(qx, qy, d - 1)] + p1);
        if (d + 1 < levels) a = std::min(a, l[at(qx, qy, d + 1)] + p1);
        l[at(x, y, d)] = c + std::min(a - lowest, p2);
      }
    }
  }
  return l;
}

std::vector<int> naive_sum(const std::vector<uint8_t>& cost, int width, int height, int levels, int p1, int p2) {
  std::vector<int> sum(cost.size(), 0);
  for (int path = 0; path < 4; ++path) {
    std::vector<int> l = naive_path(cost, width, height, levels, p1, p2, path);
    for (size_t k = 0; k < sum.size(); ++k) sum[k] += l[k];
  }
  return sum;
}

// A 3x2 frame at 16 levels, P1 = 2 and P2 = 8, worked by hand. Every cost is 10
// except C(0,0,3) = 0, C(1,0,4) = 2, C(2,0,15) = 1, C(0,1,0) = 4 and
// C(1,1,5) = 0. "pen" is min(A - M, P2), so L = C + pen.
//
// Row 0. Paths 1 to 3 start everywhere, so S = 3C + L0.
//   (0,0): L0 starts too, S = 4C: 0 at d3, 40 elsewhere.
//   (1,0): q = (0,0) has M = 0 at d3, pen 0 at d3, 2 at d2 and d4, 8 elsewhere.
//          L0 = 10 at d3, 12 at d2, 4 at d4, 18 elsewhere.
//          S = 40 at d3, 42 at d2, 10 at d4, 48 elsewhere.
//   (2,0): q = (1,0) has M = 4 at d4. A = 4 at d4, 6 at d3 (10 vs 4+2) and d5
//          (18 vs 4+2), 12 at d2, 14 at d1 and 18 elsewhere, so pen = 0 at d4,
//          2 at d3 and d5, 8 elsewhere. L0 = 10 at d4, 12 at d3 and d5, 9 at
//          d15, 18 elsewhere. S = 40 at d4, 42 at d3 and d5, 12 at d15, 48 elsewhere.
// Row 1.
//   (0,1): L0 = L1 = C. L2 from (0,0) (M = 0 at d3): 12 at d0, 12 at d2, 10 at
//          d3, 12 at d4, 18 elsewhere. L3 from (1,0) (M = 2 at d4): pen 0 at d4,
//          2 at d3 and d5, 8 elsewhere, so 12 at d0, 12 at d3, 10 at d4, 12 at
//          d5, 18 elsewhere. S = 32 at d0, 50 at d2, 42 at d3 and d4, 50 at d5,
//          56 elsewhere.
//   (1,1): L0 from (0,1) (M = 4 at d0): pen 0 at d0, 2 at d1, 6 elsewhere, so
//          10, 12, then 16 except 6 at d5. L1 from (0,0): 12 at d2, 10 at d3, 12
//          at d4, 8 at d5, 18 elsewhere. L2 from (1,0): 12 at d3, 10 at d4, 2 at
//          d5, 18 elsewhere. L3 from (2,0) (M = 1 at d15): pen 0 at d15, 2 at
//          d14, 8 elsewhere, so 8 at d5, 12 at d14, 10 at d15, 18 elsewhere.
//          S = 64 66 64 56 56 24, then 70 up to d13, 64 at d14, 62 at d15.
//   (2,1): C is flat 10 and L3 starts (x = W-1), L3 = 10. L0 from (1,1)
//          (M = 6 at d5): A = 10 12 14 16 8 6 8 16..., pen = 4 6 8 8 2 0 2 8...,
//          L0 = 14 16 18 18 12 10 12 18... L1 from (1,0): 12 at d3, 10 at d4,
//          12 at d5, 18 elsewhere. L2 from (2,0): 12 at d14, 10 at d15, 18
//          elsewhere. S = 60 62 64 58 50 50 58, 64 up to d13, 58 at d14, 56 at d15.
void test_sgm_hand_frame() {
  const int width = 3, height = 2, levels = 16;
  std::vector<uint8_t> cost = flat_costs(width, height, levels, 10);
  cost_at(cost, width, levels, 0, 0, 3) = 0;
  cost_at(cost, width, levels, 1, 0, 4) = 2;
  cost_at(cost, width, levels, 2, 0, 15) = 1;
  cost_at(cost, width, levels, 0, 1, 0) = 4;
  cost_at(cost, width, levels, 1, 1, 5) = 0;

  auto vector_of = [](int rest, std::vector<std::pair<int, int>> values) {
    std::vector<int> out(16, rest);
    for (const auto& entry : values) out[entry.first] = entry.second;
    return out;
  };
  const std::vector<int> wanted[6] = {
      vector_of(40, {{3, 0}}),
      vector_of(48, {{2, 42}, {3, 40}, {4, 10}}),
      vector_of(48, {{3, 42}, {4, 40}, {5, 42}, {15, 12}}),
      vector_of(56, {{0, 32}, {2, 50}, {3, 42}, {4, 42}, {5, 50}}),
      vector_of(70, {{0, 64}, {1, 66}, {2, 64}, {3, 56}, {4, 56}, {5, 24}, {14, 64}, {15, 62}}),
      vector_of(64, {{0, 60}, {1, 62}, {2, 64}, {3, 58}, {4, 50}, {5, 50}, {6, 58}, {14, 58}, {15, 56}}),
  };
  std::vector<uint16_t> sum;
  tmk::sgm_path_sum(cost, width, height, levels, 2, 8, sum);
  CHECK_EQ(sum.size(), cost.size());
  for (int pixel = 0; pixel < width * height; ++pixel) {
    for (int d = 0; d < levels; ++d) {
      if (sum[static_cast<size_t>(pixel) * levels + d] != wanted[pixel][d]) {
        std::printf("  pixel (%d, %d) d %d\n", pixel % width, pixel / width, d);
      }
      CHECK_EQ(sum[static_cast<size_t>(pixel) * levels + d], wanted[pixel][d]);
    }
  }
}

// Every cost is 24 except 0 at d = 0. A path that does not start at p then adds
// 0 at d = 0, P1 = 2 at d = 1 and P2 = 8 from d = 2 up, because its predecessor
// has M at d = 0 and at least 24 elsewhere. With n paths that do not start,
// S = 0, 96 + 2n and 96 + 8n.
void test_sgm_path_starts() {
  const int width = 5, height = 4, levels = 16;
  std::vector<uint8_t> cost = flat_costs(width, height, levels, 24);
  for (int y = 0; y < height; ++y) {
    for (int x = 0; x < width; ++x) cost_at(cost, width, levels, x, y, 0) = 0;
  }
  std::vector<uint16_t> sum;
  tmk::sgm_path_sum(cost, width, height, levels, 2, 8, sum);
  int mismatches = 0;
  for (int y = 0; y < height; ++y) {
    for (int x = 0; x < width; ++x) {
      int carried = (x > 0) + (x > 0 && y > 0) + (y > 0) + (x < width - 1 && y > 0);
      const uint16_t* s = &sum[(static_cast<size_t>(y) * width + x) * levels];
      mismatches += s[0] != 0;
      mismatches += s[1] != 96 + 2 * carried;
      for (int d = 2; d < levels; ++d) mismatches += s[d] != 96 + 8 * carried;
    }
  }
  CHECK_EQ(mismatches, 0);
  // (4,0) carries one path, (0,3) two, (4,3) three and (2,3) four
  CHECK_EQ(sum[15 * levels + 5], 96 + 8 * 2);
  CHECK_EQ(sum[19 * levels + 5], 96 + 8 * 3);
  CHECK_EQ(sum[17 * levels + 5], 96 + 8 * 4);
  CHECK_EQ(sum[4 * levels + 5], 96 + 8 * 1);

  // A single column carries path 2 alone, a single row path 0 alone
  std::vector<uint8_t> column = flat_costs(1, 3, levels, 24);
  std::vector<uint8_t> row = flat_costs(3, 1, levels, 24);
  for (int k = 0; k < 3; ++k) {
    column[static_cast<size_t>(k) * levels] = 0;
    row[static_cast<size_t>(k) * levels] = 0;
  }
  std::vector<uint16_t> column_sum;
  std::vector<uint16_t> row_sum;
  tmk::sgm_path_sum(column, 1, 3, levels, 2, 8, column_sum);
  tmk::sgm_path_sum(row, 3, 1, levels, 2, 8, row_sum);
  CHECK_EQ(column_sum[0 * levels + 9], 96);
  CHECK_EQ(column_sum[2 * levels + 9], 104);
  CHECK_EQ(row_sum[0 * levels + 9], 96);
  CHECK_EQ(row_sum[2 * levels + 9], 104);
  CHECK_EQ(row_sum[2 * levels + 1], 98);
}

// A 2x1 frame whose left pixel dips to 0 at one end of the range and whose right
// pixel is flat at 24. Only L0 of the right pixel is carried, so S = 72 + L0.
// The neighbours of d = 0 and d = D-1 do not wrap: the far end gets P2.
void test_sgm_disparity_ends() {
  for (int levels : {16, 48}) {
    for (bool top : {false, true}) {
      std::vector<uint8_t> cost = flat_costs(2, 1, levels, 24);
      int dip = top ? levels - 1 : 0;
      int near = top ? levels - 2 : 1;
      int far = top ? 0 : levels - 1;
      cost[static_cast<size_t>(dip)] = 0;
      std::vector<uint16_t> sum;
      tmk::sgm_path_sum(cost, 2, 1, levels, 2, 8, sum);
      const uint16_t* s = &sum[static_cast<size_t>(levels)];
      CHECK_EQ(s[dip], 96);
      CHECK_EQ(s[near], 98);
      CHECK_EQ(s[far], 104);
      CHECK_EQ(sum[static_cast<size_t>(dip)], 0);
    }
  }

  // A predecessor high at both ends: each end takes its one inner neighbour
  const int levels = 16;
  std::vector<uint8_t> cost = flat_costs(2, 1, levels, 0);
  cost[levels - 1] = 24;
  cost[0] = 24;
  std::vector<uint16_t> sum;
  tmk::sgm_path_sum(cost, 2, 1, levels, 3, 127, sum);
  // A at d = 0 is min(24, 0 + 3) = 3 and likewise at d = 15, M = 0
  CHECK_EQ(sum[levels + 0], 3);
  CHECK_EQ(sum[levels + 15], 3);
  CHECK_EQ(sum[levels + 7], 0);
}

void test_sgm_penalties() {
  // P1 above P2: every carried term is capped at P2 = 5, the neighbours included.
  // Left pixel 24 but 0 at d3, right pixel flat 24: S = 72 + 24 + min(A, 5).
  {
    const int levels = 16;
    std::vector<uint8_t> cost = flat_costs(2, 1, levels, 24);
    cost[3] = 0;
    std::vector<uint16_t> sum;
    tmk::sgm_path_sum(cost, 2, 1, levels, 20, 5, sum);
    CHECK_EQ(sum[levels + 3], 96);
    CHECK_EQ(sum[levels + 2], 101);
    CHECK_EQ(sum[levels + 4], 101);
    CHECK_EQ(sum[levels + 12], 101);
    tmk::sgm_path_sum(cost, 2, 1, levels, 2, 5, sum);
    CHECK_EQ(sum[levels + 2], 98);
  }

  // P1 = P2 = 0: every path cost is C, so S = 4C
  {
    tmk::Random random(91);
    const int width = 7, height = 5, levels = 32;
    std::vector<uint8_t> cost(static_cast<size_t>(width) * height * levels);
    for (uint8_t& c : cost) c = static_cast<uint8_t>(random.range(0, 24));
    std::vector<uint16_t> sum;
    tmk::sgm_path_sum(cost, width, height, levels, 0, 0, sum);
    size_t differ = 0;
    for (size_t k = 0; k < cost.size(); ++k) differ += sum[k] != 4 * cost[k];
    CHECK_EQ(differ, 0);
  }

  // P1 = P2 = 127 reaches both bounds. With cost 0 at d0 and 24 elsewhere, a
  // carried L far from d0 is 24 + min(L(q) - 0, 127), so it grows by 24 a step to
  // 151 after six steps. Pixel (7,7) of a 16x8 frame has seven steps on all
  // four paths, so S = 4 x 151 = 604 from d = 2 up.
  {
    const int width = 16, height = 8, levels = 16;
    std::vector<uint8_t> cost = flat_costs(width, height, levels, 24);
    for (int k = 0; k < width * height; ++k) cost[static_cast<size_t>(k) * levels] = 0;
    std::vector<uint16_t> sum;
    tmk::sgm_path_sum(cost, width, height, levels, 127, 127, sum);
    const uint16_t* s = &sum[(7 * width + 7) * static_cast<size_t>(levels)];
    CHECK_EQ(s[0], 0);
    CHECK_EQ(s[1], 4 * (24 + 127));
    CHECK_EQ(s[2], tmk::kSgmSumBound);
    CHECK_EQ(s[15], tmk::kSgmSumBound);
    CHECK_EQ(*std::max_element(sum.begin(), sum.end()), 604);
    // Along row 0 only L0 is carried: 24, 48, ..., 144, then 151
    CHECK_EQ(sum[1 * levels + 5], 72 + 48);
    CHECK_EQ(sum[5 * levels + 5], 72 + 144);
    CHECK_EQ(sum[6 * levels + 5], 72 + 151);
  }

  // Violations throw: a sum above 604 and a penalty above 127
  {
    std::vector<uint16_t> sum;
    std::vector<uint8_t> high = flat_costs(2, 2, 16, 200);
    bool thrown = false;
    try {
      tmk::sgm_path_sum(high, 2, 2, 16, 2, 8, sum);
    } catch (const tmk::ModelError&) {
      thrown = true;
    }
    CHECK(thrown);
    std::vector<uint8_t> legal = flat_costs(2, 2, 16, 3);
    thrown = false;
    try {
      tmk::sgm_path_sum(legal, 2, 2, 16, 128, 8, sum);
    } catch (const tmk::ModelError&) {
      thrown = true;
    }
    CHECK(thrown);
  }
}

// The left-path loop as the block breaks it: M_0(p) = min(X - M_0(p-1), Y + P2)
// with X = min over d of (C + A_0) and Y = min over d of C. Each row is run with
// the minimum from that identity feeding L_0, and every minimum is compared with
// the direct minimum of the L_0 vector. The cost of a right column left of
// column 0 is N = 24 here. The row's L_0 is also compared with S - 3C of the
// model on a one-row frame, where the other three paths start at every pixel.
void test_sgm_left_decomposition() {
  tmk::Random random(4242);
  for (int levels : {16, 48, 128}) {
    size_t pixels = 0, identity_misses = 0, model_misses = 0;
    for (int round = 0; round < 40; ++round) {
      const int width = static_cast<int>(random.range(2, 200));
      int p1 = static_cast<int>(random.range(0, 127));
      int p2 = static_cast<int>(random.range(0, 127));
      if (round % 8 == 0) p1 = p2 = 127;
      if (round % 8 == 1) p1 = p2 = 0;
      if (round % 8 == 2 && p1 < p2) std::swap(p1, p2);
      int spread = static_cast<int>(random.range(0, 3));
      std::vector<uint8_t> cost(static_cast<size_t>(width) * levels);
      for (int x = 0; x < width; ++x) {
        int centre = static_cast<int>(random.range(0, levels - 1));
        for (int d = 0; d < levels; ++d) {
          int value = static_cast<int>(random.range(0, 24));
          // Costs shaped like census costs near a match, and N past column 0
          if (spread == 1) value = std::min(24, std::abs(d - centre) * 3 + static_cast<int>(random.range(0, 2)));
          if (spread == 2) value = static_cast<int>(random.range(10, 14));
          if (x - d < 0) value = 24;
          cost[static_cast<size_t>(x) * levels + d] = static_cast<uint8_t>(value);
        }
      }

      std::vector<int> previous(levels), current(levels);
      std::vector<int> direct_row(cost.size());
      int loop_minimum = 0;
      for (int x = 0; x < width; ++x) {
        const uint8_t* c = &cost[static_cast<size_t>(x) * levels];
        int x_term = std::numeric_limits<int>::max();
        int y_term = std::numeric_limits<int>::max();
        for (int d = 0; d < levels; ++d) {
          y_term = std::min<int>(y_term, c[d]);
          if (x == 0) {
            current[d] = c[d];
            continue;
          }
          int a = previous[d];
          if (d > 0) a = std::min(a, previous[d - 1] + p1);
          if (d + 1 < levels) a = std::min(a, previous[d + 1] + p1);
          x_term = std::min(x_term, c[d] + a);
          current[d] = c[d] + std::min(a - loop_minimum, p2);
        }
        int next_minimum = x == 0 ? y_term : std::min(x_term - loop_minimum, y_term + p2);
        int direct = *std::min_element(current.begin(), current.end());
        ++pixels;
        identity_misses += next_minimum != direct;
        loop_minimum = next_minimum;
        std::copy(current.begin(), current.end(), direct_row.begin() + static_cast<long>(x) * levels);
        std::swap(previous, current);
      }

      std::vector<uint16_t> sum;
      tmk::sgm_path_sum(cost, width, 1, levels, p1, p2, sum);
      for (size_t k = 0; k < cost.size(); ++k) model_misses += sum[k] != direct_row[k] + 3 * cost[k];
    }
    if (identity_misses + model_misses) {
      std::printf("  %d levels: %zu of %zu minima differ, %zu sums differ\n", levels, identity_misses, pixels,
                  model_misses);
    }
    CHECK_EQ(identity_misses, 0);
    CHECK_EQ(model_misses, 0);
    CHECK(pixels > 1000);
  }
}

// Random frames against the direct reading, with the bounds of every path
void test_sgm_random_bounds() {
  tmk::Random random(777);
  size_t checked = 0, differ = 0, out_of_bounds = 0;
  int largest = 0;
  for (int round = 0; round < 60; ++round) {
    const int width = static_cast<int>(random.range(1, 24));
    const int height = static_cast<int>(random.range(1, 12));
    const int levels = 16 * static_cast<int>(random.range(1, 8));
    int p1 = static_cast<int>(random.range(0, 127));
    int p2 = static_cast<int>(random.range(0, 127));
    if (round % 5 == 0) p2 = 127;
    int top = round % 3 == 0 ? 24 : static_cast<int>(random.range(1, 24));
    std::vector<uint8_t> cost(static_cast<size_t>(width) * height * levels);
    for (uint8_t& c : cost) c = static_cast<uint8_t>(random.range(0, top));
    std::vector<uint16_t> sum;
    tmk::sgm_path_sum(cost, width, height, levels, p1, p2, sum);
    int largest_cost = *std::max_element(cost.begin(), cost.end());
    std::vector<int> paths[4];
    for (int path = 0; path < 4; ++path) paths[path] = naive_path(cost, width, height, levels, p1, p2, path);
    for (size_t k = 0; k < cost.size(); ++k) {
      int total = 0;
      for (int path = 0; path < 4; ++path) {
        out_of_bounds += paths[path][k] < cost[k] || paths[path][k] > largest_cost + p2;
        total += paths[path][k];
      }
      differ += sum[k] != total;
      out_of_bounds += sum[k] > 604;
      largest = std::max<int>(largest, sum[k]);
      ++checked;
    }
  }
  std::printf("  %zu sums, largest %d\n", checked, largest);
  CHECK_EQ(differ, 0);
  CHECK_EQ(out_of_bounds, 0);
  CHECK(largest > 400);
}

// A direct per-pixel reading of the algorithm on random small frames, checked
// against the row-streaming model
struct NaiveFrame {
  std::vector<uint32_t> left_code;
  std::vector<uint32_t> right_code;
  std::vector<int> winner;
  std::vector<uint64_t> best;
  std::vector<int> right;
  std::vector<uint16_t> pre_median;
  std::vector<uint8_t> confidence;
};

NaiveFrame naive_frame(const tmk::Config& config, const tmk::FrameResult& r) {
  const int width = r.width;
  const int height = r.height;
  const int levels = r.ndisp;
  const int offset = static_cast<int>(config.search_offset);
  const int points = static_cast<int>(config.census_count);
  NaiveFrame out;
  auto luma_at = [&](const std::vector<uint8_t>& plane, int x, int y) {
    x = std::min(std::max(x, 0), width - 1);
    y = std::min(std::max(y, 0), height - 1);
    return plane[static_cast<size_t>(y) * width + x];
  };
  for (int y = 0; y < height; ++y) {
    for (int x = 0; x < width; ++x) {
      uint32_t left = 0;
      uint32_t right = 0;
      for (int k = 0; k < points; ++k) {
        if (luma_at(r.left_luma, x + config.census_dx[k], y + config.census_dy[k]) < luma_at(r.left_luma, x, y)) {
          left |= 1u << k;
        }
        if (luma_at(r.right_luma, x + config.census_dx[k], y + config.census_dy[k]) < luma_at(r.right_luma, x, y)) {
          right |= 1u << k;
        }
      }
      out.left_code.push_back(left);
      out.right_code.push_back(right);
    }
  }
  auto idx = [&](int x, int y) { return static_cast<size_t>(y) * width + x; };
  auto weight = [&](size_t p, size_t q) {
    int distance = std::abs(r.left_luma[p] - r.left_luma[q]) + std::abs(r.left_u[p] - r.left_u[q]) +
                   std::abs(r.left_v[p] - r.left_v[q]);
    distance >>= config.weight_shift;
    if (distance >= 30) return uint64_t{0};
    int code = config.weight_table[distance];
    return code ? uint64_t{1} << (code - 1) : uint64_t{0};
  };
  // Window index k stands for disparity offset + k
  auto cost = [&](int x, int y, int k) -> uint64_t {
    int d = offset + k;
    if (x - d < 0) return static_cast<uint64_t>(points);
    return static_cast<uint64_t>(__builtin_popcount(out.left_code[idx(x, y)] ^ out.right_code[idx(x - d, y)]));
  };
  auto vertical = [&](int x, int y, int d) {
    uint64_t sum = 0;
    for (int j = -15; j <= 15; ++j) {
      if (y + j >= 0 && y + j < height) sum += weight(idx(x, y), idx(x, y + j)) * cost(x, y + j, d);
    }
    return sum;
  };
  std::vector<uint64_t> h(static_cast<size_t>(width) * height * levels);
  if (config.sgm_enable) {
    std::vector<uint8_t> pixel_cost(h.size());
    for (int y = 0; y < height; ++y) {
      for (int x = 0; x < width; ++x) {
        for (int d = 0; d < levels; ++d) pixel_cost[idx(x, y) * levels + d] = static_cast<uint8_t>(cost(x, y, d));
      }
    }
    std::vector<int> sum = naive_sum(pixel_cost, width, height, levels, static_cast<int>(config.sgm_p1),
                                     static_cast<int>(config.sgm_p2));
    std::copy(sum.begin(), sum.end(), h.begin());
  }
  for (int y = 0; y < height && !config.sgm_enable; ++y) {
    for (int x = 0; x < width; ++x) {
      for (int d = 0; d < levels; ++d) {
        uint64_t sum = 0;
        for (int i = -15; i <= 15; ++i) {
          if (x + i >= 0 && x + i < width) sum += weight(idx(x, y), idx(x + i, y)) * vertical(x + i, y, d);
        }
        h[idx(x, y) * levels + d] = sum;
      }
    }
  }
  auto hat = [&](int x, int y, int d) { return h[idx(x, y) * levels + d]; };
  auto column_weight = [&](int x, int y) {
    uint64_t sum = 0;
    for (int j = -15; j <= 15; ++j) {
      if (y + j >= 0 && y + j < height) sum += weight(idx(x, y), idx(x, y + j));
    }
    return sum;
  };
  auto total_weight = [&](int x, int y) {
    if (config.sgm_enable) return uint64_t{512};
    uint64_t total = 0;
    for (int i = -15; i <= 15; ++i) {
      if (x + i >= 0 && x + i < width) total += weight(idx(x, y), idx(x + i, y)) * column_weight(x + i, y);
    }
    return total;
  };
  auto normalized = [&](int x, int y, int d) -> uint64_t {
    uint64_t total = total_weight(x, y);
    if (total == 0) return 0;
    int e = 0;
    while ((uint64_t{2} << e) <= total) ++e;
    uint64_t r = (uint64_t{1} << (e + 9)) / total;
    return (hat(x, y, d) * r) >> e;
  };
  out.winner.resize(static_cast<size_t>(width) * height);
  out.best.resize(out.winner.size());
  out.right.resize(out.winner.size());
  out.pre_median.resize(out.winner.size());
  out.confidence.resize(out.winner.size());
  for (int y = 0; y < height; ++y) {
    for (int xr = 0; xr < width; ++xr) {
      // The left pixel of candidate d is xr + d
      int best = -1;
      for (int d = offset; d <= std::min(offset + levels - 1, width - 1 - xr); ++d) {
        if (best < 0 || normalized(xr + d, y, d - offset) < normalized(xr + best, y, best - offset)) best = d;
      }
      out.right[idx(xr, y)] = best < 0 ? tmk::kNoDisparity : best;
    }
    for (int x = 0; x < width; ++x) {
      int dmax = std::min(levels - 1, x - offset);
      if (dmax < 0) {
        out.winner[idx(x, y)] = tmk::kNoDisparity;
        out.best[idx(x, y)] = 0;
        out.pre_median[idx(x, y)] = tmk::kInvalidDisparity;
        out.confidence[idx(x, y)] = 0;
        continue;
      }
      int best = 0;
      for (int d = 0; d <= dmax; ++d) {
        if (hat(x, y, d) < hat(x, y, best)) best = d;
      }
      uint64_t c1 = hat(x, y, best);
      bool second = false;
      uint64_t c2 = 0;
      for (int d = 0; d <= dmax; ++d) {
        if (std::abs(d - best) >= 2 && (!second || hat(x, y, d) < c2)) {
          c2 = hat(x, y, d);
          second = true;
        }
      }
      double value = 16.0 * (offset + best);
      if (config.refine_enable && best > 0 && best < dmax) {
        double cm = static_cast<double>(hat(x, y, best - 1));
        double cp = static_cast<double>(hat(x, y, best + 1));
        double offset = 8.0 * (cm - cp) / (cm + cp - 2.0 * c1);
        // Half away from zero, worked in doubles; the sums here are far below 2^40
        value += offset < 0 ? -std::floor(-offset + 0.5) : std::floor(offset + 0.5);
      }
      bool unique_fail = config.uniqueness != 0 && second && 256 * c1 >= (256 - config.uniqueness) * c2;
      bool margin_fail = second && 512 * (c2 - c1) < config.margin_floor * total_weight(x, y);
      const int d1 = offset + best;
      bool invalid = unique_fail || margin_fail || r.left_invalid[idx(x, y)] || r.right_invalid[idx(x - d1, y)] ||
                     (config.lr_enable && static_cast<uint32_t>(std::abs(d1 - out.right[idx(x - d1, y)])) >
                                              config.lr_threshold);
      uint64_t confidence = 0;
      if (second && c2 != 0) confidence = std::min<uint64_t>(255, (256 * (c2 - c1) / c2) << config.conf_gain);
      out.winner[idx(x, y)] = d1;
      out.best[idx(x, y)] = c1;
      out.pre_median[idx(x, y)] = invalid ? tmk::kInvalidDisparity : static_cast<uint16_t>(value);
      out.confidence[idx(x, y)] = static_cast<uint8_t>(confidence);
    }
  }
  return out;
}

void test_naive_random() {
  tmk::Random random(2024);
  for (int round = 0; round < 10; ++round) {
    const int width = 16 * static_cast<int>(random.range(1, 3));
    const int height = 16 * static_cast<int>(random.range(1, 3));
    tmk::Config config = tmk::Config::for_frame(width, height, 16 * static_cast<uint32_t>(random.range(1, 2)));
    config.census_count = static_cast<uint32_t>(random.range(1, 24));
    for (int k = 0; k < 24; ++k) {
      config.census_dx[k] = static_cast<int>(random.range(-3, 3));
      config.census_dy[k] = static_cast<int>(random.range(-3, 3));
    }
    config.weight_shift = static_cast<uint32_t>(random.range(0, 3));
    for (auto& code : config.weight_table) code = static_cast<uint8_t>(random.range(0, 7));
    config.uniqueness = static_cast<uint32_t>(random.range(0, 40));
    config.margin_floor = random.range(0, 1) ? static_cast<uint32_t>(random.range(0, 255)) : 0;
    config.lr_threshold = static_cast<uint32_t>(random.range(0, 2));
    config.outside_policy = static_cast<uint32_t>(random.range(0, 1));

    tmk::SceneParams params;
    params.width = width;
    params.height = height;
    params.levels = static_cast<int>(config.ndisp);
    params.kind = static_cast<tmk::SceneKind>(random.range(0, 5));
    params.left_mesh = static_cast<tmk::MeshKind>(random.range(0, 4));
    params.right_mesh = static_cast<tmk::MeshKind>(random.range(0, 4));
    params.seed = random.next();
    params.supersample = 1;
    tmk::StereoFrame scene = tmk::render_scene(params);
    tmk::FrameResult model = tmk::run_source(config, tmk::source_from_scene(scene));
    NaiveFrame naive = naive_frame(config, model);

    CHECK(model.left_code == naive.left_code);
    CHECK(model.right_code == naive.right_code);
    size_t winners = 0, costs = 0, rights = 0, outputs = 0;
    for (size_t i = 0; i < naive.winner.size(); ++i) {
      winners += model.winner[i] != naive.winner[i];
      costs += model.best_cost[i] != naive.best[i];
      rights += model.right_disparity[i] != naive.right[i];
      outputs += model.pre_median[i] != naive.pre_median[i];
    }
    if (winners + costs + rights + outputs) {
      std::printf("  round %d %dx%d: %zu winners, %zu costs, %zu right, %zu outputs differ\n", round, width, height,
                  winners, costs, rights, outputs);
    }
    CHECK_EQ(winners + costs + rights + outputs, 0);
  }
}

// SGM frames against the direct reading: winners, costs, the right view on S and
// the outputs. The frames are narrow, so x < D holds at many pixels and their
// right columns left of column 0 cost N.
void test_sgm_frame() {
  tmk::Random random(3031);
  size_t compared = 0;
  for (int round = 0; round < 10; ++round) {
    const int width = 16 * static_cast<int>(random.range(1, 3));
    const int height = 16 * static_cast<int>(random.range(1, 2));
    tmk::Config config = tmk::Config::for_frame(width, height, 16 * static_cast<uint32_t>(random.range(1, 4)));
    config.sgm_enable = true;
    config.sgm_p1 = static_cast<uint32_t>(random.range(0, 127));
    config.sgm_p2 = static_cast<uint32_t>(random.range(0, 127));
    if (round < 3) {
      config.sgm_p1 = 2;
      config.sgm_p2 = 8;
    }
    config.census_count = static_cast<uint32_t>(random.range(1, 24));
    for (int k = 0; k < 24; ++k) {
      config.census_dx[k] = static_cast<int>(random.range(-3, 3));
      config.census_dy[k] = static_cast<int>(random.range(-3, 3));
    }
    config.uniqueness = static_cast<uint32_t>(random.range(0, 40));
    config.margin_floor = random.range(0, 1) ? static_cast<uint32_t>(random.range(0, 40)) : 0;
    config.lr_threshold = static_cast<uint32_t>(random.range(0, 2));
    config.outside_policy = static_cast<uint32_t>(random.range(0, 1));

    tmk::SceneParams params;
    params.width = width;
    params.height = height;
    params.levels = static_cast<int>(config.ndisp);
    params.kind = static_cast<tmk::SceneKind>(random.range(0, 5));
    params.left_mesh = static_cast<tmk::MeshKind>(random.range(0, 2));
    params.right_mesh = static_cast<tmk::MeshKind>(random.range(0, 2));
    params.seed = random.next();
    params.supersample = 1;
    tmk::StereoFrame scene = tmk::render_scene(params);
    std::vector<std::pair<int, int>> probes = {{0, 0}, {width - 1, height - 1}, {5, height / 2}};
    tmk::FrameResult model = tmk::run_source(config, tmk::source_from_scene(scene), probes);
    NaiveFrame naive = naive_frame(config, model);

    CHECK(model.sgm);
    size_t winners = 0, costs = 0, rights = 0, outputs = 0, weights = 0;
    for (size_t i = 0; i < naive.winner.size(); ++i) {
      winners += model.winner[i] != naive.winner[i];
      costs += model.best_cost[i] != naive.best[i];
      rights += model.right_disparity[i] != naive.right[i];
      outputs += model.pre_median[i] != naive.pre_median[i];
      weights += model.total_weight[i] != 512;
      ++compared;
    }
    if (winners + costs + rights + outputs + weights) {
      std::printf("  round %d %dx%d at %d, P1 %u P2 %u: %zu winners, %zu costs, %zu right, %zu outputs, %zu weights "
                  "differ\n",
                  round, width, height, params.levels, config.sgm_p1, config.sgm_p2, winners, costs, rights, outputs,
                  weights);
    }
    CHECK_EQ(winners + costs + rights + outputs + weights, 0);

    // Probes hold C and S, and Hn = S
    for (const tmk::Probe& probe : model.probes) {
      CHECK(probe.vertical.empty());
      CHECK(probe.normalized == probe.horizontal);
      CHECK_EQ(probe.cost.back(), probe.x < params.levels - 1 ? config.census_count : probe.cost.back());
      CHECK(*std::max_element(probe.horizontal.begin(), probe.horizontal.end()) <= tmk::kSgmSumBound);
    }
    CHECK(model.largest_horizontal <= tmk::kSgmSumBound);
    CHECK_EQ(model.largest_vertical, 0);
  }
  CHECK(compared > 5000);

  // The double model has no SGM mode
  tmk::Config config = tmk::Config::for_frame(32, 16, 16);
  config.sgm_enable = true;
  tmk::FrameResult model = tmk::run_source(config, grey_source(32, 16, 128));
  bool refused = false;
  try {
    tmk::run_double(config, model);
  } catch (const tmk::ModelError&) {
    refused = true;
  }
  CHECK(refused);
  refused = false;
  config.sgm_enable = false;
  try {
    tmk::run_double(config, model);
  } catch (const tmk::ModelError&) {
    refused = true;
  }
  CHECK(refused);
}

// The margin floor is in units of S, and the mode is read at run time only
void test_sgm_selection() {
  tmk::Config config = tmk::Config::for_frame(32, 16, 16);
  config.sgm_enable = true;
  config.margin_floor = 5;
  // 512 (C2 - C1) < 5 x 512 exactly when the gap is below 5
  CHECK(tmk::margin_fails(config, 100, true, 104, tmk::kSgmTotalWeight));
  CHECK(!tmk::margin_fails(config, 100, true, 105, tmk::kSgmTotalWeight));
  CHECK_EQ(tmk::normalize_cost(604, tmk::kSgmTotalWeight), 604);
  CHECK_EQ(tmk::normalize_cost(1, tmk::kSgmTotalWeight), 1);

  // A uniform gray frame: every census code is 0, so C is 0 where x - d >= 0 and
  // N = 6 elsewhere. Path costs only add, so S(x, 0) = 0 and d1 = 0 everywhere.
  tmk::FrameResult gray = tmk::run_source(config, grey_source(32, 16, 128));
  bool zero_winners = true;
  for (uint16_t winner : gray.winner) zero_winners = zero_winners && winner == 0;
  CHECK(zero_winners);
  CHECK_EQ(gray.best_cost[gray.index(20, 8)], 0);
}

// Memory image
void test_memory_round_trip() {
  tmk::SceneParams params;
  params.width = 48;
  params.height = 32;
  params.levels = 16;
  params.kind = tmk::SceneKind::kMixed;
  params.left_mesh = tmk::MeshKind::kRadial;
  params.right_mesh = tmk::MeshKind::kRadial;
  params.seed = 5;
  tmk::StereoFrame scene = tmk::render_scene(params);

  tmk::Config config = tmk::Config::for_frame(48, 32, 16);
  config.src_ly_base = 0x10000;
  config.src_ly_stride = 128;
  config.src_luv_base = 0x20040;
  config.src_ry_base = 0xFFFF0000u;
  config.mesh_l_base = 0x30000;
  config.mesh_l_stride = 256;
  config.mesh_r_base = 0x30FC0;
  config.out_disp_base = 0x40FC0;
  config.out_disp_stride = 192;
  config.out_conf_base = 0x50000;
  tmk::SparseMemory memory(0xA5);
  tmk::load_scene(scene, config, memory);
  tmk::FrameResult from_memory = tmk::run_frame(config, memory);
  tmk::FrameResult direct = tmk::run_source(config, tmk::source_from_scene(scene));
  CHECK(from_memory.ran);
  CHECK(from_memory.disparity == direct.disparity);
  CHECK(from_memory.output_confidence == direct.output_confidence);
  CHECK(from_memory.left_luma == direct.left_luma);

  tmk::SparseMemory output(0);
  tmk::store_outputs(config, from_memory, output);
  std::vector<uint32_t> written = output.written_addresses();
  CHECK_EQ(written.size(), 48 * 32 * 3);
  CHECK(output.was_written(0x40FC0 + 95));
  CHECK(!output.was_written(0x40FC0 + 96));
  CHECK(output.was_written(0x40FC0 + 192));
  CHECK(!output.was_written(0x50000 + 48));
  uint16_t pixel = from_memory.disparity[from_memory.index(7, 3)];
  uint32_t address = 0x40FC0 + 3 * 192 + 14;
  CHECK_EQ(output.read_byte(address), pixel & 0xFF);
  CHECK_EQ(output.read_byte(address + 1), pixel >> 8);
  CHECK_EQ(output.read_byte(0x50000 + 31 * 64 + 47), from_memory.output_confidence[from_memory.index(47, 31)]);
}

// Renderer
void test_renderer() {
  tmk::SceneParams params;
  params.width = 64;
  params.height = 48;
  params.levels = 32;
  params.kind = tmk::SceneKind::kSteps;
  tmk::StereoFrame first = tmk::render_scene(params);
  tmk::StereoFrame second = tmk::render_scene(params);
  CHECK(first.left_y.pixels == second.left_y.pixels);
  CHECK(first.right_y.pixels == second.right_y.pixels);
  CHECK(first.truth_disparity == second.truth_disparity);
  params.seed = 2;
  tmk::StereoFrame other = tmk::render_scene(params);
  CHECK(first.left_y.pixels != other.left_y.pixels);

  bool truth_ok = true;
  bool edge_occluded = true;
  for (int y = 0; y < first.height; ++y) {
    for (int x = 0; x < first.width; ++x) {
      double d = first.truth(x, y);
      truth_ok = truth_ok && d >= 0.0 && d < params.levels;
      if (x - d < 0.0) edge_occluded = edge_occluded && first.is_occluded(x, y);
    }
  }
  CHECK(truth_ok);
  CHECK(edge_occluded);
  CHECK_EQ(first.left_mesh.x(3, 2), 3 * 1024);
  CHECK_EQ(first.left_mesh.y(3, 2), 2 * 1024);
  CHECK_EQ(first.left_uv.pixels.size(), 64 * 24);

  params.kind = tmk::SceneKind::kGray;
  tmk::StereoFrame grey = tmk::render_scene(params);
  bool grey_ok = true;
  for (uint8_t value : grey.left_y.pixels) grey_ok = grey_ok && value == 128;
  for (uint8_t value : grey.left_uv.pixels) grey_ok = grey_ok && value == 128;
  for (uint8_t value : grey.right_y.pixels) grey_ok = grey_ok && value == 128;
  CHECK(grey_ok);

  // Lens inversion and mesh nodes
  const tmk::MeshKind lenses[] = {tmk::MeshKind::kRadial, tmk::MeshKind::kVertical};
  for (tmk::MeshKind kind : lenses) {
    tmk::LensModel lens = tmk::make_lens(kind, 1280, 800, true, 40.0);
    double x = 0.0, y = 0.0, u = 0.0, v = 0.0;
    lens.invert(3.25, 791.5, x, y);
    lens.map(x, y, u, v);
    CHECK(std::fabs(u - 3.25) < 1e-6 && std::fabs(v - 791.5) < 1e-6);
    tmk::MeshGrid mesh = tmk::make_mesh(kind, lens, 1280, 800, 1);
    lens.map(16.0 * 80, 16.0 * 50, u, v);
    CHECK_EQ(mesh.x(80, 50), std::llround(64.0 * u));
    CHECK_EQ(mesh.y(80, 50), std::llround(64.0 * v));
  }
  tmk::LensModel vertical = tmk::make_lens(tmk::MeshKind::kVertical, 1280, 48, false, 40.0);
  double u = 0.0, v = 0.0;
  vertical.map(0.0, 47.0, u, v);
  CHECK(std::fabs(v - 47.0 + 40.0) < 0.5);

  // Far meshes stay inside int32 and reach its ends
  tmk::LensModel identity = tmk::make_lens(tmk::MeshKind::kIdentity, 320, 240, false, 40.0);
  tmk::MeshGrid extreme = tmk::make_mesh(tmk::MeshKind::kExtreme, identity, 320, 240, 7);
  bool has_max = false;
  bool has_min = false;
  for (int32_t value : extreme.coords) {
    has_max = has_max || value == kMax32;
    has_min = has_min || value == kMin32;
  }
  CHECK(has_max && has_min);
  tmk::MeshGrid outside = tmk::make_mesh(tmk::MeshKind::kOutside, identity, 320, 240, 7);
  CHECK(outside.x(0, 0) < -64 * 5000);
  CHECK(outside.x(20, 3) > 64 * 7000);
  CHECK(outside.y(10, 15) > 64 * 9000);
  CHECK_EQ(outside.x(10, 8), 10 * 1024);

  // Stride and base alignment of the plane writer
  std::vector<uint8_t> buffer(3 + 100 * 48, 0xEE);
  tmk::store_plane(first.left_y, buffer.data() + 3, 100);
  CHECK_EQ(buffer[3 + 100 * 5 + 7], first.left_y.at(7, 5));
  CHECK_EQ(buffer[3 + 100 * 5 + 64], 0xEE);
  std::vector<uint8_t> nodes(72 * 4, 0);
  tmk::store_mesh(first.left_mesh, nodes.data(), 72);
  CHECK_EQ(nodes[72 * 2 + 8 * 3], 0x00);
  CHECK_EQ(nodes[72 * 2 + 8 * 3 + 1], 0x0C);
  CHECK_EQ(nodes[72 * 2 + 8 * 3 + 5], 0x08);
}

// Accuracy counts on a hand-made 4x2 frame
void test_accuracy_count() {
  tmk::StereoFrame scene;
  scene.width = 4;
  scene.height = 2;
  scene.truth_disparity = {2.0, 2.0, 2.0, 2.0, 5.5, 5.5, 5.5, 5.5};
  scene.occluded = {1, 0, 0, 0, 0, 0, 0, 0};
  // Occluded, one level off, just over one level off, invalid; exact, invalid, -1 level, far off
  const uint16_t fixed[8] = {0xFFFF, 48, 49, 0xFFFF, 88, 0xFFFF, 72, 0};
  tmk::AccuracyCount count = tmk::count_accuracy(scene, fixed);
  CHECK_EQ(count.considered, 7);
  CHECK_EQ(count.bad, 2);
  CHECK_EQ(count.invalid, 2);
  CHECK(std::fabs(count.strict_percent() - 400.0 / 7.0) < 1e-9);

  const double nan = std::numeric_limits<double>::quiet_NaN();
  std::vector<double> real = {nan, 3.0, 3.0625, nan, 5.5, nan, 4.5, 0.0};
  tmk::AccuracyCount same = tmk::count_accuracy(scene, real);
  CHECK_EQ(same.considered, 7);
  CHECK_EQ(same.bad, 2);
  CHECK_EQ(same.invalid, 2);
}

// Every check of the accuracy target fails just past its limit
void test_accuracy_checks() {
  auto counts = [](size_t bad, size_t invalid) {
    tmk::AccuracyCount count;
    count.considered = 1000;
    count.bad = bad;
    count.invalid = invalid;
    return count;
  };
  // Pooled over the four scenes: tested bad and invalid against the double model's
  auto failures = [&](size_t bad, size_t invalid, size_t reference_bad, size_t reference_invalid) {
    tmk::AccuracyTable table({"tested", "double model"});
    for (const tmk::SceneParams& params : tmk::accuracy_scenes()) {
      tmk::Config config = tmk::Config::for_frame(320, 240, 64);
      table.add(params, config, {counts(bad, invalid), counts(reference_bad, reference_invalid)});
    }
    return table.check(0).size();
  };
  CHECK_EQ(failures(60, 500, 60, 500), 0);
  CHECK_EQ(failures(60, 500, 50, 490), 0);
  CHECK_EQ(failures(61, 500, 61, 500), 1);
  CHECK_EQ(failures(30, 500, 20, 500), 0);
  CHECK_EQ(failures(31, 500, 20, 500), 1);
  CHECK_EQ(failures(30, 510, 30, 500), 0);
  CHECK_EQ(failures(30, 511, 30, 500), 1);
  CHECK_EQ(failures(62, 511, 50, 500), 3);
  // Quantization may not buy a lower bad rate by invalidating more
  CHECK_EQ(failures(0, 600, 30, 500), 1);

  std::vector<tmk::SceneParams> scenes = tmk::accuracy_scenes();
  CHECK_EQ(scenes.size(), 4);
  CHECK_EQ(scenes[2].seed, tmk::kAccuracySceneSeed + 2);
  CHECK(scenes[3].kind == tmk::SceneKind::kFlat);

  tmk::Config reset = tmk::Config::for_frame(320, 240, 64);
  tmk::Config changed = reset;
  changed.uniqueness = 10;
  tmk::AccuracyTable settings({"tested", "double model"});
  tmk::AccuracyTable short_set({"tested", "double model"});
  tmk::AccuracyTable other_seed({"tested", "double model"});
  for (size_t k = 0; k < scenes.size(); ++k) {
    settings.add(scenes[k], k == 1 ? changed : reset, {counts(0, 0), counts(0, 0)});
    if (k < 3) short_set.add(scenes[k], reset, {counts(0, 0), counts(0, 0)});
    tmk::SceneParams moved = scenes[k];
    moved.seed += k == 2;
    other_seed.add(moved, reset, {counts(0, 0), counts(0, 0)});
  }
  CHECK(tmk::at_reset_settings(reset));
  CHECK(!tmk::at_reset_settings(changed));
  CHECK_EQ(settings.check(0).size(), 1);
  CHECK_EQ(short_set.check(0).size(), 1);
  CHECK_EQ(other_seed.check(0).size(), 1);
  tmk::AccuracyTable empty({"tested", "double model"});
  CHECK(!empty.check(0).empty());

  // SGM mode: the bad-rate limit alone, one output, and every frame in SGM mode
  auto sgm_failures = [&](size_t bad, size_t invalid, int mixed_at) {
    tmk::AccuracyTable table({"tested"});
    for (size_t k = 0; k < scenes.size(); ++k) {
      tmk::Config config = tmk::Config::for_frame(320, 240, 64);
      config.sgm_enable = static_cast<int>(k) != mixed_at;
      table.add(scenes[k], config, {counts(bad, invalid)});
    }
    return table.check(0).size();
  };
  CHECK_EQ(sgm_failures(60, 900, -1), 0);
  CHECK_EQ(sgm_failures(61, 0, -1), 1);
  CHECK_EQ(sgm_failures(0, 0, 2), 1);
  tmk::Config sgm_penalty = reset;
  sgm_penalty.sgm_p2 = 9;
  CHECK(!tmk::at_reset_settings(sgm_penalty));
  sgm_penalty = reset;
  sgm_penalty.sgm_enable = true;
  CHECK(tmk::at_reset_settings(sgm_penalty));

  // Tuning scene set, apart from the accuracy set
  std::vector<tmk::TuningScene> tuning = tmk::tuning_scenes();
  CHECK(tmk::tuning_scenes_in_accuracy_set().empty());
  CHECK_EQ(tuning.size(), 4 * tmk::kTuningScenesPerKind);
  CHECK(tmk::kTuningScenesPerKind >= 2);
  bool apart = true;
  bool distinct = true;
  bool accuracy_shape = true;
  int per_kind[4] = {};
  for (size_t k = 0; k < tuning.size(); ++k) {
    const tmk::SceneParams& params = tuning[k].params;
    for (const tmk::SceneParams& held : scenes) apart = apart && !tmk::same_scene(params, held);
    for (size_t j = 0; j < k; ++j) {
      distinct = distinct && !tmk::same_scene(params, tuning[j].params) && tuning[j].name != tuning[k].name;
    }
    accuracy_shape = accuracy_shape && params.width == 320 && params.height == 240 && params.levels == 64 &&
                     params.left_mesh == tmk::MeshKind::kIdentity && params.right_mesh == tmk::MeshKind::kIdentity;
    for (int kind = 0; kind < 4; ++kind) per_kind[kind] += params.kind == scenes[kind].kind;
  }
  CHECK(apart);
  CHECK(distinct);
  CHECK(accuracy_shape);
  for (int kind = 0; kind < 4; ++kind) CHECK_EQ(per_kind[kind], tmk::kTuningScenesPerKind);
  const tmk::TuningScene& steps_two = tuning[tmk::kTuningScenesPerKind + 1];
  CHECK(steps_two.name == "steps-2");
  CHECK_EQ(steps_two.params.seed, 5011);
  CHECK(tuning.back().name == "flat-8");
  CHECK_EQ(tuning.back().params.seed, 5037);
  tmk::SceneParams copied = tuning[0].params;
  copied.seed = scenes[0].seed;
  CHECK(tmk::same_scene(copied, scenes[0]));
}

// Search offset: register check, the naive reading, directed cases and the shift relation
void test_offset_checks() {
  struct Case {
    uint32_t offset;
    uint32_t ndisp;
    uint32_t errors;
  };
  const Case cases[] = {
      {0, 128, 0},
      {128, 128, 0},
      {129, 128, tmk::cfg_err::kSearchOffset},
      {240, 16, 0},
      {241, 16, tmk::cfg_err::kSearchOffset},
      {255, 16, tmk::cfg_err::kSearchOffset},
      {192, 64, 0},
      {193, 64, tmk::cfg_err::kSearchOffset},
      {250, 8, tmk::cfg_err::kNdisp | tmk::cfg_err::kSearchOffset},
      {248, 8, tmk::cfg_err::kNdisp},
      {255, 0, tmk::cfg_err::kNdisp},
      {0, 255, tmk::cfg_err::kNdisp},
      {1, 255, tmk::cfg_err::kNdisp},
      {2, 255, tmk::cfg_err::kNdisp | tmk::cfg_err::kSearchOffset},
  };
  for (const Case& entry : cases) {
    tmk::Config config;
    CHECK(config.write_register(tmk::reg::kSearchOffset, entry.offset));
    CHECK(config.write_register(tmk::reg::kNdisp, entry.ndisp));
    uint32_t errors = tmk::check_config(config);
    if (errors != entry.errors) {
      std::printf("  offset %u ndisp %u: 0x%x, expected 0x%x\n", entry.offset, entry.ndisp, errors, entry.errors);
    }
    CHECK_EQ(errors, entry.errors);
  }

  // A rejected offset reads no memory and writes no plane
  tmk::Config config;
  config.search_offset = 200;
  CountingMemory memory;
  tmk::FrameResult result = tmk::run_frame(config, memory);
  CHECK(!result.ran);
  CHECK_EQ(result.cause, tmk::cause::kConfig);
  CHECK_EQ(result.config_errors, tmk::cfg_err::kSearchOffset);
  CHECK_EQ(memory.reads, 0);
}

// Random frames at random offsets against the direct reading, in both modes. Some
// offsets reach past the frame width, so that no pixel has a candidate.
void test_naive_offset() {
  tmk::Random random(6061);
  size_t compared = 0;
  size_t with_candidate = 0;
  size_t valid = 0;
  for (int round = 0; round < 16; ++round) {
    const bool sgm = round % 2 == 1;
    const int width = 16 * static_cast<int>(random.range(1, 4));
    const int height = 16 * static_cast<int>(random.range(1, 2));
    const uint32_t levels = 16 * static_cast<uint32_t>(random.range(1, sgm ? 4 : 2));
    tmk::Config config = tmk::Config::for_frame(width, height, levels);
    config.search_offset = static_cast<uint32_t>(round < 12 ? random.range(1, width - 1) : random.range(width - 2, 256 - levels));
    config.sgm_enable = sgm;
    config.sgm_p1 = static_cast<uint32_t>(random.range(0, 20));
    config.sgm_p2 = static_cast<uint32_t>(random.range(0, 60));
    config.census_count = static_cast<uint32_t>(random.range(1, 24));
    for (int k = 0; k < 24; ++k) {
      config.census_dx[k] = static_cast<int>(random.range(-3, 3));
      config.census_dy[k] = static_cast<int>(random.range(-3, 3));
    }
    config.weight_shift = static_cast<uint32_t>(random.range(0, 3));
    config.uniqueness = static_cast<uint32_t>(random.range(0, 40));
    config.margin_floor = random.range(0, 1) ? static_cast<uint32_t>(random.range(0, 60)) : 0;
    config.lr_threshold = static_cast<uint32_t>(random.range(0, 2));
    config.conf_gain = static_cast<uint32_t>(random.range(0, 3));
    config.outside_policy = static_cast<uint32_t>(random.range(0, 1));
    CHECK_EQ(tmk::check_config(config), 0);

    // The scene's disparities sit in the window, so the winners are real matches
    tmk::SceneParams params;
    params.width = width;
    params.height = height;
    params.levels = static_cast<int>(levels);
    params.disparity_base = static_cast<int>(config.search_offset);
    params.kind = static_cast<tmk::SceneKind>(random.range(0, 5));
    params.left_mesh = static_cast<tmk::MeshKind>(random.range(0, 3));
    params.right_mesh = static_cast<tmk::MeshKind>(random.range(0, 3));
    params.seed = random.next();
    params.supersample = 1;
    tmk::StereoFrame scene = tmk::render_scene(params);
    tmk::FrameResult model = tmk::run_source(config, tmk::source_from_scene(scene));
    NaiveFrame naive = naive_frame(config, model);

    size_t winners = 0, costs = 0, rights = 0, outputs = 0, confidences = 0, candidates = 0;
    for (size_t i = 0; i < naive.winner.size(); ++i) {
      const int x = static_cast<int>(i % static_cast<size_t>(width));
      winners += model.winner[i] != naive.winner[i];
      costs += model.best_cost[i] != naive.best[i];
      rights += model.right_disparity[i] != naive.right[i];
      outputs += model.pre_median[i] != naive.pre_median[i];
      confidences += model.confidence[i] != naive.confidence[i];
      candidates += model.has_candidate[i] != (x >= static_cast<int>(config.search_offset));
      with_candidate += model.has_candidate[i];
      valid += model.pre_median[i] != tmk::kInvalidDisparity;
      ++compared;
    }
    if (winners + costs + rights + outputs + confidences + candidates) {
      std::printf("  round %d %s %dx%d at %u + %u: %zu winners, %zu costs, %zu right, %zu outputs, %zu confidences, "
                  "%zu candidate flags differ\n",
                  round, sgm ? "SGM" : "ASW", width, height, config.search_offset, levels, winners, costs, rights,
                  outputs, confidences, candidates);
    }
    CHECK_EQ(winners + costs + rights + outputs + confidences + candidates, 0);
  }
  std::printf("  %zu pixels, %zu with a candidate, %zu valid before the median\n", compared, with_candidate, valid);
  CHECK(with_candidate > 2000);
  CHECK(valid > 500);
}

// Pixels with x < o, frames with W <= o and right pixels W - o to W - 1
void test_offset_no_candidate() {
  const int width = 64;
  const int height = 32;
  for (bool sgm : {false, true}) {
    tmk::Config config = tmk::Config::for_frame(width, height, 16);
    config.sgm_enable = sgm;
    config.search_offset = 24;
    config.conf_gain = 3;
    tmk::FrameResult result = tmk::run_source(config, shifted_source(width, height, 28));
    CHECK(result.ran);
    CHECK_EQ(result.offset, 24);
    bool left_rule = true;
    bool right_rule = true;
    size_t valid_with_candidate = 0;
    for (int y = 0; y < height; ++y) {
      for (int x = 0; x < width; ++x) {
        size_t i = result.index(x, y);
        if (x < 24) {
          left_rule = left_rule && !result.has_candidate[i] && result.winner[i] == tmk::kNoDisparity &&
                      result.refined_disparity[i] == tmk::kInvalidDisparity && !result.refined[i] &&
                      result.confidence[i] == 0 && !result.unique_fail[i] && !result.margin_fail[i] &&
                      !result.lr_fail[i] && result.pre_median[i] == tmk::kInvalidDisparity &&
                      result.disparity[i] == tmk::kInvalidDisparity && result.output_confidence[i] == 0;
        } else {
          left_rule = left_rule && result.has_candidate[i] && result.winner[i] >= 24 && result.winner[i] <= x &&
                      result.winner[i] <= 39;
          valid_with_candidate += result.pre_median[i] != tmk::kInvalidDisparity;
        }
        // Right pixels 40 to 63 are matched by no left pixel
        int right = result.right_disparity[i];
        right_rule = right_rule && (x >= width - 24 ? right == tmk::kNoDisparity
                                                    : right >= 24 && right <= std::min(39, width - 1 - x));
      }
    }
    CHECK(left_rule);
    CHECK(right_rule);
    CHECK(valid_with_candidate > 200);
    CHECK(result.invalid_count >= static_cast<uint32_t>(24 * height));
  }

  // W <= o: no pixel has a candidate and no right pixel a right disparity
  struct Frame {
    int width;
    uint32_t ndisp;
    uint32_t offset;
  };
  const Frame frames[] = {{64, 16, 64}, {64, 64, 100}, {16, 16, 240}, {32, 16, 32}};
  for (const Frame& frame : frames) {
    for (bool sgm : {false, true}) {
      tmk::Config config = tmk::Config::for_frame(frame.width, 16, frame.ndisp);
      config.search_offset = frame.offset;
      config.sgm_enable = sgm;
      config.uniqueness = 0;
      config.lr_enable = false;
      tmk::FrameResult result = tmk::run_source(config, shifted_source(frame.width, 16, 3));
      CHECK(result.ran);
      bool none = true;
      for (size_t i = 0; i < result.winner.size(); ++i) {
        none = none && !result.has_candidate[i] && result.winner[i] == tmk::kNoDisparity &&
               result.right_disparity[i] == tmk::kNoDisparity && result.disparity[i] == tmk::kInvalidDisparity &&
               result.output_confidence[i] == 0;
      }
      CHECK(none);
      CHECK_EQ(result.invalid_count, static_cast<uint32_t>(frame.width * 16));
    }
  }

  // Offset W - 1: only the last column has a candidate, the single disparity W - 1
  tmk::Config config = tmk::Config::for_frame(32, 16, 16);
  config.search_offset = 31;
  config.lr_enable = false;
  tmk::FrameResult last = tmk::run_source(config, shifted_source(32, 16, 31));
  bool last_ok = true;
  for (int y = 0; y < 16; ++y) {
    for (int x = 0; x < 32; ++x) {
      size_t i = last.index(x, y);
      last_ok = last_ok && last.has_candidate[i] == (x == 31) && last.right_disparity[i] == (x == 0 ? 31 : tmk::kNoDisparity);
      if (x == 31) {
        last_ok = last_ok && last.winner[i] == 31 && !last.second_exists[i] && last.confidence[i] == 0 &&
                  last.pre_median[i] == 16 * 31;
      }
    }
  }
  CHECK(last_ok);
}

// Selection and right view by hand with an offset
void test_offset_selection() {
  tmk::Config config;
  config.search_offset = 100;
  {
    // Interior winner at k = 2: the o = 0 case gives 28, so 16 x 100 more
    const uint64_t h[] = {10, 4, 2, 8};
    tmk::Selection s = tmk::select_disparity(config, h, 3, 0);
    CHECK(s.has_candidate);
    CHECK_EQ(s.index, 2);
    CHECK_EQ(s.winner, 102);
    CHECK(s.refined);
    CHECK_EQ(s.disparity, 16 * 100 + 28);
    CHECK_EQ(s.second, 10);
    CHECK_EQ(s.confidence, 204);
  }
  {
    // Winner at k = 0, the bottom of the window
    const uint64_t h[] = {5, 9, 12, 20};
    tmk::Selection s = tmk::select_disparity(config, h, 3, 0);
    CHECK_EQ(s.winner, 100);
    CHECK(!s.refined);
    CHECK_EQ(s.disparity, 1600);
  }
  {
    // Winner at kmax, whether kmax is D - 1 or x - o
    const uint64_t top[] = {9, 7, 5};
    tmk::Selection s = tmk::select_disparity(config, top, 2, 0);
    CHECK_EQ(s.winner, 102);
    CHECK(!s.refined);
    CHECK_EQ(s.disparity, 1632);
  }
  {
    const uint64_t one[] = {7};
    tmk::Selection s = tmk::select_disparity(config, one, 0, 0);
    CHECK_EQ(s.winner, 100);
    CHECK(!s.has_second);
    CHECK_EQ(s.confidence, 0);
    CHECK_EQ(s.disparity, 1600);
    tmk::Selection none = tmk::select_disparity(config, one, -1, 0);
    CHECK(!none.has_candidate);
    CHECK_EQ(none.winner, tmk::kNoDisparity);
    CHECK_EQ(none.disparity, tmk::kInvalidDisparity);
    CHECK_EQ(none.confidence, 0);
    CHECK(!none.unique_fail && !none.margin_fail && !none.refined);
  }
  {
    // Top of the 256-level range: o = 240, D = 16
    tmk::Config top_config;
    top_config.search_offset = 240;
    uint64_t h[16];
    for (int k = 0; k < 16; ++k) h[k] = 100 - k;
    tmk::Selection s = tmk::select_disparity(top_config, h, 15, 0);
    CHECK_EQ(s.winner, 255);
    CHECK(!s.refined);
    CHECK_EQ(s.disparity, 0x0FF0);
    h[15] = 200;
    h[13] = 90;
    tmk::Selection below = tmk::select_disparity(top_config, h, 15, 0);
    CHECK_EQ(below.winner, 254);
    CHECK(below.refined);
    CHECK(below.disparity > 16 * 254 - 8 && below.disparity < 16 * 254);
  }

  // costs[x * 3 + k], 4 columns, 3 levels, o = 1. Left pixel 0 has no candidate, so
  // its zero costs take no part. Right pixel 0 sees left pixels 1 to 3, pixel 1 sees
  // 2 and 3, pixel 2 sees 3, and pixel 3 none.
  const uint64_t costs[12] = {0, 0, 0, 9, 99, 99, 99, 5, 99, 99, 7, 3};
  uint16_t right[4] = {9, 9, 9, 9};
  tmk::right_view(costs, 4, 3, right, 1);
  CHECK_EQ(right[0], 3);
  CHECK_EQ(right[1], 2);
  CHECK_EQ(right[2], 1);
  CHECK_EQ(right[3], tmk::kNoDisparity);
  const uint64_t ties[12] = {0, 0, 0, 4, 4, 4, 4, 4, 4, 4, 4, 4};
  tmk::right_view(ties, 4, 3, right, 1);
  CHECK_EQ(right[0], 1);
  CHECK_EQ(right[1], 1);
  tmk::right_view(costs, 4, 3, right, 3);
  CHECK_EQ(right[0], 3);
  CHECK_EQ(right[1], tmk::kNoDisparity);
  tmk::right_view(costs, 4, 3, right, 4);
  CHECK_EQ(right[0], tmk::kNoDisparity);
}

// Refinement at both window ends on whole frames, and the top of the range
void test_offset_refinement() {
  struct Case {
    int width;
    uint32_t ndisp;
    uint32_t offset;
    int shift;
    bool refined;
  };
  // The true shift at k = 0, in the middle and at k = D - 1
  const Case cases[] = {
      {64, 16, 20, 20, false}, {64, 16, 12, 20, true}, {64, 16, 5, 20, false},
      {320, 16, 240, 250, true}, {320, 16, 240, 255, false}, {320, 16, 240, 240, false},
  };
  for (const Case& entry : cases) {
    tmk::Config config = tmk::Config::for_frame(static_cast<uint32_t>(entry.width), 16, entry.ndisp);
    config.search_offset = entry.offset;
    tmk::SourceFrame source = shifted_source(entry.width, 16, entry.shift);
    tmk::FrameResult result = tmk::run_source(config, source);
    CHECK(result.ran);
    // Interior pixels, whose windows and census points match right columns inside the frame
    const int first = entry.shift + 18;
    const int last = entry.width - 19;
    bool winners = true;
    bool refinement = true;
    bool valid = true;
    uint16_t largest = 0;
    for (int y = 0; y < 16; ++y) {
      for (int x = 0; x < entry.width; ++x) {
        size_t i = result.index(x, y);
        if (result.disparity[i] != tmk::kInvalidDisparity) largest = std::max(largest, result.disparity[i]);
        if (x < first || x > last) continue;
        winners = winners && result.winner[i] == entry.shift && result.best_cost[i] == 0;
        if (entry.refined) {
          refinement = refinement && result.refined[i] && std::abs(result.refined_disparity[i] - 16 * entry.shift) <= 8;
        } else {
          refinement = refinement && !result.refined[i] && result.refined_disparity[i] == 16 * entry.shift;
        }
        valid = valid && result.pre_median[i] != tmk::kInvalidDisparity;
      }
    }
    if (!(winners && refinement && valid)) {
      std::printf("  width %d, o %u, D %u, shift %d\n", entry.width, entry.offset, entry.ndisp, entry.shift);
    }
    CHECK(first <= last);
    CHECK(winners);
    CHECK(refinement);
    CHECK(valid);
    CHECK(largest <= 16 * (entry.offset + entry.ndisp - 1));
    CHECK(largest <= 0x0FF0);
    tmk::RefinementReport report = tmk::check_refinement(result, nullptr);
    CHECK_EQ(report.violations, 0);
    if (entry.shift == 255) CHECK_EQ(largest, 0x0FF0);

    // The double model evaluates the same window
    tmk::DoubleResult real = tmk::run_double(config, result);
    bool real_ok = true;
    for (int y = 0; y < 16; ++y) {
      for (int x = 0; x < entry.width; ++x) {
        size_t i = result.index(x, y);
        if (x < static_cast<int>(entry.offset)) {
          real_ok = real_ok && real.winner[i] == -1 && !real.valid[i];
          continue;
        }
        if (x < first || x > last) continue;
        real_ok = real_ok && real.winner[i] == entry.shift && real.valid[i] &&
                  std::fabs(real.pre_median[i] - entry.shift) <= (entry.refined ? 0.5 : 0.0);
      }
    }
    CHECK(real_ok);
  }

  // The double model refuses a frame of another offset
  tmk::Config config = tmk::Config::for_frame(64, 16, 16);
  config.search_offset = 4;
  tmk::FrameResult result = tmk::run_source(config, shifted_source(64, 16, 6));
  config.search_offset = 5;
  bool refused = false;
  try {
    tmk::run_double(config, result);
  } catch (const tmk::ModelError&) {
    refused = true;
  }
  CHECK(refused);
}

// IR(x - d1) on whole disparities: right columns 65 to 95 outside the source
// (policy invalid), o = 32 and a true shift of 36, so k1 = 4
void test_offset_right_flags() {
  const int width = 256;
  const int height = 32;
  tmk::SourceFrame source = shifted_source(width, height, 36);
  const int nodes_x = width / 16 + 1;
  for (int m = 0; m <= height / 16; ++m) source.right_mesh[2 * (m * nodes_x + 5) + 1] = -64 * 5000;
  tmk::Config config = tmk::Config::for_frame(width, height, 16);
  config.search_offset = 32;
  config.uniqueness = 0;
  config.lr_enable = false;
  tmk::FrameResult result = tmk::run_source(config, source);
  CHECK_EQ(result.right_invalid[result.index(64, 0)], 0);
  CHECK_EQ(result.right_invalid[result.index(65, 0)], 1);
  CHECK_EQ(result.right_invalid[result.index(95, 7)], 1);
  CHECK_EQ(result.right_invalid[result.index(96, 7)], 0);
  bool rule = true;
  size_t whole_only = 0;
  size_t index_only = 0;
  for (int y = 0; y < height; ++y) {
    for (int x = 32; x < width; ++x) {
      size_t i = result.index(x, y);
      int d1 = result.winner[i];
      bool flagged = result.right_invalid[result.index(x - d1, y)] != 0;
      bool index_flagged = result.right_invalid[result.index(x - (d1 - 32), y)] != 0;
      rule = rule && (result.pre_median[i] == tmk::kInvalidDisparity) == flagged;
      whole_only += flagged && !index_flagged;
      index_only += index_flagged && !flagged;
    }
  }
  CHECK(rule);
  CHECK(whole_only > 100);
  CHECK(index_only > 100);
  CHECK(result.pre_median[result.index(110, 9)] == tmk::kInvalidDisparity);
  CHECK(result.pre_median[result.index(80, 9)] != tmk::kInvalidDisparity);
}

// The uniform gray frame with an offset. Every census code is 0, so C is 0 where
// x - d >= 0 and N elsewhere.
void test_offset_gray() {
  const int width = 64;
  const uint32_t offset = 20;
  tmk::Config config = tmk::Config::for_frame(width, 16, 16);
  config.search_offset = offset;
  std::vector<std::pair<int, int>> probes;
  for (int x = 0; x < width; ++x) probes.push_back({x, 8});
  tmk::FrameResult result = tmk::run_source(config, grey_source(width, 16, 128), probes);
  CHECK(result.ran);

  // H(x, d) is 0 exactly when d <= max(0, x - 15)
  bool zero_rule = true;
  for (const tmk::Probe& probe : result.probes) {
    for (int k = 0; k < 16; ++k) {
      int d = static_cast<int>(offset) + k;
      zero_rule = zero_rule && (probe.horizontal[k] == 0) == (d <= std::max(0, probe.x - 15));
    }
  }
  CHECK(zero_rule);

  // d1 = o wherever there is a candidate. The uniqueness test at ratio 16 fails from
  // x = o + 17 on, where C2 = H(o + 2) ties C1 at 0, and the rule on C1 = H(o) and
  // C2 = H(o + 2) decides below that.
  bool winners = true;
  bool uniqueness = true;
  bool below_rule = true;
  bool no_candidate = true;
  for (int y = 0; y < 16; ++y) {
    for (int x = 0; x < width; ++x) {
      size_t i = result.index(x, y);
      if (x < static_cast<int>(offset)) {
        no_candidate = no_candidate && result.disparity[i] == tmk::kInvalidDisparity && result.output_confidence[i] == 0;
        continue;
      }
      winners = winners && result.winner[i] == offset;
      if (x >= static_cast<int>(offset) + 17) {
        uniqueness = uniqueness && result.unique_fail[i] && result.best_cost[i] == 0 && result.second_cost[i] == 0;
      } else if (y == 8) {
        const tmk::Probe& probe = result.probes[x];
        bool has_second = x >= static_cast<int>(offset) + 2;
        bool fails = has_second && 256 * probe.horizontal[0] >= (256 - 16) * probe.horizontal[2];
        below_rule = below_rule && result.best_cost[i] == probe.horizontal[0] &&
                     result.second_exists[i] == has_second && (!has_second || result.second_cost[i] == probe.horizontal[2]) &&
                     result.unique_fail[i] == fails;
      }
    }
  }
  CHECK(winners);
  CHECK(uniqueness);
  CHECK(below_rule);
  CHECK(no_candidate);

  // The cost grows from o on below x = o + 15, so C2 > C1 there
  CHECK(result.probes[offset + 5].horizontal[2] > result.probes[offset + 5].horizontal[0]);
  CHECK(result.probes[offset + 5].horizontal[0] > 0);

  // With the test off no pixel with a candidate fails it
  config.uniqueness = 0;
  tmk::FrameResult off = tmk::run_source(config, grey_source(width, 16, 128));
  bool none_fail = true;
  for (size_t i = 0; i < off.unique_fail.size(); ++i) none_fail = none_fail && !off.unique_fail[i];
  CHECK(none_fail);

  // SGM mode: S never falls as d grows, so d1 = o too
  config.sgm_enable = true;
  tmk::FrameResult sgm = tmk::run_source(config, grey_source(width, 16, 128));
  bool sgm_winners = true;
  for (size_t i = 0; i < sgm.winner.size(); ++i) {
    sgm_winners = sgm_winners && sgm.winner[i] == (sgm.has_candidate[i] ? offset : tmk::kNoDisparity);
  }
  CHECK(sgm_winners);
}

// The shift relation. Run A is the unshifted pair at o = 0, run B the pair whose
// right view is s columns further at o = s. Right column j of B shows column j + s of
// A wherever j + s <= W - 1, so candidate k of pixel x costs the same in both runs
// when both right columns x - k and x - s - k and their census points lie inside the
// frame. With census reach rc = max |DX| that holds for every column c of the
// aggregation window [x - 15, x + 15] and every k from 0 to D - 1 exactly when
//   x - 15 - s - (D - 1) >= rc  and  x + 15 <= W - 1 - rc.
// The partner of the left-right check is right pixel x - k1, whose candidates are
// left pixels x - k1 + k at index k, so the same two bounds cover it. The pre-median
// set is therefore s + D + 14 + rc <= x <= W - 16 - rc on every row, and the median
// needs one column more on each side.
struct RelationSet {
  int first = 0;
  int last = -1;
};

RelationSet relation_set(int width, int levels, int shift, int reach, int margin) {
  RelationSet set;
  set.first = shift + levels + 14 + reach + margin;
  set.last = width - 16 - reach - margin;
  return set;
}

int census_reach(const tmk::Config& config) {
  int reach = 0;
  for (int k = 0; k < static_cast<int>(config.census_count); ++k) reach = std::max(reach, std::abs(config.census_dx[k]));
  return reach;
}

// Compares run B with run A on columns [pre.first, pre.last] before the median and
// [out.first, out.last] after it. Returns the number of pixels compared.
size_t compare_shifted(const tmk::FrameResult& a, const tmk::FrameResult& b, int shift, RelationSet pre, RelationSet out,
                       const char* name) {
  size_t compared = 0, valid = 0, refined = 0, mismatches = 0;
  for (int y = 0; y < a.height; ++y) {
    for (int x = pre.first; x <= pre.last; ++x) {
      size_t i = a.index(x, y);
      bool same = b.has_candidate[i] && a.has_candidate[i] && b.winner[i] == a.winner[i] + shift &&
                  b.refined[i] == a.refined[i] && b.refined_disparity[i] == a.refined_disparity[i] + 16 * shift &&
                  b.best_cost[i] == a.best_cost[i] && b.second_cost[i] == a.second_cost[i] &&
                  b.second_exists[i] == a.second_exists[i] && b.unique_fail[i] == a.unique_fail[i] &&
                  b.margin_fail[i] == a.margin_fail[i] && b.lr_fail[i] == a.lr_fail[i] &&
                  b.confidence[i] == a.confidence[i] && b.output_confidence[i] == a.output_confidence[i] &&
                  b.right_disparity[b.index(x - b.winner[i], y)] == a.right_disparity[a.index(x - a.winner[i], y)] + shift;
      bool a_valid = a.pre_median[i] != tmk::kInvalidDisparity;
      same = same && a_valid == (b.pre_median[i] != tmk::kInvalidDisparity) &&
             (!a_valid || b.pre_median[i] == a.pre_median[i] + 16 * shift);
      if (x >= out.first && x <= out.last) {
        bool a_out = a.disparity[i] != tmk::kInvalidDisparity;
        same = same && a_out == (b.disparity[i] != tmk::kInvalidDisparity) &&
               (!a_out || b.disparity[i] == a.disparity[i] + 16 * shift);
      }
      if (!same && mismatches < 3) std::printf("  %s s %d: pixel (%d, %d) differs\n", name, shift, x, y);
      mismatches += !same;
      valid += a_valid;
      refined += a.refined[i];
      ++compared;
    }
  }
  // Outside the set the runs may part; the count shows that the set matters
  size_t apart = 0;
  for (size_t i = 0; i < a.pre_median.size(); ++i) {
    bool a_valid = a.pre_median[i] != tmk::kInvalidDisparity;
    bool b_valid = b.pre_median[i] != tmk::kInvalidDisparity;
    apart += a_valid != b_valid || (a_valid && b.pre_median[i] != a.pre_median[i] + 16 * shift);
  }
  std::printf("  %s s %3d: columns %d to %d, %zu pixels, %zu valid, %zu refined, %zu differ; %zu of the frame apart\n",
              name, shift, pre.first, pre.last, compared, valid, refined, mismatches, apart);
  CHECK_EQ(mismatches, 0);
  CHECK(compared > 0);
  CHECK(valid > compared / 4);
  return compared;
}

void test_offset_relation_scenes() {
  const int width = 256;
  const int height = 32;
  const int levels = 32;
  const int shifts[] = {1, 16, 17, 64, 128};
  const tmk::SceneKind kinds[] = {tmk::SceneKind::kSlanted, tmk::SceneKind::kMixed, tmk::SceneKind::kSteps,
                                  tmk::SceneKind::kPeriodic, tmk::SceneKind::kMixed};
  for (size_t n = 0; n < 5; ++n) {
    const int shift = shifts[n];
    tmk::SceneParams params;
    params.width = width;
    params.height = height;
    params.levels = levels;
    params.kind = kinds[n];
    params.seed = 300 + n;
    tmk::StereoFrame plain = tmk::render_scene(params);
    params.disparity_base = shift;
    tmk::StereoFrame shifted = tmk::render_scene(params);

    // The renderer: the same left view, the right view s columns further, truth + s,
    // and occlusion wherever the match falls left of column 0
    bool left_same = plain.left_y.pixels == shifted.left_y.pixels && plain.left_uv.pixels == shifted.left_uv.pixels;
    bool right_moved = true;
    bool truth_moved = true;
    for (int y = 0; y < height; ++y) {
      for (int x = 0; x < width; ++x) {
        if (x + shift < width) right_moved = right_moved && shifted.right_y.at(x, y) == plain.right_y.at(x + shift, y);
        double truth = plain.truth(x, y);
        truth_moved = truth_moved && shifted.truth(x, y) == truth + shift &&
                      shifted.is_occluded(x, y) == (plain.is_occluded(x, y) || x - truth - shift < 0.0);
      }
    }
    CHECK(left_same);
    CHECK(right_moved);
    CHECK(truth_moved);

    tmk::Config config = tmk::Config::for_frame(width, height, levels);
    config.conf_gain = 1;
    tmk::FrameResult a = tmk::run_source(config, tmk::source_from_scene(plain));
    config.search_offset = static_cast<uint32_t>(shift);
    tmk::FrameResult b = tmk::run_source(config, tmk::source_from_scene(shifted));
    const int reach = census_reach(config);
    compare_shifted(a, b, shift, relation_set(width, levels, shift, reach, 0), relation_set(width, levels, shift, reach, 1),
                    "ASW scene");
  }
}

// In SGM mode path 0 of every pixel starts at column 0, where a cost is N in run B
// and a real cost in run A, so no pixel of a general scene has its whole support
// inside the frame in both runs. These frames make those costs N in run A as well:
// the left view is black (census code 0) on columns 0 to s + D - 2, the right view
// falls by one level a column on columns 0 to s - 1 and stays below that on s to
// s + 2, and every census point lies 1 to 3 columns to the right, so those right
// codes have all N bits set. Run B's right view is run A's moved by s columns, its
// last column repeated. Then every cost of every pixel and window index is the same
// in both runs, and the set is the pixels whose candidates are the whole window in
// both runs, x >= s + D - 1 (one more for the median).
void test_offset_relation_paths() {
  const int width = 256;
  const int height = 32;
  const int levels = 32;
  const int shifts[] = {1, 16, 17, 64, 128};
  const int dx[6] = {1, 2, 3, 1, 2, 3};
  const int dy[6] = {-3, 0, 3, 1, -2, -1};
  const uint32_t penalties[][2] = {{2, 8}, {0, 2}, {5, 40}};
  for (size_t n = 0; n < 5; ++n) {
    const int shift = shifts[n];
    tmk::SceneParams params;
    params.width = width;
    params.height = height;
    params.levels = levels;
    params.kind = n % 2 ? tmk::SceneKind::kSlanted : tmk::SceneKind::kMixed;
    params.seed = 400 + n;
    tmk::SourceFrame a_source = tmk::source_from_scene(tmk::render_scene(params));
    for (int y = 0; y < height; ++y) {
      uint8_t* left = &a_source.left_y[static_cast<size_t>(y) * width];
      uint8_t* right = &a_source.right_y[static_cast<size_t>(y) * width];
      for (int x = 0; x <= shift + levels - 2; ++x) left[x] = 0;
      for (int x = 0; x < shift; ++x) right[x] = static_cast<uint8_t>(255 - x);
      for (int x = shift; x <= shift + 2; ++x) right[x] = std::min<uint8_t>(right[x], static_cast<uint8_t>(255 - shift));
    }
    tmk::SourceFrame b_source = a_source;
    for (int y = 0; y < height; ++y) {
      for (int x = 0; x < width; ++x) {
        b_source.right_y[static_cast<size_t>(y) * width + x] =
            a_source.right_y[static_cast<size_t>(y) * width + std::min(x + shift, width - 1)];
      }
    }

    for (int mode = 0; mode < 2; ++mode) {
      tmk::Config config = tmk::Config::for_frame(width, height, levels);
      config.census_count = 6;
      for (int k = 0; k < 6; ++k) {
        config.census_dx[k] = dx[k];
        config.census_dy[k] = dy[k];
      }
      config.sgm_enable = mode == 1;
      config.sgm_p1 = penalties[n % 3][0];
      config.sgm_p2 = penalties[n % 3][1];
      config.conf_gain = 2;
      tmk::FrameResult a = tmk::run_source(config, a_source);
      config.search_offset = static_cast<uint32_t>(shift);
      tmk::FrameResult b = tmk::run_source(config, b_source);

      // The premise: the right codes of columns 0 to s - 1 have every bit set
      bool all_ones = true;
      for (int y = 0; y < height; ++y) {
        for (int x = 0; x < shift; ++x) all_ones = all_ones && a.right_code[a.index(x, y)] == 0x3F;
      }
      CHECK(all_ones);
      RelationSet pre{shift + levels - 1, width - 1};
      RelationSet out{shift + levels, width - 1};
      compare_shifted(a, b, shift, pre, out, mode ? "SGM paths" : "ASW paths");
    }
  }
}

// The accuracy table at a search offset: the scenes must carry the same disparity base
void test_offset_accuracy_table() {
  tmk::AccuracyCount count;
  count.considered = 1000;
  count.bad = 30;
  count.invalid = 200;
  auto frame_failures = [&](int base, uint32_t offset, int odd_scene, uint32_t odd_offset) {
    tmk::AccuracyTable table({"tested", "double model"});
    std::vector<tmk::SceneParams> scenes = tmk::accuracy_scenes(base);
    for (size_t k = 0; k < scenes.size(); ++k) {
      tmk::Config config = tmk::Config::for_frame(320, 240, 64);
      config.search_offset = static_cast<int>(k) == odd_scene ? odd_offset : offset;
      table.add(scenes[k], config, {count, count});
    }
    return table.check_frames().size();
  };
  CHECK_EQ(frame_failures(128, 128, -1, 0), 0);
  CHECK_EQ(frame_failures(0, 0, -1, 0), 0);
  CHECK_EQ(frame_failures(128, 0, -1, 0), 2);
  CHECK_EQ(frame_failures(0, 128, -1, 0), 2);
  CHECK_EQ(frame_failures(128, 128, 2, 64), 1);

  std::vector<tmk::SceneParams> shifted = tmk::accuracy_scenes(128);
  CHECK_EQ(shifted[1].disparity_base, 128);
  CHECK(!tmk::same_scene(shifted[1], tmk::accuracy_scenes()[1]));
  tmk::Config config = tmk::Config::for_frame(320, 240, 64);
  config.search_offset = 128;
  CHECK(tmk::at_reset_settings(config));
  tmk::AccuracyTable table({"tested", "double model"});
  for (const tmk::SceneParams& params : shifted) table.add(params, config, {count, count});
  CHECK_EQ(table.offset(), 128);
  CHECK(table.check(0).empty());
  count.bad = 61;
  tmk::AccuracyTable missed({"tested", "double model"});
  for (const tmk::SceneParams& params : shifted) missed.add(params, config, {count, count});
  CHECK(missed.check_frames().empty());
  CHECK_EQ(missed.check_limits(0).size(), 1);
}

// Speed of a 1280x96 frame at 128 levels
// We time the process's CPU time rather than the wall clock, because CI shares the
// machine with layout runs and the wall-clock figure grows with their load.
void test_speed() {
  tmk::SceneParams params;
  params.width = 1280;
  params.height = 96;
  params.levels = 128;
  params.supersample = 1;
  tmk::StereoFrame scene = tmk::render_scene(params);
  tmk::Config config = tmk::Config::for_frame(1280, 96, 128);
  std::clock_t start = std::clock();
  tmk::FrameResult result = tmk::run_source(config, tmk::source_from_scene(scene));
  std::clock_t end = std::clock();
  CHECK(start != std::clock_t(-1) && end != std::clock_t(-1));
  double seconds = double(end - start) / CLOCKS_PER_SEC;
  std::printf("  1280x96 at 128 levels: %.2f s of CPU time\n", seconds);
  CHECK(result.ran);
  CHECK(seconds < 20.0);
}

}  // namespace

int main() {
  const std::pair<const char*, void (*)()> tests[] = {
      {"config_reset", test_config_reset},
      {"config_checks", test_config_checks},
      {"config_rejected_frame", test_config_rejected_frame},
      {"mesh_position", test_mesh_position},
      {"bilinear", test_bilinear},
      {"rectify_frame", test_rectify_frame},
      {"chroma_odd_position", test_chroma_odd_position},
      {"extreme_mesh", test_extreme_mesh},
      {"census", test_census},
      {"grey_frame", test_grey_frame},
      {"bounds_reached", test_bounds_reached},
      {"weights", test_weights},
      {"selection", test_selection},
      {"margin", test_margin},
      {"margin_frame", test_margin_frame},
      {"right_view", test_right_view},
      {"median", test_median},
      {"shifted_texture", test_shifted_texture},
      {"naive_random", test_naive_random},
      {"sgm_hand_frame", test_sgm_hand_frame},
      {"sgm_path_starts", test_sgm_path_starts},
      {"sgm_disparity_ends", test_sgm_disparity_ends},
      {"sgm_penalties", test_sgm_penalties},
      {"sgm_left_decomposition", test_sgm_left_decomposition},
      {"sgm_random_bounds", test_sgm_random_bounds},
      {"sgm_frame", test_sgm_frame},
      {"sgm_selection", test_sgm_selection},
      {"memory_round_trip", test_memory_round_trip},
      {"renderer", test_renderer},
      {"accuracy_count", test_accuracy_count},
      {"accuracy_checks", test_accuracy_checks},
      {"offset_checks", test_offset_checks},
      {"naive_offset", test_naive_offset},
      {"offset_no_candidate", test_offset_no_candidate},
      {"offset_selection", test_offset_selection},
      {"offset_refinement", test_offset_refinement},
      {"offset_right_flags", test_offset_right_flags},
      {"offset_gray", test_offset_gray},
      {"offset_relation_scenes", test_offset_relation_scenes},
      {"offset_relation_paths", test_offset_relation_paths},
      {"offset_accuracy_table", test_offset_accuracy_table},
      {"speed", test_speed},
  };
  for (const auto& test : tests) {
    current = test.first;
    int failed_before = failed;
    try {
      test.second();
    } catch (const std::exception& error) {
      ++failed;
      std::printf("FAIL %s: exception %s\n", test.first, error.what());
    }
    std::printf("%s %s\n", failed == failed_before ? "ok  " : "FAIL", test.first);
  }
  std::printf("model-test: %d passed, %d failed\n", passed, failed);
  return failed == 0 ? 0 : 1;
}
