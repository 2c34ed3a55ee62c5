// Accuracy counts and scene loading
#include <cmath>
#include <cstdio>
#include <string>
#include <utility>
#include <vector>

#include "tmk_model.h"

namespace tmk {

namespace {

void store_rows(Memory& memory, uint32_t base, uint32_t stride, const uint8_t* data, int row_bytes, int rows) {
  for (int y = 0; y < rows; ++y) {
    uint32_t row = base + static_cast<uint32_t>(y) * stride;
    for (int x = 0; x < row_bytes; ++x) {
      memory.write_byte(row + static_cast<uint32_t>(x), data[static_cast<size_t>(y) * row_bytes + x]);
    }
  }
}

void store_mesh_rows(Memory& memory, uint32_t base, uint32_t stride, const MeshGrid& mesh) {
  std::vector<uint8_t> bytes(static_cast<size_t>(mesh.nodes_x) * mesh.nodes_y * 8);
  store_mesh(mesh, bytes.data(), static_cast<size_t>(mesh.nodes_x) * 8);
  store_rows(memory, base, stride, bytes.data(), mesh.nodes_x * 8, mesh.nodes_y);
}

template <typename Valid, typename Value>
AccuracyCount count(const StereoFrame& scene, Valid valid, Value value) {
  AccuracyCount result;
  for (int y = 0; y < scene.height; ++y) {
    for (int x = 0; x < scene.width; ++x) {
      if (scene.is_occluded(x, y)) continue;
      size_t i = static_cast<size_t>(y) * scene.width + x;
      ++result.considered;
      if (!valid(i)) {
        ++result.invalid;
      } else if (std::fabs(value(i) - scene.truth(x, y)) > 1.0) {
        ++result.bad;
      }
    }
  }
  return result;
}

double percent(size_t part, size_t whole) { return whole ? 100.0 * static_cast<double>(part) / whole : 0.0; }

// part / whole above limit percent, decided on integers
bool above_limit(size_t part, size_t whole, double limit) {
  return static_cast<long double>(part) * 100 > static_cast<long double>(limit) * whole;
}

// first / whole more than margin points above second / whole
bool above_margin(size_t first, size_t second, size_t whole, double margin) {
  return first > second && static_cast<long double>(first - second) * 100 > static_cast<long double>(margin) * whole;
}

}  // namespace

void AccuracyCount::add(const AccuracyCount& other) {
  considered += other.considered;
  bad += other.bad;
  invalid += other.invalid;
}

double AccuracyCount::bad_percent() const { return percent(bad, considered); }
double AccuracyCount::invalid_percent() const { return percent(invalid, considered); }
double AccuracyCount::strict_percent() const { return percent(bad + invalid, considered); }

AccuracyCount count_accuracy(const StereoFrame& scene, const uint16_t* disparities) {
  return count(
      scene, [&](size_t i) { return disparities[i] != kInvalidDisparity; },
      [&](size_t i) { return disparities[i] / 16.0; });
}

AccuracyCount count_accuracy(const StereoFrame& scene, const std::vector<double>& disparities) {
  return count(
      scene, [&](size_t i) { return !std::isnan(disparities[i]); }, [&](size_t i) { return disparities[i]; });
}

// Geometry and bases are left out, the algorithm fields must hold their reset values
bool at_reset_settings(const Config& config) {
  Config reset;
  return config.outside_policy == reset.outside_policy && config.census_count == reset.census_count &&
         config.census_dx == reset.census_dx && config.census_dy == reset.census_dy &&
         config.weight_shift == reset.weight_shift && config.weight_table == reset.weight_table &&
         config.uniqueness == reset.uniqueness && config.margin_floor == reset.margin_floor &&
         config.lr_enable == reset.lr_enable &&
         config.lr_threshold == reset.lr_threshold && config.median_enable == reset.median_enable &&
         config.refine_enable == reset.refine_enable && config.conf_gain == reset.conf_gain &&
         config.sgm_p1 == reset.sgm_p1 && config.sgm_p2 == reset.sgm_p2;
}

AccuracyTable::AccuracyTable(std::vector<std::string> outputs) : outputs_(std::move(outputs)) {}

void AccuracyTable::add(const SceneParams& scene, const Config& config, const std::vector<AccuracyCount>& counts) {
  if (scenes_.empty()) {
    sgm_ = config.sgm_enable;
    offset_ = static_cast<int>(config.search_offset);
  }
  mixed_modes_ = mixed_modes_ || config.sgm_enable != sgm_;
  offset_apart_ = offset_apart_ || static_cast<int>(config.search_offset) != offset_ ||
                  scene.disparity_base != offset_;
  scenes_.push_back(scene);
  at_reset_ = at_reset_ && at_reset_settings(config);
  counts_.push_back(counts);
}

std::vector<AccuracyCount> AccuracyTable::pooled() const {
  std::vector<AccuracyCount> total(outputs_.size());
  for (const std::vector<AccuracyCount>& row : counts_) {
    for (size_t k = 0; k < total.size() && k < row.size(); ++k) total[k].add(row[k]);
  }
  return total;
}

void AccuracyTable::print() const {
  auto print_row = [&](const char* name, const std::vector<AccuracyCount>& row) {
    std::printf("%-10s %7zu", name, row.empty() ? size_t{0} : row[0].considered);
    for (const AccuracyCount& count : row) {
      std::printf(" | %6.2f %7.2f %6.2f", count.bad_percent(), count.invalid_percent(), count.strict_percent());
    }
    std::printf("\n");
  };

  std::printf("%-10s %7s", "", "");
  for (const std::string& output : outputs_) std::printf(" | %-21.21s", output.c_str());
  std::printf("\n%-10s %7s", "scene", "pixels");
  for (size_t k = 0; k < outputs_.size(); ++k) std::printf(" | %6s %7s %6s", "bad", "invalid", "strict");
  std::printf("\n");
  for (size_t s = 0; s < scenes_.size(); ++s) print_row(scene_kind_name(scenes_[s].kind), counts_[s]);
  print_row("pooled", pooled());
  std::printf("Percent of the non-occluded pixels. bad: valid and more than one level off, "
              "strict: bad or invalid.\n");
}

std::vector<std::string> AccuracyTable::check(size_t tested) const {
  std::vector<std::string> failures = check_frames();
  std::vector<std::string> limits = check_limits(tested);
  failures.insert(failures.end(), limits.begin(), limits.end());
  return failures;
}

std::vector<std::string> AccuracyTable::check_frames() const {
  std::vector<std::string> failures;
  std::vector<SceneParams> expected = accuracy_scenes(offset_);
  bool same_set = scenes_.size() == expected.size();
  for (size_t s = 0; same_set && s < scenes_.size(); ++s) same_set = same_scene(scenes_[s], expected[s]);
  if (!same_set) failures.push_back("the frames are not the accuracy scene set");
  if (!at_reset_) failures.push_back("a frame ran with a register away from its reset value");
  if (mixed_modes_) failures.push_back("the frames ran in different modes");
  if (offset_apart_) failures.push_back("a frame ran at an offset other than the first frame's or its scene's disparity base");
  for (const std::vector<AccuracyCount>& row : counts_) {
    if (row.size() != outputs_.size()) failures.push_back("a scene lacks the count of an output");
  }
  return failures;
}

std::vector<std::string> AccuracyTable::check_limits(size_t tested) const {
  std::vector<std::string> failures;
  char text[200];

  // SGM mode has the bad-rate limit alone
  if (sgm_) {
    std::vector<AccuracyCount> total = pooled();
    if (tested >= total.size() || total[tested].considered == 0) {
      failures.push_back("no non-occluded pixel counted");
      return failures;
    }
    const AccuracyCount& block = total[tested];
    if (above_limit(block.bad, block.considered, kAccuracyBadLimit)) {
      std::snprintf(text, sizeof text, "%s: %.2f%% bad pixels in SGM mode, limit %.0f%%", outputs_[tested].c_str(),
                    block.bad_percent(), kAccuracyBadLimit);
      failures.push_back(text);
    }
    return failures;
  }

  if (tested + 1 >= outputs_.size()) {
    failures.push_back("no double-model output to compare with");
    return failures;
  }

  std::vector<AccuracyCount> total = pooled();
  const AccuracyCount& block = total[tested];
  const AccuracyCount& reference = total.back();
  if (block.considered == 0 || block.considered != reference.considered) {
    failures.push_back("no non-occluded pixel counted, or different counts for the two outputs");
    return failures;
  }
  const std::string& name = outputs_[tested];
  if (above_limit(block.bad, block.considered, kAccuracyBadLimit)) {
    std::snprintf(text, sizeof text, "%s: %.2f%% bad pixels, limit %.0f%%", name.c_str(), block.bad_percent(),
                  kAccuracyBadLimit);
    failures.push_back(text);
  }
  if (above_margin(block.bad, reference.bad, block.considered, kAccuracyMarginPoints)) {
    std::snprintf(text, sizeof text, "%s: %.2f%% bad pixels, more than %.0f point above the double model's %.2f%%",
                  name.c_str(), block.bad_percent(), kAccuracyMarginPoints, reference.bad_percent());
    failures.push_back(text);
  }
  if (above_margin(block.invalid, reference.invalid, block.considered, kAccuracyMarginPoints)) {
    std::snprintf(text, sizeof text,
                  "%s: %.2f%% invalid pixels, more than %.0f point above the double model's %.2f%%", name.c_str(),
                  block.invalid_percent(), kAccuracyMarginPoints, reference.invalid_percent());
    failures.push_back(text);
  }
  return failures;
}

SourceFrame source_from_scene(const StereoFrame& scene) {
  SourceFrame source;
  source.width = scene.width;
  source.height = scene.height;
  source.left_y = scene.left_y.pixels;
  source.left_uv = scene.left_uv.pixels;
  source.right_y = scene.right_y.pixels;
  source.left_mesh = scene.left_mesh.coords;
  source.right_mesh = scene.right_mesh.coords;
  return source;
}

void load_scene(const StereoFrame& scene, const Config& config, Memory& memory) {
  store_rows(memory, config.src_ly_base, config.src_ly_stride, scene.left_y.pixels.data(), scene.width, scene.height);
  store_rows(memory, config.src_luv_base, config.src_luv_stride, scene.left_uv.pixels.data(), scene.width,
             scene.height / 2);
  store_rows(memory, config.src_ry_base, config.src_ry_stride, scene.right_y.pixels.data(), scene.width,
             scene.height);
  store_mesh_rows(memory, config.mesh_l_base, config.mesh_l_stride, scene.left_mesh);
  store_mesh_rows(memory, config.mesh_r_base, config.mesh_r_stride, scene.right_mesh);
}

}  // namespace tmk
