// Reference model access for tb_sel in SGM mode: path sums, selection and right view

#include <algorithm>
#include <cstdint>
#include <cstdio>
#include <exception>
#include <vector>

#include "tmk_model.h"

namespace {

int frame_width = 0;
int frame_height = 0;
int frame_levels = 0;
int frame_offset = 0;
std::vector<uint8_t> frame_cost;
std::vector<uint16_t> frame_sum;
int right_row = -1;
std::vector<uint16_t> right_disparity;

size_t pixel_base(int x, int y) { return (static_cast<size_t>(y) * frame_width + x) * frame_levels; }

}  // namespace

// Costs and sums are held by window index k, disparity offset + k
extern "C" void tb_sel_model_frame(int width, int height, int levels, int offset) {
  frame_width = width;
  frame_height = height;
  frame_levels = levels;
  frame_offset = offset;
  frame_cost.assign(static_cast<size_t>(width) * height * levels, 0);
  frame_sum.assign(frame_cost.size(), 0);
  right_row = -1;
}

extern "C" int tb_sel_model_total_weight() { return static_cast<int>(tmk::kSgmTotalWeight); }

extern "C" void tb_sel_model_cost(int index, int cost) {
  frame_cost.at(static_cast<size_t>(index)) = static_cast<uint8_t>(cost);
}

// Zero when the model formed S from the costs, one when it refused them
extern "C" int tb_sel_model_paths(int p1, int p2) {
  try {
    tmk::sgm_path_sum(frame_cost, frame_width, frame_height, frame_levels, p1, p2, frame_sum);
  } catch (const std::exception& error) {
    std::fprintf(stderr, "tb_sel: reference model: %s\n", error.what());
    frame_sum.assign(frame_cost.size(), 0);
    return 1;
  }
  right_row = -1;
  return 0;
}

extern "C" int tb_sel_model_sum(int index) { return frame_sum.at(static_cast<size_t>(index)); }

// The testbench may replace S of a pixel by a pattern of its own
extern "C" void tb_sel_model_set_sum(int index, int value) {
  frame_sum.at(static_cast<size_t>(index)) = static_cast<uint16_t>(value);
  right_row = -1;
}

// Left result of pixel (x, y) on S with the total weight of SGM mode. Zero when
// the model selected, one when it refused the sums. A pixel without a candidate
// gives has_candidate 0 and the model's disparity and winner for it.
extern "C" int tb_sel_model_left(int x, int y, int ratio, int floor, int refine, int gain, int* disparity,
                                 int* winner, int* confidence, int* unique_fail, int* margin_fail,
                                 int* has_second, int* best, int* second, int* has_candidate) {
  tmk::Config config;
  config.sgm_enable = true;
  config.search_offset = static_cast<uint32_t>(frame_offset);
  config.uniqueness = static_cast<uint32_t>(ratio);
  config.margin_floor = static_cast<uint32_t>(floor);
  config.refine_enable = refine != 0;
  config.conf_gain = static_cast<uint32_t>(gain);
  std::vector<uint64_t> sums(frame_levels);
  const size_t base = pixel_base(x, y);
  for (int d = 0; d < frame_levels; ++d) sums[d] = frame_sum.at(base + d);
  const int kmax = std::min(frame_levels - 1, x - frame_offset);
  try {
    tmk::Selection selection = tmk::select_disparity(config, sums.data(), kmax, tmk::kSgmTotalWeight);
    *has_candidate = selection.has_candidate;
    *disparity = selection.disparity;
    *winner = selection.winner;
    *confidence = selection.confidence;
    *unique_fail = selection.unique_fail;
    *margin_fail = selection.margin_fail;
    *has_second = selection.has_second;
    *best = static_cast<int>(selection.best);
    *second = static_cast<int>(selection.second);
  } catch (const std::exception& error) {
    std::fprintf(stderr, "tb_sel: reference model at (%d, %d): %s\n", x, y, error.what());
    return 1;
  }
  return 0;
}

// Right disparity of right pixel (xr, y), normalized by the total weight of SGM
// mode, or the model's kNoDisparity for a right pixel that no left pixel reaches
extern "C" int tb_sel_model_right(int xr, int y) {
  if (right_row != y) {
    std::vector<uint64_t> normalized(static_cast<size_t>(frame_width) * frame_levels);
    for (int x = 0; x < frame_width; ++x) {
      const size_t base = pixel_base(x, y);
      for (int d = 0; d < frame_levels; ++d) {
        normalized[static_cast<size_t>(x) * frame_levels + d] =
            tmk::normalize_cost(frame_sum.at(base + d), tmk::kSgmTotalWeight);
      }
    }
    right_disparity.assign(frame_width, 0);
    tmk::right_view(normalized.data(), frame_width, frame_levels, right_disparity.data(), frame_offset);
    right_row = y;
  }
  return right_disparity.at(static_cast<size_t>(xr));
}
