// Compiled C: calls, loops, byte and word arrays, and a UART line
#include "mln_test.h"

static uint8_t bytes[256];
static uint32_t words[64];

static uint32_t fletcher(const uint8_t *data, int length)
{
    uint32_t low = 0;
    uint32_t high = 0;

    for (int i = 0; i < length; i++) {
        low = (low + data[i]) % 255;
        high = (high + low) % 255;
    }
    return (high << 8) | low;
}

int main(void)
{
    for (int i = 0; i < 256; i++) {
        bytes[i] = (uint8_t)(i * 7 + 3);
    }
    for (int i = 0; i < 64; i++) {
        words[i] = fletcher(bytes, i * 4);
    }

    uint64_t sum = 0;
    for (int i = 0; i < 64; i++) {
        sum = sum * 31 + words[i];
    }

    mln_puts("c_checksum\n");
    if (fletcher(bytes, 0) != 0 || fletcher(bytes, 1) != 0x0303) {
        return 1;
    }
    return sum == 0 ? 2 : 0;
}
