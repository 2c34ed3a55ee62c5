// tmk_render: writes a rendered stereo scene as PGM, PPM and raw files
#include <cmath>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <filesystem>
#include <string>
#include <vector>

#include "tmk_scene.h"

namespace {

void usage() {
  std::fprintf(stderr,
               "usage: tmk_render --out PREFIX [--kind slanted|steps|periodic|flat|gray|mixed]\n"
               "                  [--width W] [--height H] [--levels L] [--seed N]\n"
               "                  [--mesh-left KIND] [--mesh-right KIND] [--supersample S]\n"
               "                  [--shift ROWS] [--disparity-base LEVELS]\n"
               "mesh kinds: identity radial vertical outside extreme\n");
}

bool write_file(const std::string& path, const std::string& header, const uint8_t* data,
                size_t size) {
  FILE* file = std::fopen(path.c_str(), "wb");
  if (!file) {
    std::perror(path.c_str());
    return false;
  }
  bool ok = std::fwrite(header.data(), 1, header.size(), file) == header.size();
  ok = ok && std::fwrite(data, 1, size, file) == size;
  ok = std::fclose(file) == 0 && ok;
  if (!ok) std::fprintf(stderr, "%s: write failed\n", path.c_str());
  return ok;
}

bool write_pgm(const std::string& path, const tmk::Image8& image) {
  std::string header = "P5\n" + std::to_string(image.width) + " " + std::to_string(image.height) +
                       "\n255\n";
  return write_file(path, header, image.pixels.data(), image.pixels.size());
}

bool write_colour(const std::string& path, const tmk::Image8& luma, const tmk::Image8& chroma) {
  std::vector<uint8_t> rgb(static_cast<size_t>(luma.width) * luma.height * 3);
  for (int y = 0; y < luma.height; ++y) {
    for (int x = 0; x < luma.width; ++x) {
      int cx = (x + 1) / 2;
      int cy = (y + 1) / 2;
      if (2 * cx >= luma.width) cx = luma.width / 2 - 1;
      if (2 * cy >= luma.height) cy = luma.height / 2 - 1;
      int u = chroma.at(2 * cx, cy);
      int v = chroma.at(2 * cx + 1, cy);
      tmk::yuv_to_rgb(luma.at(x, y), u, v, &rgb[3 * (static_cast<size_t>(y) * luma.width + x)]);
    }
  }
  std::string header = "P6\n" + std::to_string(luma.width) + " " + std::to_string(luma.height) +
                       "\n255\n";
  return write_file(path, header, rgb.data(), rgb.size());
}

}  // namespace

int main(int argc, char** argv) {
  tmk::SceneParams params;
  std::string prefix;
  for (int i = 1; i < argc; ++i) {
    std::string option = argv[i];
    if (i + 1 >= argc) {
      usage();
      return 2;
    }
    std::string value = argv[++i];
    if (option == "--out") {
      prefix = value;
    } else if (option == "--kind") {
      if (!tmk::parse_scene_kind(value, params.kind)) {
        usage();
        return 2;
      }
    } else if (option == "--mesh-left") {
      if (!tmk::parse_mesh_kind(value, params.left_mesh)) {
        usage();
        return 2;
      }
    } else if (option == "--mesh-right") {
      if (!tmk::parse_mesh_kind(value, params.right_mesh)) {
        usage();
        return 2;
      }
    } else if (option == "--width") {
      params.width = std::atoi(value.c_str());
    } else if (option == "--height") {
      params.height = std::atoi(value.c_str());
    } else if (option == "--levels") {
      params.levels = std::atoi(value.c_str());
    } else if (option == "--seed") {
      params.seed = std::strtoull(value.c_str(), nullptr, 0);
    } else if (option == "--supersample") {
      params.supersample = std::atoi(value.c_str());
    } else if (option == "--shift") {
      params.vertical_shift = std::atof(value.c_str());
    } else if (option == "--disparity-base") {
      params.disparity_base = std::atoi(value.c_str());
    } else {
      usage();
      return 2;
    }
  }
  if (prefix.empty()) {
    usage();
    return 2;
  }

  std::filesystem::path folder = std::filesystem::path(prefix).parent_path();
  std::error_code error_code;
  if (!folder.empty()) std::filesystem::create_directories(folder, error_code);

  tmk::StereoFrame frame;
  try {
    frame = tmk::render_scene(params);
  } catch (const std::exception& error) {
    std::fprintf(stderr, "tmk_render: %s\n", error.what());
    return 1;
  }

  // Inspection images
  bool ok = write_pgm(prefix + "_left_y.pgm", frame.left_y);
  ok = write_pgm(prefix + "_right_y.pgm", frame.right_y) && ok;
  ok = write_colour(prefix + "_left.ppm", frame.left_y, frame.left_uv) && ok;
  ok = write_colour(prefix + "_right.ppm", frame.right_y, frame.right_uv) && ok;

  tmk::Image8 truth;
  truth.width = frame.width;
  truth.height = frame.height;
  truth.pixels.resize(frame.truth_disparity.size());
  tmk::Image8 occlusion = truth;
  for (size_t i = 0; i < truth.pixels.size(); ++i) {
    double scaled = frame.truth_disparity[i] * 255.0 / params.levels;
    truth.pixels[i] = static_cast<uint8_t>(std::fmin(255.0, std::fmax(0.0, std::floor(scaled + 0.5))));
    occlusion.pixels[i] = frame.occluded[i] ? 255 : 0;
  }
  ok = write_pgm(prefix + "_truth.pgm", truth) && ok;
  ok = write_pgm(prefix + "_occluded.pgm", occlusion) && ok;

  // Raw planes, meshes (8 bytes a node, little-endian) and truth (little-endian doubles)
  ok = write_file(prefix + "_left_y.raw", "", frame.left_y.pixels.data(), frame.left_y.pixels.size()) && ok;
  ok = write_file(prefix + "_left_uv.raw", "", frame.left_uv.pixels.data(), frame.left_uv.pixels.size()) && ok;
  ok = write_file(prefix + "_right_y.raw", "", frame.right_y.pixels.data(), frame.right_y.pixels.size()) && ok;
  const tmk::MeshGrid* meshes[] = {&frame.left_mesh, &frame.right_mesh};
  const char* mesh_names[] = {"_left_mesh.raw", "_right_mesh.raw"};
  for (int k = 0; k < 2; ++k) {
    std::vector<uint8_t> bytes(static_cast<size_t>(meshes[k]->nodes_x) * meshes[k]->nodes_y * 8);
    tmk::store_mesh(*meshes[k], bytes.data(), static_cast<size_t>(meshes[k]->nodes_x) * 8);
    ok = write_file(prefix + mesh_names[k], "", bytes.data(), bytes.size()) && ok;
  }
  std::vector<uint8_t> truth_bytes(frame.truth_disparity.size() * 8);
  for (size_t i = 0; i < frame.truth_disparity.size(); ++i) {
    uint64_t bits = 0;
    std::memcpy(&bits, &frame.truth_disparity[i], 8);
    for (int b = 0; b < 8; ++b) truth_bytes[8 * i + b] = static_cast<uint8_t>(bits >> (8 * b));
  }
  ok = write_file(prefix + "_truth.raw", "", truth_bytes.data(), truth_bytes.size()) && ok;
  ok = write_file(prefix + "_occluded.raw", "", frame.occluded.data(), frame.occluded.size()) && ok;

  size_t occluded = 0;
  for (uint8_t flag : frame.occluded) occluded += flag;
  std::printf("%s %dx%d levels %d base %d seed %llu meshes %s/%s: %zu of %zu pixels occluded\n",
              tmk::scene_kind_name(params.kind), frame.width, frame.height, params.levels, params.disparity_base,
              static_cast<unsigned long long>(params.seed), tmk::mesh_kind_name(params.left_mesh),
              tmk::mesh_kind_name(params.right_mesh), occluded, frame.occluded.size());
  return ok ? 0 : 1;
}
