// Reference model of the list writer, written from the list and ring specification
#pragma once

#include <array>
#include <cstdint>
#include <deque>
#include <functional>
#include <map>
#include <set>
#include <string>
#include <unordered_map>
#include <vector>

namespace lw {

enum Kind { kTri = 0, kState = 1, kPassBegin = 2, kPassEnd = 3 };
enum Order { kRowMajor = 0, kSerpentine = 1, kMorton = 2 };

constexpr int kRecordWords = 32;
constexpr int kStateWords = 10;

// Bit positions of state_line in the two record layouts of the package
constexpr int kScreenStateLineLsb = 433;
constexpr int kHomogStateLineLsb = 752;
constexpr int kRingLineBits = 26;

struct Pass {
  int width = 0;
  int height = 0;
  uint64_t ring_base = 0;
  uint32_t ring_size = 0;
  int order = kRowMajor;
  int irq_en = 0;
};

struct Hit {
  bool valid = false;
  int bx = 0;
  int by = 0;
};

struct Item {
  Kind kind = kTri;
  bool first = false;
  bool last = false;
  int rec_kind = 0;
  std::array<uint32_t, kRecordWords> record{};
  std::array<Hit, 4> hit{};
  std::array<uint32_t, kStateWords> state{};
  Pass pass;
  uint32_t uid = 0;
  // Stream position, and whether the source stops in front of this beat for a while
  uint64_t seq = 0;
  bool pause = false;
};

using Line = std::array<uint8_t, 64>;

// Byte-addressed memory whose untouched bytes read as a fixed pattern of their address
class Memory {
 public:
  static uint8_t background(uint64_t addr);
  const Line &line(uint64_t line_addr);
  void write(uint64_t line_addr, const Line &data, uint64_t strb);
  uint32_t dword(uint64_t byte_addr);
  std::unordered_map<uint64_t, Line> lines;
};

struct JobExpect {
  Pass pass;
  uint32_t job_id = 0;
  bool first = false;
  bool partial = false;
  bool last = false;
  bool error = false;
  uint32_t compare_lines = 0;
  std::vector<Line> image;  // ring lines [0, compare_lines)
};

struct Tail {
  uint32_t head = 0;
  uint32_t count = 0;
  uint32_t k = 0;
  uint32_t room = 0;
  uint32_t slot = 0;  // dword offset
};

// Bins of a grid in a pass's bin order
std::vector<std::pair<int, int>> bin_order(int bins_x, int bins_y, int order);

class Model {
 public:
  explicit Model(int state_bits) : state_bits_(state_bits) {}
  void reset();
  void accept(const Item &item);
  // A B response of the current job will carry an error
  void mark_error() { job_error_ = true; }
  std::deque<JobExpect> jobs;
  int partials = 0;
  int partial_irqs = 0;
  int ring_errors = 0;
  Memory image;
  // Distinct lines each ring's jobs write, the fewest line writes the layout allows
  std::map<uint64_t, uint64_t> lines_needed;

 private:
  struct HitRef {
    int slot;
    int bx;
    int by;
  };
  void begin_pass(const Pass &pass);
  void reset_ring();
  void end_job(bool partial);
  void tri_beat(std::vector<HitRef> hits);
  void write_dword(uint32_t offset, uint32_t value);
  void write_line(uint32_t ring_line, const Line &data);
  uint32_t bin_key(int bx, int by) const { return uint32_t(by) * 256u + uint32_t(bx); }

  int state_bits_;
  bool in_pass_ = false;
  Pass pass_;
  int bins_x_ = 0;
  int bins_y_ = 0;
  uint32_t hdr_lines_ = 0;
  uint32_t end_line_ = 0;
  bool hdr_fits_ = true;
  uint32_t alloc_ = 0;
  uint32_t max_alloc_ = 0;
  std::map<uint32_t, Tail> table_;
  bool state_valid_ = false;
  uint32_t state_line_ = 0;
  std::array<uint32_t, kStateWords> cur_state_{};
  std::array<uint32_t, kStateWords> tri_state_{};
  std::array<uint32_t, kRecordWords> tri_record_{};
  int rec_kind_ = 0;
  bool tri_rec_ = false;
  uint32_t rec_line_ = 0;
  bool job_has_rec_ = false;
  bool other_prim_ = false;
  bool drop_ = false;
  bool job_error_ = false;
  std::set<uint32_t> job_lines_;
  bool first_job_ = true;
  uint32_t job_id_ = 0;
};

// Lists decoded from a ring image: per bin (in bin order) the record lines of its entries
struct Decoded {
  std::vector<std::vector<uint32_t>> record_lines;
  std::vector<std::vector<int>> kinds;
  std::vector<std::string> errors;
};

Decoded decode(const Pass &pass, const std::function<uint32_t(uint32_t)> &ring_dword);

}  // namespace lw
