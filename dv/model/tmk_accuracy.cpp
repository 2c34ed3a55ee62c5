// Accuracy counts and scene loading
#include <cmath>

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
        ++result.bad;
        continue;
      }
      if (std::fabs(value(i) - scene.truth(x, y)) > 1.0) {
        ++result.bad;
        ++result.bad_valid;
      }
    }
  }
  return result;
}

}  // namespace

AccuracyCount count_accuracy(const StereoFrame& scene, const uint16_t* disparities) {
  return count(
      scene, [&](size_t i) { return disparities[i] != kInvalidDisparity; },
      [&](size_t i) { return disparities[i] / 16.0; });
}

AccuracyCount count_accuracy(const StereoFrame& scene, const std::vector<double>& disparities) {
  return count(
      scene, [&](size_t i) { return !std::isnan(disparities[i]); }, [&](size_t i) { return disparities[i]; });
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
