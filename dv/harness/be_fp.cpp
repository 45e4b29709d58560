// =============================================================================
// be_fp.cpp : floating-point operations of the back-end model
// =============================================================================

// Host arithmetic under the host rounding modes and exception flags. Operands
// pass through volatile locals so that no operation is folded or moved across
// the fenv calls. Build with -frounding-math.

#include "be_fp.h"
#include "be_decode.h"

#include <cfenv>
#include <cmath>
#include <cstring>
#include <limits>

namespace lv {

namespace {

enum RoundingMode : unsigned { RNE = 0, RTZ = 1, RDN = 2, RUP = 3, RMM = 4 };

constexpr uint32_t NAN32 = 0x7fc00000u;
constexpr uint64_t NAN64 = 0x7ff8000000000000ull;

// =============================================================================
// Bit views
// =============================================================================

float f32(uint32_t bits)
{
    float value;
    std::memcpy(&value, &bits, 4);
    return value;
}

double f64(uint64_t bits)
{
    double value;
    std::memcpy(&value, &bits, 8);
    return value;
}

uint32_t bits32(float value)
{
    uint32_t bits;
    std::memcpy(&bits, &value, 4);
    return bits;
}

uint64_t bits64(double value)
{
    uint64_t bits;
    std::memcpy(&bits, &value, 8);
    return bits;
}

uint32_t unbox(uint64_t raw)
{
    return (raw >> 32) == 0xffffffffu ? uint32_t(raw) : NAN32;
}

bool is_snan32(uint32_t bits) { return (bits & 0x7fc00000u) == 0x7f800000u && (bits & 0x3fffff); }

bool is_snan64(uint64_t bits)
{
    return (bits & 0x7ff8000000000000ull) == 0x7ff0000000000000ull && (bits & 0x7ffffffffffffull);
}

// =============================================================================
// Host environment
// =============================================================================

void set_round(unsigned rm)
{
    static const int modes[5] = {FE_TONEAREST, FE_TOWARDZERO, FE_DOWNWARD, FE_UPWARD,
                                 FE_TONEAREST};
    std::fesetround(modes[rm < 5 ? rm : 0]);
}

unsigned host_flags()
{
    int raised = std::fetestexcept(FE_ALL_EXCEPT);
    unsigned flags = 0;
    if (raised & FE_INEXACT)   flags |= FLAG_NX;
    if (raised & FE_UNDERFLOW) flags |= FLAG_UF;
    if (raised & FE_OVERFLOW)  flags |= FLAG_OF;
    if (raised & FE_DIVBYZERO) flags |= FLAG_DZ;
    if (raised & FE_INVALID)   flags |= FLAG_NV;
    return flags;
}

// One rounded operation in the given mode. Round to nearest, ties to max
// magnitude has no host mode: the result is taken from round to nearest
// unless an exact evaluation in the wider type shows a tie.
template <typename T, typename W, typename Op, typename Wide>
T rounded(unsigned rm, Op op, Wide wide, unsigned& flags)
{
    if (rm != RMM) {
        set_round(rm);
        std::feclearexcept(FE_ALL_EXCEPT);
        volatile T result = op();
        flags = host_flags();
        set_round(RNE);
        return result;
    }

    set_round(RNE);
    std::feclearexcept(FE_ALL_EXCEPT);
    volatile T nearest = op();
    unsigned near_flags = host_flags();
    flags = near_flags;
    if (!(near_flags & FLAG_NX) || (near_flags & FLAG_OF) || std::isnan(T(nearest)))
        return nearest;

    set_round(RTZ);
    volatile T toward = op();
    set_round(RNE);
    std::feclearexcept(FE_ALL_EXCEPT);
    volatile W exact = wide();
    bool wide_inexact = std::fetestexcept(FE_INEXACT);
    std::feclearexcept(FE_ALL_EXCEPT);
    if (wide_inexact)
        return nearest;

    T away = std::nextafter(T(toward), W(exact) < 0 ? -std::numeric_limits<T>::infinity()
                                                    : std::numeric_limits<T>::infinity());
    volatile W middle = (W(toward) + W(away)) / 2;
    return W(exact) == W(middle) ? away : T(nearest);
}

// =============================================================================
// Arithmetic by format
// =============================================================================

uint64_t canonical_or(bool is_double, double value64, float value32)
{
    if (is_double)
        return std::isnan(value64) ? NAN64 : bits64(value64);
    return fp_box32(std::isnan(value32) ? NAN32 : bits32(value32));
}

unsigned classify(bool is_double, uint64_t raw)
{
    bool     sign;
    bool     inf, zero, nan, snan, subnormal;
    if (is_double) {
        uint64_t exp  = raw >> 52 & 0x7ff;
        uint64_t frac = raw & 0xfffffffffffffull;
        sign      = raw >> 63;
        inf       = exp == 0x7ff && frac == 0;
        nan       = exp == 0x7ff && frac != 0;
        snan      = nan && !(frac >> 51);
        zero      = exp == 0 && frac == 0;
        subnormal = exp == 0 && frac != 0;
    } else {
        uint32_t bits = unbox(raw);
        uint32_t exp  = bits >> 23 & 0xff;
        uint32_t frac = bits & 0x7fffff;
        sign      = bits >> 31;
        inf       = exp == 0xff && frac == 0;
        nan       = exp == 0xff && frac != 0;
        snan      = nan && !(frac >> 22);
        zero      = exp == 0 && frac == 0;
        subnormal = exp == 0 && frac != 0;
    }
    if (nan)
        return snan ? 1u << 8 : 1u << 9;
    if (inf)
        return sign ? 1u << 0 : 1u << 7;
    if (zero)
        return sign ? 1u << 3 : 1u << 4;
    if (subnormal)
        return sign ? 1u << 2 : 1u << 5;
    return sign ? 1u << 1 : 1u << 6;
}

// =============================================================================
// Conversions to integer
// =============================================================================

uint64_t to_integer(long double value, bool is_nan, unsigned kind, unsigned rm, unsigned& flags)
{
    // kind: 0 W, 1 WU, 2 L, 3 LU
    static const long double lows[4]  = {-2147483648.0L, 0.0L, -9223372036854775808.0L, 0.0L};
    static const long double highs[4] = {2147483647.0L, 4294967295.0L, 9223372036854775807.0L,
                                         18446744073709551615.0L};
    static const uint64_t    max_out[4] = {0x7fffffffull, 0xffffffffull, 0x7fffffffffffffffull,
                                           0xffffffffffffffffull};
    static const uint64_t    min_out[4] = {0xffffffff80000000ull, 0, 0x8000000000000000ull, 0};

    flags = 0;
    if (is_nan) {
        flags = FLAG_NV;
        return kind == 1 ? 0xffffffffffffffffull : max_out[kind];
    }

    long double whole;
    switch (rm) {
    case RTZ: whole = std::trunc(value); break;
    case RDN: whole = std::floor(value); break;
    case RUP: whole = std::ceil(value);  break;
    case RMM: whole = std::round(value); break;
    default: {
        whole = std::trunc(value);
        long double rest = value - whole;
        if (std::fabs(rest) > 0.5L || (std::fabs(rest) == 0.5L && std::fmod(whole, 2.0L) != 0))
            whole += value < 0 ? -1 : 1;
        break;
    }
    }

    if (whole < lows[kind] || whole > highs[kind]) {
        flags = FLAG_NV;
        uint64_t out = value < 0 ? min_out[kind] : max_out[kind];
        if (kind == 1)
            out = uint64_t(int64_t(int32_t(uint32_t(out))));
        return out;
    }
    if (whole != value)
        flags = FLAG_NX;

    uint64_t out;
    if (kind == 0)
        out = uint64_t(int64_t(whole));
    else if (kind == 1)
        out = uint64_t(int64_t(int32_t(uint32_t(uint64_t(whole)))));
    else if (kind == 2)
        out = uint64_t(int64_t(whole));
    else
        out = whole >= 9223372036854775808.0L
                  ? uint64_t(int64_t(whole - 9223372036854775808.0L)) + 0x8000000000000000ull
                  : uint64_t(int64_t(whole));
    return out;
}

// =============================================================================
// Min, max and compare
// =============================================================================

template <typename T>
bool quiet_less(T a, T b, bool or_equal)
{
    return or_equal ? std::islessequal(a, b) : std::isless(a, b);
}

} // namespace

uint64_t fp_box32(uint32_t bits) { return 0xffffffff00000000ull | bits; }

// =============================================================================
// Entry point
// =============================================================================

FpResult fp_execute(unsigned op, bool is_double, unsigned rm, unsigned rs2, uint64_t a,
                    uint64_t b, uint64_t c)
{
    FpResult out;
    unsigned flags = 0;

    uint32_t a32 = unbox(a), b32 = unbox(b), c32 = unbox(c);
    volatile float  sa = f32(a32), sb = f32(b32), sc = f32(c32);
    volatile double da = f64(a), db = f64(b), dc = f64(c);

    bool uses_rm = op == OP_FADD || op == OP_FSUB || op == OP_FMUL || op == OP_FDIV ||
                   op == OP_FSQRT || op == OP_FCVT_F_F || op == OP_FCVT_I_F ||
                   op == OP_FCVT_F_I || (op >= OP_FMADD && op <= OP_FNMADD);
    if (uses_rm && rm > RMM) {
        out.illegal = true;
        return out;
    }

    switch (op) {
    // Arithmetic
    case OP_FADD: case OP_FSUB: case OP_FMUL: case OP_FDIV: {
        if (is_double) {
            auto calc = [&]() -> double {
                switch (op) {
                case OP_FADD: return da + db;
                case OP_FSUB: return da - db;
                case OP_FMUL: return da * db;
                default:      return da / db;
                }
            };
            auto wide = [&]() -> long double {
                long double x = da, y = db;
                switch (op) {
                case OP_FADD: return x + y;
                case OP_FSUB: return x - y;
                case OP_FMUL: return x * y;
                default:      return x / y;
                }
            };
            double result = rounded<double, long double>(rm, calc, wide, flags);
            out.value = canonical_or(true, result, 0);
        } else {
            auto calc = [&]() -> float {
                switch (op) {
                case OP_FADD: return sa + sb;
                case OP_FSUB: return sa - sb;
                case OP_FMUL: return sa * sb;
                default:      return sa / sb;
                }
            };
            auto wide = [&]() -> double {
                double x = sa, y = sb;
                switch (op) {
                case OP_FADD: return x + y;
                case OP_FSUB: return x - y;
                case OP_FMUL: return x * y;
                default:      return x / y;
                }
            };
            float result = rounded<float, double>(rm, calc, wide, flags);
            out.value = canonical_or(false, 0, result);
        }
        break;
    }

    case OP_FSQRT:
        if (is_double) {
            double result = rounded<double, long double>(
                rm, [&]() -> double { return std::sqrt(double(da)); },
                [&]() -> long double { return std::sqrt((long double)da); }, flags);
            out.value = canonical_or(true, result, 0);
        } else {
            float result = rounded<float, double>(
                rm, [&]() -> float { return std::sqrt(float(sa)); },
                [&]() -> double { return std::sqrt(double(sa)); }, flags);
            out.value = canonical_or(false, 0, result);
        }
        break;

    // Fused multiply-add: RISC-V raises invalid for infinity times zero even
    // when the addend is a quiet NaN, which the host leaves open.
    case OP_FMADD: case OP_FMSUB: case OP_FNMSUB: case OP_FNMADD: {
        bool negate_product = op == OP_FNMSUB || op == OP_FNMADD;
        bool negate_addend  = op == OP_FMSUB || op == OP_FNMADD;
        if (is_double) {
            volatile double x = negate_product ? -da : da, y = db, z = negate_addend ? -dc : dc;
            bool inf_zero = (std::isinf(x) && y == 0) || (x == 0 && std::isinf(y));
            double result = rounded<double, long double>(
                rm, [&]() -> double { return std::fma(x, y, z); },
                [&]() -> long double { return std::fma((long double)x, (long double)y,
                                                       (long double)z); }, flags);
            if (inf_zero) {
                flags  = FLAG_NV;
                result = std::numeric_limits<double>::quiet_NaN();
            }
            out.value = canonical_or(true, result, 0);
        } else {
            volatile float x = negate_product ? -sa : sa, y = sb, z = negate_addend ? -sc : sc;
            bool inf_zero = (std::isinf(x) && y == 0) || (x == 0 && std::isinf(y));
            float result = rounded<float, double>(
                rm, [&]() -> float { return std::fma(x, y, z); },
                [&]() -> double { return std::fma(double(x), double(y), double(z)); }, flags);
            if (inf_zero) {
                flags  = FLAG_NV;
                result = std::numeric_limits<float>::quiet_NaN();
            }
            out.value = canonical_or(false, 0, result);
        }
        break;
    }

    // Sign injection on the raw bits
    case OP_FSGNJ: case OP_FSGNJN: case OP_FSGNJX:
        if (is_double) {
            uint64_t sign = b >> 63;
            if (op == OP_FSGNJN) sign ^= 1;
            if (op == OP_FSGNJX) sign ^= a >> 63;
            out.value = (a & ~(1ull << 63)) | sign << 63;
        } else {
            uint32_t sign = b32 >> 31;
            if (op == OP_FSGNJN) sign ^= 1;
            if (op == OP_FSGNJX) sign ^= a32 >> 31;
            out.value = fp_box32((a32 & 0x7fffffffu) | sign << 31);
        }
        break;

    case OP_FMIN: case OP_FMAX: {
        bool max = op == OP_FMAX;
        if (is_double) {
            double x = da, y = db;
            if (is_snan64(a) || is_snan64(b))
                flags = FLAG_NV;
            uint64_t result;
            if (std::isnan(x) && std::isnan(y))
                result = NAN64;
            else if (std::isnan(x))
                result = b;
            else if (std::isnan(y))
                result = a;
            else if (x == y)
                result = max ? (a & b) : (a | b);
            else
                result = (max ? x > y : x < y) ? a : b;
            out.value = result;
        } else {
            float x = sa, y = sb;
            if (is_snan32(a32) || is_snan32(b32))
                flags = FLAG_NV;
            uint32_t result;
            if (std::isnan(x) && std::isnan(y))
                result = NAN32;
            else if (std::isnan(x))
                result = b32;
            else if (std::isnan(y))
                result = a32;
            else if (x == y)
                result = max ? (a32 & b32) : (a32 | b32);
            else
                result = (max ? x > y : x < y) ? a32 : b32;
            out.value = fp_box32(result);
        }
        break;
    }

    case OP_FEQ: case OP_FLT: case OP_FLE: {
        bool any_nan, any_snan, result;
        if (is_double) {
            double x = da, y = db;
            any_nan  = std::isnan(x) || std::isnan(y);
            any_snan = is_snan64(a) || is_snan64(b);
            result   = op == OP_FEQ ? x == y : quiet_less(x, y, op == OP_FLE);
        } else {
            float x = sa, y = sb;
            any_nan  = std::isnan(x) || std::isnan(y);
            any_snan = is_snan32(a32) || is_snan32(b32);
            result   = op == OP_FEQ ? x == y : quiet_less(x, y, op == OP_FLE);
        }
        if (any_snan || (op != OP_FEQ && any_nan))
            flags = FLAG_NV;
        out.value = any_nan ? 0 : result;
        break;
    }

    case OP_FCLASS:
        out.value = classify(is_double, a);
        break;

    // Moves keep the raw bits
    case OP_FMV_X_F:
        out.value = is_double ? a : uint64_t(int64_t(int32_t(uint32_t(a))));
        break;

    case OP_FMV_F_X:
        out.value = is_double ? a : fp_box32(uint32_t(a));
        break;

    case OP_FCVT_F_F:
        if (is_double) {
            double result = rounded<double, long double>(
                rm, [&]() -> double { return double(sa); },
                [&]() -> long double { return (long double)sa; }, flags);
            out.value = canonical_or(true, result, 0);
        } else {
            float result = rounded<float, double>(
                rm, [&]() -> float { return float(da); }, [&]() -> double { return da; }, flags);
            out.value = canonical_or(false, 0, result);
        }
        break;

    case OP_FCVT_I_F: {
        bool        nan   = is_double ? std::isnan(double(da)) : std::isnan(float(sa));
        long double value = is_double ? (long double)da : (long double)sa;
        out.value = to_integer(value, nan, rs2 & 3, rm, flags);
        if (nan || std::isinf(value))
            flags = FLAG_NV;
        break;
    }

    case OP_FCVT_F_I: {
        volatile int64_t  signed_in   = int64_t(a);
        volatile uint64_t unsigned_in = a;
        long double exact;
        switch (rs2 & 3) {
        case 0:  exact = (long double)int32_t(uint32_t(a));  break;
        case 1:  exact = (long double)uint32_t(a);           break;
        case 2:  exact = (long double)int64_t(a);            break;
        default: exact = (long double)a;                     break;
        }
        if (is_double) {
            double result = rounded<double, long double>(
                rm, [&]() -> double {
                    switch (rs2 & 3) {
                    case 0:  return double(int32_t(uint32_t(signed_in)));
                    case 1:  return double(uint32_t(unsigned_in));
                    case 2:  return double(int64_t(signed_in));
                    default: return double(uint64_t(unsigned_in));
                    }
                },
                [&]() -> long double { return exact; }, flags);
            out.value = bits64(result);
        } else {
            float result = rounded<float, long double>(
                rm, [&]() -> float {
                    switch (rs2 & 3) {
                    case 0:  return float(int32_t(uint32_t(signed_in)));
                    case 1:  return float(uint32_t(unsigned_in));
                    case 2:  return float(int64_t(signed_in));
                    default: return float(uint64_t(unsigned_in));
                    }
                },
                [&]() -> long double { return exact; }, flags);
            out.value = fp_box32(bits32(result));
        }
        break;
    }

    default:
        out.illegal = true;
        break;
    }

    out.flags = flags;
    return out;
}

} // namespace lv
