// Stereo scene renderer for the Temuka-SDE testbench
#include "tmk_scene.h"

#include <algorithm>
#include <cmath>
#include <cstring>
#include <limits>
#include <stdexcept>

namespace tmk {

uint64_t mix64(uint64_t value) {
  value += 0x9e3779b97f4a7c15ull;
  value = (value ^ (value >> 30)) * 0xbf58476d1ce4e5b9ull;
  value = (value ^ (value >> 27)) * 0x94d049bb133111ebull;
  return value ^ (value >> 31);
}

uint64_t Random::next() {
  state_ += 0x9e3779b97f4a7c15ull;
  uint64_t value = state_;
  value = (value ^ (value >> 30)) * 0xbf58476d1ce4e5b9ull;
  value = (value ^ (value >> 27)) * 0x94d049bb133111ebull;
  return value ^ (value >> 31);
}

double Random::uniform() { return static_cast<double>(next() >> 11) * (1.0 / 9007199254740992.0); }

int64_t Random::range(int64_t low, int64_t high) {
  uint64_t span = static_cast<uint64_t>(high - low) + 1;
  return low + static_cast<int64_t>(next() % span);
}

namespace {

struct Colour {
  double red;
  double green;
  double blue;
};

enum class TextureKind { kNoise, kStripes, kChecker, kFlat };

struct Texture {
  TextureKind kind = TextureKind::kNoise;
  Colour first{128, 128, 128};
  Colour second{128, 128, 128};
  double cell = 4.0;
  double period = 12.0;
  double angle = 0.0;
  double contrast = 1.0;
  double noise = 0.0;
  uint64_t seed = 0;
};

enum class ShapeKind { kFull, kRect, kDisc };

// Disparity is base + slope_x * x + slope_y * y in left rectified coordinates, and the
// texture is a function of the left coordinates of the surface point, so both views
// see the same surface.
struct Surface {
  double base = 0.0;
  double slope_x = 0.0;
  double slope_y = 0.0;
  ShapeKind shape = ShapeKind::kFull;
  double x0 = 0.0;
  double y0 = 0.0;
  double x1 = 0.0;
  double y1 = 0.0;
  double radius = 0.0;
  Texture texture;

  double disparity(double x, double y) const { return base + slope_x * x + slope_y * y; }

  bool contains(double x, double y) const {
    switch (shape) {
      case ShapeKind::kFull:
        return true;
      case ShapeKind::kRect:
        return x >= x0 && x < x1 && y >= y0 && y < y1;
      case ShapeKind::kDisc: {
        double dx = x - x0;
        double dy = y - y0;
        return dx * dx + dy * dy <= radius * radius;
      }
    }
    return false;
  }
};

struct Scene {
  std::vector<Surface> surfaces;
};

// Value noise
double lattice(uint64_t seed, int64_t i, int64_t j) {
  uint64_t key = mix64(seed ^ mix64(static_cast<uint64_t>(i) * 0x632be59bd9b4e019ull +
                                    static_cast<uint64_t>(j) * 0x8cb92ba72f3d8dd7ull));
  return static_cast<double>(key >> 11) * (1.0 / 9007199254740992.0);
}

double value_noise(uint64_t seed, double x, double y) {
  double fx = std::floor(x);
  double fy = std::floor(y);
  int64_t i = static_cast<int64_t>(fx);
  int64_t j = static_cast<int64_t>(fy);
  double tx = x - fx;
  double ty = y - fy;
  tx = tx * tx * (3.0 - 2.0 * tx);
  ty = ty * ty * (3.0 - 2.0 * ty);
  double top = lattice(seed, i, j) * (1.0 - tx) + lattice(seed, i + 1, j) * tx;
  double bottom = lattice(seed, i, j + 1) * (1.0 - tx) + lattice(seed, i + 1, j + 1) * tx;
  return top * (1.0 - ty) + bottom * ty;
}

double fractal_noise(uint64_t seed, double x, double y) {
  double sum = 0.0;
  double amplitude = 0.5;
  double frequency = 1.0;
  double total = 0.0;
  for (int octave = 0; octave < 3; ++octave) {
    sum += amplitude * value_noise(seed + octave * 0x51ull, x * frequency, y * frequency);
    total += amplitude;
    amplitude *= 0.5;
    frequency *= 2.0;
  }
  return sum / total;
}

double clamp01(double value) { return std::min(1.0, std::max(0.0, value)); }

Colour texture_colour(const Texture& texture, double x, double y) {
  double mix = 0.0;
  switch (texture.kind) {
    case TextureKind::kFlat:
      return texture.first;
    case TextureKind::kNoise:
      mix = fractal_noise(texture.seed, x / texture.cell, y / texture.cell);
      break;
    case TextureKind::kStripes: {
      double along = x * std::cos(texture.angle) + y * std::sin(texture.angle);
      mix = 0.5 + 0.5 * std::sin(2.0 * M_PI * along / texture.period);
      break;
    }
    case TextureKind::kChecker: {
      int64_t i = static_cast<int64_t>(std::floor(x / texture.period));
      int64_t j = static_cast<int64_t>(std::floor(y / texture.period));
      mix = ((i + j) & 1) ? 1.0 : 0.0;
      break;
    }
  }
  if (texture.noise > 0.0) {
    mix += texture.noise * (fractal_noise(texture.seed ^ 0xabcdull, x / 3.0, y / 3.0) - 0.5);
  }
  mix = clamp01(0.5 + (mix - 0.5) * texture.contrast);
  return Colour{texture.first.red + (texture.second.red - texture.first.red) * mix,
                texture.first.green + (texture.second.green - texture.first.green) * mix,
                texture.first.blue + (texture.second.blue - texture.first.blue) * mix};
}

void colour_to_yuv(const Colour& colour, double yuv[3]) {
  yuv[0] = 0.299 * colour.red + 0.587 * colour.green + 0.114 * colour.blue;
  yuv[1] = 128.0 - 0.168736 * colour.red - 0.331264 * colour.green + 0.5 * colour.blue;
  yuv[2] = 128.0 + 0.5 * colour.red - 0.418688 * colour.green - 0.081312 * colour.blue;
}

uint8_t to_byte(double value) {
  double rounded = std::floor(value + 0.5);
  return static_cast<uint8_t>(std::min(255.0, std::max(0.0, rounded)));
}

// Visibility in each view
bool left_visible(const Scene& scene, double x, double y, int& index, double& disparity) {
  index = -1;
  for (size_t s = 0; s < scene.surfaces.size(); ++s) {
    const Surface& surface = scene.surfaces[s];
    if (!surface.contains(x, y)) continue;
    double d = surface.disparity(x, y);
    if (index < 0 || d > disparity) {
      index = static_cast<int>(s);
      disparity = d;
    }
  }
  return index >= 0;
}

bool right_visible(const Scene& scene, double xr, double y, int& index, double& left_x,
                   double& disparity) {
  index = -1;
  for (size_t s = 0; s < scene.surfaces.size(); ++s) {
    const Surface& surface = scene.surfaces[s];
    double xl = (xr + surface.base + surface.slope_y * y) / (1.0 - surface.slope_x);
    if (!surface.contains(xl, y)) continue;
    double d = xl - xr;
    if (index < 0 || d > disparity) {
      index = static_cast<int>(s);
      disparity = d;
      left_x = xl;
    }
  }
  return index >= 0;
}

Colour view_colour(const Scene& scene, bool right_view, double x, double y) {
  int index = -1;
  double disparity = 0.0;
  double xl = x;
  bool found = right_view ? right_visible(scene, x, y, index, xl, disparity)
                          : left_visible(scene, x, y, index, disparity);
  if (!found) return Colour{0, 0, 0};
  return texture_colour(scene.surfaces[index].texture, xl, y);
}

// Scene construction
Colour random_colour(Random& random, double low, double high) {
  return Colour{random.uniform(low, high), random.uniform(low, high), random.uniform(low, high)};
}

Texture noise_texture(Random& random) {
  Texture texture;
  texture.kind = TextureKind::kNoise;
  texture.first = random_colour(random, 10, 120);
  texture.second = random_colour(random, 140, 250);
  texture.cell = random.uniform(3.0, 7.0);
  texture.contrast = random.uniform(1.6, 2.4);
  texture.seed = random.next();
  return texture;
}

Texture periodic_texture(Random& random, bool checker, double noise) {
  Texture texture;
  texture.kind = checker ? TextureKind::kChecker : TextureKind::kStripes;
  texture.first = random_colour(random, 20, 110);
  texture.second = random_colour(random, 150, 240);
  texture.period = checker ? random.uniform(6.0, 11.0) : random.uniform(8.0, 16.0);
  texture.angle = random.uniform(-0.25, 0.25);
  texture.contrast = 1.0;
  texture.noise = noise;
  texture.seed = random.next();
  return texture;
}

Texture flat_texture(Random& random) {
  Texture texture;
  texture.kind = TextureKind::kFlat;
  texture.first = random_colour(random, 40, 220);
  return texture;
}

Surface slanted_plane(Random& random, double low, double high, double width, double height) {
  // Disparity stays inside [low, high] over the whole frame.
  Surface surface;
  double center = random.uniform(low + 0.3 * (high - low), high - 0.3 * (high - low));
  double span = std::min(center - low, high - center);
  double share = random.uniform(0.2, 0.8);
  double slope_x = span * share / (0.5 * width) * (random.uniform() < 0.5 ? -1.0 : 1.0);
  double slope_y = span * (1.0 - share) / (0.5 * height) * (random.uniform() < 0.5 ? -1.0 : 1.0);
  surface.slope_x = slope_x;
  surface.slope_y = slope_y;
  surface.base = center - slope_x * 0.5 * width - slope_y * 0.5 * height;
  return surface;
}

void random_rect(Random& random, Surface& surface, double width, double height, double min_share,
                 double max_share) {
  double w = width * random.uniform(min_share, max_share);
  double h = height * random.uniform(min_share, max_share);
  surface.shape = ShapeKind::kRect;
  surface.x0 = random.uniform(0.0, width - w);
  surface.y0 = random.uniform(0.0, height - h);
  surface.x1 = surface.x0 + w;
  surface.y1 = surface.y0 + h;
}

void random_disc(Random& random, Surface& surface, double width, double height) {
  double radius = std::min(width, height) * random.uniform(0.15, 0.3);
  surface.shape = ShapeKind::kDisc;
  surface.radius = radius;
  surface.x0 = random.uniform(radius, width - radius);
  surface.y0 = random.uniform(radius, height - radius);
}

Surface fronto(double disparity) {
  Surface surface;
  surface.base = disparity;
  return surface;
}

Scene build_scene(const SceneParams& params) {
  Random random(mix64(params.seed) ^ (static_cast<uint64_t>(params.kind) << 56));
  double width = params.width;
  double height = params.height;
  double levels = params.levels;
  double far = 0.08 * levels;
  double near = 0.85 * levels;
  Scene scene;

  switch (params.kind) {
    case SceneKind::kSlanted: {
      Surface background = slanted_plane(random, far, 0.4 * levels, width, height);
      background.texture = noise_texture(random);
      scene.surfaces.push_back(background);
      for (int k = 0; k < 2; ++k) {
        Surface plane = slanted_plane(random, 0.45 * levels, near, width, height);
        random_rect(random, plane, width, height, 0.25, 0.45);
        plane.texture = noise_texture(random);
        scene.surfaces.push_back(plane);
      }
      break;
    }
    case SceneKind::kSteps: {
      Surface background = fronto(std::floor(far + 0.1 * levels) + 0.25);
      background.texture = noise_texture(random);
      scene.surfaces.push_back(background);
      const double steps[] = {0.3, 0.45, 0.6, 0.8};
      for (double share : steps) {
        Surface step = fronto(std::floor(share * levels) + random.uniform(0.0, 1.0));
        random_rect(random, step, width, height, 0.2, 0.45);
        step.texture = noise_texture(random);
        scene.surfaces.push_back(step);
      }
      break;
    }
    case SceneKind::kPeriodic: {
      Surface background = slanted_plane(random, far, 0.4 * levels, width, height);
      background.texture = periodic_texture(random, false, 0.35);
      scene.surfaces.push_back(background);
      Surface board = fronto(random.uniform(0.45, 0.6) * levels);
      random_rect(random, board, width, height, 0.3, 0.45);
      board.texture = periodic_texture(random, true, 0.15);
      scene.surfaces.push_back(board);
      Surface disc = fronto(random.uniform(0.65, 0.8) * levels);
      random_disc(random, disc, width, height);
      disc.texture = periodic_texture(random, false, 0.15);
      scene.surfaces.push_back(disc);
      break;
    }
    case SceneKind::kFlat: {
      Surface background = slanted_plane(random, far, 0.4 * levels, width, height);
      background.texture = noise_texture(random);
      scene.surfaces.push_back(background);
      for (int k = 0; k < 2; ++k) {
        Surface patch = fronto(random.uniform(0.45, 0.8) * levels);
        random_rect(random, patch, width, height, 0.25, 0.4);
        patch.texture = flat_texture(random);
        scene.surfaces.push_back(patch);
      }
      Surface textured = fronto(random.uniform(0.3, 0.45) * levels);
      random_rect(random, textured, width, height, 0.2, 0.35);
      textured.texture = noise_texture(random);
      scene.surfaces.push_back(textured);
      break;
    }
    case SceneKind::kGray: {
      Surface background = fronto(0.0);
      background.texture.kind = TextureKind::kFlat;
      // Full-range BT.601 of an equal RGB triple gives U = V = 128 exactly.
      background.texture.first = Colour{128, 128, 128};
      scene.surfaces.push_back(background);
      break;
    }
    case SceneKind::kMixed: {
      Surface background = slanted_plane(random, far, 0.35 * levels, width, height);
      background.texture = noise_texture(random);
      scene.surfaces.push_back(background);
      Surface step = fronto(std::floor(0.4 * levels) + 0.5);
      random_rect(random, step, width, height, 0.25, 0.4);
      step.texture = noise_texture(random);
      scene.surfaces.push_back(step);
      Surface disc = fronto(random.uniform(0.5, 0.65) * levels);
      random_disc(random, disc, width, height);
      disc.texture = periodic_texture(random, false, 0.15);
      scene.surfaces.push_back(disc);
      Surface patch = fronto(random.uniform(0.3, 0.45) * levels);
      random_rect(random, patch, width, height, 0.15, 0.25);
      patch.texture = flat_texture(random);
      scene.surfaces.push_back(patch);
      Surface plane = slanted_plane(random, 0.6 * levels, near, width, height);
      random_rect(random, plane, width, height, 0.2, 0.3);
      plane.texture = noise_texture(random);
      scene.surfaces.push_back(plane);
      break;
    }
  }
  return scene;
}

// One source plane of one camera through its lens. The rectified view is read
// `shift` columns further on, which adds shift to every disparity of a right view.
void render_view(const Scene& scene, const LensModel& lens, bool right_view, int supersample, int shift,
                 Image8& luma, Image8& chroma) {
  int width = luma.width;
  int height = luma.height;
  double samples = static_cast<double>(supersample) * supersample;

  for (int v = 0; v < height; ++v) {
    for (int u = 0; u < width; ++u) {
      double sum = 0.0;
      for (int j = 0; j < supersample; ++j) {
        for (int i = 0; i < supersample; ++i) {
          double su = u + (i + 0.5) / supersample - 0.5;
          double sv = v + (j + 0.5) / supersample - 0.5;
          double x = 0.0;
          double y = 0.0;
          lens.invert(su, sv, x, y);
          if (shift != 0) x += shift;
          double yuv[3];
          colour_to_yuv(view_colour(scene, right_view, x, y), yuv);
          sum += yuv[0];
        }
      }
      luma.pixels[static_cast<size_t>(v) * width + u] = to_byte(sum / samples);
    }
  }

  // Chroma sample (i, j) is co-sited with luma (2i, 2j) and averages a 2x2 luma area there.
  for (int j = 0; j < height / 2; ++j) {
    for (int i = 0; i < width / 2; ++i) {
      double sum_u = 0.0;
      double sum_v = 0.0;
      for (int b = 0; b < supersample; ++b) {
        for (int a = 0; a < supersample; ++a) {
          double su = 2.0 * i - 1.0 + 2.0 * (a + 0.5) / supersample;
          double sv = 2.0 * j - 1.0 + 2.0 * (b + 0.5) / supersample;
          double x = 0.0;
          double y = 0.0;
          lens.invert(su, sv, x, y);
          if (shift != 0) x += shift;
          double yuv[3];
          colour_to_yuv(view_colour(scene, right_view, x, y), yuv);
          sum_u += yuv[1];
          sum_v += yuv[2];
        }
      }
      size_t offset = static_cast<size_t>(j) * width + 2 * i;
      chroma.pixels[offset] = to_byte(sum_u / samples);
      chroma.pixels[offset + 1] = to_byte(sum_v / samples);
    }
  }
}

int32_t saturate_int32(double value) {
  double rounded = std::floor(value + 0.5);
  if (rounded > static_cast<double>(std::numeric_limits<int32_t>::max())) {
    return std::numeric_limits<int32_t>::max();
  }
  if (rounded < static_cast<double>(std::numeric_limits<int32_t>::min())) {
    return std::numeric_limits<int32_t>::min();
  }
  return static_cast<int32_t>(rounded);
}

}  // namespace

// Lens models
void LensModel::map(double x, double y, double& u, double& v) const {
  double dx = x - center_x;
  double dy = y - center_y;
  switch (kind) {
    case MeshKind::kRadial: {
      double r2 = (dx * dx + dy * dy) / radius_squared;
      double factor = 1.0 + k1 * r2 + k2 * r2 * r2;
      u = center_x + dx * factor;
      v = center_y + dy * factor;
      return;
    }
    case MeshKind::kVertical:
      u = center_x + rotation_cos * dx - rotation_sin * dy;
      v = center_y + rotation_sin * dx + rotation_cos * dy + shear * dx;
      return;
    default:
      u = x;
      v = y;
      return;
  }
}

void LensModel::invert(double u, double v, double& x, double& y) const {
  x = u;
  y = v;
  if (kind != MeshKind::kRadial && kind != MeshKind::kVertical) return;
  const double step = 1e-4;
  for (int iteration = 0; iteration < 40; ++iteration) {
    double mu = 0.0;
    double mv = 0.0;
    map(x, y, mu, mv);
    double error_u = mu - u;
    double error_v = mv - v;
    double error = std::fabs(error_u) + std::fabs(error_v);
    if (error < 1e-9 || (iteration > 20 && error < 1e-6)) return;

    double ux = 0.0, vx = 0.0, uy = 0.0, vy = 0.0;
    map(x + step, y, ux, vx);
    map(x, y + step, uy, vy);
    double j11 = (ux - mu) / step;
    double j21 = (vx - mv) / step;
    double j12 = (uy - mu) / step;
    double j22 = (vy - mv) / step;
    double determinant = j11 * j22 - j12 * j21;
    x -= (j22 * error_u - j12 * error_v) / determinant;
    y -= (j11 * error_v - j21 * error_u) / determinant;
  }
  throw std::runtime_error("lens inversion did not converge");
}

LensModel make_lens(MeshKind kind, int width, int height, bool right_camera,
                    double vertical_shift) {
  LensModel lens;
  lens.kind = kind;
  lens.center_x = 0.5 * (width - 1);
  lens.center_y = 0.5 * (height - 1);
  switch (kind) {
    case MeshKind::kRadial:
      // Barrel-type mapping that keeps the rectified frame inside the source
      lens.k1 = right_camera ? -0.035 : -0.04;
      lens.k2 = right_camera ? 0.003 : 0.004;
      if (right_camera) {
        lens.center_x += 3.0;
        lens.center_y -= 2.0;
      }
      lens.radius_squared = lens.center_x * lens.center_x + lens.center_y * lens.center_y;
      break;
    case MeshKind::kVertical: {
      // Half the shift comes from a rotation and half from a vertical shear, so the
      // source moves by about the full shift at the left and right frame edges. On
      // narrow frames the rotation stops near 15 degrees and the shear takes the rest.
      double total = vertical_shift / std::max(1.0, lens.center_x);
      double rotation = std::min(0.5 * total, 0.25);
      double sign = right_camera ? -1.0 : 1.0;
      lens.rotation_sin = sign * rotation;
      lens.rotation_cos = std::sqrt(1.0 - rotation * rotation);
      lens.shear = sign * (total - rotation);
      break;
    }
    default:
      lens.kind = MeshKind::kIdentity;
      break;
  }
  return lens;
}

MeshGrid make_mesh(MeshKind kind, const LensModel& lens, int width, int height, uint64_t seed) {
  MeshGrid mesh;
  mesh.nodes_x = width / 16 + 1;
  mesh.nodes_y = height / 16 + 1;
  mesh.coords.resize(2 * static_cast<size_t>(mesh.nodes_x) * mesh.nodes_y);
  Random random(mix64(seed ^ 0x6d657368ull));

  for (int m = 0; m < mesh.nodes_y; ++m) {
    for (int n = 0; n < mesh.nodes_x; ++n) {
      double u = 16.0 * n;
      double v = 16.0 * m;
      if (kind == MeshKind::kRadial || kind == MeshKind::kVertical) lens.map(u, v, u, v);
      double node_x = 64.0 * u;
      double node_y = 64.0 * v;

      if (kind == MeshKind::kOutside) {
        // Side thirds point thousands of pixels left and right, the bottom quarter far
        // below and the top quarter of the middle far above, so every frame mixes
        // inside and outside pixels.
        if (3 * n < mesh.nodes_x) node_x = 64.0 * (u - 6000.0 - 37.0 * m);
        if (3 * n >= 2 * mesh.nodes_x) node_x = 64.0 * (u + 7000.0 + 53.0 * m);
        if (4 * m >= 3 * mesh.nodes_y) node_y = 64.0 * (v + 9000.0 + 11.0 * n);
        if (4 * m < mesh.nodes_y && 3 * n >= mesh.nodes_x && 3 * n < 2 * mesh.nodes_x) {
          node_y = 64.0 * (v - 3000.0);
        }
      } else if (kind == MeshKind::kExtreme) {
        static const int64_t kExtremes[] = {
            std::numeric_limits<int32_t>::max(),     std::numeric_limits<int32_t>::min(),
            std::numeric_limits<int32_t>::max() - 63, std::numeric_limits<int32_t>::min() + 64,
            int64_t{1} << 30,                          -(int64_t{1} << 30),
            0x7fffffc0,                                -0x7fffffc0,
        };
        double choice = random.uniform();
        if (choice < 0.4) {
          node_x += static_cast<double>(random.range(-64, 64));
          node_y += static_cast<double>(random.range(-64, 64));
        } else if (choice < 0.7) {
          double sign_x = random.uniform() < 0.5 ? -1.0 : 1.0;
          double sign_y = random.uniform() < 0.5 ? -1.0 : 1.0;
          node_x += 64.0 * sign_x * random.uniform(2000.0, 9000.0);
          node_y += 64.0 * sign_y * random.uniform(2000.0, 9000.0);
        } else {
          node_x = static_cast<double>(kExtremes[random.range(0, 7)]);
          node_y = static_cast<double>(kExtremes[random.range(0, 7)]);
        }
      }
      size_t index = 2 * (static_cast<size_t>(m) * mesh.nodes_x + n);
      mesh.coords[index] = saturate_int32(node_x);
      mesh.coords[index + 1] = saturate_int32(node_y);
    }
  }
  return mesh;
}

StereoFrame render_scene(const SceneParams& params) {
  if (params.width <= 0 || params.height <= 0 || params.width % 16 || params.height % 16) {
    throw std::invalid_argument("scene size must be a positive multiple of 16");
  }
  if (params.levels < 16 || params.supersample < 1) {
    throw std::invalid_argument("scene needs at least 16 levels and one sample");
  }
  if (params.disparity_base < 0) throw std::invalid_argument("disparity base below 0");
  Scene scene = build_scene(params);
  StereoFrame frame;
  frame.width = params.width;
  frame.height = params.height;

  Image8* planes[] = {&frame.left_y, &frame.left_uv, &frame.right_y, &frame.right_uv};
  for (int p = 0; p < 4; ++p) {
    planes[p]->width = params.width;
    planes[p]->height = (p & 1) ? params.height / 2 : params.height;
    planes[p]->pixels.assign(static_cast<size_t>(planes[p]->width) * planes[p]->height, 0);
  }

  LensModel left_lens = make_lens(params.left_mesh, params.width, params.height, false,
                                  params.vertical_shift);
  LensModel right_lens = make_lens(params.right_mesh, params.width, params.height, true,
                                   params.vertical_shift);
  render_view(scene, left_lens, false, params.supersample, 0, frame.left_y, frame.left_uv);
  render_view(scene, right_lens, true, params.supersample, params.disparity_base, frame.right_y, frame.right_uv);
  frame.left_mesh = make_mesh(params.left_mesh, left_lens, params.width, params.height,
                              params.seed);
  frame.right_mesh = make_mesh(params.right_mesh, right_lens, params.width, params.height,
                               params.seed + 1);

  // Ground truth and occlusion. The surfaces keep the disparities of the unshifted
  // scene, so the cover test works in its right coordinates.
  const int base = params.disparity_base;
  size_t pixels = static_cast<size_t>(params.width) * params.height;
  frame.truth_disparity.assign(pixels, 0.0);
  frame.occluded.assign(pixels, 0);
  for (int y = 0; y < params.height; ++y) {
    for (int x = 0; x < params.width; ++x) {
      int index = -1;
      double disparity = 0.0;
      left_visible(scene, x, y, index, disparity);
      size_t offset = static_cast<size_t>(y) * params.width + x;
      frame.truth_disparity[offset] = base != 0 ? disparity + base : disparity;

      double right_x = x - disparity;
      bool occluded = right_x - base < 0.0;
      if (!occluded) {
        int right_index = -1;
        double left_x = 0.0;
        double right_disparity = 0.0;
        right_visible(scene, right_x, y, right_index, left_x, right_disparity);
        occluded = right_disparity > disparity + 1e-6;
      }
      frame.occluded[offset] = occluded ? 1 : 0;
    }
  }
  return frame;
}

void store_plane(const Image8& image, uint8_t* destination, size_t stride) {
  for (int y = 0; y < image.height; ++y) {
    std::memcpy(destination + static_cast<size_t>(y) * stride,
                image.pixels.data() + static_cast<size_t>(y) * image.width, image.width);
  }
}

void store_mesh(const MeshGrid& mesh, uint8_t* destination, size_t stride) {
  for (int m = 0; m < mesh.nodes_y; ++m) {
    uint8_t* row = destination + static_cast<size_t>(m) * stride;
    for (int n = 0; n < mesh.nodes_x; ++n) {
      uint32_t values[2] = {static_cast<uint32_t>(mesh.x(n, m)), static_cast<uint32_t>(mesh.y(n, m))};
      for (int k = 0; k < 2; ++k) {
        for (int b = 0; b < 4; ++b) row[8 * n + 4 * k + b] = static_cast<uint8_t>(values[k] >> (8 * b));
      }
    }
  }
}

void yuv_to_rgb(int y, int u, int v, uint8_t rgb[3]) {
  double cb = u - 128.0;
  double cr = v - 128.0;
  rgb[0] = to_byte(y + 1.402 * cr);
  rgb[1] = to_byte(y - 0.344136 * cb - 0.714136 * cr);
  rgb[2] = to_byte(y + 1.772 * cb);
}

// Names
const char* scene_kind_name(SceneKind kind) {
  switch (kind) {
    case SceneKind::kSlanted: return "slanted";
    case SceneKind::kSteps: return "steps";
    case SceneKind::kPeriodic: return "periodic";
    case SceneKind::kFlat: return "flat";
    case SceneKind::kGray: return "gray";
    case SceneKind::kMixed: return "mixed";
  }
  return "unknown";
}

const char* mesh_kind_name(MeshKind kind) {
  switch (kind) {
    case MeshKind::kIdentity: return "identity";
    case MeshKind::kRadial: return "radial";
    case MeshKind::kVertical: return "vertical";
    case MeshKind::kOutside: return "outside";
    case MeshKind::kExtreme: return "extreme";
  }
  return "unknown";
}

bool parse_scene_kind(const std::string& text, SceneKind& kind) {
  const SceneKind kinds[] = {SceneKind::kSlanted, SceneKind::kSteps, SceneKind::kPeriodic,
                             SceneKind::kFlat,    SceneKind::kGray,  SceneKind::kMixed};
  for (SceneKind candidate : kinds) {
    if (text == scene_kind_name(candidate)) {
      kind = candidate;
      return true;
    }
  }
  return false;
}

bool parse_mesh_kind(const std::string& text, MeshKind& kind) {
  const MeshKind kinds[] = {MeshKind::kIdentity, MeshKind::kRadial, MeshKind::kVertical,
                            MeshKind::kOutside, MeshKind::kExtreme};
  for (MeshKind candidate : kinds) {
    if (text == mesh_kind_name(candidate)) {
      kind = candidate;
      return true;
    }
  }
  return false;
}

std::vector<SceneParams> accuracy_scenes(int disparity_base) {
  const SceneKind kinds[] = {SceneKind::kSlanted, SceneKind::kSteps, SceneKind::kPeriodic, SceneKind::kFlat};
  std::vector<SceneParams> scenes;
  for (SceneKind kind : kinds) {
    SceneParams params;
    params.width = 320;
    params.height = 240;
    params.levels = 64;
    params.kind = kind;
    params.seed = kAccuracySceneSeed + scenes.size();
    params.disparity_base = disparity_base;
    scenes.push_back(params);
  }
  return scenes;
}

std::vector<TuningScene> tuning_scenes() {
  const SceneKind kinds[] = {SceneKind::kSlanted, SceneKind::kSteps, SceneKind::kPeriodic, SceneKind::kFlat};
  std::vector<TuningScene> scenes;
  for (uint64_t k = 0; k < 4; ++k) {
    for (int n = 0; n < kTuningScenesPerKind; ++n) {
      TuningScene scene;
      scene.params.width = 320;
      scene.params.height = 240;
      scene.params.levels = 64;
      scene.params.kind = kinds[k];
      scene.params.seed = kTuningSceneSeed + kTuningKindSeedStep * k + static_cast<uint64_t>(n);
      scene.name = std::string(scene_kind_name(scene.params.kind)) + "-" + std::to_string(n + 1);
      scene.group = n;
      scenes.push_back(scene);
    }
  }
  return scenes;
}

std::vector<std::string> tuning_scenes_in_accuracy_set() {
  std::vector<std::string> names;
  for (const TuningScene& scene : tuning_scenes()) {
    for (const SceneParams& held : accuracy_scenes()) {
      if (same_scene(scene.params, held)) names.push_back(scene.name);
    }
  }
  return names;
}

// The vertical shift is left out because it only acts on the vertical mesh
bool same_scene(const SceneParams& first, const SceneParams& second) {
  bool vertical = first.left_mesh == MeshKind::kVertical || first.right_mesh == MeshKind::kVertical;
  return first.width == second.width && first.height == second.height && first.levels == second.levels &&
         first.kind == second.kind && first.left_mesh == second.left_mesh && first.right_mesh == second.right_mesh &&
         first.seed == second.seed && first.supersample == second.supersample &&
         first.disparity_base == second.disparity_base && (!vertical || first.vertical_shift == second.vertical_shift);
}

}  // namespace tmk
