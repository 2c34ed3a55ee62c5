// Top-level test scenarios
#pragma once

#include <cstdint>
#include <string>
#include <vector>

namespace tb {

struct Options {
  std::string name = "adhoc";
  std::string scenario = "frame";
  int width = 64;
  int height = 32;
  int ndisp = 32;
  std::string scene = "mixed";
  // "random" replaces the rendered left chroma by random bytes, so that colour
  // distances reach the whole range of 0 to 765
  std::string chroma = "rendered";
  std::string left_mesh = "identity";
  std::string right_mesh = "identity";
  double vertical_shift = 40.0;
  // Levels added to every true disparity of the rendered scenes
  int disparity_base = 0;
  // Source columns by which the band mesh moves the identity left
  int band = 20;
  uint64_t seed = 1;
  std::string memory = "random";
  std::vector<std::string> errors;
  std::string reset_order;
  // Point of the reset in the reset scenario, in the syntax of a held-abort round
  std::string reset_at;
  int frames = 1;
  bool back_to_back = false;
  // Cycles from each rise of irq_o to the close of the ended frame's count
  uint32_t close_delay = 0;
  bool vary = false;
  // Registers that a back-to-back run writes only once the next START is
  // pending, each holding the running frame's value until then
  std::vector<std::string> write_pending;
  bool randomize = false;
  // Kept by --randomize when given on the command line
  bool width_given = false;
  bool ndisp_given = false;
  bool pending = false;
  std::vector<std::string> settings;
  std::string layout = "plain";
  std::string compare = "all";
  double limit = 0.0;
  bool accuracy = false;
  bool refine_check = false;
  bool aw_after_w = false;
  // Cycles added to every B response's latency, and to every read burst's
  uint32_t b_latency = 0;
  uint32_t r_latency = 0;
  // Every R error, B error or ABORT that stops the requests must come while
  // all read IDs are in flight
  bool stop_at_read_limit = false;
  // Channel holds, each CHANNEL:LOW/HIGH (aw, w or b held LOW cycles in every LOW + HIGH)
  std::vector<std::string> hold_patterns;
  // What the reset scenario waits for before the reset: w-owed, b-owed or aw-waiting
  std::string reset_when;
  // Output row at which R is withheld, and for how many cycles, so that the engine starves
  int starve_row = -1;
  uint64_t starve_cycles = 0;
  int expect_invalid_row = -1;
  // Every frame must have valid output pixels whose winner is ndisp-1
  bool expect_top_level = false;
  // The specification's outcome of a uniform gray frame, read from memory
  bool expect_gray = false;
  // What each frame must show of the uniqueness and margin tests: ties, ratio, margin
  std::vector<std::string> expect_unique;
  // Colour distances 0 to N-1 (32 stands for 32 and beyond) that each pass must
  // meet between a pixel and a neighbour inside the frame, 0 for no check
  int expect_weights = 0;
  // Rounds of the held-abort scenario, comma-separated
  std::string aborts;
  uint64_t timeout = 0;
};

// Runs one test in this process. Returns the number of failures.
uint64_t run_test(int argc, char** argv, const Options& options);

}  // namespace tb
