// Reference model access for tb_sgm: one frame of costs in, the path sum S out

#include <cstdint>
#include <cstdio>
#include <exception>
#include <vector>

#include "tmk_model.h"

namespace {

int frame_width = 0;
int frame_height = 0;
int frame_levels = 0;
std::vector<uint8_t> frame_cost;
std::vector<uint16_t> frame_sum;

}  // namespace

extern "C" void tb_sgm_model_frame(int width, int height, int levels) {
  frame_width = width;
  frame_height = height;
  frame_levels = levels;
  frame_cost.assign(static_cast<size_t>(width) * height * levels, 0);
  frame_sum.clear();
}

extern "C" void tb_sgm_model_cost(int index, int cost) {
  frame_cost.at(static_cast<size_t>(index)) = static_cast<uint8_t>(cost);
}

// Zero when the model formed S, one when it refused the frame
extern "C" int tb_sgm_model_solve(int p1, int p2) {
  try {
    tmk::sgm_path_sum(frame_cost, frame_width, frame_height, frame_levels, p1, p2, frame_sum);
  } catch (const std::exception& error) {
    std::fprintf(stderr, "tb_sgm: reference model: %s\n", error.what());
    frame_sum.assign(frame_cost.size(), 0);
    return 1;
  }
  return 0;
}

extern "C" int tb_sgm_model_sum(int index) {
  return frame_sum.at(static_cast<size_t>(index));
}
