// SRAM model geometry from the running configuration

#include "../cpn_harness.h"
#include "cpn_mem_bench.h"
#include "cpn_otp_model.h"

namespace cpn {
namespace mem {

namespace {

bool harness_geometry(int index, RepairGeom* geom) {
  const TbConfig& cfg = harness().cfg();
  if (index >= cfg.num_macros || index >= static_cast<int>(cfg.macro_type.size())) return false;
  *geom = macro_geom(cfg, index);
  return true;
}

// Clean image of zero repair words, so every boot ends clean unless a test says otherwise
std::vector<uint32_t> zero_image() {
  return build_otp_image(std::vector<uint64_t>(harness().cfg().num_macros, 0));
}

// Install the sources before any test runs
struct Binding {
  Binding() {
    SramBank::instance().geometry_source = harness_geometry;
    OtpModel::instance().default_image = zero_image;
  }
};
Binding binding;

}  // namespace

}  // namespace mem
}  // namespace cpn
