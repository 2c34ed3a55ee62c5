// tmk_accuracy: the accuracy target on the fixed-point and double models
#include <cmath>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <limits>
#include <string>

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
        bool invalid = fixed.unique_fail[i] || fixed.margin_fail[i] || fixed.left_invalid[i] ||
                       fixed.right_invalid[fixed.index(x - d1, y)] || lr_fail;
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

// Grid of the UNIQUENESS sweep, fixed before the first run so that runs compare.
// Every ratio is nonzero, so a tie between C1 and C2 fails at each of them. The
// larger floors are only taken when no setting of the grid qualifies.
constexpr uint32_t kTuningRatios[] = {1, 2, 4, 8, 16, 32};
constexpr uint32_t kTuningFloors[] = {0, 2, 4, 8, 12, 16, 24, 32, 48, 64};
constexpr uint32_t kTuningExtraFloors[] = {96, 128, 160, 192, 224, 255};

bool within_bad_limit(const tmk::AccuracyCount& count) {
  long double limit = static_cast<long double>(tmk::kAccuracyBadLimit) * count.considered;
  return static_cast<long double>(count.bad) * 100 <= limit;
}

struct TuningSetting {
  uint32_t ratio = 0;
  uint32_t floor = 0;
  bool extra = false;
  tmk::AccuracyCount pooled;
  tmk::AccuracyCount by_kind[4];
  tmk::AccuracyCount by_group[tmk::kTuningScenesPerKind];

  const tmk::AccuracyCount& worst_group() const {
    const tmk::AccuracyCount* worst = &by_group[0];
    for (const tmk::AccuracyCount& group : by_group) {
      if (group.bad * worst->considered > worst->bad * group.considered) worst = &group;
    }
    return *worst;
  }

  bool qualifies() const {
    for (const tmk::AccuracyCount& group : by_group) {
      if (!within_bad_limit(group)) return false;
    }
    return within_bad_limit(pooled);
  }
};

tmk::Config tuning_config(const tmk::SceneParams& params, uint32_t ratio, uint32_t floor) {
  tmk::Config config = config_for(params);
  config.uniqueness = ratio;
  config.margin_floor = floor;
  return config;
}

void print_tuning_table(const std::vector<TuningSetting>& settings, bool extra) {
  const char* kinds[] = {"slanted", "steps", "periodic", "flat"};
  std::printf("%5s %5s | %6s | %6s %7s %6s", "", "", "worst", "pooled", "", "");
  for (const char* kind : kinds) std::printf(" | %-14s", kind);
  std::printf("\n%5s %5s | %6s | %6s %7s %6s", "ratio", "floor", "group", "bad", "invalid", "strict");
  for (size_t k = 0; k < 4; ++k) std::printf(" | %6s %7s", "bad", "invalid");
  std::printf("\n");
  for (const TuningSetting& setting : settings) {
    if (setting.extra != extra) continue;
    std::printf("%5u %5u | %6.2f | %6.2f %7.2f %6.2f", setting.ratio, setting.floor,
                setting.worst_group().bad_percent(), setting.pooled.bad_percent(), setting.pooled.invalid_percent(),
                setting.pooled.strict_percent());
    for (const tmk::AccuracyCount& count : setting.by_kind) {
      std::printf(" | %6.2f %7.2f", count.bad_percent(), count.invalid_percent());
    }
    std::printf("%s\n", setting.qualifies() ? "" : "  above limit");
  }
  std::printf("Percent of the non-occluded pixels, pooled over the scenes of the set, of one group or of one "
              "kind. worst group: the highest bad rate of the %d groups.\n\n",
              tmk::kTuningScenesPerKind);
}

// Lowest pooled invalid share among the qualifying settings of one grid, ties to
// the lower ratio and then the lower floor, which is the order of the grid
size_t choose_setting(const std::vector<TuningSetting>& settings, bool extra) {
  size_t chosen = settings.size();
  for (size_t k = 0; k < settings.size(); ++k) {
    if (settings[k].extra != extra || !settings[k].qualifies()) continue;
    if (chosen == settings.size() || settings[k].pooled.invalid < settings[chosen].pooled.invalid) chosen = k;
  }
  return chosen;
}

// Sweeps the RATIO and FLOOR fields of UNIQUENESS over the tuning scene set with
// every other register at its reset value, and applies the rule of the test
// plan: a setting qualifies when its bad rate meets the limit in every group of
// scenes, and the qualifying setting with the lowest pooled invalid share is
// chosen. Each frame runs once, and finish_frame applies every setting to it.
// The accuracy scene set is read only to prove that the two sets are apart.
int run_tuning() {
  std::vector<std::string> overlap = tmk::tuning_scenes_in_accuracy_set();
  for (const std::string& name : overlap) {
    std::fprintf(stderr, "tmk_accuracy: tuning scene %s is in the accuracy scene set\n", name.c_str());
  }
  if (!overlap.empty()) return 1;

  std::vector<tmk::TuningScene> scenes = tmk::tuning_scenes();
  const tmk::SceneKind kinds[] = {tmk::SceneKind::kSlanted, tmk::SceneKind::kSteps, tmk::SceneKind::kPeriodic,
                                  tmk::SceneKind::kFlat};
  std::vector<TuningSetting> settings;
  for (bool extra : {false, true}) {
    for (uint32_t ratio : kTuningRatios) {
      auto add = [&](uint32_t floor) {
        TuningSetting setting;
        setting.ratio = ratio;
        setting.floor = floor;
        setting.extra = extra;
        settings.push_back(setting);
      };
      if (extra) {
        for (uint32_t floor : kTuningExtraFloors) add(floor);
      } else {
        for (uint32_t floor : kTuningFloors) add(floor);
      }
    }
  }

  std::printf("tuning scene set:");
  for (const tmk::TuningScene& scene : scenes) {
    std::printf(" %s (seed %llu, group %d)", scene.name.c_str(), static_cast<unsigned long long>(scene.params.seed),
                scene.group + 1);
  }
  std::printf("\nfixed-point model, every register but UNIQUENESS at its reset value\n\n");

  // One run per scene, every setting applied to its stored selection
  std::vector<tmk::StereoFrame> frames;
  for (const tmk::TuningScene& scene : scenes) {
    if (scene.group < 0 || scene.group >= tmk::kTuningScenesPerKind) {
      std::fprintf(stderr, "tmk_accuracy: tuning scene %s has no group\n", scene.name.c_str());
      return 1;
    }
    frames.push_back(tmk::render_scene(scene.params));
    tmk::Config config = tuning_config(scene.params, settings[0].ratio, settings[0].floor);
    tmk::Config others = config;
    others.uniqueness = tmk::Config().uniqueness;
    others.margin_floor = tmk::Config().margin_floor;
    if (!tmk::at_reset_settings(others)) {
      std::fprintf(stderr, "tmk_accuracy: a register other than UNIQUENESS left its reset value\n");
      return 1;
    }
    tmk::FrameResult fixed = tmk::run_source(config, tmk::source_from_scene(frames.back()));
    if (!fixed.ran) {
      std::fprintf(stderr, "tmk_accuracy: configuration rejected, errors 0x%x\n", fixed.config_errors);
      return 1;
    }
    for (TuningSetting& setting : settings) {
      tmk::finish_frame(tuning_config(scene.params, setting.ratio, setting.floor), fixed);
      tmk::AccuracyCount count = tmk::count_accuracy(frames.back(), fixed.disparity.data());
      setting.pooled.add(count);
      setting.by_group[scene.group].add(count);
      for (size_t k = 0; k < 4; ++k) {
        if (scene.params.kind == kinds[k]) setting.by_kind[k].add(count);
      }
    }
  }

  // Every setting counts the same non-occluded pixels, so invalid counts compare directly
  for (const TuningSetting& setting : settings) {
    if (setting.pooled.considered == 0 || setting.pooled.considered != settings[0].pooled.considered) {
      std::fprintf(stderr, "tmk_accuracy: settings counted different or no pixels\n");
      return 1;
    }
    for (const tmk::AccuracyCount& group : setting.by_group) {
      if (group.considered == 0) {
        std::fprintf(stderr, "tmk_accuracy: a group of tuning scenes has no non-occluded pixel\n");
        return 1;
      }
    }
  }

  print_tuning_table(settings, false);
  size_t chosen = choose_setting(settings, false);
  if (chosen == settings.size()) {
    std::printf("no setting of the grid meets the %.0f%% limit in every group, so the grid is extended to the "
                "floors",
                tmk::kAccuracyBadLimit);
    for (uint32_t floor : kTuningExtraFloors) std::printf(" %u", floor);
    std::printf("\n\n");
    print_tuning_table(settings, true);
    chosen = choose_setting(settings, true);
  }
  if (chosen == settings.size()) {
    std::printf("no setting meets the %.0f%% limit in every group of the tuning scene set, even at the larger "
                "floors\n",
                tmk::kAccuracyBadLimit);
    return 0;
  }
  const TuningSetting& best = settings[chosen];
  std::printf("chosen UNIQUENESS: ratio %u, floor %u (word 0x%04X), the lowest pooled invalid share (%.2f%%) among "
              "the settings whose bad rate meets the %.0f%% limit in every group (worst group %.2f%%, pooled "
              "%.2f%%)\n",
              best.ratio, best.floor, best.ratio | (best.floor << 8), best.pooled.invalid_percent(),
              tmk::kAccuracyBadLimit, best.worst_group().bad_percent(), best.pooled.bad_percent());

  // Margins to the double model at the chosen setting, for information
  tmk::AccuracyCount fixed_total;
  tmk::AccuracyCount real_total;
  for (size_t s = 0; s < scenes.size(); ++s) {
    tmk::Config config = tuning_config(scenes[s].params, best.ratio, best.floor);
    tmk::FrameResult fixed = tmk::run_source(config, tmk::source_from_scene(frames[s]));
    tmk::DoubleResult real = tmk::run_double(config, fixed);
    fixed_total.add(tmk::count_accuracy(frames[s], fixed.disparity.data()));
    real_total.add(tmk::count_accuracy(frames[s], real.disparity));
  }
  if (fixed_total.bad != best.pooled.bad || fixed_total.invalid != best.pooled.invalid) {
    std::fprintf(stderr, "tmk_accuracy: a fresh run differs from the sweep at the chosen setting\n");
    return 1;
  }
  std::printf("double model at ratio %u, floor %u: %.2f%% bad, %.2f%% invalid, %.2f%% strict "
              "(fixed point %+.2f and %+.2f points)\n",
              best.ratio, best.floor, real_total.bad_percent(), real_total.invalid_percent(),
              real_total.strict_percent(), fixed_total.bad_percent() - real_total.bad_percent(),
              fixed_total.invalid_percent() - real_total.invalid_percent());
  return 0;
}

// Grid of the SGM penalty sweep, fixed in the test plan before the first run
constexpr uint32_t kTuningP1[] = {0, 1, 2, 3, 4, 6, 8};
constexpr uint32_t kTuningP2[] = {2, 4, 6, 8, 12, 16, 24, 32, 48, 64};

struct PenaltySetting {
  uint32_t p1 = 0;
  uint32_t p2 = 0;
  tmk::AccuracyCount pooled;
  tmk::AccuracyCount by_kind[4];
  tmk::AccuracyCount by_group[tmk::kTuningScenesPerKind];

  const tmk::AccuracyCount& worst_group() const {
    const tmk::AccuracyCount* worst = &by_group[0];
    for (const tmk::AccuracyCount& group : by_group) {
      if (group.bad * worst->considered > worst->bad * group.considered) worst = &group;
    }
    return *worst;
  }

  bool qualifies() const {
    for (const tmk::AccuracyCount& group : by_group) {
      if (!within_bad_limit(group)) return false;
    }
    return true;
  }
};

tmk::Config sgm_config(const tmk::SceneParams& params, uint32_t p1, uint32_t p2) {
  tmk::Config config = config_for(params);
  config.sgm_enable = true;
  config.sgm_p1 = p1;
  config.sgm_p2 = p2;
  return config;
}

// The rule of the test plan. Settings are in grid order (P1, then P2), so a
// strict comparison leaves every remaining tie to the lower P1 and then the lower P2.
size_t choose_penalties(const std::vector<PenaltySetting>& settings, bool& qualified) {
  size_t chosen = settings.size();
  for (size_t k = 0; k < settings.size(); ++k) {
    if (!settings[k].qualifies()) continue;
    if (chosen == settings.size() || settings[k].pooled.invalid < settings[chosen].pooled.invalid) chosen = k;
  }
  qualified = chosen != settings.size();
  if (qualified) return chosen;

  chosen = 0;
  for (size_t k = 1; k < settings.size(); ++k) {
    const tmk::AccuracyCount& worst = settings[k].worst_group();
    const tmk::AccuracyCount& best = settings[chosen].worst_group();
    unsigned long long lhs = static_cast<unsigned long long>(worst.bad) * best.considered;
    unsigned long long rhs = static_cast<unsigned long long>(best.bad) * worst.considered;
    if (lhs < rhs || (lhs == rhs && settings[k].pooled.invalid < settings[chosen].pooled.invalid)) chosen = k;
  }
  return chosen;
}

// Sweeps P1 and P2 of SGM_CTRL over the tuning scene set in SGM mode with every
// other register at its reset value. Each setting runs every frame afresh,
// because the path costs depend on both penalties.
int run_tuning_sgm() {
  std::vector<std::string> overlap = tmk::tuning_scenes_in_accuracy_set();
  for (const std::string& name : overlap) {
    std::fprintf(stderr, "tmk_accuracy: tuning scene %s is in the accuracy scene set\n", name.c_str());
  }
  if (!overlap.empty()) return 1;

  std::vector<tmk::TuningScene> scenes = tmk::tuning_scenes();
  const tmk::SceneKind kinds[] = {tmk::SceneKind::kSlanted, tmk::SceneKind::kSteps, tmk::SceneKind::kPeriodic,
                                  tmk::SceneKind::kFlat};
  std::vector<PenaltySetting> settings;
  for (uint32_t p1 : kTuningP1) {
    for (uint32_t p2 : kTuningP2) {
      PenaltySetting setting;
      setting.p1 = p1;
      setting.p2 = p2;
      settings.push_back(setting);
    }
  }
  std::printf("tuning scene set:");
  for (const tmk::TuningScene& scene : scenes) {
    std::printf(" %s (seed %llu, group %d)", scene.name.c_str(), static_cast<unsigned long long>(scene.params.seed),
                scene.group + 1);
  }
  std::printf("\nfixed-point model in SGM mode, every register but SGM_CTRL at its reset value\n\n");

  for (const tmk::TuningScene& scene : scenes) {
    if (scene.group < 0 || scene.group >= tmk::kTuningScenesPerKind) {
      std::fprintf(stderr, "tmk_accuracy: tuning scene %s has no group\n", scene.name.c_str());
      return 1;
    }
    tmk::StereoFrame frame = tmk::render_scene(scene.params);
    tmk::SourceFrame source = tmk::source_from_scene(frame);
    for (PenaltySetting& setting : settings) {
      tmk::Config config = sgm_config(scene.params, setting.p1, setting.p2);
      tmk::Config others = config;
      others.sgm_p1 = tmk::Config().sgm_p1;
      others.sgm_p2 = tmk::Config().sgm_p2;
      if (!tmk::at_reset_settings(others)) {
        std::fprintf(stderr, "tmk_accuracy: a register other than SGM_CTRL left its reset value\n");
        return 1;
      }
      tmk::FrameResult fixed = tmk::run_source(config, source);
      if (!fixed.ran || !fixed.sgm) {
        std::fprintf(stderr, "tmk_accuracy: frame did not run in SGM mode, errors 0x%x\n", fixed.config_errors);
        return 1;
      }
      tmk::AccuracyCount count = tmk::count_accuracy(frame, fixed.disparity.data());
      setting.pooled.add(count);
      setting.by_group[scene.group].add(count);
      for (size_t k = 0; k < 4; ++k) {
        if (scene.params.kind == kinds[k]) setting.by_kind[k].add(count);
      }
    }
  }
  for (const PenaltySetting& setting : settings) {
    if (setting.pooled.considered == 0 || setting.pooled.considered != settings[0].pooled.considered) {
      std::fprintf(stderr, "tmk_accuracy: settings counted different or no pixels\n");
      return 1;
    }
    for (const tmk::AccuracyCount& group : setting.by_group) {
      if (group.considered == 0) {
        std::fprintf(stderr, "tmk_accuracy: a group of tuning scenes has no non-occluded pixel\n");
        return 1;
      }
    }
  }

  const char* kind_names[] = {"slanted", "steps", "periodic", "flat"};
  std::printf("%4s %4s | %6s | %6s %7s %6s", "", "", "worst", "pooled", "", "");
  for (const char* kind : kind_names) std::printf(" | %-14s", kind);
  std::printf("\n%4s %4s | %6s | %6s %7s %6s", "P1", "P2", "group", "bad", "invalid", "strict");
  for (size_t k = 0; k < 4; ++k) std::printf(" | %6s %7s", "bad", "invalid");
  std::printf("\n");
  for (const PenaltySetting& setting : settings) {
    std::printf("%4u %4u | %6.2f | %6.2f %7.2f %6.2f", setting.p1, setting.p2, setting.worst_group().bad_percent(),
                setting.pooled.bad_percent(), setting.pooled.invalid_percent(), setting.pooled.strict_percent());
    for (const tmk::AccuracyCount& count : setting.by_kind) {
      std::printf(" | %6.2f %7.2f", count.bad_percent(), count.invalid_percent());
    }
    std::printf("%s\n", setting.qualifies() ? "" : "  above limit");
  }
  std::printf("Percent of the non-occluded pixels, pooled over the scenes of the set, of one group or of one "
              "kind. worst group: the highest bad rate of the %d groups.\n\n",
              tmk::kTuningScenesPerKind);

  bool qualified = false;
  const PenaltySetting& best = settings[choose_penalties(settings, qualified)];
  if (qualified) {
    std::printf("chosen penalties: P1 %u, P2 %u (SGM_CTRL 0x%08X in SGM mode), the lowest pooled invalid share "
                "(%.2f%%) among the settings whose bad rate meets the %.0f%% limit in every group (worst group "
                "%.2f%%, pooled %.2f%%)\n",
                best.p1, best.p2, 1u | (best.p1 << 8) | (best.p2 << 16), best.pooled.invalid_percent(),
                tmk::kAccuracyBadLimit, best.worst_group().bad_percent(), best.pooled.bad_percent());
  } else {
    std::printf("no setting meets the %.0f%% limit in every group; chosen penalties: P1 %u, P2 %u, the lowest "
                "worst-group bad rate (%.2f%%, pooled %.2f%% bad, %.2f%% invalid)\n",
                tmk::kAccuracyBadLimit, best.p1, best.p2, best.worst_group().bad_percent(),
                best.pooled.bad_percent(), best.pooled.invalid_percent());
  }
  return 0;
}

// The accuracy target in SGM mode, on the fixed-point model alone
int run_accuracy_sgm() {
  tmk::AccuracyTable table({"fixed-point model SGM"});
  for (const tmk::SceneParams& params : tmk::accuracy_scenes()) {
    tmk::Config config = config_for(params);
    config.sgm_enable = true;
    tmk::StereoFrame scene = tmk::render_scene(params);
    tmk::FrameResult fixed = tmk::run_source(config, tmk::source_from_scene(scene));
    if (!fixed.ran) {
      std::fprintf(stderr, "tmk_accuracy: configuration rejected, errors 0x%x\n", fixed.config_errors);
      return 1;
    }
    table.add(params, config, {tmk::count_accuracy(scene, fixed.disparity.data())});
  }
  std::printf("accuracy scene set, reset configuration in SGM mode (P1 %u, P2 %u)\n", tmk::Config().sgm_p1,
              tmk::Config().sgm_p2);
  table.print();
  std::vector<std::string> failures = table.check(0);
  for (const std::string& failure : failures) std::printf("MISSED %s\n", failure.c_str());
  std::printf("accuracy target in SGM mode: %s\n", failures.empty() ? "met" : "missed");
  return failures.empty() ? 0 : 1;
}

}  // namespace

// The accuracy scenes with every disparity `offset` levels larger, run at that
// search offset. The specification sets the limits at offset 0 only, so a miss is
// printed beside the figures and the run fails only when its frames are wrong.
int run_accuracy_offset(int offset) {
  tmk::AccuracyTable table({"fixed-point model", "double model"});
  for (const tmk::SceneParams& params : tmk::accuracy_scenes(offset)) {
    tmk::Config config = config_for(params);
    config.search_offset = static_cast<uint32_t>(offset);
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

  std::printf("accuracy scene set with disparity base %d, reset configuration at search offset %d\n", offset, offset);
  table.print();
  std::vector<std::string> frames = table.check_frames();
  for (const std::string& failure : frames) std::printf("FAILED %s\n", failure.c_str());
  std::vector<tmk::AccuracyCount> pooled = table.pooled();
  for (size_t k = 0; k < pooled.size(); ++k) {
    const char* name = k == 0 ? "fixed-point model" : "double model";
    std::printf("%s: %.2f%% bad, %.2f%% invalid, %.2f%% strict, %s the %.0f%% limit of offset 0\n", name,
                pooled[k].bad_percent(), pooled[k].invalid_percent(), pooled[k].strict_percent(),
                within_bad_limit(pooled[k]) ? "within" : "ABOVE", tmk::kAccuracyBadLimit);
  }
  for (const std::string& miss : table.check_limits(0)) std::printf("not met at offset %d: %s\n", offset, miss.c_str());
  if (pooled[0].considered == 0) {
    std::printf("FAILED no non-occluded pixel counted\n");
    return 1;
  }
  return frames.empty() ? 0 : 1;
}

int main(int argc, char** argv) {
  const char* options[] = {"--parts", "--tuning", "--sgm", "--tuning-sgm"};
  std::string option = argc >= 2 ? argv[1] : "";
  if (option == "--offset" && argc == 3) {
    char* end = nullptr;
    long offset = std::strtol(argv[2], &end, 0);
    if (*end != '\0' || offset < 0 || offset > tmk::kDisparityRange - 64) {
      std::fprintf(stderr, "tmk_accuracy: --offset takes 0 to %d\n", tmk::kDisparityRange - 64);
      return 2;
    }
    return run_accuracy_offset(static_cast<int>(offset));
  }
  bool known = argc == 1;
  for (const char* name : options) known = known || option == name;
  if (argc > 2 || !known) {
    std::fprintf(stderr, "usage: tmk_accuracy [--parts | --tuning | --sgm | --tuning-sgm | --offset LEVELS]\n");
    return 2;
  }
  if (option == "--parts") {
    print_parts();
    return 0;
  }
  if (option == "--tuning") return run_tuning();
  if (option == "--sgm") return run_accuracy_sgm();
  if (option == "--tuning-sgm") return run_tuning_sgm();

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
