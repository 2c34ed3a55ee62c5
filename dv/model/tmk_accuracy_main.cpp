// tmk_accuracy: the accuracy target on the fixed-point and double models
#include <cmath>
#include <cstdio>
#include <cstring>
#include <limits>

#include "tmk_model.h"

namespace {

tmk::Config config_for(const tmk::SceneParams& params) {
  return tmk::Config::for_frame(static_cast<uint32_t>(params.width), static_cast<uint32_t>(params.height),
                                static_cast<uint32_t>(params.levels));
}

double percent(size_t part, size_t whole) { return whole ? 100.0 * static_cast<double>(part) / whole : 0.0; }

// Where the two models part. Each variant keeps the fixed-point sums and
// replaces one rounded step by its exact form: the right view on H / Wt, or the
// parabola offset without rounding.
void print_parts() {
  std::printf("%-10s %8s %8s %9s %9s %9s %9s %9s\n", "scene", "winners", "winners", "raw off", "raw off", "bad",
              "exact Hn", "exact");
  std::printf("%-10s %8s %8s %9s %9s %9s %9s %9s\n", "", "equal", ">1 apart", "fixed", "double", "fixed", "bad",
              "offset bad");
  const double nan = std::numeric_limits<double>::quiet_NaN();
  for (const tmk::SceneParams& params : tmk::accuracy_scenes()) {
    tmk::Config config = config_for(params);
    tmk::StereoFrame scene = tmk::render_scene(params);
    const int width = params.width;
    const int height = params.height;
    const int levels = params.levels;
    std::vector<std::pair<int, int>> every_pixel;
    for (int y = 0; y < height; ++y) {
      for (int x = 0; x < width; ++x) every_pixel.push_back({x, y});
    }
    tmk::FrameResult fixed = tmk::run_source(config, tmk::source_from_scene(scene), every_pixel);
    tmk::DoubleResult real = tmk::run_double(config, fixed);

    // Right view on exactly normalized sums
    std::vector<uint16_t> exact_right(fixed.pre_median.size(), tmk::kInvalidDisparity);
    for (int y = 0; y < height; ++y) {
      std::vector<int> right(static_cast<size_t>(width));
      for (int xr = 0; xr < width; ++xr) {
        int top = std::min(levels - 1, width - 1 - xr);
        double best_cost = 0.0;
        for (int d = 0; d <= top; ++d) {
          size_t k = fixed.index(xr + d, y);
          double total = fixed.total_weight[k];
          double cost = total > 0.0 ? static_cast<double>(fixed.probes[k].horizontal[d]) / total : 0.0;
          if (d == 0 || cost < best_cost) {
            right[xr] = d;
            best_cost = cost;
          }
        }
      }
      for (int x = 0; x < width; ++x) {
        size_t i = fixed.index(x, y);
        int d1 = fixed.winner[i];
        bool lr_fail = config.lr_enable && static_cast<uint32_t>(std::abs(d1 - right[x - d1])) > config.lr_threshold;
        bool invalid = fixed.unique_fail[i] || fixed.left_invalid[i] || fixed.right_invalid[fixed.index(x - d1, y)] ||
                       lr_fail;
        if (!invalid) exact_right[i] = fixed.refined_disparity[i];
      }
    }
    std::vector<uint16_t> exact_right_out;
    tmk::median_filter(exact_right, width, height, exact_right_out);

    // Parabola offset without rounding
    std::vector<double> exact_offset(fixed.pre_median.size(), nan);
    std::vector<double> exact_offset_out(fixed.pre_median.size(), nan);
    for (size_t i = 0; i < exact_offset.size(); ++i) {
      if (fixed.pre_median[i] == tmk::kInvalidDisparity) continue;
      int d1 = fixed.winner[i];
      double value = d1;
      if (fixed.refined[i]) {
        const std::vector<uint64_t>& h = fixed.probes[i].horizontal;
        double minus = static_cast<double>(h[d1 - 1]);
        double plus = static_cast<double>(h[d1 + 1]);
        value += (minus - plus) / (2.0 * (minus + plus - 2.0 * static_cast<double>(h[d1])));
      }
      exact_offset[i] = value;
    }
    for (int y = 0; y < height; ++y) {
      for (int x = 0; x < width; ++x) {
        size_t i = fixed.index(x, y);
        if (std::isnan(exact_offset[i])) continue;
        exact_offset_out[i] =
            tmk::median_window(exact_offset, width, height, x, y, [](double value) { return !std::isnan(value); });
      }
    }

    size_t considered = 0, equal = 0, apart = 0, raw_fixed = 0, raw_real = 0;
    for (int y = 0; y < height; ++y) {
      for (int x = 0; x < width; ++x) {
        if (scene.is_occluded(x, y)) continue;
        size_t i = fixed.index(x, y);
        double truth = scene.truth(x, y);
        ++considered;
        equal += fixed.winner[i] == real.winner[i];
        apart += std::abs(fixed.winner[i] - real.winner[i]) > 1;
        raw_fixed += std::fabs(fixed.winner[i] - truth) > 1.0;
        raw_real += std::fabs(real.winner[i] - truth) > 1.0;
      }
    }
    std::printf("%-10s %8.2f %8.2f %9.2f %9.2f %9.2f %9.2f %9.2f\n", tmk::scene_kind_name(params.kind),
                percent(equal, considered), percent(apart, considered), percent(raw_fixed, considered),
                percent(raw_real, considered), tmk::count_accuracy(scene, fixed.disparity.data()).bad_percent(),
                tmk::count_accuracy(scene, exact_right_out.data()).bad_percent(),
                tmk::count_accuracy(scene, exact_offset_out).bad_percent());
  }
  std::printf("Percent of the non-occluded pixels. raw off: the integer winner more than one level off.\n");
}

// Ratios of the uniqueness sweep, fixed once so that runs compare
constexpr uint32_t kTuningRatios[] = {0, 1, 2, 4, 8, 12, 16, 24, 32, 48, 64, 96, 128};

bool within_bad_limit(const tmk::AccuracyCount& count) {
  long double limit = static_cast<long double>(tmk::kAccuracyBadLimit) * count.considered;
  return static_cast<long double>(count.bad) * 100 <= limit;
}

// Sweeps UNIQUENESS over the tuning scene set with every other register at its
// reset value, and picks the lowest ratio whose pooled bad rate meets the limit.
// The accuracy scene set is read only to prove that the two sets are apart.
int run_tuning() {
  std::vector<std::string> overlap = tmk::tuning_scenes_in_accuracy_set();
  for (const std::string& name : overlap) {
    std::fprintf(stderr, "tmk_accuracy: tuning scene %s is in the accuracy scene set\n", name.c_str());
  }
  if (!overlap.empty()) return 1;

  std::vector<tmk::TuningScene> scenes = tmk::tuning_scenes();
  std::vector<tmk::StereoFrame> frames;
  for (const tmk::TuningScene& scene : scenes) frames.push_back(tmk::render_scene(scene.params));
  const tmk::SceneKind kinds[] = {tmk::SceneKind::kSlanted, tmk::SceneKind::kSteps, tmk::SceneKind::kPeriodic,
                                  tmk::SceneKind::kFlat};

  std::printf("tuning scene set:");
  for (const tmk::TuningScene& scene : scenes) {
    std::printf(" %s (seed %llu)", scene.name.c_str(), static_cast<unsigned long long>(scene.params.seed));
  }
  std::printf("\nfixed-point model, every register but UNIQUENESS at its reset value\n\n");
  std::printf("%5s | %6s %7s %6s", "", "pooled", "", "");
  for (tmk::SceneKind kind : kinds) std::printf(" | %-14s", tmk::scene_kind_name(kind));
  std::printf("\n%5s | %6s %7s %6s", "ratio", "bad", "invalid", "strict");
  for (size_t k = 0; k < 4; ++k) std::printf(" | %6s %7s", "bad", "invalid");
  std::printf("\n");

  std::vector<tmk::AccuracyCount> pooled;
  for (uint32_t ratio : kTuningRatios) {
    tmk::AccuracyCount total;
    tmk::AccuracyCount by_kind[4];
    for (size_t s = 0; s < scenes.size(); ++s) {
      tmk::Config config = config_for(scenes[s].params);
      config.uniqueness = ratio;
      tmk::Config others = config;
      others.uniqueness = tmk::Config().uniqueness;
      if (!tmk::at_reset_settings(others)) {
        std::fprintf(stderr, "tmk_accuracy: a register other than UNIQUENESS left its reset value\n");
        return 1;
      }
      tmk::FrameResult fixed = tmk::run_source(config, tmk::source_from_scene(frames[s]));
      if (!fixed.ran) {
        std::fprintf(stderr, "tmk_accuracy: configuration rejected, errors 0x%x\n", fixed.config_errors);
        return 1;
      }
      tmk::AccuracyCount count = tmk::count_accuracy(frames[s], fixed.disparity.data());
      total.add(count);
      for (size_t k = 0; k < 4; ++k) {
        if (scenes[s].params.kind == kinds[k]) by_kind[k].add(count);
      }
    }
    if (total.considered == 0) {
      std::fprintf(stderr, "tmk_accuracy: no non-occluded pixel in the tuning scene set\n");
      return 1;
    }
    std::printf("%5u | %6.2f %7.2f %6.2f", ratio, total.bad_percent(), total.invalid_percent(),
                total.strict_percent());
    for (const tmk::AccuracyCount& count : by_kind) {
      std::printf(" | %6.2f %7.2f", count.bad_percent(), count.invalid_percent());
    }
    std::printf("\n");
    std::fflush(stdout);
    pooled.push_back(total);
  }
  std::printf("Percent of the non-occluded pixels, pooled over the scenes of the set or of one kind.\n\n");

  size_t chosen = pooled.size();
  size_t lowest_bad = 0;
  for (size_t k = 0; k < pooled.size(); ++k) {
    if (chosen == pooled.size() && within_bad_limit(pooled[k])) chosen = k;
    if (pooled[k].bad * pooled[lowest_bad].considered < pooled[lowest_bad].bad * pooled[k].considered) lowest_bad = k;
  }
  if (chosen == pooled.size()) {
    std::printf("no ratio meets the %.0f%% limit on the tuning scene set, the lowest bad rate is %.2f%% at ratio %u\n",
                tmk::kAccuracyBadLimit, pooled[lowest_bad].bad_percent(), kTuningRatios[lowest_bad]);
    return 0;
  }
  std::printf("chosen UNIQUENESS: %u, the lowest ratio whose pooled bad rate (%.2f%%) meets the %.0f%% limit\n",
              kTuningRatios[chosen], pooled[chosen].bad_percent(), tmk::kAccuracyBadLimit);

  // Margins to the double model at the chosen ratio, for information
  tmk::AccuracyCount fixed_total;
  tmk::AccuracyCount real_total;
  for (size_t s = 0; s < scenes.size(); ++s) {
    tmk::Config config = config_for(scenes[s].params);
    config.uniqueness = kTuningRatios[chosen];
    tmk::FrameResult fixed = tmk::run_source(config, tmk::source_from_scene(frames[s]));
    tmk::DoubleResult real = tmk::run_double(config, fixed);
    fixed_total.add(tmk::count_accuracy(frames[s], fixed.disparity.data()));
    real_total.add(tmk::count_accuracy(frames[s], real.disparity));
  }
  std::printf("double model at ratio %u: %.2f%% bad, %.2f%% invalid, %.2f%% strict "
              "(fixed point %+.2f and %+.2f points)\n",
              kTuningRatios[chosen], real_total.bad_percent(), real_total.invalid_percent(),
              real_total.strict_percent(), fixed_total.bad_percent() - real_total.bad_percent(),
              fixed_total.invalid_percent() - real_total.invalid_percent());
  return 0;
}

}  // namespace

int main(int argc, char** argv) {
  bool parts = argc == 2 && !std::strcmp(argv[1], "--parts");
  bool tuning = argc == 2 && !std::strcmp(argv[1], "--tuning");
  if (argc > 2 || (argc == 2 && !parts && !tuning)) {
    std::fprintf(stderr, "usage: tmk_accuracy [--parts | --tuning]\n");
    return 2;
  }
  if (parts) {
    print_parts();
    return 0;
  }
  if (tuning) return run_tuning();

  tmk::AccuracyTable table({"fixed-point model", "double model"});
  for (const tmk::SceneParams& params : tmk::accuracy_scenes()) {
    tmk::Config config = config_for(params);
    tmk::StereoFrame scene = tmk::render_scene(params);
    tmk::FrameResult fixed = tmk::run_source(config, tmk::source_from_scene(scene));
    if (!fixed.ran) {
      std::fprintf(stderr, "tmk_accuracy: configuration rejected, errors 0x%x\n", fixed.config_errors);
      return 1;
    }
    tmk::DoubleResult real = tmk::run_double(config, fixed);
    table.add(params, config,
              {tmk::count_accuracy(scene, fixed.disparity.data()), tmk::count_accuracy(scene, real.disparity)});
  }

  std::printf("accuracy scene set, reset configuration\n");
  table.print();
  std::vector<std::string> failures = table.check(0);
  for (const std::string& failure : failures) std::printf("MISSED %s\n", failure.c_str());
  std::printf("accuracy target: %s\n", failures.empty() ? "met" : "missed");
  return failures.empty() ? 0 : 1;
}
