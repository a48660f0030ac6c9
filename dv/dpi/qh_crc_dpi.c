// CRC-32 for the testbench, taken from zlib so that it is independent of the design
#include <stdint.h>
#include <zlib.h>
#include "svdpi.h"

#ifdef __cplusplus
extern "C" {
#endif

// Flit words arrive with bits 31:0 first, which is byte 0 to 3 of the stream
uint32_t qh_crc32_flit(uint32_t crc, const svBitVecVal* flit, uint32_t nbytes) {
    unsigned char bytes[16];
    for (int i = 0; i < 16; i++) bytes[i] = (unsigned char)(flit[i / 4] >> (8 * (i % 4)));
    if (nbytes > 16) nbytes = 16;
    return (uint32_t)crc32((uLong)crc, bytes, (uInt)nbytes);
}

#ifdef __cplusplus
}
#endif
