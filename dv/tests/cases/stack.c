/* Recursion with spills and local buffers */

#include <stdint.h>

static volatile int64_t result;

/* Force the frame to the stack on every call */
static __attribute__((noinline)) int64_t depth_sum(int depth, int64_t seed)
{
    volatile uint8_t bytes[12];
    volatile uint16_t halves[6];
    int64_t total = seed;

    for (int i = 0; i < 12; i++) {
        bytes[i] = (uint8_t)(seed >> i);
    }
    for (int i = 0; i < 6; i++) {
        halves[i] = (uint16_t)(seed * (i + 1));
    }
    if (depth > 0) {
        total += depth_sum(depth - 1, seed * 3 + depth);
        total ^= depth_sum(depth / 2, seed + 11);
    }
    for (int i = 0; i < 12; i++) {
        total += (int8_t)bytes[i];
    }
    for (int i = 0; i < 6; i++) {
        total -= (int16_t)halves[i];
    }
    return total;
}

static __attribute__((noinline)) void hanoi(int count, volatile int *pegs, int from, int to, int spare)
{
    if (count == 0) {
        return;
    }
    hanoi(count - 1, pegs, from, spare, to);
    pegs[from]--;
    pegs[to]++;
    hanoi(count - 1, pegs, spare, to, from);
}

int main(void)
{
    volatile int pegs[3] = {7, 0, 0};

    result = depth_sum(6, 5);
    hanoi(7, pegs, 0, 2, 1);
    return (pegs[0] == 0 && pegs[1] == 0 && pegs[2] == 7) ? 0 : 2;
}
