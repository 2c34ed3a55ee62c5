// Stereo scene renderer for the Temuka-SDE testbench
#pragma once

#include <cstddef>
#include <cstdint>
#include <string>
#include <vector>

namespace tmk {

enum class SceneKind {
  kSlanted,
  kSteps,
  kPeriodic,
  kFlat,
  kGray,
  kMixed,
};

enum class MeshKind {
  kIdentity,
  kRadial,
  kVertical,
  kOutside,
  kExtreme,
};

struct Image8 {
  int width = 0;
  int height = 0;
  std::vector<uint8_t> pixels;

  uint8_t at(int x, int y) const { return pixels[static_cast<size_t>(y) * width + x]; }
};

// Nodes in raster order, x then y of each node, 1/64 source pixel.
struct MeshGrid {
  int nodes_x = 0;
  int nodes_y = 0;
  std::vector<int32_t> coords;

  int32_t x(int n, int m) const { return coords[2 * (static_cast<size_t>(m) * nodes_x + n)]; }
  int32_t y(int n, int m) const { return coords[2 * (static_cast<size_t>(m) * nodes_x + n) + 1]; }
};

struct SceneParams {
  int width = 320;
  int height = 240;
  int levels = 64;
  SceneKind kind = SceneKind::kMixed;
  MeshKind left_mesh = MeshKind::kIdentity;
  MeshKind right_mesh = MeshKind::kIdentity;
  uint64_t seed = 1;
  int supersample = 2;
  // Largest vertical source displacement of the vertical mesh, in rows
  double vertical_shift = 40.0;
  // Levels added to every true disparity: the right view is rendered this many
  // columns further, so that a run at this search offset sees the same scene
  int disparity_base = 0;
};

struct StereoFrame {
  int width = 0;
  int height = 0;

  // Source planes. The UV planes are NV12 ordered (U then V), width bytes by height/2 rows.
  Image8 left_y;
  Image8 left_uv;
  Image8 right_y;
  Image8 right_uv;

  MeshGrid left_mesh;
  MeshGrid right_mesh;

  // Ground truth in rectified left coordinates
  std::vector<double> truth_disparity;
  std::vector<uint8_t> occluded;

  double truth(int x, int y) const { return truth_disparity[static_cast<size_t>(y) * width + x]; }
  bool is_occluded(int x, int y) const { return occluded[static_cast<size_t>(y) * width + x] != 0; }
};

StereoFrame render_scene(const SceneParams& params);

// Scene set of the accuracy target: slanted, steps, periodic and flat at 320x240
// with 64 levels and identity meshes. Scene k is rendered from seed
// kAccuracySceneSeed + k, which is what the harness draws for test seed 1. A nonzero
// disparity base renders the same scenes with every disparity that much larger.
constexpr uint64_t kAccuracySceneSeed = 1000;
std::vector<SceneParams> accuracy_scenes(int disparity_base = 0);
bool same_scene(const SceneParams& first, const SceneParams& second);

// Scene set for choosing register values, kept apart from the accuracy scene set.
// The same kinds, size and levels, kTuningScenesPerKind scenes of each kind. Scene n
// of kind k (slanted, steps, periodic, flat) is named after its kind and n + 1 and is rendered
// from seed kTuningSceneSeed + kTuningKindSeedStep * k + n, so the kinds take seeds
// 5000 to 5007, 5010 to 5017, 5020 to 5027 and 5030 to 5037.
constexpr uint64_t kTuningSceneSeed = 5000;
constexpr uint64_t kTuningKindSeedStep = 10;
constexpr int kTuningScenesPerKind = 8;
static_assert(kTuningScenesPerKind <= static_cast<int>(kTuningKindSeedStep), "tuning seeds of two kinds overlap");

// Group n holds scene n of every kind
struct TuningScene {
  std::string name;
  int group = 0;
  SceneParams params;
};

std::vector<TuningScene> tuning_scenes();
// Names of the tuning scenes that equal an accuracy scene, empty when the sets are apart
std::vector<std::string> tuning_scenes_in_accuracy_set();

// Distortion of one camera, rectified output position to source position
struct LensModel {
  MeshKind kind = MeshKind::kIdentity;
  double center_x = 0.0;
  double center_y = 0.0;
  double k1 = 0.0;
  double k2 = 0.0;
  double radius_squared = 1.0;
  double rotation_sin = 0.0;
  double rotation_cos = 1.0;
  double shear = 0.0;

  void map(double x, double y, double& u, double& v) const;
  // Solves map(x, y) = (u, v) by Newton iteration
  void invert(double u, double v, double& x, double& y) const;
};

LensModel make_lens(MeshKind kind, int width, int height, bool right_camera, double vertical_shift);

// Mesh of a lens at every node, or the far-outside patterns for kOutside and kExtreme
MeshGrid make_mesh(MeshKind kind, const LensModel& lens, int width, int height, uint64_t seed);

// Copy into a memory image at any base alignment and stride
void store_plane(const Image8& image, uint8_t* destination, size_t stride);
void store_mesh(const MeshGrid& mesh, uint8_t* destination, size_t stride);

// Full-range BT.601 conversion used by the renderer
void yuv_to_rgb(int y, int u, int v, uint8_t rgb[3]);

// Splitmix64 generator, stable across compilers and libraries
class Random {
 public:
  explicit Random(uint64_t seed) : state_(seed) {}
  uint64_t next();
  // Uniform in [0, 1)
  double uniform();
  double uniform(double low, double high) { return low + (high - low) * uniform(); }
  // Uniform integer in [low, high]
  int64_t range(int64_t low, int64_t high);

 private:
  uint64_t state_;
};

uint64_t mix64(uint64_t value);

const char* scene_kind_name(SceneKind kind);
const char* mesh_kind_name(MeshKind kind);
bool parse_scene_kind(const std::string& text, SceneKind& kind);
bool parse_mesh_kind(const std::string& text, MeshKind& kind);

}  // namespace tmk
