// tmk_accuracy: the accuracy target on the fixed-point and double models
#include <cstdio>

#include "tmk_model.h"

int main(int argc, char**) {
  if (argc > 1) {
    std::fprintf(stderr, "usage: tmk_accuracy (the scene set and the settings are fixed)\n");
    return 2;
  }

  tmk::AccuracyTable table({"fixed-point model", "double model"});
  for (const tmk::SceneParams& params : tmk::accuracy_scenes()) {
    tmk::Config config = tmk::Config::for_frame(static_cast<uint32_t>(params.width),
                                                 static_cast<uint32_t>(params.height),
                                                 static_cast<uint32_t>(params.levels));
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
