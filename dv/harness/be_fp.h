// =============================================================================
// be_fp.h : floating-point operations of the back-end model
// =============================================================================

#ifndef LV_BE_FP_H
#define LV_BE_FP_H

#include <cstdint>

namespace lv {

enum FpFlag : unsigned { FLAG_NX = 1, FLAG_UF = 2, FLAG_OF = 4, FLAG_DZ = 8, FLAG_NV = 16 };

struct FpResult {
    uint64_t value   = 0;
    unsigned flags   = 0;
    bool     illegal = false;
};

// a, b and c are raw register contents, a is integer for FCVT_F_I and FMV_F_X
FpResult fp_execute(unsigned op, bool is_double, unsigned rm, unsigned rs2, uint64_t a,
                    uint64_t b, uint64_t c);

// NaN boxing of single-precision values
uint64_t fp_box32(uint32_t bits);

} // namespace lv

#endif
