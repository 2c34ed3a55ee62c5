// tmk_accuracy: accuracy of the fixed-point and double models on rendered scenes
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <string>

#include "tmk_model.h"

namespace {

struct Totals {
  tmk::AccuracyCount fixed;
  tmk::AccuracyCount real;
};

void add(tmk::AccuracyCount& total, const tmk::AccuracyCount& part) {
  total.considered += part.considered;
  total.bad += part.bad;
  total.invalid += part.invalid;
  total.bad_valid += part.bad_valid;
}

double percent(size_t part, size_t whole) { return whole ? 100.0 * part / whole : 0.0; }

void print_row(const char* name, const tmk::AccuracyCount& fixed, const tmk::AccuracyCount& real) {
  std::printf("%-10s %8zu | %7.2f %7.2f %7.2f | %7.2f %7.2f %7.2f\n", name, fixed.considered,
              percent(fixed.bad, fixed.considered), percent(fixed.bad_valid, fixed.considered),
              percent(fixed.invalid, fixed.considered), percent(real.bad, real.considered),
              percent(real.bad_valid, real.considered), percent(real.invalid, real.considered));
}

}  // namespace

int main(int argc, char** argv) {
  uint64_t seed = 1;
  int width = 320;
  int height = 240;
  int levels = 64;
  for (int i = 1; i + 1 < argc; i += 2) {
    if (!std::strcmp(argv[i], "--seed")) {
      seed = std::strtoull(argv[i + 1], nullptr, 0);
    } else if (!std::strcmp(argv[i], "--width")) {
      width = std::atoi(argv[i + 1]);
    } else if (!std::strcmp(argv[i], "--height")) {
      height = std::atoi(argv[i + 1]);
    } else if (!std::strcmp(argv[i], "--levels")) {
      levels = std::atoi(argv[i + 1]);
    } else {
      std::fprintf(stderr, "usage: tmk_accuracy [--seed N] [--width W] [--height H] [--levels L]\n");
      return 2;
    }
  }

  const tmk::SceneKind kinds[] = {tmk::SceneKind::kSlanted, tmk::SceneKind::kSteps, tmk::SceneKind::kPeriodic,
                                  tmk::SceneKind::kFlat};
  struct Setting {
    const char* name;
    bool lr;
    bool median;
  };
  // The reset configuration decides the target; the raw winner is printed for reference.
  const Setting settings[] = {{"reset configuration (left-right check, median)", true, true},
                              {"raw winner (no left-right check, no median)", false, false}};

  bool pass = true;
  for (const Setting& setting : settings) {
    tmk::Config config = tmk::Config::for_frame(width, height, levels);
    config.lr_enable = setting.lr;
    config.median_enable = setting.median;
    std::printf("%s, %dx%d, %d levels, seed %llu\n", setting.name, width, height, levels,
                static_cast<unsigned long long>(seed));
    std::printf("%-10s %8s | %-23s | %-23s\n", "", "", "fixed-point model %", "double model %");
    std::printf("%-10s %8s | %7s %7s %7s | %7s %7s %7s\n", "scene", "pixels", "bad", "wrong", "invalid", "bad",
                "wrong", "invalid");
    Totals totals;
    for (tmk::SceneKind kind : kinds) {
      tmk::SceneParams params;
      params.width = width;
      params.height = height;
      params.levels = levels;
      params.kind = kind;
      params.seed = seed;
      tmk::StereoFrame scene = tmk::render_scene(params);
      tmk::FrameResult fixed = tmk::run_source(config, tmk::source_from_scene(scene));
      if (!fixed.ran) {
        std::fprintf(stderr, "tmk_accuracy: configuration rejected, errors 0x%x\n", fixed.config_errors);
        return 1;
      }
      tmk::DoubleResult real = tmk::run_double(config, fixed);
      tmk::AccuracyCount fixed_count = tmk::count_accuracy(scene, fixed.disparity.data());
      tmk::AccuracyCount real_count = tmk::count_accuracy(scene, real.disparity);
      print_row(tmk::scene_kind_name(kind), fixed_count, real_count);
      add(totals.fixed, fixed_count);
      add(totals.real, real_count);
    }
    print_row("all", totals.fixed, totals.real);
    double fixed_rate = percent(totals.fixed.bad, totals.fixed.considered);
    double real_rate = percent(totals.real.bad, totals.real.considered);
    if (setting.lr && setting.median) {
      bool within = fixed_rate <= 6.0 && fixed_rate <= real_rate + 1.0;
      std::printf("target: fixed-point bad rate %.2f%% (limit 6%%), %.2f points above the double model (limit 1): %s\n",
                  fixed_rate, fixed_rate - real_rate, within ? "met" : "MISSED");
      pass = pass && within;
    }
    std::printf("\n");
  }
  std::printf("bad: more than one level off the truth or invalid; wrong: valid and more than one level off\n");
  return pass ? 0 : 1;
}
