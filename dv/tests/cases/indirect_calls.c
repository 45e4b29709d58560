// =============================================================================
// indirect_calls.c : function-pointer calls, jump tables and tail calls
// =============================================================================

#include "lv_test.h"

#define NOINLINE __attribute__((noinline))

typedef uint64_t (*op_fn)(uint64_t, uint64_t);

static NOINLINE uint64_t op_add(uint64_t a, uint64_t b) { return a + b; }
static NOINLINE uint64_t op_sub(uint64_t a, uint64_t b) { return a - b; }
static NOINLINE uint64_t op_xor(uint64_t a, uint64_t b) { return a ^ b; }
static NOINLINE uint64_t op_mul(uint64_t a, uint64_t b) { return a * (b | 1); }
static NOINLINE uint64_t op_rot(uint64_t a, uint64_t b) { return (a << 7) | (a >> 57); }
static NOINLINE uint64_t op_and(uint64_t a, uint64_t b) { return a & ~b; }
static NOINLINE uint64_t op_shr(uint64_t a, uint64_t b) { return a >> (b & 15); }
static NOINLINE uint64_t op_neg(uint64_t a, uint64_t b) { return ~a + b; }

static op_fn volatile ops[8] = {
    op_add, op_sub, op_xor, op_mul, op_rot, op_and, op_shr, op_neg
};

/* Same operations without an indirect call */
static uint64_t direct(unsigned which, uint64_t a, uint64_t b)
{
    if (which == 0) return a + b;
    if (which == 1) return a - b;
    if (which == 2) return a ^ b;
    if (which == 3) return a * (b | 1);
    if (which == 4) return (a << 7) | (a >> 57);
    if (which == 5) return a & ~b;
    if (which == 6) return a >> (b & 15);
    return ~a + b;
}

/* Dense switch, compiled to a jump table */
static NOINLINE uint64_t dispatch(unsigned which, uint64_t a)
{
    switch (which) {
    case 0: return a + 11;
    case 1: return a * 3;
    case 2: return a ^ 0x5555;
    case 3: return a - 7;
    case 4: return a << 2;
    case 5: return a >> 1;
    case 6: return a | 0x100;
    case 7: return a & 0xffff;
    case 8: return a + 0x1000;
    case 9: return ~a;
    default: return 0;
    }
}

/* Tail calls through a pointer */
static NOINLINE uint64_t tail_hop(unsigned which, uint64_t a)
{
    op_fn f = ops[which & 7];
    return f(a, 3);
}

static uint64_t xorshift(uint64_t *state)
{
    uint64_t x = *state;
    x ^= x << 13;
    x ^= x >> 7;
    x ^= x << 17;
    *state = x;
    return x;
}

uint64_t test_main(void)
{
    uint64_t state = 0x2545f4914f6cdd1dull;
    uint64_t via_ptr = 1, via_direct = 1;

    /* Random targets, mostly mispredicted */
    for (int i = 0; i < 300; i++) {
        uint64_t r = xorshift(&state);
        unsigned which = r & 7;
        via_ptr = ops[which](via_ptr, r >> 8);
        via_direct = direct(which, via_direct, r >> 8);
    }
    if (via_ptr != via_direct)
        return 1;

    /* Cyclic targets that a path-history predictor can learn */
    via_ptr = via_direct = 5;
    for (int i = 0; i < 256; i++) {
        unsigned which = (i * 3) & 7;
        via_ptr = ops[which](via_ptr, i);
        via_direct = direct(which, via_direct, i);
    }
    if (via_ptr != via_direct)
        return 2;

    /* Jump table driven by random data */
    uint64_t acc = 0, check = 0;
    for (int i = 0; i < 200; i++) {
        unsigned which = xorshift(&state) % 10;
        acc = dispatch(which, acc);
        switch (which) {
        case 0: check = check + 11; break;
        case 1: check = check * 3; break;
        case 2: check = check ^ 0x5555; break;
        case 3: check = check - 7; break;
        case 4: check = check << 2; break;
        case 5: check = check >> 1; break;
        case 6: check = check | 0x100; break;
        case 7: check = check & 0xffff; break;
        case 8: check = check + 0x1000; break;
        default: check = ~check; break;
        }
        __asm__ volatile ("" : "+r"(check));
    }
    if (acc != check)
        return 3;

    /* Indirect tail calls */
    acc = check = 9;
    for (int i = 0; i < 64; i++) {
        unsigned which = xorshift(&state) & 7;
        acc = tail_hop(which, acc);
        check = direct(which, check, 3);
    }
    if (acc != check)
        return 4;

    return 0;
}
