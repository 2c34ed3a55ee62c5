// Double-precision model with unquantized exponential weights
#include <algorithm>
#include <cmath>
#include <cstdlib>
#include <limits>

#include "tmk_model.h"

namespace tmk {

// 64 at distance 0, halving every five distance steps, with no cut-off
double exponential_weight(const Config& config, int yuv_distance) {
  double distance = std::ldexp(static_cast<double>(yuv_distance), -static_cast<int>(config.weight_shift));
  return 64.0 * std::exp(-distance * std::log(2.0) / 5.0);
}

DoubleResult run_double(const Config& config, const FrameResult& fixed) {
  DoubleResult out;
  if (config.sgm_enable || fixed.sgm) throw ModelError("the double model has no SGM mode");
  if (!fixed.ran) return out;
  const int width = fixed.width;
  const int height = fixed.height;
  const int levels = fixed.ndisp;
  const int offset = static_cast<int>(config.search_offset);
  if (offset != fixed.offset) throw ModelError("the double model runs at another offset than the fixed-point frame");
  const size_t pixels = static_cast<size_t>(width) * height;
  const double nan = std::numeric_limits<double>::quiet_NaN();
  out.width = width;
  out.height = height;
  out.winner.assign(pixels, -1);
  out.valid.assign(pixels, 0);
  out.disparity.assign(pixels, nan);
  out.pre_median.assign(pixels, nan);

  // Distances below 766 cover every YUV pair, so the weights come from one table
  std::vector<double> weight(766);
  for (size_t k = 0; k < weight.size(); ++k) weight[k] = exponential_weight(config, static_cast<int>(k));

  std::vector<double> vertical(static_cast<size_t>(width) * levels);
  std::vector<double> horizontal(static_cast<size_t>(width) * levels);
  std::vector<double> column_weight(static_cast<size_t>(width));
  std::vector<double> total_weight(static_cast<size_t>(width));
  std::vector<uint8_t> unique_fail(static_cast<size_t>(width));
  std::vector<uint8_t> margin_fail(static_cast<size_t>(width));
  std::vector<int> right_disparity(static_cast<size_t>(width));
  std::vector<double> refined(static_cast<size_t>(width));

  for (int y = 0; y < height; ++y) {
    // Vertical pass
    std::fill(vertical.begin(), vertical.end(), 0.0);
    std::fill(column_weight.begin(), column_weight.end(), 0.0);
    std::fill(total_weight.begin(), total_weight.end(), 0.0);
    for (int j = -kWindowRadius; j <= kWindowRadius; ++j) {
      int row = y + j;
      if (row < 0 || row >= height) continue;
      for (int x = 0; x < width; ++x) {
        double w = weight[yuv_distance(fixed, fixed.index(x, y), fixed.index(x, row))];
        column_weight[x] += w;
        uint32_t code = fixed.left_code[fixed.index(x, row)];
        double* sums = &vertical[static_cast<size_t>(x) * levels];
        for (int k = 0; k < levels; ++k) {
          int right_x = x - offset - k;
          int cost = static_cast<int>(config.census_count);
          if (right_x >= 0) cost = __builtin_popcount(code ^ fixed.right_code[fixed.index(right_x, row)]);
          sums[k] += w * cost;
        }
      }
    }

    // Horizontal pass
    std::fill(horizontal.begin(), horizontal.end(), 0.0);
    for (int x = 0; x < width; ++x) {
      double* sums = &horizontal[static_cast<size_t>(x) * levels];
      for (int i = -kWindowRadius; i <= kWindowRadius; ++i) {
        int column = x + i;
        if (column < 0 || column >= width) continue;
        double w = weight[yuv_distance(fixed, fixed.index(x, y), fixed.index(column, y))];
        total_weight[x] += w * column_weight[column];
        const double* source_sums = &vertical[static_cast<size_t>(column) * levels];
        for (int d = 0; d < levels; ++d) sums[d] += w * source_sums[d];
      }
    }

    // Winner, uniqueness, margin and refinement over window indices k, disparity o + k
    for (int x = 0; x < width; ++x) {
      const double* h = &horizontal[static_cast<size_t>(x) * levels];
      int kmax = std::min(levels - 1, x - offset);
      if (kmax < 0) continue;
      int best = 0;
      for (int k = 1; k <= kmax; ++k) {
        if (h[k] < h[best]) best = k;
      }
      bool has_second = false;
      double c2 = 0.0;
      for (int k = 0; k <= kmax; ++k) {
        if (std::abs(k - best) < 2) continue;
        if (!has_second || h[k] < c2) c2 = h[k];
        has_second = true;
      }
      double c1 = h[best];
      unique_fail[x] = config.uniqueness != 0 && has_second && 256.0 * c1 >= (256.0 - config.uniqueness) * c2;
      // Margin test on this model's own total weight
      margin_fail[x] = has_second && 512.0 * (c2 - c1) < config.margin_floor * total_weight[x];
      double value = offset + best;
      if (config.refine_enable && best > 0 && best < kmax) {
        double den = h[best - 1] + h[best + 1] - 2.0 * c1;
        value += (h[best - 1] - h[best + 1]) / (2.0 * den);
      }
      refined[x] = value;
      out.winner[fixed.index(x, y)] = offset + best;
    }

    // Right view over left pixels xr + o + k. Right pixels past W - 1 - o have none.
    for (int xr = 0; xr < width; ++xr) {
      int top = std::min(levels - 1, width - 1 - offset - xr);
      right_disparity[xr] = -1;
      if (top < 0) continue;
      int best = 0;
      // Exact normalization by the total weight of each left pixel
      double best_cost = horizontal[static_cast<size_t>(xr + offset) * levels] / total_weight[xr + offset];
      for (int k = 1; k <= top; ++k) {
        double cost = horizontal[static_cast<size_t>(xr + offset + k) * levels + k] / total_weight[xr + offset + k];
        if (cost < best_cost) {
          best = k;
          best_cost = cost;
        }
      }
      right_disparity[xr] = offset + best;
    }

    for (int x = 0; x < width; ++x) {
      size_t i = fixed.index(x, y);
      int d1 = out.winner[i];
      if (d1 < 0) continue;
      size_t matched = fixed.index(x - d1, y);
      bool lr_fail = config.lr_enable && static_cast<uint32_t>(std::abs(d1 - right_disparity[x - d1])) > config.lr_threshold;
      bool invalid = unique_fail[x] || margin_fail[x] || fixed.left_invalid[i] || fixed.right_invalid[matched] || lr_fail;
      if (!invalid) out.pre_median[i] = refined[x];
    }
  }

  // Median with the same even-count rule
  for (int y = 0; y < height; ++y) {
    for (int x = 0; x < width; ++x) {
      size_t centre = fixed.index(x, y);
      if (std::isnan(out.pre_median[centre])) continue;
      out.valid[centre] = 1;
      if (!config.median_enable) {
        out.disparity[centre] = out.pre_median[centre];
        continue;
      }
      out.disparity[centre] =
          median_window(out.pre_median, width, height, x, y, [](double value) { return !std::isnan(value); });
    }
  }
  return out;
}

}  // namespace tmk
