// Candidate traceback codes, measured over the pointer matrices that tb_ptr_dump writes. Each
// candidate codes every job shape at 16, 32 and 64 PEs in the three modes, and the table gives
// its store bits against raw pointer bits in the worst case. Blocks, segments and lane padding
// are those of the store.
#include <algorithm>
#include <array>
#include <cstdio>
#include <cstdlib>
#include <string>
#include <vector>

namespace {

constexpr int kBlockSteps = 32;
constexpr int kLaneBits = 32;
constexpr int kGroup = 4;
constexpr int kSrcZero = 0;
constexpr int kSrcDiag = 1;
constexpr int kSrcE = 2;
constexpr int kSrcF = 3;
constexpr int kPrimary[4] = {6, 11, 0, 1};
constexpr int kSecondary[4] = {5, 9, 1, 5};

struct Pair {
  int mode = 0;
  int rows = 0;
  int width = 0;
  int band_lo = 0;
  int target_len = 0;
  std::vector<int> ptr;  // -1 outside the window
  std::vector<int> path_low;  // columns of the alignment's path in each row, -1 without
  std::vector<int> path_high;

  int at(int i, int m) const {
    if (i < 0 || i >= rows || m < 0 || m >= width) return -1;
    return ptr[static_cast<size_t>(i) * width + m];
  }
};

std::vector<Pair> load(const std::string& file, int mode) {
  std::vector<Pair> pairs;
  FILE* in = fopen(file.c_str(), "r");
  if (!in) {
    fprintf(stderr, "cannot read %s\n", file.c_str());
    exit(1);
  }
  std::vector<char> line(1 << 16);
  while (fgets(line.data(), static_cast<int>(line.size()), in)) {
    Pair pair;
    int end_row = 0;
    int end_col = 0;
    pair.mode = mode;
    if (sscanf(line.data(), "pair %d %d %d %d %d %d", &pair.rows, &pair.width, &pair.band_lo,
               &pair.target_len, &end_row, &end_col) != 6) {
      fprintf(stderr, "%s: malformed pair line\n", file.c_str());
      exit(1);
    }
    pair.ptr.resize(static_cast<size_t>(pair.rows) * pair.width);
    for (int i = 0; i < pair.rows; i++) {
      if (!fgets(line.data(), static_cast<int>(line.size()), in)) {
        fprintf(stderr, "%s: short matrix\n", file.c_str());
        exit(1);
      }
      for (int m = 0; m < pair.width; m++) {
        char c = line[m];
        pair.ptr[static_cast<size_t>(i) * pair.width + m] =
            (c == '.') ? -1 : (c <= '9' ? c - '0' : c - 'a' + 10);
      }
    }
    // the path by the affine walk from the end cell
    pair.path_low.assign(pair.rows, -1);
    pair.path_high.assign(pair.rows, -1);
    int i = (mode == 1) ? pair.rows - 1 : end_row;
    int j = (mode == 1) ? pair.target_len - 1 : end_col;
    int state = 0;
    while (i >= 0 && j >= 0) {
      int value = pair.at(i, j - i - pair.band_lo);
      if (value < 0) break;
      if (pair.path_low[i] < 0 || j < pair.path_low[i]) pair.path_low[i] = j;
      pair.path_high[i] = std::max(pair.path_high[i], j);
      if (state == 0) {
        if ((value & 3) == kSrcZero) break;
        if ((value & 3) == kSrcDiag) {
          i--;
          j--;
        } else {
          state = value & 3;
        }
      } else if (state == kSrcE) {
        state = (value & 4) ? kSrcE : 0;
        j--;
      } else {
        state = (value & 8) ? kSrcF : 0;
        i--;
      }
    }
    pairs.push_back(pair);
  }
  fclose(in);
  return pairs;
}

// regions of the matrix relative to the alignment's path
enum Region { kLeft, kNear, kRightUpper, kRightLower, kNoPath, kRegions };
const char* const kRegionNames[kRegions] = {"left of the path", "on the path",
                                            "right of the path, upper half of the rows",
                                            "right of the path, lower half of the rows",
                                            "rows without the path"};

Region region_of(const Pair& pair, int i, int m) {
  int j = i + pair.band_lo + m;
  if (pair.path_low[i] < 0) return kNoPath;
  if (j < pair.path_low[i] - 2) return kLeft;
  if (j <= pair.path_high[i] + 2) return kNear;
  return (2 * i < pair.rows) ? kRightUpper : kRightLower;
}

// bits that no walk can read, replaced as the store does
Pair stored_pointers(const Pair& pair, int pes) {
  Pair stored = pair;
  for (int i = 0; i < pair.rows; i++) {
    for (int m = 0; m < pair.width; m++) {
      int value = pair.at(i, m);
      if (value < 0) continue;
      bool last_pe = i % pes == pes - 1;
      int right = pair.at(i, m + 1);
      int right2 = pair.at(i, m + 2);
      int below = last_pe ? -1 : pair.at(i + 1, m - 1);
      int below2 = (i % pes >= pes - 2) ? -1 : pair.at(i + 2, m - 2);
      int diag = last_pe ? -1 : pair.at(i + 1, m);
      bool end_cell = pair.mode == 0 ? (value & 3) != kSrcZero : i == pair.rows - 1;
      bool e_closes = right >= 0 && !(right & 4) &&
                      ((right & 3) == kSrcE || (right2 >= 0 && (right2 & 4)));
      bool f_closes = below >= 0 && !(below & 8) &&
                      ((below & 3) == kSrcF || (below2 >= 0 && (below2 & 8)) ||
                       (i + 1) % pes == pes - 1);
      bool keep_source = end_cell || last_pe || (diag >= 0 && (diag & 3) == kSrcDiag) ||
                         e_closes || f_closes;
      bool keep_e = (keep_source && (value & 3) == kSrcE) || (right >= 0 && (right & 4));
      bool keep_f = (keep_source && (value & 3) == kSrcF) || (below >= 0 && (below & 8)) || last_pe;
      int e = keep_e ? (value >> 2) & 1 : 0;
      int f = keep_f ? (value >> 3) & 1 : 0;
      int source = keep_source ? value & 3 : (f ? kSrcF : e ? kSrcE : kSrcDiag);
      stored.ptr[static_cast<size_t>(i) * pair.width + m] = (f << 3) | (e << 2) | source;
    }
  }
  return stored;
}

struct Cell {
  int pe;
  int value;
  Region region;
};

struct Step {
  std::vector<Cell> cells;
  bool row_step = false;
};

// steps of one core from its first step with a cell, cells in core row order
std::vector<Step> core_steps(const Pair& pair, int pes, int group_log2, int core) {
  int rows = pes << group_log2;
  int margin = 8 * (1 << group_log2) + 40;
  int period = std::max(pair.width, 2 * rows + margin);
  int passes = (pair.rows + rows - 1) / rows;
  long last = static_cast<long>(passes - 1) * period + 2 * (pes - 1) + pair.width - 1;
  std::vector<Step> steps;
  int previous_count = 0;
  int previous_first = -1;
  for (long step = 0; step <= last; step++) {
    Step next;
    int first_row = -1;
    std::vector<std::pair<int, Cell>> cells;
    for (int pe = 0; pe < pes; pe++) {
      long x = step - 2 * pe;
      if (x < 0) continue;
      long pass = x / period;
      int m = static_cast<int>(x - pass * period);
      if (m >= pair.width || pass >= passes) continue;
      int row = static_cast<int>(pass * rows + core * pes + pe);
      int value = pair.at(row, m);
      if (row >= pair.rows || value < 0) continue;
      int core_row = static_cast<int>(pass * pes + pe);
      cells.push_back({core_row, {pe, value, region_of(pair, row, m)}});
      if (first_row < 0 || core_row < first_row) first_row = core_row;
    }
    if (steps.empty() && cells.empty()) continue;
    std::sort(cells.begin(), cells.end(),
              [](const auto& a, const auto& b) { return a.first < b.first; });
    for (auto& c : cells) next.cells.push_back(c.second);
    next.row_step = !cells.empty() && previous_count > 0 && first_row == previous_first + 1;
    previous_count = static_cast<int>(cells.size());
    previous_first = first_row;
    steps.push_back(next);
  }
  return steps;
}

// primary and secondary of palette 2 when it predicts from the row before
void predict(int left, int up, int& primary, int& secondary) {
  int e = ((left >> 2) & 1) | ((left & 3) == kSrcE);
  int f = ((up >> 3) & 1) | ((up & 3) == kSrcF);
  int source = f ? kSrcF : e ? kSrcE : kSrcDiag;
  primary = (f << 3) | (e << 2) | source;
  if (source != kSrcDiag)
    secondary = (left == 1 || up == 1 || (e && f)) ? 1 : (f << 3) | (e << 2) | kSrcDiag;
  else
    secondary = (((left >> 3) & 1) || (left & 3) == kSrcF) ? 11
                : (((up >> 2) & 1) || (up & 3) == kSrcE)   ? 6
                                                           : 0;
}

enum class Palette2 { kFixed, kLeft, kContext };
enum class Misses { kFlat, kGroups, kNextFlags };

struct Candidate {
  std::string name;
  bool stored = false;
  Palette2 palette2 = Palette2::kFixed;
  Misses misses = Misses::kFlat;
  int regions = 2;
};

// where the bits of a code go
struct Breakdown {
  double kind = 0;
  double flags = 0;
  double miss = 0;
  double literal_mask = 0;
  double literals = 0;
  double trailer = 0;
  double raw = 0;
  double padding = 0;
  std::array<double, kRegions> region_bits{};
  std::array<long, kRegions> region_cells{};
};

class Coder {
 public:
  Coder(const Candidate& candidate, int pes, Breakdown* breakdown = nullptr)
      : candidate_(candidate), pes_(pes), breakdown_(breakdown) {}

  void segment_start() {
    valid_ = false;
    flagged_ = false;
    std::fill(previous_.begin(), previous_.end(), 0);
  }

  // record length, less the group flags that the record carries for the next one
  int record(const Step& step) {
    int n = static_cast<int>(step.cells.size());
    if (n == 0) {
      valid_ = false;
      flagged_ = false;
      std::fill(previous_.begin(), previous_.end(), 0);
      return 0;
    }
    std::vector<std::array<int, 4>> cls(n);
    for (int t = 0; t < n; t++) {
      int pe = step.cells[t].pe;
      for (int palette = 0; palette < 4; palette++) {
        int primary = kPrimary[palette];
        int secondary = kSecondary[palette];
        if (palette == 2 && candidate_.palette2 == Palette2::kContext)
          predict(previous_[pe], previous_[(pe + pes_ - 1) % pes_], primary, secondary);
        if (palette == 2 && candidate_.palette2 == Palette2::kLeft) {
          primary = previous_[pe];
          secondary = ((primary & 3) == kSrcDiag) ? 0 : (primary & 12) | kSrcDiag;
        }
        int value = step.cells[t].value;
        cls[t][palette] = value == primary ? 0 : value == secondary ? 1 : 2;
      }
    }
    std::vector<std::vector<int>> below(4, std::vector<int>(n + 1, 0));
    for (int palette = 0; palette < 4; palette++)
      for (int t = 0; t < n; t++)
        below[palette][t + 1] = below[palette][t] + (cls[t][palette] == 0   ? 0
                                                     : cls[t][palette] == 1 ? 1
                                                                            : 5);
    auto cheapest = [&](int from, int to, int& palette) {
      int best = -1;
      for (int p = 0; p < 4; p++) {
        int cost = below[p][to] - below[p][from];
        if (best < 0 || cost < best) {
          best = cost;
          palette = p;
        }
      }
      return best;
    };

    // full record: splits and palettes of the lowest cell cost
    int split_w = 0;
    while ((1 << split_w) < pes_ + 1) split_w++;
    int full_cost = -1;
    std::array<int, 2> full_split{0, 0};
    std::array<int, 3> full_palette{0, 0, 0};
    for (int s1 = 0; s1 <= n; s1++) {
      for (int s2 = s1; s2 <= (candidate_.regions == 3 ? n : s1); s2++) {
        std::array<int, 3> p{0, 0, 0};
        int cost = cheapest(0, s1, p[0]) + cheapest(s1, s2, p[1]) + cheapest(s2, n, p[2]);
        if (candidate_.regions == 2) cost = cheapest(0, s1, p[0]) + cheapest(s1, n, p[2]);
        if (full_cost < 0 || cost < full_cost) {
          full_cost = cost;
          full_split = {s1, s2};
          full_palette = p;
        }
      }
    }
    int trailer = (candidate_.regions == 3) ? 2 * split_w + 6 : split_w + 4;
    int full_len = 2 + n + full_cost + trailer;

    // short record: the palettes before, split rows kept or one up
    int short_len = -1;
    std::array<int, 2> short_split{0, 0};
    if (valid_) {
      for (int up = 0; up < 2; up++) {
        int s1 = split_[0] + up - step.row_step;
        int s2 = split_[1] + up - step.row_step;
        if (s1 < 0 || s2 > n) continue;
        int cost = below[palette_[0]][s1] + below[palette_[1]][s2] - below[palette_[1]][s1] +
                   below[palette_[2]][n] - below[palette_[2]][s2];
        if (short_len < 0 || 2 + n + cost < short_len) {
          short_len = 2 + n + cost;
          short_split = {s1, s2};
        }
      }
    }

    // the choice compares lengths with every miss bit present
    bool full = short_len < 0 || short_len > full_len;
    int chosen = full ? full_len : short_len;
    bool raw = 2 + 4 * n < chosen;
    if (!full) split_ = short_split;
    if (full && !raw) {
      split_ = full_split;
      palette_ = full_palette;
    }
    valid_ = !raw;

    std::vector<bool> miss(n);
    for (int t = 0; t < n; t++) {
      int p = t < split_[0] ? palette_[0] : t < split_[1] ? palette_[1] : palette_[2];
      miss[t] = !raw && cls[t][p] != 0;
    }
    int length = raw ? 2 + 4 * n : chosen;
    std::vector<bool> in_mask(n, true);
    if (!raw && candidate_.misses != Misses::kFlat) {
      int kept = 0;
      for (int g = 0; g * kGroup < n; g++) {
        bool any = false;
        int size = std::min(kGroup, n - g * kGroup);
        for (int t = g * kGroup; t < g * kGroup + size; t++) any = any || miss[t];
        if (any) kept += size;
        if (!any && (candidate_.misses == Misses::kGroups || flagged_))
          for (int t = g * kGroup; t < g * kGroup + size; t++) in_mask[t] = false;
      }
      if (candidate_.misses == Misses::kGroups) length += (n + kGroup - 1) / kGroup + kept - n;
      if (candidate_.misses == Misses::kNextFlags && flagged_) length += kept - n;
      if (breakdown_ && candidate_.misses == Misses::kGroups)
        breakdown_->flags += (n + kGroup - 1) / kGroup;
    }
    if (breakdown_) {
      breakdown_->kind += 2;
      if (raw) breakdown_->raw += 4 * n;
      if (!raw && full) breakdown_->trailer += trailer;
      for (int t = 0; t < n; t++) {
        int p = t < split_[0] ? palette_[0] : t < split_[1] ? palette_[1] : palette_[2];
        int bits = raw ? 4 : 0;
        if (!raw) {
          bits = (in_mask[t] ? 1 : 0) + (cls[t][p] >= 1 ? 1 : 0) + (cls[t][p] == 2 ? 4 : 0);
          breakdown_->miss += in_mask[t] ? 1 : 0;
          breakdown_->literal_mask += cls[t][p] >= 1 ? 1 : 0;
          breakdown_->literals += cls[t][p] == 2 ? 4 : 0;
        }
        breakdown_->region_bits[step.cells[t].region] += bits;
        breakdown_->region_cells[step.cells[t].region]++;
      }
    }
    flagged_ = true;
    for (auto& p : previous_) p = 0;
    for (auto& c : step.cells) previous_[c.pe] = c.value;
    return length;
  }

 private:
  const Candidate& candidate_;
  int pes_;
  Breakdown* breakdown_;
  bool valid_ = false;
  bool flagged_ = false;
  std::array<int, 2> split_{0, 0};
  std::array<int, 3> palette_{0, 0, 0};
  std::array<int, 64> previous_{};
};

struct Shape {
  int query;
  int width;
  int group_log2;
};

// store bits against raw pointer bits of one candidate on one case
double measure(const Candidate& candidate, const Shape& shape, const std::vector<Pair>& dump,
               int pes, Breakdown* breakdown = nullptr) {
  long bits = 0;
  long cells = 0;
  int flags_w = candidate.misses == Misses::kNextFlags ? pes / kGroup : 0;
  for (const Pair& original : dump) {
    Pair pair = candidate.stored ? stored_pointers(original, pes) : original;
    for (int core = 0; core < (1 << shape.group_log2); core++) {
      std::vector<Step> steps = core_steps(pair, pes, shape.group_log2, core);
      Coder coder(candidate, pes, breakdown);
      long stream = 0;
      for (size_t k = 0; k < steps.size(); k++) {
        int slot = static_cast<int>(k % kBlockSteps);
        if (slot == 0 || slot == 11 || slot == 22) {
          long padded = (stream + kLaneBits - 1) / kLaneBits * kLaneBits;
          if (breakdown) breakdown->padding += padded - stream;
          stream = padded;
          coder.segment_start();
        }
        int length = coder.record(steps[k]);
        int next = static_cast<int>((k + 1) % kBlockSteps);
        if (length > 0 && next != 0 && next != 11 && next != 22) {
          length += flags_w;
          if (breakdown) breakdown->flags += flags_w;
        }
        stream += length;
        cells += static_cast<long>(steps[k].cells.size());
      }
      long padded = (stream + kLaneBits - 1) / kLaneBits * kLaneBits;
      if (breakdown) breakdown->padding += padded - stream;
      bits += padded;
    }
  }
  return 100.0 * bits / (4.0 * cells);
}

}  // namespace

int main(int argc, char** argv) {
  if (argc < 2) {
    fprintf(stderr, "usage: tbcode_candidates DUMP_DIR\n");
    return 1;
  }
  std::string dir = argv[1];
  const Shape shapes[] = {
      {1000, 128, 0}, {1000, 256, 0}, {1000, 1024, 1}, {500, 1024, 0}, {300, 1024, 0}};
  const char* mode_names[] = {"local", "global", "semi-global"};
  std::vector<std::vector<Pair>> dumps;
  for (const Shape& shape : shapes)
    for (int mode = 0; mode < 3; mode++)
      dumps.push_back(load(dir + "/pointers_" + std::to_string(shape.query) + "_" +
                               std::to_string(shape.width) + "_" + std::to_string(mode) + ".txt",
                           mode));

  std::vector<Candidate> candidates = {
      {"present code", false, Palette2::kFixed, Misses::kFlat, 2},
      {"palette 2 from the PE's previous pointer", false, Palette2::kLeft, Misses::kFlat, 2},
      {"two-level miss mask, groups of 4", false, Palette2::kFixed, Misses::kGroups, 2},
      {"third palette region", false, Palette2::kFixed, Misses::kFlat, 3},
      {"palette 2 from the row before", false, Palette2::kContext, Misses::kFlat, 2},
      {"bits no walk reads replaced", true, Palette2::kFixed, Misses::kFlat, 2},
      {"replaced bits, palette 2 from the PE's previous pointer", true, Palette2::kLeft,
       Misses::kFlat, 2},
      {"replaced bits, palette 2 from the row before", true, Palette2::kContext, Misses::kFlat, 2},
      {"replaced bits, row before, two-level miss mask", true, Palette2::kContext,
       Misses::kGroups, 2},
      {"replaced bits, row before, next record's group flags", true, Palette2::kContext,
       Misses::kNextFlags, 2},
  };

  printf("%-58s %8s  %s\n", "candidate", "worst", "worst case");
  for (const Candidate& candidate : candidates) {
    double worst = 0;
    std::string worst_case;
    for (int s = 0; s < 5; s++) {
      for (int mode = 0; mode < 3; mode++) {
        for (int pes : {16, 32, 64}) {
          double share = measure(candidate, shapes[s], dumps[s * 3 + mode], pes);
          if (share > worst) {
            worst = share;
            worst_case = std::string(mode_names[mode]) + ", " + std::to_string(shapes[s].query) +
                         " bases, band " + std::to_string(shapes[s].width) + ", " +
                         std::to_string(pes) + " PEs" + (shapes[s].group_log2 ? ", two cores" : "");
          }
        }
      }
    }
    printf("%-58s %7.1f%%  %s\n", candidate.name.c_str(), worst, worst_case.c_str());
    fflush(stdout);
  }

  // where the bits go with 300-base queries in a 1,024-column window at 16 PEs
  for (int mode : {2, 0}) {
    for (const Candidate* candidate : {&candidates.front(), &candidates.back()}) {
      Breakdown b;
      double share = measure(*candidate, shapes[4], dumps[4 * 3 + mode], 16, &b);
      double raw_bits = 0;
      for (long c : b.region_cells) raw_bits += 4.0 * c;
      printf("\n%s, 300 bases, band 1024, 16 PEs, %s: %.1f%% of raw pointer bits\n",
             mode_names[mode], candidate->name.c_str(), share);
      printf("  kinds %.1f%%, group flags %.1f%%, miss masks %.1f%%, literal masks %.1f%%, "
             "literals %.1f%%, splits and palettes %.1f%%, raw records %.1f%%, padding %.1f%%\n",
             100 * b.kind / raw_bits, 100 * b.flags / raw_bits, 100 * b.miss / raw_bits,
             100 * b.literal_mask / raw_bits, 100 * b.literals / raw_bits,
             100 * b.trailer / raw_bits, 100 * b.raw / raw_bits, 100 * b.padding / raw_bits);
      for (int r = 0; r < kRegions; r++) {
        if (b.region_cells[r] == 0) continue;
        printf("  %-44s %5.1f%% of the cells, %.2f bits a cell in masks, literals and raw records\n",
               kRegionNames[r], 100.0 * 4 * b.region_cells[r] / raw_bits,
               b.region_bits[r] / b.region_cells[r]);
      }
    }
  }
  return 0;
}
