// Top-level harness: one test from the command line, or the test list
#include <fcntl.h>
#include <signal.h>
#include <sys/stat.h>
#include <sys/wait.h>
#include <unistd.h>

#include <algorithm>
#include <chrono>
#include <cstdio>
#include <cstdlib>
#include <fstream>
#include <map>
#include <set>
#include <sstream>
#include <string>
#include <thread>
#include <vector>

#include "tb_tests.h"
#include "verilated.h"

namespace {

void usage() {
  std::printf(
      "usage: tmk_harness [test options] | --list FILE --features FILE --known FILE --logs DIR [--jobs N] [--only NAMES]\n"
      "  [--first NAMES] (these tests start first, in the order given)\n"
      "test options:\n"
      "  --name NAME --scenario frame|errors|reset|regs|config|abort|overrun|records|held-abort\n"
      "  --width W --height H --ndisp D --scene KIND --chroma rendered|random --left-mesh KIND --right-mesh KIND\n"
      "  --shift ROWS (scene kinds of the model, and top: random luma whose right view is the left one moved by\n"
      "  disparity base + ndisp-1)\n"
      "  --disparity-base LEVELS (every true disparity of the rendered scenes that many levels larger)\n"
      "  --band COLUMNS (columns by which the band mesh moves the identity left, 20 by default)\n"
      "  (mesh kinds of the model, rowup: identity moved up by one source row, and upleft: moved up by one\n"
      "  row and left by one column, fan: identity down to the middle node row, then a steep vertical shear,\n"
      "  band: identity moved left by --band columns, so that output columns 0 to band-1 lie outside)\n"
      "  --seed N --memory ideal|random|fixed --aw-after-w --layout plain|padded|page --frames N --back-to-back --vary\n"
      "  --close-delay CYCLES (from each rise of irq_o to the close of the ended frame's traffic count)\n"
      "  --write-pending REGISTER[,REGISTER...] (with --back-to-back: these registers keep the running frame's value\n"
      "  until the next START is pending, and are then written with the next frame's)\n"
      "  --b-latency CYCLES (added to every B response) --r-latency CYCLES (added to every read burst)\n"
      "  --stop-at-read-limit (every R error, B error or ABORT that stops the requests must meet all 16 read\n"
      "  IDs in flight)\n"
      "  --hold-pattern aw|w|b:LOW/HIGH (held LOW cycles of every\n"
      "  LOW + HIGH), or b-disparity-last|b-confidence-last:CYCLES (the B response of that plane's last burst\n"
      "  held CYCLES longer)\n"
      "  --randomize (size, range, scene, meshes and every register setting drawn from the seed; a --width or\n"
      "  --ndisp given is kept)\n"
      "  --error rd|wr:slverr|decerr|exokay[:row=R|:burst=N|:last|:conf] --pending --reset-order port|abort\n"
      "  --reset-at POINT (points of held-abort rounds without holds, a reset and a clean frame each, instead of\n"
      "  one reset at half the write beats)\n"
      "  --reset-when w-owed|w-mid-burst|b-owed|aw-waiting --starve-at ROW:CYCLES (R withheld from output row ROW)\n"
      "  --set REGISTER=VALUE[,VALUE...] (one value per frame, repeating; also CENSUS=random, CENSUS=unused,\n"
      "  WEIGHTS=random, and SGM_CTRL=random for SGM mode with P1 and P2 drawn from the seed)\n"
      "  --compare all|disp|none\n"
      "  --limit CYCLES_PER_PIXEL --accuracy --refine-check --expect-invalid-row Y --expect-top-level\n"
      "  (valid pixels whose winner is ndisp-1 in every frame) --timeout CYCLES\n"
      "  --expect-gray --expect-unique ties|ratio|margin[,...] --expect-weights N\n"
      "  --aborts ROUND,... (held-abort rounds: clean, or a point start+N, reads=N, src=R or row=R with\n"
      "  /ar /r /b /aw /w /err /pend /clean; N may be a range A..B or A..B:STEP, R below 0 counts from the last\n"
      "  row, /clean follows each round of a range with a clean frame;\n"
      "  reads=N+C, src=R+C and row=R+C abort exactly C cycles after the point, C a number or a range;\n"
      "  tail:GAP, also for --reset-at, runs a calibration frame of a 16 by 16 configuration and places start+N\n"
      "  points at most GAP cycles apart over the window of its phantom column steps)\n");
}

std::vector<std::string> split_commas(const std::string& text) {
  std::vector<std::string> parts;
  std::stringstream in(text);
  std::string part;
  while (std::getline(in, part, ',')) {
    if (!part.empty()) {
      parts.push_back(part);
    }
  }
  return parts;
}

bool parse_test(const std::vector<std::string>& args, tb::Options& o) {
  for (size_t i = 0; i < args.size(); ++i) {
    const std::string& a = args[i];
    auto value = [&]() -> std::string {
      if (i + 1 >= args.size()) {
        std::printf("option %s needs a value\n", a.c_str());
        std::exit(2);
      }
      return args[++i];
    };
    if (a.rfind("+", 0) == 0) {
      continue;  // Verilator plusargs
    } else if (a == "--name") {
      o.name = value();
    } else if (a == "--scenario") {
      o.scenario = value();
    } else if (a == "--width") {
      o.width = std::atoi(value().c_str());
      o.width_given = true;
    } else if (a == "--height") {
      o.height = std::atoi(value().c_str());
    } else if (a == "--ndisp") {
      o.ndisp = std::atoi(value().c_str());
      o.ndisp_given = true;
    } else if (a == "--scene") {
      o.scene = value();
    } else if (a == "--chroma") {
      o.chroma = value();
      if (o.chroma != "rendered" && o.chroma != "random") {
        std::printf("--chroma takes rendered or random, not %s\n", o.chroma.c_str());
        return false;
      }
    } else if (a == "--left-mesh") {
      o.left_mesh = value();
    } else if (a == "--right-mesh") {
      o.right_mesh = value();
    } else if (a == "--shift") {
      o.vertical_shift = std::atof(value().c_str());
    } else if (a == "--disparity-base") {
      std::string text = value();
      char* end = nullptr;
      o.disparity_base = static_cast<int>(std::strtol(text.c_str(), &end, 10));
      if (text.empty() || *end != '\0' || o.disparity_base < 0 || o.disparity_base > 255) {
        std::printf("--disparity-base needs a level from 0 to 255\n");
        return false;
      }
    } else if (a == "--band") {
      std::string text = value();
      char* end = nullptr;
      o.band = static_cast<int>(std::strtol(text.c_str(), &end, 10));
      if (text.empty() || *end != '\0' || o.band < 1 || o.band > 1280) {
        std::printf("--band needs a column count from 1 to 1280\n");
        return false;
      }
    } else if (a == "--seed") {
      o.seed = std::strtoull(value().c_str(), nullptr, 0);
    } else if (a == "--memory") {
      o.memory = value();
    } else if (a == "--layout") {
      o.layout = value();
    } else if (a == "--frames") {
      o.frames = std::atoi(value().c_str());
    } else if (a == "--back-to-back") {
      o.back_to_back = true;
    } else if (a == "--close-delay") {
      o.close_delay = static_cast<uint32_t>(std::strtoul(value().c_str(), nullptr, 0));
    } else if (a == "--vary") {
      o.vary = true;
    } else if (a == "--write-pending") {
      std::vector<std::string> names = split_commas(value());
      if (names.empty()) {
        std::printf("--write-pending needs register names\n");
        return false;
      }
      o.write_pending.insert(o.write_pending.end(), names.begin(), names.end());
    } else if (a == "--randomize") {
      o.randomize = true;
    } else if (a == "--error") {
      o.errors.push_back(value());
    } else if (a == "--pending") {
      o.pending = true;
    } else if (a == "--reset-order") {
      o.reset_order = value();
    } else if (a == "--reset-at") {
      o.reset_at = value();
    } else if (a == "--set") {
      o.settings.push_back(value());
    } else if (a == "--compare") {
      o.compare = value();
    } else if (a == "--limit") {
      o.limit = std::atof(value().c_str());
    } else if (a == "--accuracy") {
      o.accuracy = true;
    } else if (a == "--refine-check") {
      o.refine_check = true;
    } else if (a == "--aw-after-w") {
      o.aw_after_w = true;
    } else if (a == "--b-latency") {
      o.b_latency = static_cast<uint32_t>(std::strtoul(value().c_str(), nullptr, 0));
    } else if (a == "--r-latency") {
      o.r_latency = static_cast<uint32_t>(std::strtoul(value().c_str(), nullptr, 0));
    } else if (a == "--stop-at-read-limit") {
      o.stop_at_read_limit = true;
    } else if (a == "--hold-pattern") {
      o.hold_patterns.push_back(value());
    } else if (a == "--reset-when") {
      o.reset_when = value();
    } else if (a == "--starve-at") {
      std::string text = value();
      size_t colon = text.find(':');
      if (colon == std::string::npos) {
        std::printf("--starve-at needs ROW:CYCLES\n");
        return false;
      }
      o.starve_row = std::atoi(text.substr(0, colon).c_str());
      o.starve_cycles = std::strtoull(text.substr(colon + 1).c_str(), nullptr, 0);
    } else if (a == "--expect-invalid-row") {
      std::string row = value();
      char* end = nullptr;
      o.expect_invalid_row = static_cast<int>(std::strtol(row.c_str(), &end, 10));
      if (row.empty() || *end != '\0' || o.expect_invalid_row < 0) {
        std::printf("--expect-invalid-row needs a row number\n");
        return false;
      }
    } else if (a == "--expect-weights") {
      std::string count = value();
      char* end = nullptr;
      o.expect_weights = static_cast<int>(std::strtol(count.c_str(), &end, 10));
      if (count.empty() || *end != '\0' || o.expect_weights < 1 || o.expect_weights > 33) {
        std::printf("--expect-weights needs a count of distances from 1 to 33\n");
        return false;
      }
    } else if (a == "--expect-top-level") {
      o.expect_top_level = true;
    } else if (a == "--expect-gray") {
      o.expect_gray = true;
    } else if (a == "--expect-unique") {
      std::vector<std::string> kinds = split_commas(value());
      for (const std::string& kind : kinds) {
        if (kind != "ties" && kind != "ratio" && kind != "margin") {
          std::printf("--expect-unique takes ties, ratio or margin, not %s\n", kind.c_str());
          return false;
        }
      }
      if (kinds.empty()) {
        std::printf("--expect-unique needs ties, ratio or margin\n");
        return false;
      }
      o.expect_unique.insert(o.expect_unique.end(), kinds.begin(), kinds.end());
    } else if (a == "--aborts") {
      o.aborts = value();
    } else if (a == "--timeout") {
      o.timeout = std::strtoull(value().c_str(), nullptr, 0);
    } else {
      std::printf("unknown option %s\n", a.c_str());
      return false;
    }
  }
  return true;
}

std::vector<std::string> words(const std::string& line) {
  std::istringstream in(line);
  std::vector<std::string> out;
  std::string word;
  while (in >> word) {
    out.push_back(word);
  }
  return out;
}

struct ListedTest {
  std::string name;
  std::vector<std::string> features;
  std::vector<std::string> args;
};

struct Running {
  size_t index;
  pid_t pid;
  std::chrono::steady_clock::time_point started;
};

const std::set<std::string> kFeatureNames = {"regs", "path",   "mesh",   "census", "refine", "conf",
                                              "lr",   "median", "errors", "reset",  "sgm",
                                              "offset"};

int run_list(const std::string& self, const std::map<std::string, std::string>& flags) {
  auto flag = [&](const char* key) {
    auto it = flags.find(key);
    return it == flags.end() ? std::string() : it->second;
  };
  std::ifstream list_file(flag("--list"));
  std::ifstream feature_file(flag("--features"));
  std::ifstream known_file(flag("--known"));
  std::string logs = flag("--logs");
  if (!list_file || !feature_file || !known_file || logs.empty()) {
    std::printf("FAIL: the test list, the feature list, the known-issue list and a log folder are all needed\n");
    return 1;
  }
  mkdir(logs.c_str(), 0755);
  int jobs = flag("--jobs").empty() ? 1 : std::max(1, std::atoi(flag("--jobs").c_str()));
  long wall_limit = flag("--wall").empty() ? 1800 : std::atol(flag("--wall").c_str());
  std::set<std::string> only;
  for (const std::string& name : split_commas(flag("--only"))) {
    only.insert(name);
  }

  std::set<std::string> built;
  std::string line;
  while (std::getline(feature_file, line)) {
    std::vector<std::string> w = words(line.substr(0, line.find('#')));
    built.insert(w.begin(), w.end());
  }
  std::map<std::string, std::string> known;
  while (std::getline(known_file, line)) {
    std::vector<std::string> w = words(line.substr(0, line.find('#')));
    if (!w.empty()) {
      known[w[0]] = line.substr(line.find(w[0]) + w[0].size());
    }
  }

  std::vector<ListedTest> tests;
  std::set<std::string> list_names;
  int line_number = 0;
  bool list_ok = true;
  while (std::getline(list_file, line)) {
    ++line_number;
    std::vector<std::string> w = words(line.substr(0, line.find('#')));
    if (w.empty()) {
      continue;
    }
    if (w.size() < 2) {
      std::printf("FAIL: test list line %d has no feature column\n", line_number);
      list_ok = false;
      continue;
    }
    ListedTest test;
    test.name = w[0];
    test.features = split_commas(w[1]);
    for (const std::string& feature : test.features) {
      if (!kFeatureNames.count(feature)) {
        std::printf("FAIL: test list line %d names an unknown feature %s\n", line_number, feature.c_str());
        list_ok = false;
      }
    }
    test.args.assign(w.begin() + 2, w.end());
    tb::Options probe;
    if (!parse_test(test.args, probe)) {
      std::printf("FAIL: test list line %d does not parse\n", line_number);
      list_ok = false;
      continue;
    }
    list_names.insert(test.name);
    if (only.empty() || only.count(test.name)) {
      tests.push_back(test);
    }
  }
  for (const auto& entry : known) {
    bool listed = false;
    for (const ListedTest& test : tests) {
      listed |= test.name == entry.first;
    }
    if (!listed && only.empty()) {
      std::printf("FAIL: known issue %s names no test of the list\n", entry.first.c_str());
      list_ok = false;
    }
  }

  std::vector<std::string> outcome(tests.size());
  std::vector<size_t> queue;
  for (size_t i = 0; i < tests.size(); ++i) {
    std::string missing;
    for (const std::string& feature : tests[i].features) {
      if (!built.count(feature)) {
        missing += (missing.empty() ? "" : ", ") + feature;
      }
    }
    if (!missing.empty()) {
      outcome[i] = "not run: feature " + missing + " not built";
      std::printf("%-32s %s\n", tests[i].name.c_str(), outcome[i].c_str());
    } else {
      queue.push_back(i);
    }
  }

  // The longest tests start first, so that none of them is left to run alone
  // at the end
  std::vector<std::string> first = split_commas(flag("--first"));
  for (auto name = first.rbegin(); name != first.rend(); ++name) {
    if (!list_names.count(*name)) {
      std::printf("FAIL: --first names %s, which is no test of the list\n", name->c_str());
      list_ok = false;
    }
    auto found = std::find_if(queue.begin(), queue.end(), [&](size_t i) { return tests[i].name == *name; });
    if (found != queue.end()) {
      std::rotate(queue.begin(), found, found + 1);
    }
  }

  std::vector<Running> running;
  size_t next = 0;
  std::fflush(stdout);
  while (next < queue.size() || !running.empty()) {
    while (next < queue.size() && static_cast<int>(running.size()) < jobs) {
      size_t index = queue[next++];
      const ListedTest& test = tests[index];
      std::string log = logs + "/" + test.name + ".log";
      pid_t pid = fork();
      if (pid == 0) {
        int fd = open(log.c_str(), O_WRONLY | O_CREAT | O_TRUNC, 0644);
        dup2(fd, 1);
        dup2(fd, 2);
        std::vector<std::string> args = {self, "--name", test.name};
        args.insert(args.end(), test.args.begin(), test.args.end());
        std::vector<char*> argv;
        for (std::string& arg : args) {
          argv.push_back(&arg[0]);
        }
        argv.push_back(nullptr);
        execv(self.c_str(), argv.data());
        _exit(127);
      }
      running.push_back({index, pid, std::chrono::steady_clock::now()});
    }
    std::this_thread::sleep_for(std::chrono::milliseconds(50));
    for (size_t r = 0; r < running.size();) {
      int status = 0;
      pid_t done = waitpid(running[r].pid, &status, WNOHANG);
      long seconds = std::chrono::duration_cast<std::chrono::seconds>(std::chrono::steady_clock::now() -
                                                                        running[r].started)
                         .count();
      if (done == 0 && seconds > wall_limit) {
        kill(running[r].pid, SIGKILL);
        waitpid(running[r].pid, &status, 0);
        outcome[running[r].index] = "FAIL (time-out after " + std::to_string(wall_limit) + " s)";
      } else if (done == 0) {
        ++r;
        continue;
      } else if (WIFEXITED(status) && WEXITSTATUS(status) == 0) {
        outcome[running[r].index] = "PASS";
      } else if (WIFEXITED(status)) {
        outcome[running[r].index] = "FAIL (exit " + std::to_string(WEXITSTATUS(status)) + ")";
      } else {
        outcome[running[r].index] = "FAIL (signal " + std::to_string(WTERMSIG(status)) + ")";
      }
      const ListedTest& test = tests[running[r].index];
      std::string& result = outcome[running[r].index];
      if (known.count(test.name)) {
        result = (result == "PASS" ? "PASS, listed as known issue:" : "KNOWN ISSUE " + result + ":") + known[test.name];
      }
      std::printf("%-32s %s (%ld s, %s/%s.log)\n", test.name.c_str(), result.c_str(), seconds, logs.c_str(),
                  test.name.c_str());
      std::fflush(stdout);
      running.erase(running.begin() + static_cast<long>(r));
    }
  }

  int passed = 0;
  int failed = 0;
  int known_failed = 0;
  int not_run = 0;
  for (const std::string& result : outcome) {
    if (result.rfind("PASS", 0) == 0) {
      ++passed;
    } else if (result.rfind("KNOWN", 0) == 0) {
      ++known_failed;
    } else if (result.rfind("not run", 0) == 0) {
      ++not_run;
    } else {
      ++failed;
    }
  }
  std::printf("top-level tests: %d passed, %d failed, %d known issues, %d not run (feature not built)\n", passed, failed,
              known_failed, not_run);
  // A list that runs nothing has checked nothing, and a test that could not
  // run has checked nothing either
  if (passed + failed + known_failed == 0) {
    std::printf("FAIL: no test of the list ran\n");
    return 1;
  }
  if (not_run) {
    std::printf("FAIL: %d %s not run because a feature is not built\n", not_run, not_run == 1 ? "test" : "tests");
  }
  return (failed == 0 && not_run == 0 && list_ok) ? 0 : 1;
}

}  // namespace

int main(int argc, char** argv) {
  // Logs stay complete when a test is killed at its wall-clock limit
  std::setvbuf(stdout, nullptr, _IOLBF, 0);
  std::vector<std::string> args(argv + 1, argv + argc);
  if (!args.empty() && (args[0] == "--help" || args[0] == "-h")) {
    usage();
    return 0;
  }
  for (const std::string& arg : args) {
    if (arg == "--list") {
      std::map<std::string, std::string> flags;
      for (size_t i = 0; i + 1 < args.size(); i += 2) {
        flags[args[i]] = args[i + 1];
      }
      char self[4096];
      ssize_t length = readlink("/proc/self/exe", self, sizeof self - 1);
      if (length <= 0) {
        std::printf("FAIL: cannot find the harness executable\n");
        return 1;
      }
      self[length] = 0;
      return run_list(self, flags);
    }
  }
  tb::Options options;
  if (!parse_test(args, options)) {
    usage();
    return 2;
  }
  uint64_t failures = tb::run_test(argc, argv, options);
  if (failures) {
    std::printf("FAIL %s: %llu failures\n", options.name.c_str(), static_cast<unsigned long long>(failures));
    return 1;
  }
  std::printf("PASS %s\n", options.name.c_str());
  return 0;
}
