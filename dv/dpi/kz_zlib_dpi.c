#include <stdio.h>
#include <zlib.h>

#include "svdpi.h"

/* Some simulators build this file as C++. */
#ifdef __cplusplus
extern "C" {
#endif

unsigned int kz_zlib_crc32_byte(unsigned int crc, unsigned char data) {
  return (unsigned int)crc32((uLong)crc, &data, 1);
}

unsigned int kz_zlib_crc32_buf(unsigned int crc, const svOpenArrayHandle data, int len) {
  const unsigned char *base = (const unsigned char *)svGetArrayPtr(data);
  int low = svLow(data, 1);
  int size = svSize(data, 1);
  uLong value = crc;

  if (len < 0 || len > size) {
    fprintf(stderr, "kz_zlib_crc32_buf: length %d outside an array of %d bytes\n", len, size);
    len = len < 0 ? 0 : size;
  }

  /* The simulator need not lay an open array out contiguously, so fall back
     to one element at a time when it gives no base pointer. */
  if (base != NULL) {
    return (unsigned int)crc32(value, base, (uInt)len);
  }
  for (int index = 0; index < len; index++) {
    value = crc32(value, (const unsigned char *)svGetArrElemPtr1(data, low + index), 1);
  }
  return (unsigned int)value;
}

#ifdef __cplusplus
}
#endif
