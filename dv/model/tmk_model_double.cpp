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
  const size_t pixels = static_cast<size_t>(width) * height;
  const double nan = std::numeric_limits<double>::quiet_NaN();
  out.width = width;
  out.height = height;
  out.winner.assign(pixels, 0);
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
        for (int d = 0; d < levels; ++d) {
          int cost = static_cast<int>(config.census_count);
          if (x - d >= 0) cost = __builtin_popcount(code ^ fixed.right_code[fixed.index(x - d, row)]);
          sums[d] += w * cost;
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

    // Winner, uniqueness, margin and refinement
    for (int x = 0; x < width; ++x) {
      const double* h = &horizontal[static_cast<size_t>(x) * levels];
      int dmax = std::min(levels - 1, x);
      int best = 0;
      for (int d = 1; d <= dmax; ++d) {
        if (h[d] < h[best]) best = d;
      }
      bool has_second = false;
      double c2 = 0.0;
      for (int d = 0; d <= dmax; ++d) {
        if (std::abs(d - best) < 2) continue;
        if (!has_second || h[d] < c2) c2 = h[d];
        has_second = true;
      }
      double c1 = h[best];
      unique_fail[x] = config.uniqueness != 0 && has_second && 256.0 * c1 >= (256.0 - config.uniqueness) * c2;
      // Margin test on this model's own total weight
      margin_fail[x] = has_second && 512.0 * (c2 - c1) < config.margin_floor * total_weight[x];
      double value = best;
      if (config.refine_enable && best > 0 && best < dmax) {
        double den = h[best - 1] + h[best + 1] - 2.0 * c1;
        value += (h[best - 1] - h[best + 1]) / (2.0 * den);
      }
      refined[x] = value;
      out.winner[fixed.index(x, y)] = best;
    }

    // Right view
    for (int xr = 0; xr < width; ++xr) {
      int top = std::min(levels - 1, width - 1 - xr);
      int best = 0;
      // Exact normalization by the total weight of each left pixel
      double best_cost = horizontal[static_cast<size_t>(xr) * levels] / total_weight[xr];
      for (int d = 1; d <= top; ++d) {
        double cost = horizontal[static_cast<size_t>(xr + d) * levels + d] / total_weight[xr + d];
        if (cost < best_cost) {
          best = d;
          best_cost = cost;
        }
      }
      right_disparity[xr] = best;
    }

    for (int x = 0; x < width; ++x) {
      size_t i = fixed.index(x, y);
      int d1 = out.winner[i];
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
