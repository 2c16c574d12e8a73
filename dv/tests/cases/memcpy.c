/* Copy and fill loops */

#include <stddef.h>
#include <stdint.h>

static uint8_t source[600] __attribute__((aligned(64)));
static uint8_t target[700] __attribute__((aligned(64)));
static uint64_t words[40];

/* Keep the byte loops from turning into library calls */
#define OPAQUE(x) __asm__ volatile("" : "+r"(x))

static void copy_bytes(uint8_t *to, const uint8_t *from, size_t count)
{
    for (size_t i = 0; i < count; i++) {
        uint8_t value = from[i];
        OPAQUE(value);
        to[i] = value;
    }
}

static void fill_bytes(uint8_t *to, uint8_t value, size_t count)
{
    for (size_t i = 0; i < count; i++) {
        OPAQUE(i);
        to[i] = value;
    }
}

/* Word copy with misaligned source and target */
static void copy_words(uint8_t *to, const uint8_t *from, size_t count)
{
    for (size_t i = 0; i < count; i++) {
        uint64_t value;
        __asm__ volatile("ld %0, 0(%1)" : "=r"(value) : "r"(from + 8 * i) : "memory");
        __asm__ volatile("sd %0, 0(%1)" : : "r"(value), "r"(to + 8 * i) : "memory");
    }
}

static void fill_words(uint64_t *to, uint64_t value, size_t count)
{
    for (size_t i = 0; i < count; i++) {
        OPAQUE(i);
        to[i] = value + i;
    }
}

static uint64_t checksum(const uint8_t *from, size_t count)
{
    uint64_t sum = 0;
    for (size_t i = 0; i < count; i++) {
        sum = sum * 31 + from[i];
    }
    return sum;
}

int main(void)
{
    /* Pattern the source */
    for (size_t i = 0; i < sizeof(source); i++) {
        source[i] = (uint8_t)(i * 7 + 3);
    }

    /* Copy at three alignments and check each copy */
    copy_bytes(target, source, 200);
    copy_bytes(target + 203, source + 1, 150);
    copy_words(target + 389, source + 5, 30);
    for (size_t i = 0; i < 150; i++) {
        if (target[203 + i] != source[1 + i]) {
            return 2;
        }
    }
    for (size_t i = 0; i < 240; i++) {
        if (target[389 + i] != source[5 + i]) {
            return 3;
        }
    }

    /* Fill over part of the copies and read back */
    fill_bytes(target + 60, 0xa5, 90);
    fill_words(words, 0x8000000000000001ull, 40);
    copy_words(target + 1, (const uint8_t *)words, 12);
    uint64_t sum = checksum(target, sizeof(target));
    words[39] = sum;
    return words[0] == 0x8000000000000001ull ? 0 : 4;
}
