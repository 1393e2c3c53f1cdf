/* ==========================================================================
 * hsd_dpi.c : zlib CRC-32 for the testbench
 * ========================================================================== */

#include <stdint.h>
#include <zlib.h>
#include "svdpi.h"

/* CRC-32 of the first nbytes bytes of a 2048-bit vector, byte 0 in bits 7:0. */
uint32_t hsd_zlib_crc32(const svBitVecVal *data, int nbytes)
{
    uint8_t bytes[256];
    int i;

    if (nbytes < 0 || nbytes > 256)
        return 0;
    for (i = 0; i < nbytes; i++)
        bytes[i] = (uint8_t)(data[i / 4] >> (8 * (i % 4)));
    return (uint32_t)crc32(0L, bytes, (uInt)nbytes);
}
