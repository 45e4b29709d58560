// =============================================================================
// call_deep.c : calls and returns deeper than the return stack
// =============================================================================

#include "lv_test.h"

#define NOINLINE __attribute__((noinline))

/* Linear recursion with work after the call */
static NOINLINE uint64_t mix_down(uint64_t n)
{
    if (n == 0)
        return 0x1234;
    uint64_t r = mix_down(n - 1);
    return (r ^ (r >> 3)) + n;
}

static uint64_t mix_loop(uint64_t n)
{
    uint64_t r = 0x1234;
    for (uint64_t i = 1; i <= n; i++)
        r = (r ^ (r >> 3)) + i;
    return r;
}

/* Mutual recursion */
static NOINLINE int is_odd(uint64_t n);

static NOINLINE int is_even(uint64_t n)
{
    if (n == 0)
        return 1;
    int r = is_odd(n - 1);
    return r;
}

static NOINLINE int is_odd(uint64_t n)
{
    if (n == 0)
        return 0;
    int r = is_even(n - 1);
    __asm__ volatile ("" ::: "memory");
    return r;
}

/* Tree recursion */
static NOINLINE uint64_t fib(uint64_t n)
{
    if (n < 2)
        return n;
    return fib(n - 1) + fib(n - 2);
}

static uint64_t fib_loop(uint64_t n)
{
    uint64_t a = 0, b = 1;
    for (uint64_t i = 0; i < n; i++) {
        uint64_t t = a + b;
        a = b;
        b = t;
    }
    return a;
}

/* Ackermann with m = 2 */
static NOINLINE uint64_t ack(uint64_t m, uint64_t n)
{
    if (m == 0)
        return n + 1;
    if (n == 0)
        return ack(m - 1, 1);
    return ack(m - 1, ack(m, n - 1));
}

uint64_t test_main(void)
{
    /* Deep linear recursion */
    if (mix_down(100) != mix_loop(100))
        return 1;

    /* Depth changing every call */
    for (uint64_t depth = 30; depth < 42; depth++)
        if (mix_down(depth) != mix_loop(depth))
            return 2;

    /* Mutual recursion */
    if (!is_even(78) || is_even(77) || !is_odd(65))
        return 3;

    /* Tree recursion */
    if (fib(14) != fib_loop(14))
        return 4;

    /* Ackermann, A(2, n) = 2n + 3 */
    if (ack(2, 20) != 43)
        return 5;

    return 0;
}
