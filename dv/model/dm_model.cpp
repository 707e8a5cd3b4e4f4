// Whole-pipeline run: command processor and pass validation, then the stages in program order
#include "dm_model.h"

#include <stdexcept>

namespace dm {

RunResult Model::run(const Scene&) { throw std::logic_error("model: run is not written yet"); }

bool RunResult::expected_register(uint32_t, uint32_t*) const {
  throw std::logic_error("model: expected_register is not written yet");
}

double bary_reference(const TriangleGeometry&, uint32_t, uint32_t, double*, double*) {
  throw std::logic_error("model: bary_reference is not written yet");
}

uint32_t group_depth(const TriangleGeometry&, uint32_t, uint32_t) {
  throw std::logic_error("model: group_depth is not written yet");
}

std::vector<std::array<int, 4>> groups_of_block(const uint16_t*) {
  throw std::logic_error("model: groups_of_block is not written yet");
}

bool decode_lists(const Memory&, const PassState&, JobLists*, std::string*) {
  throw std::logic_error("model: decode_lists is not written yet");
}

bool compare_lists(const JobLists&, const JobLists&, std::string*) {
  throw std::logic_error("model: compare_lists is not written yet");
}

bool TriangleGeometry::inside(int64_t sx, int64_t sy) const {
  for (unsigned i = 0; i < 3; i++) {
    const int64_t e = edge(i, sx, sy);
    if (e < 0 || (e == 0 && !tie[i])) return false;
  }
  return true;
}

TriangleGeometry geometry_from_record(const ScreenRecord&) {
  throw std::logic_error("model: geometry_from_record is not written yet");
}

}  // namespace dm
