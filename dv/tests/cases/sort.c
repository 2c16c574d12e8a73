/* Insertion sort and shell sort on small arrays */

#include <stdint.h>

static int32_t narrow[64];
static int64_t wide[48];
static int16_t halves[40];

static uint64_t state = 0x243f6a8885a308d3ull;

static uint64_t next_random(void)
{
    state ^= state << 13;
    state ^= state >> 7;
    state ^= state << 17;
    return state;
}

static void insertion_sort(int32_t *values, int count)
{
    for (int i = 1; i < count; i++) {
        int32_t value = values[i];
        int j = i - 1;
        while (j >= 0 && values[j] > value) {
            values[j + 1] = values[j];
            j--;
        }
        values[j + 1] = value;
    }
}

static void shell_sort(int64_t *values, int count)
{
    for (int gap = count / 2; gap > 0; gap /= 2) {
        for (int i = gap; i < count; i++) {
            int64_t value = values[i];
            int j = i;
            while (j >= gap && values[j - gap] > value) {
                values[j] = values[j - gap];
                j -= gap;
            }
            values[j] = value;
        }
    }
}

static void bubble_sort(int16_t *values, int count)
{
    for (int i = 0; i < count; i++) {
        for (int j = 0; j + 1 < count - i; j++) {
            if (values[j] > values[j + 1]) {
                int16_t swap = values[j];
                values[j] = values[j + 1];
                values[j + 1] = swap;
            }
        }
    }
}

int main(void)
{
    for (int i = 0; i < 64; i++) {
        narrow[i] = (int32_t)next_random();
    }
    for (int i = 0; i < 48; i++) {
        wide[i] = (int64_t)next_random();
    }
    for (int i = 0; i < 40; i++) {
        halves[i] = (int16_t)next_random();
    }

    insertion_sort(narrow, 64);
    shell_sort(wide, 48);
    bubble_sort(halves, 40);

    for (int i = 1; i < 64; i++) {
        if (narrow[i - 1] > narrow[i]) {
            return 2;
        }
    }
    for (int i = 1; i < 48; i++) {
        if (wide[i - 1] > wide[i]) {
            return 3;
        }
    }
    for (int i = 1; i < 40; i++) {
        if (halves[i - 1] > halves[i]) {
            return 4;
        }
    }
    return 0;
}
